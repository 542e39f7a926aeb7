// ============================================================================
// tb_softmax_env.sv : softmax stimulus, reference and checks for one group
// ============================================================================

module tb_softmax_env
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned JOBS  = 24
) (
    input  logic clk,
    output logic done,
    output int   checked
);

  localparam int unsigned TPS = LANES / GROUP;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic        rst_n;
  logic [31:0] weight_underflow;
  logic        idle;

  bsk_job_if job ();
  bsk_surv_if #(.GROUP(GROUP)) surv ();
  bsk_weight_if #(.GROUP(GROUP)) weight ();

  bsk_softmax #(
      .GROUP(GROUP)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job),
      .surv            (surv),
      .weight          (weight),
      .weight_underflow(weight_underflow),
      .idle            (idle)
  );

  // ==========================================================================
  // Reference exp2, from the table formula in real arithmetic
  // ==========================================================================

  int unsigned table_value[65];

  initial begin
    for (int j = 0; j < 65; j++) begin
      real exact;
      exact = 65536.0 * (2.0 ** (-real'(j) / 64.0));
      table_value[j] = int'($floor(exact + 0.5));
    end
  end

  logic [15:0] ls_mant;
  logic [ 5:0] ls_shift;

  function automatic void reference_exp2(input longint difference, output int unsigned mant,
                                         output int unsigned expo);
    longint unsigned scaled;
    int unsigned     e;
    int unsigned     j;
    int unsigned     r;
    int unsigned     m;
    scaled = (longint'(difference) * longint'(ls_mant)) >> ls_shift;
    e = (scaled > 65535) ? 65535 : int'(scaled);
    expo = e >> 10;
    j = (e >> 4) & 63;
    r = e & 15;
    m = table_value[j] - (((table_value[j] - table_value[j+1]) * r + 8) >> 4);
    mant = (m > 65535) ? 65535 : m;
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================

  // Elements of packed score arrays are unsigned, so widen them explicitly
  function automatic longint score(input logic [SCORE_W-1:0] value);
    return longint'($signed(value));
  endfunction

  typedef struct {
    rec_kind_e                            kind;
    int unsigned                          tile_number;
    int unsigned                          token_base;
    logic signed [LANES-1:0][SCORE_W-1:0] scores;
    logic [LANES-1:0]                     keep;
    logic signed [GROUP-1:0][SCORE_W-1:0] m_tile;
    logic [GROUP-1:0]                     m_valid;
    logic signed [GROUP-1:0][SCORE_W-1:0] g_old;
    logic [GROUP-1:0]                     g_old_valid;
    logic                                 job_last;
  } surv_rec_t;

  typedef struct {
    surv_rec_t                            rec;
    logic signed [GROUP-1:0][SCORE_W-1:0] tile_max;
  } expect_t;

  // Corner cases reached
  int        seen_zero;
  int        seen_clamp;
  int        seen_underflow;
  int        seen_skip;
  int        seen_disturb;

  surv_rec_t send_queue         [$];
  expect_t   expect_queue       [$];
  int        underflow_expected;
  int        records_sent;

  // Score difference with its corner cases: zero, small, large, saturating
  function automatic longint pick_difference(input longint limit);
    longint value;
    case ($urandom_range(
        0, 7
    ))
      0:       value = 0;
      1:       value = $urandom_range(1, 15);
      2:       value = $urandom_range(0, 1023);
      3:       value = $urandom_range(0, 1 << 20);
      4:       value = limit;
      default: value = {$urandom} % (limit + 1);
    endcase
    return (value > limit) ? limit : value;
  endfunction

  function automatic logic signed [SCORE_W-1:0] pick_score();
    case ($urandom_range(
        0, 3
    ))
      0:       return SCORE_W'(-(1 << 30));
      1:       return SCORE_W'((1 << 30) - 1);
      default: return SCORE_W'($urandom_range(0, (1 << 31) - 1) - (1 << 30));
    endcase
  endfunction

  task automatic make_job();
    int tiles;
    logic signed [GROUP-1:0][SCORE_W-1:0] g_now;
    logic [GROUP-1:0] g_valid;
    g_valid = '0;
    g_now   = '0;
    tiles   = $urandom_range(1, 4);
    for (int t = 0; t < tiles; t++) begin
      surv_rec_t start_rec;
      surv_rec_t end_rec;
      int        slots;
      start_rec             = '{kind: REC_SLOT, default: '0};
      start_rec.kind        = REC_TILE_START;
      start_rec.tile_number = t;
      for (int q = 0; q < GROUP; q++) begin
        start_rec.g_old[q]       = g_now[q];
        start_rec.g_old_valid[q] = g_valid[q];
        start_rec.m_valid[q]     = g_valid[q] || ($urandom_range(0, 7) != 0);
        if (!start_rec.m_valid[q]) begin
          start_rec.m_tile[q] = pick_score();
        end else if (g_valid[q] && $urandom_range(0, 2) == 0) begin
          start_rec.m_tile[q] = g_now[q];
        end else if (g_valid[q]) begin
          longint room;
          room = ((1 << 30) - 1) - score(g_now[q]);
          start_rec.m_tile[q] = SCORE_W'(score(g_now[q]) + pick_difference(room));
        end else begin
          start_rec.m_tile[q] = pick_score();
        end
        if (start_rec.m_valid[q]) begin
          g_now[q]   = start_rec.m_tile[q];
          g_valid[q] = 1'b1;
        end
      end
      send_queue.push_back(start_rec);

      slots = $urandom_range(0, 6);
      for (int s = 0; s < slots; s++) begin
        surv_rec_t slot_rec;
        slot_rec             = '{kind: REC_SLOT, default: '0};
        slot_rec.kind        = REC_SLOT;
        slot_rec.tile_number = t;
        slot_rec.token_base  = t * TILE_TOKENS + s * TPS;
        for (int lane = 0; lane < LANES; lane++) begin
          int q;
          q = lane % GROUP;
          slot_rec.keep[lane] = start_rec.m_valid[q] && ($urandom_range(0, 9) < 7);
          if (slot_rec.keep[lane]) begin
            longint room;
            room = score(start_rec.m_tile[q]) + (1 << 30);
            slot_rec.scores[lane] = SCORE_W'(score(start_rec.m_tile[q]) - pick_difference(room));
          end else begin
            slot_rec.scores[lane] = pick_score();
          end
        end
        send_queue.push_back(slot_rec);
      end

      end_rec             = '{kind: REC_SLOT, default: '0};
      end_rec.kind        = REC_TILE_END;
      end_rec.tile_number = t;
      end_rec.job_last    = (t == tiles - 1);
      send_queue.push_back(end_rec);
    end
  endtask

  // ==========================================================================
  // Driver, model and monitor
  // ==========================================================================

  logic                                 flush_bench;
  logic signed [GROUP-1:0][SCORE_W-1:0] model_max;
  int                                   ready_percent;

  task automatic drive(input surv_rec_t r);
    surv.kind        <= r.kind;
    surv.tile_number <= TILE_NUM_W'(r.tile_number);
    surv.token_base  <= TOKEN_W'(r.token_base);
    surv.scores      <= r.scores;
    surv.keep        <= r.keep;
    surv.m_tile      <= r.m_tile;
    surv.m_valid     <= r.m_valid;
    surv.g_old       <= r.g_old;
    surv.g_old_valid <= r.g_old_valid;
    surv.job_last    <= r.job_last;
  endtask

  surv_rec_t current;

  always @(posedge clk) begin
    // Monitor
    if (rst_n && weight.valid && weight.ready) begin
      if (expect_queue.size() == 0) begin
        $error("G%0d: weight record with none expected", GROUP);
      end else begin
        expect_t entry;
        entry = expect_queue.pop_front();
        check_record(entry);
      end
    end

    weight.ready <= ($urandom_range(0, 99) < ready_percent);

    if (flush_bench || !rst_n) begin
      surv.valid <= 1'b0;
      expect_queue.delete();
    end else begin
      // Model: take the record the design accepted
      if (surv.valid && surv.ready) begin
        expect_t entry;
        if (current.kind == REC_TILE_START) begin
          model_max = current.m_tile;
        end
        entry.rec      = current;
        entry.tile_max = model_max;
        expect_queue.push_back(entry);
        if (current.kind == REC_SLOT) begin
          for (int lane = 0; lane < LANES; lane++) begin
            int unsigned mant;
            int unsigned expo;
            if (current.keep[lane]) begin
              reference_exp2(score(model_max[lane%GROUP]) - score(current.scores[lane]), mant,
                             expo);
              if (expo >= UNDERFLOW_EXP) begin
                underflow_expected++;
              end
            end
          end
        end
        records_sent++;
      end

      // Driver
      if (!surv.valid || surv.ready) begin
        if (send_queue.size() != 0 && $urandom_range(0, 3) != 0) begin
          current = send_queue.pop_front();
          drive(current);
          surv.valid <= 1'b1;
        end else begin
          surv.valid <= 1'b0;
          surv.kind  <= rec_kind_e'($urandom_range(0, 3));
        end
      end
    end

  end

  task automatic check_record(input expect_t entry);
    int unsigned mant;
    int unsigned expo;
    if (weight.kind !== entry.rec.kind ||
        weight.tile_number !== TILE_NUM_W'(entry.rec.tile_number)) begin
      $error("G%0d: record kind %0d tile %0d, expected kind %0d tile %0d", GROUP, weight.kind,
             weight.tile_number, entry.rec.kind, entry.rec.tile_number);
      return;
    end
    case (entry.rec.kind)
      REC_TILE_START: begin
        for (int q = 0; q < GROUP; q++) begin
          logic apply;
          apply = entry.rec.m_valid[q] && entry.rec.g_old_valid[q] &&
                  (entry.rec.m_tile[q] != entry.rec.g_old[q]);
          if (entry.rec.m_valid[q] && entry.rec.g_old_valid[q] && !apply) begin
            seen_skip++;
          end
          if (weight.f_apply[q] !== apply) begin
            $error("G%0d: query %0d f_apply %0b, expected %0b", GROUP, q, weight.f_apply[q], apply);
          end else if (apply) begin
            reference_exp2(score(entry.rec.m_tile[q]) - score(entry.rec.g_old[q]), mant, expo);
            if (weight.f_mant[q] !== W_MANT_W'(mant) || weight.f_exp[q] !== W_EXP_W'(expo)) begin
              $error("G%0d: query %0d factor (%0d, %0d), expected (%0d, %0d)", GROUP, q,
                     weight.f_mant[q], weight.f_exp[q], mant, expo);
            end
          end
        end
      end
      REC_SLOT: begin
        if (weight.token_base !== TOKEN_W'(entry.rec.token_base)) begin
          $error("G%0d: token base %0d, expected %0d", GROUP, weight.token_base,
                 entry.rec.token_base);
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (weight.keep[lane] !== entry.rec.keep[lane]) begin
            $error("G%0d: lane %0d keep %0b, expected %0b", GROUP, lane, weight.keep[lane],
                   entry.rec.keep[lane]);
          end else if (entry.rec.keep[lane]) begin
            reference_exp2(score(entry.tile_max[lane%GROUP]) - score(entry.rec.scores[lane]), mant,
                           expo);
            seen_zero += int'(score(entry.tile_max[lane%GROUP]) == score(entry.rec.scores[lane]));
            seen_clamp += int'(expo == 63 && mant == 32790);
            seen_underflow += int'(expo >= UNDERFLOW_EXP);
            if (weight.w_mant[lane] !== W_MANT_W'(mant) ||
                weight.w_exp[lane] !== W_EXP_W'(expo)) begin
              $error("G%0d: lane %0d d %0d weight (%0d, %0d), expected (%0d, %0d)", GROUP, lane,
                     score(entry.tile_max[lane%GROUP]) - score(entry.rec.scores[lane]),
                     weight.w_mant[lane], weight.w_exp[lane], mant, expo);
            end
          end
        end
      end
      default: begin
        if (weight.job_last !== entry.rec.job_last) begin
          $error("G%0d: job_last %0b, expected %0b", GROUP, weight.job_last, entry.rec.job_last);
        end
      end
    endcase
    checked++;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic pulse_start();
    job.job               <= '0;
    job.job.desc.ls_mant  <= ls_mant;
    job.job.desc.ls_shift <= ls_shift;
    job.start             <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
  endtask

  task automatic wait_idle(input int limit);
    int cycles;
    cycles = 0;
    while (!idle) begin
      @(posedge clk);
      cycles++;
      if (cycles > limit) begin
        $error("G%0d: idle not reached", GROUP);
        break;
      end
    end
  endtask

  initial begin
    done               = 1'b0;
    checked            = 0;
    rst_n              = 1'b0;
    flush_bench        = 1'b0;
    job.start          = 1'b0;
    job.stop           = 1'b0;
    job.job            = '0;
    surv.valid         = 1'b0;
    weight.ready       = 1'b0;
    ready_percent      = 50;
    underflow_expected = 0;
    records_sent       = 0;
    seen_zero          = 0;
    seen_clamp         = 0;
    seen_underflow     = 0;
    seen_skip          = 0;
    seen_disturb       = 0;
    repeat (4) @(posedge clk);
    if (surv.ready !== 1'b0 || weight.valid !== 1'b0) begin
      $error("G%0d: handshake active in reset", GROUP);
    end
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < JOBS; n++) begin
      int disturb;
      case ($urandom_range(
          0, 3
      ))
        0: begin
          ls_mant  = 16'hFFFF;
          ls_shift = 6'($urandom_range(0, 8));
        end
        1: begin
          ls_mant  = 16'($urandom);
          ls_shift = 6'($urandom_range(32, 63));
        end
        default: begin
          ls_mant  = 16'($urandom);
          ls_shift = 6'($urandom_range(4, 30));
        end
      endcase
      ready_percent      = (n % 3 == 0) ? 100 : $urandom_range(20, 90);
      underflow_expected = 0;
      send_queue.delete();
      pulse_start();
      make_job();

      // Some jobs are stopped or reset while records are in flight
      disturb = (n < 4) ? 0 : $urandom_range(0, 5);
      if (disturb >= 4) begin
        seen_disturb++;
        repeat ($urandom_range(5, 60)) @(posedge clk);
        if (disturb == 4) begin
          job.stop    <= 1'b1;
          flush_bench <= 1'b1;
          @(posedge clk);
          job.stop    <= 1'b0;
          flush_bench <= 1'b0;
        end else begin
          rst_n <= 1'b0;
          repeat ($urandom_range(1, 3)) @(posedge clk);
          if (surv.ready !== 1'b0 || weight.valid !== 1'b0) begin
            $error("G%0d: handshake active in reset", GROUP);
          end
          rst_n <= 1'b1;
        end
        send_queue.delete();
        @(posedge clk);
        wait_idle(20);
        if (expect_queue.size() != 0) $error("G%0d: records left after a stop", GROUP);
        continue;
      end

      while (send_queue.size() != 0 || surv.valid || expect_queue.size() != 0 || !idle) begin
        @(posedge clk);
      end
      if (weight_underflow !== 32'(underflow_expected)) begin
        $error("G%0d: weight_underflow %0d, expected %0d", GROUP, weight_underflow,
               underflow_expected);
      end
    end
    if (seen_zero == 0 || seen_clamp == 0 || seen_underflow == 0 || seen_skip == 0 ||
        seen_disturb == 0) begin
      $error("G%0d: corner missed: zero %0d clamp %0d underflow %0d skip %0d disturb %0d", GROUP,
             seen_zero, seen_clamp, seen_underflow, seen_skip, seen_disturb);
    end
    $display("G%0d corners: zero %0d clamp %0d underflow %0d skip %0d disturb %0d", GROUP,
             seen_zero, seen_clamp, seen_underflow, seen_skip, seen_disturb);
    done = 1'b1;
  end

endmodule
