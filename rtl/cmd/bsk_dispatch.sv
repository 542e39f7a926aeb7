// ============================================================================
// bsk_dispatch.sv : cluster dispatch, stop and job end
// ============================================================================

module bsk_dispatch
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS    = 1,
    parameter int unsigned QUEUE_COUNT = QUEUES
) (
    input logic clk,
    input logic rst_n,

          bsk_job_if.ctrl                    job         [CLUSTERS],
    input logic               [CLUSTERS-1:0] cluster_idle,
    input job_stats_t                        stats       [CLUSTERS],
          bsk_job_err_if.sink                job_err,
          bsk_wb_done_if.cmd                 wb_done,

    input  logic [3:0] fence,
    output logic [3:0] fence_done,
    input  logic       commit_pending,
    output logic       commit_allowed,

    // Jobs ready in their queues
    input  logic [QUEUE_COUNT-1:0] dispatch_ready,
    input  logic [QUEUE_COUNT-1:0] dispatch_ready_next,
    input  logic [           31:0] sq_head            [QUEUE_COUNT],
    output logic                   cluster_available,
    output logic [QUEUE_COUNT-1:0] running,
    output logic [QUEUE_COUNT-1:0] stoppable,
    output logic                   dispatch_valid,
    output logic [    QUEUE_W-1:0] dispatch_queue,
    input  logic [QUEUE_COUNT-1:0] quiesce_pend,
    input  logic [QUEUE_COUNT-1:0] abort_pend,

    // Descriptor buffer
    output logic              buf_rd_en,
    output logic [ QUEUE_W:0] buf_rd_addr,
    input  logic [DATA_W-1:0] buf_rd_data,

    // Job left in its ring
    output logic [CLUSTERS-1:0] requeue_valid,
    output logic [ QUEUE_W-1:0] requeue_queue[CLUSTERS],
    output logic [        31:0] requeue_index[CLUSTERS],

    // Completion records
    output logic     [CLUSTERS-1:0] crec_valid,
    output cpl_rec_t                crec       [CLUSTERS],
    input  logic     [CLUSTERS-1:0] crec_accept
);

  typedef enum logic [2:0] {
    C_FREE,
    C_LOAD,
    C_RUN,
    C_STOP,
    C_REC
  } cluster_state_e;

  typedef enum logic [2:0] {
    R_ERROR,
    R_ABORT,
    R_QUIESCE,
    R_FENCE
  } stop_reason_e;

  typedef enum logic [1:0] {
    D_IDLE,
    D_BEAT0,
    D_BEAT1
  } load_state_e;

  localparam int unsigned CLUSTER_SEL_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;

  cluster_state_e                     state            [CLUSTERS];
  stop_reason_e                       reason           [CLUSTERS];
  job_t                               job_reg          [CLUSTERS];
  job_stats_t                         stats_reg        [CLUSTERS];
  status_e                            status           [CLUSTERS];
  logic           [     CLUSTERS-1:0] start_reg;
  logic           [     CLUSTERS-1:0] stop_reg;
  logic           [     CLUSTERS-1:0] stop_armed;
  logic           [     CLUSTERS-1:0] entered;

  load_state_e                        load_state;
  logic           [      QUEUE_W-1:0] load_queue;
  logic           [             31:0] load_index;
  desc_beat0_t                        load_desc;

  // ==========================================================================
  // Dispatch choice
  // ==========================================================================

  logic           [     CLUSTERS-1:0] cluster_free;
  logic                               any_free;
  logic           [CLUSTER_SEL_W-1:0] free_cluster;
  logic                               any_ready;
  logic           [      QUEUE_W-1:0] ready_queue;
  logic                               any_ready_next;
  logic           [      QUEUE_W-1:0] ready_queue_next;

  always_comb begin
    for (int c = 0; c < CLUSTERS; c++) begin
      cluster_free[c] = state[c] == C_FREE && cluster_idle[c] && !fence[c];
    end
    any_free     = 1'b0;
    free_cluster = '0;
    for (int c = CLUSTERS - 1; c >= 0; c--) begin
      if (cluster_free[c]) begin
        any_free     = 1'b1;
        free_cluster = CLUSTER_SEL_W'(c);
      end
    end
    any_ready        = 1'b0;
    ready_queue      = '0;
    any_ready_next   = 1'b0;
    ready_queue_next = '0;
    for (int q = QUEUE_COUNT - 1; q >= 0; q--) begin
      if (dispatch_ready[q]) begin
        any_ready   = 1'b1;
        ready_queue = QUEUE_W'(q);
      end
      if (dispatch_ready_next[q]) begin
        any_ready_next   = 1'b1;
        ready_queue_next = QUEUE_W'(q);
      end
    end
  end

  assign cluster_available = any_free;

  // Queues whose job holds a cluster, up to the end of its run
  always_comb begin
    running = '0;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (state[c] == C_LOAD) begin
        running[load_queue] = 1'b1;
      end else if (state[c] == C_RUN || state[c] == C_STOP) begin
        running[job_reg[c].qid] = 1'b1;
      end
    end
  end

  // Queues whose job a stop can still reach or is still stopping. A job in
  // writeback and a record on its way out are not counted.
  always_comb begin
    stoppable = '0;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (state[c] == C_LOAD) begin
        stoppable[load_queue] = 1'b1;
      end else if ((state[c] == C_RUN && !entered[c]) || state[c] == C_STOP) begin
        stoppable[job_reg[c].qid] = 1'b1;
      end
    end
  end

  assign dispatch_valid = load_state == D_IDLE && any_ready && any_free && !commit_pending;
  assign dispatch_queue = ready_queue;

  // Two buffer reads fill the job register, and the first word is read
  // whenever a job is ready. The read address and enable are registered from
  // the next cycle's load state and ready queue, because the address fans
  // out to every tile of the buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_rd_en   <= 1'b0;
      buf_rd_addr <= '0;
    end else if (load_state == D_IDLE && dispatch_valid) begin
      buf_rd_en   <= 1'b1;
      buf_rd_addr <= {ready_queue, 1'b1};
    end else begin
      buf_rd_en   <= load_state != D_BEAT0 && any_ready_next;
      buf_rd_addr <= {ready_queue_next, 1'b0};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state <= D_IDLE;
      load_queue <= '0;
      load_index <= '0;
      load_desc  <= '0;
    end else begin
      case (load_state)
        D_IDLE: begin
          if (dispatch_valid) begin
            load_state <= D_BEAT0;
            load_queue <= ready_queue;
            load_index <= sq_head[ready_queue];
          end
        end
        D_BEAT0: begin
          load_state <= D_BEAT1;
          load_desc  <= desc_beat0_t'(buf_rd_data);
        end
        default: load_state <= D_IDLE;
      endcase
    end
  end

  // Settings change only while no cluster holds a job
  logic [CLUSTERS-1:0] cluster_quiet;

  always_comb begin
    for (int c = 0; c < CLUSTERS; c++) begin
      cluster_quiet[c] = state[c] == C_FREE || state[c] == C_REC;
    end
  end

  assign commit_allowed = load_state == D_IDLE && &cluster_quiet;

  // ==========================================================================
  // Per-cluster job control
  // ==========================================================================

  logic [CLUSTERS-1:0] error_hit;
  logic [CLUSTERS-1:0] entered_now;
  logic [CLUSTERS-1:0] done_hit;
  logic [CLUSTERS-1:0] stop_now;
  logic [CLUSTERS-1:0] stop_end;

  logic accepting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepting <= 1'b0;
    end else begin
      accepting <= 1'b1;
    end
  end

  assign wb_done.ready = accepting;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    logic [QUEUE_W-1:0] queue;

    assign queue = job_reg[c].qid;
    assign error_hit[c] = job_err.valid && 32'(job_err.cluster) == c;
    assign entered_now[c] = entered[c] || (wb_done.entered && 32'(wb_done.entered_cluster) == c);
    assign done_hit[c] = wb_done.valid && 32'(wb_done.cluster) == c;

    // Stop only a running job that has not reached writeback
    assign stop_now[c] = state[c] == C_RUN && !start_reg[c] && !entered_now[c] && !done_hit[c] &&
                         (error_hit[c] || abort_pend[queue] || quiesce_pend[queue] || fence[c]);
    assign stop_end[c] = state[c] == C_STOP && stop_armed[c] && cluster_idle[c];

    assign requeue_valid[c] = stop_end[c] && (reason[c] == R_QUIESCE || reason[c] == R_FENCE);
    assign requeue_queue[c] = queue;
    assign requeue_index[c] = job_reg[c].sq_index;

    assign job[c].start = start_reg[c];
    assign job[c].stop = stop_reg[c];
    assign job[c].job = job_reg[c];

    assign crec_valid[c] = state[c] == C_REC;
    always_comb begin
      crec[c]                  = '0;
      crec[c].tag              = job_reg[c].desc.tag;
      crec[c].status           = status[c];
      crec[c].qid              = 8'(queue);
      crec[c].cluster          = 8'(c);
      crec[c].sq_index         = job_reg[c].sq_index;
      crec[c].survivors        = stats_reg[c].survivors;
      crec[c].key_beats        = stats_reg[c].key_beats;
      crec[c].value_beats      = stats_reg[c].value_beats;
      crec[c].weight_underflow = stats_reg[c].weight_underflow;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[c]      <= C_FREE;
        reason[c]     <= R_ERROR;
        job_reg[c]    <= '0;
        stats_reg[c]  <= '0;
        status[c]     <= ST_OK;
        start_reg[c]  <= 1'b0;
        stop_reg[c]   <= 1'b0;
        stop_armed[c] <= 1'b0;
        entered[c]    <= 1'b0;
      end else begin
        start_reg[c]  <= 1'b0;
        stop_reg[c]   <= 1'b0;
        stop_armed[c] <= state[c] == C_STOP;

        case (state[c])
          C_FREE: begin
            if (dispatch_valid && free_cluster == CLUSTER_SEL_W'(c)) begin
              state[c] <= C_LOAD;
            end
          end

          // The job changes only in the cycle start is high
          C_LOAD: begin
            if (load_state == D_BEAT1) begin
              job_reg[c].qid       <= load_queue;
              job_reg[c].sq_index  <= load_index;
              job_reg[c].desc      <= load_desc;
              job_reg[c].positions <= desc_beat1_t'(buf_rd_data);
              start_reg[c]         <= 1'b1;
              state[c]             <= C_RUN;
            end
          end

          C_RUN: begin
            if (done_hit[c]) begin
              state[c]     <= C_REC;
              status[c]    <= wb_done.write_error ? ST_WRITE_ERROR : ST_OK;
              stats_reg[c] <= stats[c];
            end else if (stop_now[c]) begin
              state[c]    <= C_STOP;
              stop_reg[c] <= 1'b1;
              if (error_hit[c]) begin
                reason[c] <= R_ERROR;
                status[c] <= job_err.status;
              end else if (abort_pend[queue]) begin
                reason[c] <= R_ABORT;
                status[c] <= ST_ABORTED;
              end else if (quiesce_pend[queue]) begin
                reason[c] <= R_QUIESCE;
              end else begin
                reason[c] <= R_FENCE;
              end
            end
          end

          C_STOP: begin
            if (stop_end[c]) begin
              stats_reg[c] <= stats[c];
              state[c]     <= requeue_valid[c] ? C_FREE : C_REC;
            end
          end

          C_REC: begin
            if (crec_accept[c]) begin
              state[c] <= C_FREE;
            end
          end

          default: state[c] <= C_FREE;
        endcase

        // Kept out of the state case, whose exclusive branches would make
        // a select with an x default in the equivalence reference
        entered[c] <= (state[c] == C_RUN && entered_now[c])
                   || (entered[c] && !(state[c] == C_FREE && dispatch_valid
                                       && free_cluster == CLUSTER_SEL_W'(c)));
      end
    end
  end


  always_comb begin
    fence_done = '0;
    for (int c = 0; c < CLUSTERS; c++) begin
      fence_done[c] = fence[c] && state[c] == C_FREE && cluster_idle[c];
    end
  end

endmodule
