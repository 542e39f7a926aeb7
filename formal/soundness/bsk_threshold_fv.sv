// ============================================================================
// bsk_threshold_fv.sv : threshold never above the tile-order rule
// ============================================================================

module bsk_threshold_fv
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP     = 2,
  parameter int unsigned CODE_W    = 9,
  parameter bit          CHECK_ETA = 1'b1
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  input  logic [OFFSET_W-1:0]                  offset_in,
  input  logic                                 start_go,
  input  logic                                 stop_go,
  input  logic                                 open_go,
  input  logic [OPEN_TILE_W-1:0]               first_index,
  input  logic                                 commit_go,
  input  logic                                 bound_go,
  input  logic [OPEN_TILE_W-1:0]               bound_tile,
  input  logic [GROUP-1:0]                     bound_present,
  input  logic [GROUP-1:0][CODE_W-1:0]        bound_code,

  output logic [OPEN_TILE_W:0]                 open_count
);

  localparam int unsigned MAX_W = BOUND_W + 1;

  typedef logic signed [MAX_W-1:0] max_t;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(posedge clk) begin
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
    .GROUP(GROUP)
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

  assign clear = !rst_n || job.start || job.stop;

  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      offset <= offset_in;
    end
  end

  assign job.start = rst_n && start_go;
  assign job.stop  = rst_n && stop_go && !start_go;

  always_comb begin
    job.job             = '0;
    job.job.desc.offset = job.start ? offset_in : offset;
  end

  // ==========================================================================
  // Tile ring as the scheduler and scoreboard drive it
  // ==========================================================================

  logic [OPEN_TILE_W-1:0] oldest;
  logic [ OPEN_TILES-1:0] open_mask;
  logic [ OPEN_TILES-1:0] closing;
  logic                   commit_pending;
  logic                   commit_end;
  logic [OPEN_TILE_W-1:0] young_index;

  assign commit_end  = commit_pending && tile_ctrl.commit_done;
  assign young_index = (open_count == '0) ? first_index : oldest + OPEN_TILE_W'(open_count);

  assign tile_ctrl.open_valid   = rst_n && !clear && open_go
                                  && (open_count < (OPEN_TILE_W + 1)'(OPEN_TILES));
  assign tile_ctrl.open_tile    = young_index;
  assign tile_ctrl.commit_valid = commit_pending;
  assign tile_ctrl.commit_tile  = oldest;

  always_ff @(posedge clk) begin
    if (clear) begin
      oldest         <= '0;
      open_mask      <= '0;
      open_count     <= '0;
      commit_pending <= 1'b0;
      closing        <= '0;
    end else begin
      if (tile_ctrl.open_valid) begin
        open_mask[young_index] <= 1'b1;
        if (open_count == '0) begin
          oldest <= first_index;
        end
      end
      open_count <= open_count + (OPEN_TILE_W + 1)'(tile_ctrl.open_valid)
                               - (OPEN_TILE_W + 1)'(commit_end);
      if (commit_end) begin
        open_mask[oldest] <= 1'b0;
        closing[oldest]   <= 1'b0;
        oldest            <= oldest + 1'b1;
        commit_pending    <= 1'b0;
      end else if (!commit_pending && commit_go && open_count != '0) begin
        commit_pending  <= 1'b1;
        closing[oldest] <= 1'b1;
      end
    end
  end

  // Lanes report bounds only for open tiles, and none once the commit is asked
  always_comb begin
    lb.lb_valid   = rst_n && !clear && bound_go && open_mask[bound_tile] && !closing[bound_tile];
    lb.lb_tile    = bound_tile;
    lb.lb_present = bound_present;
  end

  // Bounds are drawn from small values and from values near the ends of the
  // score range, which keeps the proof short and still reaches the extremes
  localparam int unsigned SMALL_W    = CODE_W - 1;
  localparam int unsigned WIDE_SHIFT = SCORE_W - SMALL_W;

  always_comb begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      logic signed [BOUND_W-1:0] value;
      value = BOUND_W'($signed(bound_code[query_index][SMALL_W-1:0]));
      lb.lb[query_index] = bound_code[query_index][SMALL_W] ? (value <<< WIDE_SHIFT) : value;
    end
  end

  // ==========================================================================
  // Tile-order threshold rule
  // ==========================================================================

  // rule_best[u] is the largest of G and every lower bound of an open tile
  // no younger than u. A bound of tile t raises every tile from t to the
  // youngest, and a new tile starts from the youngest one before it.
  max_t [OPEN_TILES-1:0][GROUP-1:0] rule_best;
  logic [OPEN_TILES-1:0][GROUP-1:0] rule_seen;
  max_t [GROUP-1:0]                 committed_best;
  logic [GROUP-1:0]                 committed_seen;
  logic [OPEN_TILE_W-1:0]           youngest;

  assign youngest = oldest + OPEN_TILE_W'(open_count - 1'b1);

  always_ff @(posedge clk) begin
    if (clear) begin
      rule_seen      <= '0;
      committed_seen <= '0;
    end else begin
      for (int tile = 0; tile < OPEN_TILES; tile++) begin
        for (int query_index = 0; query_index < GROUP; query_index++) begin
          max_t best;
          logic seen;
          best = rule_best[tile][query_index];
          seen = rule_seen[tile][query_index];
          if (tile_ctrl.open_valid && young_index == OPEN_TILE_W'(tile)) begin
            if (open_count == '0) begin
              best = committed_best[query_index];
              seen = committed_seen[query_index];
            end else begin
              best = rule_best[youngest][query_index];
              seen = rule_seen[youngest][query_index];
            end
          end
          if (lb.lb_valid && lb.lb_present[query_index]
              && ((tile_ctrl.open_valid && young_index == OPEN_TILE_W'(tile))
                  || (open_mask[tile]
                      && OPEN_TILE_W'(OPEN_TILE_W'(tile) - oldest) >= OPEN_TILE_W'(lb.lb_tile - oldest)))
              && (!seen || MAX_W'($signed(lb.lb[query_index])) > best)) begin
            best = MAX_W'($signed(lb.lb[query_index]));
            seen = 1'b1;
          end
          rule_best[tile][query_index] <= best;
          rule_seen[tile][query_index] <= seen;
        end
      end
      if (commit_end) begin
        committed_best <= rule_best[oldest];
        committed_seen <= rule_seen[oldest];
      end
    end
  end

  // ==========================================================================
  // Threshold at or below the rule for every open tile
  // ==========================================================================

  // The running maxima are checked against the rule, and the broadcast
  // against the running maxima of the cycle before. Together they give the
  // threshold bound, because the rule of an open tile never falls. The
  // direct compare through the offset subtraction is slow in the solver, so
  // a proof may leave it to the two steps above. A broadcast value is
  // compared only where it is valid, because the unit's offset copies lag a
  // start by a cycle, while every broadcast is invalid.
  localparam max_t MINUS_INF = {1'b1, {BOUND_W{1'b0}}};

  max_t [GROUP-1:0]                 top_best;
  logic [GROUP-1:0]                 top_seen;
  max_t [OPEN_TILES-1:0][GROUP-1:0] ring_last;
  logic [OFFSET_W-1:0]              offset_last;
  logic                             clear_last;

  always_comb begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      if (open_count == '0) begin
        top_best[query_index] = committed_best[query_index];
        top_seen[query_index] = committed_seen[query_index];
      end else begin
        top_best[query_index] = rule_best[youngest][query_index];
        top_seen[query_index] = rule_seen[youngest][query_index];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tile = 0; tile < OPEN_TILES; tile++) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        ring_last[tile][query_index] <= u_threshold.ring_max[tile][query_index];
      end
    end
    offset_last <= job.job.desc.offset;
    clear_last  <= clear;
  end

  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      for (int tile = 0; tile < OPEN_TILES; tile++) begin
        for (int query_index = 0; query_index < GROUP; query_index++) begin
          max_t ring;
          ring = u_threshold.ring_max[tile][query_index];
          if (!clear) begin
            if (open_mask[tile]) begin
              assert (ring == MINUS_INF
                      || (rule_seen[tile][query_index] && ring <= rule_best[tile][query_index]));
            end else begin
              assert (ring == MINUS_INF
                      || (top_seen[query_index] && ring <= top_best[query_index]));
            end
          end
          if (!clear_last) begin
            assert (lb.eta_valid[tile][query_index] == (ring_last[tile][query_index] != MINUS_INF));
          end
          if (lb.eta_valid[tile][query_index]) begin
            assert ($signed(lb.eta[tile][query_index])
                    == THR_W'(ring_last[tile][query_index]) - $signed({2'b0, offset_last}));
          end
          if (CHECK_ETA && open_mask[tile] && lb.eta_valid[tile][query_index]) begin
            assert (rule_seen[tile][query_index]);
            assert ($signed(lb.eta[tile][query_index])
                    <= THR_W'(rule_best[tile][query_index]) - $signed({2'b0, offset}));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Commit result
  // ==========================================================================

  // The oldest tile's rule value is max(G, T(t)), which is M(t)
  always @(posedge clk) begin
    if (rst_n && commit_end) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        assert (tile_ctrl.m_valid[query_index] == rule_seen[oldest][query_index]);
        assert (tile_ctrl.g_old_valid[query_index] == committed_seen[query_index]);
        if (rule_seen[oldest][query_index]) begin
          assert ($signed(tile_ctrl.m_tile[query_index]) == SCORE_W'(rule_best[oldest][query_index]));
        end
        if (committed_seen[query_index]) begin
          assert ($signed(tile_ctrl.g_old[query_index]) == SCORE_W'(committed_best[query_index]));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (open_count == (OPEN_TILE_W + 1)'(OPEN_TILES));
      cover (commit_end && oldest == 4'd15);
    end
  end

endmodule
