// ============================================================================
// bsk_vu_issue.sv : weight record sequencing and pair issue
// ============================================================================

module bsk_vu_issue
  import bsk_pkg::*;
  import bsk_vu_pkg::*;
#(
    parameter int unsigned GROUP   = 8,
    parameter int unsigned QUERY_W = $clog2(GROUP),
    parameter int unsigned PICKS   = 2 * HALF_SLICES
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic head128,

    // Weight records
    input  logic       head_valid,
    input  vu_record_t head,
    output logic       head_pop,

    // Sector buffers
    input  logic               buf_valid,
    input  logic [STAGE_W-1:0] buf_stage,
    input  logic               buf_index,
    output logic               buf_pop,

    // MAC array
    input  logic                              mac_busy,
    input  logic                              rescale_busy,
    output logic                              rescale_start,
    output logic [   GROUP-1:0][W_MANT_W-1:0] rescale_mant,
    output logic [   GROUP-1:0][ W_EXP_W-1:0] rescale_exp,
    output logic [   GROUP-1:0]               rescale_apply,
    output logic                              drain_start,
    input  logic                              drain_done,
    output logic                              pair_valid,
    output logic [  PLANES-1:0][   PICKS-1:0] pair_pick_low,
    output logic [  PLANES-1:0][   PICKS-1:0] pair_pick_high,
    output logic                              pair_use_low,
    output logic                              pair_use_high,
    output logic [ QUERY_W-1:0]               pair_query_low,
    output logic [ QUERY_W-1:0]               pair_query_high,
    output logic [W_MANT_W-1:0]               pair_mant_low,
    output logic [W_MANT_W-1:0]               pair_mant_high,
    output logic [ W_EXP_W-1:0]               pair_exp_low,
    output logic [ W_EXP_W-1:0]               pair_exp_high,

    // Status
    output logic               wait_valid,
    output logic [STAGE_W-1:0] wait_stage,
    output logic               value_stall
);

  localparam int unsigned LANE_W = $clog2(LANES);

  function automatic logic [LANE_W-1:0] first_lane(input logic [LANES-1:0] mask);
    logic [LANE_W-1:0] lane;
    lane = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (mask[i]) begin
        lane = LANE_W'(i);
      end
    end
    return lane;
  endfunction

  // ==========================================================================
  // Record state
  // ==========================================================================

  logic             using_buf;
  logic             draining;
  logic             mask_loaded;
  logic [LANES-1:0] pending;
  logic             quiet;
  logic             is_start;
  logic             is_slot;
  logic             is_end;
  logic             need_pop;
  logic             have_buf;

  assign quiet    = !mac_busy && !rescale_busy && !pair_valid;
  assign is_start = head_valid && !draining && head.kind == REC_TILE_START;
  assign is_slot  = head_valid && !draining && head.kind == REC_SLOT;
  assign is_end   = head_valid && !draining && head.kind == REC_TILE_END;
  assign need_pop = using_buf && (buf_stage != head.stage);
  assign have_buf = buf_valid && (buf_stage == head.stage) && !need_pop;

  // ==========================================================================
  // Pair selection
  // ==========================================================================

  logic [      LANES-1:0] mask;
  logic [     LANE_W-1:0] lane_a;
  logic [     LANE_W-1:0] lane_b;
  logic [      LANES-1:0] mask_after_a;
  logic [      LANES-1:0] partners;
  logic                   second;
  logic [      LANES-1:0] mask_next;
  logic                   issue;
  logic [TOKEN_IDX_W-1:0] token_offset;

  assign mask = mask_loaded ? pending : head.flag;
  assign lane_a = first_lane(mask);
  assign mask_after_a = mask & ~(LANES'(1) << lane_a);

  // The second query of a pair has the other parity, because the MACs keep
  // the accumulators of even and odd queries in separate banks at H = 64
  for (genvar lane = 0; lane < LANES; lane++) begin : g_partner
    assign partners[lane] = mask_after_a[lane] && (1'(lane) != lane_a[0]);
  end

  assign lane_b = first_lane(partners);

  // The record's last pair is told from the mask alone, away from the two
  // lane searches, because the pop reaches the weight buffer's read enable.
  // It is the last when at most one lane is left, or at H = 64 when exactly
  // one even and one odd lane are left.
  logic [LANES/2-1:0] even_lanes;
  logic [LANES/2-1:0] odd_lanes;
  logic               last_pair;

  for (genvar lane = 0; lane < LANES / 2; lane++) begin : g_parity
    assign even_lanes[lane] = mask[2*lane];
    assign odd_lanes[lane]  = mask[2*lane+1];
  end

  assign last_pair = $onehot0(mask) || (!head128 && $onehot(even_lanes) && $onehot(odd_lanes));
  assign second = !head128 && (partners != '0) && (lane_a[QUERY_W-1:0] != lane_b[QUERY_W-1:0]);
  assign mask_next = second ? (mask_after_a & ~(LANES'(1) << lane_b)) : mask_after_a;
  assign issue = is_slot && have_buf && !rescale_busy;
  assign token_offset = head128 ? {1'b0, head.token_base[1:0]} : head.token_base[2:0];

  // ==========================================================================
  // Half rows
  // ==========================================================================

  // The lower 64 MACs serve banks 0 and 1 and the upper 64 banks 2 and 3. At
  // H = 128 both halves take query A. At H = 64 the even query of the pair
  // takes the lower half and the odd one the upper half, so that MAC chunk k
  // always feeds bank k.
  logic                   a_odd;
  logic [TOKEN_IDX_W-1:0] token_a;
  logic [TOKEN_IDX_W-1:0] token_b;
  logic [     LANE_W-1:0] lane_low;
  logic [     LANE_W-1:0] lane_high;
  logic [TOKEN_IDX_W-1:0] slice_low;
  logic [TOKEN_IDX_W-1:0] slice_high;
  logic                   use_low;
  logic                   use_high;

  assign a_odd   = !head128 && lane_a[0];
  assign token_a = token_offset + TOKEN_IDX_W'(lane_a >> QUERY_W);
  assign token_b = token_offset + TOKEN_IDX_W'(lane_b >> QUERY_W);

  always_comb begin
    if (head128) begin
      lane_low   = lane_a;
      lane_high  = lane_a;
      slice_low  = {token_a[1:0], 1'b0};
      slice_high = {token_a[1:0], 1'b1};
      use_low    = 1'b1;
      use_high   = 1'b1;
    end else if (a_odd) begin
      lane_low   = lane_b;
      lane_high  = lane_a;
      slice_low  = token_b;
      slice_high = token_a;
      use_low    = second;
      use_high   = 1'b1;
    end else begin
      lane_low   = lane_a;
      lane_high  = lane_b;
      slice_low  = token_a;
      slice_high = token_b;
      use_low    = 1'b1;
      use_high   = second;
    end
  end

  // The half-row picks are one-hot over both sector buffers and registered
  // once per plane, so that no select drives more than one plane's muxes.
  // dont_touch keeps synthesis from merging the copies.
  logic [PICKS-1:0] pick_low;
  logic [PICKS-1:0] pick_high;

  (* dont_touch = "true" *) logic [PLANES-1:0][PICKS-1:0] pick_low_q;
  (* dont_touch = "true" *) logic [PLANES-1:0][PICKS-1:0] pick_high_q;

  assign pick_low  = PICKS'(1) << {buf_index, slice_low};
  assign pick_high = PICKS'(1) << {buf_index, slice_high};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= issue;
    end
  end

  // Pair fields load every cycle and count only with pair_valid
  always_ff @(posedge clk) begin
    pick_low_q  <= {PLANES{pick_low}};
    pick_high_q <= {PLANES{pick_high}};
  end

  assign pair_pick_low  = pick_low_q;
  assign pair_pick_high = pick_high_q;

  always_ff @(posedge clk) begin
    pair_use_low    <= use_low;
    pair_use_high   <= use_high;
    pair_query_low  <= lane_low[QUERY_W-1:0];
    pair_query_high <= lane_high[QUERY_W-1:0];
    pair_mant_low   <= head.mant[lane_low];
    pair_mant_high  <= head.mant[lane_high];
    pair_exp_low    <= head.expo[lane_low];
    pair_exp_high   <= head.expo[lane_high];
  end

  // ==========================================================================
  // Record sequencing
  // ==========================================================================

  logic start_done;
  logic end_done;

  assign start_done    = is_start && quiet;
  assign end_done      = is_end && !using_buf && (!head.job_last || quiet);

  assign head_pop      = start_done || end_done || (issue && last_pair);
  assign buf_pop       = (is_slot && need_pop) || (is_end && using_buf);
  assign rescale_start = start_done && (|rescale_apply);
  assign drain_start   = end_done && head.job_last;

  for (genvar q = 0; q < GROUP; q++) begin : g_factor
    assign rescale_mant[q]  = head.mant[q];
    assign rescale_exp[q]   = head.expo[q];
    assign rescale_apply[q] = head.flag[q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      using_buf   <= 1'b0;
      mask_loaded <= 1'b0;
      draining    <= 1'b0;
    end else begin
      // One expression instead of an if-else chain, whose exclusive terms
      // leave an x default in the equivalence reference
      using_buf <= !buf_pop && (issue || using_buf);
      if (issue) begin
        mask_loaded <= mask_next != '0;
      end
      if (drain_start) begin
        draining <= 1'b1;
      end else if (drain_done) begin
        draining <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pending <= mask_next;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  assign wait_valid  = is_slot && !have_buf && !need_pop;
  assign wait_stage  = head.stage;
  assign value_stall = wait_valid;

endmodule
