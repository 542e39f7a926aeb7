// ============================================================================
// bsk_lane_array_chk.sv : lane array handshake and liveness assertions
// ============================================================================

module bsk_lane_array_chk
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned KBITS = KEY_BITS,
    parameter int unsigned RUN_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic idle,
    input logic job_stop,

    input logic                                         key_valid,
    input logic                                         key_ready,
    input logic [            DATA_W-1:0]                key_data,
    input logic [           PLANE_W-1:0]                key_plane,
    input logic [       OPEN_TILE_W-1:0]                key_tile,
    input logic [           TOKEN_W-1:0]                key_token_base,
    input logic [SLOTS_PER_BEAT_MAX-1:0][SB_SLOT_W-1:0] key_slots,
    input logic [                   2:0]                key_slot_count,
    input logic [             RUN_W-1:0]                key_run,

    input logic                 sb_stall,
    input logic                 sb_rd_valid,
    input logic                 sb_rd_request,
    input logic                 sb_wr_valid,
    input logic [SB_SLOT_W-1:0] sb_wr_slot,
    input logic                 sb_wr_copies_agree,
    input logic                 sb_rd_slot_agrees,
    input logic [    LANES-1:0] sb_wr_live,

    input logic               lb_valid,
    input logic               result_valid,
    input logic               result_live,
    input logic               result_finished,
    input logic [PLANE_W-1:0] result_plane,

    input logic [        8:1]                stage_valid,
    input logic [        8:1][SB_SLOT_W-1:0] stage_slot,
    input logic [PLANE_W-1:0]                write_plane,
    input logic [  LANES-1:0]                write_live_in,

    input logic                                   select_copies_agree,
    input logic                                   advance,
    input logic signed [BOUND_W-1:0]              lower_6   [LANES],
    input logic        [  GROUP-1:0]              lb_present,
    input logic signed [  GROUP-1:0][BOUND_W-1:0] lb_bound
);

  default clocking cb @(posedge clk);
  endclocking

  // Disable conditions are not sampled, so a one-cycle reset pulse is
  // stretched by a cycle here to cover attempts that straddle it.
  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  default disable iff (!rst_n || reset_seen);

  // ==========================================================================
  // Key beat handshake
  // ==========================================================================

  // A stop drops the offered beat in its own cycle. In the large build the
  // lanes see the stop a cycle after the fetch scheduler, so a dropped beat
  // must be followed by the stop within a cycle.
  a_key_hold :
  assert property (key_valid && !key_ready && !job_stop ##1 !key_valid && !job_stop |=> job_stop);

  a_key_stable :
  assert property (key_valid && !key_ready && !job_stop ##1 key_valid |-> $stable(
      key_data
  ) && $stable(
      key_plane
  ) && $stable(
      key_tile
  ) && $stable(
      key_token_base
  ) && $stable(
      key_slots
  ) && $stable(
      key_slot_count
  ) && $stable(
      key_run
  ));

  a_key_count :
  assert property (key_valid |-> key_slot_count != '0 && key_slot_count <= 3'(SLOTS_PER_BEAT_MAX));

  a_key_plane :
  assert property (key_valid |-> key_plane < PLANE_W'(KBITS));

  // ==========================================================================
  // Scoreboard port
  // ==========================================================================

  a_no_read_in_stall :
  assert property (sb_stall |-> !sb_rd_valid);

  a_read_request :
  assert property (sb_rd_valid == (sb_rd_request && !sb_stall && !job_stop))
  else $error("the scoreboard read valid is not the request outside a stall");

  a_no_write_in_stall :
  assert property (sb_stall |-> !sb_wr_valid);

  a_quiet_in_stop :
  assert property (job_stop |-> !sb_rd_valid && !sb_wr_valid && !lb_valid && !result_valid);

  a_idle_after_stop :
  assert property (job_stop |=> idle);

  a_idle_quiet :
  assert property (idle |-> !sb_rd_valid && !sb_wr_valid && !lb_valid);

  // ==========================================================================
  // Results
  // ==========================================================================

  a_result_with_bound :
  assert property (result_valid == lb_valid);

  a_finished_rule :
  assert property (
    result_valid |-> result_finished == (result_live && result_plane == PLANE_W'(KBITS - 1)));

  // A written live bit must already have been live on the way in
  a_live_never_revives :
  assert property (sb_wr_valid |-> (sb_wr_live & ~write_live_in) == '0);

  // ==========================================================================
  // Slot occupancy
  // ==========================================================================

  // A beat's plane is its slot's next plane, and plane 0 starts a slot. No
  // beat reaches the lanes marked as not to be scored, so every beat is
  // checked.
  logic [SB_SLOTS-1:0][PLANE_W-1:0] plane_last;
  logic [SB_SLOTS-1:0]              plane_known;
  logic                             key_take;

  assign key_take = key_valid && key_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || job_stop) begin
      plane_known <= '0;
    end else if (key_take) begin
      for (int n = 0; n < SLOTS_PER_BEAT_MAX; n++) begin
        if (n < int'(key_slot_count)) begin
          plane_last[key_slots[n]]  <= key_plane;
          plane_known[key_slots[n]] <= 1'b1;
        end
      end
    end
  end

  for (genvar n = 0; n < SLOTS_PER_BEAT_MAX; n++) begin : g_plane_order
    a_plane_order :
    assert property (key_take && n < int'(key_slot_count) && key_plane != '0
                     |-> plane_known[key_slots[n]]
                         && key_plane == plane_last[key_slots[n]] + 1'b1)
    else $error("slot %0d takes plane %0d after plane %0d (known %0b)", $sampled(key_slots[n]),
                $sampled(key_plane), $sampled(plane_last[key_slots[n]]),
                $sampled(plane_known[key_slots[n]]));
  end

  // Live bits of every slot written since the last plane-0 write
  logic [LANES-1:0] shadow_live[SB_SLOTS];
  logic [SB_SLOTS-1:0] shadow_known;

  always_ff @(posedge clk) begin
    if (!rst_n || job_stop) begin
      shadow_known <= '0;
    end else if (sb_wr_valid) begin
      shadow_live[sb_wr_slot]  <= sb_wr_live;
      shadow_known[sb_wr_slot] <= 1'b1;
    end
  end

  a_write_slot_copies :
  assert property (sb_wr_valid |-> sb_wr_copies_agree)
  else $error("a column-group copy of the write slot differs from the write slot");

  a_read_slot_copy :
  assert property (sb_rd_valid |-> sb_rd_slot_agrees)
  else $error("the scoreboard read slot differs from the stage 1 slot");

  a_select_copies :
  assert property (select_copies_agree)
  else $error("a lane-group key select differs from the beat index and head size");

  a_dead_stays_dead :
  assert property (
    sb_wr_valid && write_plane != '0 && shadow_known[sb_wr_slot]
      |-> (sb_wr_live & ~shadow_live[sb_wr_slot]) == '0);

  // ==========================================================================
  // Reported lower bound is the live maximum of stage 6
  // ==========================================================================

  localparam int unsigned TPS = LANES / GROUP;

  logic signed [BOUND_W-1:0] live_best_6 [GROUP];
  logic signed [BOUND_W-1:0] live_best_7 [GROUP];
  logic signed [BOUND_W-1:0] live_best_8 [GROUP];
  logic        [  GROUP-1:0] live_found_6;
  logic        [  GROUP-1:0] live_found_7;
  logic        [  GROUP-1:0] live_found_8;

  always_comb begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      live_best_6[query_index]  = '0;
      live_found_6[query_index] = 1'b0;
      for (int token = 0; token < TPS; token++) begin
        if (write_live_in[token*GROUP+query_index]
            && (!live_found_6[query_index]
                || lower_6[token*GROUP+query_index] > live_best_6[query_index])) begin
          live_best_6[query_index] = lower_6[token*GROUP+query_index];
        end
        live_found_6[query_index] = live_found_6[query_index] || write_live_in[token*GROUP+query_index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      live_best_7  <= live_best_6;
      live_found_7 <= live_found_6;
      live_best_8  <= live_best_7;
      live_found_8 <= live_found_7;
    end
  end

  for (genvar query_index = 0; query_index < GROUP; query_index++) begin : g_lb_max
    a_lb_max :
    assert property (lb_valid |-> lb_present[query_index] == live_found_8[query_index]
                     && (!live_found_8[query_index]
                         || $signed(lb_bound[query_index]) == live_best_8[query_index]));
  end

endmodule

bind bsk_lane_array bsk_lane_array_chk #(
    .GROUP(GROUP),
    .KBITS(KBITS),
    .RUN_W(RUN_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .job_stop(job.stop),
    .key_valid(key_beat.valid),
    .key_ready(key_beat.ready),
    .key_data(key_beat.data),
    .key_plane(key_beat.plane),
    .key_tile(key_beat.tile),
    .key_token_base(key_beat.token_base),
    .key_slots(key_beat.slots),
    .key_slot_count(key_beat.slot_count),
    .key_run(key_beat.run),
    .sb_stall(sb.stall),
    .sb_rd_valid(sb.rd_valid),
    .sb_rd_request(sb.rd_request),
    .sb_wr_valid(sb.wr_valid),
    .sb_wr_slot(sb.wr_slot),
    .sb_wr_copies_agree(sb.wr_slot_copy == {SB_WRITE_COPIES{sb.wr_slot}}),
    .sb_rd_slot_agrees(sb.rd_slot == stage_item[1].slot),
    .sb_wr_live(sb.wr_live),
    .lb_valid(lb.lb_valid),
    .result_valid(beat_result.valid),
    .result_live(beat_result.live),
    .result_finished(beat_result.finished),
    .result_plane(beat_result.plane),
    .stage_valid(stage_valid),
    .stage_slot({
      stage_item[8].slot,
      stage_item[7].slot,
      stage_item[6].slot,
      stage_item[5].slot,
      stage_item[4].slot,
      stage_item[3].slot,
      stage_item[2].slot,
      stage_item[1].slot
    }),
    .write_plane(stage_item[6].plane),
    .write_live_in(live_in_6),
    .select_copies_agree(!beat_valid
                         || (select_h128_lanes == {LANE_GROUPS{query.h128 ? SLOTS_PER_BEAT_MAX'(1) << beat_index : SLOTS_PER_BEAT_MAX'(0)}}
                             && select_h64_lanes == {LANE_GROUPS{query.h128 ? SLOTS_PER_BEAT_MAX'(0) : SLOTS_PER_BEAT_MAX'(1) << beat_index}})),
    .advance(advance),
    .lower_6(lower_6),
    .lb_present(lb.lb_present),
    .lb_bound(lb.lb)
);
