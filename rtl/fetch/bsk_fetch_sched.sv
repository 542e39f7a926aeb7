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
    output logic     fill_arrive,
    bsk_rd_if.server query_rd[CLUSTERS],

    // Per-cluster units
    bsk_job_if.unit          job        [CLUSTERS],
    bsk_query_if.sched       query      [CLUSTERS],
    bsk_key_beat_if.sched    key_beat   [CLUSTERS],
    bsk_beat_result_if.sched beat_result[CLUSTERS],
    bsk_slot_if.sched        slot       [CLUSTERS],
    bsk_retire_if.sched      retire     [CLUSTERS],
    bsk_tile_ctrl_if.sched   tile_ctrl  [CLUSTERS],
    bsk_vrun_if.sched        vrun       [CLUSTERS],

    // Shared units
    bsk_xlate_if.sched        xlate       [RD_PORTS],
    bsk_append_table_if.sched append_table,
    output logic [RD_PORTS-1:0] ar_skid_xlated,
    bsk_job_err_if.src        job_err,
    bsk_fault_if.src          fault,

    output logic [CLUSTERS-1:0]                        idle,
    output logic [CLUSTERS-1:0][           31:0]       key_beats,
    output logic [CLUSTERS-1:0][           31:0]       value_beats,
    input  logic                                       xlate_epoch,
    input  logic                                       perf_clear,
    output logic [RD_PORTS-1:0][           31:0]       perf_key_cycles,
    output logic [RD_PORTS-1:0][           31:0]       perf_key_beats,
    output logic [RD_PORTS-1:0][IDLE_CAUSES-1:0][31:0] perf_key_idle,
    output logic [ CLUSTER_W:0]                        perf_key_beat,
    output logic [ CLUSTER_W:0]                        perf_value_beat,
    output logic [         6:0]                        perf_discard_beats,
    output logic [CLUSTERS-1:0]                        perf_read_beats,
    output logic [CLUSTERS-1:0]                        perf_stopping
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
  // Settings
  // ==========================================================================

  // The active set changes only at a commit, while no job runs, and a job's
  // first key burst comes many cycles after its start. The settings are
  // taken from a register, so no path runs from the port through read-ID
  // accounting into run selection.
  logic [6:0] rd_id_limit;
  logic [4:0] burst_cap;
  logic       lookahead;

  always_ff @(posedge clk) begin
    rd_id_limit <= settings.rd_id_limit;
    burst_cap   <= settings.burst_cap;
    lookahead   <= settings.lookahead;
  end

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

  // The job fields are taken from a register, so no path runs from the job
  // port through translation to a ready output. They lag the port by one
  // cycle, and nothing reads them before the first burst of a job, which
  // comes many cycles after its start.
  for (genvar c = 0; c < CLUSTERS; c++) begin : g_job
    job_t job_q;

    always_ff @(posedge clk) begin
      job_q <= job[c].job;
    end

    assign job_start[c]     = job[c].start;
    assign job_stop[c]      = job[c].stop;
    assign job_ctx[c]       = job_q;
    assign query_valid[c]   = query[c].valid;
    assign query_h128[c]    = query[c].h128;
    assign visible_max[c]   = query[c].visible_max;
    assign job_bt_base[c]   = job_q.desc.bt_base;
    assign job_bt_length[c] = job_q.desc.bt_length;
    assign job_tenant[c]    = job_q.desc.tenant;
    assign job_kv_base[c]   = job_q.desc.kv_base;
  end

  // ==========================================================================
  // Cluster state: stop drain and job errors
  // ==========================================================================

  logic [CLUSTERS-1:0] stopping;
  logic [CLUSTERS-1:0] errored;
  logic [CLUSTERS-1:0] key_drop;
  logic [CLUSTERS-1:0] halted;
  logic [CLUSTERS-1:0] engine_active;
  logic [CLUSTERS-1:0] drained;
  logic [CLUSTERS-1:0] fault_room;
  logic [CLUSTERS-1:0] faults_sent;

  assign halted = stopping | errored;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_drain
    assign idle[c] = drained[c] && !engine_active[c] && faults_sent[c];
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
  logic       [CLUSTERS-1:0]                  ids_idle;
  logic       [CLUSTERS-1:0]                  discard_valid;
  logic       [CLUSTERS-1:0][            4:0] discard_count;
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
        .lookahead_enable  (lookahead),
        .burst_cap_setting (burst_cap),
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
        .ids_idle          (ids_idle[c]),
        .result_valid      (beat_result[c].valid),
        .result_run        (beat_result[c].run),
        .result_sector     (beat_result[c].run_sector),
        .result_plane      (beat_result[c].plane),
        .result_live       (beat_result[c].live),
        .result_finished   (beat_result[c].finished),
        .result_sure       (beat_result[c].sure),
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
        .discard_valid     (discard_valid[c]),
        .discard_count     (discard_count[c]),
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

  bsk_client_req #(
      .CLUSTERS(CLUSTERS)
  ) u_client_req (
      .desc_rd        (desc_rd),
      .query_rd       (query_rd),
      .vrun           (vrun),
      .query_h128     (query_h128),
      .desc_req       (desc_req),
      .desc_req_ready (desc_req_ready),
      .query_req      (query_req),
      .query_req_valid(query_req_valid),
      .query_req_ready(query_req_ready),
      .value_req      (value_req),
      .value_req_valid(value_req_valid),
      .value_req_ready(value_req_ready)
  );

  // ==========================================================================
  // Read ports
  // ==========================================================================

  logic         [RD_PORTS-1:0]                              split_take;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              split_take_cluster;
  logic         [RD_PORTS-1:0]                              split_final;
  logic         [RD_PORTS-1:0][   STREAMS-1:0][        1:0] port_request_take;
  logic         [CLUSTERS-1:0][           1:0]              request_take;
  logic         [RD_PORTS-1:0]                              xl_drop_valid;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              xl_drop_cluster;
  logic         [RD_PORTS-1:0]                              xl_fault_valid;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              xl_fault_cluster;
  logic         [CLUSTERS-1:0]                              burst_done;

  logic         [RD_PORTS-1:0]                              port_key_issued_valid;
  logic         [RD_PORTS-1:0]                              job_beat_valid;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              job_beat_cluster;
  logic         [RD_PORTS-1:0]                              arrive_fault_valid;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              arrive_fault_cluster;
  logic         [RD_PORTS-1:0][ CLUSTER_W-1:0]              port_key_issued_cluster;
  logic         [RD_PORTS-1:0][     RUN_W-1:0]              port_key_issued_run;
  logic         [RD_PORTS-1:0][ID_COUNT_W-1:0]              port_ids_free;
  logic         [RD_PORTS-1:0][   STREAMS-1:0][ROB_IDX_W:0] port_rob_free;

  // Delivered beats per cluster
  logic         [CLUSTERS-1:0]                              key_delivered;
  logic         [CLUSTERS-1:0]                              value_delivered;
  logic         [CLUSTERS-1:0]                              error_beat;
  logic         [CLUSTERS-1:0]                              error_event;
  fault_cause_e [CLUSTERS-1:0]                              error_event_cause;
  logic         [CLUSTERS-1:0][    ADDR_W-1:0]              error_event_addr;
  logic         [CLUSTERS-1:0][   LPAGE_W-1:0]              error_event_lpage;

  // Fill and descriptor responses come from port 0, stream 0
  // verilator lint_off UNUSEDSIGNAL
  // Only port 0 carries fills.
  logic         [RD_PORTS-1:0]                              port_fill_ready;
  logic         [RD_PORTS-1:0]                              port_fill_arrive;
  // verilator lint_on UNUSEDSIGNAL
  logic         [RD_PORTS-1:0][   STREAMS-1:0]              stream_desc_valid;
  logic         [RD_PORTS-1:0][   STREAMS-1:0]              stream_fill_valid;
  logic         [  DATA_W-1:0]                              shared_rsp_data;
  logic                                                     shared_rsp_last;
  logic                                                     shared_rsp_err;
  logic         [RD_TAG_W-1:0]                              shared_rsp_tag;

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port
    logic       [SOURCES-1:0]                  source_valid;
    // verilator lint_off UNUSEDSIGNAL
    // Ports other than port 0 leave the descriptor source idle.
    logic       [SOURCES-1:0]                  source_ready;
    // verilator lint_on UNUSEDSIGNAL
    fetch_req_t [SOURCES-1:0]                  source_req;
    logic                                      fill_valid;
    logic       [STREAMS-1:0]                  stream_job_start;
    logic       [STREAMS-1:0]                  kept_clear;
    logic       [STREAMS-1:0]                  out_valid;
    logic       [STREAMS-1:0]                  out_ready;
    beat_meta_t [STREAMS-1:0]                  out_meta;
    logic       [STREAMS-1:0][     DATA_W-1:0] out_data;
    logic       [STREAMS-1:0][SLOT_WORD_W-1:0] out_slots;
    logic       [STREAMS-1:0]                  stream_slot_rd_en;
    logic       [STREAMS-1:0][SECTOR_ID_W-1:0] stream_slot_rd_addr;
    logic       [STREAMS-1:0][SLOT_WORD_W-1:0] stream_slot_rd_data;

    // ------------------------------------------------------------------------
    // Client sources
    // ------------------------------------------------------------------------

    if (p == 0) begin : g_desc
      assign source_valid[0] = desc_rd.req_valid;
      assign source_req[0]   = desc_req;
      assign desc_req_ready  = source_ready[0];
      assign fill_valid      = fill_rd.req_valid;
    end else begin : g_no_desc
      assign source_valid[0] = 1'b0;
      assign source_req[0]   = '0;
      assign fill_valid      = 1'b0;
    end

    for (genvar s = 0; s < STREAMS; s++) begin : g_source
      localparam int unsigned C = s * RD_PORTS + p;
      assign request_take[C]     = port_request_take[p][s];
      assign source_valid[1+3*s] = query_req_valid[C];
      assign source_req[1+3*s]   = query_req[C];
      assign query_req_ready[C]  = source_ready[1+3*s];
      assign source_valid[2+3*s] = key_valid[C];
      assign source_req[2+3*s]   = key_req[C];
      assign key_ready[C]        = source_ready[2+3*s];
      assign source_valid[3+3*s] = value_req_valid[C];
      assign source_req[3+3*s]   = value_req[C];
      assign value_req_ready[C]  = source_ready[3+3*s];
      assign stream_job_start[s] = job_start[C];
      assign kept_clear[s]       = job_start[C] || halted[C] || idle[C];
    end

    bsk_read_port #(
        .PORT      (p),
        .CLUSTERS  (CLUSTERS),
        .RD_PORTS  (RD_PORTS),
        .GROUP     (GROUP),
        .AT_ENTRIES(AT_ENTRIES),
        .STREAMS   (STREAMS),
        .STREAM_W  (STREAM_W),
        .SOURCES   (SOURCES)
    ) u_port (
        .clk               (clk),
        .rst_n             (rst_n),
        .rd_id_limit       (rd_id_limit),
        .perf_clear        (perf_clear),
        .source_valid      (source_valid),
        .source_ready      (source_ready),
        .source_req        (source_req),
        .fill_valid        (fill_valid),
        .fill_ready        (port_fill_ready[p]),
        .fill_addr         (fill_rd.req_addr),
        .fill_tag          (fill_rd.req_tag),
        .fill_arrive       (port_fill_arrive[p]),
        .job_bt_base       (job_bt_base),
        .job_bt_length     (job_bt_length),
        .job_tenant        (job_tenant),
        .job_kv_base       (job_kv_base),
        .halted            (halted),
        .stopped           (stopping),
        .stream_job_start  (stream_job_start),
        .epoch_now         (xlate_epoch),
        .kept_clear        (kept_clear),
        .xlate             (xlate[p]),
        .append_table      (append_table),
        .ar_skid_xlated    (ar_skid_xlated[p]),
        .m_axi_arvalid     (m_axi_arvalid[p]),
        .m_axi_arready     (m_axi_arready[p]),
        .m_axi_arid        (m_axi_arid[p]),
        .m_axi_araddr      (m_axi_araddr[p]),
        .m_axi_arlen       (m_axi_arlen[p]),
        .m_axi_arsize      (m_axi_arsize[p]),
        .m_axi_arburst     (m_axi_arburst[p]),
        .m_axi_arcache     (m_axi_arcache[p]),
        .m_axi_arprot      (m_axi_arprot[p]),
        .m_axi_rvalid      (m_axi_rvalid[p]),
        .m_axi_rready      (m_axi_rready[p]),
        .m_axi_rid         (m_axi_rid[p]),
        .m_axi_rdata       (m_axi_rdata[p]),
        .m_axi_rresp       (m_axi_rresp[p]),
        .request_take      (port_request_take[p]),
        .split_take        (split_take[p]),
        .split_take_cluster(split_take_cluster[p]),
        .split_final       (split_final[p]),
        .xl_drop_valid     (xl_drop_valid[p]),
        .xl_drop_cluster   (xl_drop_cluster[p]),
        .xl_fault_valid    (xl_fault_valid[p]),
        .xl_fault_cluster  (xl_fault_cluster[p]),
        .key_issued_valid  (port_key_issued_valid[p]),
        .key_issued_cluster(port_key_issued_cluster[p]),
        .key_issued_run    (port_key_issued_run[p]),
        .ids_free          (port_ids_free[p]),
        .rob_free          (port_rob_free[p]),
        .out_valid         (out_valid),
        .out_ready         (out_ready),
        .out_meta          (out_meta),
        .out_data          (out_data),
        .out_slots         (out_slots),
        .slot_rd_en        (stream_slot_rd_en),
        .slot_rd_addr      (stream_slot_rd_addr),
        .slot_rd_data      (stream_slot_rd_data),
        .perf_key_cycles   (perf_key_cycles[p]),
        .perf_key_beats    (perf_key_beats[p]),
        .perf_key_idle     (perf_key_idle[p]),
        .job_beat_valid    (job_beat_valid[p]),
        .job_beat_cluster  (job_beat_cluster[p]),
        .fault_valid       (arrive_fault_valid[p]),
        .fault_cluster     (arrive_fault_cluster[p])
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
      logic [            2:0] key_slot_count;
      logic                   router_key_valid;
      logic                   router_key_ready;
      logic [    STAGE_W-1:0] value_stage;

      assign slot_rd_en[C]          = stream_slot_rd_en[s];
      assign slot_rd_addr[C]        = stream_slot_rd_addr[s];
      assign stream_slot_rd_data[s] = slot_rd_data[C];

      bsk_beat_router u_router (
          .in_valid   (out_valid[s]),
          .in_ready   (out_ready[s]),
          .in_meta    (out_meta[s]),
          .in_data    (out_data[s]),
          .in_slots   (out_slots[s]),
          .drop_all   (stopping[C] || job_stop[C]),
          .drop_key   (key_drop[C]),
          .error_ready(fault_room[C]),

          .desc_valid    (desc_valid),
          .fill_valid    (fill_rsp),
          .query_valid   (query_rsp),
          .rsp_data      (rsp_data),
          .rsp_last      (rsp_last),
          .rsp_err       (rsp_err),
          .rsp_tag       (rsp_tag),
          .key_valid     (router_key_valid),
          .key_ready     (router_key_ready),
          .key_plane     (key_beat[C].plane),
          .key_tile      (key_beat[C].tile),
          .key_token_base(key_beat[C].token_base),
          .key_slots     (key_slots),
          .key_slot_count(key_slot_count),
          .key_run       (key_beat[C].run),
          .key_run_sector(key_beat[C].run_sector),
          .key_lookahead (key_beat[C].lookahead),
          .value_valid   (vrun[C].beat_valid),
          .value_stage   (value_stage),
          .value_plane   (vrun[C].beat_plane),
          .value_err     (vrun[C].beat_err),
          .error_beat    (error_beat[C]),
          .error_valid   (error_event[C]),
          .error_cause   (error_event_cause[C]),
          .error_addr    (error_event_addr[C]),
          .error_lpage   (error_event_lpage[C])
      );

      assign key_beat[C].data = out_data[s];
      bsk_slot_gate u_gate (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (job_stop[C]),
          .in_valid     (router_key_valid),
          .in_ready     (router_key_ready),
          .in_slots     (key_slots),
          .in_slot_count(key_slot_count),
          .out_valid    (key_beat[C].valid),
          .out_ready    (key_beat[C].ready),
          .result_valid (beat_result[C].valid)
      );

      assign key_beat[C].slots = key_slots;
      assign key_beat[C].slot_count = key_slot_count;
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
      assign ids_idle[C]   = (port_ids_free[p] > ID_COUNT_W'(RD_IDS - SURE_FIRST_IDS));
    end
  end

  // Only port 0 takes fills. The fill queues of the other ports are empty and
  // always ready, so their readies must not take a fill for port 0.
  assign fill_rd.req_ready = port_fill_ready[0];
  assign fill_arrive       = port_fill_arrive[0];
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
  // Drain, read errors and job counters
  // ==========================================================================

  bsk_fetch_status #(
      .CLUSTERS(CLUSTERS),
      .RD_PORTS(RD_PORTS),
      .COUNT_W (COUNT_W),
      .CIDX_W  (CIDX_W)
  ) u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start),
      .job_stop          (job_stop),
      .job_ctx           (job_ctx),
      .request_take      (request_take),
      .split_take        (split_take),
      .split_take_cluster(split_take_cluster),
      .split_final       (split_final),
      .xl_drop_valid     (xl_drop_valid),
      .xl_drop_cluster   (xl_drop_cluster),
      .xl_fault_valid    (xl_fault_valid),
      .xl_fault_cluster  (xl_fault_cluster),
      .burst_done        (burst_done),
      .arrive_valid      (arrive_fault_valid),
      .arrive_cluster    (arrive_fault_cluster),
      .error_beat        (error_beat),
      .error_event       (error_event),
      .error_event_cause (error_event_cause),
      .error_event_addr  (error_event_addr),
      .error_event_lpage (error_event_lpage),
      .key_delivered     (key_delivered),
      .value_delivered   (value_delivered),
      .stopping          (stopping),
      .errored           (errored),
      .key_drop          (key_drop),
      .drained           (drained),
      .fault_room        (fault_room),
      .faults_sent       (faults_sent),
      .job_err           (job_err),
      .fault             (fault),
      .key_beats         (key_beats),
      .value_beats       (value_beats),
      .discard_valid     (discard_valid),
      .discard_count     (discard_count),
      .job_beat_valid    (job_beat_valid),
      .job_beat_cluster  (job_beat_cluster),
      .perf_key_beat     (perf_key_beat),
      .perf_value_beat   (perf_value_beat),
      .perf_discard_beats(perf_discard_beats),
      .perf_read_beats   (perf_read_beats),
      .perf_stopping     (perf_stopping)
  );

endmodule
