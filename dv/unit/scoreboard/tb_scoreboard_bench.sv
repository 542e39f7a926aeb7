// ============================================================================
// tb_scoreboard_bench.sv : scoreboard stimulus, reference and checks
// ============================================================================

module tb_scoreboard_bench
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned JOBS  = 16
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  // ==========================================================================
  // Bench sizes
  // ==========================================================================

  localparam int unsigned SLOTS = SB_SLOTS;
  localparam int unsigned TPS = LANES / GROUP;
  localparam int unsigned TILE_SLOTS = TILE_TOKENS / TPS;
  localparam int unsigned MAX_OPEN = 4;
  localparam int unsigned MAX_TILES = 12;
  localparam longint RETIRE_WAIT = 4;
  localparam longint GAP_BOUND = RETIRE_WAIT + 4;
  localparam longint STALL_LIMIT = 20000;
  localparam longint SCORE_MAX = (64'sd1 <<< (SCORE_W - 1)) - 1;
  localparam longint SCORE_MIN = -(64'sd1 <<< (SCORE_W - 1));
  localparam int SPREAD = 2048;

  typedef logic [LANES-1:0][SCORE_W-1:0] scores_t;

  typedef enum int {
    SL_FREE,
    SL_ACTIVE,
    SL_FINISHED,
    SL_DEAD,
    SL_RETIRING
  } slot_state_e;

  typedef struct {
    rec_kind_e        kind;
    int               tile;
    int unsigned      token_base;
    scores_t          scores;
    logic [LANES-1:0] live;
    bit               job_last;
    int               slot;
    int               generation;
  } expect_t;

  typedef struct {
    int          tile;
    bit          slot_valid;
    int          slot;
    int unsigned token_base;
    bit          last;
    bit          job_last;
  } transfer_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic        rst_n;
  logic [31:0] survivors;
  logic        idle;

  bsk_job_if job ();
  bsk_sb_port_if sb ();
  bsk_slot_if slot ();
  bsk_retire_if retire ();
  bsk_tile_ctrl_if #(.GROUP(GROUP)) tile_ctrl ();
  bsk_surv_if #(.GROUP(GROUP)) surv ();

  bsk_scoreboard #(
      .GROUP(GROUP)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .job      (job),
      .sb       (sb),
      .slot     (slot),
      .retire   (retire),
      .tile_ctrl(tile_ctrl),
      .surv     (surv),
      .survivors(survivors),
      .idle     (idle)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // Slots and their RAM contents
  slot_state_e             state              [    SLOTS];
  int                      writes_left        [    SLOTS];
  int                      generation         [    SLOTS];
  scores_t                 mem_scores         [    SLOTS];
  logic        [LANES-1:0] mem_live           [    SLOTS];
  bit                      written            [    SLOTS];
  int                      active_list        [        $];
  int                      dead_list          [        $];
  int                      dead_timer         [    SLOTS];

  // Pool counts as the bench sees them
  int                      avail_base;
  int                      reserved;
  int                      retiring;

  // Tiles of the running job
  int                      n_tiles;
  int                      tiles_opened;
  int                      next_retire;
  int                      next_commit;
  int                      tile_reserve       [MAX_TILES];
  int                      tile_alloc         [MAX_TILES];
  int                      tile_slots         [MAX_TILES] [    $];
  int                      tile_gens          [MAX_TILES] [    $];
  longint                  tile_m             [MAX_TILES] [GROUP];
  bit                      tile_mv            [MAX_TILES] [GROUP];
  longint                  tile_g             [MAX_TILES] [GROUP];
  bit                      tile_gv            [MAX_TILES] [GROUP];
  longint                  g_max              [    GROUP];
  bit                      g_valid            [    GROUP];
  longint                  offset;

  // Retirement and records
  transfer_t               send_queue         [        $];
  bit                      send_active;
  expect_t                 expect_queue       [        $];
  longint                  accept_time        [        $];
  int                      retire_order       [        $];
  int                      dut_tiles;
  bit                      first_of_tile;
  longint                  last_seen;
  bit                      last_in_tile;
  longint                  expected_survivors;

  // Commit responder
  bit                      commit_busy;
  int                      commit_delay;

  // Lane read check
  bit                      read_pending;
  scores_t                 read_scores;
  logic        [LANES-1:0] read_live;

  // Job mode
  int                      ready_pct;
  int                      write_pct;
  int                      read_pct;
  bit                      hog;
  longint                  cycle;
  longint                  progress_cycle;
  longint                  stall_last;
  int                      stalls;
  int                      slot_records;
  longint                  kept_pairs;
  longint                  live_pairs;
  int                      jobs_done;
  int                      stops;
  int                      resets;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int pick(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic longint random_score();
    int select;
    select = pick(0, 99);
    if (select < 4) return SCORE_MAX;
    if (select < 8) return SCORE_MIN;
    return longint'(pick(-SPREAD, SPREAD));
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("GROUP %0d cycle %0d: %s", GROUP, cycle, message);
  endfunction

  function automatic logic [LANES-1:0] expected_keep(input expect_t entry);
    logic [LANES-1:0] keep;
    for (int lane = 0; lane < LANES; lane++) begin
      int     query;
      longint score;
      query = lane % GROUP;
      score = longint'($signed(entry.scores[lane]));
      keep[lane] = entry.live[lane]
          && (!tile_mv[entry.tile][query]
              || score >= tile_m[entry.tile][query] - offset);
    end
    return keep;
  endfunction

  // Forget every slot, tile and record of the job; RAM contents stay
  function automatic void drop_job();
    for (int s = 0; s < SLOTS; s++) begin
      state[s] = SL_FREE;
    end
    active_list.delete();
    dead_list.delete();
    send_queue.delete();
    expect_queue.delete();
    accept_time.delete();
    retire_order.delete();
    dut_tiles     = 0;
    first_of_tile = 1'b1;
    for (int t = 0; t < MAX_TILES; t++) begin
      tile_slots[t].delete();
      tile_gens[t].delete();
    end
    avail_base   = SLOTS;
    reserved     = 0;
    retiring     = 0;
    send_active  = 1'b0;
    commit_busy  = 1'b0;
    read_pending = 1'b0;
    last_in_tile = 1'b0;
  endfunction

  // ==========================================================================
  // Drive defaults
  // ==========================================================================

  task automatic quiet_inputs();
    job.start             <= 1'b0;
    job.stop              <= 1'b0;
    sb.rd_valid           <= 1'b0;
    sb.rd_request         <= 1'b0;
    sb.wr_valid           <= 1'b0;
    slot.reserve_valid    <= 1'b0;
    slot.alloc_valid      <= 1'b0;
    slot.release_valid    <= 1'b0;
    retire.valid          <= 1'b0;
    tile_ctrl.commit_done <= 1'b0;
    surv.ready            <= 1'b0;
  endtask

  // ==========================================================================
  // Output checks, every cycle
  // ==========================================================================

  task automatic check_outputs();
    int free_now;

    // Pool count within what retirement may have freed already
    free_now = int'(slot.free_count);
    if (free_now < avail_base || free_now > avail_base + retiring) begin
      fail($sformatf("free_count %0d outside %0d..%0d", free_now, avail_base, avail_base + retiring
           ));
    end
    if (slot.alloc_ready !== (reserved > 0)) begin
      fail($sformatf("alloc_ready %0b with %0d reserved", slot.alloc_ready, reserved));
    end

    // Stall spacing
    if (sb.stall === 1'b1) begin
      if (cycle - stall_last <= RETIRE_WAIT) begin
        fail("stall raised again too soon");
      end
      stall_last = cycle;
      stalls++;
    end

    // Idle only with nothing outstanding
    if (idle === 1'b1 && (dut_tiles != 0 || avail_base + retiring != SLOTS)) begin
      fail("idle while the job still holds slots or records");
    end
  endtask

  // ==========================================================================
  // Survivor records
  // ==========================================================================

  task automatic consume();
    expect_t entry;
    logic [LANES-1:0] keep;

    surv.ready <= 1'b0;
    if (!chance(ready_pct)) begin
      return;
    end
    surv.ready <= 1'b1;
    if (surv.valid !== 1'b1) begin
      return;
    end

    // The record is taken at the coming edge
    progress_cycle = cycle;
    if (expect_queue.size() == 0) begin
      fail("unexpected survivor record");
      return;
    end
    entry = expect_queue.pop_front();

    if (surv.kind !== entry.kind) begin
      fail($sformatf("record kind %s, expected %s", surv.kind.name(), entry.kind.name()));
    end
    if (surv.tile_number !== TILE_NUM_W'(entry.tile)) begin
      fail($sformatf("tile number %0d, expected %0d", surv.tile_number, entry.tile));
    end
    if (surv.token_base !== TOKEN_W'(entry.token_base)) begin
      fail($sformatf("token base %0d, expected %0d", surv.token_base, entry.token_base));
    end
    for (int q = 0; q < GROUP; q++) begin
      if (surv.m_valid[q] !== tile_mv[entry.tile][q]
          || surv.g_old_valid[q] !== tile_gv[entry.tile][q]
          || surv.m_tile[q] !== SCORE_W'(tile_m[entry.tile][q])
          || surv.g_old[q] !== SCORE_W'(tile_g[entry.tile][q])) begin
        fail($sformatf("tile maxima of query %0d differ", q));
      end
    end

    case (entry.kind)
      REC_SLOT: begin
        keep = expected_keep(entry);
        if (surv.scores !== entry.scores) begin
          fail("slot scores differ");
        end
        if (surv.keep !== keep) begin
          fail($sformatf("keep %h, expected %h", surv.keep, keep));
        end
        if (surv.job_last !== 1'b0) begin
          fail("job_last on a slot record");
        end
        expected_survivors += $countones(keep);
        kept_pairs += $countones(keep);
        live_pairs += $countones(entry.live);
        slot_records++;
        void'(retire_order.pop_front());
        note_record_slots(entry.slot, entry.generation);
        if (ready_pct == 100 && last_in_tile) begin
          longint reference;
          reference = accept_time.pop_front();
          if (last_seen > reference) begin
            reference = last_seen;
          end
          if (cycle - reference > GAP_BOUND) begin
            fail($sformatf("retirement read took %0d cycles", cycle - reference));
          end
        end else begin
          void'(accept_time.pop_front());
        end
        last_in_tile = 1'b1;
      end
      REC_TILE_START: begin
        last_in_tile = 1'b1;
      end
      default: begin
        if (surv.job_last !== entry.job_last) begin
          fail("job_last differs on tile end");
        end
        last_in_tile = 1'b0;
        dut_tiles--;
      end
    endcase
    last_seen = cycle;
  endtask

  // Retired slots return to the bench pool once their record is out
  task automatic note_record_slots(input int slot_number, input int slot_generation);
    if (state[slot_number] == SL_RETIRING && generation[slot_number] == slot_generation) begin
      state[slot_number] = SL_FREE;
      avail_base++;
      retiring--;
    end
  endtask

  // ==========================================================================
  // Scheduler model
  // ==========================================================================

  task automatic schedule();
    slot.reserve_valid <= 1'b0;
    slot.alloc_valid   <= 1'b0;
    slot.release_valid <= 1'b0;

    // Open a tile
    if (tiles_opened < n_tiles && tiles_opened - next_retire < int'(MAX_OPEN) && chance(20)) begin
      int count;
      int limit;
      limit = (avail_base < int'(TILE_SLOTS)) ? avail_base : int'(TILE_SLOTS);
      count = chance(10) ? 0 : pick(0, limit);
      if (chance(10)) begin
        count = limit;
      end
      slot.reserve_valid <= 1'b1;
      slot.reserve_count <= (SB_SLOT_W + 1)'(count);
      tile_reserve[tiles_opened] = count;
      tile_alloc[tiles_opened]   = 0;
      tile_slots[tiles_opened].delete();
      tile_gens[tiles_opened].delete();
      avail_base -= count;
      reserved += count;
      tiles_opened++;
    end

    // Allocate for the oldest tile still short of slots
    for (int t = next_retire; t < tiles_opened; t++) begin
      if (tile_alloc[t] < tile_reserve[t]) begin
        if (chance(70)) begin
          slot.alloc_valid <= 1'b1;
          if (slot.alloc_ready === 1'b1) begin
            int s;
            s = int'(slot.alloc_slot);
            if (s >= int'(SLOTS) || !(state[s] inside {SL_FREE, SL_RETIRING})) begin
              fail($sformatf("slot %0d handed out while in use", s));
            end else begin
              if (state[s] == SL_RETIRING) begin
                retiring--;
                avail_base++;
              end
              state[s] = SL_ACTIVE;
              generation[s]++;
              writes_left[s] = pick(1, 3);
              tile_slots[t].push_back(s);
              tile_gens[t].push_back(generation[s]);
              active_list.push_back(s);
              tile_alloc[t]++;
              reserved--;
              progress_cycle = cycle;
            end
          end
        end
        break;
      end
    end

    // Release one dead slot
    foreach (dead_list[i]) begin
      if (dead_timer[dead_list[i]] > 0) begin
        dead_timer[dead_list[i]]--;
      end
    end
    foreach (dead_list[i]) begin
      if (dead_timer[dead_list[i]] == 0) begin
        int s;
        s = dead_list[i];
        dead_list.delete(i);
        slot.release_valid <= 1'b1;
        slot.release_slot  <= SB_SLOT_W'(s);
        state[s] = SL_FREE;
        avail_base++;
        break;
      end
    end

    // Build the retire list of the oldest tile once all its slots are done
    if (next_retire < tiles_opened && tile_alloc[next_retire] == tile_reserve[next_retire]) begin
      bit ready_to_retire;
      ready_to_retire = 1'b1;
      for (int i = 0; i < tile_slots[next_retire].size(); i++) begin
        if (state[tile_slots[next_retire][i]] == SL_ACTIVE
            && generation[tile_slots[next_retire][i]] == tile_gens[next_retire][i]) begin
          ready_to_retire = 1'b0;
        end
      end
      if (ready_to_retire) begin
        retire_tile(next_retire);
        next_retire++;
      end
    end
  endtask

  task automatic retire_tile(input int t);
    expect_t   entry;
    transfer_t transfer;
    int        finished;
    bit        job_last;

    job_last         = t == n_tiles - 1;
    entry.kind       = REC_TILE_START;
    entry.tile       = t;
    entry.token_base = t * TILE_TOKENS;
    entry.scores     = '0;
    entry.live       = '0;
    entry.job_last   = 1'b0;
    entry.slot       = -1;
    expect_queue.push_back(entry);

    finished = 0;
    for (int i = 0; i < tile_slots[t].size(); i++) begin
      int s;
      s = tile_slots[t][i];

      // A dead slot may already serve a younger tile
      if (state[s] == SL_FINISHED && generation[s] == tile_gens[t][i]) begin
        transfer.tile       = t;
        transfer.slot_valid = 1'b1;
        transfer.slot       = s;
        transfer.token_base = t * TILE_TOKENS + i * TPS;
        transfer.last       = 1'b0;
        transfer.job_last   = job_last;
        send_queue.push_back(transfer);
        entry.kind       = REC_SLOT;
        entry.token_base = transfer.token_base;
        entry.scores     = mem_scores[s];
        entry.live       = mem_live[s];
        entry.slot       = s;
        entry.generation = generation[s];
        expect_queue.push_back(entry);
        finished++;
      end
    end
    if (finished == 0) begin
      transfer.tile       = t;
      transfer.slot_valid = 1'b0;
      transfer.slot       = pick(0, SLOTS - 1);
      transfer.token_base = pick(0, 1 << TOKEN_W - 1);
      transfer.job_last   = job_last;
      send_queue.push_back(transfer);
    end
    send_queue[send_queue.size()-1].last = 1'b1;

    entry.kind                           = REC_TILE_END;
    entry.token_base                     = t * TILE_TOKENS;
    entry.scores                         = '0;
    entry.live                           = '0;
    entry.job_last                       = job_last;
    entry.slot                           = -1;
    expect_queue.push_back(entry);
  endtask

  task automatic send_retire();
    transfer_t transfer;

    if (send_queue.size() == 0) begin
      retire.valid <= 1'b0;
      return;
    end
    if (!send_active && !chance(70)) begin
      retire.valid <= 1'b0;
      return;
    end
    transfer = send_queue[0];
    send_active = 1'b1;
    retire.valid      <= 1'b1;
    retire.tile       <= OPEN_TILE_W'(transfer.tile);
    retire.slot_valid <= transfer.slot_valid;
    retire.slot       <= SB_SLOT_W'(transfer.slot);
    retire.token_base <= TOKEN_W'(transfer.token_base);
    retire.last       <= transfer.last;
    retire.job_last   <= transfer.job_last;
    if (retire.ready === 1'b1) begin
      void'(send_queue.pop_front());
      send_active = 1'b0;
      progress_cycle = cycle;
      if (first_of_tile) begin
        dut_tiles++;
      end
      first_of_tile = transfer.last;
      if (transfer.slot_valid) begin
        state[transfer.slot] = SL_RETIRING;
        retiring++;
        accept_time.push_back(cycle + 1);
        retire_order.push_back(transfer.slot);
      end
    end
  endtask

  // ==========================================================================
  // Threshold model
  // ==========================================================================

  task automatic answer_commit();
    tile_ctrl.commit_done <= 1'b0;
    if (tile_ctrl.commit_valid !== 1'b1) begin
      return;
    end
    if (!commit_busy) begin
      commit_busy  = 1'b1;
      commit_delay = pick(0, 4);
    end
    if (commit_delay > 0) begin
      commit_delay--;
      return;
    end
    if (next_commit >= next_retire) begin
      fail("commit of a tile that was not sent for retirement");
      return;
    end
    if (tile_ctrl.commit_tile !== OPEN_TILE_W'(next_commit)) begin
      fail($sformatf(
           "commit of tile index %0d, expected %0d", tile_ctrl.commit_tile, next_commit % OPEN_TILES
           ));
    end

    // M(t) = max(G, T(t)), which never falls
    for (int q = 0; q < GROUP; q++) begin
      tile_g[next_commit][q]  = g_valid[q] ? g_max[q] : random_score();
      tile_gv[next_commit][q] = g_valid[q];
      if (g_valid[q]) begin
        tile_mv[next_commit][q] = 1'b1;
        tile_m[next_commit][q]  = chance(50) ? g_max[q] : g_max[q] + longint'(pick(0, SPREAD));
        if (tile_m[next_commit][q] > SCORE_MAX) begin
          tile_m[next_commit][q] = SCORE_MAX;
        end
      end else begin
        tile_mv[next_commit][q] = !chance(10);
        tile_m[next_commit][q]  = random_score();
      end
      if (tile_mv[next_commit][q]) begin
        g_max[q]   = tile_m[next_commit][q];
        g_valid[q] = 1'b1;
      end
      tile_ctrl.m_tile[q]      <= SCORE_W'(tile_m[next_commit][q]);
      tile_ctrl.m_valid[q]     <= tile_mv[next_commit][q];
      tile_ctrl.g_old[q]       <= SCORE_W'(tile_g[next_commit][q]);
      tile_ctrl.g_old_valid[q] <= tile_gv[next_commit][q];
    end
    tile_ctrl.commit_done <= 1'b1;
    commit_busy = 1'b0;
    next_commit++;
  endtask

  // ==========================================================================
  // Lane model
  // ==========================================================================

  task automatic lanes();
    sb.rd_valid   <= 1'b0;
    sb.rd_request <= 1'b0;
    sb.wr_valid   <= 1'b0;

    // A stalled lane pipeline may still hold its read request, at any bank
    if (sb.stall === 1'b1) begin
      if (chance(50)) begin
        sb.rd_request <= 1'b1;
        sb.rd_slot    <= SB_SLOT_W'(pick(0, SLOTS - 1));
      end
      return;
    end

    // The read is modeled before the write, because a read of the word
    // written in the same cycle returns the old word. A hogging lane aims at
    // the bank of a slot waiting for retirement.
    if (chance(read_pct)) begin
      int want_parity;
      want_parity = pick(0, 1);
      if (hog && retire_order.size() != 0) begin
        int index;
        index = pick(0, 2);
        if (index >= retire_order.size()) begin
          index = retire_order.size() - 1;
        end
        want_parity = retire_order[index] % 2;
      end
      for (int attempt = 0; attempt < 16; attempt++) begin
        int s;
        s = pick(0, SLOTS - 1);
        s = (s & ~1) | want_parity;
        if (written[s]) begin
          sb.rd_valid   <= 1'b1;
          sb.rd_request <= 1'b1;
          sb.rd_slot    <= SB_SLOT_W'(s);
          read_pending = 1'b1;
          read_scores  = mem_scores[s];
          read_live    = mem_live[s];
          break;
        end
      end
    end

    if (active_list.size() != 0 && chance(write_pct)) begin
      int index;
      int s;
      scores_t scores;
      logic [LANES-1:0] live;
      index = pick(0, active_list.size() - 1);
      s     = active_list[index];
      for (int lane = 0; lane < LANES; lane++) begin
        scores[lane] = SCORE_W'(random_score());
      end
      live = $urandom;
      writes_left[s]--;
      if (writes_left[s] == 0) begin
        active_list.delete(index);
        if (chance(25)) begin
          live          = '0;
          state[s]      = SL_DEAD;
          dead_timer[s] = pick(0, 8);
          dead_list.push_back(s);
        end else begin
          if (chance(10)) begin
            live = '1;
          end
          state[s] = SL_FINISHED;
        end
      end
      sb.wr_valid     <= 1'b1;
      sb.wr_slot      <= SB_SLOT_W'(s);
      sb.wr_slot_copy <= {SB_WRITE_COPIES{SB_SLOT_W'(s)}};
      sb.wr_scores    <= scores;
      sb.wr_live      <= live;
      mem_scores[s]  = scores;
      mem_live[s]    = live;
      written[s]     = 1'b1;
      progress_cycle = cycle;
    end
  endtask

  // ==========================================================================
  // Job sequence
  // ==========================================================================

  // Lane read data is valid only in the cycle after the read, because the
  // banks read in every cycle
  task automatic wait_cycle();
    @(negedge clk);
    cycle++;
    if (read_pending) begin
      if (sb.rd_scores !== read_scores || sb.rd_live !== read_live) begin
        fail("lane read data differs from the written word");
      end
      read_pending = 1'b0;
    end
    if (cycle - progress_cycle > STALL_LIMIT) begin
      fail("no progress");
      $finish;
    end
  endtask

  task automatic do_reset(input int length);
    rst_n <= 1'b0;
    quiet_inputs();
    drop_job();
    repeat (length) begin
      wait_cycle();
    end
    rst_n <= 1'b1;
    wait_cycle();
    if (idle !== 1'b1 || slot.free_count !== (SB_SLOT_W + 1)'(SLOTS) || surv.valid !== 1'b0
        || tile_ctrl.commit_valid !== 1'b0 || sb.stall !== 1'b0) begin
      fail("state after reset");
    end
    progress_cycle = cycle;
  endtask

  task automatic start_job();
    job_t job_context;
    logic [$bits(job_t)+31:0] fill;
    int select;

    for (int i = 0; i < $bits(job_t) + 31; i += 32) begin
      fill[i+:32] = $urandom;
    end
    job_context = job_t'(fill[$bits(job_t)-1:0]);
    select = pick(0, 99);
    if (select < 20) begin
      offset = 0;
    end else if (select < 55) begin
      offset = longint'(pick(0, SPREAD));
    end else if (select < 75) begin
      offset = 64'hFFFF_FFFF;
    end else begin
      offset = longint'($urandom);
    end
    job_context.desc.offset = 32'(offset);

    n_tiles                 = pick(1, MAX_TILES);
    tiles_opened            = 0;
    next_retire             = 0;
    next_commit             = 0;
    for (int q = 0; q < GROUP; q++) begin
      g_valid[q] = 1'b0;
    end
    select             = pick(0, 2);
    ready_pct          = (select == 0) ? 100 : (select == 1) ? 60 : 25;
    hog                = chance(40);
    read_pct           = hog ? 100 : pick(20, 80);
    write_pct          = pick(30, 90);
    expected_survivors = 0;
    last_seen          = cycle;

    job.job   <= job_context;
    job.start <= 1'b1;
    wait_cycle();
    job.start <= 1'b0;
    wait_cycle();
    if (survivors !== '0) begin
      fail("survivor count not cleared at start");
    end
  endtask

  task automatic run_cycle();
    check_outputs();
    consume();
    answer_commit();
    send_retire();
    schedule();
    lanes();
    wait_cycle();
  endtask

  initial begin
    int abort_at;
    int mode;
    int gap;

    done = 1'b0;
    errors = 0;
    cycle = 0;
    stall_last = -100;
    stalls = 0;
    slot_records = 0;
    kept_pairs = 0;
    live_pairs = 0;
    jobs_done = 0;
    stops = 0;
    resets = 0;
    progress_cycle = 0;
    for (int s = 0; s < SLOTS; s++) begin
      written[s]    = 1'b0;
      generation[s] = 0;
    end
    job.job <= '0;
    ready_pct = 100;
    do_reset(3);

    for (int j = 0; j < int'(JOBS); j++) begin
      start_job();

      // Some jobs end early by stop or by reset
      mode     = pick(0, 99);
      abort_at = (mode < 70) ? -1 : pick(20, 600);

      while (1) begin
        if (abort_at == 0) begin
          break;
        end
        if (abort_at > 0) begin
          abort_at--;
        end
        if (next_retire == n_tiles && send_queue.size() == 0 && expect_queue.size() == 0
            && dead_list.size() == 0 && retiring == 0) begin
          break;
        end
        run_cycle();
      end

      if (abort_at == 0 && mode < 85) begin
        quiet_inputs();
        job.stop <= 1'b1;
        drop_job();
        wait_cycle();
        job.stop <= 1'b0;
        stops++;
        repeat (3) begin
          wait_cycle();
          if (surv.valid !== 1'b0 || tile_ctrl.commit_valid !== 1'b0) begin
            fail("records or commits after stop");
          end
        end
        if (idle !== 1'b1 || slot.free_count !== (SB_SLOT_W + 1)'(SLOTS)) begin
          fail("not idle with every slot free after stop");
        end
      end else if (abort_at == 0) begin
        do_reset(pick(1, 5));
        resets++;
      end else begin
        quiet_inputs();
        repeat (4) begin
          wait_cycle();
        end
        if (survivors !== 32'(expected_survivors)) begin
          fail($sformatf("survivors %0d, expected %0d", survivors, expected_survivors));
        end
        if (idle !== 1'b1 || slot.free_count !== (SB_SLOT_W + 1)'(SLOTS)) begin
          fail("not idle with every slot free after the job");
        end
        jobs_done++;
      end
      gap = pick(1, 10);
      repeat (gap) begin
        wait_cycle();
      end
    end

    $display("GROUP %0d: %0d jobs done, %0d stopped, %0d reset, %0d slot records, %0d stalls",
             GROUP, jobs_done, stops, resets, slot_records, stalls);
    $display("GROUP %0d: %0d of %0d live pairs kept", GROUP, kept_pairs, live_pairs);
    done = 1'b1;
  end

endmodule
