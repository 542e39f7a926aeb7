// ============================================================================
// bsk_wb_slice.sv : two-entry register slice for a valid-ready channel
// ============================================================================

module bsk_wb_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned LANE_W = 64;
  localparam int unsigned LANES = (WIDTH + LANE_W - 1) / LANE_W;

  // Entries are written by pointer, so the data registers load on the input
  // handshake alone and out_ready reaches only the pointer and count flops.
  // The read pointer is kept once per 64-bit lane of the output, because it
  // selects every output bit early in the cycle.
  logic [1:0][WIDTH-1:0] entry;
  logic                  write_ptr;
  logic [1:0]            count;
  logic                  push;
  logic                  pop;

  (* dont_touch = "true" *) logic [LANES-1:0] read_lane;

  assign in_ready  = rst_n && (count != 2'd2);
  assign out_valid = rst_n && (count != 2'd0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned LOW = lane * LANE_W;
    localparam int unsigned HIGH = (LOW + LANE_W > WIDTH) ? WIDTH - 1 : LOW + LANE_W - 1;

    assign out_data[HIGH:LOW] = read_lane[lane] ? entry[1][HIGH:LOW] : entry[0][HIGH:LOW];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= 1'b0;
      read_lane <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= !write_ptr;
      end
      if (pop) begin
        read_lane <= ~read_lane;
      end
      count <= count + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_ptr] <= in_data;
    end
  end

endmodule
