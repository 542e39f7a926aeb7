// ============================================================================
// bsk_cmd_proc.sv : command processor, queues and registers
// ============================================================================

module bsk_cmd_proc
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1,
    parameter int unsigned BUILD    = 0
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    output logic      irq,
    output settings_t settings,

    // Jobs
          bsk_rd_if.client                   desc_rd,
          bsk_job_if.ctrl                    job         [CLUSTERS],
    input logic               [CLUSTERS-1:0] cluster_idle,
    input job_stats_t                        stats       [CLUSTERS],
          bsk_job_err_if.sink                job_err,
          bsk_fault_if.sink                  fault,
          bsk_rec_if.cmd                     rec,
          bsk_wb_done_if.cmd                 wb_done,
    input logic               [        31:0] append_count,

    // Performance counters and events
    output logic                      perf_clear,
    input  logic [RD_PORTS-1:0][31:0] perf_key_cycles,
    input  logic [RD_PORTS-1:0][31:0] perf_key_beats,
    input  logic [RD_PORTS-1:0][IDLE_CAUSES-1:0][31:0] perf_key_idle,
    input  logic [ CLUSTER_W:0]       perf_key_beat,
    input  logic [ CLUSTER_W:0]       perf_value_beat,
    input  logic [         6:0]       perf_discard_beats,
    input  logic [CLUSTERS-1:0]       perf_read_beats,
    input  logic [CLUSTERS-1:0]       perf_stopping,
    input  logic                      perf_xlate_lookup,
    input  logic                      perf_xlate_miss,
    input  logic                      perf_value_stall,
    input  logic [        31:0]       perf_underflow_add,

    // Invalidate
    output logic              inv_start,
    output logic              inv_all,
    output logic [ADDR_W-1:0] inv_base,
    output logic [      31:0] inv_count,
    input  logic              inv_busy,
    input  logic              inv_done,

    output logic [3:0] fence
);

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  logic                         reg_wr;
  logic       [AXIL_ADDR_W-1:0] reg_waddr;
  logic       [AXIL_DATA_W-1:0] reg_wdata;
  logic       [            3:0] reg_wstrb;
  logic       [AXIL_ADDR_W-1:0] reg_raddr;
  logic       [AXIL_DATA_W-1:0] queue_rdata;
  logic       [AXIL_DATA_W-1:0] fault_rdata;
  logic       [AXIL_DATA_W-1:0] perf_rdata;

  logic       [   IRQ_BITS-1:0] irq_set;
  logic       [           15:0] error_set;
  logic                         commit_allowed;
  logic                         commit_pending;
  logic       [            3:0] fence_done;
  logic       [            3:0] fence_done_prev;

  logic       [     QUEUES-1:0] eligible;
  logic       [     QUEUES-1:0] backlog;
  logic       [     QUEUES-1:0] running;
  logic       [     QUEUES-1:0] stoppable;
  logic                         cluster_available;
  logic                         grant_valid;
  logic       [    QUEUE_W-1:0] grant_queue;
  logic                         fetch_idle;

  logic       [     ADDR_W-1:0] sq_base             [  QUEUES];
  logic       [           31:0] sq_head             [  QUEUES];
  logic       [     ADDR_W-1:0] cq_base             [  QUEUES];
  logic       [           31:0] cq_tail             [  QUEUES];

  logic                         end_valid;
  logic       [    QUEUE_W-1:0] end_queue;
  logic                         end_error;
  logic                         end_drop;
  logic                         end_record;
  logic                         end_park;
  status_e                      end_status;
  logic       [           31:0] end_tag;
  logic                         end_fence_en;
  logic       [           31:0] end_fence;
  logic                         qrec_free;

  logic                         local_fault_valid;
  fault_rec_t                   local_fault;
  logic                         local_fault_ready;

  logic                         buf_rd_en;
  logic       [      QUEUE_W:0] buf_rd_addr;
  logic       [     DATA_W-1:0] buf_rd_data;

  logic       [     QUEUES-1:0] dispatch_ready;
  logic       [     QUEUES-1:0] dispatch_ready_next;
  logic                         dispatch_valid;
  logic       [    QUEUE_W-1:0] dispatch_queue;
  logic       [     QUEUES-1:0] quiesce_pend;
  logic       [     QUEUES-1:0] abort_pend;
  logic       [   CLUSTERS-1:0] requeue_valid;
  logic       [    QUEUE_W-1:0] requeue_queue       [CLUSTERS];
  logic       [           31:0] requeue_index       [CLUSTERS];

  logic       [   CLUSTERS-1:0] crec_valid;
  cpl_rec_t                     crec                [CLUSTERS];
  logic       [   CLUSTERS-1:0] crec_accept;
  logic                         qrec_valid;
  cpl_rec_t                     qrec;
  logic                         qrec_accept;
  logic                         frec_valid;
  logic       [     ADDR_W-1:0] frec_addr;
  fault_rec_t                   frec;
  logic                         frec_accept;

  logic       [     QUEUES-1:0] irq_complete;
  logic                         irq_quiesce;
  logic                         irq_abort;
  logic                         irq_record_error;
  logic                         irq_cpl_error;
  logic                         irq_fault_error;
  logic                         fault_stop;
  logic       [    QUEUE_W-1:0] fault_stop_queue;
  logic                         irq_queue_stop;
  logic                         irq_idle;
  logic                         irq_fault;
  logic                         irq_overflow;
  logic                         drain_request;
  logic                         drain_end;
  logic                         drain_read;
  logic       [     QUEUES-1:0] quiesce_prev;
  logic       [     QUEUES-1:0] abort_prev;
  logic       [            3:0] fence_prev;

  logic                         cpl_accept;
  logic                         job_written;
  logic       [           31:0] underflow_step;

  // ==========================================================================
  // Registers and host interface
  // ==========================================================================

  bsk_csr #(
      .BUILD   (BUILD),
      .CLUSTERS(CLUSTERS),
      .RD_PORTS(RD_PORTS)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .reg_wr        (reg_wr),
      .reg_waddr     (reg_waddr),
      .reg_wdata     (reg_wdata),
      .reg_wstrb     (reg_wstrb),
      .reg_raddr     (reg_raddr),
      .reg_rdata     (queue_rdata | fault_rdata | perf_rdata),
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

  always_comb begin
    irq_set                       = '0;
    irq_set[QUEUES-1:IRQ_CPL_LSB] = irq_complete;
    irq_set[IRQ_FAULT]            = irq_fault;
    irq_set[IRQ_QUIESCE]          = irq_quiesce;
    irq_set[IRQ_ABORT]            = irq_abort;
    irq_set[IRQ_RECORD_ERROR]     = irq_record_error;
    irq_set[IRQ_QUEUE_STOP]       = irq_queue_stop;
    irq_set[IRQ_FAULT_OVERFLOW]   = irq_overflow;
    irq_set[IRQ_IDLE]             = irq_idle;
  end

  // Stop requests and their ends, for the drain counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_done_prev <= '0;
      quiesce_prev    <= '0;
      abort_prev      <= '0;
      fence_prev      <= '0;
    end else begin
      fence_done_prev <= fence_done;
      quiesce_prev    <= quiesce_pend;
      abort_prev      <= abort_pend;
      fence_prev      <= fence;
    end
  end

  assign drain_request = |(quiesce_pend & ~quiesce_prev) || |(abort_pend & ~abort_prev) ||
                         |(fence & ~fence_prev) || inv_start;
  assign drain_end = irq_quiesce || irq_abort || |(fence_done & ~fence_done_prev) || inv_done;

  // A read returning to a stopped job, or to a job that a fence waits for
  always_comb begin
    drain_read = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (perf_read_beats[c] && (perf_stopping[c] || fence[c])) begin
        drain_read = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Queues, arbitration and descriptor fetch
  // ==========================================================================

  bsk_queue_ctrl #(
      .CLUSTERS(CLUSTERS)
  ) u_queue_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_wr             (reg_wr),
      .reg_waddr          (reg_waddr),
      .reg_wdata          (reg_wdata),
      .reg_wstrb          (reg_wstrb),
      .reg_raddr          (reg_raddr),
      .reg_rdata          (queue_rdata),
      .eligible           (eligible),
      .backlog            (backlog),
      .fetch_start        (grant_valid),
      .fetch_queue        (grant_queue),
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
      .end_status         (end_status),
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
      .cpl_queue          (rec.req_queue),
      .rsp_valid          (rec.rsp_valid),
      .rsp_fault          (rec.rsp_fault),
      .rsp_queue          (rec.rsp_queue),
      .rsp_err            (rec.rsp_err),
      .fault_stop         (fault_stop),
      .fault_stop_queue   (fault_stop_queue),
      .irq_complete       (irq_complete),
      .irq_quiesce        (irq_quiesce),
      .irq_abort          (irq_abort),
      .irq_record_error   (irq_cpl_error),
      .irq_queue_stop     (irq_queue_stop),
      .irq_idle           (irq_idle),
      .error_set          (error_set)
  );

  // A fetched job waiting for a cluster holds the next fetch back, so the
  // arbiter and not the fetch order sets the dispatch order.
  bsk_queue_arb u_queue_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .eligible    (eligible),
      .backlog     (backlog),
      .running     (running),
      .cluster_free(cluster_available),
      .weights     (settings.weights),
      .grant_enable(fetch_idle && !(|dispatch_ready)),
      .grant_valid (grant_valid),
      .grant_queue (grant_queue)
  );

  bsk_desc_fetch #(
      .BUILD(BUILD)
  ) u_desc_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (grant_valid),
      .start_queue (grant_queue),
      .sq_base     (sq_base),
      .sq_head     (sq_head),
      .idle        (fetch_idle),
      .desc_rd     (desc_rd),
      .abort_pend  (abort_pend),
      .quiesce_pend(quiesce_pend),
      .qrec_free   (qrec_free),
      .end_valid   (end_valid),
      .end_queue   (end_queue),
      .end_error   (end_error),
      .end_drop    (end_drop),
      .end_record  (end_record),
      .end_park    (end_park),
      .end_status  (end_status),
      .end_tag     (end_tag),
      .end_fence_en(end_fence_en),
      .end_fence   (end_fence),
      .fault_valid (local_fault_valid),
      .fault_rec   (local_fault),
      .fault_ready (local_fault_ready),
      .buf_rd_en   (buf_rd_en),
      .buf_rd_addr (buf_rd_addr),
      .buf_rd_data (buf_rd_data)
  );

  // ==========================================================================
  // Clusters
  // ==========================================================================

  bsk_dispatch #(
      .CLUSTERS(CLUSTERS)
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
  // Fault ring
  // ==========================================================================

  bsk_fault_ring u_fault_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_wr          (reg_wr),
      .reg_waddr       (reg_waddr),
      .reg_wdata       (reg_wdata),
      .reg_wstrb       (reg_wstrb),
      .reg_raddr       (reg_raddr),
      .reg_rdata       (fault_rdata),
      .fault           (fault),
      .local_valid     (local_fault_valid),
      .local_rec       (local_fault),
      .local_ready     (local_fault_ready),
      .frec_valid      (frec_valid),
      .frec_addr       (frec_addr),
      .frec            (frec),
      .frec_accept     (frec_accept),
      .rsp_valid       (rec.rsp_valid),
      .rsp_fault       (rec.rsp_fault),
      .rsp_err         (rec.rsp_err),
      .fault_stop      (fault_stop),
      .fault_stop_queue(fault_stop_queue),
      .irq_fault       (irq_fault),
      .irq_overflow    (irq_overflow),
      .irq_record_error(irq_fault_error)
  );

  assign irq_record_error = irq_cpl_error || irq_fault_error;

  // ==========================================================================
  // Record writes
  // ==========================================================================

  bsk_rec_writer #(
      .CLUSTERS(CLUSTERS)
  ) u_rec_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cq_base       (cq_base),
      .cq_tail       (cq_tail),
      .qrec_valid    (qrec_valid),
      .qrec          (qrec),
      .qrec_accept   (qrec_accept),
      .crec_valid    (crec_valid),
      .crec          (crec),
      .crec_accept   (crec_accept),
      .frec_valid    (frec_valid),
      .frec_addr     (frec_addr),
      .frec          (frec),
      .frec_accept   (frec_accept),
      .rec           (rec),
      .cpl_accept    (cpl_accept),
      .underflow_add (perf_underflow_add),
      .job_written   (job_written),
      .underflow_step(underflow_step)
  );

  // ==========================================================================
  // Performance counters
  // ==========================================================================

  bsk_perf #(
      .RD_PORTS(RD_PORTS)
  ) u_perf (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_wr       (reg_wr),
      .reg_waddr    (reg_waddr),
      .reg_wdata    (reg_wdata),
      .reg_wstrb    (reg_wstrb),
      .reg_raddr    (reg_raddr),
      .reg_rdata    (perf_rdata),
      .clear        (perf_clear),
      .key_cycles   (perf_key_cycles),
      .key_beats    (perf_key_beats),
      .key_idle     (perf_key_idle),
      .key_beat     (perf_key_beat),
      .value_beat   (perf_value_beat),
      .discard_beats(perf_discard_beats),
      .xlate_lookup (perf_xlate_lookup),
      .xlate_miss   (perf_xlate_miss),
      .value_stall  (perf_value_stall),
      .job_record   (job_written),
      .underflow_add(underflow_step),
      .drain_request(drain_request),
      .drain_read   (drain_read),
      .drain_end    (drain_end)
  );

endmodule
