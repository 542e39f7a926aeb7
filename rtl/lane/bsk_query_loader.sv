// ============================================================================
// bsk_query_loader.sv : query rows, sign sums, margin table, visibility
// ============================================================================

module bsk_query_loader
  import bsk_pkg::BOUND_W;
  import bsk_pkg::CONTEXT_W;
  import bsk_pkg::DATA_W;
  import bsk_pkg::GROUP_MAX;
  import bsk_pkg::KEY_BITS;
  import bsk_pkg::QSUM_W;
  import bsk_pkg::Q_W;
  import bsk_pkg::SECTOR_BYTES;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned H_MAX = 128,
    parameter int unsigned KBITS = KEY_BITS
) (
    input  logic               clk,
    input  logic               rst_n,
           bsk_job_if.unit     job,
           bsk_rd_if.client    query_rd,
           bsk_query_if.loader query,
    output logic               idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned CONTAINER_W = 16;
  localparam int unsigned CONTAINERS = DATA_W / CONTAINER_W;
  localparam int unsigned CONTAINER_LOG = $clog2(CONTAINERS);
  localparam int unsigned H_LOG = $clog2(H_MAX);
  localparam int unsigned BEAT_W = 9;
  localparam int unsigned BEAT_LOG = $clog2(SECTOR_BYTES);
  localparam int unsigned BYTES_W = $clog2(GROUP_MAX * H_MAX * 2) + 1;
  localparam int unsigned ROW_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned FIRST_GROUP = (H_MAX >= 8) ? 8 : H_MAX;
  localparam int unsigned FIRST_SUMS = H_MAX / FIRST_GROUP;
  localparam int unsigned SECOND_GROUP = (FIRST_SUMS >= 4) ? 4 : FIRST_SUMS;
  localparam int unsigned SECOND_SUMS = FIRST_SUMS / SECOND_GROUP;
  localparam int unsigned LAST_PLANE = KBITS - 1;
  localparam int unsigned POSITION_W = 32;

  typedef enum logic [2:0] {
    LOAD_IDLE    = 3'd0,
    LOAD_REQUEST = 3'd1,
    LOAD_DATA    = 3'd2,
    LOAD_SUMS    = 3'd3,
    LOAD_DONE    = 3'd4
  } load_state_e;

  load_state_e                                 state;

  // ==========================================================================
  // Job fields
  // ==========================================================================

  logic        [          7:0]                 group_size;
  logic                                        h128;
  logic        [CONTEXT_W-1:0]                 context_length;
  logic        [    GROUP-1:0][POSITION_W-1:0] position;
  logic        [  BYTES_W-1:0]                 row_bytes;

  always_ff @(posedge clk) begin
    if (job.start) begin
      group_size     <= job.job.desc.group_size;
      h128           <= (job.job.desc.head_dim == 8'd128);
      context_length <= CONTEXT_W'(job.job.desc.context_length);
      for (int row = 0; row < GROUP; row++) begin
        position[row] <= job.job.positions[row];
      end
    end
  end

  assign row_bytes = (BYTES_W'(group_size) << (h128 ? H_LOG + 1 : H_LOG));

  // ==========================================================================
  // Row request
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (job.start) begin
      query_rd.req_addr <= job.job.desc.q_base;
    end
  end

  assign query_rd.req_valid = (state == LOAD_REQUEST) && !job.stop;
  assign query_rd.req_beats = BEAT_W'((row_bytes + BYTES_W'(SECTOR_BYTES - 1)) >> BEAT_LOG);
  assign query_rd.req_tag   = '0;

  // ==========================================================================
  // Row data
  // ==========================================================================

  // Beat b holds containers 32b .. 32b+31 of the rows laid end to end, so
  // every element has a fixed beat number and container for each width.
  logic [BEAT_W-1:0] beat_number;
  logic              beat_take;
  logic              read_error;

  assign beat_take = query_rd.rsp_valid && (state == LOAD_DATA);

  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      beat_number <= '0;
      read_error  <= 1'b0;
    end else if (beat_take) begin
      beat_number <= beat_number + 1'b1;
      read_error  <= read_error || query_rd.rsp_err;
    end
  end

  // Rows are cleared in the cycle after the start, from a copy of the start
  // per row, so that job.start does not reach every query register. No beat
  // can arrive before the request has been issued.
  (* dont_touch = "true" *) logic [GROUP-1:0] clear_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_row <= '0;
    end else begin
      clear_row <= {GROUP{job.start}};
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < GROUP; row++) begin
      for (int h = 0; h < H_MAX; h++) begin
        if (clear_row[row]) begin
          query.q[row][h] <= '0;
        end else if (beat_take) begin
          if (h128) begin
            if (beat_number == BEAT_W'((row * H_MAX + h) >> CONTAINER_LOG)) begin
              query.q[row][h] <= query_rd.rsp_data[((row*H_MAX+h)%CONTAINERS)*CONTAINER_W+:Q_W];
            end
          end else if (h < H_MAX / 2) begin
            if (beat_number == BEAT_W'((row * (H_MAX / 2) + h) >> CONTAINER_LOG)) begin
              query.q[row][h] <= query_rd.rsp_data[((row*(H_MAX/2)+h)%CONTAINERS)*CONTAINER_W+:Q_W];
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sign sums, one row a cycle
  // ==========================================================================

  logic        [ ROW_W-1:0] sum_row;
  logic                     sum_issued;
  logic                     sum_issue;
  logic                     sum_last;
  logic        [       3:1] sum_valid;
  logic        [ ROW_W-1:0] sum_row_stage  [        3:1];

  logic signed [QSUM_W-1:0] positive_first [ FIRST_SUMS];
  logic signed [QSUM_W-1:0] negative_first [ FIRST_SUMS];
  logic signed [QSUM_W-1:0] positive_second[SECOND_SUMS];
  logic signed [QSUM_W-1:0] negative_second[SECOND_SUMS];
  logic signed [QSUM_W-1:0] positive_sum;
  logic signed [QSUM_W-1:0] negative_sum;

  assign sum_issue = (state == LOAD_SUMS) && !sum_issued;
  assign sum_last  = (sum_row == ROW_W'(GROUP - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || job.start || job.stop) begin
      sum_row    <= '0;
      sum_issued <= 1'b0;
      sum_valid  <= '0;
    end else begin
      sum_valid <= {sum_valid[2:1], sum_issue};
      if (sum_issue) begin
        sum_row    <= sum_last ? '0 : sum_row + 1'b1;
        sum_issued <= sum_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_row_stage[1] <= sum_row;
    sum_row_stage[2] <= sum_row_stage[1];
    sum_row_stage[3] <= sum_row_stage[2];
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < FIRST_SUMS; group++) begin
      logic signed [QSUM_W-1:0] positive;
      logic signed [QSUM_W-1:0] negative;
      positive = '0;
      negative = '0;
      for (int element = 0; element < FIRST_GROUP; element++) begin
        logic signed [Q_W-1:0] value;
        value = $signed(query.q[sum_row][group*FIRST_GROUP+element]);
        if (value < 0) begin
          negative = negative + QSUM_W'(value);
        end else begin
          positive = positive + QSUM_W'(value);
        end
      end
      positive_first[group] <= positive;
      negative_first[group] <= negative;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < SECOND_SUMS; group++) begin
      logic signed [QSUM_W-1:0] positive;
      logic signed [QSUM_W-1:0] negative;
      positive = '0;
      negative = '0;
      for (int part = 0; part < SECOND_GROUP; part++) begin
        positive = positive + positive_first[group*SECOND_GROUP+part];
        negative = negative + negative_first[group*SECOND_GROUP+part];
      end
      positive_second[group] <= positive;
      negative_second[group] <= negative;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [QSUM_W-1:0] positive;
    logic signed [QSUM_W-1:0] negative;
    positive = '0;
    negative = '0;
    for (int part = 0; part < SECOND_SUMS; part++) begin
      positive = positive + positive_second[part];
      negative = negative + negative_second[part];
    end
    positive_sum <= positive;
    negative_sum <= negative;
  end

  // ==========================================================================
  // Margin table and visibility
  // ==========================================================================

  logic                 row_write;
  logic [    ROW_W-1:0] write_row;
  logic [CONTEXT_W-1:0] row_end;
  logic [CONTEXT_W-1:0] position_end;

  assign row_write = sum_valid[3];
  assign write_row = sum_row_stage[3];
  assign position_end = (position[write_row] >= POSITION_W'(context_length))
                        ? context_length : CONTEXT_W'(position[write_row]) + 1'b1;
  assign row_end = (8'(write_row) < group_size) ? position_end : '0;

  always_ff @(posedge clk) begin
    if (row_write) begin
      for (int plane = 0; plane < KBITS; plane++) begin
        logic signed [BOUND_W-1:0] positive;
        logic signed [BOUND_W-1:0] negative;
        positive = BOUND_W'(positive_sum);
        negative = BOUND_W'(negative_sum);
        query.ub_margin[write_row][plane] <= (positive <<< (LAST_PLANE - plane)) - positive;
        query.lb_margin[write_row][plane] <= (negative <<< (LAST_PLANE - plane)) - negative;
      end
      query.visible_end[write_row] <= row_end;
    end
  end

  always_ff @(posedge clk) begin
    if (job.start) begin
      query.visible_max <= '0;
    end else if (row_write && row_end > query.visible_max) begin
      query.visible_max <= row_end;
    end
  end

  // ==========================================================================
  // Load sequence
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LOAD_IDLE;
    end else if (job.stop) begin
      // The read path drops the rest of a stopped job's rows itself
      state <= LOAD_IDLE;
    end else begin
      unique case (state)
        LOAD_IDLE: begin
          if (job.start) begin
            state <= LOAD_REQUEST;
          end
        end
        LOAD_REQUEST: begin
          if (query_rd.req_ready) begin
            state <= LOAD_DATA;
          end
        end
        LOAD_DATA: begin
          if (query_rd.rsp_valid && query_rd.rsp_last) begin
            state <= LOAD_SUMS;
          end
        end
        LOAD_SUMS: begin
          if (row_write && write_row == ROW_W'(GROUP - 1)) begin
            state <= LOAD_DONE;
          end
        end
        LOAD_DONE: begin
          if (job.start) begin
            state <= LOAD_REQUEST;
          end
        end
        default: begin
          state <= LOAD_IDLE;
        end
      endcase
    end
  end

  // Rows with a read error never become valid, because the job is stopped
  always_ff @(posedge clk) begin
    if (!rst_n || job.start || job.stop) begin
      query.valid <= 1'b0;
    end else if (row_write && write_row == ROW_W'(GROUP - 1)) begin
      query.valid <= !read_error;
    end
  end

  always_ff @(posedge clk) begin
    if (job.start) begin
      query.h128 <= (job.job.desc.head_dim == 8'd128);
    end
  end

  assign idle = (state == LOAD_IDLE) || (state == LOAD_DONE);

endmodule
