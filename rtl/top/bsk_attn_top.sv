// ============================================================================
// bsk_attn_top.sv : Bisoke-ATTN top level with flat ports
// ============================================================================

module bsk_attn_top
  import bsk_pkg::*;
#(
  parameter int unsigned BUILD    = BUILD_SMALL,
  parameter int unsigned RD_PORTS = build_rd_ports(BUILD)
) (
  input  logic                             clk,
  input  logic                             rst_n,

  // ==========================================================================
  // AXI4-Lite register slave
  // ==========================================================================
  input  logic                             s_axil_awvalid,
  output logic                             s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]           s_axil_awaddr,
  input  logic [2:0]                       s_axil_awprot,
  input  logic                             s_axil_wvalid,
  output logic                             s_axil_wready,
  input  logic [AXIL_DATA_W-1:0]           s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0]         s_axil_wstrb,
  output logic                             s_axil_bvalid,
  input  logic                             s_axil_bready,
  output logic [1:0]                       s_axil_bresp,
  input  logic                             s_axil_arvalid,
  output logic                             s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]           s_axil_araddr,
  input  logic [2:0]                       s_axil_arprot,
  output logic                             s_axil_rvalid,
  input  logic                             s_axil_rready,
  output logic [AXIL_DATA_W-1:0]           s_axil_rdata,
  output logic [1:0]                       s_axil_rresp,

  // ==========================================================================
  // AXI4 read masters
  // ==========================================================================
  output logic [RD_PORTS-1:0]              m_axi_arvalid,
  input  logic [RD_PORTS-1:0]              m_axi_arready,
  output logic [RD_PORTS-1:0][RD_ID_W-1:0] m_axi_arid,
  output logic [RD_PORTS-1:0][ADDR_W-1:0]  m_axi_araddr,
  output logic [RD_PORTS-1:0][LEN_W-1:0]   m_axi_arlen,
  output logic [RD_PORTS-1:0][2:0]         m_axi_arsize,
  output logic [RD_PORTS-1:0][1:0]         m_axi_arburst,
  output logic [RD_PORTS-1:0][3:0]         m_axi_arcache,
  output logic [RD_PORTS-1:0][2:0]         m_axi_arprot,
  input  logic [RD_PORTS-1:0]              m_axi_rvalid,
  output logic [RD_PORTS-1:0]              m_axi_rready,
  input  logic [RD_PORTS-1:0][RD_ID_W-1:0] m_axi_rid,
  input  logic [RD_PORTS-1:0][DATA_W-1:0]  m_axi_rdata,
  input  logic [RD_PORTS-1:0][1:0]         m_axi_rresp,
  input  logic [RD_PORTS-1:0]              m_axi_rlast,

  // ==========================================================================
  // AXI4 write master
  // ==========================================================================
  output logic                             m_axi_awvalid,
  input  logic                             m_axi_awready,
  output logic [WR_ID_W-1:0]               m_axi_awid,
  output logic [ADDR_W-1:0]                m_axi_awaddr,
  output logic [LEN_W-1:0]                 m_axi_awlen,
  output logic [2:0]                       m_axi_awsize,
  output logic [1:0]                       m_axi_awburst,
  output logic [3:0]                       m_axi_awcache,
  output logic [2:0]                       m_axi_awprot,
  output logic                             m_axi_wvalid,
  input  logic                             m_axi_wready,
  output logic [DATA_W-1:0]                m_axi_wdata,
  output logic [STRB_W-1:0]                m_axi_wstrb,
  output logic                             m_axi_wlast,
  input  logic                             m_axi_bvalid,
  output logic                             m_axi_bready,
  input  logic [WR_ID_W-1:0]               m_axi_bid,
  input  logic [1:0]                       m_axi_bresp,

  // ==========================================================================
  // AXI4-Stream append slave
  // ==========================================================================
  input  logic                             s_axis_tvalid,
  output logic                             s_axis_tready,
  input  logic [DATA_W-1:0]                s_axis_tdata,
  input  logic                             s_axis_tlast,

  output logic                             irq
);

  localparam int unsigned GROUP    = build_group(BUILD);
  localparam int unsigned CLUSTERS = build_clusters(BUILD);

  // Only the two released builds elaborate
  if (build_valid(BUILD) == 0) begin : g_bad_build
    $error("BUILD must be BUILD_SMALL or BUILD_LARGE");
  end
  if (RD_PORTS != build_rd_ports(BUILD)) begin : g_bad_ports
    $error("RD_PORTS is set by BUILD");
  end

  // ==========================================================================
  // Links between units
  // ==========================================================================

  settings_t settings;

  bsk_job_if         job_ctl     [CLUSTERS] ();
  bsk_rd_if          query_rd    [CLUSTERS] ();
  bsk_query_if #(.GROUP(GROUP)) query [CLUSTERS] ();
  bsk_key_beat_if    key_beat    [CLUSTERS] ();
  bsk_beat_result_if beat_result [CLUSTERS] ();
  bsk_slot_if        slot        [CLUSTERS] ();
  bsk_retire_if      retire      [CLUSTERS] ();
  bsk_tile_ctrl_if #(.GROUP(GROUP)) tile_ctrl [CLUSTERS] ();
  bsk_vrun_if        vrun        [CLUSTERS] ();
  bsk_acc_if         acc_rows    [CLUSTERS] ();
  bsk_xlate_if       xlate       [RD_PORTS] ();
  bsk_xlate_if       append_xlate ();

  localparam int unsigned APPEND_ENTRIES = 8;

  bsk_rd_if           desc_rd ();
  bsk_rd_if           fill_rd ();
  logic                                          fill_arrive;
  bsk_append_table_if #(.ENTRIES(APPEND_ENTRIES)) append_table ();
  logic               [RD_PORTS-1:0]             ar_skid_xlated;
  bsk_rec_if          rec ();
  bsk_wb_done_if      wb_done ();

  // Fault sources: scheduler, translator, writeback, append unit
  localparam int unsigned FAULT_SOURCES = 4;
  bsk_fault_if   fault_source [FAULT_SOURCES] ();
  bsk_fault_if   fault ();

  // Job error sources: scheduler, translator
  localparam int unsigned ERROR_SOURCES = 2;
  bsk_job_err_if job_err_source [ERROR_SOURCES] ();
  bsk_job_err_if job_err ();

  logic       [CLUSTERS-1:0]       cluster_idle;
  logic       [CLUSTERS-1:0]       local_idle;
  logic       [CLUSTERS-1:0]       fetch_idle;
  logic       [CLUSTERS-1:0]       xlate_idle;
  logic       [CLUSTERS-1:0]       writeback_idle;
  logic       [CLUSTERS-1:0][31:0] key_beats;
  logic       [CLUSTERS-1:0][31:0] value_beats;
  logic       [CLUSTERS-1:0][31:0] survivors;
  logic       [CLUSTERS-1:0][31:0] weight_underflow;
  logic       [CLUSTERS-1:0]       value_stall;
  job_stats_t                      stats [CLUSTERS];

  logic                      perf_clear;
  logic [RD_PORTS-1:0][31:0] perf_key_cycles;
  logic [RD_PORTS-1:0][31:0] perf_key_beats;
  logic [RD_PORTS-1:0][IDLE_CAUSES-1:0][31:0] perf_key_idle;
  logic [   CLUSTER_W:0]    perf_key_beat;
  logic [   CLUSTER_W:0]    perf_value_beat;
  logic [            6:0]    perf_discard_beats;
  logic [CLUSTERS-1:0]       perf_read_beats;
  logic [CLUSTERS-1:0]       perf_stopping;
  logic                      perf_xlate_lookup;
  logic                      perf_xlate_miss;

  logic [1:0][15:0]    epoch_count;
  logic                epoch;
  logic                inv_start;
  logic                inv_all;
  logic [ADDR_W-1:0]   inv_base;
  logic [31:0]         inv_count;
  logic                inv_busy;
  logic                inv_done;
  logic [3:0]          fence;
  logic [31:0]         append_count;

  // Append writes use the last write ID and the writeback the others
  localparam logic [WR_ID_W-1:0] APPEND_WR_ID = WR_ID_W'(WR_IDS - 1);

  logic                wb_awvalid;
  logic                wb_awready;
  logic [WR_ID_W-1:0]  wb_awid;
  logic [ADDR_W-1:0]   wb_awaddr;
  logic [LEN_W-1:0]    wb_awlen;
  logic [2:0]          wb_awsize;
  logic [1:0]          wb_awburst;
  logic [3:0]          wb_awcache;
  logic [2:0]          wb_awprot;
  logic                wb_wvalid;
  logic                wb_wready;
  logic [DATA_W-1:0]   wb_wdata;
  logic [STRB_W-1:0]   wb_wstrb;
  logic                wb_wlast;
  logic                wb_bvalid;
  logic                wb_bready;

  logic                ap_awvalid;
  logic                ap_awready;
  logic [WR_ID_W-1:0]  ap_awid;
  logic [ADDR_W-1:0]   ap_awaddr;
  logic [LEN_W-1:0]    ap_awlen;
  logic [2:0]          ap_awsize;
  logic [1:0]          ap_awburst;
  logic [3:0]          ap_awcache;
  logic [2:0]          ap_awprot;
  logic                ap_wvalid;
  logic                ap_wready;
  logic [DATA_W-1:0]   ap_wdata;
  logic [STRB_W-1:0]   ap_wstrb;
  logic                ap_wlast;
  logic                ap_bvalid;
  logic                ap_bready;

  // ==========================================================================
  // Command processor
  // ==========================================================================

  bsk_cmd_proc #(
    .CLUSTERS(CLUSTERS),
    .RD_PORTS(RD_PORTS),
    .BUILD   (BUILD)
  ) u_cmd_proc (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awprot     (s_axil_awprot),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arprot     (s_axil_arprot),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .irq               (irq),
    .settings          (settings),
    .desc_rd           (desc_rd),
    .job               (job_ctl),
    .cluster_idle      (cluster_idle),
    .stats             (stats),
    .job_err           (job_err),
    .fault             (fault),
    .rec               (rec),
    .wb_done           (wb_done),
    .append_count      (append_count),
    .perf_clear        (perf_clear),
    .perf_key_cycles   (perf_key_cycles),
    .perf_key_beats    (perf_key_beats),
    .perf_key_idle     (perf_key_idle),
    .perf_key_beat     (perf_key_beat),
    .perf_value_beat   (perf_value_beat),
    .perf_discard_beats(perf_discard_beats),
    .perf_read_beats   (perf_read_beats),
    .perf_stopping     (perf_stopping),
    .perf_xlate_lookup (perf_xlate_lookup),
    .perf_xlate_miss   (perf_xlate_miss),
    .perf_value_stall  (|value_stall),
    .perf_underflow_add(32'd0),
    .inv_start         (inv_start),
    .inv_all           (inv_all),
    .inv_base          (inv_base),
    .inv_count         (inv_count),
    .inv_busy          (inv_busy),
    .inv_done          (inv_done),
    .fence             (fence)
  );

  bsk_fault_merge #(
    .SOURCES(FAULT_SOURCES)
  ) u_fault_merge (
    .clk  (clk),
    .rst_n(rst_n),
    .in   (fault_source),
    .out  (fault)
  );

  bsk_job_err_merge #(
    .SOURCES (ERROR_SOURCES),
    .CLUSTERS(CLUSTERS)
  ) u_job_err_merge (
    .clk  (clk),
    .rst_n(rst_n),
    .in   (job_err_source),
    .out  (job_err)
  );

  // ==========================================================================
  // Shared fetch, translation and writeback
  // ==========================================================================

  bsk_fetch_sched #(
    .CLUSTERS(CLUSTERS),
    .RD_PORTS(RD_PORTS),
    .GROUP   (GROUP)
  ) u_fetch_sched (
    .clk            (clk),
    .rst_n          (rst_n),
    .settings       (settings),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rdata    (m_axi_rdata),
    .m_axi_rresp    (m_axi_rresp),
    .m_axi_rlast    (m_axi_rlast),
    .desc_rd        (desc_rd),
    .fill_rd        (fill_rd),
    .fill_arrive    (fill_arrive),
    .query_rd       (query_rd),
    .job            (job_ctl),
    .query          (query),
    .key_beat       (key_beat),
    .beat_result    (beat_result),
    .slot           (slot),
    .retire         (retire),
    .tile_ctrl      (tile_ctrl),
    .vrun           (vrun),
    .xlate          (xlate),
    .append_table   (append_table),
    .ar_skid_xlated (ar_skid_xlated),
    .job_err        (job_err_source[0]),
    .fault          (fault_source[0]),
    .idle           (fetch_idle),
    .key_beats      (key_beats),
    .value_beats    (value_beats),
    .xlate_epoch    (epoch),
    .perf_clear     (perf_clear),
    .perf_key_cycles(perf_key_cycles),
    .perf_key_beats (perf_key_beats),
    .perf_key_idle  (perf_key_idle),
    .perf_key_beat  (perf_key_beat),
    .perf_value_beat(perf_value_beat),
    .perf_discard_beats(perf_discard_beats),
    .perf_read_beats   (perf_read_beats),
    .perf_stopping     (perf_stopping)
  );

  bsk_bt_xlate #(
    .CLUSTERS(CLUSTERS),
    .RD_PORTS(RD_PORTS)
  ) u_bt_xlate (
    .clk        (clk),
    .rst_n      (rst_n),
    .settings   (settings),
    .xlate      (xlate),
    .append_xlate(append_xlate),
    .fill_rd    (fill_rd),
    .fill_arrive(fill_arrive),
    .job        (job_ctl),
    .fault      (fault_source[1]),
    .job_err    (job_err_source[1]),
    .inv_start  (inv_start),
    .inv_all    (inv_all),
    .inv_base   (inv_base),
    .inv_count  (inv_count),
    .inv_busy   (inv_busy),
    .inv_done   (inv_done),
    .idle       (xlate_idle),
    .epoch_count(epoch_count),
    .epoch      (epoch),
    .perf_lookup(perf_xlate_lookup),
    .perf_miss  (perf_xlate_miss)
  );

  bsk_writeback #(
    .CLUSTERS (CLUSTERS),
    .WRITE_IDS(WR_IDS - 1)
  ) u_writeback (
    .clk          (clk),
    .rst_n        (rst_n),
    .job          (job_ctl),
    .acc          (acc_rows),
    .rec          (rec),
    .wb_done      (wb_done),
    .fault        (fault_source[2]),
    .m_axi_awvalid(wb_awvalid),
    .m_axi_awready(wb_awready),
    .m_axi_awid   (wb_awid),
    .m_axi_awaddr (wb_awaddr),
    .m_axi_awlen  (wb_awlen),
    .m_axi_awsize (wb_awsize),
    .m_axi_awburst(wb_awburst),
    .m_axi_awcache(wb_awcache),
    .m_axi_awprot (wb_awprot),
    .m_axi_wvalid (wb_wvalid),
    .m_axi_wready (wb_wready),
    .m_axi_wdata  (wb_wdata),
    .m_axi_wstrb  (wb_wstrb),
    .m_axi_wlast  (wb_wlast),
    .m_axi_bvalid (wb_bvalid),
    .m_axi_bready (wb_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .idle         (writeback_idle)
  );

  // ==========================================================================
  // Append unit and write arbiter
  // ==========================================================================

  bsk_kv_append #(
    .ENTRIES   (APPEND_ENTRIES),
    .WRITE_ID  (APPEND_WR_ID),
    .READ_PORTS(RD_PORTS)
  ) u_kv_append (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tlast (s_axis_tlast),
    .m_axi_awvalid(ap_awvalid),
    .m_axi_awready(ap_awready),
    .m_axi_awid   (ap_awid),
    .m_axi_awaddr (ap_awaddr),
    .m_axi_awlen  (ap_awlen),
    .m_axi_awsize (ap_awsize),
    .m_axi_awburst(ap_awburst),
    .m_axi_awcache(ap_awcache),
    .m_axi_awprot (ap_awprot),
    .m_axi_wvalid (ap_wvalid),
    .m_axi_wready (ap_wready),
    .m_axi_wdata  (ap_wdata),
    .m_axi_wstrb  (ap_wstrb),
    .m_axi_wlast  (ap_wlast),
    .m_axi_bvalid (ap_bvalid),
    .m_axi_bready (ap_bready),
    .m_axi_bresp  (m_axi_bresp),
    .xlate        (append_xlate),
    .table_out    (append_table),
    .read_waiting (ar_skid_xlated),
    .fault        (fault_source[3]),
    .append_count (append_count)
  );

  bsk_wr_arb #(
    .APPEND_ID(APPEND_WR_ID)
  ) u_wr_arb (
    .clk          (clk),
    .rst_n        (rst_n),
    .wb_awvalid   (wb_awvalid),
    .wb_awready   (wb_awready),
    .wb_awid      (wb_awid),
    .wb_awaddr    (wb_awaddr),
    .wb_awlen     (wb_awlen),
    .wb_awsize    (wb_awsize),
    .wb_awburst   (wb_awburst),
    .wb_awcache   (wb_awcache),
    .wb_awprot    (wb_awprot),
    .wb_wvalid    (wb_wvalid),
    .wb_wready    (wb_wready),
    .wb_wdata     (wb_wdata),
    .wb_wstrb     (wb_wstrb),
    .wb_wlast     (wb_wlast),
    .wb_bvalid    (wb_bvalid),
    .wb_bready    (wb_bready),
    .ap_awvalid   (ap_awvalid),
    .ap_awready   (ap_awready),
    .ap_awid      (ap_awid),
    .ap_awaddr    (ap_awaddr),
    .ap_awlen     (ap_awlen),
    .ap_awsize    (ap_awsize),
    .ap_awburst   (ap_awburst),
    .ap_awcache   (ap_awcache),
    .ap_awprot    (ap_awprot),
    .ap_wvalid    (ap_wvalid),
    .ap_wready    (ap_wready),
    .ap_wdata     (ap_wdata),
    .ap_wstrb     (ap_wstrb),
    .ap_wlast     (ap_wlast),
    .ap_bvalid    (ap_bvalid),
    .ap_bready    (ap_bready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid)
  );

  // ==========================================================================
  // Clusters
  // ==========================================================================

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    bsk_cluster #(
      .CLUSTER(c),
      .GROUP  (GROUP),
      .JOB_REG(CLUSTERS > 1)
    ) u_cluster (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job_ctl[c]),
      .query_rd        (query_rd[c]),
      .query           (query[c]),
      .key_beat        (key_beat[c]),
      .beat_result     (beat_result[c]),
      .slot            (slot[c]),
      .retire          (retire[c]),
      .tile_ctrl       (tile_ctrl[c]),
      .vrun            (vrun[c]),
      .acc             (acc_rows[c]),
      .survivors       (survivors[c]),
      .weight_underflow(weight_underflow[c]),
      .value_stall     (value_stall[c]),
      .idle            (local_idle[c])
    );

    assign cluster_idle[c] = local_idle[c] && fetch_idle[c] && xlate_idle[c]
        && writeback_idle[c];

    assign stats[c] = '{
      survivors:        survivors[c],
      key_beats:        key_beats[c],
      value_beats:      value_beats[c],
      weight_underflow: weight_underflow[c]
    };
  end

endmodule
