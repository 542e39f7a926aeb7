// ============================================================================
// bsk_read_port.sv : one AXI read port of the fetch scheduler
// ============================================================================

module bsk_read_port
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned PORT       = 0,
    parameter int unsigned CLUSTERS   = 1,
    parameter int unsigned RD_PORTS   = 1,
    parameter int unsigned GROUP      = 8,
    parameter int unsigned AT_ENTRIES = 8,
    parameter int unsigned STREAMS    = CLUSTERS / RD_PORTS,
    parameter int unsigned STREAM_W   = $clog2(STREAMS > 1 ? STREAMS : 2),
    parameter int unsigned SOURCES    = 1 + 3 * STREAMS,
    parameter int unsigned ORDER_W    = $clog2(3 * STREAMS + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [6:0] rd_id_limit,
    input logic       perf_clear,

    // Client requests: descriptor, then query, key and value per stream
    input  logic       [SOURCES-1:0] source_valid,
    output logic       [SOURCES-1:0] source_ready,
    input  fetch_req_t [SOURCES-1:0] source_req,

    // Block-table fill
    input  logic                fill_valid,
    output logic                fill_ready,
    input  logic [  ADDR_W-1:0] fill_addr,
    input  logic [RD_TAG_W-1:0] fill_tag,
    output logic                fill_arrive,

    // Job context per cluster
    input logic [CLUSTERS-1:0][ADDR_W-1:0] job_bt_base,
    input logic [CLUSTERS-1:0][      31:0] job_bt_length,
    input logic [CLUSTERS-1:0][       7:0] job_tenant,
    input logic [CLUSTERS-1:0][ADDR_W-1:0] job_kv_base,
    input logic [CLUSTERS-1:0]             halted,
    input logic [CLUSTERS-1:0]             stopped,
    input logic [ STREAMS-1:0]             stream_job_start,
    input logic                            epoch_now,
    input logic [ STREAMS-1:0]             kept_clear,

    bsk_xlate_if.sched        xlate,
    bsk_append_table_if.sched append_table,
    output logic              ar_skid_xlated,

    // AXI4 read master
    output logic               m_axi_arvalid,
    input  logic               m_axi_arready,
    output logic [RD_ID_W-1:0] m_axi_arid,
    output logic [ ADDR_W-1:0] m_axi_araddr,
    output logic [  LEN_W-1:0] m_axi_arlen,
    output logic [        2:0] m_axi_arsize,
    output logic [        1:0] m_axi_arburst,
    output logic [        3:0] m_axi_arcache,
    output logic [        2:0] m_axi_arprot,
    input  logic               m_axi_rvalid,
    output logic               m_axi_rready,
    // verilator lint_off UNUSEDSIGNAL
    // The port issues only the low AXI IDs, so the upper ID bits are zero.
    input  logic [RD_ID_W-1:0] m_axi_rid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ DATA_W-1:0] m_axi_rdata,
    input  logic [        1:0] m_axi_rresp,

    // Request and burst accounting
    output logic [  STREAMS-1:0][1:0] request_take,
    output logic                      split_take,
    output logic [CLUSTER_W-1:0]      split_take_cluster,
    output logic                      split_final,
    output logic                      xl_drop_valid,
    output logic [CLUSTER_W-1:0]      xl_drop_cluster,
    output logic                      xl_fault_valid,
    output logic [CLUSTER_W-1:0]      xl_fault_cluster,

    // Issue state for the run engines
    output logic                               key_issued_valid,
    output logic [ CLUSTER_W-1:0]              key_issued_cluster,
    output logic [     RUN_W-1:0]              key_issued_run,
    output logic [ID_COUNT_W-1:0]              ids_free,
    output logic [   STREAMS-1:0][ROB_IDX_W:0] rob_free,

    // Released beats per stream
    output logic       [STREAMS-1:0]                  out_valid,
    input  logic       [STREAMS-1:0]                  out_ready,
    output beat_meta_t [STREAMS-1:0]                  out_meta,
    output logic       [STREAMS-1:0][     DATA_W-1:0] out_data,
    output logic       [STREAMS-1:0][SLOT_WORD_W-1:0] out_slots,
    output logic       [STREAMS-1:0]                  slot_rd_en,
    output logic       [STREAMS-1:0][SECTOR_ID_W-1:0] slot_rd_addr,
    input  logic       [STREAMS-1:0][SLOT_WORD_W-1:0] slot_rd_data,

    output logic [31:0] perf_key_cycles,
    output logic [31:0] perf_key_beats,
    output logic [IDLE_CAUSES-1:0][31:0] perf_key_idle,

    // Read beats of jobs, for the drain time
    output logic                 job_beat_valid,
    output logic [CLUSTER_W-1:0] job_beat_cluster,

    // Read errors of jobs as they arrive
    output logic                 fault_valid,
    output logic [CLUSTER_W-1:0] fault_cluster
);

  // ==========================================================================
  // Client arbitration
  // ==========================================================================

  logic                     arb_valid;
  logic                     arb_ready;
  fetch_req_t               arb_req;

  // Each client meets a skid entry pair, so its ready comes from a register
  // and not from AR issue through the arbiter
  logic       [SOURCES-1:0] skid_valid;
  logic       [SOURCES-1:0] skid_ready;
  fetch_req_t [SOURCES-1:0] skid_req;
  logic       [SOURCES-1:0] source_open;
  logic       [SOURCES-1:0] source_skid_ready;

  assign source_ready = source_skid_ready & source_open;

  for (genvar i = 0; i < SOURCES; i++) begin : g_skid
    bsk_req_skid u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (source_valid[i] && source_open[i]),
        .in_ready (source_skid_ready[i]),
        .in_req   (source_req[i]),
        .out_valid(skid_valid[i]),
        .out_ready(skid_ready[i]),
        .out_req  (skid_req[i])
    );
  end

  bsk_rd_arbiter #(
      .SOURCES(SOURCES)
  ) u_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_valid),
      .in_ready (skid_ready),
      .in_req   (skid_req),
      .out_valid(arb_valid),
      .out_ready(arb_ready),
      .out_req  (arb_req)
  );

  // Value reads of a stream hold at most VALUE_CAP reorder beats, counted
  // from the request until each beat leaves the reorder buffer, so key runs
  // keep room in the release order. A request larger than the cap goes when
  // nothing is held. The count is only a pacing hint: it restarts with each
  // job, stops at zero and is ignored once the cluster halts, so beats of a
  // dropped burst or of an earlier job cannot hold value requests back.
  localparam int unsigned VALUE_CAP = 96;
  localparam int unsigned HELD_W = $clog2(ROB_BEATS + 1) + 1;

  logic [STREAMS-1:0][HELD_W-1:0] value_held;

  always_comb begin
    source_open = '1;
    for (int s = 0; s < STREAMS; s++) begin
      source_open[3+3*s] = halted[s*RD_PORTS+PORT] || (value_held[s] == '0)
                        || (32'(value_held[s]) + 32'(source_req[3+3*s].beats) <= VALUE_CAP);
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_value_held
    logic request;
    logic release_beat;

    assign request      = source_valid[3+3*s] && source_ready[3+3*s];
    assign release_beat = out_valid[s] && out_ready[s] && (out_meta[s].kind == CL_VALUE);

    always_ff @(posedge clk) begin
      if (!rst_n || stream_job_start[s]) begin
        value_held[s] <= '0;
      end else begin
        value_held[s] <= value_held[s] + (request ? HELD_W'(source_req[3+3*s].beats) : '0)
                       - HELD_W'(release_beat && (value_held[s] != '0));
      end
    end
  end

  // Requests taken from each stream's clients, up to three in a cycle
  for (genvar s = 0; s < STREAMS; s++) begin : g_take
    assign request_take[s] = 2'($countones(source_valid[3*s+1+:3] & source_ready[3*s+1+:3]));
  end

  // ==========================================================================
  // Burst split
  // ==========================================================================

  logic       burst_valid;
  logic       burst_ready;
  fetch_req_t burst_req;
  logic       burst_xlate;
  logic       xl_in_ready;
  logic       direct_ready;

  bsk_burst_split u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arb_valid),
      .in_ready (arb_ready),
      .in_req   (arb_req),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_req  (burst_req)
  );

  assign burst_xlate        = (burst_req.kind == CL_KEY) || (burst_req.kind == CL_VALUE);
  assign burst_ready        = burst_xlate ? xl_in_ready : direct_ready;

  assign split_take         = burst_valid && burst_ready && (burst_req.kind != CL_DESC);
  assign split_take_cluster = burst_req.cluster;
  assign split_final        = burst_req.last;

  // ==========================================================================
  // Translation
  // ==========================================================================

  localparam int unsigned ISSUE_LANES = 2 * STREAMS;

  logic         [ISSUE_LANES-1:0] xlated_valid;
  logic         [ISSUE_LANES-1:0] xlated_ready;
  fetch_req_t   [ISSUE_LANES-1:0] xlated_req;
  burst_xlate_t [ISSUE_LANES-1:0] xlated_xlate;
  logic                           epoch_release_valid;
  logic                           epoch_release_epoch;
  logic                           xl_lookup_busy;
  logic         [ RD_RECORDS-1:0] ids_busy;
  logic                           xl_occupied;

  bsk_burst_xlate #(
      .CLUSTERS(CLUSTERS),
      .RD_PORTS(RD_PORTS),
      .ENTRIES(AT_ENTRIES),
      .ISSUE_LANES(ISSUE_LANES),
      .READ_IDS(RD_RECORDS)
  ) u_xlate (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_bt_base       (job_bt_base),
      .job_bt_length     (job_bt_length),
      .job_tenant        (job_tenant),
      .job_kv_base       (job_kv_base),
      .halted            (halted),
      .epoch_now         (epoch_now),
      .kept_clear        (kept_clear),
      .ids_busy          (ids_busy),
      .in_valid          (burst_valid && burst_xlate),
      .in_ready          (xl_in_ready),
      .in_req            (burst_req),
      .xl_req_valid      (xlate.req_valid),
      .xl_req_ready      (xlate.req_ready),
      .xl_req_cluster    (xlate.req_cluster),
      .xl_req_bt_base    (xlate.req_bt_base),
      .xl_req_lpage      (xlate.req_lpage),
      .xl_req_bt_length  (xlate.req_bt_length),
      .xl_req_tenant     (xlate.req_tenant),
      .xl_req_tag        (xlate.req_tag),
      .xl_rsp_valid      (xlate.rsp_valid),
      .xl_rsp_ready      (xlate.rsp_ready),
      .xl_rsp_ppn        (xlate.rsp_ppn),
      .xl_rsp_fault      (xlate.rsp_fault),
      .xl_rsp_cause      (xlate.rsp_cause),
      .xl_rsp_epoch      (xlate.rsp_epoch),
      .xl_rsp_tag        (xlate.rsp_tag),
      .xl_release_valid  (xlate.release_valid),
      .xl_release_epoch  (xlate.release_epoch),
      .at_offered        (append_table.offered),
      .at_valid          (append_table.valid),
      .at_translated     (append_table.translated),
      .at_kv_base        (append_table.kv_base),
      .at_ppn            (append_table.ppn),
      .at_sector         (append_table.sector),
      .out_valid         (xlated_valid),
      .out_ready         (xlated_ready),
      .out_req           (xlated_req),
      .out_xlate         (xlated_xlate),
      .beat_release_valid(epoch_release_valid),
      .beat_release_epoch(epoch_release_epoch),
      .drop_valid        (xl_drop_valid),
      .drop_cluster      (xl_drop_cluster),
      .fault_valid       (xl_fault_valid),
      .fault_cluster     (xl_fault_cluster),
      .lookup_busy       (xl_lookup_busy),
      .occupied          (xl_occupied)
  );

  // ==========================================================================
  // Block-table fills
  // ==========================================================================

  // A fill request meets a skid pair like the clients, so the fill ready
  // comes from a register and not from the settings and AR issue
  logic       fill_issue_valid;
  logic       fill_issue_ready;
  fetch_req_t fill_in;
  // verilator lint_off UNUSEDSIGNAL
  // The pair carries only the fill's address and tag.
  fetch_req_t fill_req;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    fill_in      = '0;
    fill_in.kind = CL_FILL;
    fill_in.addr = fill_addr;
    fill_in.tag  = fill_tag;
  end

  bsk_req_skid u_fill_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_valid),
      .in_ready (fill_ready),
      .in_req   (fill_in),
      .out_valid(fill_issue_valid),
      .out_ready(fill_issue_ready),
      .out_req  (fill_req)
  );

  // ==========================================================================
  // AR issue
  // ==========================================================================

  client_e                    ar_kind;
  logic       [ STREAM_W-1:0] ar_stream;
  logic                       issue_valid;
  logic       [RD_RECORD_W-1:0] issue_id;
  fetch_req_t                 issue_req;
  logic                       issue_translated;
  logic                       issue_epoch;
  logic       [ STREAM_W-1:0] issue_stream;
  logic       [ROB_IDX_W-1:0] issue_rob_base;
  logic                       id_free_valid;
  logic       [RD_RECORD_W-1:0] id_free_id;
  logic                       rob_free_valid;
  logic       [ STREAM_W-1:0] rob_free_stream;
  logic                       ids_full;
  logic                       rob_wait;
  logic       [ ORDER_W-1:0] issue_order;
  logic                      r_take;
  logic                      r_final;
  logic       [ ORDER_W-1:0] ar_order;
  // verilator lint_off UNUSEDSIGNAL
  // The record index of the read on the AR channel is kept for the checkers.
  logic       [RD_RECORD_W-1:0] ar_read_id;
  // verilator lint_on UNUSEDSIGNAL

  bsk_ar_issue #(
      .RD_PORTS    (RD_PORTS),
      .STREAMS     (STREAMS),
      .ISSUE_LANES (ISSUE_LANES),
      .FILL_RESERVE((PORT == 0) ? FILL_BEATS : 0),
      .READ_IDS    (RD_RECORDS),
      .BUS_READS   (RD_IDS),
      .ORDER_W     (ORDER_W)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .rd_id_limit       (rd_id_limit),
      .fill_valid        (fill_issue_valid),
      .fill_ready        (fill_issue_ready),
      .fill_addr         (fill_req.addr),
      .fill_tag          (fill_req.tag),
      .direct_valid      (burst_valid && !burst_xlate),
      .direct_ready      (direct_ready),
      .direct_req        (burst_req),
      .xlated_valid      (xlated_valid),
      .xlated_ready      (xlated_ready),
      .xlated_req        (xlated_req),
      .xlated_xlate      (xlated_xlate),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (ar_read_id),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .ar_kind           (ar_kind),
      .ar_stream         (ar_stream),
      .ar_order          (ar_order),
      .issue_valid       (issue_valid),
      .issue_id          (issue_id),
      .issue_req         (issue_req),
      .issue_translated  (issue_translated),
      .issue_epoch       (issue_epoch),
      .issue_stream      (issue_stream),
      .issue_rob_base    (issue_rob_base),
      .issue_order       (issue_order),
      .id_free_valid     (id_free_valid),
      .id_free_id        (id_free_id),
      .rob_free_valid    (rob_free_valid),
      .rob_free_stream   (rob_free_stream),
      .read_done_valid   (r_take && r_final),
      .key_issued_valid  (key_issued_valid),
      .key_issued_cluster(key_issued_cluster),
      .key_issued_run    (key_issued_run),
      .ids_free          (ids_free),
      .rob_free          (rob_free),
      .ids_full          (ids_full),
      .rob_wait          (rob_wait),
      .skid_xlated       (ar_skid_xlated),
      .ids_busy          (ids_busy)
  );

  assign m_axi_arid = RD_ID_W'(ar_order);

  // ==========================================================================
  // Read order by AXI ID
  // ==========================================================================

  // Reads of one AXI ID are kept as a list of read IDs in issue order, so
  // each R beat takes the read ID at the head of its AXI ID's list
  localparam int unsigned ORDERS = 1 << ORDER_W;

  logic [RD_RECORDS-1:0][RD_RECORD_W-1:0] order_link;
  logic [RD_RECORDS-1:0][            3:0] order_len;
  logic [    ORDERS-1:0][RD_RECORD_W-1:0] order_head;
  logic [    ORDERS-1:0][RD_RECORD_W-1:0] order_tail;
  logic [ ORDERS-1:0][           3:0] order_head_len;
  logic [RD_RECORDS-1:0]                order_job;
  logic [RD_RECORDS-1:0]                order_fill;
  logic [RD_RECORDS-1:0][CLUSTER_W-1:0] order_cluster;
  logic [    ORDERS-1:0]                order_head_job;
  logic [    ORDERS-1:0]                order_head_fill;
  logic [    ORDERS-1:0][CLUSTER_W-1:0] order_head_cluster;
  logic                                 issue_job;
  logic                                 issue_fill;
  logic [ ORDERS-1:0][           3:0] order_beat;
  logic [ ORDERS-1:0][ID_COUNT_W-1:0] order_count;
  logic [ ORDER_W-1:0]                r_order;
  logic [RD_RECORD_W-1:0]             r_read_id;
  logic [           3:0]              issue_len;

  assign r_order   = ORDER_W'(m_axi_rid);
  assign r_take    = m_axi_rvalid && m_axi_rready;
  assign r_read_id = order_head[r_order];
  assign r_final   = (order_beat[r_order] == order_head_len[r_order]);
  assign issue_len = 4'(issue_req.beats - REQ_BEATS_W'(1));
  assign issue_job = (issue_req.kind == CL_QUERY) || (issue_req.kind == CL_KEY)
                  || (issue_req.kind == CL_VALUE);
  assign issue_fill = (issue_req.kind == CL_FILL);

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      order_len[issue_id]     <= issue_len;
      order_job[issue_id]     <= issue_job;
      order_fill[issue_id]    <= issue_fill;
      order_cluster[issue_id] <= issue_req.cluster;
    end
    for (int a = 0; a < ORDERS; a++) begin
      if (issue_valid && (issue_order == ORDER_W'(a)) && (order_count[a] != '0)) begin
        order_link[order_tail[a]] <= issue_id;
      end
    end
  end

  for (genvar a = 0; a < ORDERS; a++) begin : g_order
    logic push;
    logic pop;

    assign push = issue_valid && (issue_order == ORDER_W'(a));
    assign pop  = r_take && r_final && (r_order == ORDER_W'(a));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        order_count[a] <= '0;
        order_beat[a]  <= '0;
      end else begin
        order_count[a] <= order_count[a] + ID_COUNT_W'(push) - ID_COUNT_W'(pop);
        if (r_take && (r_order == ORDER_W'(a))) begin
          order_beat[a] <= r_final ? 4'd0 : order_beat[a] + 4'd1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        order_tail[a] <= issue_id;
      end
      if (push && ((order_count[a] == '0) || (pop && (order_count[a] == ID_COUNT_W'(1))))) begin
        order_head[a]         <= issue_id;
        order_head_len[a]     <= issue_len;
        order_head_job[a]     <= issue_job;
        order_head_fill[a]    <= issue_fill;
        order_head_cluster[a] <= issue_req.cluster;
      end else if (pop) begin
        order_head[a]         <= order_link[order_head[a]];
        order_head_len[a]     <= order_len[order_link[order_head[a]]];
        order_head_job[a]     <= order_job[order_link[order_head[a]]];
        order_head_fill[a]    <= order_fill[order_link[order_head[a]]];
        order_head_cluster[a] <= order_cluster[order_link[order_head[a]]];
      end
    end
  end

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================

  logic                    beat_accepted;
  client_e                 beat_kind;
  // verilator lint_off UNUSEDSIGNAL
  // A job beat's cluster is taken from its AXI ID's oldest read instead.
  logic    [CLUSTER_W-1:0] beat_cluster;
  // verilator lint_on UNUSEDSIGNAL
  logic    [ STREAM_W-1:0] beat_stream;
  logic    [  STREAMS-1:0] stream_stopped;

  for (genvar s = 0; s < STREAMS; s++) begin : g_stopped
    assign stream_stopped[s] = stopped[s*RD_PORTS+PORT];
  end

  bsk_rob #(
      .GROUP   (GROUP),
      .STREAMS (STREAMS),
      .STREAM_W(STREAM_W),
      .READ_IDS(RD_RECORDS)
  ) u_rob (
      .clk                (clk),
      .rst_n              (rst_n),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (r_read_id),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .issue_valid        (issue_valid),
      .issue_id           (issue_id),
      .issue_req          (issue_req),
      .issue_translated   (issue_translated),
      .issue_epoch        (issue_epoch),
      .issue_stream       (issue_stream),
      .issue_rob_base     (issue_rob_base),
      .beat_accepted      (beat_accepted),
      .beat_kind          (beat_kind),
      .beat_cluster       (beat_cluster),
      .beat_stream        (beat_stream),
      .stopped            (stream_stopped),
      .fault_valid        (fault_valid),
      .fault_cluster      (fault_cluster),
      .id_free_valid      (id_free_valid),
      .id_free_id         (id_free_id),
      .rob_free_valid     (rob_free_valid),
      .rob_free_stream    (rob_free_stream),
      .epoch_release_valid(epoch_release_valid),
      .epoch_release_epoch(epoch_release_epoch),
      .slot_rd_en         (slot_rd_en),
      .slot_rd_addr       (slot_rd_addr),
      .slot_rd_data       (slot_rd_data),
      .out_valid          (out_valid),
      .out_ready          (out_ready),
      .out_meta           (out_meta),
      .out_data           (out_data),
      .out_slots          (out_slots)
  );

  // ==========================================================================
  // Issue backlog and idle causes
  // ==========================================================================

  // A cycle is an idle slot when the backlog, counted after the cycle's own
  // AR handshake, is zero. The causes are taken from the issue stage a cycle
  // earlier, because a burst taken there reaches AR one cycle later.
  localparam int unsigned BACKLOG_W = ROB_IDX_W + 3;

  logic                   ar_handshake;
  logic [  BACKLOG_W-1:0] backlog;
  logic [  BACKLOG_W-1:0] backlog_sum;
  logic [IDLE_CAUSES-1:0] held;
  logic [IDLE_CAUSES-1:0] held_cause;
  logic [IDLE_CAUSES-1:0] idle_cause;
  logic                   path_busy;

  assign ar_handshake = m_axi_arvalid && m_axi_arready;
  assign backlog_sum  = backlog + (ar_handshake ? BACKLOG_W'(m_axi_arlen) + BACKLOG_W'(1) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog <= '0;
    end else begin
      backlog <= (backlog_sum == '0) ? '0 : backlog_sum - BACKLOG_W'(1);
    end
  end

  assign path_busy = (|skid_valid) || arb_valid || burst_valid || xl_occupied || fill_issue_valid;

  always_comb begin
    held             = '0;
    held[IDLE_IDS]   = ids_full;
    held[IDLE_ROB]   = rob_wait;
    held[IDLE_XLATE] = xl_lookup_busy;
    held[IDLE_NORUN] = !path_busy;
    held[IDLE_OTHER] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_cause <= '0;
    end else begin
      held_cause <= held;
    end
  end

  // First cause in charging order
  always_comb begin
    logic [IDLE_CAUSES-1:0] holding;
    logic                   found;
    holding          = held_cause;
    holding[IDLE_AR] = m_axi_arvalid && !m_axi_arready;
    idle_cause       = '0;
    found            = 1'b0;
    for (int cause = 0; cause < IDLE_CAUSES; cause++) begin
      if (holding[cause] && !found) begin
        found             = 1'b1;
        idle_cause[cause] = (backlog_sum == '0);
      end
    end
  end

  // ==========================================================================
  // Key phase counters
  // ==========================================================================

  logic key_ar;
  logic key_beat_bus;

  assign key_ar = m_axi_arvalid && m_axi_arready && (ar_kind == CL_KEY);
  assign key_beat_bus = beat_accepted && (beat_kind == CL_KEY);

  // The drain counter takes read beats of jobs in the cycle they arrive, so
  // the kind and cluster of each AXI ID's oldest read are kept in registers
  // and the path from the R channel is one small select
  assign job_beat_valid   = m_axi_rvalid && m_axi_rready && order_head_job[r_order];
  assign job_beat_cluster = order_head_cluster[r_order];

  // Fill beats are passed on a cycle after they arrive, as read errors are,
  // so that the translator holds a stopped job's lookup for a fill that came
  // back before the stop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_arrive <= 1'b0;
    end else begin
      fill_arrive <= r_take && order_head_fill[r_order];
    end
  end

  bsk_key_window #(
      .STREAMS (STREAMS),
      .STREAM_W(STREAM_W)
  ) u_key_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (perf_clear),
      .job_start      (stream_job_start),
      .key_ar_valid   (key_ar),
      .key_ar_stream  (ar_stream),
      .beat_valid     (beat_accepted),
      .key_beat_valid (key_beat_bus),
      .key_beat_stream(beat_stream),
      .idle_cause     (idle_cause),
      .key_cycles     (perf_key_cycles),
      .key_beats      (perf_key_beats),
      .key_idle       (perf_key_idle)
  );

endmodule
