// ============================================================================
// bsk_fetch_complete_fv.sv : every read beat returns once, to its client
// ============================================================================

module bsk_fetch_complete_fv
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
  parameter int unsigned STREAMS = 2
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
  input  logic [RD_ID_W-1:0]           rid_in,
  input  logic [DATA_W-1:0]            rdata_in,
  input  logic [1:0]                   rresp_in,

  // Clients and cluster state per stream
  input  logic [STREAMS-1:0]           key_ready_in,
  input  logic [STREAMS-1:0]           drop_all_in,
  input  logic [STREAMS-1:0]           drop_key_in,

  output logic                         watch_done
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RD_PORTS   = (STREAMS > 1) ? 2 : 1;
  localparam int unsigned STREAM_W   = $clog2(STREAMS > 1 ? STREAMS : 2);
  localparam int unsigned SEQ_W      = 16;
  localparam int unsigned TAG_SEQ_W  = RD_TAG_W - 2;
  localparam int unsigned BEAT_CNT_W = 5;
  localparam int unsigned STALL_MAX  = 2;
  localparam int unsigned STUCK_MAX  = 12;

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
      watch_tag  <= watch_tag_in;
      watch_beat <= watch_beat_in;
      id_limit_setting   <= id_limit_in;
      reset_done <= 1'b0;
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
  logic [RD_ID_W-1:0]   m_axi_arid;
  logic [ADDR_W-1:0]    m_axi_araddr;
  logic [LEN_W-1:0]     m_axi_arlen;
  logic [2:0]           m_axi_arsize;
  logic [1:0]           m_axi_arburst;
  logic [3:0]           m_axi_arcache;
  logic [2:0]           m_axi_arprot;
  logic                 m_axi_rvalid;
  logic                 m_axi_rready;
  logic [RD_ID_W-1:0]   m_axi_rid;
  logic [DATA_W-1:0]    m_axi_rdata;
  logic [1:0]           m_axi_rresp;

  fetch_req_t   [RD_IDS-1:0]                id_req;
  burst_xlate_t [RD_IDS-1:0]                id_xlate;
  logic         [RD_IDS-1:0][STREAM_W-1:0]  id_stream;
  logic         [RD_IDS-1:0][ROB_IDX_W-1:0] id_rob_base;
  logic                                     issue_valid;
  logic         [RD_ID_W-1:0]               issue_id;
  logic                                     id_free_valid;
  logic         [RD_ID_W-1:0]               id_free_id;
  logic                                     rob_free_valid;
  logic         [STREAM_W-1:0]              rob_free_stream;
  logic                                     key_issued_valid;
  logic         [CLUSTER_W-1:0]             key_issued_cluster;
  logic         [RUN_W-1:0]                 key_issued_run;
  logic         [ID_COUNT_W-1:0]            ids_free;
  logic         [STREAMS-1:0][ROB_IDX_W:0]  rob_free;

  bsk_ar_issue #(
    .RD_PORTS(RD_PORTS),
    .STREAMS (STREAMS)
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
    .key_issued_valid  (key_issued_valid),
    .key_issued_cluster(key_issued_cluster),
    .key_issued_run    (key_issued_run),
    .ids_free          (ids_free),
    .rob_free          (rob_free)
  );

  logic                                     epoch_release_valid;
  logic                                     epoch_release_epoch;
  logic         [STREAMS-1:0]               slot_rd_en;
  logic         [STREAMS-1:0][SECTOR_ID_W-1:0] slot_rd_addr;
  logic         [STREAMS-1:0][SLOT_WORD_W-1:0] slot_rd_data;
  logic         [STREAMS-1:0]               out_valid;
  logic         [STREAMS-1:0]               out_ready;
  beat_meta_t   [STREAMS-1:0]               out_meta;
  logic         [STREAMS-1:0][DATA_W-1:0]   out_data;
  logic         [STREAMS-1:0][SLOT_WORD_W-1:0] out_slots;
  logic                                     beat_accepted;

  bsk_rob #(
    .GROUP   (8),
    .STREAMS (STREAMS),
    .STREAM_W(STREAM_W)
  ) u_rob (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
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
    .slot_rd_en         (slot_rd_en),
    .slot_rd_addr       (slot_rd_addr),
    .slot_rd_data       (slot_rd_data),
    .out_valid          (out_valid),
    .out_ready          (out_ready),
    .out_meta           (out_meta),
    .out_data           (out_data),
    .out_slots          (out_slots),
    .beat_accepted      (beat_accepted)
  );

  logic [STREAMS-1:0]                  desc_valid;
  logic [STREAMS-1:0]                  fill_rsp_valid;
  logic [STREAMS-1:0]                  query_valid;
  logic [STREAMS-1:0][DATA_W-1:0]      rsp_data;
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
  logic [STREAMS-1:0]                  error_valid;
  fault_cause_e [STREAMS-1:0]          error_cause;
  logic [STREAMS-1:0][ADDR_W-1:0]      error_addr;
  logic [STREAMS-1:0][LPAGE_W-1:0]     error_lpage;

  for (genvar s = 0; s < STREAMS; s++) begin : g_router
    bsk_beat_router u_router (
      .in_valid      (out_valid[s]),
      .in_ready      (out_ready[s]),
      .in_meta       (out_meta[s]),
      .in_data       (out_data[s]),
      .in_slots      (out_slots[s]),
      .drop_all      (drop_all_in[s]),
      .drop_key      (drop_key_in[s]),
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

  function automatic logic cluster_ok(input logic [CLUSTER_W-1:0] cluster);
    return (32'(cluster) % RD_PORTS == 0) && (32'(cluster) / RD_PORTS < STREAMS);
  endfunction

  function automatic logic shape_ok(input fetch_req_t request);
    return request.beats >= REQ_BEATS_W'(1) && request.beats <= REQ_BEATS_W'(MAX_BURST_BEATS)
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid   <= 1'b0;
      direct_valid <= 1'b0;
      xlated_valid <= 1'b0;
      fill_count   <= '0;
      direct_count <= '0;
      xlated_count <= '0;
    end else begin
      if (!fill_valid || fill_ready) begin
        fill_valid <= fill_go;
        fill_addr  <= fill_addr_in;
        fill_tag   <= {SOURCE_FILL, fill_count};
        fill_count <= fill_count + TAG_SEQ_W'(fill_go);
      end
      if (!direct_valid || direct_ready) begin
        direct_valid     <= direct_go;
        direct_req       <= direct_in;
        direct_req.tag   <= {SOURCE_DIRECT, direct_count};
        direct_count     <= direct_count + TAG_SEQ_W'(direct_go);
      end
      if (!xlated_valid || xlated_ready) begin
        xlated_valid     <= xlated_go;
        xlated_req       <= xlated_in;
        xlated_req.tag   <= {SOURCE_XLATED, xlated_count};
        xlated_xlate     <= xlated_xlate_in;
        xlated_count     <= xlated_count + TAG_SEQ_W'(xlated_go);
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
    end
  end

  // ==========================================================================
  // AXI read memory: any order across IDs, in order within one
  // ==========================================================================

  logic [RD_IDS-1:0]                 id_open;
  logic [RD_IDS-1:0]                 id_at_memory;
  logic [RD_IDS-1:0][BEAT_CNT_W-1:0] id_beats;
  logic [RD_IDS-1:0][BEAT_CNT_W-1:0] id_left;
  logic [RD_IDS-1:0][STREAM_W-1:0]   id_stream_ref;
  logic                              ar_take;
  logic                              r_take;
  logic [BEAT_CNT_W-1:0]             r_index;
  logic                              r_final;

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
    end else begin
      if (issue_valid) begin
        id_open[issue_id]       <= 1'b1;
        id_beats[issue_id]      <= BEAT_CNT_W'(taken.beats);
        id_stream_ref[issue_id] <= taken_stream;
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
  logic [RD_ID_W-1:0]   ar_wait_id;
  logic [ADDR_W-1:0]    ar_wait_addr;
  logic [LEN_W-1:0]     ar_wait_len;
  logic [RD_IDS-1:0]    ar_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= 1'b0;
      ar_sent <= '0;
    end else begin
      ar_wait      <= m_axi_arvalid && !m_axi_arready;
      ar_wait_id   <= m_axi_arid;
      ar_wait_addr <= m_axi_araddr;
      ar_wait_len  <= m_axi_arlen;
      if (issue_valid) begin
        ar_sent[issue_id] <= 1'b0;
      end
      if (ar_take) begin
        ar_sent[m_axi_arid] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (issue_valid) begin
        assert (!id_open[issue_id]);
      end
      if (ar_wait) begin
        assert (m_axi_arvalid && m_axi_arid == ar_wait_id && m_axi_araddr == ar_wait_addr
                && m_axi_arlen == ar_wait_len);
      end
      if (m_axi_arvalid) begin
        assert (id_open[m_axi_arid] && !ar_sent[m_axi_arid] && !id_at_memory[m_axi_arid]);
        assert (BEAT_CNT_W'(m_axi_arlen) + BEAT_CNT_W'(1) == id_beats[m_axi_arid]);
        assert (m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01);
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
  // Watched beat: issue, return and release position
  // ==========================================================================

  logic                 watch_issued;
  logic                 watch_real;
  fetch_req_t           watch_req;
  logic [RD_ID_W-1:0]   watch_id;
  logic [STREAM_W-1:0]  watch_stream;
  logic                 watch_returned;
  logic [DATA_W-1:0]    watch_data;
  logic                 watch_err;
  logic [SEQ_W-1:0]     watch_position;
  logic                 watch_out;
  logic [RD_IDS-1:0]    older_open;

  logic [STREAMS-1:0][SEQ_W-1:0] stream_issued;
  logic [STREAMS-1:0][SEQ_W-1:0] stream_released;
  logic [STREAMS-1:0]            release_take;

  assign release_take = out_valid & out_ready;

  logic watch_take;

  assign watch_take = issue_valid && (taken.tag == watch_tag) && !watch_issued;

  always @(posedge clk) begin
    if (rst_n && issue_valid && watch_issued) begin
      assert (taken.tag != watch_tag);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_issued    <= 1'b0;
      watch_real      <= 1'b0;
      watch_returned  <= 1'b0;
      watch_out       <= 1'b0;
      older_open      <= '0;
      stream_issued   <= '0;
      stream_released <= '0;
    end else begin
      if (issue_valid) begin
        stream_issued[taken_stream] <= stream_issued[taken_stream] + SEQ_W'(taken.beats);
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (release_take[s]) begin
          stream_released[s] <= stream_released[s] + SEQ_W'(1);
        end
      end

      if (watch_take) begin
        watch_issued   <= 1'b1;
        watch_real     <= REQ_BEATS_W'(watch_beat) < taken.beats;
        watch_req      <= taken;
        watch_id       <= issue_id;
        watch_stream   <= taken_stream;
        watch_position <= stream_issued[taken_stream] + SEQ_W'(watch_beat);
        for (int id = 0; id < RD_IDS; id++) begin
          older_open[id] <= id_open[id] && (id_stream_ref[id] == taken_stream);
        end
      end else if (r_take && r_final) begin
        older_open[m_axi_rid] <= 1'b0;
      end

      if (watch_real && !watch_returned && r_take && m_axi_rid == watch_id
          && r_index == BEAT_CNT_W'(watch_beat)) begin
        watch_returned <= 1'b1;
        watch_data     <= m_axi_rdata;
        watch_err      <= (m_axi_rresp == AXI_SLVERR) || (m_axi_rresp == AXI_DECERR);
      end

      for (int s = 0; s < STREAMS; s++) begin
        if (release_take[s] && watch_real && STREAM_W'(s) == watch_stream
            && stream_released[s] == watch_position) begin
          watch_out <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Release checks
  // ==========================================================================

  logic [3:0]        expect_sector;
  logic [PLANE_W:0]  expect_plane_sum;
  logic [PLANE_W-1:0] expect_value_plane;
  logic [STAGE_W:0]  expect_stage_sum;
  logic [STAGE_W-1:0] expect_value_stage;
  logic [TOKEN_W-1:0] expect_token_base;
  logic              expect_job_kind;

  always_comb begin
    expect_sector    = watch_req.sector + watch_beat;
    expect_plane_sum = (PLANE_W + 1)'(watch_req.plane) + (PLANE_W + 1)'(watch_beat);
    expect_stage_sum = (STAGE_W + 1)'(watch_req.stage) + (STAGE_W + 1)'(expect_plane_sum / PLANES);
    expect_value_plane = PLANE_W'(expect_plane_sum % PLANES);
    expect_value_stage = STAGE_W'(expect_stage_sum % V_STAGE_SECTORS);
    expect_token_base  = TOKEN_W'({watch_req.lpage, 6'd0})
                       + (TOKEN_W'(expect_sector) << (watch_req.h128 ? 2 : 3));
    expect_job_kind    = (watch_req.kind == CL_QUERY) || (watch_req.kind == CL_KEY)
                       || (watch_req.kind == CL_VALUE);
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_check
    logic is_watch;
    logic at_position;
    logic expect_drop;

    assign expect_drop = expect_job_kind
                         && (drop_all_in[s] || (drop_key_in[s] && watch_req.kind == CL_KEY));

    assign is_watch    = watch_real && (out_meta[s].tag == watch_tag)
                         && (out_meta[s].run_sector == watch_beat);
    assign at_position = watch_real && (STREAM_W'(s) == watch_stream)
                         && (stream_released[s] == watch_position);

    always @(posedge clk) begin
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
        assert (error_valid[s] == (expect_job_kind && !drop_all_in[s] && watch_err));
        assert (rsp_data[s] == watch_data && rsp_err[s] == watch_err && rsp_tag[s] == watch_tag);

        if (watch_req.kind == CL_KEY) begin
          assert (key_plane[s] == watch_req.plane);
          assert (key_tile[s] == watch_req.tile);
          assert (key_run[s] == watch_req.run);
          assert (key_run_sector[s] == watch_beat);
          assert (key_lookahead[s] == watch_req.lookahead);
          assert (key_token_base[s] == expect_token_base);
          assert (key_slots[s] == slot_word({watch_req.tile, watch_req.lpage[1:0], expect_sector}));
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

  always @(posedge clk) begin
    if (rst_n) begin
      assert (stuck < 4'(STUCK_MAX));
    end
  end

  assign watch_done = watch_out;

  always @(posedge clk) begin
    if (rst_n) begin
      cover (watch_out && watch_req.kind == CL_KEY && watch_beat == 4'd2);
      cover (watch_out && watch_req.kind == CL_VALUE && watch_stream == STREAM_W'(STREAMS - 1));
    end
  end

endmodule
