// ============================================================================
// tb_fetch_env.sv : one build of the scheduler, translator and memory
// ============================================================================

module tb_fetch_env
  import bsk_pkg::*;
  import tb_fetch_pkg::*;
#(
    parameter int unsigned BUILD  = BUILD_SMALL,
    parameter int unsigned ROUNDS = 18,
    parameter int unsigned STOP_ROUNDS = 12
) (
    input  logic   clk,
    input  longint cycle,
    output logic   done
);

  localparam int unsigned CLUSTERS = build_clusters(BUILD);
  localparam int unsigned RD_PORTS = build_rd_ports(BUILD);
  localparam int unsigned GROUP = build_group(BUILD);

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                            rst_n;
  settings_t                       settings;
  logic      [RD_PORTS-1:0]        m_axi_arvalid;
  logic      [RD_PORTS-1:0]        m_axi_arready;
  logic      [RD_PORTS-1:0][  5:0] m_axi_arid;
  logic      [RD_PORTS-1:0][ 63:0] m_axi_araddr;
  logic      [RD_PORTS-1:0][  7:0] m_axi_arlen;
  logic      [RD_PORTS-1:0][  2:0] m_axi_arsize;
  logic      [RD_PORTS-1:0][  1:0] m_axi_arburst;
  logic      [RD_PORTS-1:0][  3:0] m_axi_arcache;
  logic      [RD_PORTS-1:0][  2:0] m_axi_arprot;
  logic      [RD_PORTS-1:0]        m_axi_rvalid;
  logic      [RD_PORTS-1:0]        m_axi_rready;
  logic      [RD_PORTS-1:0][  5:0] m_axi_rid;
  logic      [RD_PORTS-1:0][511:0] m_axi_rdata;
  logic      [RD_PORTS-1:0][  1:0] m_axi_rresp;
  logic      [RD_PORTS-1:0]        m_axi_rlast;
  logic      [CLUSTERS-1:0]        idle;
  logic      [CLUSTERS-1:0]        xlate_idle;
  logic      [CLUSTERS-1:0][ 31:0] key_beats;
  logic      [CLUSTERS-1:0][ 31:0] value_beats;
  logic                            perf_clear;
  logic      [RD_PORTS-1:0][ 31:0] perf_key_cycles;
  logic      [RD_PORTS-1:0][ 31:0] perf_key_beats;
  logic      [    CLUSTER_W:0]     perf_key_beat;
  logic      [    CLUSTER_W:0]     perf_value_beat;
  logic      [              6:0]   perf_discard_beats;
  logic      [CLUSTERS-1:0]        perf_read_beats;
  logic      [CLUSTERS-1:0]        perf_stopping;
  logic      [         1:0][ 15:0] epoch_count;
  logic                            epoch;

  bsk_rd_if desc_rd ();
  bsk_rd_if fill_rd ();
  bsk_rd_if query_rd[CLUSTERS] ();
  bsk_job_if job[CLUSTERS] ();
  bsk_query_if #(.GROUP(GROUP)) query[CLUSTERS] ();
  bsk_key_beat_if key_beat[CLUSTERS] ();
  bsk_beat_result_if beat_result[CLUSTERS] ();
  bsk_slot_if slot[CLUSTERS] ();
  bsk_retire_if retire[CLUSTERS] ();
  bsk_tile_ctrl_if #(.GROUP(GROUP)) tile_ctrl[CLUSTERS] ();
  bsk_vrun_if vrun[CLUSTERS] ();
  bsk_xlate_if xlate[RD_PORTS] ();
  bsk_append_table_if append_table ();
  bsk_job_err_if fetch_job_err ();
  bsk_job_err_if xlate_job_err ();
  bsk_fault_if fetch_fault ();
  bsk_fault_if xlate_fault ();

  bsk_fetch_sched #(
      .CLUSTERS(CLUSTERS),
      .RD_PORTS(RD_PORTS),
      .GROUP   (GROUP)
  ) u_dut (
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
      .job            (job),
      .query          (query),
      .key_beat       (key_beat),
      .beat_result    (beat_result),
      .slot           (slot),
      .retire         (retire),
      .tile_ctrl      (tile_ctrl),
      .vrun           (vrun),
      .xlate          (xlate),
      .append_table   (append_table),
      .job_err        (fetch_job_err),
      .fault          (fetch_fault),
      .idle           (idle),
      .key_beats      (key_beats),
      .value_beats    (value_beats),
      .xlate_epoch    (epoch),
      .perf_clear     (perf_clear),
      .perf_key_cycles(perf_key_cycles),
      .perf_key_beats (perf_key_beats),
      .perf_key_beat  (perf_key_beat),
      .perf_value_beat(perf_value_beat),
      .perf_discard_beats(perf_discard_beats),
      .perf_read_beats   (perf_read_beats),
      .perf_stopping     (perf_stopping)
  );

  // No append lookups in this bench
  bsk_xlate_if append_xlate ();

  assign append_xlate.req_valid     = 1'b0;
  assign append_xlate.req_cluster   = '0;
  assign append_xlate.req_bt_base   = '0;
  assign append_xlate.req_lpage     = '0;
  assign append_xlate.req_bt_length = '0;
  assign append_xlate.req_tenant    = '0;
  assign append_xlate.req_tag       = '0;
  assign append_xlate.rsp_ready     = 1'b0;
  assign append_xlate.release_valid = 1'b0;
  assign append_xlate.release_epoch = 1'b0;

  logic fill_arrive;

  bsk_bt_xlate #(
      .CLUSTERS(CLUSTERS),
      .RD_PORTS(RD_PORTS)
  ) u_xlate (
      .clk        (clk),
      .rst_n      (rst_n),
      .settings   (settings),
      .xlate      (xlate),
      .append_xlate(append_xlate),
      .fill_rd    (fill_rd),
      .fill_arrive(fill_arrive),
      .job        (job),
      .fault      (xlate_fault),
      .job_err    (xlate_job_err),
      .inv_start  (1'b0),
      .inv_all    (1'b0),
      .inv_base   ('0),
      .inv_count  ('0),
      .inv_busy   (),
      .inv_done   (),
      .idle       (xlate_idle),
      .epoch_count(epoch_count),
      .epoch      (epoch),
      .perf_lookup(),
      .perf_miss  ()
  );

  // ==========================================================================
  // Append in-flight table: episodes that hold runs
  // ==========================================================================

  // An episode offers a header for a cycle, registers one untranslated entry,
  // which holds every run, then translates it to one sector of a page that
  // cluster 0 reads.
  logic                    append_offered;
  logic                    append_valid;
  logic                    append_translated;
  logic        [PPN_W-1:0] append_ppn;
  logic        [      3:0] append_sector;
  longint                  append_since;
  bit                      append_enable;
  int unsigned             append_episodes;

  assign append_table.offered    = append_offered;
  assign append_table.valid      = {{(append_table.ENTRIES - 1) {1'b0}}, append_valid};
  assign append_table.translated = {{(append_table.ENTRIES - 1) {1'b0}}, append_translated};
  assign append_table.kv_base    = {{(append_table.ENTRIES - 1) {64'd0}}, 64'(kv_base(0))};
  assign append_table.ppn        = {{(append_table.ENTRIES - 1) {23'd0}}, append_ppn};
  assign append_table.sector     = {{(append_table.ENTRIES - 1) {4'd0}}, append_sector};

  // A key or value burst of the given physical sector
  function automatic bit burst_covers(longint addr, int beats, int ppn, int sector);
    longint page;
    longint offset;
    int     first;
    int     last;
    int     page_bytes;
    if (addr < kv_base(0) || addr >= kv_base(0) + KV_CLUSTER) return 1'b0;
    for (int h = 0; h < 2; h++) begin
      page_bytes = (h == 0) ? 24576 : 12288;
      page       = (addr - kv_base(0)) / page_bytes;
      offset     = (addr - kv_base(0)) % page_bytes;
      if (page == ppn) begin
        if (offset < page_bytes / 2) begin
          first = int'((offset % (page_bytes / 24)) / 64);
          last  = first + beats - 1;
        end else begin
          first = int'((offset - page_bytes / 2) / 768);
          last  = int'((offset - page_bytes / 2 + 64 * beats - 1) / 768);
        end
        if (sector >= first && sector <= last) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit job_burst(longint addr);
    return addr >= KV_BASE;
  endfunction

  // A translated burst is compared with the table in the cycle AR issue takes
  // it, so the table as it stood before that edge must not hold it
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_append_check
    always @(posedge clk) begin
      if (rst_n && u_dut.g_port[p].u_port.u_issue.take
          && u_dut.g_port[p].u_port.u_issue.take_xlated) begin
        longint addr;
        int     beats;
        addr  = longint'(u_dut.g_port[p].u_port.u_issue.pick_req.addr);
        beats = int'(u_dut.g_port[p].u_port.u_issue.pick_req.beats);
        if (append_offered || (append_valid && !append_translated)) begin
          $error("port %0d: burst at %h issued while an append was offered or untranslated", p,
                 addr);
        end
        if (append_valid && append_translated
            && burst_covers(addr, beats, int'(append_ppn), int'(append_sector))) begin
          $error("port %0d: burst at %h issued over page %0d sector %0d during its append", p,
                 addr, append_ppn, append_sector);
        end
      end
    end
  end

  // Late episodes register their packet when a burst of cluster 0 has been
  // translated but not yet issued, and translate it onto that burst's sector
  int unsigned late_episodes;
  int unsigned late_holds;
  bit          late_active;

  always @(posedge clk) begin
    if (rst_n && late_active && ((u_dut.g_port[0].u_port.u_xlate.out_full
        & ~u_dut.g_port[0].u_port.u_xlate.out_valid) != '0)) begin
      late_holds++;
    end
  end

  initial begin
    append_offered    = 1'b0;
    append_valid      = 1'b0;
    append_translated = 1'b0;
    append_ppn        = '0;
    append_sector     = '0;
    append_since      = 0;
    append_episodes   = 0;
    late_episodes     = 0;
    late_holds        = 0;
    late_active       = 1'b0;
    forever begin
      @(posedge clk);
      if (append_enable && rst_n && u_dut.g_port[0].u_port.u_xlate.s3_valid
          && (u_dut.g_port[0].u_port.u_xlate.s3_req.cluster == '0) && $urandom_range(99, 0) < 2) begin
        int ppn;
        int sector;
        ppn               = int'(u_dut.g_port[0].u_port.u_xlate.s3_ppn);
        sector            = int'(u_dut.g_port[0].u_port.u_xlate.s3_req.sector);
        append_offered    <= 1'b1;
        @(posedge clk);
        append_offered    <= 1'b0;
        append_valid      <= 1'b1;
        append_translated <= 1'b0;
        late_active = 1'b1;
        append_since = cycle;
        repeat ($urandom_range(12, 1)) @(posedge clk);
        append_translated <= 1'b1;
        append_ppn        <= PPN_W'(ppn);
        append_sector     <= 4'(sector);
        append_since = cycle;
        repeat ($urandom_range(200, 20)) @(posedge clk);
        append_valid      <= 1'b0;
        append_translated <= 1'b0;
        late_active = 1'b0;
        append_episodes++;
        late_episodes++;
      end else if (append_enable && rst_n && $urandom_range(999, 0) < 2) begin
        append_valid      <= 1'b1;
        append_translated <= 1'b0;
        append_since = cycle;
        repeat ($urandom_range(300, 20)) @(posedge clk);
        append_translated <= 1'b1;
        append_ppn <= PPN_W'(ppn_of(0, g_cluster[0].u_cluster.table_index, $urandom_range(3, 0)));
        append_sector <= 4'($urandom_range(7, 0));
        append_since = cycle;
        repeat ($urandom_range(600, 20)) @(posedge clk);
        append_valid      <= 1'b0;
        append_translated <= 1'b0;
        append_episodes++;
      end
    end
  end

  // ==========================================================================
  // Faults planted by the clusters
  // ==========================================================================

  logic      [CLUSTERS-1:0] err_inject_valid;
  longint                   err_inject_addr  [CLUSTERS];
  logic      [CLUSTERS-1:0] err_hold;
  logic      [CLUSTERS-1:0] err_second;
  longint                   err_second_addr  [CLUSTERS];
  logic      [CLUSTERS-1:0] err_beat_sent;
  logic      [CLUSTERS-1:0] bad_entry_valid;
  int                       bad_entry_table  [CLUSTERS];
  int                       bad_entry_lpage  [CLUSTERS];
  bad_kind_e                bad_entry_kind   [CLUSTERS];

  function automatic bit error_at(longint addr);
    for (int c = 0; c < CLUSTERS; c++) begin
      if (err_inject_valid[c] && err_inject_addr[c] == addr) return 1'b1;
      if (err_inject_valid[c] && err_second[c] && err_second_addr[c] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Cluster whose held error lies in a burst, or -1
  function automatic int held_error_in(longint addr, int beats);
    for (int c = 0; c < CLUSTERS; c++) begin
      if (err_inject_valid[c] && err_hold[c] && err_inject_addr[c] >= addr
          && err_inject_addr[c] < addr + 64 * beats) begin
        return c;
      end
    end
    return -1;
  endfunction

  // Block-table lines are built from the same mapping the clusters use
  function automatic logic [511:0] memory_beat(longint addr);
    logic      [511:0] data;
    int                cluster;
    int                table_index;
    int                lpage;
    bt_entry_t         entry;
    if (addr >= BT_BASE && addr < BT_BASE + BT_CLUSTER * CLUSTERS) begin
      cluster     = int'((addr - BT_BASE) / BT_CLUSTER);
      table_index = int'(((addr - BT_BASE) % BT_CLUSTER) / BT_TABLE);
      for (int i = 0; i < 16; i++) begin
        lpage = int'((addr % BT_TABLE) / 4) + i;
        entry = entry_value(
            cluster,
            table_index,
            lpage,
            bad_entry_valid[cluster] && bad_entry_table[cluster] == table_index
                            && bad_entry_lpage[cluster] == lpage,
            bad_entry_kind[cluster]
        );
        data[32*i+:32] = entry;
      end
      return data;
    end
    return pattern(addr);
  endfunction

  // ==========================================================================
  // Block-table fills from the translator to port 0's AR channel
  // ==========================================================================

  // Every fill that the port takes must reach the bus, in order
  longint fill_queue[$];

  function automatic bit table_addr(longint addr);
    return addr >= BT_BASE && addr < BT_BASE + BT_CLUSTER * CLUSTERS;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_queue.delete();
    end else begin
      if (m_axi_arvalid[0] && m_axi_arready[0] && table_addr(longint'(m_axi_araddr[0]))) begin
        if (fill_queue.size() == 0 || fill_queue[0] != longint'(m_axi_araddr[0])) begin
          $error("build %0d: fill read at %h, the port took %0s", BUILD, m_axi_araddr[0],
                 (fill_queue.size() == 0) ? "none" : $sformatf("%h next", fill_queue[0]));
        end
        if (fill_queue.size() != 0) void'(fill_queue.pop_front());
      end
      if (fill_rd.req_valid && fill_rd.req_ready) begin
        fill_queue.push_back(longint'(fill_rd.req_addr));
      end
    end
  end

  // Port 0 queues two fills ahead of AR issue, and the translator must not
  // send a third
  logic fill_queue_full;

  assign fill_queue_full = (u_dut.g_port[0].u_port.u_fill_skid.count == 2'd2);

  always @(posedge clk) begin
    if (rst_n && fill_queue_full && fill_rd.req_ready) begin
      $error("build %0d: fill ready while port 0 holds two fills", BUILD);
    end
  end

  // In the fill round port 0 takes no AR for FILL_HOLD_CYCLES from the first
  // fill request. Every line is dropped FILL_DROP_AT cycles into the hold, so
  // the lookups ask for their lines again while the first fills still wait.
  // Descriptor reads are left out of the round, because one waiting for AR
  // issue would hold the lookups of port 0 behind it.
  localparam int unsigned FILL_HOLD_CYCLES = 1000;
  localparam int unsigned FILL_DROP_AT = 200;

  bit          fill_round;
  logic        fill_hold;
  bit          fill_hold_done;
  int unsigned fill_full;
  int unsigned fill_taken;

  initial begin
    fill_hold = 1'b0;
    forever begin
      @(posedge clk);
      if (fill_round && !fill_hold_done && rst_n && u_xlate.fill_issue) begin
        fill_hold_done = 1'b1;
        fill_hold <= 1'b1;
        for (int t = 0; t < FILL_HOLD_CYCLES; t++) begin
          if (fill_rd.req_valid && fill_rd.req_ready) fill_taken++;
          if (fill_queue_full) fill_full++;
          if (t == FILL_DROP_AT) begin
            force u_xlate.inv_start = 1'b1;
            force u_xlate.inv_all = 1'b1;
          end
          @(posedge clk);
          if (t == FILL_DROP_AT) begin
            release u_xlate.inv_start;
            release u_xlate.inv_all;
          end
        end
        fill_hold <= 1'b0;
      end
    end
  end

  // The small build's one lookup pipeline asks for too few lines to fill
  // port 0's queue, so only the large build must see it full
  task automatic check_fill_hold();
    if (RD_PORTS > 1 && fill_full == 0) begin
      $error("build %0d: port 0's fill queue was never full while it was held (%0d fills taken)",
             BUILD, fill_taken);
    end
    $display("build %0d: port 0 held, %0d fills taken, fill queue full for %0d cycles", BUILD,
             fill_taken, fill_full);
  endtask

  // ==========================================================================
  // AXI read memory per port: latency, reordering across IDs, errors
  // ==========================================================================

  bit          perf_mode;
  int          perf_survival;
  int unsigned latency_min;
  int unsigned latency_max;

  // A burst with a held error is answered as soon as its AXI ID allows, and
  // the older reads of other IDs wait HOLD_CYCLES, so its beat waits in the
  // reorder buffer
  localparam int unsigned HOLD_CYCLES = 150;

  logic [RD_PORTS-1:0][CLUSTERS-1:0] err_sent;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_err_sent
    assign err_beat_sent[c] = err_sent[c%RD_PORTS][c];
  end

  // Reads of one ID return in issue order; reads of different IDs may pass
  // each other and interleave
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_memory
    typedef struct {
      int     id;
      longint addr;
      int     beats;
      int     sent;
      longint due;
    } read_t;

    read_t reads[$];
    int    current;

    always @(posedge clk) begin
      if (!rst_n) begin
        reads.delete();
        current = -1;
        m_axi_arready[p] <= 1'b0;
        m_axi_rvalid[p]  <= 1'b0;
        m_axi_rid[p]     <= '0;
        m_axi_rdata[p]   <= '0;
        m_axi_rresp[p]   <= '0;
        m_axi_rlast[p]   <= 1'b0;
        err_sent[p]      <= '0;
      end else begin
        err_sent[p] <= '0;
        // Address channel
        if (m_axi_arvalid[p] && m_axi_arready[p]) begin
          read_t read;
          read.id    = int'(m_axi_arid[p]);
          read.addr  = longint'(m_axi_araddr[p]);
          read.beats = int'(m_axi_arlen[p]) + 1;
          read.sent  = 0;
          read.due   = cycle + $urandom_range(latency_max, latency_min);
          if (held_error_in(read.addr, read.beats) >= 0) begin
            read.due = cycle + 2;
            foreach (reads[i]) begin
              if (reads[i].id != read.id && reads[i].due < cycle + HOLD_CYCLES) begin
                reads[i].due = cycle + HOLD_CYCLES;
              end
            end
          end
          if (m_axi_arsize[p] != 3'd6 || m_axi_arburst[p] != 2'b01) begin
            $error("port %0d: AR with size %0d burst %0d", p, m_axi_arsize[p], m_axi_arburst[p]);
          end
          if (read.beats > 16) $error("port %0d: AR of %0d beats", p, read.beats);
          if (read.addr % 64 != 0) $error("port %0d: AR address %h not aligned", p, read.addr);
          if ((read.addr % 4096) + read.beats * 64 > 4096) begin
            $error("port %0d: AR at %h of %0d beats crosses 4 KiB", p, read.addr, read.beats);
          end
          if (reads.size() >= RD_IDS) $error("port %0d: AR beyond %0d reads outstanding", p, RD_IDS);
          reads.push_back(read);
        end
        m_axi_arready[p] <= !(fill_hold && p == 0)
                         && (perf_mode || $urandom_range(99, 0) < 75);

        // Data channel: the oldest due read of each ID may go next, one beat
        // a cycle. The bandwidth case returns reads whole, oldest first.
        if (m_axi_rvalid[p] && !m_axi_rready[p]) $error("port %0d: RREADY low", p);
        m_axi_rvalid[p] <= 1'b0;
        if (perf_mode || $urandom_range(99, 0) < 92) begin
          int pick[$];
          bit seen[int];
          pick.delete();
          seen.delete();
          foreach (reads[i]) begin
            if (!seen.exists(reads[i].id)) begin
              seen[reads[i].id] = 1;
              if (reads[i].due <= cycle) pick.push_back(i);
            end
          end
          if (pick.size() != 0) begin
            int     n;
            longint addr;
            n = pick[$urandom_range(pick.size()-1, 0)];
            if (perf_mode) begin
              n = pick[0];
              foreach (pick[i]) if (reads[pick[i]].due < reads[n].due) n = pick[i];
              if (current >= 0) begin
                foreach (reads[i]) if (reads[i].sent != 0 && reads[i].id == current) n = i;
              end
            end
            addr = reads[n].addr + 64 * reads[n].sent;
            m_axi_rvalid[p] <= 1'b1;
            m_axi_rid[p]    <= 6'(reads[n].id);
            m_axi_rdata[p]  <= memory_beat(addr);
            m_axi_rresp[p]  <= error_at(addr) ? AXI_SLVERR : AXI_OKAY;
            for (int c = 0; c < CLUSTERS; c++) begin
              if (c % RD_PORTS == p && err_inject_valid[c] && (err_inject_addr[c] == addr
                  || (err_second[c] && err_second_addr[c] == addr))) begin
                err_sent[p][c] <= 1'b1;
              end
            end
            m_axi_rlast[p]  <= (reads[n].sent == reads[n].beats - 1);
            reads[n].sent++;
            current = reads[n].id;
            if (reads[n].sent == reads[n].beats) begin
              reads.delete(n);
              current = -1;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Nothing is offered or accepted while reset is held
  // ==========================================================================

  logic in_reset = 1'b0;

  always @(posedge clk) begin
    in_reset <= !rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n && in_reset) begin
      if (m_axi_arvalid != '0 || m_axi_rready != '0 || desc_rd.req_ready || desc_rd.rsp_valid
          || fill_rd.req_valid || fill_rd.req_ready || fill_rd.rsp_valid || fetch_job_err.valid
          || xlate_job_err.valid || fetch_fault.valid || xlate_fault.valid) begin
        $error("build %0d: shared valid or ready output high in reset", BUILD);
      end
    end
  end

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_reset_check
    always @(posedge clk) begin
      if (!rst_n && in_reset) begin
        if (query_rd[c].req_ready || query_rd[c].rsp_valid || vrun[c].req_ready
            || vrun[c].beat_valid || key_beat[c].valid || slot[c].reserve_valid
            || slot[c].alloc_valid || slot[c].release_valid || retire[c].valid
            || tile_ctrl[c].open_valid) begin
          $error("build %0d: cluster %0d valid or ready output high in reset", BUILD, c);
        end
      end
    end
  end

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_reset_port
    always @(posedge clk) begin
      if (!rst_n && in_reset) begin
        if (xlate[p].req_valid || xlate[p].req_ready || xlate[p].rsp_valid || xlate[p].rsp_ready
            || xlate[p].release_valid) begin
          $error("build %0d: port %0d translation handshake active in reset", BUILD, p);
        end
      end
    end
  end

  // ==========================================================================
  // Invalidates through the translator's internal hook
  // ==========================================================================

  // The command has no register yet, so the bench drives the hook. An
  // invalidate flips the epoch and drops every cached line. The next one
  // starts only after the old epoch has drained.
  bit          inv_enable;
  int unsigned invalidates;
  longint      inv_longest;

  initial begin
    invalidates = 0;
    inv_longest = 0;
    forever begin
      @(posedge clk);
      if (inv_enable && rst_n && $urandom_range(999, 0) < 2) begin
        bit     old_epoch;
        longint started;
        old_epoch = epoch;
        started   = cycle;
        force u_xlate.inv_start = 1'b1;
        force u_xlate.inv_all = 1'b1;
        @(posedge clk);
        release u_xlate.inv_start;
        release u_xlate.inv_all;
        while (rst_n && epoch_count[old_epoch] != 0) begin
          @(posedge clk);
          if (cycle - started > 20000) begin
            $error("build %0d: epoch %0d still counts %0d after 20000 cycles", BUILD, old_epoch,
                   epoch_count[old_epoch]);
            break;
          end
        end
        if (cycle - started > inv_longest) inv_longest = cycle - started;
        invalidates++;
      end
    end
  end

  // A translated burst is issued only while its epoch still counts it
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_epoch_check
    always @(posedge clk) begin
      if (rst_n && u_dut.g_port[p].u_port.u_issue.take && u_dut.g_port[p].u_port.u_issue.take_xlated) begin
        if (epoch_count[u_dut.g_port[p].u_port.u_issue.pick_epoch] == 0) begin
          $error("build %0d: port %0d issues a burst of epoch %0d, which counts nothing", BUILD, p,
                 u_dut.g_port[p].u_port.u_issue.pick_epoch);
        end
      end
    end
  end

  // Read IDs held per port, for the end of the run
  logic [RD_PORTS-1:0][6:0] ids_held;

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_ids
    assign ids_held[p] = u_dut.g_port[p].u_port.u_issue.ids_used;
  end

  // ==========================================================================
  // Clusters
  // ==========================================================================

  logic  [CLUSTERS-1:0] round_done;
  logic                 round_go;
  logic  [CLUSTERS-1:0] lookahead_load;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_lookahead_load
    assign lookahead_load[c] = u_dut.g_engine[c].u_engine.load
        && u_dut.g_engine[c].u_engine.load_lookahead
        && u_dut.g_engine[c].u_engine.run_sure[u_dut.g_engine[c].u_engine.load_parent];
  end
  mode_e                round_mode [CLUSTERS];
  int                   resets;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    localparam int unsigned P = c % RD_PORTS;

    logic fetch_err;
    logic xlate_err;
    logic fetch_fault_take;
    logic xlate_fault_take;

    assign fetch_err = fetch_job_err.valid && (fetch_job_err.cluster == CLUSTER_W'(c));
    assign xlate_err = xlate_job_err.valid && (xlate_job_err.cluster == CLUSTER_W'(c));
    assign fetch_fault_take = fetch_fault.valid && fetch_fault.ready
                           && (fetch_fault.rec.cluster == 8'(c));
    assign xlate_fault_take = xlate_fault.valid && xlate_fault.ready
                           && (xlate_fault.rec.cluster == 8'(c));

    tb_fetch_cluster #(
        .CLUSTER(c),
        .GROUP  (GROUP)
    ) u_cluster (
        .clk             (clk),
        .rst_n           (rst_n),
        .cycle           (cycle),
        .settings        (settings),
        .perf_mode       (perf_mode),
        .perf_survival   (perf_survival),
        .round_go        (round_go),
        .round_mode      (round_mode[c]),
        .resets          (resets),
        .round_done      (round_done[c]),
        .ar_take         (m_axi_arvalid[P] && m_axi_arready[P]),
        .ar_addr         (m_axi_araddr[P]),
        .ar_len          (m_axi_arlen[P]),
        .idle            (idle[c]),
        .xlate_idle      (xlate_idle[c]),
        .key_beats       (key_beats[c]),
        .fetch_err       (fetch_err),
        .fetch_err_status(fetch_job_err.status),
        .xlate_err       (xlate_err),
        .xlate_err_status(xlate_job_err.status),
        .fetch_fault_take(fetch_fault_take),
        .fetch_fault_rec (fetch_fault.rec),
        .xlate_fault_take(xlate_fault_take),
        .xlate_fault_rec (xlate_fault.rec),
        .err_inject_valid(err_inject_valid[c]),
        .err_inject_addr (err_inject_addr[c]),
        .err_hold        (err_hold[c]),
        .err_second      (err_second[c]),
        .err_second_addr (err_second_addr[c]),
        .err_beat_sent   (err_beat_sent[c]),
        .lookahead_load  (lookahead_load[c]),
        .bad_entry_valid (bad_entry_valid[c]),
        .bad_entry_table (bad_entry_table[c]),
        .bad_entry_lpage (bad_entry_lpage[c]),
        .bad_entry_kind  (bad_entry_kind[c]),
        .job             (job[c]),
        .query           (query[c]),
        .key_beat        (key_beat[c]),
        .beat_result     (beat_result[c]),
        .slot            (slot[c]),
        .retire          (retire[c]),
        .tile_ctrl       (tile_ctrl[c]),
        .vrun            (vrun[c]),
        .query_rd        (query_rd[c])
    );
  end

  // ==========================================================================
  // Descriptor reads and fault record acceptance
  // ==========================================================================

  int          desc_pending[$];
  int          desc_beat;
  int unsigned desc_count;
  bit          traffic;

  always @(posedge clk) begin
    if (!rst_n) begin
      // A descriptor read is offered all through reset, so it is taken in the
      // first cycle after reset ends
      desc_rd.req_valid <= 1'b1;
      desc_rd.req_addr  <= DESC_BASE + 128 * 4001;
      desc_rd.req_beats <= 9'd2;
      desc_rd.req_tag   <= 16'd4001;
      desc_pending.delete();
      desc_beat = 0;
      fetch_fault.ready <= 1'b0;
      xlate_fault.ready <= 1'b0;
    end else begin
      fetch_fault.ready <= ($urandom_range(99, 0) < 50);
      xlate_fault.ready <= ($urandom_range(99, 0) < 50);
      if (desc_rd.req_valid && desc_rd.req_ready) begin
        desc_rd.req_valid <= 1'b0;
        desc_pending.push_back(int'(desc_rd.req_tag));
      end
      if (desc_rd.rsp_valid) begin
        if (desc_pending.size() == 0) begin
          $error("descriptor beat without a request");
        end else begin
          longint a;
          a = DESC_BASE + 128 * desc_pending[0];
          if (int'(desc_rd.rsp_tag) != desc_pending[0]) $error("descriptor tag wrong");
          if (desc_rd.rsp_data !== pattern(a + 64 * desc_beat)) $error("descriptor data wrong");
          if (desc_rd.rsp_last != (desc_beat == 1)) $error("descriptor last flag wrong");
          desc_beat++;
          if (desc_beat == 2) begin
            desc_beat = 0;
            void'(desc_pending.pop_front());
            desc_count++;
          end
        end
      end
      if (!desc_rd.req_valid && traffic && !perf_mode && $urandom_range(999, 0) < 3) begin
        int tag;
        tag = $urandom_range(4000, 0);
        desc_rd.req_valid <= 1'b1;
        desc_rd.req_addr  <= DESC_BASE + 128 * tag;
        desc_rd.req_beats <= 9'd2;
        desc_rd.req_tag   <= 16'(tag);
      end
    end
  end

  // ==========================================================================
  // Rounds: every cluster runs one job, settings change between rounds
  // ==========================================================================

  localparam int unsigned STEPS = 18;
  localparam mode_e SEQUENCE[STEPS] = '{
      MODE_NORMAL,
      MODE_NORMAL,
      MODE_STOP_ERROR,
      MODE_KEY_ERROR,
      MODE_NORMAL,
      MODE_STOP,
      MODE_NORMAL,
      MODE_QUERY_ERROR,
      MODE_ENTRY_FAULT,
      MODE_NORMAL,
      MODE_RESET,
      MODE_NORMAL,
      MODE_VALUE_ERROR,
      MODE_TENANT_FAULT,
      MODE_NORMAL,
      MODE_PAGE_FAULT,
      MODE_FILL_ERROR,
      MODE_POOL_FAULT
  };

  // ==========================================================================
  // Key phase windows seen on the bus
  // ==========================================================================

  // A cluster's window runs from its job's first key AR to its last key beat.
  // The counters of a port must equal the union of its clusters' windows and
  // the beats of any client inside it.
  longint win_first         [CLUSTERS];
  longint win_last          [CLUSTERS];
  bit     win_open          [CLUSTERS];
  longint win_spans         [RD_PORTS] [ $];
  longint beat_cycles       [RD_PORTS] [ $];
  int     win_owner         [RD_PORTS] [64] [$];
  longint perf_phase_cycles;
  longint perf_beat_cycles;

  function automatic int key_cluster(longint addr);
    longint page_bytes;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (addr >= kv_base(c) && addr < kv_base(c) + KV_CLUSTER) begin
        page_bytes = window_h128[c] ? 24576 : 12288;
        return ((addr - kv_base(c)) % page_bytes < page_bytes / 2) ? c : -1;
      end
    end
    return -1;
  endfunction

  bit window_h128[CLUSTERS];

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_window_h128
    always @(posedge clk) window_h128[c] = g_cluster[c].u_cluster.cfg_h128;
  end

  function automatic void close_window(int c);
    if (win_open[c]) begin
      win_spans[c%RD_PORTS].push_back(win_first[c]);
      win_spans[c%RD_PORTS].push_back(win_last[c]);
    end
    win_open[c] = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLUSTERS; c++) win_open[c] = 1'b0;
      for (int p = 0; p < RD_PORTS; p++) begin
        win_spans[p].delete();
        beat_cycles[p].delete();
        for (int i = 0; i < 64; i++) win_owner[p][i].delete();
      end
    end else begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (job_start_seen[c]) close_window(c);
      end
      for (int p = 0; p < RD_PORTS; p++) begin
        if (m_axi_arvalid[p] && m_axi_arready[p]) begin
          int c;
          c = key_cluster(longint'(m_axi_araddr[p]));
          for (int b = 0; b <= int'(m_axi_arlen[p]); b++) win_owner[p][m_axi_arid[p]].push_back(c);
          if (c >= 0 && !win_open[c]) begin
            win_open[c]  = 1'b1;
            win_first[c] = cycle;
            win_last[c]  = cycle - 1;
          end
        end
        if (m_axi_rvalid[p] && m_axi_rready[p]) begin
          int c;
          c = (win_owner[p][m_axi_rid[p]].size() != 0) ? win_owner[p][m_axi_rid[p]].pop_front() : -1;
          beat_cycles[p].push_back(cycle);
          if (c >= 0 && win_open[c]) win_last[c] = cycle;
        end
      end
    end
  end

  logic [CLUSTERS-1:0] job_start_seen;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_job_start
    assign job_start_seen[c] = job[c].start;
  end

  // Cycles and beats in the union of the port's closed windows
  task automatic check_windows(int round);
    for (int c = 0; c < CLUSTERS; c++) close_window(c);
    for (int p = 0; p < RD_PORTS; p++) begin
      longint cycles;
      longint beats;
      cycles = 0;
      beats  = 0;
      foreach (beat_cycles[p][i]) begin
        for (int n = 0; n < win_spans[p].size(); n += 2) begin
          if (beat_cycles[p][i] >= win_spans[p][n] && beat_cycles[p][i] <= win_spans[p][n+1]) begin
            beats++;
            break;
          end
        end
      end
      for (longint t = 0; t <= cycle; t++) begin
        for (int n = 0; n < win_spans[p].size(); n += 2) begin
          if (t >= win_spans[p][n] && t <= win_spans[p][n+1]) begin
            cycles++;
            break;
          end
        end
      end
      if (perf_key_cycles[p] > 32'(cycles + 4) || 32'(perf_key_cycles[p] + 4) < 32'(cycles)) begin
        $error("round %0d port %0d: KEY_CYCLES %0d, bus shows %0d", round, p, perf_key_cycles[p],
               cycles);
      end
      if (perf_key_beats[p] > 32'(beats + 4) || 32'(perf_key_beats[p] + 4) < 32'(beats)) begin
        $error("round %0d port %0d: KEY_BEATS %0d, bus shows %0d", round, p, perf_key_beats[p],
               beats);
      end
      $display("round %0d port %0d: key phase %0d cycles, %0d beats", round, p, cycles, beats);
      if (p == 0) begin
        perf_phase_cycles = cycles;
        perf_beat_cycles  = beats;
      end
      win_spans[p].delete();
      beat_cycles[p].delete();
    end
  endtask

  task automatic apply_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    resets++;
    repeat ($urandom_range(4, 1)) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Slot gate holds in the lane hold round
  // ==========================================================================

  // The last round scores slowly and runs lookahead chains on every
  // cluster, each of which must see its slot gate hold a beat
  bit          hold_round;
  int unsigned gate_holds[CLUSTERS];

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_gate_holds
    localparam int unsigned P = c % RD_PORTS;
    localparam int unsigned S = c / RD_PORTS;

    always @(posedge clk) begin
      if (!hold_round) begin
        gate_holds[c] = 0;
      end else if (u_dut.g_port[P].g_stream[S].u_gate.in_valid
                   && u_dut.g_port[P].g_stream[S].u_gate.blocked) begin
        gate_holds[c]++;
      end
    end
  end

  // Lookahead rounds: depth above one with scarce read IDs, and sectors that
  // die under their lookahead runs
  bit          deep_round;
  bit          die_round;
  bit          stop_round;
  int unsigned deep_loads[CLUSTERS];
  int unsigned die_discards[CLUSTERS];

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_lookahead_rounds
    always @(posedge clk) begin
      if (!deep_round && !die_round) begin
        deep_loads[c]   = 0;
        die_discards[c] = 0;
      end else begin
        if (u_dut.g_engine[c].u_engine.load && u_dut.g_engine[c].u_engine.load_lookahead
            && (u_dut.g_engine[c].u_engine.run_depth[u_dut.g_engine[c].u_engine.la_cand] != '0)) begin
          deep_loads[c]++;
        end
        if (u_dut.g_engine[c].u_engine.discard_valid) begin
          die_discards[c] += u_dut.g_engine[c].u_engine.discard_count;
        end
      end
    end
  end

  task automatic check_lookahead_round();
    for (int c = 0; c < CLUSTERS; c++) begin
      if (deep_round && deep_loads[c] == 0) begin
        $error("cluster %0d: no lookahead ran two planes ahead with scarce read IDs", c);
      end
      if (die_round && die_discards[c] == 0) begin
        $error("cluster %0d: no sector died under a lookahead run", c);
      end
      $display("cluster %0d: %0d lookahead runs two planes ahead, %0d beats discarded", c,
               deep_loads[c], die_discards[c]);
    end
  endtask

  task automatic check_gate_holds();
    for (int c = 0; c < CLUSTERS; c++) begin
      if (gate_holds[c] == 0) begin
        $error("cluster %0d: the slot gate held no beat in the lane hold round", c);
      end
      $display("cluster %0d: slot gate held beats for %0d cycles", c, gate_holds[c]);
    end
  endtask

  task automatic run_round(int round);
    bit reset_round;
    settings             = SETTINGS_RESET;
    settings.pool_limit  = (PPN_W + 1)'(POOL_LIMIT);
    settings.lookahead   = $urandom_range(1, 0);
    settings.burst_cap   = ($urandom_range(1, 0) != 0) ? 5'd16 : 5'($urandom_range(16, 0));
    settings.rd_id_limit = ($urandom_range(1, 0) != 0) ? 7'd64 : 7'($urandom_range(64, 1));
    latency_min          = $urandom_range(40, 5);
    latency_max          = latency_min + $urandom_range(160, 0);
    reset_round          = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) begin
      round_mode[c] = SEQUENCE[(round+5*c)%STEPS];
      if (round_mode[c] == MODE_RESET) round_mode[c] = MODE_NORMAL;
    end
    if (SEQUENCE[round%STEPS] == MODE_RESET) begin
      reset_round   = 1'b1;
      round_mode[0] = MODE_RESET;
    end
    append_enable = !perf_mode && (round % 3 != 2);
    inv_enable    = !perf_mode && (round % 2 == 1);
    hold_round    = !perf_mode && (round == int'(ROUNDS));
    deep_round    = !perf_mode && (round == int'(ROUNDS) + 1);
    die_round     = !perf_mode && (round == int'(ROUNDS) + 2);
    stop_round    = !perf_mode && (round > int'(ROUNDS) + 2)
                 && (round <= int'(ROUNDS) + 2 + int'(STOP_ROUNDS));
    fill_round    = !perf_mode && (round == int'(ROUNDS) + 3 + int'(STOP_ROUNDS));
    if (deep_round || die_round) begin
      settings.lookahead   = 1'b1;
      settings.burst_cap   = 5'd16;
      settings.rd_id_limit = deep_round ? 7'(3 * CLUSTERS / RD_PORTS) : 7'd64;
      latency_min          = 40;
      latency_max          = 80;
      append_enable        = 1'b0;
      inv_enable           = 1'b0;
      for (int c = 0; c < CLUSTERS; c++) begin
        round_mode[c] = deep_round ? MODE_DEEP_SCARCE : MODE_DIE_AHEAD;
      end
    end
    // Stops after a few key beats, while lookahead runs are being loaded
    if (stop_round) begin
      settings.lookahead   = 1'b1;
      settings.burst_cap   = 5'd16;
      settings.rd_id_limit = 7'd64;
      latency_min          = 1;
      latency_max          = 300;
      append_enable        = 1'b0;
      inv_enable           = 1'b0;
      for (int c = 0; c < CLUSTERS; c++) begin
        round_mode[c] = MODE_EARLY_STOP;
      end
    end
    // Every cluster reads two table lines while port 0 is held
    if (fill_round) begin
      settings.burst_cap   = 5'd16;
      settings.rd_id_limit = 7'd64;
      latency_min          = 10;
      latency_max          = 60;
      append_enable        = 1'b0;
      inv_enable           = 1'b0;
      fill_hold_done       = 1'b0;
      fill_full            = 0;
      fill_taken           = 0;
      for (int c = 0; c < CLUSTERS; c++) begin
        round_mode[c] = MODE_FILL_HOLD;
      end
    end
    if (hold_round) begin
      settings.lookahead   = 1'b1;
      settings.burst_cap   = 5'd16;
      settings.rd_id_limit = 7'd64;
      latency_min          = 5;
      latency_max          = 20;
      append_enable        = 1'b0;
      inv_enable           = 1'b0;
      for (int c = 0; c < CLUSTERS; c++) begin
        round_mode[c] = MODE_LANE_HOLD;
      end
    end
    if (perf_mode) begin
      settings            = SETTINGS_RESET;
      settings.pool_limit = (PPN_W + 1)'(POOL_LIMIT);
      latency_min         = 200;
      latency_max         = 200;
      round_mode[0]       = MODE_PERF;
    end
    $display("build %0d round %0d: lookahead %0d, cap %0d, ids %0d, latency %0d..%0d", BUILD,
             round, settings.lookahead, settings.burst_cap, settings.rd_id_limit, latency_min,
             latency_max);
    perf_clear <= 1'b1;
    for (int p = 0; p < RD_PORTS; p++) begin
      win_spans[p].delete();
      beat_cycles[p].delete();
    end
    @(posedge clk);
    perf_clear <= 1'b0;
    round_go   <= 1'b1;
    traffic = !fill_round;
    @(posedge clk);
    round_go <= 1'b0;
    repeat (2) @(posedge clk);
    if (reset_round) begin
      repeat ($urandom_range(3000, 10)) @(posedge clk);
      apply_reset();
    end
    while (round_done != '1) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!reset_round) check_windows(round);
    if (hold_round) check_gate_holds();
    if (deep_round || die_round) check_lookahead_round();
    if (fill_round) check_fill_hold();
    hold_round    = 1'b0;
    deep_round    = 1'b0;
    die_round     = 1'b0;
    stop_round    = 1'b0;
    fill_round    = 1'b0;
    traffic       = 1'b0;
    append_enable = 1'b0;
    inv_enable    = 1'b0;
  endtask

  // Beat events count every cluster, also when several take a beat at once
  longint unsigned perf_key_total;
  longint unsigned perf_value_total;
  longint unsigned lane_key_total;
  longint unsigned lane_value_total;

  logic [CLUSTERS-1:0] lane_key_take;
  logic [CLUSTERS-1:0] lane_value_take;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_beat_events
    assign lane_key_take[c]   = key_beat[c].valid && key_beat[c].ready;
    assign lane_value_take[c] = vrun[c].beat_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      perf_key_total   = 0;
      perf_value_total = 0;
      lane_key_total   = 0;
      lane_value_total = 0;
    end else begin
      perf_key_total   += perf_key_beat;
      perf_value_total += perf_value_beat;
      lane_key_total   += $countones(lane_key_take);
      lane_value_total += $countones(lane_value_take);
    end
  end

  initial begin
    int seed;
    seed = $urandom;
    void'($urandom(seed + 104729 * BUILD));
    done              = 1'b0;
    rst_n             = 1'b0;
    round_go          = 1'b0;
    resets            = 0;
    traffic           = 1'b0;
    perf_mode         = 1'b0;
    hold_round        = 1'b0;
    deep_round        = 1'b0;
    die_round         = 1'b0;
    stop_round        = 1'b0;
    fill_round        = 1'b0;
    fill_hold_done    = 1'b0;
    append_enable     = 1'b0;
    inv_enable        = 1'b0;
    perf_survival     = 80;
    perf_phase_cycles = 0;
    perf_beat_cycles  = 0;
    perf_clear        = 1'b0;
    desc_count        = 0;
    settings          = SETTINGS_RESET;
    latency_min       = 10;
    latency_max       = 20;
    for (int c = 0; c < CLUSTERS; c++) round_mode[c] = MODE_NORMAL;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if ($test$plusargs("perf")) begin
      if (BUILD == BUILD_SMALL) begin
        perf_mode = 1'b1;
        if (!$value$plusargs("survival=%d", perf_survival)) perf_survival = 80;
        run_round(0);
        $display("port use in the key phase: %0d of %0d cycles (%0d.%01d%%), survival %0d%%",
                 perf_beat_cycles, perf_phase_cycles, perf_beat_cycles * 100 / perf_phase_cycles,
                 (perf_beat_cycles * 1000 / perf_phase_cycles) % 10, perf_survival);
      end
    end else begin
      for (int round = 0; round <= int'(ROUNDS) + 3 + int'(STOP_ROUNDS); round++) begin
        run_round(round);
      end
    end
    // Every credit and epoch count comes back once the traffic has ended
    repeat (600) @(posedge clk);
    for (int p = 0; p < RD_PORTS; p++) begin
      if (ids_held[p] != 0) begin
        $error("port %0d: %0d read IDs still held", p, ids_held[p]);
      end
    end
    if (perf_key_total != lane_key_total || perf_value_total != lane_value_total) begin
      $error("beat events %0d key and %0d value, the clusters took %0d and %0d", perf_key_total,
             perf_value_total, lane_key_total, lane_value_total);
    end
    if (fill_queue.size() != 0) begin
      $error("build %0d: %0d fills taken by port 0 never reached the bus", BUILD,
             fill_queue.size());
    end
    if (epoch_count[0] != 0 || epoch_count[1] != 0) begin
      $error("epoch counts %0d and %0d after the last job", epoch_count[0], epoch_count[1]);
    end
    if (!$test$plusargs("perf") && (late_episodes == 0 || late_holds == 0)) begin
      $error("no burst was held by a packet registered after its translation (%0d episodes)",
             late_episodes);
    end
    $display(
        "build %0d done: %0d descriptors, %0d append episodes (%0d late, %0d held cycles), %0d invalidates (longest drain %0d cycles) at cycle %0d",
        BUILD, desc_count, append_episodes, late_episodes, late_holds, invalidates, inv_longest,
        cycle);
    done = 1'b1;
  end

endmodule
