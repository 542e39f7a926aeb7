// ============================================================================
// bsk_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

module bsk_ram_1rw #(
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned DEPTH  = 128,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              en,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wr_data,
  output logic [WIDTH-1:0]  rd_data
);

  // One access a cycle; the two-port wrapper carries the macro mapping
  bsk_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
  ) u_ram (
    .clk    (clk),
    .wr_en  (en && wr_en),
    .wr_addr(addr),
    .wr_data(wr_data),
    .rd_en  (en && !wr_en),
    .rd_addr(addr),
    .rd_data(rd_data)
  );

endmodule
