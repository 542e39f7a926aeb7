// ============================================================================
// bsk_quiesce_fv.sv : quiesce, abort and fence done within a bound
// ============================================================================

module bsk_quiesce_fv
  import bsk_pkg::*;
#(
  parameter int unsigned CLUSTERS    = 2,
  parameter int unsigned QUEUE_COUNT = 2,
  parameter int unsigned BOUND       = 7
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // Watched queue and cluster, held for the run
  input  logic [QUEUE_W-1:0]     watch,
  input  logic [CLUSTER_W-1:0]   watch_cluster,

  // Register bus
  input  logic                   reg_wr,
  input  logic [AXIL_ADDR_W-1:0] reg_waddr,
  input  logic [AXIL_DATA_W-1:0] reg_wdata,
  input  logic [3:0]             reg_wstrb,
  input  logic [AXIL_ADDR_W-1:0] reg_raddr,

  // Arbiter and descriptor fetch
  input  logic                   fetch_start,
  input  logic [QUEUE_W-1:0]     fetch_queue,
  input  logic                   end_valid,
  input  logic [QUEUE_W-1:0]     end_queue,
  input  logic                   end_error,
  input  logic                   end_drop,
  input  logic                   end_record,
  input  logic                   end_park,
  input  logic                   end_fence_en,
  input  logic [31:0]            end_fence,
  input  logic [31:0]            end_tag,
  input  logic                   qrec_accept,
  input  logic [31:0]            append_count,
  input  logic [DATA_W-1:0]      buf_rd_data,

  // Record writes
  input  logic                   cpl_accept,
  input  logic [QUEUE_W-1:0]     cpl_queue,
  input  logic                   rsp_valid,
  input  logic                   rsp_fault,
  input  logic [QUEUE_W-1:0]     rsp_queue,
  input  logic                   rsp_err,
  input  logic                   fault_stop,
  input  logic [QUEUE_W-1:0]     fault_stop_queue,
  input  logic [CLUSTERS-1:0]    crec_accept,

  // Clusters and writeback
  input  logic [CLUSTERS-1:0]    cluster_idle,
  input  logic [3:0]             fence,
  input  logic                   commit_pending,
  input  logic                   err_valid,
  input  logic [CLUSTER_W-1:0]   err_cluster,
  input  status_e                err_status,
  input  logic                   done_valid,
  input  logic [CLUSTER_W-1:0]   done_cluster,
  input  logic                   done_write_error,
  input  logic                   entered_valid,
  input  logic [CLUSTER_W-1:0]   entered_cluster
);

  // ==========================================================================
  // Reset, watched queue and cluster
  // ==========================================================================

  logic                 first_cycle = 1'b1;
  logic [QUEUE_W-1:0]   watch_held;
  logic [CLUSTER_W-1:0] cluster_held;

  always_ff @(posedge clk) begin
    first_cycle  <= 1'b0;
    watch_held   <= watch;
    cluster_held <= watch_cluster;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (watch == watch_held && watch_cluster == cluster_held);
    end
    assume (32'(watch) < QUEUE_COUNT && 32'(watch_cluster) < CLUSTERS);
  end

  // ==========================================================================
  // Queue control and dispatch
  // ==========================================================================

  logic [QUEUE_COUNT-1:0] eligible;
  logic [QUEUE_COUNT-1:0] backlog;
  logic [ADDR_W-1:0]      sq_base      [QUEUE_COUNT];
  logic [31:0]            sq_head      [QUEUE_COUNT];
  logic [ADDR_W-1:0]      cq_base      [QUEUE_COUNT];
  logic [31:0]            cq_tail      [QUEUE_COUNT];
  logic [AXIL_DATA_W-1:0] reg_rdata;
  logic                   qrec_free;
  logic                   qrec_valid;
  cpl_rec_t               qrec;
  logic [QUEUE_COUNT-1:0] dispatch_ready;
  logic [QUEUE_COUNT-1:0] dispatch_ready_next;
  logic                   dispatch_valid;
  logic [QUEUE_W-1:0]     dispatch_queue;
  logic [QUEUE_COUNT-1:0] quiesce_pend;
  logic [QUEUE_COUNT-1:0] abort_pend;
  logic [QUEUE_COUNT-1:0] stoppable;
  logic [QUEUE_COUNT-1:0] running;
  logic [CLUSTERS-1:0]    requeue_valid;
  logic [QUEUE_W-1:0]     requeue_queue[CLUSTERS];
  logic [31:0]            requeue_index[CLUSTERS];
  logic [QUEUE_COUNT-1:0] irq_complete;
  logic                   irq_quiesce;
  logic                   irq_abort;
  logic                   irq_record_error;
  logic                   irq_queue_stop;
  logic                   irq_idle;
  logic [15:0]            error_set;

  bsk_queue_ctrl #(
    .CLUSTERS   (CLUSTERS),
    .QUEUE_COUNT(QUEUE_COUNT)
  ) u_queue_ctrl (
    .clk                (clk),
    .rst_n              (rst_n),
    .reg_wr             (reg_wr),
    .reg_waddr          (reg_waddr),
    .reg_wdata          (reg_wdata),
    .reg_wstrb          (reg_wstrb),
    .reg_raddr          (reg_raddr),
    .reg_rdata          (reg_rdata),
    .eligible           (eligible),
    .backlog            (backlog),
    .fetch_start        (fetch_start),
    .fetch_queue        (fetch_queue),
    .sq_base            (sq_base),
    .sq_head            (sq_head),
    .cq_base            (cq_base),
    .cq_tail            (cq_tail),
    .end_valid          (end_valid),
    .end_queue          (end_queue),
    .end_error          (end_error),
    .end_drop           (end_drop),
    .end_record         (end_record),
    .end_park           (end_park),
    .end_status         (ST_OK),
    .end_tag            (end_tag),
    .end_fence_en       (end_fence_en),
    .end_fence          (end_fence),
    .qrec_free          (qrec_free),
    .qrec_valid         (qrec_valid),
    .qrec               (qrec),
    .qrec_accept        (qrec_accept),
    .append_count       (append_count),
    .dispatch_ready     (dispatch_ready),
    .dispatch_ready_next(dispatch_ready_next),
    .dispatch_valid     (dispatch_valid),
    .dispatch_queue     (dispatch_queue),
    .quiesce_pend       (quiesce_pend),
    .abort_pend         (abort_pend),
    .stoppable          (stoppable),
    .requeue_valid      (requeue_valid),
    .requeue_queue      (requeue_queue),
    .requeue_index      (requeue_index),
    .cpl_accept         (cpl_accept),
    .cpl_queue          (cpl_queue),
    .rsp_valid          (rsp_valid),
    .rsp_fault          (rsp_fault),
    .rsp_queue          (rsp_queue),
    .rsp_err            (rsp_err),
    .fault_stop         (fault_stop),
    .fault_stop_queue   (fault_stop_queue),
    .irq_complete       (irq_complete),
    .irq_quiesce        (irq_quiesce),
    .irq_abort          (irq_abort),
    .irq_record_error   (irq_record_error),
    .irq_queue_stop     (irq_queue_stop),
    .irq_idle           (irq_idle),
    .error_set          (error_set)
  );

  bsk_job_if     job[CLUSTERS] ();
  bsk_job_err_if job_err ();
  bsk_wb_done_if wb_done ();

  job_stats_t          stats     [CLUSTERS];
  logic [3:0]          fence_done;
  logic                commit_allowed;
  logic                cluster_available;
  logic                buf_rd_en;
  logic [QUEUE_W:0]    buf_rd_addr;
  logic [CLUSTERS-1:0] crec_valid;
  cpl_rec_t            crec      [CLUSTERS];

  always_comb begin
    stats                   = '{default: '0};
    job_err.valid           = err_valid;
    job_err.cluster         = err_cluster;
    job_err.status          = err_status;
    wb_done.valid           = done_valid;
    wb_done.cluster         = done_cluster;
    wb_done.write_error     = done_write_error;
    wb_done.entered         = entered_valid;
    wb_done.entered_cluster = entered_cluster;
  end

  bsk_dispatch #(
    .CLUSTERS   (CLUSTERS),
    .QUEUE_COUNT(QUEUE_COUNT)
  ) u_dispatch (
    .clk                (clk),
    .rst_n              (rst_n),
    .job                (job),
    .cluster_idle       (cluster_idle),
    .stats              (stats),
    .job_err            (job_err),
    .wb_done            (wb_done),
    .fence              (fence),
    .fence_done         (fence_done),
    .commit_pending     (commit_pending),
    .commit_allowed     (commit_allowed),
    .dispatch_ready     (dispatch_ready),
    .dispatch_ready_next(dispatch_ready_next),
    .sq_head            (sq_head),
    .cluster_available  (cluster_available),
    .running            (running),
    .stoppable          (stoppable),
    .dispatch_valid     (dispatch_valid),
    .dispatch_queue     (dispatch_queue),
    .quiesce_pend       (quiesce_pend),
    .abort_pend         (abort_pend),
    .buf_rd_en          (buf_rd_en),
    .buf_rd_addr        (buf_rd_addr),
    .buf_rd_data        (buf_rd_data),
    .requeue_valid      (requeue_valid),
    .requeue_queue      (requeue_queue),
    .requeue_index      (requeue_index),
    .crec_valid         (crec_valid),
    .crec               (crec),
    .crec_accept        (crec_accept)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The arbiter grants only an eligible queue, one descriptor read is in
  // flight at a time, and a fetch ends only for the queue that started it.
  // The record writer takes a record only from a source that offers one, and
  // names in its request and response only a queue whose record it holds.
  logic fetch_busy;
  logic [QUEUE_W-1:0] fetch_owner;
  logic [QUEUE_COUNT-1:0] record_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_busy  <= 1'b0;
      fetch_owner <= '0;
    end else if (fetch_start) begin
      fetch_busy  <= 1'b1;
      fetch_owner <= fetch_queue;
    end else if (end_valid) begin
      fetch_busy <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      if (fetch_start) begin
        assume (32'(fetch_queue) < QUEUE_COUNT);
        assume (eligible[fetch_queue] && !fetch_busy && !end_valid);
      end
      if (end_valid) begin
        assume (fetch_busy && end_queue == fetch_owner);
        assume (32'(end_error) + 32'(end_drop) + 32'(end_record) + 32'(end_park) == 32'd1);
      end
      if (cpl_accept) begin
        assume (32'(cpl_queue) < QUEUE_COUNT);
        assume ((u_queue_ctrl.state[cpl_queue] == 3'd3 && record_out[cpl_queue]) ||
                u_queue_ctrl.state[cpl_queue] == 3'd4);
      end
      if (rsp_valid) begin
        assume (32'(rsp_queue) < QUEUE_COUNT);
      end
      if (rsp_valid && !rsp_fault) begin
        assume (u_queue_ctrl.state[rsp_queue] == 3'd4);
      end
      assume ((crec_accept & ~crec_valid) == '0);
      assume ((crec_accept & (crec_accept - 1'b1)) == '0);
      if (fault_stop) begin
        assume (32'(fault_stop_queue) < QUEUE_COUNT);
      end
      if (qrec_accept) begin
        assume (qrec_valid && crec_accept == '0);
      end
      if (err_valid) begin
        assume (32'(err_cluster) < CLUSTERS);
      end
      if (done_valid) begin
        assume (32'(done_cluster) < CLUSTERS);
      end
      if (entered_valid) begin
        assume (32'(entered_cluster) < CLUSTERS);
      end
    end
  end

  // ==========================================================================
  // Waits the environment controls
  // ==========================================================================

  // A quiesce or abort may wait on a descriptor read in flight and on a
  // stopped cluster going idle, and an abort of a parked job also on the
  // record slot, which the record writer empties. The write of a record
  // taken from its cluster is no such wait, and it is tracked only for the
  // record writer's assumption and the covers below.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_out <= '0;
    end else begin
      for (int q = 0; q < QUEUE_COUNT; q++) begin
        if (cpl_accept && cpl_queue == QUEUE_W'(q)) begin
          record_out[q] <= 1'b0;
        end
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        if (crec_accept[c]) begin
          record_out[crec[c].qid[QUEUE_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  logic env_wait;

  always_comb begin
    env_wait = u_queue_ctrl.state[watch] == 3'd1 ||
               (abort_pend[watch] && u_queue_ctrl.parked[watch] &&
                (qrec_valid || u_queue_ctrl.qrec_fill));
    for (int c = 0; c < CLUSTERS; c++) begin
      if (u_dispatch.state[c] == 3'd3 && u_dispatch.job_reg[c].qid == watch && !cluster_idle[c]) begin
        env_wait = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Quiesce and abort bound
  // ==========================================================================

  // Each request keeps its own count, because the host may raise one as the
  // other ends
  logic [7:0] waited;
  logic [7:0] abort_waited;
  logic       pend_prev;
  logic       abort_prev;

  always_ff @(posedge clk) begin
    if (!rst_n || !quiesce_pend[watch] || env_wait) begin
      waited <= '0;
    end else if (waited != 8'hFF) begin
      waited <= waited + 8'd1;
    end
    if (!rst_n || !abort_pend[watch] || env_wait) begin
      abort_waited <= '0;
    end else if (abort_waited != 8'hFF) begin
      abort_waited <= abort_waited + 8'd1;
    end
    pend_prev  <= rst_n && quiesce_pend[watch];
    abort_prev <= rst_n && abort_pend[watch];
  end

  always_comb begin
    if (!first_cycle && rst_n) begin
      if (quiesce_pend[watch]) begin
        assert (waited < BOUND);
      end
      if (abort_pend[watch]) begin
        assert (abort_waited < BOUND);
      end
      if (pend_prev && !quiesce_pend[watch]) begin
        assert (u_queue_ctrl.quiesce_done[watch]);
      end
      if (abort_prev && !abort_pend[watch]) begin
        assert (u_queue_ctrl.abort_done[watch]);
      end
      assert (dispatch_ready == (u_queue_ctrl.parked & u_queue_ctrl.fence_met & ~quiesce_pend &
                                 ~abort_pend));
    end
  end

  // ==========================================================================
  // Fence bound
  // ==========================================================================

  // A fence of the watched cluster waits on writeback for a job that has
  // entered it, on a stopped cluster going idle, on the record writer for a
  // record held on the cluster, and on the cluster going idle once free.
  logic       fence_pend;
  logic       fence_wait;
  logic [7:0] fence_waited;

  assign fence_pend = fence[watch_cluster] && !fence_done[watch_cluster];

  always_comb begin
    unique case (u_dispatch.state[watch_cluster])
      3'd0:    fence_wait = !cluster_idle[watch_cluster];
      3'd2:    fence_wait = u_dispatch.entered[watch_cluster];
      3'd3:    fence_wait = u_dispatch.stop_armed[watch_cluster] && !cluster_idle[watch_cluster];
      3'd4:    fence_wait = 1'b1;
      default: fence_wait = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !fence_pend || fence_wait) begin
      fence_waited <= '0;
    end else if (fence_waited != 8'hFF) begin
      fence_waited <= fence_waited + 8'd1;
    end
  end

  always_comb begin
    if (!first_cycle && rst_n && fence_pend) begin
      assert (fence_waited < BOUND);
    end
  end

  always_comb begin
    if (!first_cycle && rst_n) begin
      cover (fence_pend && fence_waited == 8'(BOUND - 1));
      cover (fence_pend && u_dispatch.state[watch_cluster] == 3'd3 &&
             u_dispatch.reason[watch_cluster] == 3'd3);
      cover (quiesce_pend[watch] && u_dispatch.state[0] == 3'd3 && u_dispatch.reason[0] == 3'd2);
      cover (quiesce_pend[watch] && waited == 8'(BOUND - 1));
      cover (pend_prev && !quiesce_pend[watch] && record_out[watch]);
      cover (abort_prev && pend_prev && !abort_pend[watch] && !quiesce_pend[watch] &&
             u_queue_ctrl.state[watch] == 3'd4);
      cover (abort_pend[watch] && abort_waited == 8'(BOUND - 1));
    end
  end

endmodule
