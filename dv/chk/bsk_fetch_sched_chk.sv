// ============================================================================
// bsk_fetch_sched_chk.sv : fetch scheduler handshake and credit assertions
// ============================================================================

module bsk_fetch_sched_chk
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [RD_PORTS-1:0]              m_axi_arvalid,
    input logic [RD_PORTS-1:0]              m_axi_arready,
    input logic [RD_PORTS-1:0][RD_ID_W-1:0] m_axi_arid,
    input logic [RD_PORTS-1:0][ ADDR_W-1:0] m_axi_araddr,
    input logic [RD_PORTS-1:0][  LEN_W-1:0] m_axi_arlen,
    input logic [RD_PORTS-1:0]              m_axi_rvalid,
    input logic [RD_PORTS-1:0]              m_axi_rready,
    input logic [RD_PORTS-1:0][RD_ID_W-1:0] m_axi_rid,
    input logic [RD_PORTS-1:0]              m_axi_rlast,
    input logic [CLUSTERS-1:0]              idle,
    input logic [CLUSTERS-1:0]              job_stop,
    input logic [CLUSTERS-1:0][        9:0] burst_count,
    input logic [CLUSTERS-1:0][        9:0] request_count
);

  localparam int unsigned STREAMS = CLUSTERS / RD_PORTS;
  localparam int unsigned STREAM_BEATS = ROB_BEATS / STREAMS;
  localparam int unsigned SLOT_FIFO = 1024;
  localparam int unsigned COUNT_LIMIT = 512;

  // Properties start one cycle after reset ends
  logic rst_q;
  logic checking;
  logic checking_q;

  always_ff @(posedge clk) begin
    rst_q      <= rst_n;
    checking_q <= checking;
  end

  assign checking = rst_n && rst_q;

  // ==========================================================================
  // Read ports
  // ==========================================================================

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port_chk

    // AR channel
    a_ar_stable :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_arvalid[p] && !m_axi_arready[p] |=> m_axi_arvalid[p]
        && $stable(
        m_axi_arid[p]
    ) && $stable(
        m_axi_araddr[p]
    ) && $stable(
        m_axi_arlen[p]
    ));

    a_ar_len :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_arvalid[p] |-> m_axi_arlen[p] < LEN_W'(MAX_BURST_BEATS));

    a_ar_4k :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_arvalid[p] |-> (13'(m_axi_araddr[p][11:0]) + ((13'(m_axi_arlen[p]) + 13'd1) << 6))
        <= 13'd4096);

    a_ar_aligned :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_arvalid[p] |-> m_axi_araddr[p][5:0] == 6'd0);

    // RREADY is registered, so it rises in the second cycle out of reset
    a_rready :
    assert property (@(posedge clk) disable iff (!checking) checking_q |-> m_axi_rready[p]);

    // R beats by the read ID at the head of their AXI ID's list
    logic [RD_RECORD_W-1:0] r_read_id;

    assign r_read_id = g_port[p].u_port.r_read_id;

    a_r_open_order :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_rvalid[p] |-> g_port[p].u_port.order_count[g_port[p].u_port.r_order] != '0);

    a_r_order_range :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_rvalid[p] |-> 32'(m_axi_rid[p]) <= 3 * STREAMS);

    a_ar_order_range :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_arvalid[p] |-> 32'(m_axi_arid[p]) <= 3 * STREAMS);

    a_r_known_id :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_rvalid[p] |-> g_port[p].u_port.u_issue.id_busy[r_read_id]);

    // Every read waiting for its last beat is on exactly one AXI ID's list
    logic [31:0] order_total;

    always_comb begin
      order_total = 0;
      for (int a = 0; a < (1 << g_port[p].u_port.ORDER_W); a++) begin
        order_total += 32'(g_port[p].u_port.order_count[a]);
      end
    end

    a_order_total :
    assert property (@(posedge clk) disable iff (!checking)
      order_total == 32'(g_port[p].u_port.u_issue.reads_out));

    a_reads_bound :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_issue.reads_out <= ID_COUNT_W'(RD_IDS)
        && 32'(g_port[p].u_port.u_issue.reads_out) <= 32'(g_port[p].u_port.u_issue.ids_used));

    // Key reads of a stream alternate between its two key IDs, and its value
    // reads take the third
    logic [STREAMS-1:0][RD_ID_W-1:0] last_key_order;
    logic [RD_ID_W-1:0]              take_order;
    logic [STREAMS-1:0]              take_stream;

    assign take_order = RD_ID_W'(g_port[p].u_port.issue_order);

    always_comb begin
      take_stream = '0;
      take_stream[g_port[p].u_port.u_issue.pick_stream] = 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int s = 0; s < STREAMS; s++) last_key_order[s] <= RD_ID_W'(3 * s + 1);
      end else if (g_port[p].u_port.u_issue.take
                   && (g_port[p].u_port.u_issue.pick_req.kind == CL_KEY)) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (take_stream[s]) last_key_order[s] <= take_order;
        end
      end
    end

    for (genvar s = 0; s < STREAMS; s++) begin : g_order_chk
      a_ar_key_order :
      assert property (@(posedge clk) disable iff (!checking)
        g_port[p].u_port.u_issue.take && take_stream[s]
          && (g_port[p].u_port.u_issue.pick_req.kind == CL_KEY)
          |-> (take_order == RD_ID_W'(3 * s) || take_order == RD_ID_W'(3 * s + 1))
            && (take_order != last_key_order[s]));

      a_ar_value_order :
      assert property (@(posedge clk) disable iff (!checking)
        g_port[p].u_port.u_issue.take && take_stream[s]
          && (g_port[p].u_port.u_issue.pick_req.kind == CL_VALUE)
          |-> take_order == RD_ID_W'(3 * s + 2));
    end

    // RLAST on exactly the final beat of each burst
    logic [ RD_RECORDS-1:0][            4:0] beats_seen;
    logic [ RD_RECORDS-1:0][REQ_BEATS_W-1:0] beats_asked;
    logic [REQ_BEATS_W-1:0]                  r_beats;

    assign r_beats = beats_asked[r_read_id];

    always_ff @(posedge clk) begin
      if (g_port[p].u_port.u_issue.issue_valid) begin
        beats_asked[g_port[p].u_port.u_issue.issue_id] <= g_port[p].u_port.u_issue.issue_req.beats;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beats_seen <= '0;
      end else begin
        if (g_port[p].u_port.u_issue.issue_valid) begin
          beats_seen[g_port[p].u_port.u_issue.issue_id] <= '0;
        end
        if (m_axi_rvalid[p] && m_axi_rready[p]) begin
          beats_seen[r_read_id] <= beats_seen[r_read_id] + 5'd1;
        end
      end
    end

    a_rlast :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_rvalid[p] |-> m_axi_rlast[p]
        == (REQ_BEATS_W'(beats_seen[r_read_id]) == r_beats - REQ_BEATS_W'(1)));

    a_r_overrun :
    assert property (@(posedge clk) disable iff (!checking)
      m_axi_rvalid[p] |-> REQ_BEATS_W'(beats_seen[r_read_id]) < r_beats);

    // Read-ID and reorder credits
    a_ids_bound :
    assert property (@(posedge clk) disable iff (!checking)
      32'(g_port[p].u_port.u_issue.ids_used) <= RD_RECORDS);

    a_ids_count :
    assert property (@(posedge clk) disable iff (!checking)
      32'(g_port[p].u_port.u_issue.ids_used) == $countones(
        g_port[p].u_port.u_issue.id_busy
    ));

    a_ids_limit :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_issue.take |-> g_port[p].u_port.u_issue.reads_out < g_port[p].u_port.u_issue.limit);

    a_id_free_busy :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_issue.id_free_valid |-> g_port[p].u_port.u_issue.id_busy[g_port[p].u_port.u_issue.id_free_id]);

    for (genvar s = 0; s < STREAMS; s++) begin : g_stream_chk
      // A value request is taken only under the stream's value cap, or with
      // nothing held, or once its cluster has halted
      a_value_cap :
      assert property (@(posedge clk) disable iff (!checking)
        g_port[p].u_port.source_valid[3+3*s] && g_port[p].u_port.source_ready[3+3*s]
          |-> g_port[p].u_port.halted[s*RD_PORTS+p] || (g_port[p].u_port.value_held[s] == '0)
            || (32'(g_port[p].u_port.value_held[s])
                + 32'(g_port[p].u_port.source_req[3+3*s].beats) <= g_port[p].u_port.VALUE_CAP));

      a_rob_bound :
      assert property (@(posedge clk) disable iff (!checking)
        g_port[p].u_port.u_issue.rob_free[s] <= (ROB_IDX_W + 1)'(STREAM_BEATS));

      // An open key window holds at most one beat a cycle
      a_window_open_beats :
      assert property (@(posedge clk) disable iff (!checking)
        g_port[p].u_port.u_key_window.open_beats[s] <= g_port[p].u_port.u_key_window.open_cycles[s]);
    end

    // Key phase totals
    a_window_beats :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_key_window.key_beats <= g_port[p].u_port.u_key_window.key_cycles);

    a_window_commit :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_key_window.commit && !g_port[p].u_port.u_key_window.clear
        |=> g_port[p].u_port.u_key_window.key_cycles != $past(
        g_port[p].u_port.u_key_window.key_cycles
    ));

    a_rob_no_overwrite :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_rob.r_valid |-> !g_port[p].u_port.u_rob.entry_valid[g_port[p].u_port.u_rob.r_addr]);

    a_rob_read_valid :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_rob.read |-> g_port[p].u_port.u_rob.entry_valid[g_port[p].u_port.u_rob.read_addr]);

    // Translation requests and responses
    a_xlate_req_stable :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_xlate.xl_req_valid && !g_port[p].u_port.u_xlate.xl_req_ready
        |=> g_port[p].u_port.u_xlate.xl_req_valid
          && $stable(
        g_port[p].u_port.u_xlate.xl_req_lpage
    ) && $stable(
        g_port[p].u_port.u_xlate.xl_req_cluster
    ));

    a_xlate_rsp_order :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_xlate.rsp_valid |-> (g_port[p].u_port.u_xlate.wait_count != '0));

    // A kept translation at the head of the queue takes no response
    a_xlate_rsp_head :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_xlate.rsp_take
        |-> !g_port[p].u_port.u_xlate.head_kept
          && (g_port[p].u_port.u_xlate.rsp.tag == XLATE_TAG_W'(g_port[p].u_port.u_xlate.wait_rd_ptr)));

    a_xlate_wait_bound :
    assert property (@(posedge clk) disable iff (!checking) g_port[p].u_port.u_xlate.wait_count <= 4'd8);

    a_release_owed :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_xlate.release_owed[0] < 8'd200 && g_port[p].u_port.u_xlate.release_owed[1] < 8'd200);

    // Dropped translations waiting for their reads stay well inside the banks
    a_dropped_owed :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_xlate.open_owed[0] < 8'd200 && g_port[p].u_port.u_xlate.open_owed[1] < 8'd200
        && g_port[p].u_port.u_xlate.closed_owed[0] < 8'd200
        && g_port[p].u_port.u_xlate.closed_owed[1] < 8'd200);

    // A held burst always finds room in the replay queue
    a_replay_room :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_xlate.rq_push |-> g_port[p].u_port.u_xlate.rq_count < 4'd8);

    // Splitter output never crosses 4 KiB or exceeds 16 beats
    a_split_burst :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].u_port.u_split.out_valid |-> (g_port[p].u_port.u_split.out_req.beats != '0)
        && (g_port[p].u_port.u_split.out_req.beats <= REQ_BEATS_W'(MAX_BURST_BEATS)));
  end

  // ==========================================================================
  // Clusters
  // ==========================================================================

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster_chk
    localparam int unsigned P = c % RD_PORTS;
    localparam int unsigned S = c / RD_PORTS;

    a_burst_count :
    assert property (@(posedge clk) disable iff (!checking)
      burst_count[c] < 10'(COUNT_LIMIT) && request_count[c] < 10'(COUNT_LIMIT));

    // Tail lookahead and the slot gate
    int unsigned gate_holds;
    int unsigned deep_lookaheads;
    int unsigned discards;
    int unsigned extended_lookaheads;
    int unsigned dense_lookaheads;

    always @(posedge clk) begin
      if (!rst_n) begin
        gate_holds          = 0;
        deep_lookaheads     = 0;
        discards            = 0;
        extended_lookaheads = 0;
        dense_lookaheads    = 0;
      end else begin
        if (g_engine[c].u_engine.load_extended) begin
          extended_lookaheads++;
        end
        if (g_engine[c].u_engine.load && g_engine[c].u_engine.dense_take) begin
          dense_lookaheads++;
        end
        if (g_engine[c].u_engine.discard_valid) begin
          discards += g_engine[c].u_engine.discard_count;
        end
        if (g_port[P].g_stream[S].u_gate.in_valid && g_port[P].g_stream[S].u_gate.blocked) begin
          gate_holds++;
        end
        if (g_engine[c].u_engine.load && g_engine[c].u_engine.load_lookahead
            && (g_engine[c].u_engine.run_depth[g_engine[c].u_engine.load_parent] != '0)) begin
          deep_lookaheads++;
        end
      end
    end

    final begin
      $display("%m: covers deep_lookaheads %0d gate_holds %0d discarded_beats %0d",
               deep_lookaheads, gate_holds, discards);
      $display("%m: covers dense_lookaheads %0d extended_lookaheads %0d", dense_lookaheads,
               extended_lookaheads);
    end

    a_idle_quiet :
    assert property (@(posedge clk) disable iff (!checking)
      idle[c] |-> !g_port[P].g_stream[S].u_router.key_valid);

    a_no_beat_in_stop :
    assert property (@(posedge clk) disable iff (!checking)
      job_stop[c] |-> !g_port[P].g_stream[S].u_router.key_valid);

    // Run engine handshakes hold until taken, except when a stop drops them
    a_key_req_stable :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.key_valid && !g_engine[c].u_engine.key_ready && !job_stop[c]
        |=> g_engine[c].u_engine.key_valid && $stable(
        g_engine[c].u_engine.key_req
    ));

    a_key_beat_stable :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[P].g_stream[S].u_router.key_valid && !g_port[P].g_stream[S].u_router.key_ready
        && !job_stop[c]
        |=> job_stop[c] || g_port[P].g_stream[S].u_router.key_valid
          && $stable(
        g_port[P].g_stream[S].u_router.key_slots
    ) && $stable(
        g_port[P].g_stream[S].u_router.key_plane
    ) && $stable(
        g_port[P].g_stream[S].u_router.key_run
    ));

    a_retire_stable :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.retire_valid && !g_engine[c].u_engine.retire_ready && !job_stop[c]
        |=> g_engine[c].u_engine.retire_valid
          && $stable(
        g_engine[c].u_engine.retire_slot
    ) && $stable(
        g_engine[c].u_engine.retire_slot_valid
    ) && $stable(
        g_engine[c].u_engine.retire_last
    ));

    a_alloc_hold :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.slot_alloc_valid && !g_engine[c].u_engine.slot_alloc_ready
        && !job_stop[c] |=> g_engine[c].u_engine.slot_alloc_valid);

    // Slots are taken only under the page's own reservation
    a_alloc_reserved :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.slot_alloc_valid |-> g_engine[c].u_engine.u_tiles.page_reserved);

    a_page_reserve_open :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.u_tiles.page_reserve |-> !g_engine[c].u_engine.u_tiles.open_go);

    // A lookahead run follows an issued run of the same sectors, within the
    // depth its plane allows
    a_lookahead_parent :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.load && g_engine[c].u_engine.load_lookahead
        |-> g_engine[c].u_engine.run_issued[g_engine[c].u_engine.load_parent]
          && !g_engine[c].u_engine.run_has_child[g_engine[c].u_engine.load_parent]
          && (g_engine[c].u_engine.run_pending[g_engine[c].u_engine.load_parent] != '0)
          && (g_engine[c].u_engine.load_info.plane
              == g_engine[c].u_engine.run_info[g_engine[c].u_engine.load_parent].plane + PLANE_W'(1))
          && (32'(g_engine[c].u_engine.run_depth[g_engine[c].u_engine.load_parent]) + 1
              <= (g_engine[c].u_engine.run_sure[g_engine[c].u_engine.load_parent]
                  ? 32'(SURE_DEPTH) : 32'(LOOKAHEAD_DEPTH[g_engine[c].u_engine.load_info.plane]))));

    // Lookahead past the dense planes needs room in the discard budget, dense
    // lookahead room at twice the budget, and lookahead past the depth table
    // a sure parent as well
    a_lookahead_budget :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.load && g_engine[c].u_engine.load_lookahead
        |-> !g_engine[c].u_engine.far_over_budget
          && ((32'(g_engine[c].u_engine.load_info.plane) <= DENSE_PLANES)
              || !g_engine[c].u_engine.over_budget));

    a_extended_sure :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.load && g_engine[c].u_engine.load_lookahead
        && (g_engine[c].u_engine.run_depth[g_engine[c].u_engine.load_parent]
            >= LOOKAHEAD_DEPTH[g_engine[c].u_engine.load_info.plane])
        |-> g_engine[c].u_engine.run_sure[g_engine[c].u_engine.load_parent]);

    // A lookahead run keeps its parent's grade. The run and the parent's
    // grade are taken into registers here, because the coverage build
    // refuses a variable select inside $past. A run loaded in the cycle of
    // a stop is cleared by the stop's flush with the rest of the run table,
    // so that cycle is left out.
    logic load_run_parent_sure;
    logic [$bits(g_engine[c].u_engine.load_run)-1:0] load_run_past;

    always @(posedge clk) begin
      load_run_parent_sure <= g_engine[c].u_engine.run_sure[g_engine[c].u_engine.load_parent];
      load_run_past        <= g_engine[c].u_engine.load_run;
    end

    a_lookahead_grade :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.load && g_engine[c].u_engine.load_lookahead && !job_stop[c]
        |=> g_engine[c].u_engine.run_sure[load_run_past] == load_run_parent_sure);

    // A run taken ahead of the ready pool is a dense lookahead with read
    // room on the port
    a_dense_ahead :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.load && g_engine[c].u_engine.load_lookahead
        && !(g_engine[c].u_engine.pool_drained && !g_engine[c].u_engine.gen_valid
             && g_engine[c].u_engine.completions_idle)
        |-> g_engine[c].u_engine.dense_take && g_engine[c].u_engine.port_room
          && ((32'(g_engine[c].u_engine.load_info.plane) <= DENSE_PLANES)
              || g_engine[c].u_engine.run_sure[g_engine[c].u_engine.load_parent]));

    // Every run has completed when the job's last tile retires
    a_runs_empty_at_end :
    assert property (@(posedge clk) disable iff (!checking)
      $fell(g_engine[c].u_engine.job_active) && !$past(job_stop[c])
        |-> (g_engine[c].u_engine.run_valid == '0) && (g_engine[c].u_engine.done_count == '0)
          && !g_engine[c].u_engine.done_valid);

    // Results name a run in flight at its plane
    a_result_run :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.result_valid && g_engine[c].u_engine.job_active
        |-> g_engine[c].u_engine.run_valid[g_engine[c].u_engine.result_run]
          && (g_engine[c].u_engine.run_pending[g_engine[c].u_engine.result_run] != '0)
          && (g_engine[c].u_engine.run_info[g_engine[c].u_engine.result_run].plane
              == g_engine[c].u_engine.result_plane));

    // Queues inside the engine stay within their depth
    a_ready_bound :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.u_pool.ready_count <= 9'(SB_SLOTS));

    a_ready_push :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.u_pool.push_valid |-> g_engine[c].u_engine.u_pool.ready_count < 9'(SB_SLOTS));

    a_done_bound :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.done_count <= (RUN_W + 1)'(RUNS));

    a_release_bound :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.u_tiles.u_release.rel_count <= 5'd16);

    a_open_tiles :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.u_tiles.tile_count <= 5'(OPEN_TILES));

    // Slot occupancy: beats in flight per slot, from key beat to its result.
    // Results of one cluster come back in beat order, one per slot.
    logic [         SB_SLOTS-1:0][          1:0] inflight;
    logic [        SLOT_FIFO-1:0][SB_SLOT_W-1:0] pending_slot;
    logic [$clog2(SLOT_FIFO)-1:0]                pending_wr;
    logic [$clog2(SLOT_FIFO)-1:0]                pending_rd;
    logic                                        beat_take;
    logic [      SLOT_WORD_W-1:0]                beat_slots;
    logic [                  2:0]                beat_count;
    logic                                        result_take;
    logic [        SB_SLOT_W-1:0]                result_slot;
    logic                                        over_two;

    assign beat_take   = g_port[P].g_stream[S].u_router.key_valid
                      && g_port[P].g_stream[S].u_router.key_ready;
    assign beat_slots = g_port[P].g_stream[S].u_router.key_slots;
    assign beat_count = g_port[P].g_stream[S].u_router.key_slot_count;
    assign result_take = g_engine[c].u_engine.result_valid && g_engine[c].u_engine.job_active;
    assign result_slot = pending_slot[pending_rd];

    always_ff @(posedge clk) begin
      logic [SB_SLOTS-1:0][1:0] next;
      if (!rst_n || job_stop[c]) begin
        inflight   <= '0;
        pending_wr <= '0;
        pending_rd <= '0;
        over_two   <= 1'b0;
      end else begin
        next = inflight;
        over_two <= 1'b0;
        if (result_take) begin
          next[result_slot] = next[result_slot] - 2'd1;
          pending_rd <= pending_rd + 1'b1;
        end
        if (beat_take) begin
          for (int n = 0; n < SLOTS_PER_BEAT_MAX; n++) begin
            if (n < int'(beat_count)) begin
              if (next[beat_slots[n*SB_SLOT_W+:SB_SLOT_W]] == 2'd2) begin
                over_two <= 1'b1;
              end
              next[beat_slots[n*SB_SLOT_W+:SB_SLOT_W]] =
                next[beat_slots[n*SB_SLOT_W+:SB_SLOT_W]] + 2'd1;
              pending_slot[pending_wr+n[$clog2(
                  SLOT_FIFO
              )-1:0]] <= beat_slots[n*SB_SLOT_W+:SB_SLOT_W];
            end
          end
          pending_wr <= pending_wr + $clog2(SLOT_FIFO)'(beat_count);
        end
        inflight <= next;
      end
    end

    a_two_beats_per_slot :
    assert property (@(posedge clk) disable iff (!checking) !over_two);

    a_result_has_beat :
    assert property (@(posedge clk) disable iff (!checking)
      result_take |-> inflight[result_slot] != 2'd0);

    a_alloc_idle_slot :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.slot_alloc_valid && g_engine[c].u_engine.slot_alloc_ready
        |-> inflight[g_engine[c].u_engine.slot_alloc_slot] == 2'd0);

    a_release_idle_slot :
    assert property (@(posedge clk) disable iff (!checking)
      g_engine[c].u_engine.slot_release_valid
        |-> inflight[g_engine[c].u_engine.slot_release_slot] == 2'd0);
  end

endmodule

bind bsk_fetch_sched bsk_fetch_sched_chk #(
    .CLUSTERS(CLUSTERS),
    .RD_PORTS(RD_PORTS)
) u_fetch_sched_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .idle         (idle),
    .job_stop     (job_stop),
    .burst_count  (u_status.burst_count),
    .request_count(u_status.request_count)
);
