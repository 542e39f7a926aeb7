// ============================================================================
// tb_fetch_complete_fv.sv : random read traffic through the fetch harness
// ============================================================================

module tb_fetch_complete_fv;

  import bsk_pkg::*;
  import bsk_fetch_pkg::*;

  localparam int unsigned INSTANCES    = 6;
  localparam int unsigned TRAFFIC      = 3000;
  localparam int unsigned DRAIN        = 400;
  localparam int unsigned WATCH_RANGE  = 12;
  localparam int unsigned STALL_FIRST  = 8;
  localparam int unsigned STALL_RANGE  = 24;
  localparam int unsigned WRAP_BEAT    = 15;

  localparam logic [1:0] SOURCE_XLATED = 2'd3;

  logic            clk;
  logic            rst_n;
  logic            traffic;
  logic [INSTANCES-1:0] watch_done;
  logic [INSTANCES-1:0] watch_real;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Harness instances
  // ==========================================================================

  // Even runs have one stream and odd runs two. Each harness watches one
  // beat, and the cover points of one stream count are merged over its three
  // runs, so every run pair directs its watched beat to other covers. Runs 0
  // and 1 watch beat 2 of a key burst and hold it at memory until every older
  // beat has left, then stall the key client on it for the longest time the
  // harness allows. Runs 2 and 3 watch the last beat of a 16-beat value burst
  // on the last stream. Its source is held until the stream's buffer tail
  // lies within 15 entries of the end, with no other request waiting, so the
  // beat passes the end of the buffer. Runs 4 and 5 stay random throughout.
  for (genvar run = 0; run < INSTANCES; run++) begin : g_run
    localparam int unsigned STREAMS      = (run % 2 == 0) ? 1 : 2;
    localparam int unsigned RD_PORTS     = (STREAMS > 1) ? 2 : 1;
    localparam int unsigned STREAM_BEATS = ROB_BEATS / STREAMS;
    localparam int unsigned TAIL_W       = $clog2(STREAM_BEATS);
    localparam int unsigned LAST_STREAM  = STREAMS - 1;
    localparam bit          STALL        = (run / 2 == 0);
    localparam bit          WRAP         = (run / 2 == 1);

    logic [RD_TAG_W-1:0]  watch_tag_in;
    logic [3:0]           watch_beat_in;
    logic                 fill_go;
    logic [ADDR_W-1:0]    fill_addr_in;
    logic                 direct_go;
    fetch_req_t           direct_in;
    logic                 xlated_go;
    fetch_req_t           xlated_in;
    burst_xlate_t         xlated_xlate_in;
    logic [6:0]           id_limit_in;
    logic                 arready_in;
    logic                 rvalid_in;
    logic [RD_ID_W-1:0]   rid_in;
    logic [DATA_W-1:0]    rdata_in;
    logic [1:0]           rresp_in;
    logic [STREAMS-1:0]   key_ready_in;
    logic [STREAMS-1:0]   drop_all_in;
    logic [STREAMS-1:0]   drop_key_in;
    logic [STREAMS-1:0]   stop_in;
    logic [STREAMS-1:0][1:0] ready_low;

    bsk_fetch_complete_fv #(
      .STREAMS(STREAMS)
    ) u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .watch_tag_in   (watch_tag_in),
      .watch_beat_in  (watch_beat_in),
      .fill_go        (fill_go),
      .fill_addr_in   (fill_addr_in),
      .direct_go      (direct_go),
      .direct_in      (direct_in),
      .xlated_go      (xlated_go),
      .xlated_in      (xlated_in),
      .xlated_xlate_in(xlated_xlate_in),
      .id_limit_in    (id_limit_in),
      .arready_in     (arready_in),
      .rvalid_in      (rvalid_in),
      .rid_in         (rid_in),
      .rdata_in       (rdata_in),
      .rresp_in       (rresp_in),
      .key_ready_in   (key_ready_in),
      .drop_all_in    (drop_all_in),
      .drop_key_in    (drop_key_in),
      .stop_in        (stop_in),
      .watch_done     (watch_done[run])
    );

    assign watch_real[run] = u_fv.watch_real;

    function automatic fetch_req_t random_request(input logic translated);
      fetch_req_t request;
      request           = '0;
      request.beats     = REQ_BEATS_W'(1 + $urandom % MAX_BURST_BEATS);
      request.sector    = 4'($urandom % (17 - int'(request.beats)));
      request.cluster   = CLUSTER_W'(RD_PORTS * ($urandom % STREAMS));
      request.addr      = {$urandom, $urandom} & ~ADDR_W'(63);
      request.last      = 1'($urandom);
      request.lpage     = LPAGE_W'($urandom);
      request.run       = RUN_W'($urandom);
      request.tile      = OPEN_TILE_W'($urandom);
      request.plane     = PLANE_W'($urandom % PLANES);
      request.stage     = STAGE_W'($urandom % V_STAGE_SECTORS);
      request.lookahead = 1'($urandom);
      request.h128      = 1'($urandom);
      if (translated) begin
        request.kind = ($urandom % 3 == 0) ? CL_VALUE : CL_KEY;
      end else begin
        request.kind = ($urandom % 4 == 0) ? CL_DESC : CL_QUERY;
        if (request.kind == CL_DESC) begin
          request.cluster = '0;
        end
      end
      return request;
    endfunction

    function automatic fetch_req_t watched_request();
      fetch_req_t request;
      request = random_request(1'b1);
      if (STALL) begin
        request.kind   = CL_KEY;
        request.beats  = REQ_BEATS_W'(3 + $urandom % (MAX_BURST_BEATS - 2));
        request.sector = 4'($urandom % (17 - int'(request.beats)));
      end else begin
        request.kind    = CL_VALUE;
        request.beats   = REQ_BEATS_W'(MAX_BURST_BEATS);
        request.sector  = '0;
        request.cluster = CLUSTER_W'(RD_PORTS * LAST_STREAM);
      end
      return request;
    endfunction

    // ------------------------------------------------------------------------
    // Watched beat as the harness tracks it
    // ------------------------------------------------------------------------

    logic                  watch_next;
    logic                  watch_waiting;
    logic                  watch_at_out;
    logic                  watch_hold;
    logic [STREAMS-1:0]    watch_lane;

    always_comb begin
      watch_next    = !u_fv.watch_offered && ({SOURCE_XLATED, u_fv.xlated_count} == u_fv.watch_tag);
      watch_waiting = u_fv.watch_real && !u_fv.watch_out;
      watch_at_out  = u_fv.out_valid[u_fv.watch_stream]
                      && u_fv.out_meta[u_fv.watch_stream].tag == u_fv.watch_tag
                      && u_fv.out_meta[u_fv.watch_stream].run_sector == u_fv.watch_beat;
      watch_hold    = STALL && u_fv.watch_real && !u_fv.watch_returned
                      && (u_fv.id_beats[u_fv.watch_id] - u_fv.id_left[u_fv.watch_id]
                          == 5'(u_fv.watch_beat))
                      && u_fv.watch_ahead != '0;
      watch_lane    = '0;
      if (STALL && watch_waiting) begin
        watch_lane[u_fv.watch_stream] = 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Buffer tail of every stream, from the issues, and its value once the
    // requests already held by the three sources have issued
    // ------------------------------------------------------------------------

    logic [STREAMS-1:0][TAIL_W-1:0]               tail;
    int unsigned                                  tail_ahead;
    logic                                         wrap_window;
    logic                                         wrap_quiet;

    always @(posedge clk) begin
      if (!rst_n) begin
        tail <= '0;
      end else if (u_fv.issue_valid) begin
        tail[u_fv.taken_stream] <= TAIL_W'(int'(u_fv.issue_rob_base) + int'(u_fv.taken.beats));
      end
    end

    always_comb begin
      tail_ahead = int'(tail[LAST_STREAM]);
      if (u_fv.fill_valid && LAST_STREAM == 0) begin
        tail_ahead += 1;
      end
      if (u_fv.direct_valid && int'(u_fv.direct_req.cluster) / RD_PORTS == LAST_STREAM) begin
        tail_ahead += int'(u_fv.direct_req.beats);
      end
      if (u_fv.xlated_valid && int'(u_fv.xlated_req.cluster) / RD_PORTS == LAST_STREAM) begin
        tail_ahead += int'(u_fv.xlated_req.beats);
      end
      tail_ahead  = tail_ahead % STREAM_BEATS;
      wrap_window = tail_ahead >= STREAM_BEATS - WRAP_BEAT;
      wrap_quiet  = WRAP && ((watch_next && wrap_window)
                             || (u_fv.watch_offered && !u_fv.watch_issued));
    end

    // ------------------------------------------------------------------------
    // Constants, then traffic that stops before the drain
    // ------------------------------------------------------------------------

    initial begin
      logic [1:0] source;
      int unsigned index;
      source = 2'(1 + $urandom % 3);
      index  = $urandom % WATCH_RANGE;
      if (STALL) begin
        source = SOURCE_XLATED;
        index  = STALL_FIRST + $urandom % STALL_RANGE;
      end else if (WRAP) begin
        source = SOURCE_XLATED;
      end
      watch_tag_in   = {source, 14'(index)};
      watch_beat_in  = STALL ? 4'd2 : WRAP ? 4'(WRAP_BEAT) : 4'($urandom % 4);
      id_limit_in    = 7'(1 + $urandom % RD_IDS);
      fill_go        = 1'b0;
      fill_addr_in   = '0;
      direct_go      = 1'b0;
      direct_in      = random_request(1'b0);
      xlated_go      = 1'b0;
      xlated_in      = random_request(1'b1);
      xlated_xlate_in = '0;
      arready_in     = 1'b0;
      rvalid_in      = 1'b0;
      rid_in         = '0;
      rdata_in       = '0;
      rresp_in       = AXI_OKAY;
      key_ready_in   = '1;
      drop_all_in    = '0;
      drop_key_in    = '0;
      stop_in        = '0;
      ready_low      = '0;
    end

    always @(negedge clk) begin
      int unsigned candidates[$];
      int unsigned chosen;
      candidates.delete();
      fill_go         <= traffic && !wrap_quiet && ($urandom % 16 == 0);
      fill_addr_in    <= {$urandom, $urandom} & ~ADDR_W'(63);
      direct_go       <= traffic && !wrap_quiet && ($urandom % 4 == 0);
      direct_in       <= random_request(1'b0);
      if ((STALL || WRAP) && watch_next) begin
        xlated_go <= traffic && (!WRAP || (wrap_window && !u_fv.fill_valid && !u_fv.direct_valid
                                           && !u_fv.xlated_valid)) && ($urandom % 2 == 0);
        xlated_in <= watched_request();
      end else begin
        xlated_go <= traffic && !wrap_quiet && ($urandom % 2 == 0);
        xlated_in <= random_request(1'b1);
      end
      xlated_xlate_in <= burst_xlate_t'($bits(burst_xlate_t)'($urandom));
      arready_in      <= ($urandom % 4 != 0);
      drop_all_in     <= STREAMS'(($urandom % 32 == 0) ? $urandom : 0) & ~watch_lane;
      drop_key_in     <= STREAMS'(($urandom % 32 == 0) ? $urandom : 0) & ~watch_lane;
      stop_in         <= STREAMS'(($urandom % 8 == 0) ? $urandom : 0);

      // Key clients, at most two cycles without ready. The stalled run keeps
      // ready high from the watched beat's return until it reaches the
      // output, so that both cycles without ready fall on that beat.
      for (int s = 0; s < STREAMS; s++) begin
        logic ready;
        ready = (ready_low[s] >= 2'd2) || ($urandom % 3 != 0);
        if (watch_lane[s] && u_fv.watch_returned) begin
          ready = watch_at_out ? (ready_low[s] >= 2'd2) : 1'b1;
        end
        key_ready_in[s] <= ready;
        ready_low[s]    <= ready ? 2'd0 : ready_low[s] + 2'd1;
      end

      // Memory: any ID with beats left, in order within it
      for (int id = 0; id < RD_IDS; id++) begin
        if (u_fv.id_at_memory[id] && u_fv.id_left[id] != '0
            && !(watch_hold && id == int'(u_fv.watch_id))) begin
          candidates.push_back(id);
        end
      end
      chosen    = (candidates.size() != 0) ? candidates[$urandom % candidates.size()] : 0;
      rvalid_in <= (candidates.size() != 0) && ($urandom % 4 != 0);
      rid_in    <= RD_ID_W'(chosen);
      rdata_in  <= {16{$urandom}};
      if (STALL && u_fv.watch_real && chosen == int'(u_fv.watch_id)) begin
        rresp_in <= AXI_OKAY;
      end else begin
        rresp_in <= ($urandom % 64 == 0) ? AXI_SLVERR : AXI_OKAY;
      end
    end
  end

  // ==========================================================================
  // Reset, traffic, drain and verdict
  // ==========================================================================

  initial begin
    int unsigned delivered;
    int unsigned watched;
    rst_n   = 1'b0;
    traffic = 1'b0;
    @(negedge clk);
    rst_n   = 1'b1;
    traffic = 1'b1;
    repeat (TRAFFIC) @(posedge clk);
    traffic = 1'b0;
    repeat (DRAIN) @(posedge clk);

    delivered = 0;
    watched   = 0;
    for (int run = 0; run < INSTANCES; run++) begin
      watched   += watch_real[run];
      delivered += watch_done[run];
      if (watch_real[run] && !watch_done[run]) begin
        $error("tb_fetch_complete_fv: run %0d lost its watched beat", run);
      end
    end
    if (watched == 0) begin
      $error("tb_fetch_complete_fv: no watched beat was issued");
    end
    $display("tb_fetch_complete_fv: %0d watched beats issued, %0d delivered", watched, delivered);
    $finish;
  end

endmodule
