// ============================================================================
// bsk_fetch_sched.sv : plane fetch scheduler and read ports
// ============================================================================

module bsk_fetch_sched
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1,
    parameter int unsigned GROUP    = 8,
    // verilator lint_off VARHIDDEN
    // verilator lint_off UNUSEDPARAM
    // Kept for the common parameter set of the units. The sector layout fixes
    // the head dimension and key width that this unit sees.
    parameter int unsigned H_MAX    = 128,
    parameter int unsigned KBITS    = 12
    // verilator lint_on UNUSEDPARAM
    // verilator lint_on VARHIDDEN
) (
    input logic      clk,
    input logic      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Queue weights, tenant check and pool limit belong to other units.
    input settings_t settings,
    // verilator lint_on UNUSEDSIGNAL

    // AXI4 read masters
    output logic [RD_PORTS-1:0]              m_axi_arvalid,
    input  logic [RD_PORTS-1:0]              m_axi_arready,
    output logic [RD_PORTS-1:0][RD_ID_W-1:0] m_axi_arid,
    output logic [RD_PORTS-1:0][ ADDR_W-1:0] m_axi_araddr,
    output logic [RD_PORTS-1:0][  LEN_W-1:0] m_axi_arlen,
    output logic [RD_PORTS-1:0][        2:0] m_axi_arsize,
    output logic [RD_PORTS-1:0][        1:0] m_axi_arburst,
    output logic [RD_PORTS-1:0][        3:0] m_axi_arcache,
    output logic [RD_PORTS-1:0][        2:0] m_axi_arprot,
    input  logic [RD_PORTS-1:0]              m_axi_rvalid,
    output logic [RD_PORTS-1:0]              m_axi_rready,
    input  logic [RD_PORTS-1:0][RD_ID_W-1:0] m_axi_rid,
    input  logic [RD_PORTS-1:0][ DATA_W-1:0] m_axi_rdata,
    input  logic [RD_PORTS-1:0][        1:0] m_axi_rresp,
    // verilator lint_off UNUSEDSIGNAL
    // Beats are counted per read ID. The bound checker compares RLAST.
    input  logic [RD_PORTS-1:0]              m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL

    // Read clients
    bsk_rd_if.server desc_rd,
    bsk_rd_if.server fill_rd,
    bsk_rd_if.server query_rd[CLUSTERS],

    // Per-cluster units
    bsk_job_if.unit          job        [CLUSTERS],
    bsk_query_if.user        query      [CLUSTERS],
    bsk_key_beat_if.sched    key_beat   [CLUSTERS],
    bsk_beat_result_if.sched beat_result[CLUSTERS],
    bsk_slot_if.sched        slot       [CLUSTERS],
    bsk_retire_if.sched      retire     [CLUSTERS],
    bsk_tile_ctrl_if.sched   tile_ctrl  [CLUSTERS],
    bsk_vrun_if.sched        vrun       [CLUSTERS],

    // Shared units
    bsk_xlate_if.sched        xlate       [RD_PORTS],
    bsk_append_table_if.sched append_table,
    bsk_job_err_if.src        job_err,
    bsk_fault_if.src          fault,

    output logic [CLUSTERS-1:0]       idle,
    output logic [CLUSTERS-1:0][31:0] key_beats,
    output logic [CLUSTERS-1:0][31:0] value_beats,
    input  logic                      perf_clear,
    output logic [RD_PORTS-1:0][31:0] perf_key_cycles,
    output logic [RD_PORTS-1:0][31:0] perf_key_beats,
    output logic                      perf_key_beat,
    output logic                      perf_value_beat
);

  localparam int unsigned STREAMS = CLUSTERS / RD_PORTS;
  localparam int unsigned STREAM_W = $clog2(STREAMS > 1 ? STREAMS : 2);
  localparam int unsigned SOURCES = 1 + 3 * STREAMS;
  localparam int unsigned AT_ENTRIES = append_table.ENTRIES;
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned SCARCE_IDS = 8;
  localparam int unsigned CIDX_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;

  // A one-cluster build indexes its single entry with a constant. Builds with
  // fewer than four clusters leave upper bits of the field unused.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [CIDX_W-1:0] cluster_index(input logic [CLUSTER_W-1:0] cluster);
    return (CLUSTERS > 1) ? CIDX_W'(cluster) : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Job context per cluster
  // ==========================================================================

  logic [CLUSTERS-1:0]                job_start;
  logic [CLUSTERS-1:0]                job_stop;
  job_t [CLUSTERS-1:0]                job_ctx;
  logic [CLUSTERS-1:0]                query_valid;
  logic [CLUSTERS-1:0]                query_h128;
  logic [CLUSTERS-1:0][CONTEXT_W-1:0] visible_max;
  logic [CLUSTERS-1:0][   ADDR_W-1:0] job_bt_base;
  logic [CLUSTERS-1:0][         31:0] job_bt_length;
  logic [CLUSTERS-1:0][          7:0] job_tenant;
  logic [CLUSTERS-1:0][   ADDR_W-1:0] job_kv_base;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_job
    assign job_start[c]     = job[c].start;
    assign job_stop[c]      = job[c].stop;
    assign job_ctx[c]       = job[c].job;
    assign query_valid[c]   = query[c].valid;
    assign query_h128[c]    = query[c].h128;
    assign visible_max[c]   = query[c].visible_max;
    assign job_bt_base[c]   = job[c].job.desc.bt_base;
    assign job_bt_length[c] = job[c].job.desc.bt_length;
    assign job_tenant[c]    = job[c].job.desc.tenant;
    assign job_kv_base[c]   = job[c].job.desc.kv_base;
  end

  // ==========================================================================
  // Cluster state: stop drain and job errors
  // ==========================================================================

  logic [CLUSTERS-1:0]              stopping;
  logic [CLUSTERS-1:0]              errored;
  logic [CLUSTERS-1:0]              key_drop;
  logic [CLUSTERS-1:0]              halted;
  logic [CLUSTERS-1:0]              engine_active;
  logic [CLUSTERS-1:0][COUNT_W-1:0] request_count;
  logic [CLUSTERS-1:0][COUNT_W-1:0] burst_count;
  logic [CLUSTERS-1:0]              drained;

  assign halted = stopping | errored;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_drain
    assign drained[c] = (request_count[c] == '0) && (burst_count[c] == '0);
    assign idle[c]    = drained[c] && !engine_active[c];
  end

  // ==========================================================================
  // Run engines
  // ==========================================================================

  logic       [CLUSTERS-1:0]                  key_valid;
  logic       [CLUSTERS-1:0]                  key_ready;
  fetch_req_t [CLUSTERS-1:0]                  key_req;
  logic       [CLUSTERS-1:0]                  key_issued_valid;
  logic       [CLUSTERS-1:0][      RUN_W-1:0] key_issued_run;
  logic       [CLUSTERS-1:0]                  port_room;
  logic       [CLUSTERS-1:0]                  ids_scarce;
  logic       [CLUSTERS-1:0]                  slot_rd_en;
  logic       [CLUSTERS-1:0][SECTOR_ID_W-1:0] slot_rd_addr;
  logic       [CLUSTERS-1:0][SLOT_WORD_W-1:0] slot_rd_data;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_engine
    logic [SB_SLOT_W:0] reserve_count;

    bsk_run_engine #(
        .CLUSTER(c),
        .GROUP  (GROUP)
    ) u_engine (
        .clk               (clk),
        .rst_n             (rst_n),
        .lookahead_enable  (settings.lookahead),
        .burst_cap_setting (settings.burst_cap),
        .job_start         (job_start[c]),
        .job_stop          (job_stop[c]),
        .halt              (halted[c]),
        .query_valid       (query_valid[c]),
        .query_h128        (query_h128[c]),
        .visible_max       (visible_max[c]),
        .key_valid         (key_valid[c]),
        .key_ready         (key_ready[c]),
        .key_req           (key_req[c]),
        .key_issued_valid  (key_issued_valid[c]),
        .key_issued_run    (key_issued_run[c]),
        .port_room         (port_room[c]),
        .ids_scarce        (ids_scarce[c]),
        .result_valid      (beat_result[c].valid),
        .result_run        (beat_result[c].run),
        .result_sector     (beat_result[c].run_sector),
        .result_plane      (beat_result[c].plane),
        .result_live       (beat_result[c].live),
        .result_finished   (beat_result[c].finished),
        .slot_free_count   (slot[c].free_count),
        .slot_reserve_valid(slot[c].reserve_valid),
        .slot_reserve_count(reserve_count),
        .slot_alloc_valid  (slot[c].alloc_valid),
        .slot_alloc_ready  (slot[c].alloc_ready),
        .slot_alloc_slot   (slot[c].alloc_slot),
        .slot_release_valid(slot[c].release_valid),
        .slot_release_slot (slot[c].release_slot),
        .open_valid        (tile_ctrl[c].open_valid),
        .open_tile         (tile_ctrl[c].open_tile),
        .retire_valid      (retire[c].valid),
        .retire_ready      (retire[c].ready),
        .retire_tile       (retire[c].tile),
        .retire_slot_valid (retire[c].slot_valid),
        .retire_slot       (retire[c].slot),
        .retire_token_base (retire[c].token_base),
        .retire_last       (retire[c].last),
        .retire_job_last   (retire[c].job_last),
        .beat_slot_rd_en   (slot_rd_en[c]),
        .beat_slot_rd_addr (slot_rd_addr[c]),
        .beat_slot_rd_data (slot_rd_data[c]),
        .active            (engine_active[c])
    );

    assign slot[c].reserve_count = reserve_count;
  end

  // ==========================================================================
  // Client requests
  // ==========================================================================

  fetch_req_t                desc_req;
  fetch_req_t [CLUSTERS-1:0] query_req;
  fetch_req_t [CLUSTERS-1:0] value_req;
  logic       [CLUSTERS-1:0] query_req_valid;
  logic       [CLUSTERS-1:0] value_req_valid;
  logic                      desc_req_ready;
  logic       [CLUSTERS-1:0] query_req_ready;
  logic       [CLUSTERS-1:0] value_req_ready;

  always_comb begin
    desc_req       = '0;
    desc_req.kind  = CL_DESC;
    desc_req.addr  = desc_rd.req_addr;
    desc_req.beats = desc_rd.req_beats;
    desc_req.tag   = desc_rd.req_tag;
    desc_req.last  = 1'b1;
  end

  assign desc_rd.req_ready = desc_req_ready;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_client
    logic [PAGE_OFFSET_W-1:0] value_offset;
    logic [              8:0] value_beats_req;

    // Value sector s of a page starts 768 * s bytes into its second half
    assign value_offset = (query_h128[c] ? PAGE_OFFSET_W'(12288) : PAGE_OFFSET_W'(6144))
                        + (PAGE_OFFSET_W'(vrun[c].req_first_sector) << 9)
                        + (PAGE_OFFSET_W'(vrun[c].req_first_sector) << 8);
    assign value_beats_req = (9'(vrun[c].req_sectors) << 3) + (9'(vrun[c].req_sectors) << 2);

    always_comb begin
      query_req[c]         = '0;
      query_req[c].kind    = CL_QUERY;
      query_req[c].cluster = CLUSTER_W'(c);
      query_req[c].addr    = query_rd[c].req_addr;
      query_req[c].beats   = query_rd[c].req_beats;
      query_req[c].tag     = query_rd[c].req_tag;
      query_req[c].last    = 1'b1;

      value_req[c]         = '0;
      value_req[c].kind    = CL_VALUE;
      value_req[c].cluster = CLUSTER_W'(c);
      value_req[c].addr    = ADDR_W'(value_offset);
      value_req[c].beats   = value_beats_req;
      value_req[c].last    = 1'b1;
      value_req[c].lpage   = vrun[c].req_lpage;
      value_req[c].sector  = vrun[c].req_first_sector;
      value_req[c].stage   = STAGE_W'(vrun[c].req_stage);
      value_req[c].h128    = query_h128[c];
    end

    assign query_req_valid[c]    = query_rd[c].req_valid;
    assign value_req_valid[c]    = vrun[c].req_valid;
    assign query_rd[c].req_ready = query_req_ready[c];
    assign vrun[c].req_ready     = value_req_ready[c];
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================

  logic         [RD_PORTS-1:0]                              split_take;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              split_take_cluster;
  logic         [RD_PORTS-1:0]                              split_final;
  logic         [RD_PORTS-1:0]                              arb_take;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              arb_take_cluster;
  logic         [RD_PORTS-1:0]                              xl_drop_valid;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              xl_drop_cluster;
  logic         [RD_PORTS-1:0]                              xl_fault_valid;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              xl_fault_cluster;
  logic         [CLUSTERS-1:0]                              burst_done;

  logic         [RD_PORTS-1:0]                              port_key_issued_valid;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              port_key_issued_cluster;
  logic         [RD_PORTS-1:0][     RUN_W-1:0]              port_key_issued_run;
  logic         [RD_PORTS-1:0][ID_COUNT_W-1:0]              port_ids_free;
  logic         [RD_PORTS-1:0][   STREAMS-1:0][ROB_IDX_W:0] port_rob_free;
  logic         [RD_PORTS-1:0]                              beat_accepted;

  // Delivered beats per cluster
  logic         [CLUSTERS-1:0]                              key_delivered;
  logic         [CLUSTERS-1:0]                              value_delivered;
  logic         [CLUSTERS-1:0]                              error_event;
  fault_cause_e [CLUSTERS-1:0]                              error_event_cause;
  logic         [CLUSTERS-1:0][    ADDR_W-1:0]              error_event_addr;
  logic         [CLUSTERS-1:0][   LPAGE_W-1:0]              error_event_lpage;

  // Fill and descriptor responses come from port 0, stream 0
  logic         [RD_PORTS-1:0]                              port_fill_ready;
  logic         [RD_PORTS-1:0][   STREAMS-1:0]              stream_desc_valid;
  logic         [RD_PORTS-1:0][   STREAMS-1:0]              stream_fill_valid;
  logic         [  DATA_W-1:0]                              shared_rsp_data;
  logic                                                     shared_rsp_last;
  logic                                                     shared_rsp_err;
  logic         [RD_TAG_W-1:0]                              shared_rsp_tag;

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port

    // ------------------------------------------------------------------------
    // Client arbitration: descriptor, then query, key and value per stream
    // ------------------------------------------------------------------------

    logic       [SOURCES-1:0] source_valid;
    logic       [SOURCES-1:0] source_ready;
    fetch_req_t [SOURCES-1:0] source_req;
    logic                     arb_valid;
    logic                     arb_ready;
    fetch_req_t               arb_req;

    if (p == 0) begin : g_desc
      assign source_valid[0] = desc_rd.req_valid;
      assign source_req[0]   = desc_req;
      assign desc_req_ready  = source_ready[0];
    end else begin : g_no_desc
      assign source_valid[0] = 1'b0;
      assign source_req[0]   = '0;
    end

    for (genvar s = 0; s < STREAMS; s++) begin : g_source
      localparam int unsigned C = s * RD_PORTS + p;
      assign source_valid[1+3*s] = query_req_valid[C];
      assign source_req[1+3*s]   = query_req[C];
      assign query_req_ready[C]  = source_ready[1+3*s];
      assign source_valid[2+3*s] = key_valid[C];
      assign source_req[2+3*s]   = key_req[C];
      assign key_ready[C]        = source_ready[2+3*s];
      assign source_valid[3+3*s] = value_req_valid[C];
      assign source_req[3+3*s]   = value_req[C];
      assign value_req_ready[C]  = source_ready[3+3*s];
    end

    bsk_rd_arbiter #(
        .SOURCES(SOURCES)
    ) u_arbiter (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (source_valid),
        .in_ready (source_ready),
        .in_req   (source_req),
        .out_valid(arb_valid),
        .out_ready(arb_ready),
        .out_req  (arb_req)
    );

    logic                 take_any;
    logic [CLUSTER_W-1:0] take_cluster;

    always_comb begin
      take_any     = 1'b0;
      take_cluster = '0;
      for (int s = 0; s < STREAMS; s++) begin
        if (|(source_valid[3*s+1+:3] & source_ready[3*s+1+:3])) begin
          take_any     = 1'b1;
          take_cluster = CLUSTER_W'(s * RD_PORTS + p);
        end
      end
    end

    assign arb_take[p]         = take_any;
    assign arb_take_cluster[p] = take_cluster;

    // ------------------------------------------------------------------------
    // Burst split
    // ------------------------------------------------------------------------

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

    assign burst_xlate           = (burst_req.kind == CL_KEY) || (burst_req.kind == CL_VALUE);
    assign burst_ready           = burst_xlate ? xl_in_ready : direct_ready;

    // Per-cluster request and burst accounting
    assign split_take[p]         = burst_valid && burst_ready && (burst_req.kind != CL_DESC);
    assign split_take_cluster[p] = burst_req.cluster;
    assign split_final[p]        = burst_req.last;

    // ------------------------------------------------------------------------
    // Translation
    // ------------------------------------------------------------------------

    logic         xlated_valid;
    logic         xlated_ready;
    fetch_req_t   xlated_req;
    burst_xlate_t xlated_xlate;
    logic         epoch_release_valid;
    logic         epoch_release_epoch;

    bsk_burst_xlate #(
        .CLUSTERS(CLUSTERS),
        .ENTRIES (AT_ENTRIES)
    ) u_xlate (
        .clk               (clk),
        .rst_n             (rst_n),
        .job_bt_base       (job_bt_base),
        .job_bt_length     (job_bt_length),
        .job_tenant        (job_tenant),
        .job_kv_base       (job_kv_base),
        .halted            (halted),
        .in_valid          (burst_valid && burst_xlate),
        .in_ready          (xl_in_ready),
        .in_req            (burst_req),
        .xl_req_valid      (xlate[p].req_valid),
        .xl_req_ready      (xlate[p].req_ready),
        .xl_req_cluster    (xlate[p].req_cluster),
        .xl_req_bt_base    (xlate[p].req_bt_base),
        .xl_req_lpage      (xlate[p].req_lpage),
        .xl_req_bt_length  (xlate[p].req_bt_length),
        .xl_req_tenant     (xlate[p].req_tenant),
        .xl_req_tag        (xlate[p].req_tag),
        .xl_rsp_valid      (xlate[p].rsp_valid),
        .xl_rsp_ready      (xlate[p].rsp_ready),
        .xl_rsp_ppn        (xlate[p].rsp_ppn),
        .xl_rsp_fault      (xlate[p].rsp_fault),
        .xl_rsp_cause      (xlate[p].rsp_cause),
        .xl_rsp_epoch      (xlate[p].rsp_epoch),
        .xl_rsp_tag        (xlate[p].rsp_tag),
        .xl_release_valid  (xlate[p].release_valid),
        .xl_release_epoch  (xlate[p].release_epoch),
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
        .drop_valid        (xl_drop_valid[p]),
        .drop_cluster      (xl_drop_cluster[p]),
        .fault_valid       (xl_fault_valid[p]),
        .fault_cluster     (xl_fault_cluster[p])
    );

    // ------------------------------------------------------------------------
    // AR issue
    // ------------------------------------------------------------------------

    fetch_req_t   [  RD_IDS-1:0]                id_req;
    burst_xlate_t [  RD_IDS-1:0]                id_xlate;
    logic         [  RD_IDS-1:0][ STREAM_W-1:0] id_stream;
    logic         [  RD_IDS-1:0][ROB_IDX_W-1:0] id_rob_base;
    logic                                       issue_valid;
    logic         [ RD_ID_W-1:0]                issue_id;
    logic                                       id_free_valid;
    logic         [ RD_ID_W-1:0]                id_free_id;
    logic                                       rob_free_valid;
    logic         [STREAM_W-1:0]                rob_free_stream;
    logic                                       fill_valid;
    logic                                       fill_ready;

    if (p == 0) begin : g_fill
      assign fill_valid = fill_rd.req_valid;
    end else begin : g_no_fill
      assign fill_valid = 1'b0;
    end

    assign port_fill_ready[p] = fill_ready;

    bsk_ar_issue #(
        .RD_PORTS(RD_PORTS),
        .STREAMS (STREAMS)
    ) u_issue (
        .clk               (clk),
        .rst_n             (rst_n),
        .rd_id_limit       (settings.rd_id_limit),
        .fill_valid        (fill_valid),
        .fill_ready        (fill_ready),
        .fill_addr         (fill_rd.req_addr),
        .fill_tag          (fill_rd.req_tag),
        .direct_valid      (burst_valid && !burst_xlate),
        .direct_ready      (direct_ready),
        .direct_req        (burst_req),
        .xlated_valid      (xlated_valid),
        .xlated_ready      (xlated_ready),
        .xlated_req        (xlated_req),
        .xlated_xlate      (xlated_xlate),
        .m_axi_arvalid     (m_axi_arvalid[p]),
        .m_axi_arready     (m_axi_arready[p]),
        .m_axi_arid        (m_axi_arid[p]),
        .m_axi_araddr      (m_axi_araddr[p]),
        .m_axi_arlen       (m_axi_arlen[p]),
        .m_axi_arsize      (m_axi_arsize[p]),
        .m_axi_arburst     (m_axi_arburst[p]),
        .m_axi_arcache     (m_axi_arcache[p]),
        .m_axi_arprot      (m_axi_arprot[p]),
        .id_req            (id_req),
        .id_xlate          (id_xlate),
        .id_stream         (id_stream),
        .id_rob_base       (id_rob_base),
        .issue_valid       (issue_valid),
        .issue_id          (issue_id),
        .id_free_valid     (id_free_valid),
        .id_free_id        (id_free_id),
        .rob_free_valid    (rob_free_valid),
        .rob_free_stream   (rob_free_stream),
        .key_issued_valid  (port_key_issued_valid[p]),
        .key_issued_cluster(port_key_issued_cluster[p]),
        .key_issued_run    (port_key_issued_run[p]),
        .ids_free          (port_ids_free[p]),
        .rob_free          (port_rob_free[p])
    );

    // ------------------------------------------------------------------------
    // Reorder buffer
    // ------------------------------------------------------------------------

    logic       [STREAMS-1:0]                  out_valid;
    logic       [STREAMS-1:0]                  out_ready;
    beat_meta_t [STREAMS-1:0]                  out_meta;
    logic       [STREAMS-1:0][     DATA_W-1:0] out_data;
    logic       [STREAMS-1:0][SLOT_WORD_W-1:0] out_slots;
    logic       [STREAMS-1:0]                  stream_slot_rd_en;
    logic       [STREAMS-1:0][SECTOR_ID_W-1:0] stream_slot_rd_addr;
    logic       [STREAMS-1:0][SLOT_WORD_W-1:0] stream_slot_rd_data;

    bsk_rob #(
        .GROUP   (GROUP),
        .STREAMS (STREAMS),
        .STREAM_W(STREAM_W)
    ) u_rob (
        .clk                (clk),
        .rst_n              (rst_n),
        .m_axi_rvalid       (m_axi_rvalid[p]),
        .m_axi_rready       (m_axi_rready[p]),
        .m_axi_rid          (m_axi_rid[p]),
        .m_axi_rdata        (m_axi_rdata[p]),
        .m_axi_rresp        (m_axi_rresp[p]),
        .id_req             (id_req),
        .id_xlate           (id_xlate),
        .id_stream          (id_stream),
        .id_rob_base        (id_rob_base),
        .issue_valid        (issue_valid),
        .issue_id           (issue_id),
        .id_free_valid      (id_free_valid),
        .id_free_id         (id_free_id),
        .rob_free_valid     (rob_free_valid),
        .rob_free_stream    (rob_free_stream),
        .epoch_release_valid(epoch_release_valid),
        .epoch_release_epoch(epoch_release_epoch),

        .slot_rd_en   (stream_slot_rd_en),
        .slot_rd_addr (stream_slot_rd_addr),
        .slot_rd_data (stream_slot_rd_data),
        .out_valid    (out_valid),
        .out_ready    (out_ready),
        .out_meta     (out_meta),
        .out_data     (out_data),
        .out_slots    (out_slots),
        .beat_accepted(beat_accepted[p])
    );

    // ------------------------------------------------------------------------
    // Routing per stream
    // ------------------------------------------------------------------------

    for (genvar s = 0; s < STREAMS; s++) begin : g_stream
      localparam int unsigned C = s * RD_PORTS + p;

      logic                   desc_valid;
      logic                   fill_rsp;
      logic                   query_rsp;
      logic [     DATA_W-1:0] rsp_data;
      logic                   rsp_last;
      logic                   rsp_err;
      logic [   RD_TAG_W-1:0] rsp_tag;
      logic [SLOT_WORD_W-1:0] key_slots;
      logic [    STAGE_W-1:0] value_stage;

      assign slot_rd_en[C]          = stream_slot_rd_en[s];
      assign slot_rd_addr[C]        = stream_slot_rd_addr[s];
      assign stream_slot_rd_data[s] = slot_rd_data[C];

      bsk_beat_router u_router (
          .in_valid(out_valid[s]),
          .in_ready(out_ready[s]),
          .in_meta (out_meta[s]),
          .in_data (out_data[s]),
          .in_slots(out_slots[s]),
          .drop_all(stopping[C] || job_stop[C]),
          .drop_key(key_drop[C]),

          .desc_valid    (desc_valid),
          .fill_valid    (fill_rsp),
          .query_valid   (query_rsp),
          .rsp_data      (rsp_data),
          .rsp_last      (rsp_last),
          .rsp_err       (rsp_err),
          .rsp_tag       (rsp_tag),
          .key_valid     (key_beat[C].valid),
          .key_ready     (key_beat[C].ready),
          .key_plane     (key_beat[C].plane),
          .key_tile      (key_beat[C].tile),
          .key_token_base(key_beat[C].token_base),
          .key_slots     (key_slots),
          .key_slot_count(key_beat[C].slot_count),
          .key_run       (key_beat[C].run),
          .key_run_sector(key_beat[C].run_sector),
          .key_lookahead (key_beat[C].lookahead),
          .value_valid   (vrun[C].beat_valid),
          .value_stage   (value_stage),
          .value_plane   (vrun[C].beat_plane),
          .value_err     (vrun[C].beat_err),
          .error_valid   (error_event[C]),
          .error_cause   (error_event_cause[C]),
          .error_addr    (error_event_addr[C]),
          .error_lpage   (error_event_lpage[C])
      );

      assign key_beat[C].data = out_data[s];
      assign key_beat[C].slots = key_slots;
      assign vrun[C].beat_data = out_data[s];
      assign vrun[C].beat_stage = value_stage;
      assign query_rd[C].rsp_valid = query_rsp;
      assign query_rd[C].rsp_data = rsp_data;
      assign query_rd[C].rsp_last = rsp_last;
      assign query_rd[C].rsp_err = rsp_err;
      assign query_rd[C].rsp_tag = rsp_tag;
      assign key_delivered[C] = key_beat[C].valid && key_beat[C].ready;
      assign value_delivered[C] = vrun[C].beat_valid;

      // A burst ends when its final beat leaves, delivered or dropped
      assign burst_done[C] = out_valid[s] && out_ready[s] && out_meta[s].burst_end
                          && (out_meta[s].kind != CL_DESC) && (out_meta[s].kind != CL_FILL);

      assign stream_desc_valid[p][s] = desc_valid;
      assign stream_fill_valid[p][s] = fill_rsp;

      if (p == 0 && s == 0) begin : g_shared_rsp
        assign shared_rsp_data = rsp_data;
        assign shared_rsp_last = rsp_last;
        assign shared_rsp_err  = rsp_err;
        assign shared_rsp_tag  = rsp_tag;
      end
    end

    // Lookahead room and read-ID pressure for the clusters of this port
    for (genvar s = 0; s < STREAMS; s++) begin : g_room
      localparam int unsigned C = s * RD_PORTS + p;
      assign port_room[C]  = (port_ids_free[p] != '0)
                          && (port_rob_free[p][s] >= (ROB_IDX_W + 1)'(MAX_BURST_BEATS));
      assign ids_scarce[C] = (port_ids_free[p] < ID_COUNT_W'(SCARCE_IDS));
    end

    // ------------------------------------------------------------------------
    // Key phase counters
    // ------------------------------------------------------------------------

    logic [STREAMS-1:0] stream_job_start;
    logic               key_ar;
    logic               key_beat_bus;

    for (genvar s = 0; s < STREAMS; s++) begin : g_window_start
      assign stream_job_start[s] = job_start[s*RD_PORTS+p];
    end

    assign key_ar = m_axi_arvalid[p] && m_axi_arready[p] && (id_req[m_axi_arid[p]].kind == CL_KEY);
    assign key_beat_bus = beat_accepted[p] && (id_req[m_axi_rid[p]].kind == CL_KEY);

    bsk_key_window #(
        .STREAMS (STREAMS),
        .STREAM_W(STREAM_W)
    ) u_key_window (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear          (perf_clear),
        .job_start      (stream_job_start),
        .key_ar_valid   (key_ar),
        .key_ar_stream  (id_stream[m_axi_arid[p]]),
        .beat_valid     (beat_accepted[p]),
        .key_beat_valid (key_beat_bus),
        .key_beat_stream(id_stream[m_axi_rid[p]]),
        .key_cycles     (perf_key_cycles[p]),
        .key_beats      (perf_key_beats[p])
    );
  end

  assign fill_rd.req_ready = |port_fill_ready;
  assign desc_rd.rsp_valid = |stream_desc_valid;
  assign desc_rd.rsp_data  = shared_rsp_data;
  assign desc_rd.rsp_last  = shared_rsp_last;
  assign desc_rd.rsp_err   = shared_rsp_err;
  assign desc_rd.rsp_tag   = shared_rsp_tag;
  assign fill_rd.rsp_valid = |stream_fill_valid;
  assign fill_rd.rsp_data  = shared_rsp_data;
  assign fill_rd.rsp_last  = shared_rsp_last;
  assign fill_rd.rsp_err   = shared_rsp_err;
  assign fill_rd.rsp_tag   = shared_rsp_tag;

  // Key runs issued go back to their engine
  always_comb begin
    key_issued_valid = '0;
    key_issued_run   = '0;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (port_key_issued_valid[p]) begin
        key_issued_valid[cluster_index(port_key_issued_cluster[p])] = 1'b1;
        key_issued_run[cluster_index(port_key_issued_cluster[p])]   = port_key_issued_run[p];
      end
    end
  end

  // ==========================================================================
  // Request and burst accounting per cluster
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_count <= '0;
      burst_count   <= '0;
    end else begin
      for (int c = 0; c < CLUSTERS; c++) begin
        logic [COUNT_W-1:0] requests;
        logic [COUNT_W-1:0] bursts;
        requests = request_count[c];
        bursts   = burst_count[c];
        for (int p = 0; p < RD_PORTS; p++) begin
          if (arb_take[p] && (arb_take_cluster[p] == CLUSTER_W'(c))) begin
            requests = requests + COUNT_W'(1);
          end
          if (split_take[p] && (split_take_cluster[p] == CLUSTER_W'(c))) begin
            bursts = bursts + COUNT_W'(1);
            if (split_final[p]) begin
              requests = requests - COUNT_W'(1);
            end
          end
          if (xl_drop_valid[p] && (xl_drop_cluster[p] == CLUSTER_W'(c))) begin
            bursts = bursts - COUNT_W'(1);
          end
        end
        if (burst_done[c]) begin
          bursts = bursts - COUNT_W'(1);
        end
        request_count[c] <= requests;
        burst_count[c]   <= bursts;
      end
    end
  end

  // ==========================================================================
  // Stop drain and read errors
  // ==========================================================================

  logic       [CLUSTERS-1:0] error_seen;
  logic       [CLUSTERS-1:0] err_pending;
  logic       [CLUSTERS-1:0] fault_pending;
  fault_rec_t [CLUSTERS-1:0] fault_record;
  logic                      fault_take;
  logic       [  CIDX_W-1:0] fault_pick;
  logic                      fault_any;
  logic       [  CIDX_W-1:0] err_pick;
  logic                      err_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopping      <= '0;
      errored       <= '0;
      key_drop      <= '0;
      error_seen    <= '0;
      err_pending   <= '0;
      fault_pending <= '0;
      fault_record  <= '0;
    end else begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (stopping[c] && drained[c]) begin
          stopping[c] <= 1'b0;
        end
        if (job_start[c]) begin
          errored[c]    <= 1'b0;
          key_drop[c]   <= 1'b0;
          error_seen[c] <= 1'b0;
        end
        for (int p = 0; p < RD_PORTS; p++) begin
          if (xl_fault_valid[p] && (xl_fault_cluster[p] == CLUSTER_W'(c))) begin
            errored[c] <= 1'b1;
          end
        end
        // Key beats behind a read error are dropped before the lanes see them,
        // so a lookahead plane never arrives without the plane below it.
        if (error_event[c]) begin
          key_drop[c] <= 1'b1;
        end
        if (error_event[c] && !error_seen[c]) begin
          errored[c]              <= 1'b1;
          error_seen[c]           <= 1'b1;
          err_pending[c]          <= 1'b1;
          fault_pending[c]        <= 1'b1;
          fault_record[c]         <= '0;
          fault_record[c].tag     <= job_ctx[c].desc.tag;
          fault_record[c].cause   <= error_event_cause[c];
          fault_record[c].qid     <= 4'(job_ctx[c].qid);
          fault_record[c].source  <= FS_FETCH;
          fault_record[c].cluster <= 8'(c);
          fault_record[c].address <= error_event_addr[c];
          fault_record[c].lpage   <= 32'(error_event_lpage[c]);
        end
        if (job_stop[c]) begin
          stopping[c]      <= 1'b1;
          errored[c]       <= 1'b0;
          err_pending[c]   <= 1'b0;
          fault_pending[c] <= 1'b0;
        end
      end
      if (job_err.valid) begin
        err_pending[cluster_index(CLUSTER_W'(err_pick))] <= 1'b0;
      end
      if (fault_take) begin
        fault_pending[cluster_index(CLUSTER_W'(fault_pick))] <= 1'b0;
      end
    end
  end

  // One job error and one fault record at a time
  always_comb begin
    fault_any  = 1'b0;
    fault_pick = '0;
    err_any    = 1'b0;
    err_pick   = '0;
    for (int c = CLUSTERS - 1; c >= 0; c--) begin
      if (fault_pending[c]) begin
        fault_any  = 1'b1;
        fault_pick = CIDX_W'(c);
      end
      if (err_pending[c]) begin
        err_any  = 1'b1;
        err_pick = CIDX_W'(c);
      end
    end
  end

  assign job_err.valid = err_any;
  assign job_err.cluster = CLUSTER_W'(err_pick);
  assign job_err.status = ST_READ_ERROR;

  assign fault_take = fault_any && (!fault.valid || fault.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault.valid <= 1'b0;
      fault.rec   <= '0;
    end else begin
      if (fault.valid && fault.ready) begin
        fault.valid <= 1'b0;
      end
      if (fault_take) begin
        fault.valid <= 1'b1;
        fault.rec   <= fault_record[cluster_index(CLUSTER_W'(fault_pick))];
      end
    end
  end

  // ==========================================================================
  // Job counters and performance events
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_beats   <= '0;
      value_beats <= '0;
    end else begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (job_start[c]) begin
          key_beats[c]   <= '0;
          value_beats[c] <= '0;
        end else begin
          key_beats[c]   <= key_beats[c] + 32'(key_delivered[c]);
          value_beats[c] <= value_beats[c] + 32'(value_delivered[c]);
        end
      end
    end
  end

  assign perf_key_beat   = |key_delivered;
  assign perf_value_beat = |value_delivered;

endmodule
