// ============================================================================
// bsk_xlate_events.sv : translator lookup events, one a cycle
// ============================================================================

module bsk_xlate_events #(
    parameter int unsigned PORTS = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [PORTS-1:0] served,
    input  logic [PORTS-1:0] served_by_fill,
    output logic             perf_lookup,
    output logic             perf_miss
);

  // Several ports can answer in one cycle. The events are owed and given out
  // one a cycle, so a counter of the pulses misses none. The owed count
  // saturates at 255, which a burst of hits on every port reaches only after
  // hundreds of cycles without a miss.
  localparam int unsigned OWED_W = 8;
  localparam int unsigned SUM_W = OWED_W + 2;

  function automatic logic [OWED_W-1:0] owed_next(
      input logic [OWED_W-1:0] owed, input logic [OWED_W-1:0] events, input logic given);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(owed) + SUM_W'(events) - SUM_W'(given);
    return (sum > SUM_W'({OWED_W{1'b1}})) ? {OWED_W{1'b1}} : OWED_W'(sum);
  endfunction

  logic [OWED_W-1:0] lookup_owed;
  logic [OWED_W-1:0] miss_owed;
  logic [OWED_W-1:0] lookup_events;
  logic [OWED_W-1:0] miss_events;

  always_comb begin
    lookup_events = '0;
    miss_events   = '0;
    for (int p = 0; p < PORTS; p++) begin
      lookup_events = lookup_events + OWED_W'(served[p]);
      miss_events   = miss_events + OWED_W'(served_by_fill[p]);
    end
  end

  assign perf_lookup = (lookup_owed != '0);
  assign perf_miss   = (miss_owed != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_owed <= '0;
      miss_owed   <= '0;
    end else begin
      lookup_owed <= owed_next(lookup_owed, lookup_events, perf_lookup);
      miss_owed   <= owed_next(miss_owed, miss_events, perf_miss);
    end
  end

endmodule
