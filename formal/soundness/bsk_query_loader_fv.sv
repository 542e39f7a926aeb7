// ============================================================================
// bsk_query_loader_fv.sv : query rows, margins and visible ends proof
// ============================================================================

module bsk_query_loader_fv
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP = 8,
  parameter int unsigned H     = 4,
  parameter int unsigned KBITS = 4
) (
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic [7:0]            group_size_in,
  input  logic [31:0]           context_in,
  input  logic [GROUP-1:0][31:0] position_in,
  input  logic [DATA_W-1:0]     row_data_in,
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

  logic [7:0]             group_size;
  logic [31:0]            context_length;
  logic [GROUP-1:0][31:0] position;
  logic [DATA_W-1:0]      row_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_size     <= group_size_in;
      context_length <= context_in;
      position       <= position_in;
      row_data       <= row_data_in;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (group_size >= 8'd1 && group_size <= 8'(GROUP));
      assume (context_length >= 32'd1 && context_length <= 32'(MAX_CONTEXT));
      for (int row = 0; row < GROUP; row++) begin
        if (row < int'(group_size)) begin
          assume (position[row] < context_length);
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

  logic loader_idle;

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

  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  assign job.start = rst_n && !started;
  assign job.stop  = 1'b0;

  always_comb begin
    job.job                     = '0;
    job.job.desc.head_dim       = 8'd128;
    job.job.desc.group_size     = group_size;
    job.job.desc.context_length = context_length;
    for (int row = 0; row < GROUP; row++) begin
      job.job.positions[row] = position[row];
    end
  end

  // ==========================================================================
  // Row read, one beat
  // ==========================================================================

  typedef enum logic [1:0] {
    ROWS_WAIT = 2'd0,
    ROWS_SEND = 2'd1,
    ROWS_DONE = 2'd2
  } rows_state_e;

  rows_state_e rows_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
          rows_state <= ROWS_DONE;
        end
      endcase
    end
  end

  assign query_rd.req_ready = (rows_state == ROWS_WAIT) && req_ready_in;
  assign query_rd.rsp_valid = (rows_state == ROWS_SEND) && rsp_go;
  assign query_rd.rsp_data  = row_data;
  assign query_rd.rsp_last  = 1'b1;
  assign query_rd.rsp_err   = 1'b0;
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
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (query.valid && group_size == 8'd3);
    end
  end

endmodule
