// ============================================================================
// tb_fetch_complete_fv.sv : random read traffic through the fetch harness
// ============================================================================

module tb_fetch_complete_fv;

  import bsk_pkg::*;
  import bsk_fetch_pkg::*;

  localparam int unsigned INSTANCES         = 6;
  localparam int unsigned TRAFFIC      = 3000;
  localparam int unsigned DRAIN        = 400;
  localparam int unsigned WATCH_RANGE  = 12;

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
  // Harness instances: even runs have one stream, odd runs two
  // ==========================================================================

  for (genvar run = 0; run < INSTANCES; run++) begin : g_run
    localparam int unsigned STREAMS  = (run % 2 == 0) ? 1 : 2;
    localparam int unsigned RD_PORTS = (STREAMS > 1) ? 2 : 1;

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

    // Constants, then traffic that stops before the drain
    initial begin
      logic [1:0] source;
      source         = 2'(1 + $urandom % 3);
      watch_tag_in   = {source, 14'($urandom % WATCH_RANGE)};
      watch_beat_in  = 4'($urandom % 4);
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
      ready_low      = '0;
    end

    always @(negedge clk) begin
      int unsigned candidates[$];
      candidates.delete();
      fill_go         <= traffic && ($urandom % 16 == 0);
      fill_addr_in    <= {$urandom, $urandom} & ~ADDR_W'(63);
      direct_go       <= traffic && ($urandom % 4 == 0);
      direct_in       <= random_request(1'b0);
      xlated_go       <= traffic && ($urandom % 2 == 0);
      xlated_in       <= random_request(1'b1);
      xlated_xlate_in <= burst_xlate_t'($bits(burst_xlate_t)'($urandom));
      arready_in      <= ($urandom % 4 != 0);
      drop_all_in     <= STREAMS'(($urandom % 32 == 0) ? $urandom : 0);
      drop_key_in     <= STREAMS'(($urandom % 32 == 0) ? $urandom : 0);
      for (int s = 0; s < STREAMS; s++) begin
        logic ready;
        ready = (ready_low[s] >= 2'd2) || ($urandom % 3 != 0);
        key_ready_in[s] <= ready;
        ready_low[s]    <= ready ? 2'd0 : ready_low[s] + 2'd1;
      end

      // Memory: any ID with beats left, in order within it
      for (int id = 0; id < RD_IDS; id++) begin
        if (u_fv.id_at_memory[id] && u_fv.id_left[id] != '0) begin
          candidates.push_back(id);
        end
      end
      rvalid_in <= (candidates.size() != 0) && ($urandom % 4 != 0);
      rid_in    <= (candidates.size() != 0) ? RD_ID_W'(candidates[$urandom % candidates.size()]) : '0;
      rdata_in  <= {16{$urandom}};
      rresp_in  <= ($urandom % 64 == 0) ? AXI_SLVERR : AXI_OKAY;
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
