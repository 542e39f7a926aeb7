// ============================================================================
// bsk_cmd_proc_chk.sv : command processor handshake and credit assertions
// ============================================================================

module bsk_cmd_proc_chk
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS      = 1,
    parameter int unsigned QUIESCE_BOUND = 7
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input logic                   awvalid,
    input logic                   awready,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic [AXIL_DATA_W-1:0] wdata,
    input logic [            3:0] wstrb,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic [AXIL_ADDR_W-1:0] araddr,
    input logic                   rvalid,
    input logic                   rready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [            1:0] rresp,

    // Descriptor reads
    input logic              desc_req_valid,
    input logic              desc_req_ready,
    input logic [ADDR_W-1:0] desc_req_addr,
    input logic [       8:0] desc_req_beats,
    input logic              desc_rsp_valid,

    // Record writes
    input logic               rec_req_valid,
    input logic               rec_req_ready,
    input logic [ ADDR_W-1:0] rec_req_addr,
    input logic [      255:0] rec_req_data,
    input logic               rec_req_fault,
    input logic [QUEUE_W-1:0] rec_req_queue,
    input logic               rec_rsp_valid,
    input logic               rec_rsp_fault,
    input logic [QUEUE_W-1:0] rec_rsp_queue,
    input logic               rec_rsp_err,

    // Ring tails and the register bus that may reset them
    input logic                   reg_wr,
    input logic [AXIL_ADDR_W-1:0] reg_waddr,
    input logic [           31:0] cq_tail    [QUEUES],
    input logic [           31:0] cq_head    [QUEUES],
    input logic [           31:0] cq_size    [QUEUES],
    input logic [           31:0] sq_head    [QUEUES],
    input logic [           31:0] sq_tail    [QUEUES],
    input logic [           31:0] sq_size    [QUEUES],
    input logic                   fetch_start,
    input logic [    QUEUE_W-1:0] fetch_queue,
    input logic                   end_valid,
    input logic [    QUEUE_W-1:0] end_queue,
    input logic [           31:0] fault_tail,

    // Fault records and writeback done
    input logic                       fault_valid,
    input logic                       fault_ready,
    input fault_rec_t                 fault_rec,
    input logic                       wb_valid,
    input logic                       wb_ready,
    input logic       [CLUSTER_W-1:0] wb_cluster,
    input logic                       wb_write_error,

    // Jobs
    input logic [CLUSTERS-1:0] start,
    input logic [CLUSTERS-1:0] stop,
    input job_t                job         [CLUSTERS],
    input logic [CLUSTERS-1:0] cluster_idle,

    // Quiesce and abort
    input logic [QUEUES-1:0] quiesce_pend,
    input logic [QUEUES-1:0] quiesce_done,
    input logic [QUEUES-1:0] abort_pend,
    input logic              qrec_valid,

    // Fence of each cluster
    input logic [3:0] fence,
    input logic [3:0] fence_done,

    // Dispatch readiness and the queue state it is registered from
    input logic [QUEUES-1:0] dispatch_ready,
    input logic [QUEUES-1:0] parked,
    input logic [QUEUES-1:0] fence_met,
    input logic [QUEUES-1:0] fetching,

    // Interrupt and settings
    input logic             irq,
    input logic      [31:0] irq_cause,
    input logic      [31:0] irq_enable,
    input settings_t        settings,
    input logic             commit_allowed
);

  localparam int unsigned DESC_BEATS = 2;

  // Checks start a cycle after reset, because a reset released at the clock
  // edge would otherwise enable them while the sampled values are in reset.
  logic active;
  logic active_q;

  always_ff @(posedge clk) begin
    active_q <= rst_n;
  end

  assign active = rst_n && active_q;

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid &&
                   !irq)
  else $error("AXI4-Lite ready or valid, or irq, while in reset");

  // Internal handshakes are registered and quiet from the second reset cycle
  a_reset_internal :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !desc_req_valid && !rec_req_valid &&
                   !fault_ready && !wb_ready && !irq)
  else $error("internal ready or valid while in reset");

  // ==========================================================================
  // AXI4-Lite
  // ==========================================================================

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!active) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("AW dropped or changed before awready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!active) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("W dropped or changed before wready");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!active) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("AR dropped or changed before arready");

  a_aw_after_b :
  assert property (@(posedge clk) disable iff (!active) bvalid |-> !awready && !wready)
  else $error("write address or data taken while a response waits");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!active) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("B dropped or changed before bready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!active) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("R dropped or changed before rready");

  // ==========================================================================
  // Descriptor reads: one request of two beats at a time
  // ==========================================================================

  logic [2:0] desc_beats_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_beats_due <= '0;
    end else begin
      desc_beats_due <= desc_beats_due + ((desc_req_valid && desc_req_ready) ? 3'(DESC_BEATS) : 3'd0) -
                        (desc_rsp_valid ? 3'd1 : 3'd0);
    end
  end

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!active)
                   desc_req_valid && !desc_req_ready |=>
                   desc_req_valid && $stable(
      desc_req_addr
  ) && $stable(
      desc_req_beats
  ))
  else $error("descriptor request dropped or changed before ready");

  a_desc_one :
  assert property (@(posedge clk) disable iff (!active) desc_req_valid |-> desc_beats_due == '0)
  else $error("descriptor request while another is outstanding");

  a_desc_rsp :
  assert property (@(posedge clk) disable iff (!active) desc_rsp_valid |-> desc_beats_due != '0)
  else $error("descriptor beat without a request");

  // ==========================================================================
  // Record writes: one completion record per queue in flight
  // ==========================================================================

  logic [QUEUES-1:0] cpl_due;
  logic [       3:0] fault_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_due   <= '0;
      fault_due <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (rec_req_valid && rec_req_ready && !rec_req_fault && rec_req_queue == QUEUE_W'(q)) begin
          cpl_due[q] <= 1'b1;
        end else if (rec_rsp_valid && !rec_rsp_fault && rec_rsp_queue == QUEUE_W'(q)) begin
          cpl_due[q] <= 1'b0;
        end
      end
      fault_due <= fault_due + 4'(rec_req_valid && rec_req_ready && rec_req_fault) -
                   4'(rec_rsp_valid && rec_rsp_fault);
    end
  end

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!active)
                   rec_req_valid && !rec_req_ready |=>
                   rec_req_valid && $stable(
      rec_req_addr
  ) && $stable(
      rec_req_data
  ) && $stable(
      rec_req_fault
  ) && $stable(
      rec_req_queue
  ))
  else $error("record request dropped or changed before ready");

  a_rec_one_per_queue :
  assert property (@(posedge clk) disable iff (!active)
                   rec_req_valid && !rec_req_fault |-> !cpl_due[rec_req_queue])
  else $error("second completion record of a queue in flight");

  a_rec_rsp :
  assert property (@(posedge clk) disable iff (!active)
                   rec_rsp_valid && !rec_rsp_fault |-> cpl_due[rec_rsp_queue])
  else $error("completion response without a record in flight");

  a_fault_rsp :
  assert property (@(posedge clk) disable iff (!active)
                   rec_rsp_valid && rec_rsp_fault |-> fault_due != '0)
  else $error("fault record response without a record in flight");

  // FAULT_TAIL follows responses in ring order only with one record in flight
  a_fault_one :
  assert property (@(posedge clk) disable iff (!active)
                   rec_req_valid && rec_req_fault |-> fault_due == '0)
  else $error("second fault record in flight");

  // ==========================================================================
  // Ring tails move on a landed record or a size write only
  // ==========================================================================

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam logic [AXIL_ADDR_W-1:0] CQ_SIZE_ADDR =
        REG_QUEUE_BASE + AXIL_ADDR_W'(q) * REG_QUEUE_STRIDE + AXIL_ADDR_W'(QREG_CQ_SIZE);

    // Previous-cycle copies instead of $past, which Verilator shares across
    // the iterations of a generate loop
    logic [31:0] cq_tail_prev;
    logic        landed_prev;
    logic        size_write_prev;

    always_ff @(posedge clk) begin
      cq_tail_prev    <= cq_tail[q];
      landed_prev     <= rec_rsp_valid && !rec_rsp_fault && !rec_rsp_err
          && rec_rsp_queue == QUEUE_W'(q);
      size_write_prev <= reg_wr && reg_waddr == CQ_SIZE_ADDR;
    end

    a_cq_tail :
    assert property (@(posedge clk) disable iff (!active)
        cq_tail[q] != cq_tail_prev |-> landed_prev || size_write_prev)
    else $error("CQ_TAIL of queue %0d moved without a landed record", q);

    // Landed records count against completion space at fetch
    a_cq_space :
    assert property (@(posedge clk) disable iff (!active)
                     fetch_start && fetch_queue == QUEUE_W'(q) |->
                     cq_size[q] != 32'd0 &&
                     ((cq_tail[q] + 32'd1 == cq_size[q]) ? 32'd0 : cq_tail[q] + 32'd1) != cq_head[q])
    else $error("queue %0d fetched with its completion ring full", q);

    // Ring arithmetic and the descriptor address take 17-bit sizes and
    // 16-bit indices
    a_ring_range :
    assert property (@(posedge clk) disable iff (!active)
                     sq_size[q] <= 32'd65536 && cq_size[q] <= 32'd65536 &&
                     sq_head[q] < 32'd65536 && sq_tail[q] < 32'd65536 &&
                     cq_head[q] < 32'd65536 && cq_tail[q] < 32'd65536)
    else $error("ring register of queue %0d out of range", q);
  end

  a_fault_tail :
  assert property (@(posedge clk) disable iff (!active) !$stable(
      fault_tail
  ) |-> $past(
      rec_rsp_valid && rec_rsp_fault && !rec_rsp_err
  ) || $past(
      reg_wr && reg_waddr == REG_FAULT_SIZE
  ))
  else $error("FAULT_TAIL moved without a landed record");

  a_cpl_aligned :
  assert property (@(posedge clk) disable iff (!active) rec_req_valid |-> rec_req_addr[4:0] == 5'd0)
  else $error("record address not 32-byte aligned");

  // ==========================================================================
  // Sources into the block
  // ==========================================================================

  a_fault_hold :
  assert property (@(posedge clk) disable iff (!active)
                   fault_valid && !fault_ready |=> fault_valid && $stable(
      fault_rec
  ))
  else $error("fault record dropped or changed before ready");

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!active)
                   wb_valid && !wb_ready |=> wb_valid && $stable(
      wb_cluster
  ) && $stable(
      wb_write_error
  ))
  else $error("writeback done dropped or changed before ready");

  // ==========================================================================
  // Jobs
  // ==========================================================================

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    job_t given;
    job_t held;

    assign given = job[c];

    always_ff @(posedge clk) begin
      held <= given;
    end

    a_start_stop :
    assert property (@(posedge clk) disable iff (!active) !(start[c] && stop[c]))
    else $error("start and stop together on cluster %0d", c);

    a_start_idle :
    assert property (@(posedge clk) disable iff (!active) start[c] |-> cluster_idle[c])
    else $error("start to cluster %0d while it is not idle", c);

    a_job_stable :
    assert property (@(posedge clk) disable iff (!active) !start[c] |-> given == held)
    else $error("job of cluster %0d changed without a start", c);
  end

  // ==========================================================================
  // Interrupt and settings
  // ==========================================================================

  a_irq_level :
  assert property (@(posedge clk) disable iff (!active) ##1 irq == $past(|(irq_cause & irq_enable)))
  else $error("irq does not follow the enabled causes");

  a_settings_between_jobs :
  assert property (@(posedge clk) disable iff (!active) !$stable(
      settings
  ) |-> $past(
      commit_allowed
  ))
  else $error("settings changed while a cluster holds a job");

  // A job runs from its start until writeback reports it done, or until its
  // cluster is idle after a stop
  for (genvar c = 0; c < CLUSTERS; c++) begin : g_job_settings
    logic      job_running;
    logic      job_stopping;
    settings_t started_with;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        job_running  <= 1'b0;
        job_stopping <= 1'b0;
      end else if (start[c]) begin
        job_running  <= 1'b1;
        job_stopping <= 1'b0;
        started_with <= settings;
      end else if ((wb_valid && 32'(wb_cluster) == c) || (job_stopping && cluster_idle[c])) begin
        job_running  <= 1'b0;
        job_stopping <= 1'b0;
      end else if (stop[c]) begin
        job_stopping <= 1'b1;
      end
    end

    a_job_settings :
    assert property (@(posedge clk) disable iff (!active) job_running |-> settings == started_with)
    else $error("job of cluster %0d saw a settings change", c);
  end

  // ==========================================================================
  // Quiesce bound
  // ==========================================================================

  // A quiesce waits only on its descriptor read and on the cluster going
  // idle after the stop. Every other cycle of the wait, including one spent
  // on the write of a record, counts against the bound.
  logic [  QUEUES-1:0] fetch_open;
  logic [  QUEUES-1:0] quiesce_wait;
  logic [CLUSTERS-1:0] stop_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_open <= '0;
      stop_seen  <= '0;
    end else begin
      if (end_valid) begin
        fetch_open[end_queue] <= 1'b0;
      end
      if (fetch_start) begin
        fetch_open[fetch_queue] <= 1'b1;
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        if (start[c] || (stop_seen[c] && cluster_idle[c])) begin
          stop_seen[c] <= 1'b0;
        end else if (stop[c]) begin
          stop_seen[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    quiesce_wait = fetch_open | abort_pend;
    for (int c = 0; c < CLUSTERS; c++) begin
      if ((stop[c] || stop_seen[c]) && !cluster_idle[c]) begin
        quiesce_wait[job[c].qid] = 1'b1;
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_quiesce
    logic [7:0] waited;

    always_ff @(posedge clk) begin
      if (!rst_n || !quiesce_pend[q] || quiesce_wait[q]) begin
        waited <= '0;
      end else if (waited != 8'hFF) begin
        waited <= waited + 8'd1;
      end
    end

    a_quiesce_bound :
    assert property (@(posedge clk) disable iff (!active) quiesce_pend[q] |-> waited < 8'(QUIESCE_BOUND))
    else $error("quiesce of queue %0d not done %0d cycles after its last wait", q, QUIESCE_BOUND);

    a_quiesce_done :
    assert property (@(posedge clk) disable iff (!active) quiesce_pend[q] ##1 !quiesce_pend[q] |->
                     quiesce_done[q])
    else $error("quiesce of queue %0d ended without setting quiesce_done", q);
  end

  // ==========================================================================
  // Abort and fence bounds
  // ==========================================================================

  // An abort waits as a quiesce does, and a parked job under abort also
  // waits for the record slot, which only the record writer empties
  logic [QUEUES-1:0] abort_wait;

  always_comb begin
    abort_wait = fetch_open;
    for (int c = 0; c < CLUSTERS; c++) begin
      if ((stop[c] || stop_seen[c]) && !cluster_idle[c]) begin
        abort_wait[job[c].qid] = 1'b1;
      end
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (parked[q] && (qrec_valid || u_queue_ctrl.qrec_fill)) begin
        abort_wait[q] = 1'b1;
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_abort
    logic [7:0] waited;
    logic       pending_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !abort_pend[q] || abort_wait[q]) begin
        waited <= '0;
      end else if (waited != 8'hFF) begin
        waited <= waited + 8'd1;
      end
      pending_q <= rst_n && abort_pend[q];
    end

    a_abort_bound :
    assert property (@(posedge clk) disable iff (!active) abort_pend[q] |-> waited < 8'(QUIESCE_BOUND))
    else $error("abort of queue %0d not done %0d cycles after its last wait", q, QUIESCE_BOUND);

    a_abort_done :
    assert property (@(posedge clk) disable iff (!active) pending_q && !abort_pend[q] |->
                     u_queue_ctrl.abort_done[q])
    else $error("abort of queue %0d ended without setting abort_done", q);
  end

  // A fence waits on writeback for a job that has entered it, on its cluster
  // going idle after a stop or while free, and on the record writer for a
  // record held on the cluster
  for (genvar c = 0; c < CLUSTERS; c++) begin : g_fence
    logic       pending;
    logic       fence_wait;
    logic [7:0] waited;

    assign pending = fence[c] && !fence_done[c];

    always_comb begin
      case (u_dispatch.state[c])
        3'd0:    fence_wait = !cluster_idle[c];
        3'd2:    fence_wait = u_dispatch.entered[c];
        3'd3:    fence_wait = u_dispatch.stop_armed[c] && !cluster_idle[c];
        3'd4:    fence_wait = 1'b1;
        default: fence_wait = 1'b0;
      endcase
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !pending || fence_wait) begin
        waited <= '0;
      end else if (waited != 8'hFF) begin
        waited <= waited + 8'd1;
      end
    end

    a_fence_bound :
    assert property (@(posedge clk) disable iff (!active) pending |-> waited < 8'(QUIESCE_BOUND))
    else $error("fence of cluster %0d not done %0d cycles after its last wait", c, QUIESCE_BOUND);
  end

  // ==========================================================================
  // Dispatch readiness
  // ==========================================================================

  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!active) dispatch_ready == (parked & fence_met &
                   ~quiesce_pend & ~abort_pend))
  else $error("registered dispatch readiness 0x%0h differs from the queue state", dispatch_ready);

  // Queue control takes the fetch outcome by the queue's own Q_FETCH state
  a_outcome_queue :
  assert property (@(posedge clk) disable iff (!active) end_valid |->
                   fetching == (QUEUES'(1) << end_queue))
  else $error("fetch outcome for queue %0d, queues in Q_FETCH 0x%0h", end_queue, fetching);

endmodule

bind bsk_cmd_proc bsk_cmd_proc_chk #(
    .CLUSTERS(CLUSTERS)
) u_bsk_cmd_proc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .awvalid       (s_axil_awvalid),
    .awready       (s_axil_awready),
    .awaddr        (s_axil_awaddr),
    .wvalid        (s_axil_wvalid),
    .wready        (s_axil_wready),
    .wdata         (s_axil_wdata),
    .wstrb         (s_axil_wstrb),
    .bvalid        (s_axil_bvalid),
    .bready        (s_axil_bready),
    .bresp         (s_axil_bresp),
    .arvalid       (s_axil_arvalid),
    .arready       (s_axil_arready),
    .araddr        (s_axil_araddr),
    .rvalid        (s_axil_rvalid),
    .rready        (s_axil_rready),
    .rdata         (s_axil_rdata),
    .rresp         (s_axil_rresp),
    .desc_req_valid(desc_rd.req_valid),
    .desc_req_ready(desc_rd.req_ready),
    .desc_req_addr (desc_rd.req_addr),
    .desc_req_beats(desc_rd.req_beats),
    .desc_rsp_valid(desc_rd.rsp_valid),
    .rec_req_valid (rec.req_valid),
    .rec_req_ready (rec.req_ready),
    .rec_req_addr  (rec.req_addr),
    .rec_req_data  (rec.req_data),
    .rec_req_fault (rec.req_fault),
    .rec_req_queue (rec.req_queue),
    .rec_rsp_valid (rec.rsp_valid),
    .rec_rsp_fault (rec.rsp_fault),
    .rec_rsp_queue (rec.rsp_queue),
    .rec_rsp_err   (rec.rsp_err),
    .reg_wr        (reg_wr),
    .reg_waddr     (reg_waddr),
    .cq_tail       (cq_tail),
    .cq_head       (u_queue_ctrl.cq_head),
    .cq_size       (u_queue_ctrl.cq_size),
    .sq_head       (sq_head),
    .sq_tail       (u_queue_ctrl.sq_tail),
    .sq_size       (u_queue_ctrl.sq_size),
    .fetch_start   (grant_valid),
    .fetch_queue   (grant_queue),
    .end_valid     (end_valid),
    .end_queue     (end_queue),
    .fault_tail    (u_fault_ring.tail),
    .fault_valid   (fault.valid),
    .fault_ready   (fault.ready),
    .fault_rec     (fault.rec),
    .wb_valid      (wb_done.valid),
    .wb_ready      (wb_done.ready),
    .wb_cluster    (wb_done.cluster),
    .wb_write_error(wb_done.write_error),
    .start         (u_dispatch.start_reg),
    .stop          (u_dispatch.stop_reg),
    .job           (u_dispatch.job_reg),
    .cluster_idle  (cluster_idle),
    .quiesce_pend  (quiesce_pend),
    .quiesce_done  (u_queue_ctrl.quiesce_done),
    .abort_pend    (abort_pend),
    .qrec_valid    (qrec_valid),
    .fence         (fence),
    .fence_done    (fence_done),
    .dispatch_ready(dispatch_ready),
    .parked        (u_queue_ctrl.parked),
    .fence_met     (u_queue_ctrl.fence_met),
    .fetching      (u_queue_ctrl.fetching),
    .irq           (irq),
    .irq_cause     (u_csr.irq_cause),
    .irq_enable    (u_csr.irq_enable),
    .settings      (settings),
    .commit_allowed(commit_allowed)
);
