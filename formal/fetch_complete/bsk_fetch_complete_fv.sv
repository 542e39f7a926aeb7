// ============================================================================
// bsk_fetch_complete_fv.sv : every read beat returns once, to its client
// ============================================================================

// Assert one invariant, or collect it for its group
`define BSK_INVARIANT(CHECKED, OK, EXPR) \
  if (CHECKED) begin \
    assert (EXPR); \
  end else begin \
    OK = OK && (EXPR); \
  end

module bsk_fetch_complete_fv
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
  parameter int unsigned STREAMS       = 2,
  parameter int unsigned READ_IDS      = RD_IDS,
  parameter int unsigned REORDER_BEATS = ROB_BEATS,
  parameter bit          INVARIANTS    = 1'b1,
  parameter int unsigned GROUP         = 0,
  parameter int          ENTRY         = -1,
  parameter int unsigned READ_ID_W     = $clog2(READ_IDS),
  parameter int unsigned BEAT_DATA_W   = DATA_W,
  parameter int unsigned BURST_BEATS   = MAX_BURST_BEATS
) (
  input  logic                         clk,
  input  logic                         rst_n,

  // Watched beat, taken while rst_n is low
  input  logic [RD_TAG_W-1:0]          watch_tag_in,
  input  logic [3:0]                   watch_beat_in,

  // Requests of the three issue sources
  input  logic                         fill_go,
  input  logic [ADDR_W-1:0]            fill_addr_in,
  input  logic                         direct_go,
  input  fetch_req_t                   direct_in,
  input  logic                         xlated_go,
  input  fetch_req_t                   xlated_in,
  input  burst_xlate_t                 xlated_xlate_in,
  input  logic [6:0]                   id_limit_in,

  // Memory
  input  logic                         arready_in,
  input  logic                         rvalid_in,
  input  logic [READ_ID_W-1:0]         rid_in,
  input  logic [BEAT_DATA_W-1:0]       rdata_in,
  input  logic [1:0]                   rresp_in,

  // Clients and cluster state per stream
  input  logic [STREAMS-1:0]           key_ready_in,
  input  logic [STREAMS-1:0]           drop_all_in,
  input  logic [STREAMS-1:0]           drop_key_in,
  input  logic [STREAMS-1:0]           stop_in,

  output logic                         watch_done
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RD_PORTS      = (STREAMS > 1) ? 2 : 1;
  localparam int unsigned STREAM_W      = $clog2(STREAMS > 1 ? STREAMS : 2);
  localparam int unsigned REORDER_IDX_W = $clog2(REORDER_BEATS);
  localparam int unsigned STREAM_BEATS  = REORDER_BEATS / STREAMS;
  localparam int unsigned STREAM_IDX_W  = $clog2(STREAM_BEATS);
  localparam int unsigned COUNT_W       = STREAM_IDX_W + 3;
  localparam int unsigned TAG_SEQ_W     = RD_TAG_W - 2;
  localparam int unsigned BEAT_CNT_W    = 5;
  localparam int unsigned STALL_MAX     = 2;
  localparam int unsigned STUCK_MAX     = 12;

  localparam logic [1:0] SOURCE_FILL   = 2'd1;
  localparam logic [1:0] SOURCE_DIRECT = 2'd2;
  localparam logic [1:0] SOURCE_XLATED = 2'd3;

  // Slot word that the harness returns for a sector
  function automatic logic [SLOT_WORD_W-1:0] slot_word(input logic [SECTOR_ID_W-1:0] sector_id);
    return {~sector_id[7:0], sector_id[7:0], sector_id[9:2], 6'd0, sector_id[1:0]};
  endfunction

  // ==========================================================================
  // Reset and watched beat
  // ==========================================================================

  // One reset at the start, then none
  logic first_cycle    = 1'b1;
  logic reset_released = 1'b0;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst_n) begin
      reset_released <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (reset_released) begin
      assume (rst_n);
    end
  end

  logic [RD_TAG_W-1:0] watch_tag;
  logic [3:0]          watch_beat;
  logic [6:0]          id_limit_setting;
  logic                reset_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_tag        <= watch_tag_in;
      watch_beat       <= watch_beat_in;
      id_limit_setting <= id_limit_in;
      reset_done       <= 1'b0;
    end else begin
      reset_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Units under proof: AR issue, reorder buffer, beat routers
  // ==========================================================================

  logic                 fill_valid;
  logic                 fill_ready;
  logic [ADDR_W-1:0]    fill_addr;
  logic [RD_TAG_W-1:0]  fill_tag;
  logic                 direct_valid;
  logic                 direct_ready;
  fetch_req_t           direct_req;
  logic                 xlated_valid;
  logic                 xlated_ready;
  fetch_req_t           xlated_req;
  burst_xlate_t         xlated_xlate;

  logic                 m_axi_arvalid;
  logic                 m_axi_arready;
  logic [READ_ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0]    m_axi_araddr;
  logic [LEN_W-1:0]     m_axi_arlen;
  logic [2:0]           m_axi_arsize;
  logic [1:0]           m_axi_arburst;
  logic [3:0]           m_axi_arcache;
  logic [2:0]           m_axi_arprot;
  logic                 m_axi_rvalid;
  logic                 m_axi_rready;
  logic [READ_ID_W-1:0] m_axi_rid;
  logic [BEAT_DATA_W-1:0] m_axi_rdata;
  logic [1:0]           m_axi_rresp;

  client_e                                        ar_kind;
  logic         [STREAM_W-1:0]                    ar_stream;
  logic                                           issue_valid;
  logic         [READ_ID_W-1:0]                   issue_id;
  fetch_req_t                                     issue_req;
  logic                                           issue_translated;
  logic                                           issue_epoch;
  logic         [STREAM_W-1:0]                    issue_stream;
  logic         [REORDER_IDX_W-1:0]               issue_rob_base;
  logic                                           id_free_valid;
  logic         [READ_ID_W-1:0]                   id_free_id;
  logic                                           rob_free_valid;
  logic         [STREAM_W-1:0]                    rob_free_stream;
  logic                                           key_issued_valid;
  logic         [CLUSTER_W-1:0]                   key_issued_cluster;
  logic         [RUN_W-1:0]                       key_issued_run;
  logic         [ID_COUNT_W-1:0]                  ids_free;
  logic         [STREAMS-1:0][REORDER_IDX_W:0]    rob_free;

  bsk_ar_issue #(
    .RD_PORTS     (RD_PORTS),
    .STREAMS      (STREAMS),
    .READ_IDS     (READ_IDS),
    .REORDER_BEATS(REORDER_BEATS),
    .STREAM_W     (STREAM_W)
  ) u_issue (
    .clk               (clk),
    .rst_n             (rst_n),
    .rd_id_limit       (id_limit_setting),
    .fill_valid        (fill_valid),
    .fill_ready        (fill_ready),
    .fill_addr         (fill_addr),
    .fill_tag          (fill_tag),
    .direct_valid      (direct_valid),
    .direct_ready      (direct_ready),
    .direct_req        (direct_req),
    .xlated_valid      (xlated_valid),
    .xlated_ready      (xlated_ready),
    .xlated_req        (xlated_req),
    .xlated_xlate      (xlated_xlate),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_arsize      (m_axi_arsize),
    .m_axi_arburst     (m_axi_arburst),
    .m_axi_arcache     (m_axi_arcache),
    .m_axi_arprot      (m_axi_arprot),
    .ar_kind           (ar_kind),
    .ar_stream         (ar_stream),
    .issue_valid       (issue_valid),
    .issue_id          (issue_id),
    .issue_req         (issue_req),
    .issue_translated  (issue_translated),
    .issue_epoch       (issue_epoch),
    .issue_stream      (issue_stream),
    .issue_rob_base    (issue_rob_base),
    .id_free_valid     (id_free_valid),
    .id_free_id        (id_free_id),
    .rob_free_valid    (rob_free_valid),
    .rob_free_stream   (rob_free_stream),
    .key_issued_valid  (key_issued_valid),
    .key_issued_cluster(key_issued_cluster),
    .key_issued_run    (key_issued_run),
    .ids_free          (ids_free),
    .rob_free          (rob_free)
  );

  logic                                          epoch_release_valid;
  logic                                          epoch_release_epoch;
  logic         [STREAMS-1:0]                    slot_rd_en;
  logic         [STREAMS-1:0][SECTOR_ID_W-1:0]   slot_rd_addr;
  logic         [STREAMS-1:0][SLOT_WORD_W-1:0]   slot_rd_data;
  logic         [STREAMS-1:0]                    out_valid;
  logic         [STREAMS-1:0]                    out_ready;
  beat_meta_t   [STREAMS-1:0]                    out_meta;
  logic         [STREAMS-1:0][BEAT_DATA_W-1:0]   out_data;
  logic         [STREAMS-1:0][SLOT_WORD_W-1:0]   out_slots;
  logic                                          beat_accepted;
  client_e                                       beat_kind;
  logic         [CLUSTER_W-1:0]                  beat_cluster;
  logic         [STREAM_W-1:0]                   beat_stream;
  logic                                          arrive_fault;
  logic         [CLUSTER_W-1:0]                  arrive_cluster;

  bsk_rob #(
    .GROUP        (8),
    .STREAMS      (STREAMS),
    .STREAM_W     (STREAM_W),
    .READ_IDS     (READ_IDS),
    .REORDER_BEATS(REORDER_BEATS),
    .BEAT_DATA_W  (BEAT_DATA_W)
  ) u_rob (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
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
    .stopped            (stop_in),
    .fault_valid        (arrive_fault),
    .fault_cluster      (arrive_cluster),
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

  logic [STREAMS-1:0]                  desc_valid;
  logic [STREAMS-1:0]                  fill_rsp_valid;
  logic [STREAMS-1:0]                  query_valid;
  logic [STREAMS-1:0][BEAT_DATA_W-1:0] rsp_data;
  logic [STREAMS-1:0]                  rsp_last;
  logic [STREAMS-1:0]                  rsp_err;
  logic [STREAMS-1:0][RD_TAG_W-1:0]    rsp_tag;
  logic [STREAMS-1:0]                  key_valid;
  logic [STREAMS-1:0][PLANE_W-1:0]     key_plane;
  logic [STREAMS-1:0][OPEN_TILE_W-1:0] key_tile;
  logic [STREAMS-1:0][TOKEN_W-1:0]     key_token_base;
  logic [STREAMS-1:0][SLOT_WORD_W-1:0] key_slots;
  logic [STREAMS-1:0][2:0]             key_slot_count;
  logic [STREAMS-1:0][RUN_W-1:0]       key_run;
  logic [STREAMS-1:0][3:0]             key_run_sector;
  logic [STREAMS-1:0]                  key_lookahead;
  logic [STREAMS-1:0]                  value_valid;
  logic [STREAMS-1:0][STAGE_W-1:0]     value_stage;
  logic [STREAMS-1:0][PLANE_W-1:0]     value_plane;
  logic [STREAMS-1:0]                  value_err;
  logic [STREAMS-1:0]                  error_beat;
  logic [STREAMS-1:0]                  error_valid;
  fault_cause_e [STREAMS-1:0]          error_cause;
  logic [STREAMS-1:0][ADDR_W-1:0]      error_addr;
  logic [STREAMS-1:0][LPAGE_W-1:0]     error_lpage;

  for (genvar s = 0; s < STREAMS; s++) begin : g_router
    bsk_beat_router #(
      .BEAT_DATA_W(BEAT_DATA_W)
    ) u_router (
      .in_valid      (out_valid[s]),
      .in_ready      (out_ready[s]),
      .in_meta       (out_meta[s]),
      .in_data       (out_data[s]),
      .in_slots      (out_slots[s]),
      .drop_all      (drop_all_in[s]),
      .drop_key      (drop_key_in[s]),
      .error_ready   (1'b1),
      .desc_valid    (desc_valid[s]),
      .fill_valid    (fill_rsp_valid[s]),
      .query_valid   (query_valid[s]),
      .rsp_data      (rsp_data[s]),
      .rsp_last      (rsp_last[s]),
      .rsp_err       (rsp_err[s]),
      .rsp_tag       (rsp_tag[s]),
      .key_valid     (key_valid[s]),
      .key_ready     (key_ready_in[s]),
      .key_plane     (key_plane[s]),
      .key_tile      (key_tile[s]),
      .key_token_base(key_token_base[s]),
      .key_slots     (key_slots[s]),
      .key_slot_count(key_slot_count[s]),
      .key_run       (key_run[s]),
      .key_run_sector(key_run_sector[s]),
      .key_lookahead (key_lookahead[s]),
      .value_valid   (value_valid[s]),
      .value_stage   (value_stage[s]),
      .value_plane   (value_plane[s]),
      .value_err     (value_err[s]),
      .error_beat    (error_beat[s]),
      .error_valid   (error_valid[s]),
      .error_cause   (error_cause[s]),
      .error_addr    (error_addr[s]),
      .error_lpage   (error_lpage[s])
    );
  end

  // ==========================================================================
  // Request sources
  // ==========================================================================

  logic [TAG_SEQ_W-1:0] fill_count;
  logic [TAG_SEQ_W-1:0] direct_count;
  logic [TAG_SEQ_W-1:0] xlated_count;
  logic                 watch_offered;

  function automatic logic cluster_ok(input logic [CLUSTER_W-1:0] cluster);
    return (32'(cluster) % RD_PORTS == 0) && (32'(cluster) / RD_PORTS < STREAMS);
  endfunction

  function automatic logic shape_ok(input fetch_req_t request);
    return request.beats >= REQ_BEATS_W'(1) && request.beats <= REQ_BEATS_W'(BURST_BEATS)
           && cluster_ok(request.cluster)
           && request.plane < PLANE_W'(PLANES)
           && request.stage < STAGE_W'(V_STAGE_SECTORS)
           && (5'(request.sector) + 5'(request.beats) <= 5'd16);
  endfunction

  always @(posedge clk) begin
    assume (shape_ok(direct_in));
    assume (direct_in.kind == CL_DESC || direct_in.kind == CL_QUERY);
    assume (direct_in.kind != CL_DESC || direct_in.cluster == '0);
    assume (shape_ok(xlated_in));
    assume (xlated_in.kind == CL_KEY || xlated_in.kind == CL_VALUE);
  end

  // Tags count per source. A count that wraps onto the watched tag skips it,
  // so the watched tag is issued once however long the run is.
  logic fill_skip;
  logic direct_skip;
  logic xlated_skip;
  logic fill_load;
  logic direct_load;
  logic xlated_load;

  assign fill_skip   = watch_offered && ({SOURCE_FILL, fill_count} == watch_tag);
  assign direct_skip = watch_offered && ({SOURCE_DIRECT, direct_count} == watch_tag);
  assign xlated_skip = watch_offered && ({SOURCE_XLATED, xlated_count} == watch_tag);
  assign fill_load   = !fill_valid || fill_ready;
  assign direct_load = !direct_valid || direct_ready;
  assign xlated_load = !xlated_valid || xlated_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid    <= 1'b0;
      direct_valid  <= 1'b0;
      xlated_valid  <= 1'b0;
      fill_count    <= '0;
      direct_count  <= '0;
      xlated_count  <= '0;
      watch_offered <= 1'b0;
    end else begin
      if (fill_load) begin
        fill_valid <= fill_go;
        fill_addr  <= fill_addr_in;
        fill_tag   <= {SOURCE_FILL, fill_count + TAG_SEQ_W'(fill_skip)};
        fill_count <= fill_count + TAG_SEQ_W'(fill_go) + TAG_SEQ_W'(fill_skip);
      end
      if (direct_load) begin
        direct_valid     <= direct_go;
        direct_req       <= direct_in;
        direct_req.tag   <= {SOURCE_DIRECT, direct_count + TAG_SEQ_W'(direct_skip)};
        direct_count     <= direct_count + TAG_SEQ_W'(direct_go) + TAG_SEQ_W'(direct_skip);
      end
      if (xlated_load) begin
        xlated_valid     <= xlated_go;
        xlated_req       <= xlated_in;
        xlated_req.tag   <= {SOURCE_XLATED, xlated_count + TAG_SEQ_W'(xlated_skip)};
        xlated_xlate     <= xlated_xlate_in;
        xlated_count     <= xlated_count + TAG_SEQ_W'(xlated_go) + TAG_SEQ_W'(xlated_skip);
      end
      if ((fill_load && fill_go && !fill_skip && {SOURCE_FILL, fill_count} == watch_tag)
          || (direct_load && direct_go && !direct_skip && {SOURCE_DIRECT, direct_count} == watch_tag)
          || (xlated_load && xlated_go && !xlated_skip && {SOURCE_XLATED, xlated_count} == watch_tag)) begin
        watch_offered <= 1'b1;
      end
    end
  end

  // Request taken this cycle, as the issue unit built it
  fetch_req_t taken;

  always_comb begin
    taken = xlated_req;
    if (fill_ready) begin
      taken       = '0;
      taken.kind  = CL_FILL;
      taken.addr  = fill_addr;
      taken.beats = REQ_BEATS_W'(1);
      taken.tag   = fill_tag;
      taken.last  = 1'b1;
    end else if (direct_ready) begin
      taken = direct_req;
    end
  end

  logic [STREAM_W-1:0] taken_stream;

  assign taken_stream = (STREAMS > 1) ? STREAM_W'(taken.cluster >> 1) : '0;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (32'(fill_ready) + 32'(direct_ready) + 32'(xlated_ready) <= 1);
      assert (issue_valid == (fill_ready || direct_ready || xlated_ready));
      if (issue_valid) begin
        assert (issue_req == taken && issue_stream == taken_stream);
      end
    end
  end

  // ==========================================================================
  // AXI read memory: any order across IDs, in order within one
  // ==========================================================================

  logic [READ_IDS-1:0]                 id_open;
  logic [READ_IDS-1:0]                 id_at_memory;
  logic [READ_IDS-1:0][BEAT_CNT_W-1:0] id_left;
  logic                                ar_take;
  logic                                r_take;
  logic [BEAT_CNT_W-1:0]               r_index;
  logic                                r_final;

  // Burst of every live read ID, as issued
  logic [READ_IDS-1:0]                 id_live;
  fetch_req_t [READ_IDS-1:0]           id_burst;
  logic [READ_IDS-1:0][STREAM_W-1:0]   id_stream_ref;
  logic [READ_IDS-1:0][BEAT_CNT_W-1:0] id_beats;

  always_comb begin
    for (int id = 0; id < READ_IDS; id++) begin
      id_beats[id] = BEAT_CNT_W'(id_burst[id].beats);
    end
  end

  assign m_axi_arready = arready_in;
  assign ar_take       = m_axi_arvalid && m_axi_arready;
  assign m_axi_rvalid  = rvalid_in;
  assign m_axi_rid     = rid_in;
  assign m_axi_rdata   = rdata_in;
  assign m_axi_rresp   = rresp_in;
  assign r_take        = m_axi_rvalid && m_axi_rready;
  assign r_index       = id_beats[m_axi_rid] - id_left[m_axi_rid];
  assign r_final       = (id_left[m_axi_rid] == BEAT_CNT_W'(1));

  always @(posedge clk) begin
    if (rst_n && m_axi_rvalid) begin
      assume (m_axi_rready);
      assume (id_at_memory[m_axi_rid] && id_left[m_axi_rid] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_open      <= '0;
      id_at_memory <= '0;
      id_live      <= '0;
    end else begin
      if (issue_valid) begin
        id_open[issue_id]       <= 1'b1;
        id_live[issue_id]       <= 1'b1;
        id_burst[issue_id]      <= taken;
        id_stream_ref[issue_id] <= taken_stream;
      end
      if (id_free_valid) begin
        id_live[id_free_id] <= 1'b0;
      end
      if (ar_take) begin
        id_at_memory[m_axi_arid] <= 1'b1;
        id_left[m_axi_arid]      <= BEAT_CNT_W'(m_axi_arlen) + BEAT_CNT_W'(1);
      end
      if (r_take) begin
        id_left[m_axi_rid] <= id_left[m_axi_rid] - BEAT_CNT_W'(1);
        if (r_final) begin
          id_open[m_axi_rid]      <= 1'b0;
          id_at_memory[m_axi_rid] <= 1'b0;
        end
      end
    end
  end

  // AR channel rules
  logic                 ar_wait;
  logic [READ_ID_W-1:0] ar_wait_id;
  logic [ADDR_W-1:0]    ar_wait_addr;
  logic [LEN_W-1:0]     ar_wait_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= 1'b0;
    end else begin
      ar_wait      <= m_axi_arvalid && !m_axi_arready;
      ar_wait_id   <= m_axi_arid;
      ar_wait_addr <= m_axi_araddr;
      ar_wait_len  <= m_axi_arlen;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (issue_valid) begin
        assert (!id_open[issue_id] && !id_live[issue_id]);
      end
      if (ar_wait) begin
        assert (m_axi_arvalid && m_axi_arid == ar_wait_id && m_axi_araddr == ar_wait_addr
                && m_axi_arlen == ar_wait_len);
      end
      if (m_axi_arvalid) begin
        assert (id_open[m_axi_arid] && !id_at_memory[m_axi_arid]);
        assert (BEAT_CNT_W'(m_axi_arlen) + BEAT_CNT_W'(1) == id_beats[m_axi_arid]);
        assert (m_axi_araddr == id_burst[m_axi_arid].addr);
        assert (m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01);
      end
      if (reset_done && r_take) begin
        assert (beat_kind == id_burst[m_axi_rid].kind && beat_cluster == id_burst[m_axi_rid].cluster
                && beat_stream == id_stream_ref[m_axi_rid]);
      end
      if (reset_done) begin
        assert (m_axi_rready);
      end
    end
  end

  // ==========================================================================
  // Slot words of key sectors
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (slot_rd_en[s]) begin
        slot_rd_data[s] <= slot_word(slot_rd_addr[s]);
      end
    end
  end

  // ==========================================================================
  // Beats per stream and place of each live burst in its stream
  // ==========================================================================

  // Per stream, beats issued and not yet released. Per live ID, the beats
  // read from the reorder buffer (id_read) and the distance from the head of
  // the buffer to its first unread beat (id_gap).
  logic [STREAMS-1:0][COUNT_W-1:0]     outstanding;
  logic [READ_IDS-1:0][BEAT_CNT_W-1:0] id_read;
  logic [READ_IDS-1:0][COUNT_W-1:0]    id_gap;
  logic [STREAMS-1:0]                  release_take;
  logic [STREAMS-1:0][COUNT_W-1:0]     reserved;

  assign release_take = out_valid & out_ready;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      reserved[s] = COUNT_W'(STREAM_BEATS) - COUNT_W'(rob_free[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        outstanding[s] <= outstanding[s]
                        + ((issue_valid && taken_stream == STREAM_W'(s)) ? COUNT_W'(taken.beats) : '0)
                        - COUNT_W'(release_take[s]);
      end
      for (int id = 0; id < READ_IDS; id++) begin
        if (rob_free_valid && id_live[id] && id_stream_ref[id] == rob_free_stream
            && id_read[id] != id_beats[id]) begin
          if (id_gap[id] != '0) begin
            id_gap[id] <= id_gap[id] - COUNT_W'(1);
          end else begin
            id_read[id] <= id_read[id] + BEAT_CNT_W'(1);
          end
        end
      end
      if (issue_valid) begin
        id_read[issue_id] <= '0;
        id_gap[issue_id]  <= reserved[taken_stream]
                           - COUNT_W'(rob_free_valid && rob_free_stream == taken_stream);
      end
    end
  end

  // ==========================================================================
  // Watched beat: issue, return and release position
  // ==========================================================================

  logic                 watch_issued;
  logic                 watch_real;
  fetch_req_t           watch_req;
  logic [READ_ID_W-1:0] watch_id;
  logic [STREAM_W-1:0]  watch_stream;
  logic                 watch_returned;
  logic [BEAT_DATA_W-1:0] watch_data;
  logic                 watch_err;
  logic [COUNT_W-1:0]   watch_ahead;
  logic                 watch_out;
  logic [READ_IDS-1:0]  older_open;
  logic                 watch_take;

  assign watch_take = issue_valid && (taken.tag == watch_tag) && !watch_issued;

  always_comb begin
    if (rst_n && issue_valid && watch_issued) begin
      assert (taken.tag != watch_tag);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_issued   <= 1'b0;
      watch_real     <= 1'b0;
      watch_returned <= 1'b0;
      watch_out      <= 1'b0;
      older_open     <= '0;
    end else begin
      if (watch_take) begin
        watch_issued <= 1'b1;
        watch_real   <= REQ_BEATS_W'(watch_beat) < taken.beats;
        watch_req    <= taken;
        watch_id     <= issue_id;
        watch_stream <= taken_stream;
        watch_ahead  <= outstanding[taken_stream] - COUNT_W'(release_take[taken_stream])
                      + COUNT_W'(watch_beat);
        for (int id = 0; id < READ_IDS; id++) begin
          older_open[id] <= id_open[id] && (id_stream_ref[id] == taken_stream)
                            && !(r_take && r_final && m_axi_rid == READ_ID_W'(id));
        end
      end else begin
        if (r_take && r_final) begin
          older_open[m_axi_rid] <= 1'b0;
        end
        if (watch_real && release_take[watch_stream]) begin
          if (watch_ahead == '0) begin
            watch_out <= 1'b1;
          end else begin
            watch_ahead <= watch_ahead - COUNT_W'(1);
          end
        end
      end

      if (watch_real && !watch_returned && r_take && m_axi_rid == watch_id
          && r_index == BEAT_CNT_W'(watch_beat)) begin
        watch_returned <= 1'b1;
        watch_data     <= m_axi_rdata;
        watch_err      <= (m_axi_rresp == AXI_SLVERR) || (m_axi_rresp == AXI_DECERR);
      end
    end
  end

  // The first error beat of the watched burst that arrives while its stream
  // is not stopped is the one that owes a fault record. The stop is sampled
  // in the cycle after the beat's arrival. The read ID can be issued again
  // once the burst's last beat has been decoded, before the watched beat
  // leaves, so arrivals count only up to the burst's last beat.
  logic                  arrive_valid_q;
  logic [READ_ID_W-1:0]  arrive_id_q;
  logic [BEAT_CNT_W-1:0] arrive_index_q;
  logic                  arrive_err_q;
  logic                  arrive_watched_q;
  logic                  watch_burst_back;
  logic                  watch_marked;
  logic                  watch_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid_q   <= 1'b0;
      arrive_watched_q <= 1'b0;
      watch_burst_back <= 1'b0;
      watch_marked     <= 1'b0;
      watch_fault      <= 1'b0;
    end else begin
      arrive_valid_q   <= r_take;
      arrive_id_q      <= m_axi_rid;
      arrive_index_q   <= r_index;
      arrive_err_q     <= (m_axi_rresp == AXI_SLVERR) || (m_axi_rresp == AXI_DECERR);
      arrive_watched_q <= r_take && watch_issued && !watch_burst_back && m_axi_rid == watch_id;
      if (watch_take) begin
        watch_burst_back <= 1'b0;
      end else if (r_take && r_final && watch_issued && m_axi_rid == watch_id) begin
        watch_burst_back <= 1'b1;
      end
      if (watch_take) begin
        watch_marked <= 1'b0;
        watch_fault  <= 1'b0;
      end else if (watch_issued && !watch_marked && arrive_valid_q && arrive_watched_q
                   && arrive_err_q && !stop_in[watch_stream]
                   && (watch_req.kind == CL_QUERY || watch_req.kind == CL_KEY
                       || watch_req.kind == CL_VALUE)) begin
        watch_marked <= 1'b1;
        watch_fault  <= arrive_index_q == BEAT_CNT_W'(watch_beat);
      end
    end
  end

  // ==========================================================================
  // Release checks
  // ==========================================================================

  logic [3:0]         expect_sector;
  logic [PLANE_W:0]   expect_plane_sum;
  logic [PLANE_W-1:0] expect_value_plane;
  logic [STAGE_W:0]   expect_stage_sum;
  logic [STAGE_W-1:0] expect_value_stage;
  logic [TOKEN_W-1:0] expect_token_base;
  logic               expect_job_kind;
  logic [SECTOR_ID_W-1:0] expect_slot_addr;
  logic [SLOT_WORD_W-1:0] expect_slots;

  always_comb begin
    expect_sector      = watch_req.sector + watch_beat;
    expect_plane_sum   = (PLANE_W + 1)'(watch_req.plane) + (PLANE_W + 1)'(watch_beat);
    expect_stage_sum   = (STAGE_W + 1)'(watch_req.stage) + (STAGE_W + 1)'(expect_plane_sum / PLANES);
    expect_value_plane = PLANE_W'(expect_plane_sum % PLANES);
    expect_value_stage = STAGE_W'(expect_stage_sum % V_STAGE_SECTORS);
    expect_token_base  = TOKEN_W'({watch_req.lpage, 6'd0})
                       + (TOKEN_W'(expect_sector) << (watch_req.h128 ? 2 : 3));
    expect_job_kind    = (watch_req.kind == CL_QUERY) || (watch_req.kind == CL_KEY)
                       || (watch_req.kind == CL_VALUE);
    expect_slot_addr   = {watch_req.tile, watch_req.lpage[1:0], expect_sector};
    expect_slots       = slot_word(expect_slot_addr);
  end

  // The watched beat's record, wherever it waits
  function automatic logic watch_meta_ok(input beat_meta_t meta);
    logic ok;
    ok = (meta.tag == watch_tag) && (meta.run_sector == watch_beat)
         && (meta.err == watch_err)
         && (meta.kind == watch_req.kind)
         && (meta.cluster == watch_req.cluster)
         && (meta.last == (watch_req.last
                           && REQ_BEATS_W'(watch_beat) == watch_req.beats - REQ_BEATS_W'(1)))
         && (meta.addr == watch_req.addr + (ADDR_W'(watch_beat) << 6));
    if (watch_req.kind == CL_KEY) begin
      ok = ok && (meta.plane == watch_req.plane) && (meta.tile == watch_req.tile)
           && (meta.run == watch_req.run) && (meta.lookahead == watch_req.lookahead)
           && (meta.token_base == expect_token_base);
    end
    if (watch_req.kind == CL_VALUE) begin
      ok = ok && (meta.plane == expect_value_plane) && (meta.stage == expect_value_stage);
    end
    return ok;
  endfunction

  function automatic logic looks_watched(input beat_meta_t meta);
    return (meta.tag == watch_tag) && (meta.run_sector == watch_beat);
  endfunction

  for (genvar s = 0; s < STREAMS; s++) begin : g_check
    logic is_watch;
    logic at_position;
    logic expect_drop;

    assign expect_drop = expect_job_kind
                         && (drop_all_in[s] || (drop_key_in[s] && watch_req.kind == CL_KEY));

    assign is_watch    = watch_real && looks_watched(out_meta[s]);
    assign at_position = watch_real && !watch_out && (STREAM_W'(s) == watch_stream)
                         && (watch_ahead == '0);

    always_comb begin
      if (rst_n && release_take[s]) begin
        // Released in issue order, once, on its own stream
        assert (is_watch == at_position);
        if (out_meta[s].tag == watch_tag) begin
          assert (watch_issued && STREAM_W'(s) == watch_stream);
        end
      end
      if (rst_n && release_take[s] && is_watch) begin
        assert (!watch_out && watch_returned);
        assert (out_data[s] == watch_data);
        assert (out_meta[s].err == watch_err);
        assert (out_meta[s].kind == watch_req.kind);
        assert (out_meta[s].cluster == watch_req.cluster);
        assert (out_meta[s].last == (watch_req.last
                                     && REQ_BEATS_W'(watch_beat) == watch_req.beats - REQ_BEATS_W'(1)));
        assert (out_meta[s].addr == watch_req.addr + (ADDR_W'(watch_beat) << 6));

        // Client of the beat
        assert (desc_valid[s] == (watch_req.kind == CL_DESC));
        assert (fill_rsp_valid[s] == (watch_req.kind == CL_FILL));
        assert (query_valid[s] == (watch_req.kind == CL_QUERY && !expect_drop));
        assert (value_valid[s] == (watch_req.kind == CL_VALUE && !expect_drop));
        assert (key_valid[s] == (watch_req.kind == CL_KEY && !expect_drop && !watch_err));
        assert (error_beat[s] == (expect_job_kind && !drop_all_in[s] && watch_err));
        assert (error_valid[s] == watch_fault);
        assert (rsp_data[s] == watch_data && rsp_err[s] == watch_err && rsp_tag[s] == watch_tag);

        if (watch_req.kind == CL_KEY) begin
          assert (key_plane[s] == watch_req.plane);
          assert (key_tile[s] == watch_req.tile);
          assert (key_run[s] == watch_req.run);
          assert (key_run_sector[s] == watch_beat);
          assert (key_lookahead[s] == watch_req.lookahead);
          assert (key_token_base[s] == expect_token_base);
          assert (key_slots[s] == expect_slots);
        end
        if (watch_req.kind == CL_VALUE) begin
          assert (value_plane[s] == expect_value_plane);
          assert (value_stage[s] == expect_value_stage);
          assert (value_err[s] == watch_err);
        end
      end
    end
  end

  // ==========================================================================
  // Progress: the watched beat leaves once it and every older beat are back
  // ==========================================================================

  // Key clients may hold ready low for at most STALL_MAX cycles
  logic [STREAMS-1:0][1:0] ready_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_low <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        ready_low[s] <= key_ready_in[s] ? 2'd0 : ready_low[s] + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (rst_n) begin
        assume (ready_low[s] < 2'(STALL_MAX) || key_ready_in[s]);
      end
    end
  end

  logic       all_back;
  logic [3:0] stuck;

  assign all_back = watch_real && watch_returned && (older_open == '0) && !watch_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stuck <= '0;
    end else if (all_back && !release_take[watch_stream]) begin
      stuck <= stuck + 4'd1;
    end else begin
      stuck <= '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (stuck < 4'(STUCK_MAX));
    end
  end

  assign watch_done = watch_out;

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  localparam int unsigned OUT_DEPTH   = 5;
  localparam int unsigned OUT_PTR_W   = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Entry banks as the reorder buffer splits them
  localparam int unsigned ENTRY_BANKS = (REORDER_BEATS >= 64) ? 4 : 1;
  localparam int unsigned BANK_BEATS  = REORDER_BEATS / ENTRY_BANKS;

  function automatic logic record_ok(input burst_record_t record, input fetch_req_t burst);
    return record.addr == burst.addr && record.beats == burst.beats && record.tag == burst.tag
           && record.last == burst.last && record.lpage == burst.lpage && record.run == burst.run
           && record.tile == burst.tile && record.sector == burst.sector
           && record.plane == burst.plane && record.stage == burst.stage
           && record.lookahead == burst.lookahead && record.h128 == burst.h128;
  endfunction

  function automatic logic [OUT_PTR_W-1:0] out_slot(input logic [OUT_PTR_W-1:0] pointer,
                                                    input logic [COUNT_W-1:0]   offset);
    logic [COUNT_W-1:0] sum;
    sum = COUNT_W'(pointer) + offset;
    return OUT_PTR_W'((sum >= COUNT_W'(OUT_DEPTH)) ? sum - COUNT_W'(OUT_DEPTH) : sum);
  endfunction

  // Address of beat index of a read ID in the buffer
  function automatic logic [REORDER_IDX_W-1:0] beat_addr(input logic [STREAM_W-1:0]      stream,
                                                         input logic [REORDER_IDX_W-1:0] base,
                                                         input logic [BEAT_CNT_W-1:0]    index);
    logic [STREAM_IDX_W-1:0] offset;
    offset = STREAM_IDX_W'(base) + STREAM_IDX_W'(index);
    return REORDER_IDX_W'(32'(stream) * STREAM_BEATS) + REORDER_IDX_W'(offset);
  endfunction

  // The bounded tasks leave the invariants out, because they only slow the
  // solver there and say nothing that the properties above do not
  if (INVARIANTS) begin : g_invariants

    // Each group is asserted in its own proof task, and in every other task
    // assumed for the cycle before the one checked, which splits the
    // induction step without assuming what it proves
    localparam int unsigned GROUPS = 6;

    logic              check_ids;
    logic              check_windows;
    logic              check_entries;
    logic              check_stages;
    logic              check_watch;
    logic              check_progress;
    logic              ids_ok;
    logic              windows_ok;
    logic              entries_ok;
    logic              stages_ok;
    logic              watch_ok;
    logic              progress_ok;
    logic [GROUPS-1:0] group_ok;
    logic [GROUPS-1:0] group_checked;
    logic [GROUPS-1:0] group_ok_before;

    // With ENTRY set, the entries group asserts that buffer entry alone and
    // assumes the others for the cycle before, as for the groups
    logic [REORDER_BEATS-1:0] entry_ok;
    logic [REORDER_BEATS-1:0] entry_ok_before;
    logic [REORDER_BEATS-1:0] entry_checked;

    assign group_ok      = {progress_ok, watch_ok, stages_ok, entries_ok, windows_ok, ids_ok};
    assign group_checked = (GROUP == 0) ? '1 : GROUPS'(1) << (GROUP - 1);
    assign {check_progress, check_watch, check_stages, check_entries, check_windows, check_ids}
             = group_checked;

    always_ff @(posedge clk) begin
      group_ok_before <= group_ok;
      entry_ok_before <= entry_ok;
    end

    always_comb begin
      for (int a = 0; a < REORDER_BEATS; a++) begin
        entry_checked[a] = check_entries && (ENTRY < 0 || a == ENTRY);
        if (check_entries && !entry_checked[a]) begin
          assume (entry_ok_before[a]);
        end
      end
    end

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        if (!group_checked[g]) begin
          assume (group_ok_before[g]);
        end
      end
    end

    // Unit state
    logic [READ_IDS-1:0][3:0]                  rob_count;
    logic [READ_IDS-1:0][REORDER_IDX_W-1:0]    rob_base;
    burst_record_t [READ_IDS-1:0]              rob_record;
    logic [REORDER_BEATS-1:0]                  entry_valid;
    logic [REORDER_BEATS-1:0][READ_ID_W-1:0]   entry_id;
    logic [REORDER_BEATS-1:0][3:0]             entry_index;
    logic [REORDER_BEATS-1:0]                  entry_err;
    logic [REORDER_BEATS-1:0][BEAT_DATA_W-1:0] entry_data;
    logic [STREAMS-1:0][STREAM_IDX_W-1:0]      head;
    logic [STREAMS-1:0][OUT_COUNT_W-1:0]       out_count;
    logic [STREAMS-1:0][OUT_PTR_W-1:0]         out_rd_ptr;
    logic [STREAMS-1:0][OUT_PTR_W-1:0]         out_wr_ptr;
    beat_meta_t [STREAMS-1:0][OUT_DEPTH-1:0]   out_fifo_meta;
    logic [STREAMS-1:0][OUT_DEPTH-1:0][BEAT_DATA_W-1:0] out_fifo_data;
    logic [STREAMS-1:0][OUT_DEPTH-1:0][SLOT_WORD_W-1:0] out_fifo_slots;

    always_comb begin
      for (int id = 0; id < READ_IDS; id++) begin
        rob_count[id]  = u_rob.beat_count[id];
        rob_base[id]   = u_rob.id_rob_base[id];
        rob_record[id] = u_rob.u_record.g_array.mem[id];
      end
      for (int a = 0; a < REORDER_BEATS; a++) begin
        entry_valid[a] = u_rob.entry_valid[a];
        entry_id[a]    = u_rob.entry_id[a];
        entry_index[a] = u_rob.entry_index[a];
        entry_err[a]   = u_rob.entry_err[a];
        entry_data[a]  = u_rob.u_data.g_array.mem[a];
      end
      for (int s = 0; s < STREAMS; s++) begin
        head[s] = u_rob.head[s];
      end
    end

    for (genvar s = 0; s < STREAMS; s++) begin : g_out_state
      assign out_count[s]      = u_rob.g_out[s].count;
      assign out_rd_ptr[s]     = u_rob.g_out[s].rd_ptr;
      assign out_wr_ptr[s]     = u_rob.g_out[s].wr_ptr;
      assign out_fifo_meta[s]  = u_rob.g_out[s].fifo_meta;
      assign out_fifo_data[s]  = u_rob.g_out[s].fifo_data;
      assign out_fifo_slots[s] = u_rob.g_out[s].fifo_slots;
    end

    // Burst and stream bookkeeping
    logic [READ_IDS-1:0][BEAT_CNT_W-1:0] id_returned;
    logic [READ_IDS-1:0][BEAT_CNT_W-1:0] id_written;
    logic [READ_IDS-1:0][BEAT_CNT_W-1:0] id_unread;
    logic [READ_IDS-1:0]                 id_waiting;
    logic [STREAMS-1:0]                  sel_here;
    logic [STREAMS-1:0]                  rec_here;
    logic [STREAMS-1:0]                  load_here;
    logic [STREAMS-1:0][COUNT_W-1:0]     pipe_count;
    logic                                sel_watched;
    logic                                rec_watched;

    always_comb begin
      for (int id = 0; id < READ_IDS; id++) begin
        if (!id_open[id]) begin
          id_returned[id] = id_beats[id];
        end else if (!id_at_memory[id]) begin
          id_returned[id] = '0;
        end else begin
          id_returned[id] = id_beats[id] - id_left[id];
        end
        id_written[id] = id_returned[id] - BEAT_CNT_W'(u_rob.r_valid && u_rob.r_id == READ_ID_W'(id));
        id_unread[id]  = id_beats[id] - id_read[id];
        id_waiting[id] = id_live[id] && (id_unread[id] != '0);
      end
      for (int s = 0; s < STREAMS; s++) begin
        sel_here[s]   = u_rob.sel_valid && (u_rob.sel_stream == STREAM_W'(s));
        rec_here[s]   = u_rob.rec_valid && (u_rob.rec_stream == STREAM_W'(s));
        load_here[s]  = u_rob.load_valid && (u_rob.load_stream == STREAM_W'(s));
        pipe_count[s] = COUNT_W'(out_count[s]) + COUNT_W'(load_here[s]) + COUNT_W'(rec_here[s])
                      + COUNT_W'(sel_here[s]);
      end
      sel_watched = u_rob.sel_valid && id_burst[u_rob.sel_id].tag == watch_tag
                    && u_rob.sel_index == watch_beat;
      rec_watched = u_rob.rec_valid && id_burst[u_rob.rec_id].tag == watch_tag
                    && u_rob.rec_index == watch_beat;
    end

    // Read IDs, AR channel and memory
    always_comb begin
      ids_ok = 1'b1;
      if (rst_n) begin
        for (int id = 0; id < READ_IDS; id++) begin
          `BSK_INVARIANT(check_ids, ids_ok, u_issue.id_busy[id] == id_live[id])
          `BSK_INVARIANT(check_ids, ids_ok, !id_open[id] || id_live[id])
          `BSK_INVARIANT(check_ids, ids_ok, !id_at_memory[id] || id_open[id])
          if (id_at_memory[id]) begin
            `BSK_INVARIANT(check_ids, ids_ok, id_left[id] != '0 && id_left[id] <= id_beats[id])
          end
          if (id_open[id] && !id_at_memory[id]) begin
            `BSK_INVARIANT(check_ids, ids_ok, (u_issue.ar_pending && u_issue.ar_out.id == READ_ID_W'(id))
                    || (u_issue.skid_valid && u_issue.ar_skid.id == READ_ID_W'(id)))
          end
          if (id_live[id]) begin
            `BSK_INVARIANT(check_ids, ids_ok, record_ok(rob_record[id], id_burst[id]))
            `BSK_INVARIANT(check_ids, ids_ok, u_rob.id_kind[id] == id_burst[id].kind && u_rob.id_cluster[id] == id_burst[id].cluster)
            `BSK_INVARIANT(check_ids, ids_ok, u_rob.id_slot_base[id]
                           == {id_burst[id].tile, id_burst[id].lpage[1:0], id_burst[id].sector})
            `BSK_INVARIANT(check_ids, ids_ok, u_rob.id_stream[id] == id_stream_ref[id] && 32'(id_stream_ref[id]) < STREAMS)
            `BSK_INVARIANT(check_ids, ids_ok, 32'(rob_base[id]) < STREAM_BEATS)
            `BSK_INVARIANT(check_ids, ids_ok, shape_ok(id_burst[id]) || id_burst[id].kind == CL_FILL)
            `BSK_INVARIANT(check_ids, ids_ok, id_burst[id].beats != '0 && id_burst[id].beats <= REQ_BEATS_W'(BURST_BEATS))
            `BSK_INVARIANT(check_ids, ids_ok, id_read[id] <= id_beats[id])
            `BSK_INVARIANT(check_ids, ids_ok, rob_count[id] == 4'(id_returned[id]))
            `BSK_INVARIANT(check_ids, ids_ok, id_read[id] <= id_written[id] && id_written[id] <= id_beats[id])
            if (id_unread[id] == '0) begin
              `BSK_INVARIANT(check_ids, ids_ok, id_gap[id] == '0)
              `BSK_INVARIANT(check_ids, ids_ok, (u_rob.sel_valid && u_rob.sel_id == READ_ID_W'(id)
                       && BEAT_CNT_W'(u_rob.sel_index) == id_beats[id] - BEAT_CNT_W'(1))
                      || (u_rob.rec_valid && u_rob.rec_id == READ_ID_W'(id)
                          && BEAT_CNT_W'(u_rob.rec_index) == id_beats[id] - BEAT_CNT_W'(1)))
            end else begin
              `BSK_INVARIANT(check_ids, ids_ok, STREAM_IDX_W'(rob_base[id]) + STREAM_IDX_W'(id_read[id])
                      == head[id_stream_ref[id]] + STREAM_IDX_W'(id_gap[id]))
              `BSK_INVARIANT(check_ids, ids_ok, id_gap[id] < reserved[id_stream_ref[id]])
              `BSK_INVARIANT(check_ids, ids_ok, id_gap[id] + COUNT_W'(id_unread[id]) <= reserved[id_stream_ref[id]])
            end
          end
        end
        `BSK_INVARIANT(check_ids, ids_ok, u_issue.ids_used == ID_COUNT_W'($countones(id_live)))
        if (u_issue.ar_pending) begin
          `BSK_INVARIANT(check_ids, ids_ok, id_open[u_issue.ar_out.id] && !id_at_memory[u_issue.ar_out.id])
        end
        if (u_issue.skid_valid) begin
          `BSK_INVARIANT(check_ids, ids_ok, u_issue.ar_pending && u_issue.ar_skid.id != u_issue.ar_out.id)
          `BSK_INVARIANT(check_ids, ids_ok, id_open[u_issue.ar_skid.id] && !id_at_memory[u_issue.ar_skid.id])
          `BSK_INVARIANT(check_ids, ids_ok, BEAT_CNT_W'(u_issue.ar_skid.len) + BEAT_CNT_W'(1) == id_beats[u_issue.ar_skid.id])
          `BSK_INVARIANT(check_ids, ids_ok, u_issue.ar_skid.addr == id_burst[u_issue.ar_skid.id].addr)
          `BSK_INVARIANT(check_ids, ids_ok, u_issue.ar_skid.len[LEN_W-1:4] == '0)
        end
        if (u_issue.ar_pending) begin
          `BSK_INVARIANT(check_ids, ids_ok, u_issue.ar_out.len[LEN_W-1:4] == '0)
        end
        if (u_rob.r_valid) begin
          `BSK_INVARIANT(check_ids, ids_ok, id_live[u_rob.r_id] && id_returned[u_rob.r_id] != '0)
          `BSK_INVARIANT(check_ids, ids_ok, BEAT_CNT_W'(u_rob.r_index) == id_written[u_rob.r_id])
          `BSK_INVARIANT(check_ids, ids_ok, u_rob.r_addr == beat_addr(id_stream_ref[u_rob.r_id], rob_base[u_rob.r_id],
                                            id_written[u_rob.r_id]))
        end

        // Bank write ports carry the arriving beat
        for (int b = 0; b < ENTRY_BANKS; b++) begin
          `BSK_INVARIANT(check_ids, ids_ok, u_rob.bank_write[b]
                         == (u_rob.r_valid && (32'(u_rob.r_addr) / BANK_BEATS == b)))
          if (u_rob.bank_write[b]) begin
            `BSK_INVARIANT(check_ids, ids_ok, 32'(u_rob.bank_offset[b]) == 32'(u_rob.r_addr) % BANK_BEATS
                           && u_rob.bank_id[b] == u_rob.r_id && u_rob.bank_index[b] == u_rob.r_index
                           && u_rob.bank_err[b] == u_rob.r_err)
          end
        end
      end
    end

    // Unread windows of one stream do not overlap and fill the reserved space
    always_comb begin
      windows_ok = 1'b1;
      if (rst_n) begin
        for (int s = 0; s < STREAMS; s++) begin
          logic [COUNT_W-1:0] unread_sum;
          logic               head_owned;
          unread_sum = '0;
          head_owned = 1'b0;
          for (int id = 0; id < READ_IDS; id++) begin
            if (id_waiting[id] && id_stream_ref[id] == STREAM_W'(s)) begin
              unread_sum = unread_sum + COUNT_W'(id_unread[id]);
              head_owned = head_owned || (id_gap[id] == '0);
            end
          end
          `BSK_INVARIANT(check_windows, windows_ok, unread_sum == reserved[s])
          `BSK_INVARIANT(check_windows, windows_ok, reserved[s] <= COUNT_W'(STREAM_BEATS))
          `BSK_INVARIANT(check_windows, windows_ok, u_issue.rob_tail[s] == head[s] + STREAM_IDX_W'(reserved[s]))
          `BSK_INVARIANT(check_windows, windows_ok, reserved[s] == '0 || head_owned)
          `BSK_INVARIANT(check_windows, windows_ok, outstanding[s] == pipe_count[s] + reserved[s])
          `BSK_INVARIANT(check_windows, windows_ok, out_count[s] <= OUT_COUNT_W'(OUT_DEPTH))
          `BSK_INVARIANT(check_windows, windows_ok, 32'(out_rd_ptr[s]) < OUT_DEPTH && 32'(out_wr_ptr[s]) < OUT_DEPTH)
          `BSK_INVARIANT(check_windows, windows_ok, out_wr_ptr[s] == out_slot(out_rd_ptr[s], COUNT_W'(out_count[s])))
          `BSK_INVARIANT(check_windows, windows_ok, pipe_count[s] <= COUNT_W'(OUT_DEPTH))
          `BSK_INVARIANT(check_windows, windows_ok, ready_low[s] <= 2'(STALL_MAX))
        end
        for (int i = 0; i < READ_IDS; i++) begin
          for (int j = 0; j < READ_IDS; j++) begin
            if (i != j && id_waiting[i] && id_waiting[j] && id_stream_ref[i] == id_stream_ref[j]) begin
              `BSK_INVARIANT(check_windows, windows_ok, id_gap[i] + COUNT_W'(id_unread[i]) <= id_gap[j]
                      || id_gap[j] + COUNT_W'(id_unread[j]) <= id_gap[i])
            end
          end
        end
      end
    end

    // Every buffer entry belongs to the unread window of its burst
    assign entries_ok = &entry_ok;

    always_comb begin
      entry_ok = '1;
      if (rst_n) begin
        for (int a = 0; a < REORDER_BEATS; a++) begin
          logic [STREAM_W-1:0]     stream;
          logic [STREAM_IDX_W-1:0] offset;
          logic [COUNT_W-1:0]      distance;
          logic [READ_ID_W-1:0]    owner;
          stream   = STREAM_W'(a / STREAM_BEATS);
          offset   = STREAM_IDX_W'(a % STREAM_BEATS) - head[stream];
          distance = COUNT_W'(offset);
          owner    = entry_id[a];
          if (entry_valid[a]) begin
            `BSK_INVARIANT(entry_checked[a], entry_ok[a], id_waiting[owner] && id_stream_ref[owner] == stream)
            `BSK_INVARIANT(entry_checked[a], entry_ok[a], id_gap[owner] <= distance && distance < id_gap[owner] + COUNT_W'(id_unread[owner]))
            `BSK_INVARIANT(entry_checked[a], entry_ok[a], COUNT_W'(entry_index[a]) == COUNT_W'(id_read[owner]) + distance - id_gap[owner])
            `BSK_INVARIANT(entry_checked[a], entry_ok[a], BEAT_CNT_W'(entry_index[a]) < id_written[owner])
          end
          if (32'(offset) == 0) begin
            `BSK_INVARIANT(entry_checked[a], entry_ok[a], u_rob.head_valid[stream] == entry_valid[a])
            if (entry_valid[a]) begin
              `BSK_INVARIANT(entry_checked[a], entry_ok[a], u_rob.head_id[stream] == entry_id[a]
                             && u_rob.head_index[stream] == entry_index[a]
                             && u_rob.head_err[stream] == entry_err[a])
            end
          end
          for (int id = 0; id < READ_IDS; id++) begin
            if (id_waiting[id] && id_stream_ref[id] == stream && id_gap[id] <= distance
                && distance < id_gap[id] + COUNT_W'(id_unread[id])
                && COUNT_W'(id_read[id]) + distance - id_gap[id] < COUNT_W'(id_written[id])) begin
              `BSK_INVARIANT(entry_checked[a], entry_ok[a], entry_valid[a] && entry_id[a] == READ_ID_W'(id))
            end
          end
        end
      end
    end

    // Beats after the buffer read
    always_comb begin
      stages_ok = 1'b1;
      if (rst_n) begin
        if (u_rob.sel_valid) begin
          `BSK_INVARIANT(check_stages, stages_ok, id_live[u_rob.sel_id] && id_stream_ref[u_rob.sel_id] == u_rob.sel_stream)
          `BSK_INVARIANT(check_stages, stages_ok, id_gap[u_rob.sel_id] == '0 && id_read[u_rob.sel_id] != '0)
          `BSK_INVARIANT(check_stages, stages_ok, BEAT_CNT_W'(u_rob.sel_index) == id_read[u_rob.sel_id] - BEAT_CNT_W'(1))
          `BSK_INVARIANT(check_stages, stages_ok, u_rob.sel_addr == beat_addr(u_rob.sel_stream, rob_base[u_rob.sel_id],
                                              BEAT_CNT_W'(u_rob.sel_index)))
        end
        if (u_rob.rec_valid) begin
          `BSK_INVARIANT(check_stages, stages_ok, id_live[u_rob.rec_id] && id_stream_ref[u_rob.rec_id] == u_rob.rec_stream)
          `BSK_INVARIANT(check_stages, stages_ok, id_gap[u_rob.rec_id] == '0)
          `BSK_INVARIANT(check_stages, stages_ok, BEAT_CNT_W'(u_rob.rec_index)
                  == id_read[u_rob.rec_id] - BEAT_CNT_W'(1)
                     - BEAT_CNT_W'(u_rob.sel_valid && u_rob.sel_id == u_rob.rec_id))
          `BSK_INVARIANT(check_stages, stages_ok, id_read[u_rob.rec_id] > BEAT_CNT_W'(u_rob.rec_index))
          `BSK_INVARIANT(check_stages, stages_ok, record_ok(u_rob.rec, id_burst[u_rob.rec_id]))
        end
        for (int id = 0; id < READ_IDS; id++) begin
          if (id_live[id] && id_burst[id].tag == watch_tag) begin
            `BSK_INVARIANT(check_stages, stages_ok, watch_issued && watch_id == READ_ID_W'(id) && id_burst[id] == watch_req
                     && id_stream_ref[id] == watch_stream)
          end
        end
        if (u_rob.load_valid && u_rob.load_meta.tag == watch_tag) begin
          `BSK_INVARIANT(check_stages, stages_ok, watch_issued && u_rob.load_stream == watch_stream)
        end
        if (sel_watched) begin
          `BSK_INVARIANT(check_stages, stages_ok, watch_real && !watch_out
                  && watch_ahead == COUNT_W'(out_count[watch_stream]) + COUNT_W'(load_here[watch_stream])
                                    + COUNT_W'(rec_here[watch_stream]))
        end
        if (rec_watched) begin
          `BSK_INVARIANT(check_stages, stages_ok, watch_real && !watch_out
                  && watch_ahead == COUNT_W'(out_count[watch_stream]) + COUNT_W'(load_here[watch_stream]))
        end
        if (u_rob.load_valid && looks_watched(u_rob.load_meta)) begin
          `BSK_INVARIANT(check_stages, stages_ok, watch_real && !watch_out && watch_ahead == COUNT_W'(out_count[watch_stream]))
        end
        for (int s = 0; s < STREAMS; s++) begin
          for (int k = 0; k < OUT_DEPTH; k++) begin
            if (OUT_COUNT_W'(k) < out_count[s]) begin
              if (out_fifo_meta[s][out_slot(out_rd_ptr[s], COUNT_W'(k))].tag == watch_tag) begin
                `BSK_INVARIANT(check_stages, stages_ok, watch_issued && STREAM_W'(s) == watch_stream)
              end
              if (looks_watched(out_fifo_meta[s][out_slot(out_rd_ptr[s], COUNT_W'(k))])) begin
                `BSK_INVARIANT(check_stages, stages_ok, watch_real && !watch_out && watch_ahead == COUNT_W'(k))
              end
            end
          end
        end
        if (direct_valid) begin
          `BSK_INVARIANT(check_stages, stages_ok, shape_ok(direct_req) && (direct_req.kind == CL_DESC || direct_req.kind == CL_QUERY))
          `BSK_INVARIANT(check_stages, stages_ok, direct_req.kind != CL_DESC || direct_req.cluster == '0)
        end
        if (xlated_valid) begin
          `BSK_INVARIANT(check_stages, stages_ok, shape_ok(xlated_req) && (xlated_req.kind == CL_KEY || xlated_req.kind == CL_VALUE))
        end
        if (fill_valid && fill_tag == watch_tag) begin
          `BSK_INVARIANT(check_stages, stages_ok, watch_offered && !watch_issued)
        end
        if (direct_valid && direct_req.tag == watch_tag) begin
          `BSK_INVARIANT(check_stages, stages_ok, watch_offered && !watch_issued)
        end
        if (xlated_valid && xlated_req.tag == watch_tag) begin
          `BSK_INVARIANT(check_stages, stages_ok, watch_offered && !watch_issued)
        end
        if (watch_issued) begin
          `BSK_INVARIANT(check_stages, stages_ok, watch_offered)
        end
      end
    end

    // Watched beat, from issue to release
    logic [COUNT_W-1:0]       watch_before;
    logic [REORDER_IDX_W-1:0] watch_addr;
    logic                     watch_unread;
    logic [OUT_PTR_W-1:0]     watch_slot;

    always_comb begin
      watch_before = pipe_count[watch_stream];
      watch_addr   = beat_addr(watch_stream, rob_base[watch_id], BEAT_CNT_W'(watch_beat));
      watch_unread = watch_ahead >= watch_before;
      watch_slot   = out_slot(out_rd_ptr[watch_stream], watch_ahead);
    end

    always_comb begin
      watch_ok = 1'b1;
      if (rst_n && !watch_issued) begin
        `BSK_INVARIANT(check_watch, watch_ok, !watch_real && !watch_returned && !watch_out && older_open == '0)
      end
      if (rst_n && !watch_real) begin
        `BSK_INVARIANT(check_watch, watch_ok, !watch_returned && !watch_out)
      end
      if (rst_n && watch_out) begin
        `BSK_INVARIANT(check_watch, watch_ok, watch_returned)
        if (id_live[watch_id] && id_burst[watch_id].tag == watch_tag) begin
          `BSK_INVARIANT(check_watch, watch_ok, BEAT_CNT_W'(watch_beat) < id_read[watch_id])
        end
      end
      if (rst_n && watch_issued) begin
        `BSK_INVARIANT(check_watch, watch_ok, watch_req.tag == watch_tag)
        `BSK_INVARIANT(check_watch, watch_ok, watch_real == (REQ_BEATS_W'(watch_beat) < watch_req.beats))
      end
      if (rst_n && watch_real && !watch_out) begin
        if (watch_unread) begin
          `BSK_INVARIANT(check_watch, watch_ok, id_live[watch_id] && id_burst[watch_id] == watch_req)
          `BSK_INVARIANT(check_watch, watch_ok, id_stream_ref[watch_id] == watch_stream)
          `BSK_INVARIANT(check_watch, watch_ok, id_read[watch_id] <= BEAT_CNT_W'(watch_beat))
          `BSK_INVARIANT(check_watch, watch_ok, watch_ahead - watch_before
                  == id_gap[watch_id] + COUNT_W'(watch_beat) - COUNT_W'(id_read[watch_id]))
          `BSK_INVARIANT(check_watch, watch_ok, watch_returned == (BEAT_CNT_W'(watch_beat) < id_returned[watch_id]))
          if (BEAT_CNT_W'(watch_beat) < id_written[watch_id]) begin
            `BSK_INVARIANT(check_watch, watch_ok, entry_err[watch_addr] == watch_err && entry_data[watch_addr] == watch_data)
          end
          `BSK_INVARIANT(check_watch, watch_ok, u_rob.id_faulted[watch_id] == watch_marked)
          if (watch_marked) begin
            `BSK_INVARIANT(check_watch, watch_ok, watch_fault == (BEAT_CNT_W'(u_rob.id_fault_index[watch_id]) == BEAT_CNT_W'(watch_beat)))
          end
          `BSK_INVARIANT(check_watch, watch_ok, arrive_valid_q == u_rob.r_valid)
          if (arrive_valid_q) begin
            `BSK_INVARIANT(check_watch, watch_ok, arrive_id_q == u_rob.r_id && arrive_index_q == BEAT_CNT_W'(u_rob.r_index) && arrive_err_q == u_rob.r_err)
          end
          if (u_rob.r_valid && u_rob.r_id == watch_id && BEAT_CNT_W'(u_rob.r_index) == BEAT_CNT_W'(watch_beat)) begin
            `BSK_INVARIANT(check_watch, watch_ok, u_rob.r_err == watch_err && u_rob.r_data == watch_data)
          end
          for (int id = 0; id < READ_IDS; id++) begin
            if (id_waiting[id] && id_open[id] && id != int'(watch_id)
                && id_stream_ref[id] == watch_stream && id_gap[id] < id_gap[watch_id]) begin
              `BSK_INVARIANT(check_watch, watch_ok, older_open[id])
            end
            if (older_open[id]) begin
              `BSK_INVARIANT(check_watch, watch_ok, id_waiting[id] && id_gap[id] + COUNT_W'(id_unread[id]) <= id_gap[watch_id])
            end
          end
        end else begin
          `BSK_INVARIANT(check_watch, watch_ok, watch_returned && older_open == '0)
          if (id_live[watch_id] && id_burst[watch_id].tag == watch_tag) begin
            `BSK_INVARIANT(check_watch, watch_ok, BEAT_CNT_W'(watch_beat) < id_read[watch_id])
          end
          if (watch_ahead < COUNT_W'(out_count[watch_stream])) begin
            `BSK_INVARIANT(check_watch, watch_ok, watch_meta_ok(out_fifo_meta[watch_stream][watch_slot]))
            `BSK_INVARIANT(check_watch, watch_ok, out_fifo_data[watch_stream][watch_slot] == watch_data)
            if (watch_req.kind == CL_KEY) begin
              `BSK_INVARIANT(check_watch, watch_ok, out_fifo_slots[watch_stream][watch_slot] == expect_slots)
            end
          end else if (load_here[watch_stream] && watch_ahead == COUNT_W'(out_count[watch_stream])) begin
            `BSK_INVARIANT(check_watch, watch_ok, watch_meta_ok(u_rob.load_meta) && u_rob.load_data == watch_data)
            if (watch_req.kind == CL_KEY) begin
              `BSK_INVARIANT(check_watch, watch_ok, slot_rd_data[watch_stream] == expect_slots)
            end
          end else if (rec_here[watch_stream]
                       && watch_ahead == COUNT_W'(out_count[watch_stream]) + COUNT_W'(load_here[watch_stream])) begin
            `BSK_INVARIANT(check_watch, watch_ok, rec_watched && u_rob.rec_id == watch_id)
            `BSK_INVARIANT(check_watch, watch_ok, u_rob.rec_err == watch_err && u_rob.read_data == watch_data)
            `BSK_INVARIANT(check_watch, watch_ok, watch_meta_ok(u_rob.rec_meta))
            if (watch_req.kind == CL_KEY) begin
              `BSK_INVARIANT(check_watch, watch_ok, u_rob.lookup_en[watch_stream]
                             && u_rob.lookup_addr[watch_stream] == expect_slot_addr)
            end
          end else begin
            `BSK_INVARIANT(check_watch, watch_ok, sel_here[watch_stream] && sel_watched && u_rob.sel_id == watch_id)
            `BSK_INVARIANT(check_watch, watch_ok, u_rob.sel_err == watch_err && u_rob.sel_addr == watch_addr)
            `BSK_INVARIANT(check_watch, watch_ok, entry_data[watch_addr] == watch_data)
          end
        end
        for (int id = 0; id < READ_IDS; id++) begin
          if (older_open[id]) begin
            `BSK_INVARIANT(check_watch, watch_ok, id_open[id] && id_live[id] && id != int'(watch_id)
                    && id_stream_ref[id] == watch_stream)
          end
        end
      end
    end

    // Release distance once every older beat is back
    logic watch_head_valid;
    logic watch_head_arriving;
    logic watch_favoured;

    always_comb begin
      watch_head_valid    = entry_valid[REORDER_IDX_W'(32'(watch_stream) * STREAM_BEATS)
                                        + REORDER_IDX_W'(head[watch_stream])];
      watch_head_arriving = u_rob.r_valid && id_stream_ref[u_rob.r_id] == watch_stream
                            && id_gap[u_rob.r_id] == '0
                            && id_read[u_rob.r_id] == id_written[u_rob.r_id];
      watch_favoured      = (STREAMS == 1) || (u_rob.pointer == watch_stream);
    end

    always_comb begin
      progress_ok = 1'b1;
      if (rst_n) begin
        if (!all_back) begin
          `BSK_INVARIANT(check_progress, progress_ok, stuck == '0)
        end else if (out_count[watch_stream] != '0) begin
          `BSK_INVARIANT(check_progress, progress_ok, stuck <= 4'd6 + 4'(ready_low[watch_stream]))
        end else if (load_here[watch_stream]) begin
          `BSK_INVARIANT(check_progress, progress_ok, stuck <= 4'd5)
        end else if (rec_here[watch_stream]) begin
          `BSK_INVARIANT(check_progress, progress_ok, stuck <= 4'd4)
        end else if (sel_here[watch_stream]) begin
          `BSK_INVARIANT(check_progress, progress_ok, stuck <= 4'd3)
        end else if (watch_head_valid) begin
          `BSK_INVARIANT(check_progress, progress_ok, stuck <= (watch_favoured ? 4'd2 : 4'd1))
        end else begin
          `BSK_INVARIANT(check_progress, progress_ok, watch_head_arriving && stuck == '0)
        end
      end
    end

  end

  // ==========================================================================
  // Covers: read ID reuse, buffer wrap and the progress window
  // ==========================================================================

  logic [READ_IDS-1:0]   id_used;
  logic                  watch_reused;
  logic                  watch_wrapped;
  logic [STREAM_IDX_W:0] watch_place;

  assign watch_place = (STREAM_IDX_W + 1)'(issue_rob_base[STREAM_IDX_W-1:0])
                     + (STREAM_IDX_W + 1)'(watch_beat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_used       <= '0;
      watch_reused  <= 1'b0;
      watch_wrapped <= 1'b0;
    end else begin
      if (issue_valid) begin
        id_used[issue_id] <= 1'b1;
      end
      if (watch_take) begin
        watch_reused  <= id_used[issue_id];
        watch_wrapped <= watch_place >= (STREAM_IDX_W + 1)'(STREAM_BEATS);
      end
    end
  end

  // The wrap cover stops at the watched beat's return, because its release
  // waits for every older beat of a full buffer and lies beyond the depth
  always @(posedge clk) begin
    if (rst_n) begin
      cover (watch_out && watch_req.kind == CL_KEY && watch_beat == 4'd2);
      cover (watch_out && watch_req.kind == CL_VALUE && watch_stream == STREAM_W'(STREAMS - 1));
      cover (watch_out && watch_reused);
      cover (watch_returned && watch_wrapped);
      cover (all_back && stuck >= 4'd7);
    end
  end

endmodule

`undef BSK_INVARIANT
