// ============================================================================
// bsk_fault_merge.sv : round-robin merge of fault record streams
// ============================================================================

module bsk_fault_merge
  import bsk_pkg::*;
#(
  parameter int unsigned SOURCES = 3
) (
  input logic            clk,
  input logic            rst_n,
  bsk_fault_if.sink      in  [SOURCES],
  bsk_fault_if.src       out
);

  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  logic [SOURCES-1:0]     request;
  fault_rec_t             record     [SOURCES];
  logic [SOURCES-1:0]     grant;
  logic [SOURCE_W-1:0]    last_grant;
  logic                   holding;
  logic [SOURCE_W-1:0]    held_source;

  for (genvar s = 0; s < SOURCES; s++) begin : g_unpack
    assign request[s] = in[s].valid;
    assign record[s]  = in[s].rec;
    assign in[s].ready = grant[s] && out.ready;
  end

  // Rotating priority; a granted source keeps the grant until the sink
  // accepts, so the record on the output never changes while valid is high.
  always_comb begin
    int unsigned candidate;
    candidate = 0;
    grant     = '0;
    if (holding) begin
      grant[held_source] = 1'b1;
    end else begin
      for (int step = 1; step <= SOURCES; step++) begin
        candidate = int'(last_grant) + step;
        if (candidate >= SOURCES) begin
          candidate = candidate - SOURCES;
        end
        if (request[candidate] && (grant == '0)) begin
          grant[candidate] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    out.valid = 1'b0;
    out.rec   = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s] && request[s]) begin
        out.valid = 1'b1;
        out.rec   = record[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant  <= '0;
      holding     <= 1'b0;
      held_source <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (grant[s] && request[s]) begin
          held_source <= SOURCE_W'(s);
          last_grant  <= SOURCE_W'(s);
        end
      end
      holding <= out.valid && !out.ready;
    end
  end

endmodule
