// ============================================================================
// bsk_soundness_chk.sv : every prune decision certified against exact bounds
// ============================================================================

module bsk_soundness_chk
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP = 8,
  parameter int unsigned H_MAX = 128,
  parameter int unsigned KBITS = KEY_BITS
) (
  input logic                                       clk,
  input logic                                       rst_n,
  input logic                                       job_start,
  input logic                                       job_stop,
  input logic [OFFSET_W-1:0]                        offset,

  input logic                                       h128,
  input logic signed [GROUP-1:0][H_MAX-1:0][Q_W-1:0] query,

  input logic                                       advance,
  input logic [DATA_W-1:0]                          beat_data,
  input logic [$clog2(SLOTS_PER_BEAT_MAX)-1:0]      beat_index,
  input logic [8:1][PLANE_W-1:0]                    stage_plane,

  input logic signed [THR_W-1:0]                    eta_5 [GROUP],
  input logic [GROUP-1:0]                           eta_valid_5,
  input logic [LANES-1:0]                           live_in_6,

  input logic                                       wr_valid,
  input logic [SB_SLOT_W-1:0]                       wr_slot,
  input logic signed [LANES-1:0][SCORE_W-1:0]       wr_scores,
  input logic [LANES-1:0]                           wr_live
);

  localparam int unsigned TPS     = LANES / GROUP;
  localparam int unsigned REF_W   = THR_W;
  localparam int unsigned PAD_W   = (SLOTS_PER_BEAT_MAX * TPS * H_MAX > DATA_W)
                                    ? SLOTS_PER_BEAT_MAX * TPS * H_MAX : DATA_W;

  typedef logic signed [REF_W-1:0] ref_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Sign sums of each query
  // ==========================================================================

  ref_t positive_sum [GROUP];
  ref_t negative_sum [GROUP];

  always_comb begin
    for (int row = 0; row < GROUP; row++) begin
      positive_sum[row] = '0;
      negative_sum[row] = '0;
      for (int h = 0; h < (h128 ? H_MAX : H_MAX / 2); h++) begin
        if ($signed(query[row][h]) < 0) begin
          negative_sum[row] = negative_sum[row] + REF_W'($signed(query[row][h]));
        end else begin
          positive_sum[row] = positive_sum[row] + REF_W'($signed(query[row][h]));
        end
      end
    end
  end

  // ==========================================================================
  // Masked sums from the sector layout, carried along the lane pipeline
  // ==========================================================================

  ref_t             dot_issue [LANES];
  ref_t             dot_stage [6:1][LANES];
  logic [PAD_W-1:0] padded;

  assign padded = PAD_W'(beat_data);

  always_comb begin
    int unsigned head_dim;
    head_dim = h128 ? H_MAX : H_MAX / 2;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned position;
      position        = int'(beat_index) * TPS + lane / GROUP;
      dot_issue[lane] = '0;
      for (int h = 0; h < H_MAX; h++) begin
        if (h < head_dim && padded[position*head_dim+h]) begin
          dot_issue[lane] = dot_issue[lane] + REF_W'($signed(query[lane%GROUP][h]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      dot_stage[1] <= dot_issue;
      for (int stage = 2; stage <= 6; stage++) begin
        dot_stage[stage] <= dot_stage[stage-1];
      end
    end
  end

  logic signed [THR_W-1:0] eta_6 [GROUP];
  logic [GROUP-1:0]        eta_valid_6;

  always_ff @(posedge clk) begin
    if (advance) begin
      eta_6       <= eta_5;
      eta_valid_6 <= eta_valid_5;
    end
  end

  // ==========================================================================
  // Reference scores and bounds at the write
  // ==========================================================================

  ref_t score_ref [SB_SLOTS][LANES];
  ref_t score_now [LANES];
  ref_t upper_now [LANES];
  ref_t lower_now [LANES];
  ref_t best_lower [GROUP];
  logic [GROUP-1:0] best_seen;

  always_comb begin
    int unsigned plane;
    ref_t        margin_scale;
    plane        = int'(stage_plane[6]);
    margin_scale = (ref_t'(1) <<< (KBITS - 1 - plane)) - ref_t'(1);
    for (int lane = 0; lane < LANES; lane++) begin
      if (plane == 0) begin
        score_now[lane] = -(dot_stage[6][lane] <<< (KBITS - 1));
      end else begin
        score_now[lane] = score_ref[wr_slot][lane] + (dot_stage[6][lane] <<< (KBITS - 1 - plane));
      end
      upper_now[lane] = score_now[lane] + positive_sum[lane%GROUP] * margin_scale;
      lower_now[lane] = score_now[lane] + negative_sum[lane%GROUP] * margin_scale;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      score_ref[wr_slot] <= score_now;
    end
  end

  // Largest lower bound of any live pair of the job so far
  ref_t             best_next [GROUP];
  logic [GROUP-1:0] seen_next;

  always_comb begin
    best_next = best_lower;
    seen_next = best_seen;
    for (int lane = 0; lane < LANES; lane++) begin
      if (wr_valid && live_in_6[lane]
          && (!seen_next[lane%GROUP] || lower_now[lane] > best_next[lane%GROUP])) begin
        best_next[lane%GROUP] = lower_now[lane];
        seen_next[lane%GROUP] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start || job_stop) begin
      best_seen <= '0;
    end else begin
      best_lower <= best_next;
      best_seen  <= seen_next;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [LANES-1:0] score_match;
  logic [LANES-1:0] prune_sound;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned row;
      row               = lane % GROUP;
      score_match[lane] = (ref_t'($signed(wr_scores[lane])) == score_now[lane]);
      prune_sound[lane] = !(live_in_6[lane] && !wr_live[lane])
                          || (eta_valid_6[row] && best_seen[row]
                              && ref_t'(upper_now[lane]) < ref_t'(eta_6[row])
                              && ref_t'(eta_6[row]) <= best_lower[row] - $signed({2'b0, offset}));
    end
  end

  // Written scores are the exact partial dot products
  a_score_exact: assert property (wr_valid |-> score_match == '1);

  // A pair is pruned only when its upper bound is below a threshold that is
  // at or below the best lower bound of the job minus the offset, so its
  // exact score is below the maximum minus the offset.
  a_prune_sound: assert property (wr_valid |-> prune_sound == '1);

endmodule

bind bsk_lane_array bsk_soundness_chk #(
  .GROUP(GROUP),
  .H_MAX(H_MAX),
  .KBITS(KBITS)
) u_soundness_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .job_start  (job.start),
  .job_stop   (job.stop),
  .offset     (job.job.desc.offset),
  .h128       (query.h128),
  .query      (query.q),
  .advance    (advance),
  .beat_data  (beat_data),
  .beat_index (beat_index),
  .stage_plane({
    stage_item[8].plane,
    stage_item[7].plane,
    stage_item[6].plane,
    stage_item[5].plane,
    stage_item[4].plane,
    stage_item[3].plane,
    stage_item[2].plane,
    stage_item[1].plane
  }),
  .eta_5      (eta_5),
  .eta_valid_5(eta_valid_5),
  .live_in_6  (live_in_6),
  .wr_valid   (sb.wr_valid),
  .wr_slot    (sb.wr_slot),
  .wr_scores  (sb.wr_scores),
  .wr_live    (sb.wr_live)
);
