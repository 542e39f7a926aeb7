// ============================================================================
// tb_query_loader_env.sv : query loader read server and row checks
// ============================================================================

module tb_query_loader_env
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned JOBS  = 40
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned H_FULL = 128;
  localparam int unsigned JOB_CYCLES = 2000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned CONTAINERS = DATA_W / 16;

  typedef enum int {
    CASE_RANDOM,
    CASE_ZERO,
    CASE_MINIMUM,
    CASE_STOP,
    CASE_READ_ERROR,
    CASE_RESET,
    CASE_KINDS
  } case_e;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic rst_n;
  logic idle;

  bsk_job_if job ();
  bsk_rd_if query_rd ();
  bsk_query_if #(.GROUP(GROUP)) query ();

  bsk_query_loader #(
      .GROUP(GROUP),
      .H_MAX(H_FULL)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job),
      .query_rd(query_rd),
      .query   (query),
      .idle    (idle)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  int           errors;
  int           rows_checked;
  case_e        job_case;
  int           head_dim;
  int           group_size;
  int           context_length;
  logic  [63:0] q_base;
  int           position       [GROUP_MAX];
  logic  [15:0] container      [    GROUP] [H_FULL];

  bit           request_open;
  int           beats_total;
  int           beats_sent;
  int           error_beat;
  int           ready_percent;
  int           beat_percent;

  task automatic fail(string message);
    errors++;
    $error("GROUP %0d case %s: %s", GROUP, job_case.name(), message);
    if (errors >= ERROR_LIMIT) $finish;
  endtask

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int element(int row, int h);
    logic signed [Q_W-1:0] value;
    value = container[row][h][Q_W-1:0];
    return int'(value);
  endfunction

  // ==========================================================================
  // Read server: one request, beats in order, random gaps
  // ==========================================================================

  task automatic serve();
    query_rd.rsp_valid <= 1'b0;
    query_rd.rsp_last  <= 1'b0;
    query_rd.rsp_err   <= 1'b0;
    if (query_rd.req_valid && query_rd.req_ready) begin
      if (request_open) fail("second request while one is open");
      if (query_rd.req_addr != q_base) fail("request address");
      if (int'(query_rd.req_beats) != beats_total) begin
        fail($sformatf("request of %0d beats, expected %0d", query_rd.req_beats, beats_total));
      end
      request_open = 1'b1;
      beats_sent   = 0;
    end
    query_rd.req_ready <= (int'($urandom % 100) < ready_percent);

    if (request_open && int'($urandom % 100) < beat_percent) begin
      logic [DATA_W-1:0] data;
      for (int slot = 0; slot < CONTAINERS; slot++) begin
        int flat;
        int row;
        int h;
        flat = beats_sent * CONTAINERS + slot;
        row  = flat / head_dim;
        h    = flat % head_dim;
        data[slot*16+:16] = (row < GROUP) ? container[row][h] : 16'(($urandom));
      end
      query_rd.rsp_valid <= 1'b1;
      query_rd.rsp_data  <= data;
      query_rd.rsp_last  <= (beats_sent == beats_total - 1);
      query_rd.rsp_err   <= (beats_sent == error_beat);
      query_rd.rsp_tag   <= '0;
      beats_sent++;
      if (beats_sent == beats_total) request_open = 1'b0;
    end
  endtask

  // ==========================================================================
  // Row checks against the bench's own arithmetic
  // ==========================================================================

  task automatic check_rows();
    int expected_max;
    expected_max = 0;
    if (query.h128 != (head_dim == 128)) fail("h128");
    for (int row = 0; row < GROUP; row++) begin
      longint positive;
      longint negative;
      int     expected_end;
      positive = 0;
      negative = 0;
      for (int h = 0; h < H_FULL; h++) begin
        int value;
        value = (row < group_size && h < head_dim) ? element(row, h) : 0;
        if ($signed(query.q[row][h]) != value) begin
          fail($sformatf("q[%0d][%0d] = %0d, expected %0d", row, h, $signed(query.q[row][h]), value
               ));
        end
        if (value > 0) positive += value;
        if (value < 0) negative += value;
      end
      for (int plane = 0; plane < KEY_BITS; plane++) begin
        longint unseen;
        unseen = (longint'(1) <<< (KEY_BITS - 1 - plane)) - 1;
        if ($signed(
                query.ub_margin[row][plane]
            ) != positive * unseen || $signed(
                query.lb_margin[row][plane]
            ) != negative * unseen) begin
          fail($sformatf(
               "row %0d plane %0d margins %0d %0d, expected %0d %0d",
               row,
               plane,
               $signed(
                   query.ub_margin[row][plane]
               ),
               $signed(
                   query.lb_margin[row][plane]
               ),
               positive * unseen,
               negative * unseen
               ));
        end
      end
      expected_end = 0;
      if (row < group_size) begin
        expected_end = (position[row] + 1 < context_length) ? position[row] + 1 : context_length;
      end
      if (int'(query.visible_end[row]) != expected_end) begin
        fail($sformatf(
             "row %0d visible end %0d, expected %0d", row, query.visible_end[row], expected_end));
      end
      if (expected_end > expected_max) expected_max = expected_end;
      rows_checked++;
    end
    if (int'(query.visible_max) != expected_max) fail("visible max");
  endtask

  // ==========================================================================
  // Job sequence
  // ==========================================================================

  initial begin
    int cycles;
    int abort_at;

    done               = 1'b0;
    errors             = 0;
    rows_checked       = 0;
    request_open       = 1'b0;
    rst_n              = 1'b0;
    job.start          = 1'b0;
    job.stop           = 1'b0;
    job.job            = '0;
    query_rd.req_ready = 1'b0;
    query_rd.rsp_valid = 1'b0;
    query_rd.rsp_last  = 1'b0;
    query_rd.rsp_err   = 1'b0;
    query_rd.rsp_data  = '0;
    query_rd.rsp_tag   = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int number = 0; number < JOBS; number++) begin
      job_t next_job;
      job_case       = case_e'(number % CASE_KINDS);
      head_dim       = ($urandom % 2) ? 128 : 64;
      group_size     = (number % 7 == 0) ? GROUP : random_range(1, GROUP);
      context_length = random_range(1, 131072);
      q_base         = {$urandom, $urandom} & ~64'h3F;
      beats_total    = (group_size * 2 * head_dim + 63) / 64;
      error_beat     = (job_case == CASE_READ_ERROR) ? random_range(0, beats_total - 1) : -1;
      ready_percent  = random_range(20, 100);
      beat_percent   = random_range(20, 100);
      for (int row = 0; row < GROUP_MAX; row++) begin
        position[row] = (number % 3 == 0) ? random_range(0, 300) :
            random_range(0, context_length - 1);
        if (position[row] >= context_length) position[row] = context_length - 1;
      end
      for (int row = 0; row < GROUP; row++) begin
        for (int h = 0; h < H_FULL; h++) begin
          unique case (job_case)
            CASE_ZERO:    container[row][h] = {4'($urandom), 12'h000};
            CASE_MINIMUM: container[row][h] = {4'($urandom), 12'h800};
            default:      container[row][h] = 16'($urandom);
          endcase
        end
      end

      next_job                     = '0;
      next_job.desc.head_dim       = 8'(head_dim);
      next_job.desc.group_size     = 8'(group_size);
      next_job.desc.context_length = 32'(context_length);
      next_job.desc.q_base         = q_base;
      for (int row = 0; row < GROUP_MAX; row++) begin
        next_job.positions[row] = 32'(position[row]);
      end
      job.job   <= next_job;
      job.start <= 1'b1;
      @(posedge clk);
      job.start <= 1'b0;

      abort_at = -1;
      if (job_case inside {CASE_STOP, CASE_RESET}) abort_at = random_range(1, 4 * beats_total);
      cycles = 0;
      do begin
        @(posedge clk);
        serve();
        cycles++;
        if (cycles == abort_at) break;
        if (job_case == CASE_READ_ERROR && !request_open && beats_sent == beats_total
            && cycles > 4 * beats_total + 40)
          break;
        if (cycles > JOB_CYCLES) begin
          fail("rows never became valid");
          break;
        end
      end while (!query.valid);

      if (query.valid) begin
        if (job_case == CASE_READ_ERROR) fail("rows valid after a read error");
        else check_rows();
      end

      // Stop or reset, possibly with part of the request not yet returned
      if (job_case == CASE_RESET && cycles == abort_at) begin
        rst_n              <= 1'b0;
        query_rd.rsp_valid <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        request_open = 1'b0;
      end else if (job_case != CASE_RANDOM || $urandom % 2) begin
        // The read path drops the rest of the request from the stop cycle on
        job.stop           <= 1'b1;
        query_rd.rsp_valid <= 1'b0;
        request_open = 1'b0;
        @(posedge clk);
        serve();
        job.stop <= 1'b0;
      end
      cycles = 0;
      while (request_open || !idle) begin
        @(posedge clk);
        serve();
        if (query.valid) fail("rows valid after a stop");
        if (++cycles > JOB_CYCLES) begin
          fail("never idle after the job");
          break;
        end
      end
      @(posedge clk);
      serve();
    end

    $display("tb_query_loader GROUP %0d: %0d rows checked, %0d errors", GROUP, rows_checked,
             errors);
    if (rows_checked == 0) fail("nothing was checked");
    done = 1'b1;
  end

endmodule
