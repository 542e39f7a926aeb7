// ============================================================================
// bsk_fault_merge.sv : round-robin merge of fault record streams
// ============================================================================

module bsk_fault_merge
  import bsk_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    input logic             clk,
    input logic             rst_n,
          bsk_fault_if.sink in   [SOURCES],
          bsk_fault_if.src  out
);

  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  logic       [ SOURCES-1:0] request;
  fault_rec_t [ SOURCES-1:0] record;
  logic       [ SOURCES-1:0] grant;
  logic       [ SOURCES-1:0] accept;
  logic       [SOURCE_W-1:0] last_source;
  logic                      next_found;
  logic       [SOURCE_W-1:0] next_source;

  // ==========================================================================
  // Sources
  // ==========================================================================

  for (genvar s = 0; s < SOURCES; s++) begin : g_unpack
    assign request[s]  = in[s].valid;
    assign record[s]   = in[s].rec;
    assign accept[s]   = grant[s] && out.ready;
    assign in[s].ready = accept[s];
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  // The grant is a register, so a source's valid and record reach the
  // output through one select and never through the arbiter. A record that
  // finds no grant on its source waits a cycle for it.
  always_comb begin
    out.valid = 1'b0;
    out.rec   = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        out.valid = request[s];
        out.rec   = record[s];
      end
    end
  end

  // ==========================================================================
  // Next grant
  // ==========================================================================

  // First request above the last grant, else the first request at all
  always_comb begin
    logic                found_above;
    logic [SOURCE_W-1:0] first_above;
    logic [SOURCE_W-1:0] first_any;

    found_above = 1'b0;
    first_above = '0;
    next_found  = 1'b0;
    first_any   = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (request[s]) begin
        next_found = 1'b1;
        first_any  = SOURCE_W'(s);
      end
      if (request[s] && (SOURCE_W'(s) > last_source)) begin
        found_above = 1'b1;
        first_above = SOURCE_W'(s);
      end
    end
    next_source = found_above ? first_above : first_any;
  end

  // A grant whose record waits for the sink is kept, so the output holds
  // until it is taken. Any other grant moves to the next request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant       <= '0;
      last_source <= '0;
    end else if (!out.valid || out.ready) begin
      for (int s = 0; s < SOURCES; s++) begin
        grant[s] <= next_found && (next_source == SOURCE_W'(s));
      end
      if (next_found) begin
        last_source <= next_source;
      end
    end
  end

endmodule
