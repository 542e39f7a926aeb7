// ============================================================================
// tb_v_unit_env.sv : V unit stimulus, value memory and reference model
// ============================================================================

module tb_v_unit_env
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned JOBS  = 16
) (
    input  logic clk,
    output logic done,
    output int   checked
);

  localparam int unsigned TPS = LANES / GROUP;
  localparam int unsigned STAGE_SECTORS = V_STAGE_SECTORS;
  localparam int unsigned CHUNK = 32;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic rst_n;
  logic value_stall;
  logic idle;

  bsk_job_if job ();
  bsk_weight_if #(.GROUP(GROUP)) weight ();
  bsk_vrun_if vrun ();
  bsk_acc_if acc ();

  bsk_v_unit #(
      .GROUP  (GROUP),
      .H_MAX  (128),
      .CLUSTER(0)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job),
      .weight     (weight),
      .vrun       (vrun),
      .acc        (acc),
      .value_stall(value_stall),
      .idle       (idle)
  );

  // ==========================================================================
  // Job parameters and value memory
  // ==========================================================================

  int unsigned head_dim;
  int unsigned group_size;
  int unsigned sector_tokens;
  int unsigned sectors_per_page;
  int          values           [int][];

  function automatic int value_of(input int token, input int h);
    if (!values.exists(token)) begin
      values[token] = new[128];
      for (int i = 0; i < 128; i++) begin
        case ($urandom_range(
            0, 7
        ))
          0:       values[token][i] = -2048;
          1:       values[token][i] = 2047;
          default: values[token][i] = int'($urandom_range(0, 4095)) - 2048;
        endcase
      end
    end
    return values[token][h];
  endfunction

  // Plane k of a value sector: bit (u * H + h) is bit 11-k of element h of
  // the sector's token u
  function automatic logic [DATA_W-1:0] plane_of(input int lpage, input int sector, input int k);
    logic [DATA_W-1:0] data;
    int                base;
    data = '0;
    base = lpage * PAGE_TOKENS + sector * sector_tokens;
    for (int u = 0; u < sector_tokens; u++) begin
      for (int h = 0; h < head_dim; h++) begin
        int v;
        v = value_of(base + u, h);
        data[u*head_dim+h] = v[11-k];
      end
    end
    return data;
  endfunction

  // ==========================================================================
  // Weight records
  // ==========================================================================

  typedef struct {
    rec_kind_e                      kind;
    int unsigned                    tile_number;
    int unsigned                    token_base;
    logic [LANES-1:0][W_MANT_W-1:0] w_mant;
    logic [LANES-1:0][W_EXP_W-1:0]  w_exp;
    logic [LANES-1:0]               keep;
    logic [GROUP-1:0][W_MANT_W-1:0] f_mant;
    logic [GROUP-1:0][W_EXP_W-1:0]  f_exp;
    logic [GROUP-1:0]               f_apply;
    logic                           job_last;
  } weight_rec_t;

  weight_rec_t send_queue     [$];
  weight_rec_t sent           [$];
  bit          kept_sector    [int];
  int          sector_density;
  int          keep_density;

  function automatic logic [W_EXP_W-1:0] pick_exponent();
    case ($urandom_range(
        0, 9
    ))
      0:       return W_EXP_W'($urandom_range(28, 39));
      1:       return W_EXP_W'($urandom_range(40, 63));
      2:       return '0;
      default: return W_EXP_W'($urandom_range(0, 12));
    endcase
  endfunction

  task automatic make_job();
    int tiles;
    tiles = $urandom_range(1, 3);
    for (int t = 0; t < tiles; t++) begin
      weight_rec_t start_rec;
      weight_rec_t end_rec;
      start_rec             = '{kind: REC_SLOT, default: '0};
      start_rec.kind        = REC_TILE_START;
      start_rec.tile_number = t;
      for (int q = 0; q < GROUP; q++) begin
        start_rec.f_apply[q] = (t > 0) && ($urandom_range(0, 2) != 0);
        start_rec.f_mant[q] = W_MANT_W'($urandom_range(16'h8000, 16'hFFFF));
        start_rec.f_exp[q] = ($urandom_range(0, 4) == 0) ? pick_exponent() :
            W_EXP_W'($urandom_range(0, 2));
      end
      send_queue.push_back(start_rec);

      for (int page = 0; page < PAGES_PER_TILE; page++) begin
        for (int sector = 0; sector < sectors_per_page; sector++) begin
          if ($urandom_range(0, 99) < sector_density) begin
            for (int slot = 0; slot < sector_tokens / TPS; slot++) begin
              weight_rec_t slot_rec;
              slot_rec = '{kind: REC_SLOT, default: '0};
              slot_rec.kind = REC_SLOT;
              slot_rec.tile_number = t;
              slot_rec.token_base  = t * TILE_TOKENS + page * PAGE_TOKENS +
                                     sector * sector_tokens + slot * TPS;
              for (int lane = 0; lane < LANES; lane++) begin
                slot_rec.keep[lane] = ((lane % GROUP) < group_size) &&
                    ($urandom_range(0, 99) < keep_density);
                slot_rec.w_mant[lane] = ($urandom_range(0, 5) == 0) ? 16'hFFFF :
                    W_MANT_W'($urandom_range(16'h8000, 16'hFFFF));
                slot_rec.w_exp[lane] = pick_exponent();
              end
              send_queue.push_back(slot_rec);
            end
          end
        end
      end

      end_rec             = '{kind: REC_SLOT, default: '0};
      end_rec.kind        = REC_TILE_END;
      end_rec.tile_number = t;
      end_rec.job_last    = (t == tiles - 1);
      send_queue.push_back(end_rec);
    end
  endtask

  // ==========================================================================
  // Weight driver
  // ==========================================================================

  logic        flush_bench;
  weight_rec_t current;
  int          weight_percent;

  always @(posedge clk) begin
    if (flush_bench || !rst_n) begin
      weight.valid <= 1'b0;
    end else begin
      if (weight.valid && weight.ready) begin
        sent.push_back(current);
        if (current.kind == REC_SLOT) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (current.keep[lane]) begin
              kept_sector[(current.token_base/sector_tokens)] = 1'b1;
            end
          end
        end
      end
      if (!weight.valid || weight.ready) begin
        if (send_queue.size() != 0 && $urandom_range(0, 99) < weight_percent) begin
          current = send_queue.pop_front();
          weight.kind        <= current.kind;
          weight.tile_number <= TILE_NUM_W'(current.tile_number);
          weight.token_base  <= TOKEN_W'(current.token_base);
          weight.w_mant      <= current.w_mant;
          weight.w_exp       <= current.w_exp;
          weight.keep        <= current.keep;
          weight.f_mant      <= current.f_mant;
          weight.f_exp       <= current.f_exp;
          weight.f_apply     <= current.f_apply;
          weight.job_last    <= current.job_last;
          weight.valid       <= 1'b1;
        end else begin
          weight.valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Value run model: in-order beats with random gaps
  // ==========================================================================

  typedef struct {
    int lpage;
    int first_sector;
    int sectors;
    int stage;
    int delay;
  } run_t;

  run_t run_queue[$];
  int expect_stage;
  int run_sector;
  int run_plane;
  int req_percent;
  int beat_percent;
  int runs_seen;
  int multi_runs_seen;
  bit error_mode;
  int error_beats;

  always @(posedge clk) begin
    vrun.beat_valid <= 1'b0;
    vrun.beat_err   <= 1'b0;
    vrun.req_ready  <= ($urandom_range(0, 99) < req_percent);
    if (flush_bench || !rst_n) begin
      run_queue.delete();
      run_sector = 0;
      run_plane  = 0;
    end else begin
      if (vrun.req_valid && vrun.req_ready) begin
        run_t run;
        run.lpage        = vrun.req_lpage;
        run.first_sector = vrun.req_first_sector;
        run.sectors      = vrun.req_sectors;
        run.stage        = vrun.req_stage;
        run.delay        = $urandom_range(0, 40);
        if (run.sectors < 1 || run.first_sector + run.sectors > sectors_per_page) begin
          $error("G%0d: run of %0d sectors from %0d leaves the page", GROUP, run.sectors,
                 run.first_sector);
        end
        if (run.stage != expect_stage) begin
          $error("G%0d: run stage %0d, expected %0d", GROUP, run.stage, expect_stage);
        end
        for (int s = 0; s < run.sectors; s++) begin
          int key;
          key = run.lpage * sectors_per_page + run.first_sector + s;
          if (!kept_sector.exists(key)) begin
            $error("G%0d: run asks for sector %0d of page %0d without a kept pair", GROUP,
                   run.first_sector + s, run.lpage);
          end
        end
        expect_stage = (expect_stage + run.sectors) % STAGE_SECTORS;
        runs_seen++;
        multi_runs_seen += int'(run.sectors > 1);
        run_queue.push_back(run);
      end

      if (run_queue.size() != 0) begin
        if (run_queue[0].delay > 0) begin
          run_queue[0].delay--;
        end else if ($urandom_range(0, 99) < beat_percent) begin
          vrun.beat_valid <= 1'b1;
          vrun.beat_data <= plane_of(
              run_queue[0].lpage, run_queue[0].first_sector + run_sector, run_plane
          );
          vrun.beat_stage <= 5'((run_queue[0].stage + run_sector) % STAGE_SECTORS);
          vrun.beat_plane <= 4'(run_plane);
          if (error_mode && $urandom_range(0, 19) == 0) begin
            vrun.beat_err <= 1'b1;
            error_beats++;
          end
          if (run_plane == PLANES - 1) begin
            run_plane = 0;
            if (run_sector == run_queue[0].sectors - 1) begin
              run_sector = 0;
              void'(run_queue.pop_front());
            end else begin
              run_sector++;
            end
          end else begin
            run_plane++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef logic signed [127:0] wide_t;

  wide_t model_acc[GROUP] [128];
  wide_t model_den[GROUP];

  function automatic wide_t wrap_acc(input wide_t value);
    return {{(128 - ACC_W) {value[ACC_W-1]}}, value[ACC_W-1:0]};
  endfunction

  task automatic run_model();
    foreach (model_acc[i, h]) model_acc[i][h] = 0;
    foreach (model_den[i]) model_den[i] = 0;
    foreach (sent[n]) begin
      weight_rec_t r;
      r = sent[n];
      if (r.kind == REC_TILE_START) begin
        for (int i = 0; i < GROUP; i++) begin
          if (r.f_apply[i]) begin
            for (int h = 0; h < head_dim; h++) begin
              model_acc[i][h] =
                  wrap_acc((model_acc[i][h] * wide_t'(r.f_mant[i])) >>> (16 + r.f_exp[i]));
            end
            model_den[i] = (model_den[i] * wide_t'(r.f_mant[i])) >>> (16 + r.f_exp[i]);
          end
        end
      end else if (r.kind == REC_SLOT) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (r.keep[lane]) begin
            int i;
            int token;
            i     = lane % GROUP;
            token = r.token_base + lane / GROUP;
            for (int h = 0; h < head_dim; h++) begin
              wide_t product;
              product = wide_t'(r.w_mant[lane]) * wide_t'(value_of(token, h));
              model_acc[i][h] = wrap_acc(model_acc[i][h] + ((product <<< 12) >>> r.w_exp[lane]));
            end
            model_den[i] = model_den[i] + ((wide_t'(r.w_mant[lane]) <<< 12) >>> r.w_exp[lane]);
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Accumulator sink
  // ==========================================================================

  int acc_percent;
  int beats_received;
  int beats_expected;
  bit job_finished;

  always @(posedge clk) begin
    acc.ready <= ($urandom_range(0, 99) < acc_percent);
    if (rst_n && acc.valid && acc.ready) begin
      int expected_query;
      int expected_chunk;
      int chunks;
      chunks         = head_dim / CHUNK;
      expected_query = beats_received / chunks;
      expected_chunk = beats_received % chunks;
      if (beats_received == 0) begin
        run_model();
      end
      if (acc.query != 4'(expected_query) || acc.chunk != 2'(expected_chunk)) begin
        $error("G%0d: beat %0d is query %0d chunk %0d", GROUP, beats_received, acc.query,
               acc.chunk);
      end
      if (acc.last != (beats_received == beats_expected - 1)) begin
        $error("G%0d: last %0b on beat %0d of %0d", GROUP, acc.last, beats_received,
               beats_expected);
      end
      if (wide_t'(acc.den) != model_den[expected_query]) begin
        $error("G%0d: query %0d den %0d, expected %0d", GROUP, expected_query, acc.den,
               model_den[expected_query]);
      end
      for (int e = 0; e < CHUNK; e++) begin
        wide_t got;
        got = {{(128 - ACC_W) {acc.acc[e][ACC_W-1]}}, acc.acc[e]};
        if (got != model_acc[expected_query][expected_chunk*CHUNK+e]) begin
          $error("G%0d: query %0d element %0d acc %0d, expected %0d", GROUP, expected_query,
                 expected_chunk * CHUNK + e, got,
                 model_acc[expected_query][expected_chunk*CHUNK+e]);
        end
      end
      beats_received++;
      checked++;
      if (acc.last) begin
        job_finished = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int stalls;

  always @(posedge clk) begin
    if (rst_n && value_stall) begin
      stalls++;
    end
  end

  task automatic check_reset_quiet();
    if (weight.ready !== 1'b0 || vrun.req_valid !== 1'b0 || acc.valid !== 1'b0) begin
      $error("G%0d: handshake active in reset", GROUP);
    end
  endtask

  task automatic pulse_start();
    job.job                 <= '0;
    job.job.desc.head_dim   <= 8'(head_dim);
    job.job.desc.group_size <= 8'(group_size);
    job.start               <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
  endtask

  task automatic clear_job();
    send_queue.delete();
    sent.delete();
    kept_sector.delete();
    values.delete();
    beats_received = 0;
    job_finished   = 1'b0;
    expect_stage   = 0;
  endtask

  initial begin
    done            = 1'b0;
    checked         = 0;
    stalls          = 0;
    runs_seen       = 0;
    multi_runs_seen = 0;
    error_mode      = 1'b0;
    error_beats     = 0;
    rst_n           = 1'b0;
    flush_bench     = 1'b0;
    job.start       = 1'b0;
    job.stop        = 1'b0;
    job.job         = '0;
    weight.valid    = 1'b0;
    acc.ready       = 1'b0;
    vrun.req_ready  = 1'b0;
    vrun.beat_valid = 1'b0;
    vrun.beat_err   = 1'b0;
    weight_percent  = 80;
    req_percent     = 80;
    beat_percent    = 80;
    acc_percent     = 80;
    head_dim        = 128;
    group_size      = GROUP;
    clear_job();
    repeat (4) @(posedge clk);
    check_reset_quiet();
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < JOBS; n++) begin
      int disturb;
      int cycles;
      head_dim         = (n % 2 == 0) ? 128 : 64;
      group_size       = (n % 3 == 2) ? $urandom_range(1, GROUP) : GROUP;
      sector_tokens    = 512 / head_dim;
      sectors_per_page = PAGE_TOKENS / sector_tokens;
      sector_density   = (n % 4 == 1) ? 90 : $urandom_range(5, 40);
      keep_density     = (n % 4 == 3) ? 5 : $urandom_range(20, 100);
      weight_percent   = $urandom_range(30, 100);
      req_percent      = $urandom_range(20, 100);
      beat_percent     = (n % 5 == 0) ? 100 : $urandom_range(40, 100);
      acc_percent      = (n % 4 == 0) ? 100 : $urandom_range(10, 90);
      clear_job();
      beats_expected = group_size * head_dim / CHUNK;
      pulse_start();
      make_job();

      disturb    = (n < 3) ? 0 : $urandom_range(0, 5);
      error_mode = (disturb == 4) && $urandom_range(0, 1);
      if (disturb >= 4) begin
        repeat ($urandom_range(20, 400)) @(posedge clk);
        if (disturb == 4) begin
          job.stop    <= 1'b1;
          flush_bench <= 1'b1;
          @(posedge clk);
          job.stop    <= 1'b0;
          flush_bench <= 1'b0;
          @(posedge clk);
          if (!idle) $error("G%0d: not idle after a stop", GROUP);
        end else begin
          rst_n       <= 1'b0;
          flush_bench <= 1'b1;
          repeat ($urandom_range(1, 3)) @(posedge clk);
          check_reset_quiet();
          rst_n       <= 1'b1;
          flush_bench <= 1'b0;
          @(posedge clk);
        end
        send_queue.delete();
        error_mode = 1'b0;
        continue;
      end

      cycles = 0;
      while (!job_finished) begin
        @(posedge clk);
        cycles++;
        if (cycles > 200000) begin
          $error("G%0d: job %0d did not finish", GROUP, n);
          break;
        end
      end
      @(posedge clk);
      if (!idle) $error("G%0d: not idle after the job", GROUP);
      if (beats_received != beats_expected) begin
        $error("G%0d: %0d accumulator beats, expected %0d", GROUP, beats_received, beats_expected);
      end
    end
    if (multi_runs_seen == 0 || stalls == 0) begin
      $error("G%0d: no multi-sector run (%0d) or no value stall (%0d)", GROUP, multi_runs_seen,
             stalls);
    end
    $display("G%0d: %0d runs, %0d multi-sector, %0d stall cycles, %0d error beats", GROUP,
             runs_seen, multi_runs_seen, stalls, error_beats);
    done = 1'b1;
  end

endmodule
