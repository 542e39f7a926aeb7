// ============================================================================
// bsk_threshold_ind_fv.sv : threshold bound and monotony, by induction
// ============================================================================

module bsk_threshold_ind_fv
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP      = 2,
  parameter int unsigned TILES      = 4,
  parameter int unsigned BOUND_BITS = 8
) (
  input  logic                                clk,
  input  logic                                rst_n,

  input  logic [OFFSET_W-1:0]                 offset_in,
  input  logic                                start_go,
  input  logic                                stop_go,
  input  logic                                open_go,
  input  logic [OPEN_TILE_W-1:0]              first_index,
  input  logic                                commit_go,
  input  logic                                bound_go,
  input  logic [OPEN_TILE_W-1:0]              bound_tile,
  input  logic [GROUP-1:0]                    bound_present,
  input  logic signed [GROUP-1:0][BOUND_BITS-1:0] bound_in
);

  localparam int unsigned TILE_W  = $clog2(TILES);
  localparam int unsigned MAX_W   = BOUND_BITS + 1;
  localparam int unsigned COUNT_W = TILE_W + 1;

  typedef logic signed [MAX_W-1:0] max_t;

  localparam max_t MINUS_INF = {1'b1, {BOUND_BITS{1'b0}}};

  function automatic max_t max2(input max_t left, input max_t right);
    return (right > left) ? right : left;
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  bsk_job_if job ();
  bsk_lb_if #(.GROUP(GROUP)) lb ();
  bsk_tile_ctrl_if #(.GROUP(GROUP)) tile_ctrl ();

  logic threshold_idle;

  bsk_threshold #(
    .GROUP     (GROUP),
    .TILES     (TILES),
    .BOUND_BITS(BOUND_BITS)
  ) u_threshold (
    .clk      (clk),
    .rst_n    (rst_n),
    .job      (job),
    .lb       (lb),
    .tile_ctrl(tile_ctrl),
    .idle     (threshold_idle)
  );

  // The offset is a job field, so it changes only with a start
  logic [OFFSET_W-1:0] offset;
  logic                clear;

  assign clear     = !rst_n || job.start || job.stop;
  assign job.start = rst_n && start_go;
  assign job.stop  = rst_n && stop_go && !start_go;

  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      offset <= offset_in;
    end
  end

  always_comb begin
    job.job             = '0;
    job.job.desc.offset = job.start ? offset_in : offset;
  end

  // ==========================================================================
  // Scheduler and scoreboard
  // ==========================================================================

  // Tiles open in ring order after the oldest, as the ring of the unit
  // records it, and the oldest commits
  logic [TILE_W-1:0]  oldest;
  logic [COUNT_W-1:0] open_count;
  logic [TILES-1:0]   open_mask;
  logic [TILE_W-1:0]  young_index;
  logic [TILE_W-1:0]  bus_tile;
  logic               commit_pending;

  assign oldest      = u_threshold.oldest;
  assign open_count  = u_threshold.open_count;
  assign open_mask   = u_threshold.open_mask;
  assign young_index = (open_count == '0) ? first_index[TILE_W-1:0] : oldest + TILE_W'(open_count);
  assign bus_tile    = bound_tile[TILE_W-1:0];

  assign tile_ctrl.open_valid   = !clear && open_go && (open_count < COUNT_W'(TILES));
  assign tile_ctrl.open_tile    = OPEN_TILE_W'(young_index);
  assign tile_ctrl.commit_valid = commit_pending;
  assign tile_ctrl.commit_tile  = OPEN_TILE_W'(oldest);

  always_ff @(posedge clk) begin
    if (clear) begin
      commit_pending <= 1'b0;
    end else if (tile_ctrl.commit_done) begin
      commit_pending <= 1'b0;
    end else if (commit_go && open_count != '0) begin
      commit_pending <= 1'b1;
    end
  end

  // Lanes report bounds only for open tiles, and none once the commit is asked
  always_comb begin
    lb.lb_valid   = !clear && bound_go && (bound_tile >> TILE_W) == '0 && open_mask[bus_tile]
                    && !(commit_pending && !tile_ctrl.commit_done && bus_tile == oldest);
    lb.lb_tile    = bound_tile;
    lb.lb_present = bound_present;
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      lb.lb[query_index] = BOUND_W'($signed(bound_in[query_index]));
    end
  end

  // ==========================================================================
  // Reference maxima
  // ==========================================================================

  // tile_best[t] is the largest bound reported for open tile t, and
  // global_best is G, the largest over every committed tile
  max_t tile_best  [TILES][GROUP];
  max_t global_best[GROUP];
  max_t expect_m   [GROUP];
  max_t expect_g   [GROUP];

  always_ff @(posedge clk) begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      if (clear) begin
        global_best[query_index] <= MINUS_INF;
      end else if (u_threshold.commit_take) begin
        global_best[query_index] <= max2(global_best[query_index], tile_best[oldest][query_index]);
      end
      if (u_threshold.commit_take) begin
        expect_m[query_index] <= max2(global_best[query_index], tile_best[oldest][query_index]);
        expect_g[query_index] <= global_best[query_index];
      end
      for (int tile = 0; tile < TILES; tile++) begin
        if (clear || (tile_ctrl.open_valid && young_index == TILE_W'(tile))) begin
          tile_best[tile][query_index] <= MINUS_INF;
        end else if (lb.lb_valid && lb.lb_present[query_index] && bus_tile == TILE_W'(tile)) begin
          tile_best[tile][query_index] <= max2(tile_best[tile][query_index],
                                               MAX_W'($signed(bound_in[query_index])));
        end
      end
    end
  end

  // Rule value of each index: G and the bounds of every open tile no younger
  // than it, or of every open tile for an index that is not open
  max_t rule[TILES][GROUP];

  always_comb begin
    for (int tile = 0; tile < TILES; tile++) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        max_t best;
        best = global_best[query_index];
        for (int other = 0; other < TILES; other++) begin
          if (open_mask[other]
              && (!open_mask[tile]
                  || TILE_W'(TILE_W'(other) - oldest) <= TILE_W'(TILE_W'(tile) - oldest))) begin
            best = max2(best, tile_best[other][query_index]);
          end
        end
        rule[tile][query_index] = best;
      end
    end
  end

  // ==========================================================================
  // Threshold lemmas
  // ==========================================================================

  logic        [TILES-1:0][GROUP-1:0] eta_valid_last;
  max_t                    ring_last     [TILES][GROUP];
  logic                    clear_last;

  always_ff @(posedge clk) begin
    for (int tile = 0; tile < TILES; tile++) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        ring_last[tile][query_index] <= u_threshold.ring_max[tile][query_index];
      end
      eta_valid_last[tile] <= lb.eta_valid[tile];
    end
    clear_last <= clear;
  end

  function automatic logic signed [THR_W-1:0] less_offset(input max_t value);
    return THR_W'(value) - $signed({2'b0, offset});
  endfunction

  // Each broadcast is the running maximum of the cycle before minus the
  // offset, and that maximum is at or below the rule and never falls. The
  // offset is the same for the whole job and the difference fits THR_W, so
  // the threshold is at or below the rule minus the offset and never falls.
  // The solver is given the two compares before the subtraction, which it
  // decides quickly, instead of the compares after it. The broadcast value is
  // compared only where it is valid, because the unit's offset copies take
  // the offset a cycle after a start or reset, while the broadcast is still
  // invalid, and the lanes ignore an invalid threshold.
  always_comb begin
    if (!first_cycle) begin
      for (int tile = 0; tile < TILES; tile++) begin
        for (int query_index = 0; query_index < GROUP; query_index++) begin
          if (!clear_last) begin
            assert (lb.eta_valid[tile][query_index]
                    == (ring_last[tile][query_index] != MINUS_INF));
            if (ring_last[tile][query_index] != MINUS_INF) begin
              assert ($signed(lb.eta[tile][query_index])
                      == less_offset(ring_last[tile][query_index]));
            end
            assert (ring_last[tile][query_index] <= rule[tile][query_index]);
            assert (ring_last[tile][query_index] <= u_threshold.ring_max[tile][query_index]);
          end
          if (!clear_last && eta_valid_last[tile][query_index]) begin
            assert (lb.eta_valid[tile][query_index]);
          end
          if (clear_last) begin
            assert (!lb.eta_valid[tile][query_index]);
            assert (u_threshold.ring_max[tile][query_index] == MINUS_INF);
          end
        end
      end
    end
  end

  // Commit returns M(t) and G exactly
  always_comb begin
    if (!first_cycle && tile_ctrl.commit_done) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        assert (tile_ctrl.m_valid[query_index] == (expect_m[query_index] != MINUS_INF));
        assert (tile_ctrl.g_old_valid[query_index] == (expect_g[query_index] != MINUS_INF));
        if (expect_m[query_index] != MINUS_INF) begin
          assert ($signed(tile_ctrl.m_tile[query_index]) == SCORE_W'(expect_m[query_index]));
        end
        if (expect_g[query_index] != MINUS_INF) begin
          assert ($signed(tile_ctrl.g_old[query_index]) == SCORE_W'(expect_g[query_index]));
        end
      end
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

  // Both copies of the table, and a tile's value as the unit reads it:
  // minus infinity while fresh, else the last write or the stored word
  localparam int unsigned WORD_W = GROUP * MAX_W;

  logic [WORD_W-1:0] bound_copy [TILES];
  logic [WORD_W-1:0] oldest_copy[TILES];

  always_comb begin
    for (int tile = 0; tile < TILES; tile++) begin
      bound_copy[tile]  = u_threshold.u_bound_table.g_array.mem[tile];
      oldest_copy[tile] = u_threshold.u_oldest_table.g_array.mem[tile];
    end
  end

  logic oldest_forward;

  assign oldest_forward = u_threshold.written_valid && u_threshold.written_tile == oldest;

  function automatic max_t table_value(input int tile, input int query_index,
                                       input logic [WORD_W-1:0] stored);
    if (u_threshold.fresh[tile]) begin
      return MINUS_INF;
    end
    return stored[query_index*MAX_W+:MAX_W];
  endfunction

  always_comb begin
    if (!first_cycle) begin
      assert (open_count <= COUNT_W'(TILES));
      assert (u_threshold.oldest_mask == TILES'(1) << oldest);
      assert (u_threshold.oldest_pin == oldest);
      if (!tile_ctrl.commit_done) begin
        assert (u_threshold.commit_fresh == u_threshold.fresh[oldest]);
        if (!u_threshold.fresh[oldest]) begin
          assert (u_threshold.commit_forward == oldest_forward);
        end
      end
      assert (u_threshold.open_none == (open_count == '0));
      assert (u_threshold.open_one == (open_count == COUNT_W'(1)));
      for (int tile = 0; tile < TILES; tile++) begin
        if (!clear_last) begin
          assert (u_threshold.offset_copy[tile] == offset);
        end
      end
      assert (u_threshold.bound_fresh == u_threshold.fresh[u_threshold.bound_tile]);
      assert (u_threshold.write_tile == u_threshold.bound_tile);
      assert (u_threshold.bound_forward
              == (u_threshold.written_valid && u_threshold.written_tile == u_threshold.bound_tile));
      assert (!tile_ctrl.commit_done || commit_pending);
      assert (!commit_pending || tile_ctrl.commit_done || open_count != '0);
      for (int tile = 0; tile < TILES; tile++) begin
        assert (open_mask[tile] == (COUNT_W'(TILE_W'(TILE_W'(tile) - oldest)) < open_count));
      end
      if (u_threshold.bound_valid) begin
        assert (open_mask[u_threshold.bound_tile]);
        assert (u_threshold.bound_present != '0);
      end
      // A read register may miss the write of a clearing cycle, which only a
      // fresh tile can see
      if (u_threshold.bound_valid && !u_threshold.bound_forward
          && !u_threshold.fresh[u_threshold.bound_tile]) begin
        assert (u_threshold.bound_read == bound_copy[u_threshold.bound_tile]);
      end
      if (!tile_ctrl.commit_done && !oldest_forward && !u_threshold.fresh[oldest]) begin
        assert (u_threshold.oldest_read == oldest_copy[oldest]);
      end
      for (int tile = 0; tile < TILES; tile++) begin
        assert (u_threshold.own_select[tile]
                == {GROUP{u_threshold.written_valid && u_threshold.written_tile == TILE_W'(tile)}});
      end
      if (u_threshold.written_valid) begin
        assert (open_mask[u_threshold.written_tile]);
        assert (!u_threshold.fresh[u_threshold.written_tile]);
        assert (bound_copy[u_threshold.written_tile] == u_threshold.written_word);
        assert (oldest_copy[u_threshold.written_tile] == u_threshold.written_word);
      end
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        assert (u_threshold.committed[query_index] <= global_best[query_index]);
        if (tile_ctrl.commit_done) begin
          assert (u_threshold.committed[query_index] == expect_g[query_index]);
          assert (u_threshold.commit_merged[query_index] == global_best[query_index]);
        end else begin
          assert (u_threshold.committed[query_index] == global_best[query_index]);
        end
        for (int tile = 0; tile < TILES; tile++) begin
          max_t merged;
          merged = table_value(tile, query_index, bound_copy[tile]);
          if (u_threshold.bound_valid && u_threshold.bound_tile == TILE_W'(tile)
              && u_threshold.bound_present[query_index]) begin
            merged = max2(merged, u_threshold.bound_value[query_index]);
          end
          if (open_mask[tile]) begin
            assert (merged == tile_best[tile][query_index]);
            assert (table_value(tile, query_index, oldest_copy[tile])
                    == table_value(tile, query_index, bound_copy[tile]));
          end
          assert (u_threshold.ring_max[tile][query_index] <= rule[tile][query_index]);
        end
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================

  always_comb begin
    if (!first_cycle) begin
      cover (open_count == COUNT_W'(TILES) && lb.eta_valid[TILES-1] != '0);
      cover (tile_ctrl.commit_done && oldest == '0 && tile_ctrl.m_valid != '0);
    end
  end

endmodule
