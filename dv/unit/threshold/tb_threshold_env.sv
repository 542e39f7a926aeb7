// ============================================================================
// tb_threshold_env.sv : threshold unit stimulus and exact threshold model
// ============================================================================

module tb_threshold_env
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned JOBS  = 30
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned JOB_CYCLES = 3000;
  localparam int unsigned SETTLE = 40;
  localparam int unsigned COMMIT_WAIT = 8;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint BOUND_LIMIT = 64'sd1 <<< 29;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic rst_n;
  logic idle;

  bsk_job_if job ();
  bsk_lb_if #(.GROUP(GROUP)) lb ();
  bsk_tile_ctrl_if #(.GROUP(GROUP)) tile_ctrl ();

  bsk_threshold #(
      .GROUP(GROUP)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .job      (job),
      .lb       (lb),
      .tile_ctrl(tile_ctrl),
      .idle     (idle)
  );

  // ==========================================================================
  // Exact model
  // ==========================================================================

  int     errors;
  int     commits_checked;
  int     settled_checks;
  int     bound_checks;

  longint offset;
  longint tile_max        [OPEN_TILES] [GROUP];
  bit     tile_valid      [OPEN_TILES] [GROUP];
  longint committed       [     GROUP];
  bit     committed_valid [     GROUP];
  int     ring            [         $];
  int     next_tile;
  int     tiles_left;

  bit     commit_pending;
  int     commit_index;
  int     commit_age;
  longint expect_m        [     GROUP];
  bit     expect_m_valid  [     GROUP];
  longint expect_g        [     GROUP];
  bit     expect_g_valid  [     GROUP];
  int     quiet;
  int     open_percent;
  int     bound_percent;
  int     commit_percent;

  task automatic fail(string message);
    errors++;
    $error("GROUP %0d: %s", GROUP, message);
    if (errors >= ERROR_LIMIT) $finish;
  endtask

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // eta(t) = max(G, T(u) for open u up to t in age order) - offset
  task automatic exact_eta(int tile, int query_index, output bit valid, output longint value);
    valid = committed_valid[query_index];
    value = committed[query_index];
    foreach (ring[age]) begin
      int member;
      member = ring[age];
      if (tile_valid[member][query_index] && (!valid || tile_max[member][query_index] > value)) begin
        value = tile_max[member][query_index];
        valid = 1'b1;
      end
      if (member == tile) break;
    end
    value = value - offset;
  endtask

  task automatic reset_model();
    ring.delete();
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      committed_valid[query_index] = 1'b0;
      committed[query_index]       = 0;
      for (int tile = 0; tile < OPEN_TILES; tile++) begin
        tile_valid[tile][query_index] = 1'b0;
        tile_max[tile][query_index]   = 0;
      end
    end
    commit_pending = 1'b0;
    quiet          = 0;
  endtask

  // ==========================================================================
  // One clock edge: check, model and drive
  // ==========================================================================

  task automatic check_thresholds();
    foreach (ring[age]) begin
      int tile;
      tile = ring[age];
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        bit     valid;
        longint value;
        longint seen;
        exact_eta(tile, query_index, valid, value);
        seen = $signed(lb.eta[tile][query_index]);
        if (lb.eta_valid[tile][query_index]) begin
          bound_checks++;
          if (!valid || seen > value) begin
            fail($sformatf(
                 "tile %0d query %0d threshold %0d above the exact %0d (valid %0b)",
                 tile,
                 query_index,
                 seen,
                 value,
                 valid
                 ));
          end
        end
        if (quiet >= SETTLE) begin
          settled_checks++;
          if (lb.eta_valid[tile][query_index] != valid || (valid && seen != value)) begin
            fail($sformatf(
                 "tile %0d query %0d settled threshold %0d/%0b, expected %0d/%0b",
                 tile,
                 query_index,
                 seen,
                 lb.eta_valid[tile][query_index],
                 value,
                 valid
                 ));
          end
        end
      end
    end
  endtask

  // Expected values come from the model when the answer arrives, because a
  // bound sent in the request cycle still belongs to the tile.
  task automatic check_commit();
    int tile;
    tile = ring[0];
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      expect_g_valid[query_index] = committed_valid[query_index];
      expect_g[query_index]       = committed[query_index];
      expect_m_valid[query_index] = committed_valid[query_index] || tile_valid[tile][query_index];
      expect_m[query_index]       = committed[query_index];
      if (tile_valid[tile][query_index]
          && (!committed_valid[query_index] || tile_max[tile][query_index] > committed[query_index])) begin
        expect_m[query_index] = tile_max[tile][query_index];
      end
    end
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      if (tile_ctrl.m_valid[query_index] != expect_m_valid[query_index]
          || (expect_m_valid[query_index]
              && $signed(
              tile_ctrl.m_tile[query_index]
          ) != expect_m[query_index])) begin
        fail($sformatf(
             "commit query %0d maximum %0d/%0b, expected %0d/%0b",
             query_index,
             $signed(
                 tile_ctrl.m_tile[query_index]
             ),
             tile_ctrl.m_valid[query_index],
             expect_m[query_index],
             expect_m_valid[query_index]
             ));
      end
      if (tile_ctrl.g_old_valid[query_index] != expect_g_valid[query_index]
          || (expect_g_valid[query_index]
              && $signed(
              tile_ctrl.g_old[query_index]
          ) != expect_g[query_index])) begin
        fail($sformatf(
             "commit query %0d old maximum %0d/%0b, expected %0d/%0b",
             query_index,
             $signed(
                 tile_ctrl.g_old[query_index]
             ),
             tile_ctrl.g_old_valid[query_index],
             expect_g[query_index],
             expect_g_valid[query_index]
             ));
      end
      committed[query_index]       = expect_m[query_index];
      committed_valid[query_index] = expect_m_valid[query_index];
    end
    void'(ring.pop_front());
    commit_pending = 1'b0;
    commits_checked++;
  endtask

  task automatic step(bit allow_traffic);
    bit busy;
    busy = 1'b0;

    // Samples of the previous cycle
    if (rst_n && !job.stop && !job.start) begin
      check_thresholds();
      if (tile_ctrl.commit_done) begin
        if (!commit_pending) fail("commit done without a request");
        else check_commit();
      end else if (commit_pending) begin
        commit_age++;
        if (commit_age > COMMIT_WAIT) fail("commit not answered");
      end
      if (lb.lb_valid) begin
        busy = 1'b1;
        for (int query_index = 0; query_index < GROUP; query_index++) begin
          longint value;
          value = $signed(lb.lb[query_index]);
          if (lb.lb_present[query_index]
              && (!tile_valid[lb.lb_tile][query_index]
                  || value > tile_max[lb.lb_tile][query_index])) begin
            tile_max[lb.lb_tile][query_index]   = value;
            tile_valid[lb.lb_tile][query_index] = 1'b1;
          end
        end
      end
      if (tile_ctrl.open_valid) begin
        busy = 1'b1;
        ring.push_back(int'(tile_ctrl.open_tile));
        for (int query_index = 0; query_index < GROUP; query_index++) begin
          tile_valid[tile_ctrl.open_tile][query_index] = 1'b0;
        end
      end
    end

    // Drive the next cycle
    tile_ctrl.open_valid <= 1'b0;
    lb.lb_valid          <= 1'b0;
    if (!commit_pending) tile_ctrl.commit_valid <= 1'b0;
    if (!allow_traffic) begin
      quiet = busy || commit_pending ? 0 : quiet + 1;
      return;
    end

    if (tiles_left > 0 && ring.size() < OPEN_TILES && int'($urandom % 100) < open_percent) begin
      tile_ctrl.open_valid <= 1'b1;
      tile_ctrl.open_tile  <= OPEN_TILE_W'(next_tile);
      next_tile = (next_tile + 1) % OPEN_TILES;
      tiles_left--;
      busy = 1'b1;
    end

    // Bounds for open tiles that are not committing
    if (ring.size() > (commit_pending ? 1 : 0) && int'($urandom % 100) < bound_percent) begin
      int age;
      int tile;
      logic [GROUP-1:0] present;
      age = random_range(commit_pending ? 1 : 0, ring.size() - 1);
      tile = ring[age];
      present = '0;
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        present[query_index] = ($urandom % 3 != 0);
        lb.lb[query_index] <= BOUND_W'(longint'($urandom % (2 * BOUND_LIMIT)) - BOUND_LIMIT);
      end
      lb.lb_valid   <= 1'b1;
      lb.lb_tile    <= OPEN_TILE_W'(tile);
      lb.lb_present <= present;
      busy = 1'b1;
    end

    if (!commit_pending && ring.size() > 0 && int'($urandom % 100) < commit_percent) begin
      int tile;
      tile = ring[0];
      tile_ctrl.commit_valid <= 1'b1;
      tile_ctrl.commit_tile  <= OPEN_TILE_W'(tile);
      commit_pending = 1'b1;
      commit_age     = 0;
      busy           = 1'b1;
    end

    quiet = busy || commit_pending ? 0 : quiet + 1;
  endtask

  // ==========================================================================
  // Job sequence
  // ==========================================================================

  initial begin
    int cycles;
    int abort_at;

    done                   = 1'b0;
    errors                 = 0;
    commits_checked        = 0;
    settled_checks         = 0;
    bound_checks           = 0;
    rst_n                  = 1'b0;
    job.start              = 1'b0;
    job.stop               = 1'b0;
    job.job                = '0;
    lb.lb_valid            = 1'b0;
    lb.lb_tile             = '0;
    lb.lb_present          = '0;
    lb.lb                  = '0;
    tile_ctrl.open_valid   = 1'b0;
    tile_ctrl.open_tile    = '0;
    tile_ctrl.commit_valid = 1'b0;
    tile_ctrl.commit_tile  = '0;
    reset_model();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int number = 0; number < JOBS; number++) begin
      job_t next_job;
      unique case (number % 4)
        0:       offset = 0;
        1:       offset = 64'hFFFF_FFFF;
        default: offset = longint'($urandom % (1 << random_range(1, 31)));
      endcase
      next_job             = '0;
      next_job.desc.offset = 32'(offset);
      next_tile            = random_range(0, OPEN_TILES - 1);
      tiles_left           = random_range(1, 40);
      open_percent         = random_range(5, 60);
      bound_percent        = random_range(20, 100);
      commit_percent       = random_range(2, 40);

      @(posedge clk);
      job.job   <= next_job;
      job.start <= 1'b1;
      @(posedge clk);
      job.start <= 1'b0;
      reset_model();

      abort_at = (number % 5 == 3) ? random_range(10, 300) : -1;
      cycles   = 0;
      while (tiles_left > 0 || ring.size() > 0 || commit_pending || quiet < SETTLE + 2) begin
        @(posedge clk);
        step(1'b1);
        // Let the thresholds settle now and then
        if ($urandom % 200 == 0) begin
          repeat (SETTLE + 2) begin
            @(posedge clk);
            step(1'b0);
          end
        end
        cycles++;
        if (cycles == abort_at) break;
        if (cycles > JOB_CYCLES) begin
          fail("job did not finish");
          break;
        end
      end

      if (cycles == abort_at) begin
        if (number % 10 == 3) begin
          job.stop <= 1'b1;
          @(posedge clk);
          job.stop <= 1'b0;
        end else begin
          rst_n <= 1'b0;
          @(posedge clk);
          rst_n <= 1'b1;
        end
        tile_ctrl.open_valid   <= 1'b0;
        tile_ctrl.commit_valid <= 1'b0;
        lb.lb_valid            <= 1'b0;
        reset_model();
      end
      @(posedge clk);
      @(posedge clk);
      if (!idle) fail("not idle after the job");
    end

    $display(
        "tb_threshold GROUP %0d: %0d commits, %0d bound checks, %0d settled checks, %0d errors",
        GROUP, commits_checked, bound_checks, settled_checks, errors);
    if (commits_checked == 0 || settled_checks == 0) fail("nothing was checked");
    done = 1'b1;
  end

endmodule
