// ============================================================================
// bsk_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

module bsk_ram_1rw #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 128,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              en,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wr_data,
  output logic [WIDTH-1:0]  rd_data
);

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (en && wr_en) begin
      mem[addr] <= wr_data;
    end
    if (en && !wr_en) begin
      rd_data <= mem[addr];
    end
  end

endmodule
