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
  logic        [     CLUSTERS-1:0]                              job_start;
  logic        [     CLUSTERS-1:0]                              job_stop;
  logic        [     CLUSTERS-1:0]                              stopped;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster_port
    logic [7:0] group_size;
    logic       head128;

    assign job_start[c] = job[c].start;
    assign job_stop[c]  = job[c].stop;

    // The dispatch decides a stop a cycle before it arrives here, and the V
    // unit of the large build sees it a cycle after writeback. The cluster's
    // chunks are therefore ignored from its stop to its next start, so that
    // no job enters once the dispatch has stopped it. A chunk that meets the
    // stop with ready high is dropped, and the V unit flushes it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stopped[c] <= 1'b0;
      end else if (job_start[c]) begin
        stopped[c] <= 1'b0;
      end else if (job_stop[c]) begin
        stopped[c] <= 1'b1;
      end
    end

    assign acc_valid[c] = acc[c].valid && !job_stop[c] && !stopped[c];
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

  // The cluster that may start the next job is chosen a cycle ahead, from
  // the valids and the round-robin pointer as they will stand, and held in
  // select. A ready then comes from registers of this unit alone, so it
  // never waits on a valid. A cluster that was not picked in time waits a
  // cycle, which costs only the first beat of its job.
  logic                     owned;
  logic [CLUSTER_IDX_W-1:0] owner;
  logic [CLUSTER_IDX_W-1:0] rr_next;
  logic [CLUSTER_IDX_W-1:0] rr_after;
  logic [CLUSTER_IDX_W-1:0] select;
  logic [CLUSTER_IDX_W-1:0] select_next;
  logic [ FIFO_COUNT_W-1:0] credits;
  logic [              1:0] job_count;
  logic                     room;
  logic                     take_new;
  logic                     take_owned;
  logic                     accept;
  logic [CLUSTER_IDX_W-1:0] accept_cluster;
  logic                     owned_next;
  logic [CLUSTER_IDX_W-1:0] owner_next;
  logic                     head_pop;

  assign room           = credits != '0;
  assign take_new       = !owned && acc_valid[select] && room && (job_count < 2'(JOB_SLOTS));
  assign take_owned     = owned && acc_valid[owner] && room;
  assign accept         = take_new || take_owned;
  assign accept_cluster = owned ? owner : select;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_ready
    assign acc_ready[c] = rst_n && room && !stopped[c] && (owned ? owner == CLUSTER_IDX_W'(c)
        : (select == CLUSTER_IDX_W'(c)) && (job_count < 2'(JOB_SLOTS)));
  end

  assign owned_next = accept ? !acc_last[accept_cluster] : owned;
  assign owner_next = accept ? accept_cluster : owner;
  assign rr_after   = !(accept && acc_last[accept_cluster]) ? rr_next
                      : (accept_cluster == CLUSTER_IDX_W'(CLUSTERS - 1)) ? '0
                      : accept_cluster + CLUSTER_IDX_W'(1);

  always_comb begin
    select_next = rr_after;
    for (int offset = CLUSTERS - 1; offset >= 0; offset--) begin
      logic [CLUSTER_IDX_W:0] index;
      index = (CLUSTER_IDX_W + 1)'(rr_after) + (CLUSTER_IDX_W + 1)'(offset);
      if (index >= (CLUSTER_IDX_W + 1)'(CLUSTERS)) begin
        index = index - (CLUSTER_IDX_W + 1)'(CLUSTERS);
      end
      if (acc_valid[index[CLUSTER_IDX_W-1:0]]) begin
        select_next = index[CLUSTER_IDX_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= 1'b0;
      owner   <= '0;
      rr_next <= '0;
      select  <= '0;
    end else begin
      owned   <= owned_next;
      owner   <= owner_next;
      rr_next <= rr_after;
      select  <= select_next;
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
  // Cluster select
  // ==========================================================================

  // The row of the accepted cluster is picked by a one-hot copy of the
  // source per element, loaded with the cluster that the next accept will
  // come from, so no select bit drives more than one element
  logic signed [ELEMENTS-1:0][ACC_W-1:0] source_acc;
  logic        [   DEN_W-1:0]            source_den;

  if (CLUSTERS > 1) begin : g_source_select
    logic [CLUSTER_IDX_W-1:0] source_next;

    (* dont_touch = "true" *) logic [ELEMENTS:0][CLUSTERS-1:0] source_copy;

    assign source_next = owned_next ? owner_next : select_next;

    always_ff @(posedge clk) begin
      for (int e = 0; e <= ELEMENTS; e++) begin
        for (int c = 0; c < CLUSTERS; c++) begin
          source_copy[e][c] <= source_next == CLUSTER_IDX_W'(c);
        end
      end
    end

    always_comb begin
      source_acc = '0;
      source_den = '0;
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int e = 0; e < ELEMENTS; e++) begin
          source_acc[e] = source_acc[e] | (acc_data[c][e] & {ACC_W{source_copy[e][c]}});
        end
        source_den = source_den | (acc_den[c] & {DEN_W{source_copy[ELEMENTS][c]}});
      end
    end
  end else begin : g_source_direct
    assign source_acc = acc_data[accept_cluster];
    assign source_den = acc_den[accept_cluster];
  end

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
      .in_acc   (source_acc),
      .in_den   (source_den),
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
  logic                    beat_written;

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
      beat_written   <= 1'b0;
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
      // The counters see a written beat a cycle late, which keeps the
      // normalizer's valid flop off their adders and the RAM enables
      beat_written <= norm_valid;
      fifo_total   <= fifo_total + FIFO_COUNT_W'(beat_written) - FIFO_COUNT_W'(head_pop);
      fifo_unread  <= fifo_unread + FIFO_COUNT_W'(beat_written) - FIFO_COUNT_W'(fifo_read);
    end
  end

  // ==========================================================================
  // Output jobs and burst plan
  // ==========================================================================

  // A packed array, because the burst plan rewrites only some fields of a
  // job, and a masked memory write holds x in the equivalence reference
  out_job_t [JOB_SLOTS-1:0]    jobs;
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
  // Burst arbitration
  // ==========================================================================

  logic [ SOURCES-1:0]              request;
  logic [ SOURCES-1:0]              grant;
  logic [ SOURCES-1:0][ ADDR_W-1:0] source_address;
  logic [ SOURCES-1:0][BURST_W-1:0] source_beats;
  logic [SOURCE_W-1:0]              last_source;
  logic [SOURCE_W-1:0]              grant_source;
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

  // The slice loads every data bit on its own copy of this handshake. This
  // one drives only the burst and beat buffer control, and dont_touch keeps
  // synthesis from merging the two.
  (* dont_touch = "true" *) logic w_push;

  // Burst requests
  assign request[SRC_OUTPUT] = (job_count != '0) && (fifo_total >= FIFO_COUNT_W'(plan_beats));
  assign source_address[SRC_OUTPUT] = plan.address;
  assign source_beats[SRC_OUTPUT] = plan_beats;
  assign request[SRC_RECORD] = rec.req_valid;
  assign source_address[SRC_RECORD] = rec.req_addr;
  assign source_beats[SRC_RECORD] = BURST_W'(1);

  // Round robin from the source after the last one granted. The index wraps
  // by its width, because the source count is a power of two, and so never
  // reads past the request vector.
  if (SOURCES != (1 << SOURCE_W)) begin : g_bad_sources
    $error("bsk_writeback: the write source count must be a power of two");
  end

  always_comb begin
    grant        = '0;
    grant_source = '0;
    for (int offset = SOURCES; offset >= 1; offset--) begin
      logic [SOURCE_W-1:0] index;
      index = last_source + SOURCE_W'(offset);
      if (request[index]) begin
        grant_source = index;
      end
    end
    if (!burst_busy && id_available && request[grant_source]) begin
      grant[grant_source] = 1'b1;
    end
  end

  assign grant_output  = grant[SRC_OUTPUT];
  assign rec.req_ready = rst_n && grant[SRC_RECORD];
  assign aw_done       = m_axi_awvalid && m_axi_awready;
  assign head_pop      = w_push && (burst_source == SOURCE_W'(SRC_OUTPUT));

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
      if (w_push) begin
        w_left <= w_left - BURST_W'(1);
      end
      if ((!aw_pending || aw_done) && (w_left == '0 || (w_left == BURST_W'(1) && w_push))) begin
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

  // ==========================================================================
  // Address channel
  // ==========================================================================

  assign m_axi_awvalid = rst_n && burst_busy && aw_pending;
  assign m_axi_awid    = burst_id;
  assign m_axi_awaddr  = burst_address;
  assign m_axi_awlen   = burst_len;
  assign m_axi_awsize  = AXI_SIZE_64;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;

  // ==========================================================================
  // Data channel
  // ==========================================================================

  // Beats enter a register slice, so m_axi_wready reaches only its pointer
  // and count flops. Strobes travel as two half-line enables.
  typedef struct packed {
    logic [1:0]        halves;
    logic              last;
    logic [DATA_W-1:0] data;
  } w_beat_t;

  logic    w_valid;
  logic    w_ready;
  w_beat_t w_in;
  w_beat_t w_out;

  assign w_valid = burst_busy && (w_left != '0) &&
                   (burst_source != SOURCE_W'(SRC_OUTPUT) || head_valid);
  assign w_push = w_valid && w_ready;
  assign w_in.last = w_left == BURST_W'(1);

  always_comb begin
    if (burst_source == SOURCE_W'(SRC_OUTPUT)) begin
      w_in.data   = fifo_data;
      w_in.halves = 2'b11;
    end else if (record_upper) begin
      w_in.data   = {record_data, RECORD_W'(0)};
      w_in.halves = 2'b10;
    end else begin
      w_in.data   = {RECORD_W'(0), record_data};
      w_in.halves = 2'b01;
    end
  end

  bsk_wb_slice #(
      .WIDTH($bits(w_beat_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_valid),
      .in_ready (w_ready),
      .in_data  (w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = {{RECORD_STRB{w_out.halves[1]}}, {RECORD_STRB{w_out.halves[0]}}};
  assign m_axi_wlast = w_out.last;

  // ==========================================================================
  // Write IDs, responses and job completion
  // ==========================================================================

  bsk_wb_resp #(
      .CLUSTERS     (CLUSTERS),
      .WRITE_IDS    (WRITE_IDS),
      .CLUSTER_IDX_W(CLUSTER_IDX_W)
  ) u_response (
      .clk                 (clk),
      .rst_n               (rst_n),
      .grant               (|grant),
      .grant_output        (grant_output),
      .grant_job_last      (plan_last),
      .grant_cluster       (plan.cluster),
      .grant_fault_record  (rec.req_fault),
      .grant_queue         (rec.req_queue),
      .grant_address       (rec.req_addr),
      .grant_tag           (rec.req_data[31:0]),
      .grant_record_cluster(rec.req_data[55:48]),
      .free_id             (free_id),
      .id_available        (id_available),
      .take_new            (take_new),
      .take_cluster        (select),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .rsp_valid           (rec.rsp_valid),
      .rsp_fault           (rec.rsp_fault),
      .rsp_queue           (rec.rsp_queue),
      .rsp_err             (rec.rsp_err),
      .fault               (fault),
      .done_valid          (wb_done.valid),
      .done_ready          (wb_done.ready),
      .done_cluster        (wb_done.cluster),
      .done_write_error    (wb_done.write_error),
      .idle                (idle)
  );

endmodule
