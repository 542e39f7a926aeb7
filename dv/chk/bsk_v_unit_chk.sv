// ============================================================================
// bsk_v_unit_chk.sv : V unit handshake, credit and order assertions
// ============================================================================

module bsk_v_unit_chk
  import bsk_pkg::*;
#(
    parameter int unsigned WBUF_DEPTH = 132,
    parameter int unsigned WBUF_W     = $clog2(WBUF_DEPTH + 1),
    parameter int unsigned STAGE_W    = 5,
    parameter int unsigned REQ_W      = 1,
    parameter int unsigned ACC_DATA_W = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    flush,
    input logic                                    idle,
    input logic                                    weight_valid,
    input logic                                    weight_ready,
    input rec_kind_e                               weight_kind,
    input logic      [                TOKEN_W-1:0] weight_token_base,
    input logic                                    req_valid,
    input logic                                    req_ready,
    input logic      [                  REQ_W-1:0] req_payload,
    input logic                                    acc_valid,
    input logic                                    acc_ready,
    input logic      [             ACC_DATA_W-1:0] acc_payload,
    input logic      [                 WBUF_W-1:0] wbuf_total,
    input logic      [                        4:0] stage_free,
    input logic      [                        1:0] req_count,
    input logic      [                        1:0] buf_count,
    input logic                                    issue_slot,
    input logic                                    using_buf,
    input logic                                    buf_valid,
    input logic      [                STAGE_W-1:0] buf_stage,
    input logic      [                STAGE_W-1:0] head_stage,
    input logic                                    beat_write,
    input logic      [                STAGE_W-1:0] beat_stage,
    input logic      [bsk_vu_pkg::STAGE_CODES-1:0] stage_complete,
    input logic                                    mac_write,
    input logic                                    rescale_write,
    input logic                                    head128,
    input logic                                    pair_issue,
    input logic                                    pair_second,
    input logic                                    value_stall,
    input logic                                    drain_done,
    input logic                                    last_pair,
    input logic                                    mask_empty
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

  // Weight records are held by the softmax until taken
  weight_hold :
  assume property (weight_valid && !weight_ready |=> weight_valid && $stable(
      weight_kind
  ) && $stable(
      weight_token_base
  ));

  // Run requests and accumulator beats are held until taken
  req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_payload));
  acc_hold :
  assert property (acc_valid && !acc_ready |=> acc_valid && $stable(acc_payload));

  // Credits and queues
  wbuf_bound :
  assert property (32'(wbuf_total) <= WBUF_DEPTH);
  stage_bound :
  assert property (32'(stage_free) <= V_STAGE_SECTORS);
  req_bound :
  assert property (req_count <= 2'd2);
  buffer_bound :
  assert property (buf_count <= 2'd2);

  // Sector buffers are filled in the order the weight records name them
  buffer_order :
  assert property (issue_slot && !using_buf && buf_valid |-> buf_stage == head_stage);

  // A staged sector is not written again before the loader releases it
  stage_no_overwrite :
  assert property (beat_write |-> !stage_complete[beat_stage]);

  // The early last-pair test agrees with the mask left after the pair
  last_pair_match :
  assert property (pair_issue |-> last_pair == mask_empty);

  // A rescale never meets a pair on the accumulators
  rescale_alone :
  assert property (!(mac_write && rescale_write));

  // Idle holds nothing
  idle_quiet :
  assert property (idle |-> !acc_valid && !req_valid);

  // No transfer while in reset
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !weight_ready && !req_valid && !acc_valid);

  // ==========================================================================
  // Value phase rate
  // ==========================================================================

  // Printed for every job at the end of its drain. Slot cycles are those with
  // a slot record at the head of the weight buffer, whether it issues, waits
  // for values or waits for a rescale.
  int unsigned kept_pairs;
  int unsigned issue_cycles;
  int unsigned slot_cycles;
  int unsigned stall_cycles;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      kept_pairs   <= 0;
      issue_cycles <= 0;
      slot_cycles  <= 0;
      stall_cycles <= 0;
    end else begin
      kept_pairs   <= kept_pairs + (pair_issue ? 1 + 32'(pair_second) : 0);
      issue_cycles <= issue_cycles + 32'(pair_issue);
      slot_cycles  <= slot_cycles + 32'(issue_slot);
      stall_cycles <= stall_cycles + 32'(value_stall);
      if (drain_done) begin
        $display(
            "%m: value phase H = %0d, %0d kept pairs, %0d issue cycles (%.3f a pair), %0d slot cycles (%.3f a pair), %0d of them waiting for values",
            head128 ? 128 : 64, kept_pairs, issue_cycles,
            real'(issue_cycles) / real'(kept_pairs == 0 ? 1 : kept_pairs), slot_cycles,
            real'(slot_cycles) / real'(kept_pairs == 0 ? 1 : kept_pairs), stall_cycles);
      end
    end
  end

endmodule

bind bsk_v_unit bsk_v_unit_chk #(
    .WBUF_DEPTH(WBUF_DEPTH),
    .STAGE_W   (bsk_vu_pkg::STAGE_W),
    .REQ_W     ($bits({vrun.req_lpage, vrun.req_first_sector, vrun.req_sectors, vrun.req_stage})),
    .ACC_DATA_W($bits({acc.query, acc.chunk, acc.acc, acc.den, acc.last}))
) u_v_unit_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .idle             (idle),
    .weight_valid     (weight.valid),
    .weight_ready     (weight.ready),
    .weight_kind      (weight.kind),
    .weight_token_base(weight.token_base),
    .req_valid        (vrun.req_valid),
    .req_ready        (vrun.req_ready),
    .req_payload      ({vrun.req_lpage, vrun.req_first_sector, vrun.req_sectors, vrun.req_stage}),
    .acc_valid        (acc.valid),
    .acc_ready        (acc.ready),
    .acc_payload      ({acc.query, acc.chunk, acc.acc, acc.den, acc.last}),
    .wbuf_total       (u_wbuf.total),
    .stage_free       (u_intake.stage_free),
    .req_count        (u_intake.req_count),
    .buf_count        (u_stage.buf_count),
    .issue_slot       (u_issue.is_slot),
    .using_buf        (u_issue.using_buf),
    .buf_valid        (buf_valid),
    .buf_stage        (buf_stage),
    .head_stage       (head.stage),
    .beat_write       (u_stage.write),
    .beat_stage       (vrun.beat_stage),
    .stage_complete   (u_stage.complete),
    .mac_write        (u_mac.m2_valid),
    .rescale_write    (u_mac.rs_write),
    .head128          (head128),
    .pair_issue       (u_issue.issue),
    .pair_second      (u_issue.second),
    .value_stall      (value_stall),
    .drain_done       (drain_done),
    .last_pair        (u_issue.last_pair),
    .mask_empty       (u_issue.mask_next == '0)
);
