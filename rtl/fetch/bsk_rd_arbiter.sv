// ============================================================================
// bsk_rd_arbiter.sv : round robin between the read clients of one port
// ============================================================================

module bsk_rd_arbiter
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic       [SOURCES-1:0] in_valid,
    output logic       [SOURCES-1:0] in_ready,
    input  fetch_req_t [SOURCES-1:0] in_req,

    output logic       out_valid,
    input  logic       out_ready,
    output fetch_req_t out_req
);

  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  logic       [SOURCE_W-1:0] pointer;
  logic       [SOURCE_W-1:0] grant;
  logic                      grant_valid;
  logic                      take;
  fetch_req_t                grant_req;

  // First requester at or after the pointer, else the first one overall
  always_comb begin
    logic found_upper;
    logic found_any;
    logic [SOURCE_W-1:0] upper;
    logic [SOURCE_W-1:0] lowest;
    found_upper = 1'b0;
    found_any   = 1'b0;
    upper       = '0;
    lowest      = '0;
    for (int i = SOURCES - 1; i >= 0; i--) begin
      if (in_valid[i]) begin
        found_any = 1'b1;
        lowest    = SOURCE_W'(i);
        if (SOURCE_W'(i) >= pointer) begin
          found_upper = 1'b1;
          upper       = SOURCE_W'(i);
        end
      end
    end
    grant_valid = found_any;
    grant       = found_upper ? upper : lowest;
  end

  always_comb begin
    grant_req = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (grant == SOURCE_W'(i)) begin
        grant_req = in_req[i];
      end
    end
  end

  assign take = rst_n && grant_valid && (!out_valid || out_ready);

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      in_ready[i] = take && (grant == SOURCE_W'(i));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer   <= '0;
      out_valid <= 1'b0;
      out_req   <= '0;
    end else begin
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end
      if (take) begin
        out_valid <= 1'b1;
        out_req   <= grant_req;
        if (32'(grant) == SOURCES - 1) begin
          pointer <= '0;
        end else begin
          pointer <= grant + SOURCE_W'(1);
        end
      end
    end
  end

endmodule
