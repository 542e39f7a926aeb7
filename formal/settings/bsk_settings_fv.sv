// ============================================================================
// bsk_settings_fv.sv : every job runs under one settings set
// ============================================================================

module bsk_settings_fv
  import bsk_pkg::*;
#(
  parameter int unsigned CLUSTERS    = 2,
  parameter int unsigned QUEUE_COUNT = 2
) (
  input  logic                     clk,
  input  logic                     rst_n,

  // Register bus and every other input of the two units are free
  input  logic                     s_axil_awvalid,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr,
  input  logic                     s_axil_wvalid,
  input  logic [AXIL_DATA_W-1:0]   s_axil_wdata,
  input  logic [3:0]               s_axil_wstrb,
  input  logic                     s_axil_bready,
  input  logic                     s_axil_arvalid,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr,
  input  logic                     s_axil_rready,
  input  logic [AXIL_DATA_W-1:0]   reg_rdata,
  input  logic [IRQ_BITS-1:0]      irq_set,
  input  logic [15:0]              error_set,
  input  logic                     inv_busy,
  input  logic                     inv_done,
  input  logic [31:0]              append_count,

  input  logic [CLUSTERS-1:0]      cluster_idle,
  input  logic                     err_valid,
  input  logic [CLUSTER_W-1:0]     err_cluster,
  input  logic                     done_valid,
  input  logic [CLUSTER_W-1:0]     done_cluster,
  input  logic                     entered_valid,
  input  logic [CLUSTER_W-1:0]     entered_cluster,
  input  logic [QUEUE_COUNT-1:0]   dispatch_ready,
  input  logic [QUEUE_COUNT-1:0]   dispatch_ready_next,
  input  logic [QUEUE_COUNT-1:0]   quiesce_pend,
  input  logic [QUEUE_COUNT-1:0]   abort_pend,
  input  logic [DATA_W-1:0]        buf_rd_data,
  input  logic [CLUSTERS-1:0]      crec_accept
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Register block and dispatch
  // ==========================================================================

  logic                   commit_allowed;
  logic                   commit_pending;
  settings_t              settings;
  logic [3:0]             fence;
  logic [3:0]             fence_done;
  logic                   irq;
  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic                   s_axil_bvalid;
  logic [1:0]             s_axil_bresp;
  logic                   s_axil_arready;
  logic                   s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0]             s_axil_rresp;
  logic                   reg_wr;
  logic [AXIL_ADDR_W-1:0] reg_waddr;
  logic [AXIL_DATA_W-1:0] reg_wdata;
  logic [3:0]             reg_wstrb;
  logic [AXIL_ADDR_W-1:0] reg_raddr;
  logic                   inv_start;
  logic                   inv_all;
  logic [ADDR_W-1:0]      inv_base;
  logic [31:0]            inv_count;

  bsk_csr #(
    .BUILD   (BUILD_LARGE),
    .CLUSTERS(CLUSTERS),
    .RD_PORTS(2)
  ) u_csr (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (3'b000),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (3'b000),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .reg_wr        (reg_wr),
    .reg_waddr     (reg_waddr),
    .reg_wdata     (reg_wdata),
    .reg_wstrb     (reg_wstrb),
    .reg_raddr     (reg_raddr),
    .reg_rdata     (reg_rdata),
    .irq_set       (irq_set),
    .error_set     (error_set),
    .irq           (irq),
    .commit_allowed(commit_allowed),
    .commit_pending(commit_pending),
    .settings      (settings),
    .inv_start     (inv_start),
    .inv_all       (inv_all),
    .inv_base      (inv_base),
    .inv_count     (inv_count),
    .inv_busy      (inv_busy),
    .inv_done      (inv_done),
    .fence         (fence),
    .fence_done    (fence_done),
    .append_count  (append_count)
  );

  bsk_job_if     job[CLUSTERS] ();
  bsk_job_err_if job_err ();
  bsk_wb_done_if wb_done ();

  job_stats_t                stats        [CLUSTERS];
  logic [31:0]               sq_head      [QUEUE_COUNT];
  logic                      cluster_available;
  logic [QUEUE_COUNT-1:0]    running;
  logic [QUEUE_COUNT-1:0]    stoppable;
  logic                      dispatch_valid;
  logic [QUEUE_W-1:0]        dispatch_queue;
  logic                      buf_rd_en;
  logic [QUEUE_W:0]          buf_rd_addr;
  logic [CLUSTERS-1:0]       requeue_valid;
  logic [QUEUE_W-1:0]        requeue_queue[CLUSTERS];
  logic [31:0]               requeue_index[CLUSTERS];
  logic [CLUSTERS-1:0]       crec_valid;
  cpl_rec_t                  crec         [CLUSTERS];

  always_comb begin
    stats   = '{default: '0};
    sq_head = '{default: '0};
    job_err.valid           = err_valid;
    job_err.cluster         = err_cluster;
    job_err.status          = ST_OK;
    wb_done.valid           = done_valid;
    wb_done.cluster         = done_cluster;
    wb_done.write_error     = 1'b0;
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
  // Jobs as the clusters see them
  // ==========================================================================

  // A job runs from its start until writeback reports it done, or until
  // its cluster is idle after a stop. Writeback reports only a running job
  // that has not been stopped.
  logic [CLUSTERS-1:0] start;
  logic [CLUSTERS-1:0] stop;
  logic [CLUSTERS-1:0] active;
  logic [CLUSTERS-1:0] stopping;
  settings_t           job_settings[CLUSTERS];

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    assign start[c] = job[c].start;
    assign stop[c]  = job[c].stop;
  end

  always_comb begin
    if (done_valid) begin
      assume (32'(done_cluster) < CLUSTERS);
      assume (active[done_cluster] && !stopping[done_cluster] && !stop[done_cluster]);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLUSTERS; c++) begin
      if (!rst_n) begin
        active[c]   <= 1'b0;
        stopping[c] <= 1'b0;
      end else if (start[c]) begin
        active[c]       <= 1'b1;
        stopping[c]     <= 1'b0;
        job_settings[c] <= settings;
      end else if ((done_valid && 32'(done_cluster) == c) || (stopping[c] && cluster_idle[c])) begin
        active[c]   <= 1'b0;
        stopping[c] <= 1'b0;
      end else if (stop[c]) begin
        stopping[c] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // One settings set per job
  // ==========================================================================

  always_comb begin
    if (!first_cycle && rst_n) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (active[c]) begin
          assert (settings == job_settings[c]);
        end
      end
    end
  end

  // Invariants for the induction
  always_comb begin
    if (!first_cycle) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        assert (!active[c] || u_dispatch.state[c] == 3'd2 || u_dispatch.state[c] == 3'd3);
        assert (u_dispatch.state[c] != 3'd2 || ((active[c] != start[c]) && !stopping[c]));
        assert (!start[c] || u_dispatch.state[c] == 3'd2);
        assert (!stop[c] || (u_dispatch.state[c] == 3'd3 && active[c] && !stopping[c]));
        assert (!stopping[c] || active[c]);
        if (u_dispatch.state[c] == 3'd3) begin
          assert (active[c]);
          assert (stop[c] ? (!u_dispatch.stop_armed[c] && !stopping[c])
                          : (u_dispatch.stop_armed[c] && stopping[c]));
        end
      end
    end
  end

  always_comb begin
    if (!first_cycle && rst_n) begin
      cover (active[0] && active[1] && u_csr.commit_pending);
      cover (u_csr.commit_now && u_csr.set_rdlimit != 32'd64);
    end
  end

endmodule
