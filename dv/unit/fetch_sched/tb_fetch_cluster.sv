// ============================================================================
// tb_fetch_cluster.sv : per-cluster models and jobs of the fetch testbench
// ============================================================================

module tb_fetch_cluster
  import bsk_pkg::*;
  import tb_fetch_pkg::*;
#(
    parameter int unsigned CLUSTER     = 0,
    parameter int unsigned GROUP       = 8,
    parameter int unsigned JOB_LIMIT   = 150000,
    parameter int unsigned DRAIN_LIMIT = 3000
) (
    input logic      clk,
    input logic      rst_n,
    input longint    cycle,
    input settings_t settings,
    input bit        perf_mode,
    input int        perf_survival,

    // Rounds of jobs from the environment
    input  logic  round_go,
    input  mode_e round_mode,
    input  int    resets,
    output logic  round_done,

    // Bursts accepted on the cluster's read port
    input logic        ar_take,
    input logic [63:0] ar_addr,
    input logic [ 7:0] ar_len,

    // Scheduler and translator state for this cluster
    input logic              idle,
    input logic              xlate_idle,
    input logic       [31:0] key_beats,
    input logic              fetch_err,
    input status_e           fetch_err_status,
    input logic              xlate_err,
    input status_e           xlate_err_status,
    input logic              fetch_fault_take,
    input fault_rec_t        fetch_fault_rec,
    input logic              xlate_fault_take,
    input fault_rec_t        xlate_fault_rec,

    // Faults planted in memory
    output logic      err_inject_valid,
    output longint    err_inject_addr,
    output logic      err_hold,
    output logic      err_second,
    output longint    err_second_addr,
    input  logic      err_beat_sent,

    // A lookahead run of a sure parent is being loaded
    input logic lookahead_load,
    output logic      bad_entry_valid,
    output int        bad_entry_table,
    output int        bad_entry_lpage,
    output bad_kind_e bad_entry_kind,

    bsk_job_if.ctrl          job,
    bsk_query_if.loader      query,
    bsk_key_beat_if.lanes    key_beat,
    bsk_beat_result_if.lanes beat_result,
    bsk_slot_if.sb           slot,
    bsk_retire_if.sb         retire,
    bsk_tile_ctrl_if.thr     tile_ctrl,
    bsk_vrun_if.vu           vrun,
    bsk_rd_if.client         query_rd
);

  localparam int unsigned TPS = LANES / GROUP;

  // ==========================================================================
  // Job configuration
  // ==========================================================================

  mode_e        mode;
  bit           job_running;
  int unsigned  job_count;
  int unsigned  job_tag;
  int           table_index;
  int unsigned  cfg_visible;
  bit           cfg_h128;
  int unsigned  cfg_tokens_per_sector;
  int unsigned  cfg_sectors_per_page;
  int unsigned  cfg_slots_per_sector;
  int unsigned  cfg_tiles;
  int unsigned  cfg_pages;
  int unsigned  cfg_survival;
  int unsigned  cfg_slope;
  int unsigned  cfg_cap;
  int unsigned  bt_entries;
  longint       q_base;
  int unsigned  die_plane               [int];
  longint       err_expected_addr;
  int           errors_before_stop;
  bit           stop_after_error;
  int           err_expected_lpage;
  int           err_expected_lpage_last;
  fault_cause_e err_expected_cause;

  function automatic longint page_bytes();
    return cfg_h128 ? 24576 : 12288;
  endfunction

  function automatic longint key_addr(int token_base, int plane);
    int lpage;
    int sector;
    lpage  = token_base / 64;
    sector = (token_base % 64) / cfg_tokens_per_sector;
    return kv_base(
        CLUSTER
    ) + longint'(ppn_of(
        CLUSTER, table_index, lpage
    )) * page_bytes() + longint'(plane) * (cfg_h128 ? 1024 : 512) + longint'(sector) * 64;
  endfunction

  function automatic longint value_addr(int lpage, int sector, int plane);
    return kv_base(CLUSTER) + longint'(ppn_of(CLUSTER, table_index, lpage)) * page_bytes() +
        page_bytes() / 2 + longint'(sector) * 768 + longint'(plane) * 64;
  endfunction

  function automatic logic [31:0] bt_entry(int lpage);
    return entry_value(CLUSTER, table_index, lpage, bad_entry_valid && lpage == bad_entry_lpage,
                       bad_entry_kind);
  endfunction

  // Sector live after scoring plane k
  function automatic bit live_after(int token_base, int plane);
    return plane < int'(die_plane[token_base]);
  endfunction

  // ==========================================================================
  // Key bursts: within the job's pages, only live sectors, maximal at plane 0
  // ==========================================================================

  int unsigned key_ar_count;

  always @(posedge clk) begin
    if (rst_n && ar_take && job_running) begin
      check_key_burst(longint'(ar_addr), int'(ar_len) + 1);
    end
  end

  function automatic void check_key_burst(longint addr, int beats);
    longint offset;
    int     ppn;
    int     plane;
    int     sector;
    int     live_sectors;
    int     lpage;
    if (addr < kv_base(CLUSTER) || addr >= kv_base(CLUSTER) + KV_CLUSTER) return;
    ppn    = int'((addr - kv_base(CLUSTER)) / page_bytes());
    offset = (addr - kv_base(CLUSTER)) % page_bytes();
    if (offset >= page_bytes() / 2) return;
    key_ar_count++;
    plane  = int'(offset / (cfg_h128 ? 1024 : 512));
    sector = int'((offset % (cfg_h128 ? 1024 : 512)) / 64);
    lpage  = -1;
    for (int p = 0; p < int'(bt_entries); p++) begin
      if (ppn_of(CLUSTER, table_index, p) == ppn) lpage = p;
    end
    if (lpage < 0) begin
      $error("cluster %0d: key burst at %h outside the job's pages", CLUSTER, addr);
      return;
    end
    if (beats > int'(cfg_cap)) begin
      $error("cluster %0d: key burst of %0d beats above the cap %0d", CLUSTER, beats, cfg_cap);
    end
    if (sector + beats > int'(cfg_sectors_per_page)) begin
      $error("cluster %0d: key burst at %h leaves its page plane", CLUSTER, addr);
    end
    for (int s = sector; s < sector + beats; s++) begin
      if (lpage * 64 + s * int'(cfg_tokens_per_sector) >= int'(cfg_visible)) begin
        $error("cluster %0d: key burst at %h fetches sector %0d without a live token", CLUSTER,
               addr, s);
      end
    end
    if (plane == 0) begin
      live_sectors = 0;
      for (int s = 0; s < int'(cfg_sectors_per_page); s++) begin
        if (lpage * 64 + s * int'(cfg_tokens_per_sector) < int'(cfg_visible)) live_sectors++;
      end
      if ((sector % int'(cfg_cap)) != 0 || beats != ((live_sectors - sector < int'(cfg_cap))
                                                     ? live_sectors - sector : int'(cfg_cap))) begin
        $error("cluster %0d: plane 0 run at sector %0d of %0d beats is not maximal (live %0d)",
               CLUSTER, sector, beats, live_sectors);
      end
    end
  endfunction

  // ==========================================================================
  // Scoreboard slot pool
  // ==========================================================================

  int free_slots    [  $];
  int reserved;
  bit slot_allocated[256];
  int slot_owner    [256];
  int slot_inflight [256];
  int sector_slots  [int] [$];
  int last_fetched  [int];
  int last_scored   [int];
  int root_plane    [int];
  // Planes at which a sector was reported sure, one bit per plane
  int sure_planes   [int];
  bit tail_ahead    [int];

  task automatic pool_reset();
    int order[256];
    free_slots.delete();
    for (int i = 0; i < 256; i++) order[i] = i;
    order.shuffle();
    for (int i = 0; i < 256; i++) begin
      free_slots.push_back(order[i]);
      slot_allocated[i] = 1'b0;
      slot_owner[i]     = -1;
      slot_inflight[i]  = 0;
    end
    reserved = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n || job.stop) begin
      pool_reset();
      slot.free_count  <= 9'd256;
      slot.alloc_ready <= 1'b0;
      slot.alloc_slot  <= '0;
      retire.ready     <= 1'b0;
    end else begin
      if (slot.reserve_valid) begin
        if (slot.reserve_count > slot.free_count) begin
          $error("cluster %0d: reserve of %0d with %0d free", CLUSTER, slot.reserve_count,
                 slot.free_count);
        end
        reserved += int'(slot.reserve_count);
      end
      if (slot.alloc_valid && slot.alloc_ready) begin
        int s;
        s = free_slots.pop_front();
        if (reserved == 0) $error("cluster %0d: alloc without a reservation", CLUSTER);
        if (s != int'(slot.alloc_slot)) $error("cluster %0d: alloc slot mismatch", CLUSTER);
        reserved--;
        slot_allocated[s] = 1'b1;
        slot_owner[s]     = -1;
      end
      if (slot.release_valid) begin
        int s;
        s = int'(slot.release_slot);
        if (!slot_allocated[s]) begin
          $error("cluster %0d: release of free slot %0d", CLUSTER, s);
        end else if (slot_inflight[s] != 0) begin
          $error("cluster %0d: release of slot %0d with %0d beats in flight", CLUSTER, s,
                 slot_inflight[s]);
        end else if (slot_owner[s] >= 0 && live_after(
                slot_owner[s], last_scored[slot_owner[s]]
            )) begin
          $error("cluster %0d: release of slot %0d of live sector %0d", CLUSTER, s, slot_owner[s]);
        end
        slot_allocated[s] = 1'b0;
        slot_owner[s]     = -1;
        free_slots.push_back(s);
      end
      if (retire.valid && retire.ready) begin
        retire_check();
      end
      slot.free_count  <= 9'(free_slots.size() - reserved);
      slot.alloc_ready <= (perf_mode || $urandom_range(99, 0) < 80);
      slot.alloc_slot  <= 8'(free_slots.size() != 0 ? free_slots[0] : 0);
      retire.ready     <= (perf_mode || $urandom_range(99, 0) < 70);
    end
  end

  // The threshold side of tile control is not modelled
  assign tile_ctrl.commit_done = 1'b0;
  assign tile_ctrl.m_tile      = '0;
  assign tile_ctrl.m_valid     = '0;
  assign tile_ctrl.g_old       = '0;
  assign tile_ctrl.g_old_valid = '0;

  // ==========================================================================
  // Tiles, retirement and value runs
  // ==========================================================================

  int unsigned tiles_opened;
  int unsigned tiles_retired;
  int          retire_expect_slot [$];
  int          retire_expect_token[$];
  bit          retire_started;
  bit          job_last_seen;

  typedef struct {
    int lpage;
    int first;
    int count;
  } vrun_t;

  typedef struct {
    int lpage;
    int sector;
    int plane;
    int stage;
  } vbeat_t;

  vrun_t  vrun_queue  [$];
  vbeat_t vbeat_expect[$];
  int     stage_next;
  int     stage_used;

  always @(posedge clk) begin
    if (rst_n && !job.stop && tile_ctrl.open_valid) begin
      if (int'(tile_ctrl.open_tile) != tiles_opened % 16) begin
        $error("cluster %0d: tile %0d opened at index %0d", CLUSTER, tiles_opened,
               tile_ctrl.open_tile);
      end
      tiles_opened++;
    end
  end

  task automatic retire_prepare();
    int tile;
    tile = tiles_retired;
    retire_expect_slot.delete();
    retire_expect_token.delete();
    for (
        int tb = tile * 256;
        tb < tile * 256 + 256 && tb < int'(cfg_visible);
        tb += cfg_tokens_per_sector
    ) begin
      if (die_plane[tb] != 12) begin
        if (last_scored[tb] < int'(die_plane[tb])) begin
          $error("cluster %0d: tile %0d retires before sector %0d died", CLUSTER, tile, tb);
        end
        continue;
      end
      if (last_scored[tb] != 11) begin
        $error("cluster %0d: tile %0d retires before sector %0d finished", CLUSTER, tile, tb);
      end
      for (int n = 0; n < int'(cfg_slots_per_sector); n++) begin
        retire_expect_slot.push_back(sector_slots[tb][n]);
        retire_expect_token.push_back(tb + n * TPS);
        if (slot_inflight[sector_slots[tb][n]] != 0) begin
          $error("cluster %0d: tile %0d retires with a beat in flight", CLUSTER, tile);
        end
      end
    end
  endtask

  task automatic retire_check();
    if (!retire_started) begin
      retire_prepare();
      retire_started = 1'b1;
      if (int'(retire.tile) != tiles_retired % 16) begin
        $error("cluster %0d: retire of tile index %0d, expected %0d", CLUSTER, retire.tile,
               tiles_retired % 16);
      end
    end
    if (retire_expect_slot.size() == 0) begin
      if (retire.slot_valid || !retire.last) begin
        $error("cluster %0d: empty tile %0d retired with slot_valid %0d last %0d", CLUSTER,
               tiles_retired, retire.slot_valid, retire.last);
      end
    end else begin
      int s;
      int t;
      s = retire_expect_slot.pop_front();
      t = retire_expect_token.pop_front();
      if (!retire.slot_valid || int'(retire.slot) != s || int'(retire.token_base) != t) begin
        $error("cluster %0d: retire of tile %0d: slot %0d token %0d, expected slot %0d token %0d",
               CLUSTER, tiles_retired, retire.slot, retire.token_base, s, t);
      end
      if (retire.last != (retire_expect_slot.size() == 0)) begin
        $error("cluster %0d: retire last flag wrong in tile %0d", CLUSTER, tiles_retired);
      end
      slot_allocated[s] = 1'b0;
      slot_owner[s]     = -1;
      free_slots.push_back(s);
    end
    if (retire.last) begin
      if (retire.job_last != (tiles_retired == cfg_tiles - 1)) begin
        $error("cluster %0d: job_last %0d on tile %0d of %0d", CLUSTER, retire.job_last,
               tiles_retired, cfg_tiles);
      end
      if (retire.job_last) job_last_seen = 1'b1;
      queue_value_runs(tiles_retired);
      tiles_retired++;
      retire_started = 1'b0;
    end
  endtask

  // Value runs of adjacent finished sectors in each page of a retired tile
  task automatic queue_value_runs(int tile);
    for (int page = tile * 4; page < tile * 4 + 4; page++) begin
      int first;
      first = -1;
      for (int s = 0; s <= int'(cfg_sectors_per_page); s++) begin
        int tb;
        bit kept;
        tb = page * 64 + s * cfg_tokens_per_sector;
        kept = (s < int'(cfg_sectors_per_page)) && (tb < int'(cfg_visible)) && (die_plane[tb] == 12);
        if (kept && first < 0) first = s;
        if (!kept && first >= 0) begin
          vrun_t r;
          r.lpage = page;
          r.first = first;
          r.count = s - first;
          vrun_queue.push_back(r);
          first = -1;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || job.stop) begin
      vrun.req_valid <= 1'b0;
      vrun_queue.delete();
      vbeat_expect.delete();
      stage_used = 0;
      stage_next = 0;
    end else begin
      if (vrun.req_valid && vrun.req_ready) begin
        vrun_t r;
        r = vrun_queue.pop_front();
        for (int i = 0; i < r.count; i++) begin
          for (int k = 0; k < 12; k++) begin
            vbeat_t b;
            b.lpage  = r.lpage;
            b.sector = r.first + i;
            b.plane  = k;
            b.stage  = (stage_next + i) % V_STAGE_SECTORS;
            vbeat_expect.push_back(b);
          end
        end
        stage_used += r.count;
        stage_next = (stage_next + r.count) % V_STAGE_SECTORS;
      end
      if (vrun.beat_valid) begin
        vbeat_t b;
        if (vbeat_expect.size() == 0) begin
          $error("cluster %0d: value beat without a run", CLUSTER);
        end else begin
          b = vbeat_expect.pop_front();
          if (int'(vrun.beat_stage) != b.stage || int'(vrun.beat_plane) != b.plane) begin
            $error("cluster %0d: value beat stage %0d plane %0d, expected stage %0d plane %0d",
                   CLUSTER, vrun.beat_stage, vrun.beat_plane, b.stage, b.plane);
          end
          if (!vrun.beat_err && vrun.beat_data !== pattern(
                  value_addr(b.lpage, b.sector, b.plane)
              )) begin
            $error("cluster %0d: value beat data wrong for page %0d sector %0d plane %0d", CLUSTER,
                   b.lpage, b.sector, b.plane);
          end
          if (b.plane == 11) stage_used--;
        end
      end
      // One request at a time, held until taken
      if (vrun.req_valid && vrun.req_ready) begin
        vrun.req_valid <= 1'b0;
      end else if (!vrun.req_valid && vrun_queue.size() != 0
                   && stage_used + vrun_queue[0].count <= V_STAGE_SECTORS
                   && (perf_mode || $urandom_range(
              99, 0
          ) < 60)) begin
        vrun.req_valid        <= 1'b1;
        vrun.req_lpage        <= LPAGE_W'(vrun_queue[0].lpage);
        vrun.req_first_sector <= 4'(vrun_queue[0].first);
        vrun.req_sectors      <= 5'(vrun_queue[0].count);
        vrun.req_stage        <= 5'(stage_next);
      end
    end
  end

  // ==========================================================================
  // Lane array: beats, liveness and results
  // ==========================================================================

  typedef struct {
    longint due;
    int     run;
    int     run_sector;
    int     plane;
    bit     live;
    bit     finished;
    bit     lookahead;
    int     token_base;
    int     slot;
  } result_t;

  // Result latency of the lanes in a lane hold job, well above the time a
  // lookahead plane takes to come back from memory
  localparam int LANE_HOLD_LATENCY = 400;
  localparam int GATE_SLOTS = 32;

  result_t     results    [$];
  int          lane_busy;
  int unsigned lane_beats;
  bit          stop_seen;

  always @(posedge clk) begin
    if (job.start) begin
      stop_seen = 1'b0;
    end
    if (rst_n && (job.stop || stop_seen) && key_beat.valid) begin
      $error("cluster %0d: key beat after stop", CLUSTER);
    end
    if (job.stop) begin
      stop_seen = 1'b1;
    end
    if (!rst_n || job.stop) begin
      key_beat.ready    <= 1'b0;
      beat_result.valid <= 1'b0;
      results.delete();
      lane_busy = 0;
    end else begin
      if (key_beat.valid && key_beat.ready) begin
        lane_accept();
        lane_busy = int'(key_beat.slot_count) - 1;
      end else if (lane_busy > 0) begin
        lane_busy--;
      end
      key_beat.ready <= (lane_busy == 0) && (perf_mode || $urandom_range(99, 0) < 85);

      // Results in order, one a cycle
      beat_result.valid <= 1'b0;
      if (results.size() != 0 && results[0].due <= cycle) begin
        result_t r;
        r = results.pop_front();
        beat_result.valid      <= 1'b1;
        beat_result.run        <= 7'(r.run);
        beat_result.run_sector <= 4'(r.run_sector);
        beat_result.plane      <= 4'(r.plane);
        beat_result.live       <= r.live;
        beat_result.finished   <= r.finished;
        begin
          bit sure;
          sure = r.live && (r.plane < 3 || $urandom_range(99, 0) < 40);
          beat_result.sure <= sure;
          if (sure && sure_planes.exists(r.token_base)) begin
            sure_planes[r.token_base] |= 1 << r.plane;
          end
        end
        beat_result.lookahead  <= r.lookahead;
        slot_inflight[r.slot]--;
        if (r.plane > last_scored[r.token_base]) last_scored[r.token_base] = r.plane;
      end
    end
  end

  task automatic lane_accept();
    int tb;
    int plane;
    tb    = int'(key_beat.token_base);
    plane = int'(key_beat.plane);
    lane_beats++;
    if (tb % cfg_tokens_per_sector != 0 || tb >= int'(cfg_visible)) begin
      $error("cluster %0d: key beat for token %0d outside the live range", CLUSTER, tb);
      return;
    end
    if (int'(key_beat.slot_count) != int'(cfg_slots_per_sector)) begin
      $error("cluster %0d: key beat with %0d slots", CLUSTER, key_beat.slot_count);
    end
    if (int'(key_beat.tile) != (tb / 256) % 16) begin
      $error("cluster %0d: key beat of token %0d names tile index %0d", CLUSTER, tb, key_beat.tile);
    end
    if (key_beat.data !== pattern(key_addr(tb, plane))) begin
      $error("cluster %0d: key beat data wrong for token %0d plane %0d", CLUSTER, tb, plane);
    end
    if (plane == 0) begin
      if (last_fetched.exists(tb)) begin
        $error("cluster %0d: plane 0 of token %0d fetched twice", CLUSTER, tb);
      end
      sector_slots[tb].delete();
      for (int n = 0; n < int'(cfg_slots_per_sector); n++) begin
        int s;
        s = int'(key_beat.slots[n]);
        if (!slot_allocated[s] || slot_owner[s] >= 0) begin
          $error("cluster %0d: sector %0d given slot %0d (allocated %0d, owner %0d)", CLUSTER, tb,
                 s, slot_allocated[s], slot_owner[s]);
        end
        slot_owner[s] = tb;
        sector_slots[tb].push_back(s);
      end
      last_scored[tb] = -1;
      root_plane[tb]  = 0;
      sure_planes[tb] = 0;
    end else begin
      if (!last_fetched.exists(tb) || last_fetched[tb] != plane - 1) begin
        $error("cluster %0d: plane %0d of token %0d fetched out of order", CLUSTER, plane, tb);
      end
      if (key_beat.lookahead) begin
        if (!settings.lookahead) $error("cluster %0d: lookahead beat with lookahead off", CLUSTER);
        // A lookahead runs at most the depth of its plane ahead of the last
        // run requested after a scored plane, or further when that plane
        // found the sector sure
        begin
          int depth;
          depth = int'(bsk_fetch_pkg::LOOKAHEAD_DEPTH[plane]);
          if (root_plane[tb] > 0 && sure_planes[tb][root_plane[tb]-1]) begin
            depth = int'(bsk_fetch_pkg::SURE_DEPTH);
          end
          if (plane - root_plane[tb] > depth) begin
            $error("cluster %0d: plane %0d of token %0d requested %0d planes ahead, depth %0d",
                   CLUSTER, plane, tb, plane - root_plane[tb], depth);
          end
        end
        if (plane - root_plane[tb] >= 2) begin
          tail_ahead[tb] = 1'b1;
        end
        if (!tail_ahead.exists(tb) && plane >= 2 && !live_after(tb, plane - 2)) begin
          $error("cluster %0d: lookahead plane %0d of token %0d dead after plane %0d", CLUSTER,
                 plane, tb, plane - 2);
        end
      end else begin
        root_plane[tb] = plane;
        if (last_scored[tb] != plane - 1) begin
          $error("cluster %0d: plane %0d of token %0d fetched before plane %0d was scored",
                 CLUSTER, plane, tb, plane - 1);
        end else if (!live_after(tb, plane - 1)) begin
          $error("cluster %0d: plane %0d of token %0d fetched with no live token", CLUSTER, plane,
                 tb);
        end
      end
      for (int n = 0; n < int'(cfg_slots_per_sector); n++) begin
        if (int'(key_beat.slots[n]) != sector_slots[tb][n]) begin
          $error("cluster %0d: token %0d plane %0d on slot %0d, expected %0d", CLUSTER, tb, plane,
                 key_beat.slots[n], sector_slots[tb][n]);
        end
      end
    end
    last_fetched[tb] = plane;
    for (int n = 0; n < int'(cfg_slots_per_sector); n++) begin
      result_t r;
      int      s;
      s = sector_slots[tb][n];
      slot_inflight[s]++;
      if (slot_inflight[s] > 2) begin
        $error("cluster %0d: slot %0d has %0d beats in flight", CLUSTER, s, slot_inflight[s]);
      end
      r.due        = cycle + ((mode == MODE_LANE_HOLD) ? LANE_HOLD_LATENCY : 4) + n;
      r.run        = int'(key_beat.run);
      r.run_sector = int'(key_beat.run_sector);
      r.plane      = plane;
      r.live       = live_after(tb, plane);
      r.finished   = (plane == 11) && live_after(tb, plane);
      r.lookahead  = key_beat.lookahead;
      r.token_base = tb;
      r.slot       = s;
      results.push_back(r);
    end
  endtask

  // ==========================================================================
  // Query loader
  // ==========================================================================

  int query_beats_expected;
  int query_beats_seen;
  bit query_requested;

  assign query.q           = '0;
  assign query.ub_margin   = '0;
  assign query.lb_margin   = '0;
  assign query.visible_end = '0;

  always @(posedge clk) begin
    if (!rst_n || job.stop || job.start) begin
      query_rd.req_valid <= 1'b0;
      query.valid        <= 1'b0;
    end else begin
      if (query_rd.req_valid && query_rd.req_ready) begin
        query_rd.req_valid <= 1'b0;
      end
      if (job_running && !query_requested) begin
        query_requested = 1'b1;
        query_beats_seen = 0;
        query_beats_expected = (GROUP * (cfg_h128 ? 256 : 128)) / 64;
        query_rd.req_valid <= 1'b1;
        query_rd.req_addr  <= q_base;
        query_rd.req_beats <= 9'(query_beats_expected);
        query_rd.req_tag   <= 16'(16'hA500 + CLUSTER);
      end
      if (query_rd.rsp_valid) begin
        if (query_rd.rsp_data !== pattern(
                q_base + 64 * query_beats_seen
            ) && !query_rd.rsp_err) begin
          $error("cluster %0d: query row beat %0d data wrong", CLUSTER, query_beats_seen);
        end
        if (query_rd.rsp_tag != 16'(16'hA500 + CLUSTER)) begin
          $error("cluster %0d: query row tag wrong", CLUSTER);
        end
        if (query_rd.rsp_last != (query_beats_seen == query_beats_expected - 1)) begin
          $error("cluster %0d: query row last flag wrong on beat %0d", CLUSTER, query_beats_seen);
        end
        query_beats_seen++;
        if (query_beats_seen == query_beats_expected && mode != MODE_QUERY_ERROR) begin
          query.valid       <= 1'b1;
          query.h128        <= cfg_h128;
          query.visible_max <= CONTEXT_W'(cfg_visible);
        end
      end
    end
  end

  // ==========================================================================
  // Errors and faults
  // ==========================================================================

  int fetch_errors;
  int xlate_errors;
  int fetch_faults;
  int xlate_faults;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fetch_err) begin
        fetch_errors++;
        if (fetch_err_status != ST_READ_ERROR) begin
          $error("cluster %0d: fetch job error with status %0d", CLUSTER, fetch_err_status);
        end
      end
      if (xlate_err) begin
        xlate_errors++;
        if (xlate_err_status != ST_FAULT) begin
          $error("cluster %0d: translator job error with status %0d", CLUSTER, xlate_err_status);
        end
      end
      if (fetch_fault_take) begin
        fetch_faults++;
        check_fault(fetch_fault_rec, FS_FETCH);
      end
      if (xlate_fault_take) begin
        xlate_faults++;
        check_fault(xlate_fault_rec, FS_XLATE);
      end
    end
  end

  // A translator fault may name any page of the planted range, whichever
  // lookup reached it first
  function automatic void check_fault(fault_rec_t rec, fault_source_e source);
    int     lpage;
    longint addr;
    lpage = int'(rec.lpage);
    addr  = (source == FS_XLATE) ? bt_base(CLUSTER, table_index) + 4 * lpage : err_expected_addr;
    if (source == FS_FETCH && err_second && rec.address == err_second_addr) addr = err_second_addr;
    if (rec.source != source || rec.tag != job_tag || rec.cause != err_expected_cause
        || lpage < err_expected_lpage || lpage > err_expected_lpage_last
        || rec.address != addr || rec.cluster != 8'(CLUSTER)) begin
      $error(
          "cluster %0d: fault record source %0d tag %h cause %0d address %h page %0d, expected %0d %h %0d %h %0d..%0d",
          CLUSTER, rec.source, rec.tag, rec.cause, rec.address, rec.lpage, source, job_tag,
          err_expected_cause, addr, err_expected_lpage, err_expected_lpage_last);
    end
    if (source == FS_XLATE) begin
      logic [31:0] entry;
      entry = (err_expected_cause inside {FC_ENTRY_INVALID, FC_TENANT, FC_POOL_BOUND}) ?
          bt_entry(lpage) : '0;
      if (rec.entry != entry) begin
        $error("cluster %0d: fault record entry %h, expected %h", CLUSTER, rec.entry, entry);
      end
    end
  endfunction

  // Error beats sent before the stop. A beat on the bus in the cycle before
  // the stop's edge is taken ahead of the stop and owes a record, and one
  // taken with the stop or later owes none.
  always @(posedge clk) begin
    if (rst_n) begin
      if (job.stop) stop_after_error = 1'b1;
      if (err_beat_sent && !job.stop && !stop_after_error) errors_before_stop++;
    end
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================

  task automatic configure_job(mode_e job_mode);
    mode = job_mode;
    job_count++;
    job_tag      = CLUSTER * 10000 + job_count;
    table_index  = job_count % BT_TABLES;
    // Query rows start anywhere in a 4 KiB page, so their read may be split
    q_base       = Q_BASE + Q_CLUSTER * CLUSTER + 64 * $urandom_range(63, 0);
    cfg_h128     = ($urandom_range(3, 0) != 0);
    cfg_visible  = $urandom_range(1, 0) ? $urandom_range(1300, 1) : $urandom_range(260, 1);
    cfg_survival = $urandom_range(2, 0) == 0 ? 100 : $urandom_range(97, 70);
    cfg_cap      = (settings.burst_cap == 0) ? 1 : int'(settings.burst_cap);
    if (cfg_cap > 16) cfg_cap = 16;
    // A handful of read IDs makes a long job very slow, so keep it short
    if (settings.rd_id_limit < 8 && cfg_visible > 300) cfg_visible = 300;
    if (job_mode == MODE_LANE_HOLD) begin
      cfg_survival = 100;
    end
    // Two tiles of sectors that reach the deep planes, where lookahead runs
    // more than one plane ahead
    if (job_mode == MODE_DEEP_SCARCE || job_mode == MODE_DIE_AHEAD) begin
      cfg_h128     = 1'b1;
      cfg_visible  = 512;
      cfg_survival = 100;
    end
    if (job_mode == MODE_EARLY_STOP) begin
      cfg_visible = 400;
    end
    // Eighteen pages, so the job reads two lines of its table
    if (job_mode == MODE_FILL_HOLD) begin
      cfg_visible = 1100;
    end
    if (job_mode == MODE_PERF) begin
      cfg_h128     = 1'b1;
      cfg_visible  = 4096;
      cfg_survival = perf_survival;
      if (!$value$plusargs("slope=%d", cfg_slope)) cfg_slope = 0;
    end
    cfg_tokens_per_sector = cfg_h128 ? 4 : 8;
    cfg_sectors_per_page  = cfg_h128 ? 16 : 8;
    cfg_slots_per_sector  = cfg_tokens_per_sector / TPS;
    // A few sectors at full survival with slow scoring. The tile opens at
    // once, so lookahead chains three planes deep meet in the lanes. Three
    // planes of every sector must fit in the gate's pending slots less one
    // beat, or the gate waits on its slot queue before a third plane comes.
    if (job_mode == MODE_LANE_HOLD) begin
      cfg_visible = cfg_tokens_per_sector * $urandom_range(
          (GATE_SLOTS - SLOTS_PER_BEAT_MAX) / (3 * cfg_slots_per_sector), 1);
    end
    cfg_tiles             = (cfg_visible + 255) / 256;
    cfg_pages             = (cfg_visible + 63) / 64;
    bt_entries            = cfg_pages + ((job_mode == MODE_PERF) ? 0 : $urandom_range(3, 0));
    die_plane.delete();
    last_fetched.delete();
    last_scored.delete();
    root_plane.delete();
    sure_planes.delete();
    tail_ahead.delete();
    sector_slots.delete();
    for (int tb = 0; tb < int'(cfg_visible); tb += cfg_tokens_per_sector) begin
      int plane;
      plane = 0;
      // Survival may rise with the plane, as when most tokens fall early
      while (plane < 12 && $urandom_range(99, 0) < cfg_survival + cfg_slope * plane) plane++;
      die_plane[tb] = plane;
      // Sectors die at planes 6 to 10, under their lookahead runs
      if (job_mode == MODE_DIE_AHEAD) die_plane[tb] = $urandom_range(10, 6);
    end
    err_inject_valid   = 1'b0;
    err_hold           = 1'b0;
    err_second         = 1'b0;
    err_second_addr    = 0;
    bad_entry_valid    = 1'b0;
    bad_entry_table    = table_index;
    bad_entry_kind     = BAD_INVALID;
    err_expected_cause = FC_NONE;
    err_expected_addr  = 0;
    err_expected_lpage = 0;
    case (job_mode)
      MODE_KEY_ERROR: begin
        int tb;
        tb = $urandom_range((cfg_visible - 1) / cfg_tokens_per_sector, 0) * cfg_tokens_per_sector;
        err_expected_addr = key_addr(tb, 0);
        err_expected_lpage = tb / 64;
        err_expected_cause = FC_KEY_READ;
      end
      // A query, key or value error whose beat the memory returns ahead of
      // the older reads, which it holds, so the beat waits in the reorder
      // buffer when the stop comes
      MODE_STOP_ERROR: begin
        int tb;
        err_hold = ($urandom_range(3, 0) != 0);
        tb = $urandom_range((cfg_visible - 1) / cfg_tokens_per_sector, 0) * cfg_tokens_per_sector;
        case ($urandom_range(2, 0))
          0: begin
            err_expected_addr  = q_base + 64 * $urandom_range(cfg_h128 ? 31 : 15, 0);
            err_expected_lpage = 0;
            err_expected_cause = FC_QUERY_READ;
          end
          1: begin
            for (int t = 0; t < int'(cfg_visible); t += cfg_tokens_per_sector) die_plane[t] = 12;
            err_expected_lpage = tb / 64;
            err_expected_addr =
                value_addr(tb / 64, (tb % 64) / cfg_tokens_per_sector, $urandom_range(11, 0));
            err_expected_cause = FC_VALUE_READ;
          end
          // A second key error on the next page, whose beat may come before
          // or after the stop, and whose record may find the first still
          // waiting for the fault port
          default: begin
            if (tb >= 64) tb -= 64;
            err_expected_addr  = key_addr(tb, 0);
            err_expected_lpage = tb / 64;
            err_expected_cause = FC_KEY_READ;
            if (tb + 64 < int'(cfg_visible)) begin
              err_second      = 1'b1;
              err_second_addr = key_addr(tb + 64, 0);
            end
          end
        endcase
      end
      MODE_QUERY_ERROR: begin
        err_expected_addr  = q_base + 64 * $urandom_range(cfg_h128 ? 31 : 15, 0);
        err_expected_lpage = 0;
        err_expected_cause = FC_QUERY_READ;
      end
      MODE_VALUE_ERROR: begin
        int tb;
        for (int t = 0; t < int'(cfg_visible); t += cfg_tokens_per_sector) die_plane[t] = 12;
        tb = $urandom_range((cfg_visible - 1) / cfg_tokens_per_sector, 0) * cfg_tokens_per_sector;
        err_expected_lpage = tb / 64;
        err_expected_addr =
            value_addr(tb / 64, (tb % 64) / cfg_tokens_per_sector, $urandom_range(11, 0));
        err_expected_cause = FC_VALUE_READ;
      end
      MODE_ENTRY_FAULT, MODE_TENANT_FAULT, MODE_POOL_FAULT: begin
        err_expected_lpage = $urandom_range(cfg_pages - 1, 0);
        bad_entry_valid    = 1'b1;
        bad_entry_lpage    = err_expected_lpage;
        case (job_mode)
          MODE_TENANT_FAULT: begin
            err_expected_cause = FC_TENANT;
            bad_entry_kind     = BAD_TENANT;
          end
          MODE_POOL_FAULT: begin
            err_expected_cause = FC_POOL_BOUND;
            bad_entry_kind     = BAD_POOL;
          end
          default: begin
            err_expected_cause = FC_ENTRY_INVALID;
            bad_entry_kind     = BAD_INVALID;
          end
        endcase
      end
      MODE_PAGE_FAULT: begin
        // The table ends one page short of the context
        bt_entries         = cfg_pages - 1;
        err_expected_lpage = cfg_pages - 1;
        err_expected_cause = FC_PAGE_BOUND;
      end
      MODE_FILL_ERROR: begin
        // Every read of one 16-entry line of the table fails
        err_expected_lpage      = ($urandom_range(cfg_pages - 1, 0) / 16) * 16;
        err_expected_lpage_last = err_expected_lpage + 15;
        err_expected_addr       = bt_base(CLUSTER, table_index) + 4 * err_expected_lpage;
        err_expected_cause      = FC_FILL_READ;
        err_inject_addr         = err_expected_addr;
      end
      default: ;
    endcase
    if (job_mode inside {MODE_KEY_ERROR, MODE_QUERY_ERROR, MODE_VALUE_ERROR, MODE_FILL_ERROR,
                         MODE_STOP_ERROR}) begin
      err_inject_valid = 1'b1;
      err_inject_addr  = err_expected_addr;
    end
    if (err_expected_cause != FC_FILL_READ) err_expected_lpage_last = err_expected_lpage;
    if (err_second) err_expected_lpage_last = err_expected_lpage + 1;
    if (err_expected_cause == FC_PAGE_BOUND) err_expected_lpage_last = cfg_pages - 1;
  endtask

  task automatic start_job();
    job_t ctx;
    ctx                     = '0;
    ctx.qid                 = 3'(job_tag % 8);
    ctx.desc.tag            = job_tag;
    ctx.desc.head_dim       = cfg_h128 ? 8'd128 : 8'd64;
    ctx.desc.group_size     = 8'(GROUP);
    ctx.desc.context_length = cfg_visible;
    ctx.desc.tenant         = TENANT;
    ctx.desc.q_base         = q_base;
    ctx.desc.bt_base        = bt_base(CLUSTER, table_index);
    ctx.desc.kv_base        = kv_base(CLUSTER);
    ctx.desc.bt_length      = bt_entries;
    tiles_opened            = 0;
    tiles_retired           = 0;
    retire_started          = 1'b0;
    job_last_seen           = 1'b0;
    lane_beats              = 0;
    fetch_errors            = 0;
    xlate_errors            = 0;
    fetch_faults            = 0;
    xlate_faults            = 0;
    query_requested         = 1'b0;
    errors_before_stop      = 0;
    stop_after_error        = 1'b0;
    @(posedge clk);
    job.job   <= ctx;
    job.start <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
    job_running = 1'b1;
  endtask

  task automatic stop_job();
    @(posedge clk);
    job.stop <= 1'b1;
    @(posedge clk);
    job.stop <= 1'b0;
    job_running = 1'b0;
  endtask

  task automatic wait_idle(string what);
    int waited;
    waited = 0;
    @(posedge clk);
    while (!(idle && xlate_idle)) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        $error("cluster %0d: %s: not idle after %0d cycles (scheduler %0d, translator %0d)",
               CLUSTER, what, waited, idle, xlate_idle);
        $finish;
      end
    end
  endtask

  task automatic check_complete();
    foreach (die_plane[tb]) begin
      int expected;
      expected = (die_plane[tb] > 11) ? 11 : int'(die_plane[tb]);
      if (!last_fetched.exists(tb)) begin
        $error("cluster %0d: sector %0d never fetched", CLUSTER, tb);
      end else if (last_fetched[tb] < expected || (!tail_ahead.exists(tb) && last_fetched[tb]
                   > ((settings.lookahead && expected < 11) ? expected + 1 : expected))) begin
        $error("cluster %0d: sector %0d fetched to plane %0d, pruned after plane %0d", CLUSTER, tb,
               last_fetched[tb], die_plane[tb]);
      end
    end
    if (key_beats != lane_beats) begin
      $error("cluster %0d: key beat counter %0d, lanes took %0d", CLUSTER, key_beats, lane_beats);
    end
  endtask

  // Wait for a condition, a reset of the environment or the job limit
  function automatic bit job_over(longint start_cycle, int resets_at_start, string what);
    if (resets != resets_at_start) return 1'b1;
    if (cycle - start_cycle > JOB_LIMIT) begin
      $error("cluster %0d: job %0d: %s after %0d cycles", CLUSTER, job_tag, what, JOB_LIMIT);
      $finish;
    end
    return 1'b0;
  endfunction

  task automatic run_job(mode_e job_mode);
    longint start_cycle;
    int     resets_at_start;
    configure_job(job_mode);
    resets_at_start = resets;
    start_job();
    start_cycle = cycle;
    $display("cluster %0d job %0d %s: %0d tokens, h128 %0d, survival %0d", CLUSTER, job_tag,
             job_mode.name(), cfg_visible, cfg_h128, cfg_survival);
    case (job_mode)
      MODE_NORMAL, MODE_PERF, MODE_LANE_HOLD, MODE_DEEP_SCARCE, MODE_DIE_AHEAD,
      MODE_FILL_HOLD: begin
        while (!(job_last_seen && vrun_queue.size() == 0 && vbeat_expect.size() == 0
                 && !vrun.req_valid)) begin
          @(posedge clk);
          if (job_over(start_cycle, resets_at_start, "not finished")) break;
        end
        job_running = 1'b0;
        if (resets == resets_at_start) begin
          wait_idle("job end");
          // A reset in the drain wipes what the job owed, so no count is
          // checked once one has come
          if (resets == resets_at_start) begin
            check_complete();
            if (fetch_errors != 0 || xlate_errors != 0) begin
              $error("cluster %0d: error reported in a clean job", CLUSTER);
            end
          end
        end
      end
      MODE_KEY_ERROR, MODE_QUERY_ERROR, MODE_VALUE_ERROR: begin
        while (fetch_errors == 0) begin
          @(posedge clk);
          if (job_over(start_cycle, resets_at_start, "read error never reported")) break;
        end
        if (resets == resets_at_start) begin
          repeat ($urandom_range(20, 2)) @(posedge clk);
          stop_job();
          wait_idle("read error drain");
          repeat (20) @(posedge clk);
          if (resets == resets_at_start && (fetch_errors != 1 || fetch_faults != 1)) begin
            $error("cluster %0d: %0d job errors and %0d fault records for one read error", CLUSTER,
                   fetch_errors, fetch_faults);
          end
        end
      end
      MODE_ENTRY_FAULT, MODE_TENANT_FAULT, MODE_PAGE_FAULT, MODE_FILL_ERROR, MODE_POOL_FAULT: begin
        while (xlate_errors == 0) begin
          @(posedge clk);
          if (job_over(start_cycle, resets_at_start, "translation fault never reported")) break;
        end
        if (resets == resets_at_start) begin
          repeat ($urandom_range(20, 2)) @(posedge clk);
          stop_job();
          wait_idle("fault drain");
          repeat (20) @(posedge clk);
          if (resets == resets_at_start && (xlate_errors != 1 || xlate_faults != 1)) begin
            $error("cluster %0d: %0d translator errors and %0d records for one fault", CLUSTER,
                   xlate_errors, xlate_faults);
          end
        end
      end
      // The stop comes 2 to 5 cycles after the error beat was taken at the
      // port, so the beat returned before the stop and its record is owed.
      // Whether the job error is reported depends on which came first. Every
      // error beat taken before the stop owes one record, and none after it.
      MODE_STOP_ERROR: begin
        while (!err_beat_sent) begin
          @(posedge clk);
          if (job_over(start_cycle, resets_at_start, "error beat never sent")) break;
        end
        // With a second error the stop waits for its beat, if it comes, so
        // that two records meet at the fault port
        if (err_second) begin
          int waited;
          waited = 0;
          while (errors_before_stop < 2 && waited < 2000 && resets == resets_at_start) begin
            @(posedge clk);
            waited++;
          end
        end
        if (resets == resets_at_start) begin
          repeat ($urandom_range(3, 0)) @(posedge clk);
          stop_job();
          wait_idle("stop after read error");
          repeat (20) @(posedge clk);
          $display("cluster %0d: %0d read errors ahead of the stop, %0d fault records, %0d job errors",
                   CLUSTER, errors_before_stop, fetch_faults, fetch_errors);
          if (resets == resets_at_start
              && (fetch_faults != errors_before_stop || errors_before_stop == 0 || fetch_errors > 1)) begin
            $error("cluster %0d: %0d fault records and %0d job errors for %0d read errors ahead of the stop",
                   CLUSTER, fetch_faults, fetch_errors, errors_before_stop);
          end
        end
      end
      // A stop after 1 to 150 key beats, one or two cycles after a lookahead
      // run of a sure parent was loaded, so that it often meets the next load
      MODE_EARLY_STOP: begin
        int target;
        int waited;
        target = $urandom_range(150, 1);
        while (lane_beats < target && !job_last_seen) begin
          @(posedge clk);
          if (job_over(start_cycle, resets_at_start, "too few key beats")) break;
        end
        waited = 0;
        while (!lookahead_load && waited < 400 && resets == resets_at_start) begin
          @(posedge clk);
          waited++;
        end
        if (resets == resets_at_start) begin
          if ($urandom_range(1, 0) != 0) @(posedge clk);
          job.stop <= 1'b1;
          @(posedge clk);
          job.stop <= 1'b0;
          job_running = 1'b0;
          wait_idle("early stop drain");
        end
      end
      MODE_STOP: begin
        repeat ($urandom_range(
            3000, 10
        )) begin
          @(posedge clk);
          if (resets != resets_at_start) break;
        end
        if (resets == resets_at_start) begin
          stop_job();
          wait_idle("stop drain");
        end
      end
      MODE_RESET: begin
        // The environment resets every cluster in this round
        while (resets == resets_at_start) @(posedge clk);
      end
      default: ;
    endcase
    job_running      = 1'b0;
    err_inject_valid = 1'b0;
    err_hold         = 1'b0;
    err_second       = 1'b0;
  endtask

  initial begin
    int seed;
    // Clusters of one build would otherwise draw the same job shapes
    seed = $urandom;
    void'($urandom(seed + 7919 * CLUSTER + GROUP));
    job.start        = 1'b0;
    job.stop         = 1'b0;
    job.job          = '0;
    job_running      = 1'b0;
    job_count        = 0;
    key_ar_count     = 0;
    round_done       = 1'b0;
    err_inject_valid = 1'b0;
    err_inject_addr  = 0;
    err_hold         = 1'b0;
    err_second       = 1'b0;
    err_second_addr  = 0;
    bad_entry_valid  = 1'b0;
    bad_entry_table  = 0;
    bad_entry_lpage  = 0;
    bad_entry_kind   = BAD_INVALID;
    forever begin
      @(posedge clk);
      if (round_go) begin
        round_done <= 1'b0;
        run_job(round_mode);
        round_done <= 1'b1;
      end
    end
  end

endmodule
