// ============================================================================
// bsk_query_loader_fv.sv : query rows, margins and visible ends proof
// ============================================================================

module bsk_query_loader_fv
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP      = 8,
  parameter int unsigned H          = 4,
  parameter int unsigned KBITS      = 4,
  parameter bit          INVARIANTS = 1'b1
) (
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic                  start_in,
  input  logic                  stop_in,
  input  logic [7:0]            group_size_in,
  input  logic [31:0]           context_in,
  input  logic [GROUP-1:0][31:0] position_in,
  input  logic [DATA_W-1:0]     row_data_in,
  input  logic                  row_err_in,
  input  logic                  req_ready_in,
  input  logic                  rsp_go,

  output logic                  loaded
);

  localparam int unsigned CONTAINER_W = 16;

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

  // ==========================================================================
  // Jobs: started while the loader is idle, stopped at any time
  // ==========================================================================

  logic                   start;
  logic                   stop;
  logic                   loader_idle;
  logic                   job_live;
  logic                   started;
  logic [7:0]             group_size;
  logic [31:0]            context_length;
  logic [GROUP-1:0][31:0] position;

  assign start = rst_n && start_in;
  assign stop  = rst_n && stop_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_live <= 1'b0;
      started  <= 1'b0;
    end else if (stop) begin
      job_live <= 1'b0;
    end else if (start) begin
      job_live <= 1'b1;
      started  <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      group_size     <= group_size_in;
      context_length <= context_in;
      position       <= position_in;
    end
  end

  // A cluster starts a job only when every unit is idle, and a stop never
  // comes with a start
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(start_in && stop_in));
      if (start_in) begin
        assume (loader_idle);
        assume (group_size_in >= 8'd1 && group_size_in <= 8'(GROUP));
        assume (context_in >= 32'd1 && context_in <= 32'(MAX_CONTEXT));
        for (int row = 0; row < GROUP; row++) begin
          if (row < int'(group_size_in)) begin
            assume (position_in[row] < context_in);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  bsk_job_if job ();
  bsk_rd_if query_rd ();
  bsk_query_if #(
    .GROUP(GROUP),
    .H    (H),
    .KBITS(KBITS)
  ) query ();

  bsk_query_loader #(
    .GROUP(GROUP),
    .H_MAX(H),
    .KBITS(KBITS)
  ) u_query_loader (
    .clk     (clk),
    .rst_n   (rst_n),
    .job     (job),
    .query_rd(query_rd),
    .query   (query),
    .idle    (loader_idle)
  );

  assign job.start = start;
  assign job.stop  = stop;

  always_comb begin
    job.job                     = '0;
    job.job.desc.head_dim       = 8'd128;
    job.job.desc.group_size     = group_size_in;
    job.job.desc.context_length = context_in;
    for (int row = 0; row < GROUP; row++) begin
      job.job.positions[row] = position_in[row];
    end
  end

  // ==========================================================================
  // Row read, one beat, dropped by the read path on a stop
  // ==========================================================================

  typedef enum logic [1:0] {
    ROWS_IDLE = 2'd0,
    ROWS_WAIT = 2'd1,
    ROWS_SEND = 2'd2,
    ROWS_DONE = 2'd3
  } rows_state_e;

  rows_state_e       rows_state;
  logic [DATA_W-1:0] row_data;
  logic              row_err;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      rows_state <= ROWS_IDLE;
    end else if (start) begin
      rows_state <= ROWS_WAIT;
    end else begin
      unique case (rows_state)
        ROWS_WAIT: begin
          if (query_rd.req_valid && query_rd.req_ready) begin
            rows_state <= ROWS_SEND;
          end
        end
        ROWS_SEND: begin
          if (query_rd.rsp_valid) begin
            rows_state <= ROWS_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (query_rd.rsp_valid) begin
      row_data <= row_data_in;
      row_err  <= row_err_in;
    end
  end

  assign query_rd.req_ready = (rows_state == ROWS_WAIT) && req_ready_in;
  assign query_rd.rsp_valid = (rows_state == ROWS_SEND) && rsp_go && !stop;
  assign query_rd.rsp_data  = row_data_in;
  assign query_rd.rsp_last  = 1'b1;
  assign query_rd.rsp_err   = row_err_in;
  assign query_rd.rsp_tag   = '0;

  always @(posedge clk) begin
    if (rst_n && query_rd.req_valid) begin
      assert (query_rd.req_beats == 9'd1);
    end
  end

  // ==========================================================================
  // Expected rows, sums, margins and visibility
  // ==========================================================================

  logic signed [GROUP-1:0][H-1:0][Q_W-1:0] expected_q;
  logic signed [GROUP-1:0][BOUND_W-1:0]    positive_sum;
  logic signed [GROUP-1:0][BOUND_W-1:0]    negative_sum;
  logic        [GROUP-1:0][CONTEXT_W-1:0]  expected_end;
  logic        [CONTEXT_W-1:0]             expected_max;

  always_comb begin
    expected_max = '0;
    for (int row = 0; row < GROUP; row++) begin
      positive_sum[row] = '0;
      negative_sum[row] = '0;
      for (int h = 0; h < H; h++) begin
        expected_q[row][h] = row_data[(row*H+h)*CONTAINER_W+:Q_W];
        if ($signed(expected_q[row][h]) < 0) begin
          negative_sum[row] = negative_sum[row] + BOUND_W'($signed(expected_q[row][h]));
        end else begin
          positive_sum[row] = positive_sum[row] + BOUND_W'($signed(expected_q[row][h]));
        end
      end
      if (row >= int'(group_size)) begin
        expected_end[row] = '0;
      end else if (position[row] + 32'd1 < context_length) begin
        expected_end[row] = CONTEXT_W'(position[row] + 32'd1);
      end else begin
        expected_end[row] = CONTEXT_W'(context_length);
      end
      if (expected_end[row] > expected_max) begin
        expected_max = expected_end[row];
      end
    end
  end

  assign loaded = query.valid;

  // Values are compared once, when valid rises, and must then hold
  logic                                            valid_last;
  logic signed [GROUP-1:0][H-1:0][Q_W-1:0]         q_last;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] ub_last;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] lb_last;
  logic        [GROUP-1:0][CONTEXT_W-1:0]          end_last;
  logic        [CONTEXT_W-1:0]                     max_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_last <= 1'b0;
    end else begin
      valid_last <= query.valid;
    end
    q_last   <= query.q;
    ub_last  <= query.ub_margin;
    lb_last  <= query.lb_margin;
    end_last <= query.visible_end;
    max_last <= query.visible_max;
  end

  always @(posedge clk) begin
    if (rst_n && query.valid && !valid_last) begin
      assert (query.h128);
      assert (!row_err);
      assert (query.visible_max == expected_max);
      for (int row = 0; row < GROUP; row++) begin
        assert (query.visible_end[row] == expected_end[row]);
        if (row < int'(group_size)) begin
          for (int h = 0; h < H; h++) begin
            assert (query.q[row][h] == expected_q[row][h]);
          end
          for (int plane = 0; plane < KBITS; plane++) begin
            assert ($signed(query.ub_margin[row][plane])
                    == (positive_sum[row] <<< (KBITS - 1 - plane)) - positive_sum[row]);
            assert ($signed(query.lb_margin[row][plane])
                    == (negative_sum[row] <<< (KBITS - 1 - plane)) - negative_sum[row]);
          end
        end
      end
    end
    if (rst_n && query.valid && valid_last) begin
      assert (query.h128);
      assert (query.q == q_last && query.ub_margin == ub_last && query.lb_margin == lb_last);
      assert (query.visible_end == end_last && query.visible_max == max_last);
    end
    if (rst_n && query.valid) begin
      assert (job_live && !row_err);
    end
  end

  // Jobs seen, for the covers
  logic [1:0] jobs_started;
  logic       stopped_once;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_started <= '0;
      stopped_once <= 1'b0;
    end else begin
      if (start && jobs_started != 2'd3) begin
        jobs_started <= jobs_started + 2'd1;
      end
      if (stop && job_live) begin
        stopped_once <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (query.valid && group_size == 8'd3);
      cover (query.valid && stopped_once && jobs_started == 2'd3);
      cover (u_query_loader.state == 3'd4 && row_err && !query.valid);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // The sum phase counts the cycles since the row beat was taken. Row p is
  // issued in phase p and written in phase p + 3, and the last write moves
  // the loader to done in phase GROUP + 3.
  localparam int unsigned PHASE_DONE = GROUP + 3;

  logic       just_started;
  logic [4:0] phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      just_started <= 1'b0;
    end else begin
      just_started <= job.start;
    end
    if (!rst_n || start || stop) begin
      phase <= '0;
    end else if (rows_state == ROWS_DONE && phase != 5'(PHASE_DONE)) begin
      phase <= phase + 5'd1;
    end
  end

  logic [CONTEXT_W-1:0] written_max;
  int unsigned          written;

  always_comb begin
    written     = (phase >= 5'd3) ? int'(phase) - 3 : 0;
    written_max = '0;
    for (int row = 0; row < GROUP; row++) begin
      if (row < written && expected_end[row] > written_max) begin
        written_max = expected_end[row];
      end
    end
  end

  // The bounded task leaves the invariants out, so that a fault shows as a
  // failed property
  always_comb begin
    if (INVARIANTS && !first_cycle && rst_n) begin
      // Load sequence against the jobs and the row read
      assert (u_query_loader.state <= 3'd4);
      assert (job_live == (rows_state != ROWS_IDLE));
      assert (!job_live || started);
      assert ((u_query_loader.state == 3'd0) == (rows_state == ROWS_IDLE));
      assert ((u_query_loader.state == 3'd1) == (rows_state == ROWS_WAIT));
      assert ((u_query_loader.state == 3'd2) == (rows_state == ROWS_SEND));
      assert ((u_query_loader.state == 3'd3) == (rows_state == ROWS_DONE && phase < 5'(PHASE_DONE)));
      assert ((u_query_loader.state == 3'd4) == (rows_state == ROWS_DONE && phase == 5'(PHASE_DONE)));
      assert (rows_state == ROWS_DONE || phase == '0);
      assert (phase <= 5'(PHASE_DONE));
      assert (!just_started || (job_live && u_query_loader.state == 3'd1));
      assert (u_query_loader.clear_row == {GROUP{just_started}});
      if (rows_state != ROWS_IDLE) begin
        assert (u_query_loader.read_error == (rows_state == ROWS_DONE && row_err));
        assert (u_query_loader.beat_number == ((rows_state == ROWS_DONE) ? 9'd1 : 9'd0));
      end
      assert (query.valid == (u_query_loader.state == 3'd4 && !row_err));

      // Job fields
      if (started) begin
        assert (u_query_loader.group_size == group_size);
        assert (u_query_loader.h128 && query.h128);
        assert (u_query_loader.context_length == CONTEXT_W'(context_length));
        assert (u_query_loader.position == position);
        assert (group_size >= 8'd1 && group_size <= 8'(GROUP));
        assert (context_length >= 32'd1 && context_length <= 32'(MAX_CONTEXT));
        for (int row = 0; row < GROUP; row++) begin
          if (row < int'(group_size)) begin
            assert (position[row] < context_length);
          end
        end
      end

      // Rows, sum stages and the margin table once the beat is in
      if (rows_state != ROWS_DONE) begin
        assert (!u_query_loader.sum_issued && u_query_loader.sum_row == '0);
        assert (u_query_loader.sum_valid == '0);
      end else begin
        assert (u_query_loader.sum_issued == (phase >= 5'(GROUP)));
        assert (u_query_loader.sum_row == ((phase < 5'(GROUP)) ? 3'(phase) : 3'd0));
        for (int stage = 1; stage <= 3; stage++) begin
          assert (u_query_loader.sum_valid[stage] == (int'(phase) >= stage && int'(phase) - stage < GROUP));
        end
        for (int row = 0; row < GROUP; row++) begin
          for (int h = 0; h < H; h++) begin
            assert (query.q[row][h] == expected_q[row][h]);
          end
        end
        if (u_query_loader.sum_valid[1]) begin
          assert (u_query_loader.sum_row_stage[1] == 3'(phase - 5'd1));
          assert (BOUND_W'(u_query_loader.positive_first[0])
                  == positive_sum[u_query_loader.sum_row_stage[1]]);
          assert (BOUND_W'(u_query_loader.negative_first[0])
                  == negative_sum[u_query_loader.sum_row_stage[1]]);
        end
        if (u_query_loader.sum_valid[2]) begin
          assert (u_query_loader.sum_row_stage[2] == 3'(phase - 5'd2));
          assert (BOUND_W'(u_query_loader.positive_second[0])
                  == positive_sum[u_query_loader.sum_row_stage[2]]);
          assert (BOUND_W'(u_query_loader.negative_second[0])
                  == negative_sum[u_query_loader.sum_row_stage[2]]);
        end
        if (u_query_loader.sum_valid[3]) begin
          assert (u_query_loader.sum_row_stage[3] == 3'(phase - 5'd3));
          assert (BOUND_W'(u_query_loader.positive_sum) == positive_sum[u_query_loader.sum_row_stage[3]]);
          assert (BOUND_W'(u_query_loader.negative_sum) == negative_sum[u_query_loader.sum_row_stage[3]]);
        end
        for (int row = 0; row < GROUP; row++) begin
          if (row < written) begin
            assert (query.visible_end[row] == expected_end[row]);
            for (int plane = 0; plane < KBITS; plane++) begin
              assert ($signed(query.ub_margin[row][plane])
                      == (positive_sum[row] <<< (KBITS - 1 - plane)) - positive_sum[row]);
              assert ($signed(query.lb_margin[row][plane])
                      == (negative_sum[row] <<< (KBITS - 1 - plane)) - negative_sum[row]);
            end
          end
        end
      end
      if (job_live) begin
        assert (query.visible_max == written_max);
      end

      // Values held once valid
      if (valid_last && query.valid) begin
        assert (query.q == q_last && query.ub_margin == ub_last && query.lb_margin == lb_last);
        assert (query.visible_end == end_last && query.visible_max == max_last);
      end
    end
  end

endmodule
