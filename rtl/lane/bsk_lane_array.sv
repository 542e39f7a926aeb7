// ============================================================================
// bsk_lane_array.sv : 32 lanes scoring one scoreboard slot per cycle
// ============================================================================

module bsk_lane_array
  import bsk_pkg::BOUND_W;
  import bsk_pkg::DATA_W;
  import bsk_pkg::KEY_BITS;
  import bsk_pkg::LANES;
  import bsk_pkg::OPEN_TILE_W;
  import bsk_pkg::PLANE_W;
  import bsk_pkg::Q_W;
  import bsk_pkg::SB_SLOT_W;
  import bsk_pkg::SB_STALL_LANES;
  import bsk_pkg::SB_WRITE_COPIES;
  import bsk_pkg::SCORE_W;
  import bsk_pkg::SLOTS_PER_BEAT_MAX;
  import bsk_pkg::THR_W;
  import bsk_pkg::TOKEN_W;
  import bsk_pkg::CONTEXT_W;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned H_MAX = 128,
    parameter int unsigned KBITS = KEY_BITS,
    parameter int unsigned RUN_W = 7
) (
    input  logic                    clk,
    input  logic                    rst_n,
           bsk_job_if.unit          job,
           bsk_query_if.user        query,
           bsk_key_beat_if.lanes    key_beat,
           bsk_sb_port_if.lanes     sb,
           bsk_lb_if.lanes          lb,
           bsk_beat_result_if.lanes beat_result,
    output logic                    idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned TPS = LANES / GROUP;
  localparam int unsigned TPS_LOG = $clog2(TPS);
  localparam int unsigned HALF_TPS = (TPS + 1) / 2;
  localparam int unsigned DOT_BITS = Q_W + $clog2(H_MAX);
  localparam int unsigned SLOTS_MAX = SLOTS_PER_BEAT_MAX;
  localparam int unsigned INDEX_W = $clog2(SLOTS_MAX);
  localparam int unsigned PAD_TOKENS = SLOTS_MAX * TPS;
  localparam int unsigned PAD_W = (PAD_TOKENS * H_MAX > DATA_W) ? PAD_TOKENS * H_MAX : DATA_W;
  localparam int unsigned LAST_PLANE = KBITS - 1;
  localparam int unsigned FIRST_STAGE = 1;
  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned LANE_GROUPS = LANES / SB_STALL_LANES;

  if (TPS != 1 && TPS != 2 && TPS != 4) begin : g_bad_group
    $error("bsk_lane_array: GROUP must give 1, 2 or 4 tokens per slot");
  end

  typedef struct packed {
    logic [SB_SLOT_W-1:0]   slot;
    logic [PLANE_W-1:0]     plane;
    logic [OPEN_TILE_W-1:0] tile;
    logic [RUN_W-1:0]       run;
    logic [3:0]             run_sector;
    logic                   lookahead;
  } item_t;

  // Forwarding distance of an unsettled live mask
  typedef enum logic [1:0] {
    FIX_NONE  = 2'd0,
    FIX_NEXT  = 2'd1,
    FIX_AFTER = 2'd2
  } fix_e;

  // ==========================================================================
  // Beat register and slot issue
  // ==========================================================================

  logic                                  beat_valid;
  logic [     DATA_W-1:0]                beat_data;
  logic [    PLANE_W-1:0]                beat_plane;
  logic [OPEN_TILE_W-1:0]                beat_tile;
  logic [    TOKEN_W-1:0]                beat_token_base;
  logic [  SLOTS_MAX-1:0][SB_SLOT_W-1:0] beat_slots;
  logic [            2:0]                beat_count;
  logic [      RUN_W-1:0]                beat_run;
  logic [            3:0]                beat_run_sector;
  logic                                  beat_lookahead;
  logic [    INDEX_W-1:0]                beat_index;

  logic                                  advance;
  logic [    LANE_GROUPS-1:0]            lane_advance;
  logic                                  shared_advance;
  logic                                  beat_last;
  logic                                  beat_take;

  // Control and stage registers follow sb.stall. The lane datapath follows
  // the scoreboard's copies of it, one per group of lanes, and the per-query
  // registers follow their own copy.
  assign advance = !sb.stall;
  assign lane_advance = ~sb.stall_lanes;
  assign shared_advance = !sb.stall_shared;
  assign beat_last = ({1'b0, beat_index} + 3'd1 >= beat_count);
  assign beat_take = key_beat.valid && key_beat.ready;

  assign key_beat.ready = query.valid && !job.stop && (!beat_valid || (advance && beat_last));

  // Each group of lanes selects its key bits with its own one-hot copy of
  // the beat index, split by head size, so that the select reaches the first
  // sums of the lane tree through one AND-OR level and no decoder.
  (* dont_touch = "true" *) logic [LANE_GROUPS-1:0][SLOTS_MAX-1:0] select_h128_lanes;
  (* dont_touch = "true" *) logic [LANE_GROUPS-1:0][SLOTS_MAX-1:0] select_h64_lanes;

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      beat_valid <= 1'b0;
      beat_index <= '0;
    end else if (beat_take) begin
      beat_valid <= 1'b1;
      beat_index <= '0;
    end else if (beat_valid && advance) begin
      beat_valid <= !beat_last;
      beat_index <= beat_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < LANE_GROUPS; group++) begin
      if (!rst_n || job.stop || beat_take) begin
        select_h128_lanes[group] <= SLOTS_MAX'(query.h128);
        select_h64_lanes[group]  <= SLOTS_MAX'(!query.h128);
      end else if (beat_valid && advance) begin
        select_h128_lanes[group] <= {select_h128_lanes[group][SLOTS_MAX-2:0], 1'b0};
        select_h64_lanes[group]  <= {select_h64_lanes[group][SLOTS_MAX-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      beat_data       <= key_beat.data;
      beat_plane      <= key_beat.plane;
      beat_tile       <= key_beat.tile;
      beat_token_base <= key_beat.token_base;
      beat_slots      <= key_beat.slots;
      beat_count      <= key_beat.slot_count;
      beat_run        <= key_beat.run;
      beat_run_sector <= key_beat.run_sector;
      beat_lookahead  <= key_beat.lookahead;
    end
  end

  // Key bits of each lane's token
  logic [PAD_W-1:0]            padded_data;
  logic [LANES-1:0][H_MAX-1:0] key_bits;

  assign padded_data = PAD_W'(beat_data);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      key_bits[lane] = '0;
      for (int index = 0; index < SLOTS_MAX; index++) begin
        for (int h = 0; h < H_MAX; h++) begin
          key_bits[lane][h] = key_bits[lane][h]
              | (select_h128_lanes[lane/SB_STALL_LANES][index]
                 & padded_data[(index*TPS+lane/GROUP)*H_MAX+h]);
          if (h < H_MAX / 2) begin
            key_bits[lane][h] = key_bits[lane][h]
                | (select_h64_lanes[lane/SB_STALL_LANES][index]
                   & padded_data[(index*TPS+lane/GROUP)*(H_MAX/2)+h]);
          end
        end
      end
    end
  end

  // Initial live pairs from the causal limits
  logic [TOKEN_W-1:0] slot_token;
  logic [  LANES-1:0] visible;

  assign slot_token = beat_token_base + (TOKEN_W'(beat_index) << TPS_LOG);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      visible[lane] = (CONTEXT_W'(slot_token) + CONTEXT_W'(lane / GROUP))
                      < query.visible_end[lane%GROUP];
    end
  end

  item_t issue_item;

  always_comb begin
    issue_item.slot       = beat_slots[beat_index];
    issue_item.plane      = beat_plane;
    issue_item.tile       = beat_tile;
    issue_item.run        = beat_run;
    issue_item.run_sector = beat_run_sector;
    issue_item.lookahead  = beat_lookahead;
  end

  // ==========================================================================
  // Stage control
  // ==========================================================================

  logic  [LAST_STAGE:FIRST_STAGE] stage_valid;
  item_t                          stage_item  [LAST_STAGE:FIRST_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[LAST_STAGE-1:FIRST_STAGE], beat_valid};
    end
  end

  // The write slot is a copy of stage 6's slot, so that the scoreboard
  // macros' address pins do not load the forwarding compares. The
  // scoreboard takes one further copy for each column group of its banks.
  // The read slot is likewise a copy of stage 1's slot, whose bank bit
  // selects the read address of both banks.
  (* dont_touch = "true" *) logic [SB_SLOT_W-1:0] write_slot;
  (* dont_touch = "true" *) logic [SB_WRITE_COPIES-1:0][SB_SLOT_W-1:0] write_slot_copy;
  (* dont_touch = "true" *) logic [SB_SLOT_W-1:0] read_slot;

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_item[FIRST_STAGE] <= issue_item;
      for (int stage = FIRST_STAGE + 1; stage <= LAST_STAGE; stage++) begin
        stage_item[stage] <= stage_item[stage-1];
      end
      write_slot      <= stage_item[5].slot;
      write_slot_copy <= {SB_WRITE_COPIES{stage_item[5].slot}};
      read_slot       <= issue_item.slot;
    end
  end

  assign idle = !beat_valid && (stage_valid == '0);

  // ==========================================================================
  // Stages 1 to 3, masked adder trees
  // ==========================================================================

  logic signed [DOT_BITS-1:0] dot[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bsk_lane_tree #(
        .H_MAX(H_MAX)
    ) u_tree (
        .clk     (clk),
        .advance (lane_advance[lane/SB_STALL_LANES]),
        .key_bits(key_bits[lane]),
        .q       (query.q[lane%GROUP]),
        .dot     (dot[lane])
    );
  end

  logic [LANES-1:0] visible_1;
  logic [LANES-1:0] visible_2;
  logic [LANES-1:0] visible_3;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_advance[lane/SB_STALL_LANES]) begin
        visible_1[lane] <= visible[lane];
        visible_2[lane] <= visible_1[lane];
        visible_3[lane] <= visible_2[lane];
      end
    end
  end

  // ==========================================================================
  // Scoreboard read
  // ==========================================================================

  // The read is issued from stage 1 and its data is kept in stage 2 while
  // the pipeline stalls, because a retirement read replaces the RAM output.
  logic                      read_return;
  logic signed [SCORE_W-1:0] old_score_2 [LANES];
  logic        [  LANES-1:0] old_live_2;
  logic signed [SCORE_W-1:0] old_score_3 [LANES];
  logic        [  LANES-1:0] old_live_3;

  // The request is a register of its own, equal to a valid stage 1 above
  // plane 0, and leaves the stall to the read valid. The scoreboard selects
  // the RAM address from the request alone.
  logic read_request;

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      read_request <= 1'b0;
    end else if (advance) begin
      read_request <= beat_valid && (beat_plane != '0);
    end
  end

  assign sb.rd_request = read_request;
  assign sb.rd_valid   = read_request && advance && !job.stop;
  assign sb.rd_slot    = read_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      read_return <= 1'b0;
    end else begin
      read_return <= sb.rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (read_return && !lane_advance[lane/SB_STALL_LANES]) begin
        old_score_2[lane] <= $signed(sb.rd_scores[lane]);
        old_live_2[lane]  <= sb.rd_live[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_advance[lane/SB_STALL_LANES]) begin
        old_score_3[lane] <= read_return ? $signed(sb.rd_scores[lane]) : old_score_2[lane];
        old_live_3[lane]  <= read_return ? sb.rd_live[lane] : old_live_2[lane];
      end
    end
  end

  // ==========================================================================
  // Stage 4, accumulate
  // ==========================================================================

  logic signed [SCORE_W-1:0] score_4      [LANES];
  logic signed [SCORE_W-1:0] score_5      [LANES];
  logic signed [SCORE_W-1:0] score_6      [LANES];
  logic signed [SCORE_W-1:0] score_7      [LANES];
  logic signed [SCORE_W-1:0] score_8      [LANES];
  logic        [  LANES-1:0] live_4;
  logic        [  LANES-1:0] live_5;
  logic        [  LANES-1:0] live_out_6;
  logic        [  LANES-1:0] live_out_7;
  logic        [  LANES-1:0] live_out_8;
  fix_e                      fix_4;
  fix_e                      fix_5;

  // Own writes still in the pipeline win over the RAM. Stages 4 to 8 hold
  // every write that the stage 1 read missed, so any number of beats of one
  // slot may follow each other. The nearest one ahead is the newest, and a
  // live mask it has not yet pruned is completed at stage 5 by the recorded
  // distance, which carries the prunes of all older beats with it.
  logic signed [SCORE_W-1:0] prior_score  [LANES];
  logic        [  LANES-1:0] prior_live;
  fix_e                      prior_fix;
  logic                      plane_zero_3;

  function automatic logic same_slot(input int unsigned stage);
    return stage_valid[stage] && (stage_item[stage].slot == stage_item[3].slot);
  endfunction

  assign plane_zero_3 = (stage_item[3].plane == '0);

  always_comb begin
    prior_fix = FIX_NONE;
    if (plane_zero_3) begin
      prior_score = '{default: '0};
      prior_live  = visible_3;
    end else if (same_slot(4)) begin
      prior_score = score_4;
      prior_live  = live_4;
      prior_fix   = FIX_NEXT;
    end else if (same_slot(5)) begin
      prior_score = score_5;
      prior_live  = live_5;
      prior_fix   = FIX_AFTER;
    end else if (same_slot(6)) begin
      prior_score = score_6;
      prior_live  = live_out_6;
    end else if (same_slot(7)) begin
      prior_score = score_7;
      prior_live  = live_out_7;
    end else if (same_slot(8)) begin
      prior_score = score_8;
      prior_live  = live_out_8;
    end else begin
      prior_score = old_score_3;
      prior_live  = old_live_3;
    end
  end

  // Sign plane weighs -2^(KBITS-1), plane k weighs 2^(KBITS-1-k)
  logic [PLANE_W-1:0] shift_3;

  assign shift_3 = PLANE_W'(LAST_PLANE) - stage_item[3].plane;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_advance[lane/SB_STALL_LANES]) begin
        logic signed [SCORE_W-1:0] weighted;
        weighted = SCORE_W'(dot[lane]) <<< shift_3;
        score_4[lane] <= plane_zero_3 ? -weighted : prior_score[lane] + weighted;
        live_4[lane]  <= prior_live[lane];
      end
    end
    if (shared_advance) begin
      fix_4 <= prior_fix;
    end
  end

  // Margins of the plane, per query
  logic signed [BOUND_W-1:0] ub_margin_4[GROUP];
  logic signed [BOUND_W-1:0] lb_margin_4[GROUP];

  always_ff @(posedge clk) begin
    if (shared_advance) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        ub_margin_4[query_index] <= '0;
        lb_margin_4[query_index] <= '0;
        for (int plane = 0; plane < KBITS; plane++) begin
          if (stage_item[3].plane == PLANE_W'(plane)) begin
            ub_margin_4[query_index] <= $signed(query.ub_margin[query_index][plane]);
            lb_margin_4[query_index] <= $signed(query.lb_margin[query_index][plane]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage 5, bounds
  // ==========================================================================

  logic signed [BOUND_W-1:0] upper_5     [LANES];
  logic signed [BOUND_W-1:0] lower_5     [LANES];
  logic signed [  THR_W-1:0] eta_5       [GROUP];
  logic        [  GROUP-1:0] eta_valid_5;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_advance[lane/SB_STALL_LANES]) begin
        upper_5[lane] <= BOUND_W'(score_4[lane]) + ub_margin_4[lane%GROUP];
        lower_5[lane] <= BOUND_W'(score_4[lane]) + lb_margin_4[lane%GROUP];
        score_5[lane] <= score_4[lane];
        live_5[lane]  <= live_4[lane];
      end
    end
    if (shared_advance) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        eta_5[query_index]       <= $signed(lb.eta[stage_item[4].tile][query_index]);
        eta_valid_5[query_index] <= lb.eta_valid[stage_item[4].tile][query_index];
      end
      fix_5 <= fix_4;
    end
  end

  // ==========================================================================
  // Stage 6, prune compare and write
  // ==========================================================================

  // A lookahead beat took its live mask before the previous plane pruned.
  // That beat is now exactly the recorded distance ahead, so its result is
  // applied here.
  logic [LANES-1:0] live_in_5;
  logic [LANES-1:0] pruned_5;
  logic [LANES-1:0] sure_5;
  logic [LANES-1:0] live_in_6;
  logic [LANES-1:0] sure_6;
  logic signed [BOUND_W-1:0] lower_6[LANES];

  always_comb begin
    unique case (fix_5)
      FIX_NEXT:  live_in_5 = live_5 & live_out_6;
      FIX_AFTER: live_in_5 = live_5 & live_out_7;
      default:   live_in_5 = live_5;
    endcase
    for (int lane = 0; lane < LANES; lane++) begin
      pruned_5[lane] = eta_valid_5[lane%GROUP] && (THR_W'(upper_5[lane]) < eta_5[lane%GROUP]);
    end
    // A pair is sure when its lower bound has reached its tile's threshold,
    // so the scheduler may fetch its sector further ahead. A query without a
    // threshold yet gives no sure pair.
    for (int lane = 0; lane < LANES; lane++) begin
      sure_5[lane] = live_in_5[lane] && eta_valid_5[lane%GROUP]
                  && (THR_W'(lower_5[lane]) >= eta_5[lane%GROUP]);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_advance[lane/SB_STALL_LANES]) begin
        live_in_6[lane]  <= live_in_5[lane];
        live_out_6[lane] <= live_in_5[lane] && !pruned_5[lane];
        sure_6[lane]     <= sure_5[lane];
        score_6[lane]    <= score_5[lane];
        lower_6[lane]    <= lower_5[lane];
      end
    end
  end

  assign sb.wr_valid     = stage_valid[6] && advance && !job.stop;
  assign sb.wr_slot      = write_slot;
  assign sb.wr_slot_copy = write_slot_copy;
  assign sb.wr_live      = live_out_6;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sb.wr_scores[lane] = score_6[lane];
    end
  end

  // ==========================================================================
  // Stages 7 and 8: lower-bound maxima per query
  // ==========================================================================

  logic signed [BOUND_W-1:0] pair_bound_7  [   GROUP] [HALF_TPS];
  logic        [  GROUP-1:0] pair_present_7[HALF_TPS];
  logic                      slot_live_7;
  logic                      slot_sure_7;
  logic signed [BOUND_W-1:0] bound_8       [   GROUP];
  logic        [  GROUP-1:0] present_8;
  logic                      slot_live_8;
  logic                      slot_sure_8;

  always_ff @(posedge clk) begin
    if (shared_advance) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        for (int pair = 0; pair < HALF_TPS; pair++) begin
          logic signed [BOUND_W-1:0] first_bound;
          logic signed [BOUND_W-1:0] second_bound;
          logic                      first_live;
          logic                      second_live;
          first_bound  = lower_6[2*pair*GROUP+query_index];
          first_live   = live_in_6[2*pair*GROUP+query_index];
          second_bound = first_bound;
          second_live  = 1'b0;
          if (2 * pair + 1 < TPS) begin
            second_bound = lower_6[(2*pair+1)*GROUP+query_index];
            second_live  = live_in_6[(2*pair+1)*GROUP+query_index];
          end
          pair_bound_7[query_index][pair] <= (second_live && (!first_live || second_bound > first_bound))
                                             ? second_bound : first_bound;
          pair_present_7[pair][query_index] <= first_live || second_live;
        end
      end
      slot_live_7 <= (live_out_6 != '0);
      slot_sure_7 <= (sure_6 != '0);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_advance[lane/SB_STALL_LANES]) begin
        score_7[lane]    <= score_6[lane];
        live_out_7[lane] <= live_out_6[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shared_advance) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        logic signed [BOUND_W-1:0] best;
        logic                      found;
        best  = pair_bound_7[query_index][0];
        found = pair_present_7[0][query_index];
        for (int pair = 1; pair < HALF_TPS; pair++) begin
          if (pair_present_7[pair][query_index]
              && (!found || pair_bound_7[query_index][pair] > best)) begin
            best = pair_bound_7[query_index][pair];
          end
          found = found || pair_present_7[pair][query_index];
        end
        bound_8[query_index]   <= best;
        present_8[query_index] <= found;
      end
      slot_live_8 <= slot_live_7;
      slot_sure_8 <= slot_sure_7;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_advance[lane/SB_STALL_LANES]) begin
        score_8[lane]    <= score_7[lane];
        live_out_8[lane] <= live_out_7[lane];
      end
    end
  end

  // ==========================================================================
  // Lower bounds and beat results
  // ==========================================================================

  assign lb.lb_valid   = stage_valid[8] && advance && !job.stop;
  assign lb.lb_tile    = stage_item[8].tile;
  assign lb.lb_present = present_8;

  always_comb begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      lb.lb[query_index] = bound_8[query_index];
    end
  end

  assign beat_result.valid      = stage_valid[8] && advance && !job.stop;
  assign beat_result.run        = stage_item[8].run;
  assign beat_result.run_sector = stage_item[8].run_sector;
  assign beat_result.plane      = stage_item[8].plane;
  assign beat_result.live       = slot_live_8;
  assign beat_result.finished   = slot_live_8 && (stage_item[8].plane == PLANE_W'(LAST_PLANE));
  assign beat_result.sure       = slot_sure_8;
  assign beat_result.lookahead  = stage_item[8].lookahead;

endmodule
