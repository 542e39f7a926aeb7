// ============================================================================
// bsk_lane_bound_fv.sv : one lane's bounds and prune decisions, by induction
// ============================================================================

module bsk_lane_bound_fv
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP  = 8,
  parameter int unsigned H      = 4,
  parameter int unsigned KBITS  = 4,
  parameter int unsigned LANE   = 0
) (
  input  logic                                      clk,
  input  logic                                      rst_n,

  // Job constants, taken while rst_n is low
  input  logic signed [GROUP-1:0][H-1:0][Q_W-1:0]   query_in,
  input  logic [1:0][H-1:0][KBITS-1:0]              key_in,
  input  logic [GROUP-1:0][CONTEXT_W-1:0]           visible_end_in,
  input  logic signed [1:0][THR_W-1:0]              floor_in,
  input  logic [1:0][SB_SLOT_W-1:0]                 slot_id_in,
  input  logic [OPEN_TILE_W-1:0]                    tile_base_in,
  input  logic                                      two_tiles_in,
  input  logic                                      paired_in,
  input  logic                                      lookahead_in,

  // Choices made every cycle
  input  logic                                      beat_go,
  input  logic                                      beat_sector,
  input  logic                                      stall_in,
  input  logic signed [1:0][THR_W-1:0]              eta_in,
  input  logic [1:0]                                eta_valid_in,
  input  logic signed [SCORE_W-1:0]                 junk_score,
  input  logic                                      junk_live
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned TPS         = LANES / GROUP;
  localparam int unsigned ROW         = LANE % GROUP;
  localparam int unsigned POSITION    = LANE / GROUP;
  localparam int unsigned RUN_W       = 6;
  localparam int unsigned COUNT_W     = 4;
  localparam int unsigned FIRST_W     = Q_W + $clog2(H);

  // ==========================================================================
  // Reset and job constants
  // ==========================================================================

  logic first_cycle    = 1'b1;
  logic reset_released = 1'b0;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst_n) begin
      reset_released <= 1'b1;
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (reset_released) begin
      assume (rst_n);
    end
  end

  logic signed [GROUP-1:0][H-1:0][Q_W-1:0] query_value;
  logic        [1:0][H-1:0][KBITS-1:0]     key_value;
  logic        [GROUP-1:0][CONTEXT_W-1:0]  visible_end;
  logic signed [THR_W-1:0]                 floor_value[2];
  logic        [1:0][SB_SLOT_W-1:0]        slot_id;
  logic        [OPEN_TILE_W-1:0]           tile_base;
  logic                                    two_tiles;
  logic                                    paired;
  logic                                    lookahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_value <= query_in;
      key_value   <= key_in;
      visible_end <= visible_end_in;
      floor_value <= '{floor_in[0], floor_in[1]};
      slot_id     <= slot_id_in;
      tile_base   <= tile_base_in;
      two_tiles   <= two_tiles_in;
      paired      <= paired_in;
      lookahead   <= lookahead_in;
    end
  end

  always_comb begin
    assume (slot_id[0] != slot_id[1]);
    assume (!(paired && two_tiles));
  end

  logic [1:0][OPEN_TILE_W-1:0] tile_index;

  assign tile_index[0] = tile_base;
  assign tile_index[1] = two_tiles ? tile_base + 1'b1 : tile_base;

  // ==========================================================================
  // Reference values of the watched lane
  // ==========================================================================

  // Slot s holds token s * TPS + POSITION of the lane, so each slot gives
  // the lane exactly one pair: query ROW against that token.
  logic signed [FIRST_W-1:0] plane_dot    [2][KBITS];
  logic signed [SCORE_W-1:0] partial      [2][KBITS];
  logic signed [SCORE_W-1:0] exact        [2];
  logic        [        1:0] visible;
  logic        [        1:0] safe;
  logic signed [BOUND_W-1:0] ub_margin_ref[KBITS];
  logic signed [BOUND_W-1:0] lb_margin_ref[KBITS];

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic signed [SCORE_W-1:0] total;
      total = '0;
      for (int plane = 0; plane < KBITS; plane++) begin
        logic signed [FIRST_W-1:0] dot;
        dot = '0;
        for (int h = 0; h < H; h++) begin
          if (key_value[slot][h][KBITS-1-plane]) begin
            dot = dot + FIRST_W'($signed(query_value[ROW][h]));
          end
        end
        plane_dot[slot][plane] = dot;
        if (plane == 0) begin
          total = -(SCORE_W'(dot) <<< (KBITS - 1));
        end else begin
          total = total + (SCORE_W'(dot) <<< (KBITS - 1 - plane));
        end
        partial[slot][plane] = total;
      end
      exact[slot]   = total;
      visible[slot] = CONTEXT_W'(slot * TPS + POSITION) < visible_end[ROW];
      safe[slot]    = visible[slot] && exact[slot] >= floor_value[two_tiles ? slot : 0];
    end
  end

  logic signed [GROUP-1:0][QSUM_W-1:0]             positive_sum;
  logic signed [GROUP-1:0][QSUM_W-1:0]             negative_sum;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] ub_margin;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] lb_margin;

  always_comb begin
    for (int row = 0; row < GROUP; row++) begin
      positive_sum[row] = '0;
      negative_sum[row] = '0;
      for (int h = 0; h < H; h++) begin
        if ($signed(query_value[row][h]) < 0) begin
          negative_sum[row] = negative_sum[row] + QSUM_W'($signed(query_value[row][h]));
        end else begin
          positive_sum[row] = positive_sum[row] + QSUM_W'($signed(query_value[row][h]));
        end
      end
      for (int plane = 0; plane < KBITS; plane++) begin
        ub_margin[row][plane] = (BOUND_W'($signed(positive_sum[row])) <<< (KBITS - 1 - plane))
                                - BOUND_W'($signed(positive_sum[row]));
        lb_margin[row][plane] = (BOUND_W'($signed(negative_sum[row])) <<< (KBITS - 1 - plane))
                                - BOUND_W'($signed(negative_sum[row]));
      end
    end
    for (int plane = 0; plane < KBITS; plane++) begin
      ub_margin_ref[plane] = $signed(ub_margin[ROW][plane]);
      lb_margin_ref[plane] = $signed(lb_margin[ROW][plane]);
    end
  end

  // The margin lemma, proved on its own for every query and key, bounds
  // each exact score by the partial score of any plane plus its margins
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      for (int plane = 0; plane < KBITS; plane++) begin
        assume ($signed(BOUND_W'(partial[slot][plane])) + lb_margin_ref[plane] <= exact[slot]);
        assume (exact[slot] <= $signed(BOUND_W'(partial[slot][plane])) + ub_margin_ref[plane]);
      end
    end
  end

  // ==========================================================================
  // Lane array under proof
  // ==========================================================================

  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  bsk_job_if job ();

  assign job.start = rst_n && !started;
  assign job.stop  = 1'b0;
  assign job.job   = '0;

  bsk_query_if #(
    .GROUP(GROUP),
    .H    (H),
    .KBITS(KBITS)
  ) query ();
  bsk_key_beat_if #(.RUN_W(RUN_W)) key_beat ();
  bsk_sb_port_if sb ();
  bsk_lb_if #(.GROUP(GROUP)) lb ();
  bsk_beat_result_if #(.RUN_W(RUN_W)) beat_result ();

  logic lanes_idle;

  bsk_lane_array #(
    .GROUP(GROUP),
    .H_MAX(H),
    .KBITS(KBITS),
    .RUN_W(RUN_W)
  ) u_lane_array (
    .clk        (clk),
    .rst_n      (rst_n),
    .job        (job),
    .query      (query),
    .key_beat   (key_beat),
    .sb         (sb),
    .lb         (lb),
    .beat_result(beat_result),
    .idle       (lanes_idle)
  );

  always_comb begin
    query.valid       = rst_n && started;
    query.h128        = 1'b1;
    query.q           = query_value;
    query.visible_end = visible_end;
    query.visible_max = '0;
    query.ub_margin   = ub_margin;
    query.lb_margin   = lb_margin;
  end

  // Every threshold of a tile is at or below the floor of its tile order
  always_comb begin
    for (int tile = 0; tile < OPEN_TILES; tile++) begin
      int unsigned order;
      order = (two_tiles && OPEN_TILE_W'(tile) == tile_index[1]) ? 1 : 0;
      for (int row = 0; row < GROUP; row++) begin
        lb.eta[tile][row]       = eta_in[order];
        lb.eta_valid[tile][row] = eta_valid_in[order];
      end
    end
  end

  always_comb begin
    for (int order = 0; order < 2; order++) begin
      if (eta_valid_in[order]) begin
        assume ($signed(eta_in[order]) <= $signed(floor_value[order]));
      end
    end
  end

  // ==========================================================================
  // Views of the pipeline
  // ==========================================================================

  logic [8:1]                  stage_valid;
  logic [8:1][1:0]             stage_slot_ok;
  logic [8:1]                  stage_slot;
  logic [8:1][PLANE_W-1:0]     stage_plane;
  logic [8:1][OPEN_TILE_W-1:0] stage_tile;

  always_comb begin
    for (int stage = 1; stage <= 8; stage++) begin
      stage_valid[stage]   = u_lane_array.stage_valid[stage];
      stage_slot[stage]    = (u_lane_array.stage_item[stage].slot == slot_id[1]);
      stage_slot_ok[stage] = (u_lane_array.stage_item[stage].slot == slot_id[0])
                             || (u_lane_array.stage_item[stage].slot == slot_id[1]);
      stage_plane[stage]   = u_lane_array.stage_item[stage].plane;
      stage_tile[stage]    = u_lane_array.stage_item[stage].tile;
    end
  end

  // Items of each slot still in the beat register
  logic [1:0] beat_holds;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      beat_holds[slot] = 1'b0;
      for (int index = 0; index < 2; index++) begin
        if (u_lane_array.beat_valid
            && index >= int'(u_lane_array.beat_index)
            && index < int'(u_lane_array.beat_count)
            && u_lane_array.beat_slots[index] == slot_id[slot]) begin
          beat_holds[slot] = 1'b1;
        end
      end
    end
  end

  // Item counts per slot: all in the lanes, those not yet written, and
  // those younger than each stage
  logic [1:0][COUNT_W-1:0]       held;
  logic [1:0][COUNT_W-1:0]       unwritten;
  logic [8:1][1:0][COUNT_W-1:0]  younger;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic [COUNT_W-1:0] count;
      count = COUNT_W'(beat_holds[slot]);
      for (int stage = 1; stage <= 8; stage++) begin
        younger[stage][slot] = count;
        if (stage_valid[stage] && stage_slot[stage] == 1'(slot)) begin
          count = count + 1'b1;
        end
        if (stage == 6) begin
          unwritten[slot] = count;
        end
      end
      held[slot] = count;
    end
  end

  // Same-slot items ahead of stage 2 and stage 3, inside the forwarding reach
  logic [COUNT_W-1:0] ahead_2;
  logic [COUNT_W-1:0] ahead_3;

  always_comb begin
    ahead_2 = '0;
    ahead_3 = '0;
    for (int stage = 3; stage <= 7; stage++) begin
      if (stage_valid[stage] && stage_slot[stage] == stage_slot[2]) begin
        ahead_2 = ahead_2 + 1'b1;
      end
    end
    for (int stage = 4; stage <= 8; stage++) begin
      if (stage_valid[stage] && stage_slot[stage] == stage_slot[3]) begin
        ahead_3 = ahead_3 + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Key beats
  // ==========================================================================

  logic [1:0][COUNT_W-1:0] next_plane;
  logic [1:0][COUNT_W-1:0] sent;
  logic [1:0][COUNT_W-1:0] written;
  logic                    beat_valid;
  logic                    beat_which;
  logic [PLANE_W-1:0]      beat_plane;
  logic                    take;
  logic [COUNT_W-1:0]      flight_limit;

  assign take         = beat_valid && key_beat.ready;
  assign flight_limit = lookahead ? COUNT_W'(2) : COUNT_W'(1);

  always_comb begin
    sent[0] = next_plane[0];
    sent[1] = paired ? next_plane[0] : next_plane[1];
  end

  // The scheduler counts a beat in flight until its last result. Counting
  // the items held in the lanes gives the same number on every reachable
  // state, and it needs no invariant of its own.
  logic [1:0][COUNT_W-1:0] plane_after;
  logic                    pick_valid;
  logic                    sector_full;

  always_comb begin
    plane_after = next_plane;
    if (take) begin
      plane_after[beat_which] = next_plane[beat_which] + 1'b1;
    end
    sector_full = paired ? (held[0] >= flight_limit || held[1] >= flight_limit)
                         : (held[beat_sector] >= flight_limit);
    pick_valid = query.valid && beat_go && !beat_valid
                 && (!paired || !beat_sector)
                 && (plane_after[beat_sector] < COUNT_W'(KBITS))
                 && !sector_full;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_which <= 1'b0;
      beat_plane <= '0;
      next_plane <= '0;
    end else begin
      next_plane <= plane_after;
      if (take) begin
        beat_valid <= 1'b0;
      end
      if (pick_valid) begin
        beat_valid <= 1'b1;
        beat_which <= beat_sector;
        beat_plane <= PLANE_W'(plane_after[beat_sector]);
      end
    end
  end

  always_comb begin
    key_beat.valid      = beat_valid;
    key_beat.plane      = beat_plane;
    key_beat.tile       = tile_index[beat_which];
    key_beat.token_base = paired ? '0 : TOKEN_W'(beat_which) * TOKEN_W'(TPS);
    key_beat.slots      = '0;
    key_beat.slot_count = paired ? 3'd2 : 3'd1;
    key_beat.run        = RUN_W'(beat_which);
    key_beat.run_sector = '0;
    key_beat.lookahead  = (held[beat_which] != '0);
    key_beat.data       = '0;
    if (paired) begin
      key_beat.slots[0] = slot_id[0];
      key_beat.slots[1] = slot_id[1];
      for (int slot = 0; slot < 2; slot++) begin
        for (int h = 0; h < H; h++) begin
          key_beat.data[(slot*TPS+POSITION)*H+h] = key_value[slot][h][KBITS-1-int'(beat_plane)];
        end
      end
    end else begin
      key_beat.slots[0] = slot_id[beat_which];
      for (int h = 0; h < H; h++) begin
        key_beat.data[POSITION*H+h] = key_value[beat_which][h][KBITS-1-int'(beat_plane)];
      end
    end
  end

  // ==========================================================================
  // Scoreboard model, the watched lane only
  // ==========================================================================

  // The other lanes read zero. No lane reads another lane's word, so the
  // watched lane sees the same values as with a full scoreboard.
  logic signed [1:0][SCORE_W-1:0] store_score;
  logic        [1:0]              store_live;
  logic                           write_slot;
  logic                           read_slot;

  assign write_slot = (sb.wr_slot == slot_id[1]);
  assign read_slot  = (sb.rd_slot == slot_id[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (sb.wr_valid) begin
      written[write_slot] <= written[write_slot] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sb.wr_valid) begin
      store_score[write_slot] <= sb.wr_scores[LANE];
      store_live[write_slot]  <= sb.wr_live[LANE];
    end
  end

  logic signed [SCORE_W-1:0] read_score;
  logic                      read_live;
  logic                      read_good;
  logic                      read_from;
  logic [COUNT_W-1:0]        read_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_good <= 1'b0;
    end else begin
      read_good <= sb.rd_valid;
    end
  end

  // A retirement read in a stall cycle replaces the output with any word
  always_ff @(posedge clk) begin
    if (sb.rd_valid) begin
      read_score   <= store_score[read_slot];
      read_live    <= store_live[read_slot];
      read_from    <= read_slot;
      read_written <= written[read_slot];
    end else if (sb.stall) begin
      read_score <= junk_score;
      read_live  <= junk_live;
    end
  end

  always_comb begin
    sb.rd_scores       = '0;
    sb.rd_live         = '0;
    sb.rd_scores[LANE] = read_score;
    sb.rd_live[LANE]   = read_live;
  end

  logic stall_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_last <= 1'b0;
    end else begin
      stall_last <= sb.stall;
    end
  end

  // The scoreboard's registered copies of the stall equal the stall
  assign sb.stall        = rst_n && stall_in && !stall_last;
  assign sb.stall_lanes  = {(LANES / SB_STALL_LANES) {sb.stall}};
  assign sb.stall_shared = sb.stall;

  // Write counts of the read data kept in stages 2 and 3
  logic               held_from_2;
  logic [COUNT_W-1:0] held_written_2;
  logic               held_from_3;
  logic [COUNT_W-1:0] held_written_3;
  logic               data_from_2;
  logic [COUNT_W-1:0] data_written_2;
  logic signed [SCORE_W-1:0] data_score_2;
  logic               data_live_2;

  always_ff @(posedge clk) begin
    if (u_lane_array.read_return && !u_lane_array.advance) begin
      held_from_2    <= read_from;
      held_written_2 <= read_written;
    end
    if (u_lane_array.advance) begin
      held_from_3    <= u_lane_array.read_return ? read_from : held_from_2;
      held_written_3 <= u_lane_array.read_return ? read_written : held_written_2;
    end
  end

  always_comb begin
    data_from_2    = u_lane_array.read_return ? read_from : held_from_2;
    data_written_2 = u_lane_array.read_return ? read_written : held_written_2;
    data_score_2   = u_lane_array.read_return ? read_score : u_lane_array.old_score_2[LANE];
    data_live_2    = u_lane_array.read_return ? read_live : u_lane_array.old_live_2[LANE];
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  function automatic logic score_is(input logic signed [SCORE_W-1:0] score,
                                    input logic signed [SCORE_W-1:0] reference);
    return score == reference;
  endfunction

  logic checking;

  assign checking = rst_n && !first_cycle;

  // Bracketing: LB_k <= S <= UB_k at every plane, and every written score is
  // the exact partial score of its plane
  always_comb begin
    if (checking && stage_valid[5]) begin
      assert ($signed(u_lane_array.lower_5[LANE]) <= exact[stage_slot[5]]);
      assert (exact[stage_slot[5]] <= $signed(u_lane_array.upper_5[LANE]));
    end
    if (checking && stage_valid[6]) begin
      assert ($signed(u_lane_array.lower_6[LANE]) <= exact[stage_slot[6]]);
    end
    if (checking && sb.wr_valid) begin
      assert (score_is(sb.wr_scores[LANE], partial[write_slot][stage_plane[6]]));
    end
  end

  // A pair at or above the floor of its tile order is never written dead,
  // and a pair handed on as live is visible
  always_comb begin
    if (checking && sb.wr_valid && safe[write_slot]) begin
      assert (sb.wr_live[LANE]);
    end
    if (checking && stage_valid[6] && u_lane_array.live_in_6[LANE]) begin
      assert (visible[stage_slot[6]]);
    end
    if (checking && stage_valid[6]) begin
      assert (!u_lane_array.live_out_6[LANE] || u_lane_array.live_in_6[LANE]);
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

  // Scheduler and beat register
  always_comb begin
    if (checking) begin
      assert (!beat_valid || beat_plane == PLANE_W'(next_plane[beat_which]));
      assert (!beat_valid || next_plane[beat_which] < COUNT_W'(KBITS));
      assert (!(beat_valid && paired && beat_which));
      if (beat_valid) begin
        assert (paired ? (held[0] < flight_limit && held[1] < flight_limit)
                       : held[beat_which] < flight_limit);
      end
      for (int slot = 0; slot < 2; slot++) begin
        assert (sent[slot] <= COUNT_W'(KBITS));
        assert (held[slot] <= flight_limit);
        assert (written[slot] <= sent[slot]);
        assert (written[slot] + unwritten[slot] == sent[slot]);
        if (written[slot] != '0) begin
          assert (score_is(store_score[slot], partial[slot][written[slot]-1'b1]));
          assert (visible[slot] || !store_live[slot]);
          assert (!safe[slot] || store_live[slot]);
        end
      end
      assert (u_lane_array.write_slot == u_lane_array.stage_item[6].slot);
      assert (u_lane_array.read_slot == u_lane_array.stage_item[1].slot);
      for (int group = 0; group < LANES / SB_STALL_LANES; group++) begin
        assert (u_lane_array.select_h64_lanes[group] == '0);
        assert ((u_lane_array.select_h128_lanes[group] ==
                 SLOTS_PER_BEAT_MAX'(1) << u_lane_array.beat_index) ||
                (u_lane_array.select_h128_lanes[group] == '0 &&
                 u_lane_array.beat_index == '0 && !u_lane_array.beat_valid));
      end
      if (u_lane_array.beat_valid) begin
        logic beat_slot;
        beat_slot = (u_lane_array.beat_slots[u_lane_array.beat_index] == slot_id[1]);
        assert (u_lane_array.beat_plane == PLANE_W'(sent[beat_slot] - 1'b1));
        assert (u_lane_array.beat_tile == tile_index[beat_slot]);
        if (paired) begin
          assert (u_lane_array.beat_count == 3'd2);
          assert (u_lane_array.beat_slots[0] == slot_id[0]);
          assert (u_lane_array.beat_slots[1] == slot_id[1]);
          assert (u_lane_array.beat_token_base == '0);
          assert (u_lane_array.beat_index <= 2'd1);
        end else begin
          assert (u_lane_array.beat_count == 3'd1);
          assert (u_lane_array.beat_index == '0);
          assert (u_lane_array.beat_slots[0] == slot_id[0]
                  || u_lane_array.beat_slots[0] == slot_id[1]);
          assert (u_lane_array.beat_token_base == TOKEN_W'(beat_slot) * TOKEN_W'(TPS));
        end
        for (int index = 0; index < 2; index++) begin
          if (index >= int'(u_lane_array.beat_index) && index < int'(u_lane_array.beat_count)) begin
            logic index_slot;
            index_slot = (u_lane_array.beat_slots[index] == slot_id[1]);
            for (int h = 0; h < H; h++) begin
              assert (u_lane_array.beat_data[(index*TPS+POSITION)*H+h]
                      == key_value[index_slot][h][KBITS-1-int'(u_lane_array.beat_plane)]);
            end
          end
        end
      end
    end
  end

  // Stages: slot, plane order, tile and the values of the watched lane
  always_comb begin
    if (checking) begin
      for (int stage = 1; stage <= 8; stage++) begin
        if (stage_valid[stage]) begin
          assert (stage_slot_ok[stage]);
          assert (stage_plane[stage] < PLANE_W'(KBITS));
          assert (stage_plane[stage]
                  == PLANE_W'(sent[stage_slot[stage]] - 1'b1 - younger[stage][stage_slot[stage]]));
          assert (stage_tile[stage] == tile_index[stage_slot[stage]]);
        end
      end
      if (stage_valid[1]) begin
        assert (u_lane_array.g_lane[LANE].u_tree.first_sum
                == plane_dot[stage_slot[1]][stage_plane[1]]);
        assert (u_lane_array.visible_1[LANE] == visible[stage_slot[1]]);
      end
      if (stage_valid[2]) begin
        assert (u_lane_array.g_lane[LANE].u_tree.second_sum
                == plane_dot[stage_slot[2]][stage_plane[2]]);
        assert (u_lane_array.visible_2[LANE] == visible[stage_slot[2]]);
        if (stage_plane[2] != '0) begin
          assert (data_from_2 == stage_slot[2]);
          assert (data_written_2 + ahead_2 == COUNT_W'(stage_plane[2]));
          if (data_written_2 != '0) begin
            assert (score_is(data_score_2, partial[stage_slot[2]][data_written_2-1'b1]));
            assert (!safe[stage_slot[2]] || data_live_2);
            assert (visible[stage_slot[2]] || !data_live_2);
          end
        end
      end
      assert (u_lane_array.read_request == (stage_valid[1] && stage_plane[1] != '0));
      assert (u_lane_array.read_return == read_good);
      if (read_good) begin
        assert (stage_valid[2] && stage_plane[2] != '0);
      end
      if (stage_valid[3]) begin
        assert (u_lane_array.g_lane[LANE].u_tree.dot
                == plane_dot[stage_slot[3]][stage_plane[3]]);
        assert (u_lane_array.visible_3[LANE] == visible[stage_slot[3]]);
        if (stage_plane[3] != '0) begin
          assert (held_from_3 == stage_slot[3]);
          assert (held_written_3 + ahead_3 == COUNT_W'(stage_plane[3]));
          if (held_written_3 != '0) begin
            assert (score_is(u_lane_array.old_score_3[LANE],
                             partial[stage_slot[3]][held_written_3-1'b1]));
            assert (!safe[stage_slot[3]] || u_lane_array.old_live_3[LANE]);
            assert (visible[stage_slot[3]] || !u_lane_array.old_live_3[LANE]);
          end
          assert (score_is(u_lane_array.prior_score[LANE],
                           partial[stage_slot[3]][stage_plane[3]-1'b1]));
        end
        assert (!safe[stage_slot[3]] || u_lane_array.prior_live[LANE]);
        assert (visible[stage_slot[3]] || !u_lane_array.prior_live[LANE]);
      end
      if (stage_valid[4]) begin
        assert (score_is(u_lane_array.score_4[LANE], partial[stage_slot[4]][stage_plane[4]]));
        assert (!safe[stage_slot[4]] || u_lane_array.live_4[LANE]);
        assert (visible[stage_slot[4]] || !u_lane_array.live_4[LANE]);
        assert ($signed(u_lane_array.ub_margin_4[ROW]) == ub_margin_ref[stage_plane[4]]);
        assert ($signed(u_lane_array.lb_margin_4[ROW]) == lb_margin_ref[stage_plane[4]]);
        if (u_lane_array.fix_4 == 2'd1) begin
          assert (stage_valid[5] && stage_slot[5] == stage_slot[4]);
        end
        if (u_lane_array.fix_4 == 2'd2) begin
          assert (stage_valid[6] && stage_slot[6] == stage_slot[4]);
        end
      end
      if (stage_valid[5]) begin
        assert (score_is(u_lane_array.score_5[LANE], partial[stage_slot[5]][stage_plane[5]]));
        assert (!safe[stage_slot[5]] || u_lane_array.live_5[LANE]);
        assert (visible[stage_slot[5]] || !u_lane_array.live_5[LANE]);
        assert ($signed(u_lane_array.upper_5[LANE])
                == $signed(BOUND_W'(partial[stage_slot[5]][stage_plane[5]]))
                   + ub_margin_ref[stage_plane[5]]);
        assert ($signed(u_lane_array.lower_5[LANE])
                == $signed(BOUND_W'(partial[stage_slot[5]][stage_plane[5]]))
                   + lb_margin_ref[stage_plane[5]]);
        if (u_lane_array.eta_valid_5[ROW]) begin
          assert ($signed(u_lane_array.eta_5[ROW])
                  <= floor_value[two_tiles ? stage_slot[5] : 1'b0]);
        end
        if (u_lane_array.fix_5 == 2'd1) begin
          assert (stage_valid[6] && stage_slot[6] == stage_slot[5]);
        end
        if (u_lane_array.fix_5 == 2'd2) begin
          assert (stage_valid[7] && stage_slot[7] == stage_slot[5]);
        end
      end
      if (stage_valid[6]) begin
        assert (score_is(u_lane_array.score_6[LANE], partial[stage_slot[6]][stage_plane[6]]));
        assert (!safe[stage_slot[6]] || u_lane_array.live_out_6[LANE]);
        assert ($signed(u_lane_array.lower_6[LANE])
                == $signed(BOUND_W'(partial[stage_slot[6]][stage_plane[6]]))
                   + lb_margin_ref[stage_plane[6]]);
        assert (!u_lane_array.live_in_6[LANE] || visible[stage_slot[6]]);
      end
      if (stage_valid[7]) begin
        assert (score_is(u_lane_array.score_7[LANE], partial[stage_slot[7]][stage_plane[7]]));
        assert (!safe[stage_slot[7]] || u_lane_array.live_out_7[LANE]);
        assert (visible[stage_slot[7]] || !u_lane_array.live_out_7[LANE]);
      end
      if (stage_valid[8]) begin
        assert (score_is(u_lane_array.score_8[LANE], partial[stage_slot[8]][stage_plane[8]]));
        assert (!safe[stage_slot[8]] || u_lane_array.live_out_8[LANE]);
        assert (visible[stage_slot[8]] || !u_lane_array.live_out_8[LANE]);
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================

  always_comb begin
    if (checking) begin
      cover (sb.wr_valid && u_lane_array.live_in_6[LANE] && !sb.wr_live[LANE]);
      cover (sb.wr_valid && stage_plane[6] != '0 && sb.wr_live[LANE] && paired);
    end
  end

endmodule
