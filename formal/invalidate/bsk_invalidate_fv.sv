// ============================================================================
// bsk_invalidate_fv.sv : no read uses a translation after its invalidate
// ============================================================================

module bsk_invalidate_fv
  import bsk_pkg::*;
#(
    parameter int unsigned LINES     = 2,
    parameter int unsigned FILLS     = 2,
    parameter int unsigned HOLD      = 2,
    parameter bit          DRAIN     = 1'b0,
    parameter int unsigned DRAIN_MAX = 2,
    parameter bit          INVARIANTS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Watched entry, taken while rst_n is low
    input logic [4:0] watch_in,

    // Host: rewrites of the watched entry and invalidate commands
    input logic       rewrite_in,
    input logic       inv_go_in,
    input logic       inv_all_in,
    input logic [6:0] inv_base_in,
    input logic [5:0] inv_count_in,

    // Lookups of the scheduler port and the append port
    input logic [1:0]      req_valid_in,
    input logic [1:0][4:0] req_lpage_in,
    input logic [1:0]      rsp_ready_in,
    input logic [1:0]      release_in,
    input logic [1:0]      release_slot_in,

    // Job stop and fault record sink
    input logic job_start_in,
    input logic job_stop_in,
    input logic fault_ready_in,

    // Block-table memory
    input logic         fill_ready_in,
    input logic         fill_arrive_in,
    input logic         fill_return_in,
    input logic         fill_err_in
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned FILL_W = $clog2(FILLS);
  localparam int unsigned VERSION_W = 4;

  // ==========================================================================
  // Reset and watched entry
  // ==========================================================================

  // One reset cycle at the start, then none. The reset is synchronous, so a
  // longer one ends in the same state.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_cycle);
  end

  logic [4:0] watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= watch_in;
    end
  end

  // The watched entry holds its version as the page number
  function automatic logic [31:0] entry_of(input logic [VERSION_W-1:0] version);
    return {1'b1, 8'd0, 23'(version)};
  endfunction

  // ==========================================================================
  // Translator, one read port and the append port
  // ==========================================================================

  settings_t         settings;
  logic              inv_start;
  logic              inv_all;
  logic [ADDR_W-1:0] inv_base;
  logic [31:0]       inv_count;
  logic              inv_busy;
  logic              inv_done;
  logic [0:0]        idle;
  logic [1:0][15:0]  epoch_count;
  logic              epoch;
  logic              perf_lookup;
  logic              perf_miss;
  logic              fill_arrive;

  bsk_xlate_if   xlate [1] ();
  bsk_xlate_if   append_xlate ();
  bsk_rd_if      fill_rd ();
  bsk_job_if     job [1] ();
  bsk_fault_if   fault ();
  bsk_job_err_if job_err ();

  assign settings = '{
      rd_id_limit: 7'd64,
      burst_cap: 5'd16,
      lookahead: 1'b1,
      tenant_check: 1'b1,
      pool_limit: {1'b1, {PPN_W{1'b0}}},
      weights: '0
  };

  bsk_bt_xlate #(
      .CLUSTERS   (1),
      .RD_PORTS   (1),
      .LINES      (LINES),
      .FILLS      (FILLS),
      .REPLAY_HOLD(HOLD)
  ) u_xlate (
      .clk         (clk),
      .rst_n       (rst_n),
      .settings    (settings),
      .xlate       (xlate),
      .append_xlate(append_xlate),
      .fill_rd     (fill_rd),
      .fill_arrive (fill_arrive),
      .job         (job),
      .fault       (fault),
      .job_err     (job_err),
      .inv_start   (inv_start),
      .inv_all     (inv_all),
      .inv_base    (inv_base),
      .inv_count   (inv_count),
      .inv_busy    (inv_busy),
      .inv_done    (inv_done),
      .idle        (idle),
      .epoch_count (epoch_count),
      .epoch       (epoch),
      .perf_lookup (perf_lookup),
      .perf_miss   (perf_miss)
  );

  assign job[0].start = job_start_in;
  assign job[0].stop  = job_stop_in;
  assign job[0].job   = '0;
  assign fault.ready  = fault_ready_in;

  // ==========================================================================
  // Host: one table of 32 entries at address 0, at most two commands
  // ==========================================================================

  logic [VERSION_W-1:0] version;
  logic [1:0]           commands;
  logic                 command_covers;

  assign inv_start = inv_go_in;
  assign inv_all   = inv_all_in;
  assign inv_base  = ADDR_W'({inv_base_in[6:2], 2'b00});
  assign inv_count = 32'(inv_count_in);

  assign command_covers = inv_all_in
                       || ((inv_count_in != '0) && (7'({watch, 2'b00}) >= {inv_base_in[6:2], 2'b00})
                           && (8'({watch, 2'b00}) <= 8'({inv_base_in[6:2], 2'b00}) + 8'({inv_count_in, 2'b00}) - 8'd1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      version        <= '0;
      commands       <= '0;
    end else begin
      if (rewrite_in) begin
        version <= version + 1'b1;
      end
      commands <= commands + 2'(inv_go_in) - 2'(inv_done);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!inv_go_in || (commands < 2'd2));
      assume (version != '1 || !rewrite_in);
    end
  end

  // Commands in order: covered flag, then the version at the flip
  logic [1:0] queue_covers;
  logic [1:0] queue_started;
  logic [1:0][VERSION_W-1:0] queue_version;
  logic [1:0] queue_count;
  logic [VERSION_W-1:0] floor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_covers  <= '0;
      queue_started <= '0;
      queue_version <= '0;
      queue_count   <= '0;
      floor         <= '0;
    end else begin
      logic [1:0] covers_next;
      logic [1:0] started_next;
      logic [1:0][VERSION_W-1:0] version_next;
      logic [1:0] count_next;
      covers_next  = queue_covers;
      started_next = queue_started;
      version_next = queue_version;
      count_next   = queue_count;

      // Completion of the head raises the floor of a covered entry
      if (inv_done) begin
        if (covers_next[0] && (version_next[0] > floor)) begin
          floor <= version_next[0];
        end
        covers_next[0]  = covers_next[1];
        started_next[0] = started_next[1];
        version_next[0] = version_next[1];
        started_next[1] = 1'b0;
        count_next      = count_next - 2'd1;
      end

      // A flip starts the oldest waiting command. It covers the rewrites
      // made before the flip edge.
      if (u_xlate.u_inv.flip) begin
        if (!started_next[0]) begin
          started_next[0] = 1'b1;
          version_next[0] = version;
        end else begin
          started_next[1] = 1'b1;
          version_next[1] = version;
        end
      end

      if (inv_go_in) begin
        covers_next[count_next[0]]  = command_covers;
        started_next[count_next[0]] = 1'b0;
        count_next                  = count_next + 2'd1;
      end

      queue_covers  <= covers_next;
      queue_started <= started_next;
      queue_version <= version_next;
      queue_count   <= count_next;
    end
  end

  // ==========================================================================
  // Block-table memory: in-order fills, the watched word at its version
  // ==========================================================================

  // As at the read port, a fill reaches the port after its request is taken
  // and in a cycle before it returns, one fill at a time in request order
  logic [FILL_W:0]                 fill_landed;
  logic [FILLS-1:0]                fill_open;
  logic [FILLS-1:0]                fill_epoch;
  logic [FILLS-1:0]                fill_line;
  logic [FILLS-1:0][VERSION_W-1:0] fill_version;
  logic [FILL_W-1:0]               fill_head;
  logic [FILL_W-1:0]               fill_tail;
  logic [FILL_W:0]                 fill_count;
  logic [511:0]                    fill_data;

  assign fill_rd.req_ready = fill_ready_in;
  assign fill_arrive       = fill_arrive_in && (fill_landed < fill_count);
  assign fill_rd.rsp_valid = fill_return_in && (fill_landed != '0);
  assign fill_rd.rsp_err   = fill_err_in;
  assign fill_rd.rsp_last  = 1'b1;
  assign fill_rd.rsp_tag   = '0;

  // Other entries hold version 0, so that they read as valid translations
  always_comb begin
    fill_data = {16{entry_of('0)}};
    if (fill_line[fill_head] == watch[4]) begin
      fill_data[32*watch[3:0]+:32] = entry_of(fill_version[fill_head]);
    end
  end

  assign fill_rd.rsp_data = fill_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_open    <= '0;
      fill_epoch   <= '0;
      fill_line    <= '0;
      fill_version <= '0;
      fill_head    <= '0;
      fill_tail    <= '0;
      fill_count   <= '0;
      fill_landed  <= '0;
    end else begin
      if (fill_rd.req_valid && fill_rd.req_ready) begin
        fill_open[fill_tail]    <= 1'b1;
        fill_epoch[fill_tail]   <= epoch;
        fill_line[fill_tail]    <= fill_rd.req_addr[6];
        fill_version[fill_tail] <= version;
        fill_tail               <= fill_tail + 1'b1;
      end
      if (fill_rd.rsp_valid) begin
        fill_open[fill_head] <= 1'b0;
        fill_head            <= fill_head + 1'b1;
      end
      fill_count <= fill_count + (FILL_W + 1)'(fill_rd.req_valid && fill_rd.req_ready)
                  - (FILL_W + 1)'(fill_rd.rsp_valid);
      fill_landed <= fill_landed + (FILL_W + 1)'(fill_arrive) - (FILL_W + 1)'(fill_rd.rsp_valid);
    end
  end

  // The table lies in the first 128 bytes
  always @(posedge clk) begin
    if (rst_n && fill_rd.req_valid) begin
      assume (fill_rd.req_addr[ADDR_W-1:7] == '0);
    end
  end

  // ==========================================================================
  // Clients: each holds at most two translations until it releases them
  // ==========================================================================

  logic [PORTS-1:0]                           rsp_valid;
  logic [PORTS-1:0]                           rsp_ready;
  logic [PORTS-1:0]                           rsp_fault;
  logic [PORTS-1:0][31:0]                     rsp_entry;
  logic [PORTS-1:0]                           rsp_epoch;
  logic [PORTS-1:0][4:0]                      rsp_lpage;
  logic [PORTS-1:0]                           req_ready;
  logic [PORTS-1:0][SLOTS-1:0]                held;
  logic [PORTS-1:0][SLOTS-1:0]                held_watch;
  logic [PORTS-1:0][SLOTS-1:0][VERSION_W-1:0] held_version;
  logic [PORTS-1:0][SLOTS-1:0]                held_epoch;
  logic [PORTS-1:0]                           release_valid;
  logic [PORTS-1:0]                           release_epoch;

  assign xlate[0].req_valid     = req_valid_in[0];
  assign xlate[0].req_cluster   = '0;
  assign xlate[0].req_bt_base   = '0;
  assign xlate[0].req_lpage     = LPAGE_W'(req_lpage_in[0]);
  assign xlate[0].req_bt_length = 32'd32;
  assign xlate[0].req_tenant    = 8'd0;
  assign xlate[0].req_tag       = 8'(req_lpage_in[0]);
  assign xlate[0].rsp_ready     = rsp_ready[0];
  assign xlate[0].release_valid = release_valid[0];
  assign xlate[0].release_epoch = release_epoch[0];
  assign req_ready[0]           = xlate[0].req_ready;
  assign rsp_valid[0]           = xlate[0].rsp_valid;
  assign rsp_fault[0]           = xlate[0].rsp_fault;
  assign rsp_entry[0]           = xlate[0].rsp_entry;
  assign rsp_epoch[0]           = xlate[0].rsp_epoch;
  assign rsp_lpage[0]           = 5'(xlate[0].rsp_tag);

  assign append_xlate.req_valid     = req_valid_in[1];
  assign append_xlate.req_cluster   = '0;
  assign append_xlate.req_bt_base   = '0;
  assign append_xlate.req_lpage     = LPAGE_W'(req_lpage_in[1]);
  assign append_xlate.req_bt_length = 32'd32;
  assign append_xlate.req_tenant    = 8'd0;
  assign append_xlate.req_tag       = 8'(req_lpage_in[1]);
  assign append_xlate.rsp_ready     = rsp_ready[1];
  assign append_xlate.release_valid = release_valid[1];
  assign append_xlate.release_epoch = release_epoch[1];
  assign req_ready[1]               = append_xlate.req_ready;
  assign rsp_valid[1]               = append_xlate.rsp_valid;
  assign rsp_fault[1]               = append_xlate.rsp_fault;
  assign rsp_entry[1]               = append_xlate.rsp_entry;
  assign rsp_epoch[1]               = append_xlate.rsp_epoch;
  assign rsp_lpage[1]               = 5'(append_xlate.rsp_tag);

  for (genvar p = 0; p < PORTS; p++) begin : g_client
    logic free_slot;
    logic take_slot;
    logic drop_slot;

    assign free_slot        = !held[p][0] || !held[p][1];
    assign take_slot        = held[p][0];
    assign rsp_ready[p]     = rsp_ready_in[p] && free_slot;
    assign drop_slot        = release_slot_in[p];
    assign release_valid[p] = release_in[p] && held[p][drop_slot];
    assign release_epoch[p] = held_epoch[p][drop_slot];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[p]         <= '0;
        held_watch[p]   <= '0;
        held_version[p] <= '0;
        held_epoch[p]   <= '0;
      end else begin
        if (release_valid[p]) begin
          held[p][drop_slot] <= 1'b0;
        end
        if (rsp_valid[p] && rsp_ready[p]) begin
          held[p][take_slot]         <= 1'b1;
          held_watch[p][take_slot]   <= !rsp_fault[p] && (rsp_lpage[p] == watch);
          held_version[p][take_slot] <= VERSION_W'(rsp_entry[p]);
          held_epoch[p][take_slot]   <= rsp_epoch[p];
        end
      end
    end
  end

  // ==========================================================================
  // Property
  // ==========================================================================

  // Once an invalidate covering the watched entry has completed, no client
  // holds, and no port offers, a translation older than the table at its start
  always @(posedge clk) begin
    if (!DRAIN && rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int s = 0; s < SLOTS; s++) begin
          assert (!(held[p][s] && held_watch[p][s] && (held_version[p][s] < floor)));
        end
        assert (!(rsp_valid[p] && !rsp_fault[p] && (rsp_lpage[p] == watch)
                  && (VERSION_W'(rsp_entry[p]) < floor)));
      end
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (!DRAIN && rst_n) begin
      cover (inv_done && (floor != '0));
      cover (rsp_valid[0] && !rsp_fault[0] && (rsp_lpage[0] == watch) && (floor != '0));
      cover (u_xlate.g_port[0].g_sched.u_lookup.s2_late_fault);
      cover (u_xlate.g_port[0].g_sched.u_lookup.s1_catch);
      cover (u_xlate.u_inv.queue_valid == 2'b11);
    end
  end

  // ==========================================================================
  // Drain bound
  // ==========================================================================

  // The drain of the old epoch waits on memory for its fills, on the clients
  // for the translations they hold or have not taken, and on the fault sink.
  // Lookups that the flip replayed belong to the new epoch and hold only the
  // next start. Cycles of a running drain with none of these open are
  // counted.
  logic                       drain_running;
  logic                       drain_waits;
  logic [$clog2(DRAIN_MAX):0] drain_idle;

  assign drain_running = u_xlate.u_inv.run_valid;

  always_comb begin
    drain_waits = fault.valid && !fault.ready;
    for (int f = 0; f < FILLS; f++) begin
      drain_waits = drain_waits || (fill_open[f] && (fill_epoch[f] != epoch));
    end
    for (int p = 0; p < PORTS; p++) begin
      drain_waits = drain_waits || (rsp_valid[p] && !rsp_ready[p] && (rsp_epoch[p] != epoch));
      for (int s = 0; s < SLOTS; s++) begin
        drain_waits = drain_waits || (held[p][s] && (held_epoch[p][s] != epoch));
      end
    end
  end

  // The hold counts down from its length without stopping, and no start
  // happens before it has run out. The harness shortens it to HOLD cycles.
  logic [5:0] hold_q;
  logic       hold_known;

  always_ff @(posedge clk) begin
    hold_q     <= 6'(u_xlate.u_inv.replay_hold);
    hold_known <= rst_n && !u_xlate.inv_replay_wait;
  end

  always @(posedge clk) begin
    if (DRAIN && rst_n) begin
      assert (6'(u_xlate.u_inv.replay_hold) <= 6'(HOLD));
      if (hold_known && (hold_q != '0)) begin
        assert (6'(u_xlate.u_inv.replay_hold) == hold_q - 6'd1);
      end
      assert (!u_xlate.u_inv.flip || (!u_xlate.inv_replay_wait && (u_xlate.u_inv.replay_hold == '0)));
    end
  end

  // A flip that ends one drain starts the next, so the count restarts there
  always_ff @(posedge clk) begin
    if (!rst_n || !drain_running || drain_waits || u_xlate.u_inv.flip) begin
      drain_idle <= '0;
    end else if (drain_idle != '1) begin
      drain_idle <= drain_idle + 1'b1;
    end
  end

  logic drain_waited;

  always_ff @(posedge clk) begin
    if (!rst_n || !drain_running || u_xlate.u_inv.flip) begin
      drain_waited <= 1'b0;
    end else if (drain_waits) begin
      drain_waited <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (DRAIN && rst_n) begin
      assert (!drain_running || (drain_idle < DRAIN_MAX));
      cover (drain_running && (drain_idle == DRAIN_MAX - 1));
      cover (u_xlate.u_inv.run_drained && drain_waited);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // Lookup pipeline of each port: cache stage, response and second register
  logic [PORTS-1:0] stage_valid;
  logic [PORTS-1:0] stage_epoch;
  logic [PORTS-1:0] second_valid;
  logic [PORTS-1:0] second_epoch;
  logic [PORTS-1:0] release_pending;
  logic [PORTS-1:0] release_pending_epoch;
  logic [PORTS-1:0] stage_replayed;
  logic [PORTS-1:0] rsp_replayed;
  logic [PORTS-1:0] second_replayed;
  logic [PORTS-1:0] stage_kept;
  logic [PORTS-1:0] stage_kept_fault;
  logic [PORTS-1:0] accept_valid;
  logic [PORTS-1:0] accept_held;
  logic [PORTS-1:0] accept_kept;
  logic [PORTS-1:0] accept_kept_fault;

  assign stage_valid[0]  = u_xlate.g_port[0].g_sched.u_lookup.s2_valid;
  assign stage_epoch[0]  = u_xlate.g_port[0].g_sched.u_lookup.s2_epoch;
  assign second_valid[0] = u_xlate.g_port[0].g_sched.u_lookup.second_valid;
  assign second_epoch[0] = u_xlate.g_port[0].g_sched.u_lookup.second_epoch;
  assign stage_valid[1]  = u_xlate.g_port[1].g_append.u_lookup.s2_valid;
  assign stage_epoch[1]  = u_xlate.g_port[1].g_append.u_lookup.s2_epoch;
  assign second_valid[1] = u_xlate.g_port[1].g_append.u_lookup.second_valid;
  assign second_epoch[1] = u_xlate.g_port[1].g_append.u_lookup.second_epoch;
  assign stage_replayed[0] = u_xlate.g_port[0].g_sched.u_lookup.s2_replayed;
  assign stage_kept[0]     = u_xlate.g_port[0].g_sched.u_lookup.s2_kept;
  assign stage_replayed[1] = u_xlate.g_port[1].g_append.u_lookup.s2_replayed;
  assign stage_kept[1]     = u_xlate.g_port[1].g_append.u_lookup.s2_kept;
  assign rsp_replayed[0]    = u_xlate.g_port[0].g_sched.u_lookup.r_replayed;
  assign second_replayed[0] = u_xlate.g_port[0].g_sched.u_lookup.second_replayed;
  assign rsp_replayed[1]    = u_xlate.g_port[1].g_append.u_lookup.r_replayed;
  assign second_replayed[1] = u_xlate.g_port[1].g_append.u_lookup.second_replayed;
  assign stage_kept_fault[0] = u_xlate.g_port[0].g_sched.u_lookup.s2_cause != FC_NONE;
  assign stage_kept_fault[1] = u_xlate.g_port[1].g_append.u_lookup.s2_cause != FC_NONE;
  assign accept_held[0]      = u_xlate.g_port[0].g_sched.u_lookup.s1_held;
  assign accept_kept[0]      = u_xlate.g_port[0].g_sched.u_lookup.s1_kept;
  assign accept_held[1]      = u_xlate.g_port[1].g_append.u_lookup.s1_held;
  assign accept_kept[1]      = u_xlate.g_port[1].g_append.u_lookup.s1_kept;

  function automatic logic kept_fault(input logic bound, input logic err, input bt_entry_t fields,
                                      input logic [7:0] tenant);
    return !bound && (err || !fields.valid || (settings.tenant_check && (fields.tenant != tenant))
                      || ((PPN_W + 1)'(fields.ppn) >= settings.pool_limit));
  endfunction

  assign accept_kept_fault[0] = kept_fault(u_xlate.g_port[0].g_sched.u_lookup.s1_bound,
                                           u_xlate.g_port[0].g_sched.u_lookup.s1_kept_err,
                                           u_xlate.g_port[0].g_sched.u_lookup.s1_kept_entry,
                                           u_xlate.g_port[0].g_sched.u_lookup.s1_tenant);
  assign accept_kept_fault[1] = kept_fault(u_xlate.g_port[1].g_append.u_lookup.s1_bound,
                                           u_xlate.g_port[1].g_append.u_lookup.s1_kept_err,
                                           u_xlate.g_port[1].g_append.u_lookup.s1_kept_entry,
                                           u_xlate.g_port[1].g_append.u_lookup.s1_tenant);
  assign release_pending       = u_xlate.release_valid_q;
  assign release_pending_epoch = u_xlate.release_epoch_q;

  // Translations of each epoch: fills, lookups past the accept stage,
  // responses, translations held and releases on their way
  logic [1:0][15:0] epoch_items;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      epoch_items[e] = '0;
      for (int f = 0; f < FILLS; f++) begin
        epoch_items[e] = epoch_items[e] + 16'(fill_open[f] && (fill_epoch[f] == e[0]));
      end
      for (int p = 0; p < PORTS; p++) begin
        epoch_items[e] = epoch_items[e]
                       + 16'(stage_valid[p] && (stage_epoch[p] == e[0]))
                       + 16'(rsp_valid[p] && (rsp_epoch[p] == e[0]))
                       + 16'(second_valid[p] && (second_epoch[p] == e[0]))
                       + 16'(release_pending[p] && (release_pending_epoch[p] == e[0]));
        for (int s = 0; s < SLOTS; s++) begin
          epoch_items[e] = epoch_items[e] + 16'(held[p][s] && (held_epoch[p][s] == e[0]));
        end
      end
    end
  end

  always_comb begin
    if (INVARIANTS && rst_n) begin

      // Epoch counts
      assert (epoch_count[0] == epoch_items[0]);
      assert (epoch_count[1] == epoch_items[1]);
      if (!u_xlate.u_inv.run_valid) begin
        assert (epoch_items[!epoch] == '0);
      end

      // Memory model: open fills run from the head, the landed ones first
      assert (fill_tail == FILL_W'(fill_head + FILL_W'(fill_count)));
      assert (fill_count <= (FILL_W + 1)'(FILLS));
      assert (fill_landed <= fill_count);
      for (int f = 0; f < FILLS; f++) begin
        assert (fill_open[f] == ((FILL_W + 1)'(FILL_W'(FILL_W'(f) - fill_head)) < fill_count));
      end

      // Fill table against the memory model
      assert (u_xlate.fill_rd_ptr == fill_head);
      assert (u_xlate.fill_wr_ptr == fill_tail);
      assert (u_xlate.fill_valid == fill_open);
      assert (u_xlate.fill_count == fill_count + (FILL_W + 1)'(u_xlate.fill_req_valid));
      assert (u_xlate.fill_count <= (FILL_W + 1)'(FILLS));
      assert (u_xlate.fill_land_ptr == FILL_W'(fill_head + FILL_W'(fill_landed)));
      for (int f = 0; f < FILLS; f++) begin
        if (fill_open[f]) begin
          assert (u_xlate.fill_epoch[f] == fill_epoch[f]);
          assert (u_xlate.fill_landed[f]
                  == ((FILL_W + 1)'(FILL_W'(FILL_W'(f) - fill_head)) < fill_landed));
        end
      end

      // Responses leave in order, so an older one is never of a later epoch
      for (int p = 0; p < PORTS; p++) begin
        assert (!second_valid[p] || rsp_valid[p]);
        assert (!(second_valid[p] && (second_epoch[p] != epoch) && (rsp_epoch[p] == epoch)));
      end

      // A replayed or kept lookup sits in the cache stage, a replayed one in
      // the current epoch, since no flip happens before it is answered, and
      // a kept one holds a fault. A replayed answer is of the current epoch
      // too. The responses ahead of a replayed lookup were formed before the
      // flip.
      for (int p = 0; p < PORTS; p++) begin
        assert (!stage_replayed[p] || stage_valid[p]);
        assert (!stage_replayed[p] || (stage_epoch[p] == epoch));
        assert (!(rsp_valid[p] && rsp_replayed[p]) || (rsp_epoch[p] == epoch));
        assert (!(second_valid[p] && second_replayed[p]) || (second_epoch[p] == epoch));
        assert (!stage_kept[p] || stage_valid[p]);
        assert (!stage_kept[p] || stage_kept_fault[p]);
        assert (!accept_held[p] || accept_valid[p]);
        assert (!accept_kept[p] || accept_valid[p]);
        assert (!accept_kept[p] || accept_kept_fault[p]);
        assert (!(stage_replayed[p] && rsp_valid[p] && (rsp_epoch[p] == epoch)));
        assert (!(stage_replayed[p] && second_valid[p] && (second_epoch[p] == epoch)));
      end

      // A lookup of the old epoch sits in the cache stage only in the cycle
      // after a flip, where the drain has counted nothing yet
      if (DRAIN) begin
        for (int p = 0; p < PORTS; p++) begin
          if (stage_valid[p] && (stage_epoch[p] != epoch)) begin
            assert (drain_idle == '0);
          end
        end
      end
    end
  end

  // A drain that ends while a lookup that its flip replayed still waits for
  // its new fill
  always @(posedge clk) begin
    if (DRAIN && rst_n) begin
      cover (u_xlate.u_inv.run_drained && (stage_replayed != '0));
    end
  end

  // ==========================================================================
  // Version bound of each epoch
  // ==========================================================================

  // A covering command raises the bound of the epoch it starts to the
  // version at its flip. Any other flip carries the bound over.
  logic [1:0][VERSION_W-1:0] epoch_bound;
  logic                      flip_covers;

  assign flip_covers = queue_started[0] ? queue_covers[1] : queue_covers[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_bound <= '0;
    end else if (u_xlate.u_inv.flip) begin
      epoch_bound[!epoch] <= flip_covers ? version : epoch_bound[epoch];
    end
  end

  // Lookups and responses of each port, and the watched word in the cache
  logic [PORTS-1:0][ADDR_W-1:0]     accept_addr;
  logic [PORTS-1:0][7:0]            accept_tag;
  logic [PORTS-1:0][ADDR_W-1:0]     stage_addr;
  logic [PORTS-1:0][7:0]            stage_tag;
  logic [PORTS-1:0]                 second_fault;
  logic [PORTS-1:0][31:0]           second_entry;
  logic [PORTS-1:0][7:0]            second_tag;
  logic [PORTS-1:0][7:0]            rsp_tag;

  assign accept_valid[0] = u_xlate.g_port[0].g_sched.u_lookup.s1_valid;
  assign accept_addr[0]  = u_xlate.g_port[0].g_sched.u_lookup.s1_entry_addr;
  assign accept_tag[0]   = u_xlate.g_port[0].g_sched.u_lookup.s1_tag;
  assign stage_addr[0]   = u_xlate.g_port[0].g_sched.u_lookup.s2_entry_addr;
  assign stage_tag[0]    = u_xlate.g_port[0].g_sched.u_lookup.s2_tag;
  assign second_fault[0] = u_xlate.g_port[0].g_sched.u_lookup.second_fault;
  assign second_entry[0] = u_xlate.g_port[0].g_sched.u_lookup.second_entry;
  assign second_tag[0]   = u_xlate.g_port[0].g_sched.u_lookup.second_tag;
  assign rsp_tag[0]      = xlate[0].rsp_tag;
  assign accept_valid[1] = u_xlate.g_port[1].g_append.u_lookup.s1_valid;
  assign accept_addr[1]  = u_xlate.g_port[1].g_append.u_lookup.s1_entry_addr;
  assign accept_tag[1]   = u_xlate.g_port[1].g_append.u_lookup.s1_tag;
  assign stage_addr[1]   = u_xlate.g_port[1].g_append.u_lookup.s2_entry_addr;
  assign stage_tag[1]    = u_xlate.g_port[1].g_append.u_lookup.s2_tag;
  assign second_fault[1] = u_xlate.g_port[1].g_append.u_lookup.second_fault;
  assign second_entry[1] = u_xlate.g_port[1].g_append.u_lookup.second_entry;
  assign second_tag[1]   = u_xlate.g_port[1].g_append.u_lookup.second_tag;
  assign rsp_tag[1]      = append_xlate.rsp_tag;

  logic [VERSION_W-1:0] floor_next;
  logic                 run_valid;
  logic [1:0]           waiting;
  logic [1:0]           waiting_covers_watch;
  logic [1:0]           waiting_first;

  assign run_valid  = u_xlate.u_inv.run_valid;
  assign waiting    = u_xlate.u_inv.queue_valid;
  assign floor_next = (inv_done && queue_covers[0] && (queue_version[0] > floor))
                    ? queue_version[0] : floor;

  // Place in the harness queue of the first waiting command, behind the one
  // completing and the one running
  assign waiting_first = 2'(inv_done) + 2'(run_valid);

  for (genvar w = 0; w < 2; w++) begin : g_waiting
    assign waiting_covers_watch[w] = u_xlate.u_inv.queue_range[w].all
        || (!u_xlate.u_inv.queue_range[w].none
            && (u_xlate.u_inv.queue_range[w].first <= (ADDR_W - 6)'(watch[4]))
            && ((ADDR_W - 5)'(watch[4]) <= u_xlate.u_inv.queue_range[w].last));
  end

  always_comb begin
    if (INVARIANTS && !DRAIN && rst_n) begin

      // Commands: the one done, the one running, those waiting
      assert (commands == queue_count);
      assert (queue_count <= 2'd2);
      assert (queue_count == 2'(waiting[0]) + 2'(waiting[1]) + 2'(run_valid) + 2'(inv_done));
      assert (!waiting[1] || waiting[0]);
      if (inv_done) begin
        assert (queue_started[0]);
        assert (queue_started[1] == run_valid);
      end else begin
        assert (queue_started[0] == run_valid);
        assert (!queue_started[1]);
      end
      for (int w = 0; w < 2; w++) begin
        if (waiting[w] && queue_covers[waiting_first + 2'(w)]) begin
          assert (waiting_covers_watch[w]);
        end
      end

      // Bounds and floor
      assert (epoch_bound[epoch] <= version);
      assert (epoch_bound[!epoch] <= epoch_bound[epoch]);
      assert (floor_next <= epoch_bound[epoch]);
      if (run_valid) begin
        assert (floor_next <= epoch_bound[!epoch]);
      end
      if (queue_started[0] && queue_covers[0]) begin
        assert (queue_version[0] == epoch_bound[(inv_done && run_valid) ? !epoch : epoch]);
      end
      if (queue_started[1] && queue_covers[1]) begin
        assert (queue_version[1] == epoch_bound[epoch]);
      end

      // Cached copies of the watched word
      for (int c = 0; c < 4 * LINES; c++) begin
        if (u_xlate.slot_valid[c] && (u_xlate.slot_line[c] == (ADDR_W - 6)'(watch[4]))
            && (u_xlate.slot_quarter[c] == watch[3:2]) && u_xlate.slot_entry_ok[c][watch[1:0]]) begin
          assert (VERSION_W'(u_xlate.slot_data[c][watch[1:0]]) >= epoch_bound[epoch]);
        end
      end

      // Fills: a current one reads the table after the last flip
      for (int f = 0; f < FILLS; f++) begin
        if (fill_open[f]) begin
          assert (u_xlate.fill_line[f] == (ADDR_W - 6)'(fill_line[f]));
          if (!u_xlate.fill_stale[f]) begin
            assert (fill_epoch[f] == epoch);
            assert (fill_version[f] >= epoch_bound[epoch]);
          end
        end
      end

      // Lookups, responses and held translations
      for (int p = 0; p < PORTS; p++) begin
        if (accept_valid[p]) begin
          assert (accept_addr[p] == ADDR_W'({accept_tag[p][4:0], 2'b00}));
          assert (accept_tag[p][7:5] == '0);
        end
        if (stage_valid[p]) begin
          assert (stage_addr[p] == ADDR_W'({stage_tag[p][4:0], 2'b00}));
          assert (stage_tag[p][7:5] == '0);
        end
        if (rsp_valid[p] && !rsp_fault[p] && (rsp_lpage[p] == watch)) begin
          assert (VERSION_W'(rsp_entry[p]) >= epoch_bound[rsp_epoch[p]]);
        end
        if (second_valid[p] && !second_fault[p] && (5'(second_tag[p]) == watch)) begin
          assert (VERSION_W'(second_entry[p]) >= epoch_bound[second_epoch[p]]);
        end
        for (int s = 0; s < SLOTS; s++) begin
          if (held[p][s] && held_watch[p][s]) begin
            assert (held_version[p][s] >= epoch_bound[held_epoch[p][s]]);
          end
        end
      end
    end
  end

endmodule
