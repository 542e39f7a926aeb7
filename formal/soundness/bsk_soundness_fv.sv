// ============================================================================
// bsk_soundness_fv.sv : pruning soundness harness around the lane array
// ============================================================================

module bsk_soundness_fv
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP  = 8,
  parameter int unsigned H      = 4,
  parameter int unsigned KBITS  = 4,
  parameter int unsigned TOKENS = 8,
  parameter int unsigned Q_RANGE_W = Q_W
) (
  input  logic                                      clk,
  input  logic                                      rst_n,

  // Job constants, taken while rst_n is low
  input  logic signed [GROUP-1:0][H-1:0][Q_W-1:0]   query_in,
  input  logic signed [TOKENS-1:0][H-1:0][KBITS-1:0] key_in,
  input  logic [OFFSET_W-1:0]                       offset_in,
  input  logic [7:0]                                group_size_in,
  input  logic [31:0]                               context_in,
  input  logic [GROUP-1:0][31:0]                    position_in,
  input  logic [1:0][SB_SLOT_W-1:0]                 slot_id_in,
  input  logic [OPEN_TILE_W-1:0]                    tile_base_in,
  input  logic                                      two_tiles_in,
  input  logic                                      paired_in,
  input  logic                                      lookahead_in,

  // Choices made every cycle
  input  logic                                      beat_go,
  input  logic                                      beat_sector,
  input  logic                                      stall_in,
  input  logic [1:0][GROUP-1:0]                     eta_valid_in,

  output logic                                      job_done,
  output logic                                      pruned_any
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned TPS         = LANES / GROUP;
  localparam int unsigned SLOTS       = TOKENS / TPS;
  localparam int unsigned RUN_W       = 6;
  localparam int unsigned PLANE_CNT_W = $clog2(KBITS + 1);
  localparam int unsigned SCORE_REF_W = THR_W;

  if (SLOTS != 2) begin : g_bad_size
    $error("bsk_soundness_fv: the harness drives exactly two slots");
  end

  // ==========================================================================
  // Reset and job constants
  // ==========================================================================

  // One reset at the start, then none
  logic first_cycle    = 1'b1;
  logic reset_released = 1'b0;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst_n) begin
      reset_released <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (reset_released) begin
      assume (rst_n);
    end
  end

  logic signed [GROUP-1:0][H-1:0][Q_W-1:0]    query_value;
  logic signed [TOKENS-1:0][H-1:0][KBITS-1:0] key_value;
  logic        [OFFSET_W-1:0]                 offset;
  logic        [7:0]                          group_size;
  logic        [31:0]                         context_length;
  logic        [GROUP-1:0][31:0]              position;
  logic        [1:0][SB_SLOT_W-1:0]           slot_id;
  logic        [OPEN_TILE_W-1:0]              tile_base;
  logic                                       two_tiles;
  logic                                       paired;
  logic                                       lookahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_value    <= query_in;
      key_value      <= key_in;
      offset         <= offset_in;
      group_size     <= group_size_in;
      context_length <= context_in;
      position       <= position_in;
      slot_id        <= slot_id_in;
      tile_base      <= tile_base_in;
      two_tiles      <= two_tiles_in;
      paired         <= paired_in;
      lookahead      <= lookahead_in;
    end
  end

  // Legal descriptor fields, and one tile per paired beat
  always @(posedge clk) begin
    if (rst_n) begin
      assume (group_size >= 8'd1 && group_size <= 8'(GROUP));
      assume (context_length >= 32'd1 && context_length <= 32'(TOKENS));
      for (int row = 0; row < GROUP; row++) begin
        if (row < int'(group_size)) begin
          assume (position[row] < context_length);
        end
      end
      assume (slot_id[0] != slot_id[1]);
      assume (!(paired && two_tiles));
      for (int row = 0; row < GROUP; row++) begin
        for (int h = 0; h < H; h++) begin
          assume ($signed(query_value[row][h]) >= -(32'sd1 <<< (Q_RANGE_W - 1))
                  && $signed(query_value[row][h]) < (32'sd1 <<< (Q_RANGE_W - 1)));
        end
      end
    end
  end

  // ==========================================================================
  // Reference scores and thresholds
  // ==========================================================================

  // Computed from the inputs and kept from reset, so that the unrolled
  // proof carries no reference arithmetic after the first step.

  logic        [GROUP-1:0][CONTEXT_W-1:0]      visible_end_next;
  logic signed [GROUP-1:0][TOKENS-1:0][SCORE_REF_W-1:0] exact;
  logic        [TOKENS-1:0]                   token_order;
  logic signed [GROUP-1:0][1:0][SCORE_REF_W-1:0] order_max;
  logic        [GROUP-1:0][1:0]               order_seen;
  logic        [GROUP-1:0][TOKENS-1:0]        must_live_next;

  always_comb begin
    for (int row = 0; row < GROUP; row++) begin
      if (row >= int'(group_size_in)) begin
        visible_end_next[row] = '0;
      end else if (position_in[row] + 32'd1 < context_in) begin
        visible_end_next[row] = CONTEXT_W'(position_in[row] + 32'd1);
      end else begin
        visible_end_next[row] = CONTEXT_W'(context_in);
      end
    end
  end

  always_comb begin
    for (int token = 0; token < TOKENS; token++) begin
      token_order[token] = (token >= TPS) && two_tiles_in;
    end
  end

  always_comb begin
    for (int row = 0; row < GROUP; row++) begin
      for (int token = 0; token < TOKENS; token++) begin
        logic signed [SCORE_REF_W-1:0] total;
        total = '0;
        for (int h = 0; h < H; h++) begin
          for (int bit_index = 0; bit_index < KBITS; bit_index++) begin
            if (key_in[token][h][bit_index]) begin
              if (bit_index == KBITS - 1) begin
                total = total - (SCORE_REF_W'($signed(query_in[row][h])) <<< bit_index);
              end else begin
                total = total + (SCORE_REF_W'($signed(query_in[row][h])) <<< bit_index);
              end
            end
          end
        end
        exact[row][token] = total;
      end
    end
  end

  // Largest exact score over the visible pairs of tiles up to each order
  always_comb begin
    for (int row = 0; row < GROUP; row++) begin
      for (int order = 0; order < 2; order++) begin
        order_max[row][order]  = '0;
        order_seen[row][order] = 1'b0;
        for (int token = 0; token < TOKENS; token++) begin
          if (CONTEXT_W'(token) < visible_end_next[row] && int'(token_order[token]) <= order) begin
            if (!order_seen[row][order]
                || $signed(exact[row][token]) > $signed(order_max[row][order])) begin
              order_max[row][order] = exact[row][token];
            end
            order_seen[row][order] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int row = 0; row < GROUP; row++) begin
      for (int token = 0; token < TOKENS; token++) begin
        must_live_next[row][token] = (CONTEXT_W'(token) < visible_end_next[row])
            && ($signed(exact[row][token])
                 >= $signed(order_max[row][token_order[token]]) - $signed({2'b0, offset_in}));
      end
    end
  end

  logic [GROUP-1:0][CONTEXT_W-1:0] visible_end;
  logic [GROUP-1:0][TOKENS-1:0]    must_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visible_end <= visible_end_next;
      must_live   <= must_live_next;
    end
  end

  // ==========================================================================
  // Job start and tiles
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

  always_comb begin
    job.job                     = '0;
    job.job.desc.head_dim       = 8'd128;
    job.job.desc.group_size     = group_size;
    job.job.desc.context_length = context_length;
    job.job.desc.offset         = offset;
    for (int row = 0; row < GROUP; row++) begin
      job.job.positions[row] = position[row];
    end
  end

  // Slot 1 sits in the younger tile when the job has two
  logic [1:0][OPEN_TILE_W-1:0] tile_index;

  assign tile_index[0] = tile_base;
  assign tile_index[1] = two_tiles ? tile_base + 1'b1 : tile_base;

  // ==========================================================================
  // Lane array under proof
  // ==========================================================================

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

  // ==========================================================================
  // Query rows and margins as the query loader gives them
  // ==========================================================================

  logic signed [GROUP-1:0][QSUM_W-1:0]             positive_sum;
  logic signed [GROUP-1:0][QSUM_W-1:0]             negative_sum;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] ub_margin_next;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] lb_margin_next;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] ub_margin;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] lb_margin;
  logic        [CONTEXT_W-1:0]                     visible_max_next;
  logic        [CONTEXT_W-1:0]                     visible_max;

  always_comb begin
    visible_max_next = '0;
    for (int row = 0; row < GROUP; row++) begin
      positive_sum[row] = '0;
      negative_sum[row] = '0;
      for (int h = 0; h < H; h++) begin
        if ($signed(query_in[row][h]) < 0) begin
          negative_sum[row] = negative_sum[row] + QSUM_W'($signed(query_in[row][h]));
        end else begin
          positive_sum[row] = positive_sum[row] + QSUM_W'($signed(query_in[row][h]));
        end
      end
      for (int plane = 0; plane < KBITS; plane++) begin
        ub_margin_next[row][plane] = (BOUND_W'($signed(positive_sum[row])) <<< (KBITS - 1 - plane))
                                     - BOUND_W'($signed(positive_sum[row]));
        lb_margin_next[row][plane] = (BOUND_W'($signed(negative_sum[row])) <<< (KBITS - 1 - plane))
                                     - BOUND_W'($signed(negative_sum[row]));
      end
      if (visible_end_next[row] > visible_max_next) begin
        visible_max_next = visible_end_next[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ub_margin   <= ub_margin_next;
      lb_margin   <= lb_margin_next;
      visible_max <= visible_max_next;
    end
  end

  always_comb begin
    query.valid       = rst_n && started;
    query.h128        = 1'b1;
    query.q           = query_value;
    query.visible_end = visible_end;
    query.visible_max = visible_max;
    query.ub_margin   = ub_margin;
    query.lb_margin   = lb_margin;
  end

  // ==========================================================================
  // Thresholds at the exact maximum minus the offset
  // ==========================================================================

  // The threshold unit keeps every threshold at or below the largest lower
  // bound reported for the tile and older tiles, minus the offset, and the
  // lanes report no lower bound above that maximum (checked below). The
  // harness therefore drives each threshold at its highest possible value,
  // the exact maximum of its tile order minus the offset, or invalid.
  logic signed [GROUP-1:0][1:0][THR_W-1:0] ceiling_next;
  logic signed [GROUP-1:0][1:0][THR_W-1:0] ceiling;
  logic        [GROUP-1:0][1:0]            ceiling_valid;
  logic signed [GROUP-1:0][1:0][THR_W-1:0] order_best;

  always_comb begin
    for (int row = 0; row < GROUP; row++) begin
      for (int order = 0; order < 2; order++) begin
        ceiling_next[row][order] = $signed(order_max[row][order]) - $signed({2'b0, offset_in});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ceiling       <= ceiling_next;
      ceiling_valid <= order_seen;
      order_best    <= order_max;
    end
  end

  always_comb begin
    for (int tile = 0; tile < OPEN_TILES; tile++) begin
      int unsigned order;
      order = (two_tiles && OPEN_TILE_W'(tile) == tile_index[1]) ? 1 : 0;
      for (int row = 0; row < GROUP; row++) begin
        lb.eta[tile][row]       = ceiling[row][order];
        lb.eta_valid[tile][row] = started && eta_valid_in[order][row] && ceiling_valid[row][order];
      end
    end
  end

  // Every reported lower bound is at most the exact maximum of its tile order
  logic lb_order;

  assign lb_order = two_tiles && (lb.lb_tile == tile_index[1]);

  always @(posedge clk) begin
    if (rst_n && lb.lb_valid) begin
      assert (lb.lb_tile == tile_index[0] || lb.lb_tile == tile_index[1]);
      for (int row = 0; row < GROUP; row++) begin
        if (lb.lb_present[row]) begin
          assert (ceiling_valid[row][lb_order]
                  && THR_W'($signed(lb.lb[row])) <= $signed(order_best[row][lb_order]));
        end
      end
    end
  end

  // ==========================================================================
  // Scoreboard RAM model
  // ==========================================================================

  logic signed [1:0][LANES-1:0][SCORE_W-1:0] store_scores;
  logic        [1:0][LANES-1:0]              store_live;
  logic                                      read_index;
  logic                                      write_index;

  assign read_index  = (sb.rd_slot == slot_id[1]);
  assign write_index = (sb.wr_slot == slot_id[1]);

  always_ff @(posedge clk) begin
    if (sb.wr_valid) begin
      store_scores[write_index] <= sb.wr_scores;
      store_live[write_index]   <= sb.wr_live;
    end
  end

  // A retirement read in a stall cycle replaces the RAM output, here with
  // the word of the slot read last time but one
  logic last_read_index;

  always_ff @(posedge clk) begin
    if (sb.rd_valid) begin
      sb.rd_scores    <= store_scores[read_index];
      sb.rd_live      <= store_live[read_index];
      last_read_index <= read_index;
    end else if (sb.stall) begin
      sb.rd_scores <= store_scores[!last_read_index];
      sb.rd_live   <= ~store_live[!last_read_index];
    end
  end

  logic stall_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_last <= 1'b0;
    end else begin
      stall_last <= sb.stall;
    end
  end

  assign sb.stall = rst_n && stall_in && !stall_last;
  assign sb.stall_lanes = {($bits(sb.stall_lanes)) {sb.stall}};
  assign sb.stall_shared = sb.stall;

  always @(posedge clk) begin
    if (rst_n && sb.rd_valid) begin
      assert (sb.rd_slot == slot_id[0] || sb.rd_slot == slot_id[1]);
    end
    if (rst_n && sb.wr_valid) begin
      assert (sb.wr_slot == slot_id[0] || sb.wr_slot == slot_id[1]);
    end
  end

  // ==========================================================================
  // Key beats
  // ==========================================================================

  // Sector s holds slot s, or in paired mode sector 0 holds both slots
  logic [1:0][PLANE_CNT_W-1:0] next_plane;
  logic [1:0][1:0]             in_flight;
  logic [1:0]                  dead;
  logic [1:0]                  results_seen;
  logic [1:0]                  live_seen;

  logic                        beat_valid;
  logic                        beat_which;
  logic [PLANE_W-1:0]          beat_plane;
  logic                        take;
  logic                        result_done;
  logic                        result_sector;

  assign take          = beat_valid && key_beat.ready;
  assign result_sector = paired ? 1'b0 : beat_result.run[0];
  assign result_done   = beat_result.valid && (!paired || results_seen[0]);

  // State after this cycle's handshake and result
  logic [1:0][PLANE_CNT_W-1:0] plane_after;
  logic [1:0][1:0]             flight_after;
  logic [1:0]                  dead_after;

  always_comb begin
    plane_after  = next_plane;
    flight_after = in_flight;
    dead_after   = dead;
    if (take) begin
      plane_after[beat_which]  = next_plane[beat_which] + 1'b1;
      flight_after[beat_which] = flight_after[beat_which] + 2'd1;
    end
    if (result_done) begin
      flight_after[result_sector] = flight_after[result_sector] - 2'd1;
      if (!(beat_result.live || live_seen[result_sector])) begin
        dead_after[result_sector] = 1'b1;
      end
    end
  end

  logic pick_valid;

  always_comb begin
    pick_valid = query.valid && beat_go
              && (!paired || !beat_sector)
              && !dead_after[beat_sector]
              && (plane_after[beat_sector] < PLANE_CNT_W'(KBITS))
              && ((flight_after[beat_sector] == 2'd0)
                  || (lookahead && flight_after[beat_sector] == 2'd1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_which <= 1'b0;
      beat_plane <= '0;
    end else if (!beat_valid || key_beat.ready) begin
      beat_valid <= pick_valid;
      beat_which <= beat_sector;
      beat_plane <= PLANE_W'(plane_after[beat_sector]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_plane   <= '0;
      in_flight    <= '0;
      dead         <= '0;
      results_seen <= '0;
      live_seen    <= '0;
    end else begin
      next_plane <= plane_after;
      in_flight  <= flight_after;
      dead       <= dead_after;
      if (beat_result.valid) begin
        if (result_done) begin
          results_seen[result_sector] <= 1'b0;
          live_seen[result_sector]    <= 1'b0;
        end else begin
          results_seen[result_sector] <= 1'b1;
          live_seen[result_sector]    <= beat_result.live;
        end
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
    key_beat.lookahead  = (in_flight[beat_which] != 2'd0);
    key_beat.data       = '0;
    if (paired) begin
      key_beat.slots[0] = slot_id[0];
      key_beat.slots[1] = slot_id[1];
      for (int token = 0; token < TOKENS; token++) begin
        for (int h = 0; h < H; h++) begin
          key_beat.data[token*H+h] = key_value[token][h][KBITS-1-int'(beat_plane)];
        end
      end
    end else begin
      key_beat.slots[0] = slot_id[beat_which];
      for (int token = 0; token < TPS; token++) begin
        for (int h = 0; h < H; h++) begin
          key_beat.data[token*H+h] =
              key_value[int'(beat_which)*TPS+token][h][KBITS-1-int'(beat_plane)];
        end
      end
    end
  end

  // ==========================================================================
  // Soundness
  // ==========================================================================

  logic [LANES-1:0] write_must_live;
  logic [1:0]       slot_must_live;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_must_live[slot] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (must_live[lane%GROUP][slot*TPS+lane/GROUP]) begin
          slot_must_live[slot] = 1'b1;
        end
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      write_must_live[lane] = must_live[lane%GROUP][int'(write_index)*TPS+lane/GROUP];
    end
  end

  // No pair at or above its tile's exact maximum minus the offset is pruned
  always @(posedge clk) begin
    if (rst_n && sb.wr_valid) begin
      assert ((write_must_live & ~sb.wr_live) == '0);
    end
  end

  // Its slot is reported live, so the scheduler keeps fetching it
  logic result_slot;

  assign result_slot = paired ? results_seen[0] : beat_result.run[0];

  always @(posedge clk) begin
    if (rst_n && beat_result.valid && slot_must_live[result_slot]) begin
      assert (beat_result.live);
    end
  end

  // ==========================================================================
  // Progress markers for covers
  // ==========================================================================

  assign job_done = started && (in_flight == '0) && !beat_valid
                    && (dead[0] || next_plane[0] == PLANE_CNT_W'(KBITS))
                    && (paired || dead[1] || next_plane[1] == PLANE_CNT_W'(KBITS));

  logic [LANES-1:0] write_visible;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write_visible[lane] = CONTEXT_W'(int'(write_index) * TPS + lane / GROUP)
                            < visible_end[lane%GROUP];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pruned_any <= 1'b0;
    end else if (sb.wr_valid && (write_visible & ~sb.wr_live) != '0) begin
      pruned_any <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (pruned_any && two_tiles && lookahead);
      cover (pruned_any && paired);
      cover (beat_result.valid && beat_result.plane == PLANE_W'(1) && beat_result.live);
    end
  end

endmodule
