// ============================================================================
// bsk_softmax_chk.sv : softmax handshake and credit assertions
// ============================================================================

module bsk_softmax_chk
  import bsk_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 2,
    parameter int unsigned COUNT_W   = 2,
    parameter int unsigned PAYLOAD_W = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      surv_valid,
    input logic                      surv_ready,
    input rec_kind_e                 surv_kind,
    input logic                      weight_valid,
    input logic                      weight_ready,
    input logic      [PAYLOAD_W-1:0] weight_payload,
    input logic      [  COUNT_W-1:0] free_entries,
    input logic      [  COUNT_W-1:0] count,
    input logic                      idle
);

  default clocking @(posedge clk);
  endclocking

  // A stop reaches the units on either side of a link one cycle apart, so a
  // record dropped in the cycle after a flush is not a protocol error
  logic flush_q;

  always_ff @(posedge clk) begin
    flush_q <= flush;
  end

  default disable iff (!rst_n || flush || flush_q);

  // Survivor records are held until taken
  surv_hold :
  assume property (surv_valid && !surv_ready |=> surv_valid && $stable(surv_kind));

  // Weight records are held until taken
  weight_hold :
  assert property (weight_valid && !weight_ready |=> weight_valid && $stable(weight_payload));

  // Output entries: reserved, filled and free never exceed the depth
  free_bound :
  assert property (free_entries <= COUNT_W'(OUT_DEPTH));
  count_bound :
  assert property (count <= COUNT_W'(OUT_DEPTH));
  credit_sum :
  assert property (32'(free_entries) + 32'(count) <= OUT_DEPTH);

  // Idle means nothing is held
  idle_empty :
  assert property (idle |-> !weight_valid);

  // No transfer while in reset
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !surv_ready && !weight_valid);

endmodule

bind bsk_softmax bsk_softmax_chk #(
    .OUT_DEPTH(OUT_DEPTH),
    .COUNT_W  (COUNT_W),
    .PAYLOAD_W($bits(entries[0]))
) u_softmax_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .surv_valid    (surv.valid),
    .surv_ready    (surv.ready),
    .surv_kind     (surv.kind),
    .weight_valid  (weight.valid),
    .weight_ready  (weight.ready),
    .weight_payload(head),
    .free_entries  (free_entries),
    .count         (count),
    .idle          (idle)
);
