// ============================================================================
// bsk_writeback.sv : output normalization, record writes, AXI write master
// ============================================================================

module bsk_writeback
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS  = 1,
    parameter int unsigned WRITE_IDS = WR_IDS
) (
    input  logic                            clk,
    input  logic                            rst_n,
           bsk_job_if.unit                  job          [CLUSTERS],
           bsk_acc_if.wb                    acc          [CLUSTERS],
           bsk_rec_if.wb                    rec,
           bsk_wb_done_if.wb                wb_done,
           bsk_fault_if.src                 fault,
    output logic                            m_axi_awvalid,
    input  logic                            m_axi_awready,
    output logic             [ WR_ID_W-1:0] m_axi_awid,
    output logic             [  ADDR_W-1:0] m_axi_awaddr,
    output logic             [   LEN_W-1:0] m_axi_awlen,
    output logic             [         2:0] m_axi_awsize,
    output logic             [         1:0] m_axi_awburst,
    output logic             [         3:0] m_axi_awcache,
    output logic             [         2:0] m_axi_awprot,
    output logic                            m_axi_wvalid,
    input  logic                            m_axi_wready,
    output logic             [  DATA_W-1:0] m_axi_wdata,
    output logic             [  STRB_W-1:0] m_axi_wstrb,
    output logic                            m_axi_wlast,
    input  logic                            m_axi_bvalid,
    output logic                            m_axi_bready,
    input  logic             [ WR_ID_W-1:0] m_axi_bid,
    input  logic             [         1:0] m_axi_bresp,
    output logic             [CLUSTERS-1:0] idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned ELEMENTS = 32;
  localparam int unsigned CLUSTER_IDX_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam int unsigned CLUSTER_SLOTS = 1 << CLUSTER_IDX_W;
  localparam int unsigned FIFO_BEATS = 64;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_BEATS);
  localparam int unsigned FIFO_COUNT_W = FIFO_PTR_W + 1;
  localparam int unsigned JOB_SLOTS = 2;
  localparam int unsigned MAX_WR_BURST = 16;
  localparam int unsigned BURST_W = $clog2(MAX_WR_BURST + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(WR_IDS + 1);
  localparam int unsigned PAGE_BEATS = 64;
  localparam int unsigned RECORD_W = 256;
  localparam int unsigned RECORD_STRB = RECORD_W / 8;

  // Write sources, arbitrated by burst
  localparam int unsigned SOURCES = 2;
  localparam int unsigned SRC_OUTPUT = 0;
  localparam int unsigned SRC_RECORD = 1;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);

  localparam logic [2:0] AXI_SIZE_64 = 3'd6;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;

  typedef struct packed {
    logic [CLUSTER_IDX_W-1:0] cluster;
    logic [ADDR_W-1:0]        address;
    logic [FIFO_COUNT_W-1:0]  remaining;
  } out_job_t;

  typedef struct packed {
    logic                     record;
    logic                     fault_record;
    logic [CLUSTER_IDX_W-1:0] cluster;
    logic [QUEUE_W-1:0]       qid;
    logic [ADDR_W-1:0]        address;
    logic [31:0]              tag;
    logic [7:0]               record_cluster;
  } write_id_t;

  // ==========================================================================
  // Cluster ports
  // ==========================================================================

  logic        [CLUSTER_SLOTS-1:0]                              acc_valid;
  logic        [     CLUSTERS-1:0]                              acc_ready;
  logic        [CLUSTER_SLOTS-1:0]                              acc_last;
  logic signed [CLUSTER_SLOTS-1:0][    ELEMENTS-1:0][ACC_W-1:0] acc_data;
  logic        [CLUSTER_SLOTS-1:0][       DEN_W-1:0]            acc_den;
  logic        [CLUSTER_SLOTS-1:0][      ADDR_W-1:0]            out_base;
  logic        [CLUSTER_SLOTS-1:0][FIFO_COUNT_W-1:0]            job_beats;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster_port
    logic [7:0] group_size;
    logic       head128;

    assign acc_valid[c] = acc[c].valid;
    assign acc_last[c] = acc[c].last;
    assign acc_data[c] = acc[c].acc;
    assign acc_den[c] = acc[c].den;
    assign acc[c].ready = acc_ready[c];
    assign out_base[c] = job[c].job.desc.out_base;
    assign group_size = job[c].job.desc.group_size;
    assign head128 = job[c].job.desc.head_dim == 8'd128;
    assign job_beats[c] = FIFO_COUNT_W'(head128 ? {group_size, 2'b00} : {1'b0, group_size, 1'b0});
  end

  // Cluster indices are full width, so unused codes read as idle clusters
  for (genvar c = CLUSTERS; c < CLUSTER_SLOTS; c++) begin : g_cluster_unused
    assign acc_valid[c] = 1'b0;
    assign acc_last[c]  = 1'b0;
    assign acc_data[c]  = '0;
    assign acc_den[c]   = '0;
    assign out_base[c]  = '0;
    assign job_beats[c] = '0;
  end

  // ==========================================================================
  // Accumulator intake, one job at a time
  // ==========================================================================

  logic                     owned;
  logic [CLUSTER_IDX_W-1:0] owner;
  logic [CLUSTER_IDX_W-1:0] rr_next;
  logic [CLUSTER_IDX_W-1:0] select;
  logic                     select_valid;
  logic [ FIFO_COUNT_W-1:0] credits;
  logic [              1:0] job_count;
  logic                     take_new;
  logic                     take_owned;
  logic                     accept;
  logic [CLUSTER_IDX_W-1:0] accept_cluster;
  logic                     head_pop;

  always_comb begin
    select       = rr_next;
    select_valid = 1'b0;
    for (int offset = CLUSTERS - 1; offset >= 0; offset--) begin
      logic [CLUSTER_IDX_W:0] index;
      index = (CLUSTER_IDX_W + 1)'(rr_next) + (CLUSTER_IDX_W + 1)'(offset);
      if (index >= (CLUSTER_IDX_W + 1)'(CLUSTERS)) begin
        index = index - (CLUSTER_IDX_W + 1)'(CLUSTERS);
      end
      if (acc_valid[index[CLUSTER_IDX_W-1:0]]) begin
        select       = index[CLUSTER_IDX_W-1:0];
        select_valid = 1'b1;
      end
    end
  end

  assign take_new       = !owned && select_valid && (credits != '0) && (job_count < 2'(JOB_SLOTS));
  assign take_owned     = owned && acc_valid[owner] && (credits != '0);
  assign accept         = take_new || take_owned;
  assign accept_cluster = owned ? owner : select;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_ready
    assign acc_ready[c] = rst_n && accept && (accept_cluster == CLUSTER_IDX_W'(c));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= 1'b0;
      owner   <= '0;
      rr_next <= '0;
    end else if (accept) begin
      owned <= !acc_last[accept_cluster];
      owner <= accept_cluster;
      if (acc_last[accept_cluster]) begin
        rr_next <= (accept_cluster == CLUSTER_IDX_W'(CLUSTERS - 1)) ? '0 :
                   accept_cluster + CLUSTER_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= FIFO_COUNT_W'(FIFO_BEATS);
    end else begin
      credits <= credits - FIFO_COUNT_W'(accept) + FIFO_COUNT_W'(head_pop);
    end
  end

  assign wb_done.entered         = rst_n && take_new;
  assign wb_done.entered_cluster = CLUSTER_W'(select);

  // ==========================================================================
  // Normalization
  // ==========================================================================

  logic                            norm_valid;
  logic [ELEMENTS-1:0][BF16_W-1:0] norm_data;

  bsk_wb_normalize #(
      .ELEMENTS(ELEMENTS)
  ) u_normalize (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_acc   (acc_data[accept_cluster]),
      .in_den   (acc_den[accept_cluster]),
      .out_valid(norm_valid),
      .out_data (norm_data)
  );

  // ==========================================================================
  // Output beat buffer
  // ==========================================================================

  logic [  FIFO_PTR_W-1:0] fifo_write_ptr;
  logic [  FIFO_PTR_W-1:0] fifo_read_ptr;
  logic [FIFO_COUNT_W-1:0] fifo_total;
  logic [FIFO_COUNT_W-1:0] fifo_unread;
  logic                    head_valid;
  logic                    fifo_read;
  logic [      DATA_W-1:0] fifo_data;

  assign fifo_read = (fifo_unread != '0) && (!head_valid || head_pop);

  bsk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(FIFO_BEATS)
  ) u_beat_ram (
      .clk    (clk),
      .wr_en  (norm_valid),
      .wr_addr(fifo_write_ptr),
      .wr_data(norm_data),
      .rd_en  (fifo_read),
      .rd_addr(fifo_read_ptr),
      .rd_data(fifo_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write_ptr <= '0;
      fifo_read_ptr  <= '0;
      fifo_total     <= '0;
      fifo_unread    <= '0;
      head_valid     <= 1'b0;
    end else begin
      if (norm_valid) begin
        fifo_write_ptr <= fifo_write_ptr + FIFO_PTR_W'(1);
      end
      if (fifo_read) begin
        fifo_read_ptr <= fifo_read_ptr + FIFO_PTR_W'(1);
        head_valid    <= 1'b1;
      end else if (head_pop) begin
        head_valid <= 1'b0;
      end
      fifo_total  <= fifo_total + FIFO_COUNT_W'(norm_valid) - FIFO_COUNT_W'(head_pop);
      fifo_unread <= fifo_unread + FIFO_COUNT_W'(norm_valid) - FIFO_COUNT_W'(fifo_read);
    end
  end

  // ==========================================================================
  // Output jobs and burst plan
  // ==========================================================================

  out_job_t                    jobs         [JOB_SLOTS];
  logic                        job_head;
  logic                        job_tail;
  out_job_t                    plan;
  logic     [FIFO_COUNT_W-1:0] to_boundary;
  logic     [     BURST_W-1:0] plan_beats;
  logic                        plan_last;
  logic                        grant_output;

  assign plan        = jobs[job_head];
  assign to_boundary = FIFO_COUNT_W'(PAGE_BEATS) - FIFO_COUNT_W'(plan.address[11:6]);

  always_comb begin
    plan_beats = BURST_W'(MAX_WR_BURST);
    if (plan.remaining < FIFO_COUNT_W'(plan_beats)) begin
      plan_beats = BURST_W'(plan.remaining);
    end
    if (to_boundary < FIFO_COUNT_W'(plan_beats)) begin
      plan_beats = BURST_W'(to_boundary);
    end
  end

  assign plan_last = plan.remaining == FIFO_COUNT_W'(plan_beats);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_head  <= 1'b0;
      job_tail  <= 1'b0;
      job_count <= '0;
    end else begin
      if (take_new) begin
        job_tail <= !job_tail;
      end
      if (grant_output && plan_last) begin
        job_head <= !job_head;
      end
      job_count <= job_count + 2'(take_new) - 2'(grant_output && plan_last);
    end
  end

  always_ff @(posedge clk) begin
    if (take_new) begin
      jobs[job_tail].cluster   <= select;
      jobs[job_tail].address   <= out_base[select];
      jobs[job_tail].remaining <= job_beats[select];
    end
    if (grant_output) begin
      jobs[job_head].address   <= plan.address + ADDR_W'({plan_beats, 6'd0});
      jobs[job_head].remaining <= plan.remaining - FIFO_COUNT_W'(plan_beats);
    end
  end

  // ==========================================================================
  // Burst arbitration and write channels
  // ==========================================================================

  logic [ SOURCES-1:0]              request;
  logic [ SOURCES-1:0]              grant;
  logic [ SOURCES-1:0][ ADDR_W-1:0] source_address;
  logic [ SOURCES-1:0][BURST_W-1:0] source_beats;
  logic [SOURCE_W-1:0]              last_source;
  logic [SOURCE_W-1:0]              grant_source;
  logic [  WR_IDS-1:0]              id_busy;
  logic [ WR_ID_W-1:0]              free_id;
  logic                             id_available;
  logic                             burst_busy;
  logic [SOURCE_W-1:0]              burst_source;
  logic                             aw_pending;
  logic [ BURST_W-1:0]              w_left;
  logic [ WR_ID_W-1:0]              burst_id;
  logic [  ADDR_W-1:0]              burst_address;
  logic [   LEN_W-1:0]              burst_len;
  logic [RECORD_W-1:0]              record_data;
  logic                             record_upper;
  logic                             aw_done;
  logic                             w_beat;

  // Burst requests
  assign request[SRC_OUTPUT] = (job_count != '0) && (fifo_total >= FIFO_COUNT_W'(plan_beats));
  assign source_address[SRC_OUTPUT] = plan.address;
  assign source_beats[SRC_OUTPUT] = plan_beats;
  assign request[SRC_RECORD] = rec.req_valid;
  assign source_address[SRC_RECORD] = rec.req_addr;
  assign source_beats[SRC_RECORD] = BURST_W'(1);

  always_comb begin
    free_id      = '0;
    id_available = 1'b0;
    for (int id = WRITE_IDS - 1; id >= 0; id--) begin
      if (!id_busy[id]) begin
        free_id      = WR_ID_W'(id);
        id_available = 1'b1;
      end
    end
  end

  // Round robin from the source after the last one granted
  always_comb begin
    grant        = '0;
    grant_source = '0;
    for (int offset = SOURCES; offset >= 1; offset--) begin
      logic [SOURCE_W:0] index;
      index = (SOURCE_W + 1)'(last_source) + (SOURCE_W + 1)'(offset);
      if (index >= (SOURCE_W + 1)'(SOURCES)) begin
        index = index - (SOURCE_W + 1)'(SOURCES);
      end
      if (request[index[SOURCE_W-1:0]]) begin
        grant_source = index[SOURCE_W-1:0];
      end
    end
    if (!burst_busy && id_available && request[grant_source]) begin
      grant[grant_source] = 1'b1;
    end
  end

  assign grant_output  = grant[SRC_OUTPUT];
  assign rec.req_ready = rst_n && grant[SRC_RECORD];
  assign aw_done       = m_axi_awvalid && m_axi_awready;
  assign w_beat        = m_axi_wvalid && m_axi_wready;
  assign head_pop      = w_beat && (burst_source == SOURCE_W'(SRC_OUTPUT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_busy  <= 1'b0;
      aw_pending  <= 1'b0;
      w_left      <= '0;
      last_source <= '0;
    end else if (|grant) begin
      burst_busy  <= 1'b1;
      aw_pending  <= 1'b1;
      w_left      <= source_beats[grant_source];
      last_source <= grant_source;
    end else if (burst_busy) begin
      if (aw_done) begin
        aw_pending <= 1'b0;
      end
      if (w_beat) begin
        w_left <= w_left - BURST_W'(1);
      end
      if ((!aw_pending || aw_done) && (w_left == '0 || (w_left == BURST_W'(1) && w_beat))) begin
        burst_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|grant) begin
      burst_source  <= grant_source;
      burst_id      <= free_id;
      burst_address <= source_address[grant_source];
      burst_len     <= LEN_W'(source_beats[grant_source] - BURST_W'(1));
      record_data   <= rec.req_data;
      record_upper  <= rec.req_addr[5];
    end
  end

  assign m_axi_awvalid = rst_n && burst_busy && aw_pending;
  assign m_axi_awid = burst_id;
  assign m_axi_awaddr = burst_address;
  assign m_axi_awlen = burst_len;
  assign m_axi_awsize = AXI_SIZE_64;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot = AXI_PROT;

  assign m_axi_wvalid  = rst_n && burst_busy && (w_left != '0) &&
                         (burst_source != SOURCE_W'(SRC_OUTPUT) || head_valid);
  assign m_axi_wlast = w_left == BURST_W'(1);

  always_comb begin
    if (burst_source == SOURCE_W'(SRC_OUTPUT)) begin
      m_axi_wdata = fifo_data;
      m_axi_wstrb = '1;
    end else if (record_upper) begin
      m_axi_wdata = {record_data, RECORD_W'(0)};
      m_axi_wstrb = {{RECORD_STRB{1'b1}}, {RECORD_STRB{1'b0}}};
    end else begin
      m_axi_wdata = {RECORD_W'(0), record_data};
      m_axi_wstrb = {{RECORD_STRB{1'b0}}, {RECORD_STRB{1'b1}}};
    end
  end

  // ==========================================================================
  // Write IDs and responses
  // ==========================================================================

  write_id_t  ids          [WR_IDS];
  write_id_t  response;
  logic       b_done;
  logic       b_error;
  logic       fault_valid;
  fault_rec_t fault_record;

  assign m_axi_bready = rst_n && !fault_valid;
  assign b_done       = m_axi_bvalid && m_axi_bready;
  assign b_error      = m_axi_bresp != AXI_OKAY;
  assign response     = ids[m_axi_bid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      for (int id = 0; id < WR_IDS; id++) begin
        if (|grant && free_id == WR_ID_W'(id)) begin
          id_busy[id] <= 1'b1;
        end else if (b_done && m_axi_bid == WR_ID_W'(id)) begin
          id_busy[id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|grant) begin
      ids[free_id].record         <= grant[SRC_RECORD];
      ids[free_id].fault_record   <= rec.req_fault;
      ids[free_id].cluster        <= plan.cluster;
      ids[free_id].qid            <= rec.req_queue;
      ids[free_id].address        <= rec.req_addr;
      ids[free_id].tag            <= rec.req_data[31:0];
      ids[free_id].record_cluster <= rec.req_data[55:48];
    end
  end

  // Record responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec.rsp_valid <= 1'b0;
      rec.rsp_fault <= 1'b0;
      rec.rsp_queue <= '0;
      rec.rsp_err   <= 1'b0;
    end else begin
      rec.rsp_valid <= b_done && response.record;
      if (b_done) begin
        rec.rsp_fault <= response.fault_record;
        rec.rsp_queue <= response.qid;
        rec.rsp_err   <= b_error;
      end
    end
  end

  // A failed completion record write is reported as a fault record. A failed
  // fault record write is not, so that a broken fault ring cannot loop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
    end else if (b_done && response.record && !response.fault_record && b_error) begin
      fault_valid <= 1'b1;
    end else if (fault.ready) begin
      fault_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_done) begin
      fault_record         <= '0;
      fault_record.tag     <= response.tag;
      fault_record.cause   <= FC_RECORD_WRITE;
      fault_record.qid     <= 4'(response.qid);
      fault_record.source  <= FS_WB;
      fault_record.cluster <= response.record_cluster;
      fault_record.address <= response.address;
    end
  end

  assign fault.valid = rst_n && fault_valid;
  assign fault.rec   = fault_record;

  // ==========================================================================
  // Job completion per cluster
  // ==========================================================================

  logic [     CLUSTERS-1:0]                  cluster_busy;
  logic [     CLUSTERS-1:0]                  all_issued;
  logic [CLUSTER_SLOTS-1:0]                  write_error;
  logic [     CLUSTERS-1:0][OUT_COUNT_W-1:0] outstanding;
  logic [     CLUSTERS-1:0]                  done_pending;
  logic [CLUSTER_IDX_W-1:0]                  done_cluster;
  logic                                      done_take;

  logic [CLUSTER_IDX_W-1:0]                  done_first;
  logic                                      done_locked;
  logic [CLUSTER_IDX_W-1:0]                  done_locked_cluster;

  always_comb begin
    done_first = '0;
    for (int c = CLUSTERS - 1; c >= 0; c--) begin
      if (done_pending[c]) begin
        done_first = CLUSTER_IDX_W'(c);
      end
    end
  end

  // An offered report keeps its cluster until taken, even when a lower
  // cluster becomes pending meanwhile
  assign done_cluster = done_locked ? done_locked_cluster : done_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_locked         <= 1'b0;
      done_locked_cluster <= '0;
    end else if (done_take) begin
      done_locked <= 1'b0;
    end else if (wb_done.valid) begin
      done_locked         <= 1'b1;
      done_locked_cluster <= done_cluster;
    end
  end

  assign wb_done.valid       = rst_n && (|done_pending);
  assign wb_done.cluster     = CLUSTER_W'(done_cluster);
  assign wb_done.write_error = write_error[done_cluster];
  assign done_take           = wb_done.valid && wb_done.ready;

  for (genvar c = CLUSTERS; c < CLUSTER_SLOTS; c++) begin : g_error_unused
    assign write_error[c] = 1'b0;
  end

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster_state
    logic issue_here;
    logic response_here;

    assign issue_here      = grant_output && (plan.cluster == CLUSTER_IDX_W'(c));
    assign response_here   = b_done && !response.record && (response.cluster == CLUSTER_IDX_W'(c));
    assign done_pending[c] = all_issued[c] && (outstanding[c] == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cluster_busy[c] <= 1'b0;
        all_issued[c]   <= 1'b0;
        write_error[c]  <= 1'b0;
        outstanding[c]  <= '0;
      end else begin
        if (take_new && select == CLUSTER_IDX_W'(c)) begin
          cluster_busy[c] <= 1'b1;
        end else if (done_take && done_cluster == CLUSTER_IDX_W'(c)) begin
          cluster_busy[c] <= 1'b0;
        end
        if (issue_here && plan_last) begin
          all_issued[c] <= 1'b1;
        end else if (done_take && done_cluster == CLUSTER_IDX_W'(c)) begin
          all_issued[c] <= 1'b0;
        end
        if (response_here && b_error) begin
          write_error[c] <= 1'b1;
        end else if (done_take && done_cluster == CLUSTER_IDX_W'(c)) begin
          write_error[c] <= 1'b0;
        end
        outstanding[c] <= outstanding[c] + OUT_COUNT_W'(issue_here) - OUT_COUNT_W'(response_here);
      end
    end

    assign idle[c] = !cluster_busy[c];
  end

endmodule
