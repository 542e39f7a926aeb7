// ============================================================================
// bsk_queue_ctrl.sv : submission and completion rings, queue state
// ============================================================================

module bsk_queue_ctrl
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS    = 1,
    parameter int unsigned QUEUE_COUNT = QUEUES
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic                   reg_wr,
    input  logic [AXIL_ADDR_W-1:0] reg_waddr,
    input  logic [AXIL_DATA_W-1:0] reg_wdata,
    input  logic [            3:0] reg_wstrb,
    input  logic [AXIL_ADDR_W-1:0] reg_raddr,
    output logic [AXIL_DATA_W-1:0] reg_rdata,

    // Arbiter
    output logic [QUEUE_COUNT-1:0] eligible,
    output logic [QUEUE_COUNT-1:0] backlog,
    input  logic                   fetch_start,
    input  logic [    QUEUE_W-1:0] fetch_queue,

    // Ring pointers
    output logic [ADDR_W-1:0] sq_base[QUEUE_COUNT],
    output logic [      31:0] sq_head[QUEUE_COUNT],
    output logic [ADDR_W-1:0] cq_base[QUEUE_COUNT],
    output logic [      31:0] cq_tail[QUEUE_COUNT],

    // Fetch outcome
    input  logic                  end_valid,
    input  logic    [QUEUE_W-1:0] end_queue,
    input  logic                  end_error,
    input  logic                  end_drop,
    input  logic                  end_record,
    input  logic                  end_park,
    input  status_e               end_status,
    input  logic    [       31:0] end_tag,
    input  logic                  end_fence_en,
    input  logic    [       31:0] end_fence,
    output logic                  qrec_free,

    // Records that use no cluster
    output logic     qrec_valid,
    output cpl_rec_t qrec,
    input  logic     qrec_accept,

    // Dispatch
    input  logic [           31:0] append_count,
    output logic [QUEUE_COUNT-1:0] dispatch_ready,
    output logic [QUEUE_COUNT-1:0] dispatch_ready_next,
    input  logic                   dispatch_valid,
    input  logic [    QUEUE_W-1:0] dispatch_queue,
    output logic [QUEUE_COUNT-1:0] quiesce_pend,
    output logic [QUEUE_COUNT-1:0] abort_pend,
    input  logic [QUEUE_COUNT-1:0] stoppable,

    // Job left in its ring by a quiesce or fence
    input logic [CLUSTERS-1:0] requeue_valid,
    input logic [ QUEUE_W-1:0] requeue_queue[CLUSTERS],
    input logic [        31:0] requeue_index[CLUSTERS],

    // Record writes
    input logic               cpl_accept,
    input logic [QUEUE_W-1:0] cpl_queue,
    input logic               rsp_valid,
    input logic               rsp_fault,
    input logic [QUEUE_W-1:0] rsp_queue,
    input logic               rsp_err,

    // Queue stopped by a failed fault record write
    input logic               fault_stop,
    input logic [QUEUE_W-1:0] fault_stop_queue,

    // Causes
    output logic [QUEUE_COUNT-1:0] irq_complete,
    output logic                   irq_quiesce,
    output logic                   irq_abort,
    output logic                   irq_record_error,
    output logic                   irq_queue_stop,
    output logic                   irq_idle,
    output logic [           15:0] error_set
);

  typedef enum logic [2:0] {
    Q_IDLE,
    Q_FETCH,
    Q_WAIT,
    Q_RUN,
    Q_REC
  } queue_state_e;

  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_QUIESCE = 1;
  localparam int unsigned CTRL_ABORT = 2;

  localparam int unsigned STATUS_QUIESCE_DONE = 2;
  localparam int unsigned STATUS_ABORT_DONE = 3;

  localparam logic [31:0] RING_MAX = 32'd65536;
  localparam int unsigned RING_W = 17;
  localparam logic [7:0] CLUSTER_NONE = 8'hFF;

  // Indices stay below their ring size, and sizes at or below RING_MAX, so
  // the step is taken on RING_W bits to keep 32-bit carries off these paths.
  function automatic logic [31:0] ring_next(input logic [RING_W-1:0] index,
                                            input logic [RING_W-1:0] size);
    logic [RING_W-1:0] step;
    step = index + RING_W'(1);
    return (step == size) ? 32'd0 : 32'(step);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value,
                                        input logic [3:0] strb);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old_value & ~mask) | (value & mask);
  endfunction

  // ==========================================================================
  // Per-queue registers
  // ==========================================================================

  queue_state_e                   state            [QUEUE_COUNT];
  logic         [           31:0] sq_base_lo       [QUEUE_COUNT];
  logic         [           31:0] sq_base_hi       [QUEUE_COUNT];
  logic         [           31:0] sq_size          [QUEUE_COUNT];
  logic         [           31:0] sq_tail          [QUEUE_COUNT];
  logic         [           31:0] cq_base_lo       [QUEUE_COUNT];
  logic         [           31:0] cq_base_hi       [QUEUE_COUNT];
  logic         [           31:0] cq_size          [QUEUE_COUNT];
  logic         [           31:0] cq_head          [QUEUE_COUNT];
  logic         [            2:0] ctrl             [QUEUE_COUNT];
  logic         [QUEUE_COUNT-1:0] quiesce_done;
  logic         [QUEUE_COUNT-1:0] abort_done;
  logic         [QUEUE_COUNT-1:0] stopped;
  logic         [QUEUE_COUNT-1:0] fence_en;
  logic         [           31:0] fence_count      [QUEUE_COUNT];
  logic         [QUEUE_COUNT-1:0] fence_met;
  logic         [           31:0] job_tag          [QUEUE_COUNT];
  logic         [QUEUE_COUNT-1:0] ring_has_desc;
  logic         [QUEUE_COUNT-1:0] cq_has_space;
  logic         [QUEUE_COUNT-1:0] busy;
  logic         [QUEUE_COUNT-1:0] busy_prev;
  logic         [QUEUE_COUNT-1:0] busy_fall;
  logic         [QUEUE_COUNT-1:0] parked;
  logic         [QUEUE_COUNT-1:0] fetching;

  // ==========================================================================
  // Decode and events
  // ==========================================================================

  logic                           queue_write;
  logic         [    QUEUE_W-1:0] write_queue;
  logic         [            5:0] write_offset;
  logic         [QUEUE_COUNT-1:0] ctrl_ok;
  logic         [QUEUE_COUNT-1:0] fence_wait;
  logic         [QUEUE_COUNT-1:0] wait_abort;
  logic                           wait_abort_valid;
  logic         [    QUEUE_W-1:0] wait_abort_queue;
  logic                           qrec_fill;
  logic         [QUEUE_COUNT-1:0] affected;
  logic         [QUEUE_COUNT-1:0] done_quiesce;
  logic         [QUEUE_COUNT-1:0] done_abort;
  logic         [QUEUE_COUNT-1:0] cpl_written;
  logic         [QUEUE_COUNT-1:0] cpl_failed;
  logic         [QUEUE_COUNT-1:0] self_stall;
  logic         [QUEUE_COUNT-1:0] ctrl_write;

  queue_state_e                   state_next       [QUEUE_COUNT];
  logic         [QUEUE_COUNT-1:0] quiesce_next;
  logic         [QUEUE_COUNT-1:0] abort_next;
  logic         [QUEUE_COUNT-1:0] fence_met_next;
  logic         [QUEUE_COUNT-1:0] fence_reached;

  assign queue_write  = reg_wr && (reg_waddr[11:9] == REG_QUEUE_BASE[11:9]);
  assign write_queue  = reg_waddr[8:6];
  assign write_offset = reg_waddr[5:0];

  // The ring flags are registered, and CQ_TAIL moves in the cycle busy falls,
  // so a queue waits one cycle after busy before it is eligible again.
  always_comb begin
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      busy[q] = state[q] != Q_IDLE;
      parked[q] = state[q] == Q_WAIT;
      fetching[q] = state[q] == Q_FETCH;
      ctrl_ok[q]        = ctrl[q][CTRL_ENABLE] && !ctrl[q][CTRL_QUIESCE] && !ctrl[q][CTRL_ABORT] &&
                          !quiesce_pend[q] && !abort_pend[q] && !stopped[q];
      fence_wait[q] = parked[q] && fence_en[q] && !fence_met[q];
      backlog[q] = ctrl_ok[q] && ring_has_desc[q] && cq_has_space[q] && !fence_wait[q];
      eligible[q] = backlog[q] && !busy[q] && !busy_prev[q];
      wait_abort[q] = parked[q] && abort_pend[q];
      affected[q] = state[q] == Q_FETCH || parked[q] || (state[q] == Q_RUN && stoppable[q]);
      done_quiesce[q] = quiesce_pend[q] && !affected[q];
      done_abort[q] = abort_pend[q] && !affected[q];
      cpl_written[q] = rsp_valid && !rsp_fault && !rsp_err && rsp_queue == QUEUE_W'(q);
      cpl_failed[q] = rsp_valid && !rsp_fault && rsp_err && rsp_queue == QUEUE_W'(q);
      ctrl_write[q] = queue_write && write_queue == QUEUE_W'(q) && write_offset == QREG_CTRL &&
                      reg_wstrb[0];
      self_stall[q]     = !ring_has_desc[q] || !ctrl[q][CTRL_ENABLE] || stopped[q] ||
                          ctrl[q][CTRL_QUIESCE] || ctrl[q][CTRL_ABORT] || quiesce_pend[q] ||
                          abort_pend[q];
      sq_base[q] = {sq_base_hi[q], sq_base_lo[q][31:7], 7'd0};
      cq_base[q] = {cq_base_hi[q], cq_base_lo[q][31:5], 5'd0};
    end
  end

  // Lowest parked or staged job under abort takes the record slot
  always_comb begin
    wait_abort_valid = 1'b0;
    wait_abort_queue = '0;
    for (int q = QUEUE_COUNT - 1; q >= 0; q--) begin
      if (wait_abort[q]) begin
        wait_abort_valid = 1'b1;
        wait_abort_queue = QUEUE_W'(q);
      end
    end
  end

  assign qrec_free = !qrec_valid;
  assign qrec_fill = end_valid && end_record;

  // ==========================================================================
  // Record slot
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qrec_valid <= 1'b0;
      qrec       <= '0;
    end else if (qrec_fill) begin
      qrec_valid    <= 1'b1;
      qrec          <= '0;
      qrec.tag      <= end_tag;
      qrec.status   <= end_status;
      qrec.qid      <= 8'(end_queue);
      qrec.cluster  <= CLUSTER_NONE;
      qrec.sq_index <= sq_head[end_queue];
    end else if (!qrec_valid && wait_abort_valid) begin
      qrec_valid    <= 1'b1;
      qrec          <= '0;
      qrec.tag      <= job_tag[wait_abort_queue];
      qrec.status   <= ST_ABORTED;
      qrec.qid      <= 8'(wait_abort_queue);
      qrec.cluster  <= CLUSTER_NONE;
      qrec.sq_index <= sq_head[wait_abort_queue];
    end else if (qrec_accept) begin
      qrec_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Next queue state
  // ==========================================================================

  always_comb begin
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      fence_reached[q]  = !fence_en[q] || (append_count >= fence_count[q]);
      state_next[q]     = state[q];
      quiesce_next[q]   = quiesce_pend[q];
      abort_next[q]     = abort_pend[q];
      fence_met_next[q] = fence_reached[q];

      // Stop requests
      if (ctrl_write[q]) begin
        if (reg_wdata[CTRL_QUIESCE] && !ctrl[q][CTRL_QUIESCE]) begin
          quiesce_next[q] = 1'b1;
        end
        if (reg_wdata[CTRL_ABORT] && !ctrl[q][CTRL_ABORT]) begin
          abort_next[q] = 1'b1;
        end
      end
      if (done_quiesce[q]) begin
        quiesce_next[q] = 1'b0;
      end
      if (done_abort[q]) begin
        abort_next[q] = 1'b0;
      end

      // Fetch start and outcome
      if (fetch_start && fetch_queue == QUEUE_W'(q)) begin
        state_next[q] = Q_FETCH;
      end
      if (end_valid && fetching[q]) begin
        if (end_error || end_drop) begin
          state_next[q] = Q_IDLE;
        end else if (end_record) begin
          state_next[q] = Q_REC;
        end else if (end_park) begin
          state_next[q]     = Q_WAIT;
          fence_met_next[q] = 1'b0;
        end
      end

      // Parked or staged job removed
      if (parked[q]) begin
        if (abort_pend[q]) begin
          if (!qrec_valid && !qrec_fill && wait_abort_queue == QUEUE_W'(q)) begin
            state_next[q] = Q_REC;
          end
        end else if (quiesce_pend[q]) begin
          state_next[q] = Q_IDLE;
        end
      end

      // Dispatch and requeue
      if (dispatch_valid && dispatch_queue == QUEUE_W'(q)) begin
        state_next[q] = Q_RUN;
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        if (requeue_valid[c] && requeue_queue[c] == QUEUE_W'(q)) begin
          state_next[q] = Q_IDLE;
        end
      end

      // Completion record landed or failed
      if (cpl_accept && cpl_queue == QUEUE_W'(q)) begin
        state_next[q] = Q_REC;
      end
      if (cpl_written[q] || cpl_failed[q]) begin
        state_next[q] = Q_IDLE;
      end
    end
  end

  // Dispatch readiness is registered from its next value, so that dispatch
  // can register the descriptor buffer address as well. No fetch outcome,
  // requeue or record event reaches a parked queue, so the prediction leaves
  // them out and keeps the fetch outcome off the buffer address.
  always_comb begin
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      dispatch_ready_next[q] = parked[q] && !(dispatch_valid && dispatch_queue == QUEUE_W'(q)) &&
                               fence_reached[q] && !quiesce_next[q] && !abort_next[q];
    end
  end

  // ==========================================================================
  // Queue state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUE_COUNT; q++) begin
        state[q]       <= Q_IDLE;
        sq_base_lo[q]  <= '0;
        sq_base_hi[q]  <= '0;
        sq_size[q]     <= '0;
        sq_tail[q]     <= '0;
        sq_head[q]     <= '0;
        cq_base_lo[q]  <= '0;
        cq_base_hi[q]  <= '0;
        cq_size[q]     <= '0;
        cq_head[q]     <= '0;
        cq_tail[q]     <= '0;
        ctrl[q]        <= '0;
        fence_count[q] <= '0;
        job_tag[q]     <= '0;
      end
      quiesce_done   <= '0;
      abort_done     <= '0;
      stopped        <= '0;
      quiesce_pend   <= '0;
      abort_pend     <= '0;
      fence_en       <= '0;
      fence_met      <= '0;
      dispatch_ready <= '0;
      ring_has_desc  <= '0;
      cq_has_space   <= '0;
      busy_prev      <= '0;
      busy_fall      <= '0;
    end else begin
      busy_prev      <= busy;
      busy_fall      <= busy_prev & ~busy;
      quiesce_pend   <= quiesce_next;
      abort_pend     <= abort_next;
      fence_met      <= fence_met_next;
      dispatch_ready <= dispatch_ready_next;

      for (int q = 0; q < QUEUE_COUNT; q++) begin
        ring_has_desc[q] <= (sq_size[q][RING_W-1:0] != '0) &&
                            (sq_head[q][RING_W-1:0] != sq_tail[q][RING_W-1:0]);
        cq_has_space[q] <= (cq_size[q][RING_W-1:0] != '0) && (ring_next(
            cq_tail[q][RING_W-1:0], cq_size[q][RING_W-1:0]
        ) != cq_head[q]);
        state[q] <= state_next[q];

        // Host writes
        if (queue_write && write_queue == QUEUE_W'(q)) begin
          if (!ctrl[q][CTRL_ENABLE] && !busy[q]) begin
            case (write_offset)
              QREG_SQ_BASE_LO: sq_base_lo[q] <= merge(sq_base_lo[q], reg_wdata, reg_wstrb);
              QREG_SQ_BASE_HI: sq_base_hi[q] <= merge(sq_base_hi[q], reg_wdata, reg_wstrb);
              QREG_CQ_BASE_LO: cq_base_lo[q] <= merge(cq_base_lo[q], reg_wdata, reg_wstrb);
              QREG_CQ_BASE_HI: cq_base_hi[q] <= merge(cq_base_hi[q], reg_wdata, reg_wstrb);
              QREG_SQ_SIZE: begin
                if (merge(sq_size[q], reg_wdata, reg_wstrb) <= RING_MAX) begin
                  sq_size[q] <= merge(sq_size[q], reg_wdata, reg_wstrb);
                  sq_head[q] <= '0;
                  sq_tail[q] <= '0;
                end
              end
              QREG_CQ_SIZE: begin
                if (merge(cq_size[q], reg_wdata, reg_wstrb) <= RING_MAX) begin
                  cq_size[q] <= merge(cq_size[q], reg_wdata, reg_wstrb);
                  cq_head[q] <= '0;
                  cq_tail[q] <= '0;
                end
              end
              default: ;
            endcase
          end
          case (write_offset)
            QREG_SQ_TAIL: begin
              if (merge(sq_tail[q], reg_wdata, reg_wstrb) < sq_size[q]) begin
                sq_tail[q] <= merge(sq_tail[q], reg_wdata, reg_wstrb);
              end
            end
            QREG_CQ_HEAD: begin
              if (merge(cq_head[q], reg_wdata, reg_wstrb) < cq_size[q]) begin
                cq_head[q] <= merge(cq_head[q], reg_wdata, reg_wstrb);
              end
            end
            QREG_CTRL: begin
              if (reg_wstrb[0]) begin
                ctrl[q] <= reg_wdata[2:0];
                if (reg_wdata[CTRL_ENABLE] && !ctrl[q][CTRL_ENABLE]) begin
                  quiesce_done[q] <= 1'b0;
                  abort_done[q]   <= 1'b0;
                  stopped[q]      <= 1'b0;
                end
              end
            end
            QREG_STATUS: begin
              if (reg_wstrb[0] && reg_wdata[STATUS_QUIESCE_DONE]) begin
                quiesce_done[q] <= 1'b0;
              end
              if (reg_wstrb[0] && reg_wdata[STATUS_ABORT_DONE]) begin
                abort_done[q] <= 1'b0;
              end
            end
            default: ;
          endcase
        end

        // Quiesce and abort end once the queue's job is out of their reach. A
        // job in writeback, or a record already taken from its cluster, keeps
        // only busy set until the record responds, to keep write latency out
        // of the done time.
        if (done_quiesce[q]) begin
          quiesce_done[q] <= 1'b1;
        end
        if (done_abort[q]) begin
          abort_done[q] <= 1'b1;
        end

        // Fetch outcome. Only the queue of the fetch is in Q_FETCH, so its own
        // state picks it, and the shared queue number is not decoded into
        // every queue's tables.
        if (end_valid && fetching[q]) begin
          if (end_error) begin
            stopped[q] <= 1'b1;
          end else if (end_record && !end_drop) begin
            sq_head[q] <= ring_next(sq_head[q][RING_W-1:0], sq_size[q][RING_W-1:0]);
          end else if (end_park && !end_drop) begin
            job_tag[q]     <= end_tag;
            fence_en[q]    <= end_fence_en;
            fence_count[q] <= end_fence;
          end
        end

        // Staged job retired by an abort
        if (parked[q] && abort_pend[q] && !qrec_valid && !qrec_fill &&
            wait_abort_queue == QUEUE_W'(q)) begin
          sq_head[q] <= ring_next(sq_head[q][RING_W-1:0], sq_size[q][RING_W-1:0]);
        end

        // Dispatch and requeue
        if (dispatch_valid && dispatch_queue == QUEUE_W'(q)) begin
          sq_head[q] <= ring_next(sq_head[q][RING_W-1:0], sq_size[q][RING_W-1:0]);
        end
        for (int c = 0; c < CLUSTERS; c++) begin
          if (requeue_valid[c] && requeue_queue[c] == QUEUE_W'(q)) begin
            sq_head[q] <= requeue_index[c];
          end
        end

        // Completion record landed or failed
        if (cpl_written[q]) begin
          cq_tail[q] <= ring_next(cq_tail[q][RING_W-1:0], cq_size[q][RING_W-1:0]);
        end
        if (cpl_failed[q]) begin
          stopped[q] <= 1'b1;
        end
        if (fault_stop && fault_stop_queue == QUEUE_W'(q)) begin
          stopped[q] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Causes
  // ==========================================================================

  always_comb begin
    irq_complete     = cpl_written;
    irq_record_error = |cpl_failed;
    irq_queue_stop   = 1'b0;
    error_set        = '0;
    irq_idle         = 1'b0;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      if (cpl_failed[q] || (fault_stop && fault_stop_queue == QUEUE_W'(q))) begin
        error_set[q] = 1'b1;
      end
    end
    if (end_valid && end_error) begin
      irq_queue_stop = 1'b1;
      error_set[8+32'(end_queue)] = 1'b1;
    end
    // Judged a cycle after busy falls, once the ring flag has seen the new head
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      if (busy_fall[q] && !busy[q] && self_stall[q]) begin
        irq_idle = 1'b1;
      end
    end
  end

  assign irq_quiesce = |done_quiesce;
  assign irq_abort   = |done_abort;

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [QUEUE_W-1:0] read_queue;
  assign read_queue = reg_raddr[8:6];

  always_comb begin
    reg_rdata = '0;
    if (reg_raddr[11:9] == REG_QUEUE_BASE[11:9]) begin
      case (reg_raddr[5:0])
        QREG_SQ_BASE_LO: reg_rdata = sq_base_lo[read_queue];
        QREG_SQ_BASE_HI: reg_rdata = sq_base_hi[read_queue];
        QREG_SQ_SIZE:    reg_rdata = sq_size[read_queue];
        QREG_SQ_TAIL:    reg_rdata = sq_tail[read_queue];
        QREG_SQ_HEAD:    reg_rdata = sq_head[read_queue];
        QREG_CQ_BASE_LO: reg_rdata = cq_base_lo[read_queue];
        QREG_CQ_BASE_HI: reg_rdata = cq_base_hi[read_queue];
        QREG_CQ_SIZE:    reg_rdata = cq_size[read_queue];
        QREG_CQ_HEAD:    reg_rdata = cq_head[read_queue];
        QREG_CQ_TAIL:    reg_rdata = cq_tail[read_queue];
        QREG_CTRL:       reg_rdata = 32'(ctrl[read_queue]);
        QREG_STATUS: begin
          reg_rdata = {
            26'd0,
            fence_wait[read_queue],
            stopped[read_queue],
            abort_done[read_queue],
            quiesce_done[read_queue],
            busy[read_queue],
            ctrl[read_queue][CTRL_ENABLE]
          };
        end
        default:         reg_rdata = '0;
      endcase
    end
  end

endmodule
