// ============================================================================
// tb_lane_array_env.sv : lane array stimulus, scoreboard model and checks
// ============================================================================

module tb_lane_array_env
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned JOBS  = 64
) (
    input  logic clk,
    output logic done
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned TPS = LANES / GROUP;
  localparam int unsigned H_FULL = 128;
  localparam int unsigned MAX_SECTORS = 12;
  localparam int unsigned MAX_TOKENS = MAX_SECTORS * 8;
  localparam int unsigned LAST_PLANE = KEY_BITS - 1;
  localparam int unsigned JOB_CYCLES = 40000;
  localparam int unsigned ERROR_LIMIT = 20;

  typedef enum int {
    CASE_RANDOM,
    CASE_ZERO_QUERY,
    CASE_MIN_BY_MIN,
    CASE_NO_PRUNE,
    CASE_EQUAL_SCORES,
    CASE_TIGHT,
    CASE_TREE_MAX,
    CASE_TREE_SUM,
    CASE_BACK_TO_BACK,
    CASE_KINDS
  } case_e;

  typedef struct {
    int     sector;
    int     slot_index;
    int     slot;
    int     plane;
    int     tile;
    int     run;
    int     run_sector;
    bit     lookahead;
    longint eta_early[GROUP];
    bit     eta_early_valid[GROUP];
    bit     present[GROUP];
    longint bound[GROUP];
    bit     slot_live;
  } item_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic rst_n;

  bsk_job_if job ();
  bsk_query_if #(.GROUP(GROUP)) query ();
  bsk_key_beat_if key_beat ();
  bsk_sb_port_if sb ();
  bsk_lb_if #(.GROUP(GROUP)) lb ();
  bsk_beat_result_if beat_result ();
  logic idle;

  // The scoreboard's stall copies all follow its stall register
  assign sb.stall_lanes  = {($bits(sb.stall_lanes)) {sb.stall}};
  assign sb.stall_shared = sb.stall;

  bsk_lane_array #(
      .GROUP(GROUP),
      .H_MAX(H_FULL)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job),
      .query      (query),
      .key_beat   (key_beat),
      .sb         (sb),
      .lb         (lb),
      .beat_result(beat_result),
      .idle       (idle)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  int                         errors;
  int                         checked_writes;
  int                         cycle_number;
  int                         last_take_cycle;
  int                         last_take_sector;
  int                         take_streak;
  int                         longest_streak;
  int                         streaks_of_three;
  int                         cycles_of_three;
  int                         checked_pairs;
  int                         pruned_pairs;

  case_e                      job_case;
  bit                         h128;
  int                         head_dim;
  int                         group_size;
  int                         sectors;
  int                         sector_tokens;
  int                         slot_count;
  int                         first_token;
  int                         context_length;
  bit                         lookahead_on;
  int                         lookahead_depth;
  int                         stall_percent;
  int                         gap_percent;
  int                         eta_percent;
  bit                         offset_max;
  longint                     offset;
  longint                     tile_delta       [ OPEN_TILES];

  int                         q_value          [      GROUP] [            H_FULL];
  int                         key_value        [ MAX_TOKENS] [            H_FULL];
  longint                     positive_sum     [      GROUP];
  longint                     negative_sum     [      GROUP];
  int                         visible_end      [      GROUP];
  bit                         pair_live        [      GROUP] [        MAX_TOKENS];

  int                         sector_slot      [MAX_SECTORS] [SLOTS_PER_BEAT_MAX];
  int                         sector_run_sector[MAX_SECTORS];
  int                         sector_tile      [MAX_SECTORS];
  int                         sector_sent      [MAX_SECTORS];
  int                         sector_done      [MAX_SECTORS];
  int                         sector_results   [MAX_SECTORS];
  bit                         sector_live_acc  [MAX_SECTORS];
  bit                         sector_dead      [MAX_SECTORS];
  bit                         sector_finished  [MAX_SECTORS];

  longint                     seen_bound       [      GROUP];
  bit                         seen_valid       [      GROUP];

  item_t                      write_queue      [          $];
  item_t                      result_queue     [          $];

  logic   [LANES*SCORE_W-1:0] mem_scores       [   SB_SLOTS];
  logic   [        LANES-1:0] mem_live         [   SB_SLOTS];

  bit                         beat_pending;
  int                         beat_sector;
  int                         beat_plane;
  bit                         beat_lookahead;

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================

  function automatic int h_count();
    return h128 ? 128 : 64;
  endfunction

  // Key value with the planes after `plane` cleared
  function automatic longint key_prefix(int value, int plane);
    int shift;
    shift = LAST_PLANE - plane;
    return longint'((value >>> shift) <<< shift);
  endfunction

  function automatic longint partial_score(int query_index, int token, int plane);
    longint total;
    total = 0;
    for (int h = 0; h < h_count(); h++) begin
      total += longint'(q_value[query_index][h]) * key_prefix(key_value[token][h], plane);
    end
    return total;
  endfunction

  function automatic longint unseen(int plane);
    return (longint'(1) <<< (LAST_PLANE - plane)) - 1;
  endfunction

  function automatic int lane_token(int sector, int slot_index, int lane);
    return sector * sector_tokens + slot_index * TPS + lane / GROUP;
  endfunction

  function automatic longint eta_value(int tile, int query_index);
    return seen_bound[query_index] - offset - tile_delta[tile];
  endfunction

  task automatic fail(string message);
    errors++;
    $error("GROUP %0d job case %s: %s", GROUP, job_case.name(), message);
    if (errors >= ERROR_LIMIT) begin
      $finish;
    end
  endtask

  // ==========================================================================
  // Job set-up
  // ==========================================================================

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int random_int12();
    return random_range(-2048, 2047);
  endfunction

  // Maximum tree: row r scores column tree_column(r) alone, and each slot puts
  // the row's two largest bounds, one apart, on a different pair of positions,
  // so every level decides alone. Invisible tokens hold the highest key.
  function automatic int tree_column(int row, int number);
    return (7 * row + number) % head_dim;
  endfunction

  function automatic int tree_weight(int row);
    unique case (row % 4)
      0:       return 1;
      1:       return -1;
      2:       return 2047;
      default: return -2048;
    endcase
  endfunction

  function automatic int tree_key(int row, int token);
    int pattern;
    int winner;
    int runner;
    int base;
    int value;
    pattern = (token / TPS + row) % (TPS * (TPS - 1));
    winner  = pattern / (TPS - 1);
    runner  = pattern % (TPS - 1);
    if (runner >= winner) runner++;
    unique case ((token / TPS + 3 * row) % 4)
      0:       base = 0;
      1:       base = 2047;
      2:       base = -1990;
      default: base = random_range(-1990, 2047);
    endcase
    if (token % TPS == winner) value = base;
    else if (token % TPS == runner) value = base - 1;
    else value = base - 2 - random_range(0, 50);
    return (tree_weight(row) < 0) ? -value : value;
  endfunction

  // Adder tree: extreme weights of both signs in blocks of 2^(r mod 7)
  // elements, so one level sees its largest sums and the next cancels them
  function automatic int tree_sum_weight(int row, int h);
    return ((h >> (row % 7)) & 1) ? -2048 : 2047;
  endfunction

  task automatic setup_job(int number);
    int pick;
    int slot_pool[SB_SLOTS];

    job_case      = case_e'(number % CASE_KINDS);
    h128          = $urandom % 2;
    head_dim      = h128 ? 128 : 64;
    sector_tokens = 512 / head_dim;
    slot_count    = sector_tokens / TPS;
    sectors       = ($urandom % 3 == 0) ? random_range(1, 2) : random_range(2, MAX_SECTORS);
    first_token   = random_range(0, 80) * sector_tokens;
    group_size    = random_range(1, GROUP);
    if (job_case inside {CASE_TREE_MAX, CASE_TREE_SUM}) group_size = GROUP;
    lookahead_on  = (sectors <= 2) || ($urandom % 2);
    // Draw once, because a unique case may evaluate its expression again
    pick = $urandom % 4;
    unique case (pick)
      0:       lookahead_depth = 2;
      1:       lookahead_depth = 3;
      2:       lookahead_depth = 4;
      default: lookahead_depth = KEY_BITS;
    endcase
    if (!lookahead_on) lookahead_depth = 1;
    stall_percent = (number % 3 == 0) ? 0 : random_range(5, 40);
    gap_percent   = random_range(0, 50);
    eta_percent   = random_range(10, 100);
    offset_max    = (job_case inside {CASE_NO_PRUNE, CASE_TREE_MAX});

    // One or two sectors with every plane requested at once, so a slot's
    // beats follow each other on consecutive cycles
    if (job_case == CASE_BACK_TO_BACK) begin
      h128            = (number % 4 != 3);
      head_dim        = h128 ? 128 : 64;
      sector_tokens   = 512 / head_dim;
      slot_count      = sector_tokens / TPS;
      sectors         = random_range(1, 2);
      first_token     = random_range(0, 80) * sector_tokens;
      lookahead_on    = 1'b1;
      lookahead_depth = KEY_BITS;
      gap_percent     = 0;
      stall_percent   = (number % 2) ? 0 : 10;
      offset_max      = (number % 3 == 0);
    end
    unique case (job_case)
      CASE_TIGHT:        offset = 0;
      CASE_EQUAL_SCORES: offset = 0;
      CASE_ZERO_QUERY:   offset = 0;
      default:           offset = longint'($urandom % (1 << random_range(4, 24)));
    endcase
    if (offset_max) begin
      offset = 64'hFFFF_FFFF;
    end
    for (int tile = 0; tile < OPEN_TILES; tile++) begin
      tile_delta[tile] = (job_case inside {CASE_TIGHT, CASE_EQUAL_SCORES, CASE_ZERO_QUERY})
                         ? 0 : longint'($urandom % (1 << 20));
    end

    // Query rows
    for (int row = 0; row < GROUP; row++) begin
      for (int h = 0; h < H_FULL; h++) begin
        int value;
        unique case (job_case)
          CASE_ZERO_QUERY: value = 0;
          CASE_MIN_BY_MIN: value = -2048;
          CASE_TREE_MAX:   value = (h == tree_column(row, number)) ? tree_weight(row) : 0;
          CASE_TREE_SUM:   value = tree_sum_weight(row, h);
          default:         value = ($urandom % 8 == 0) ? ((h % 2) ? 2047 : -2048) : random_int12();
        endcase
        q_value[row][h] = (row < group_size && h < head_dim) ? value : 0;
      end
      positive_sum[row] = 0;
      negative_sum[row] = 0;
      for (int h = 0; h < H_FULL; h++) begin
        if (q_value[row][h] > 0) positive_sum[row] += q_value[row][h];
        if (q_value[row][h] < 0) negative_sum[row] += q_value[row][h];
      end
    end

    // Keys
    for (int token = 0; token < MAX_TOKENS; token++) begin
      for (int h = 0; h < H_FULL; h++) begin
        unique case (job_case)
          CASE_MIN_BY_MIN:   key_value[token][h] = -2048;
          CASE_EQUAL_SCORES: key_value[token][h] = key_value[0][h];
          CASE_TREE_SUM: begin
            unique case (token % 4)
              0:       key_value[token][h] = -1;
              1:       key_value[token][h] = 0;
              2:       key_value[token][h] = -2048;
              default: key_value[token][h] = 2047;
            endcase
          end
          default:           key_value[token][h] = random_int12();
        endcase
        if (job_case == CASE_EQUAL_SCORES && token == 0) begin
          key_value[token][h] = random_int12();
        end
      end
    end

    // Causal limits: a partial last sector and a prefill chunk
    context_length = first_token + sectors * sector_tokens - random_range(0, sector_tokens - 1);
    for (int row = 0; row < GROUP; row++) begin
      int position;
      position = context_length - 1 - random_range(0, sectors * sector_tokens);
      if (position < 0) position = 0;
      if ($urandom % 4 == 0) position = context_length + random_range(0, 9);
      visible_end[row] = (row < group_size)
                         ? ((position + 1 < context_length) ? position + 1 : context_length) : 0;
      for (int token = 0; token < MAX_TOKENS; token++) begin
        pair_live[row][token] = (first_token + token < visible_end[row]);
      end
      seen_valid[row] = 1'b0;
      seen_bound[row] = 0;
    end

    if (job_case == CASE_TREE_MAX) begin
      for (int row = 0; row < GROUP; row++) begin
        for (int token = 0; token < MAX_TOKENS; token++) begin
          key_value[token][tree_column(row, number)] =
              pair_live[row][token] ? tree_key(row, token) : ((tree_weight(row) < 0) ? -2047 : 2047);
        end
      end
    end

    // Distinct slots
    for (int slot = 0; slot < SB_SLOTS; slot++) slot_pool[slot] = slot;
    slot_pool.shuffle();
    pick = 0;
    for (int sector = 0; sector < MAX_SECTORS; sector++) begin
      for (int index = 0; index < SLOTS_PER_BEAT_MAX; index++) begin
        sector_slot[sector][index] = slot_pool[pick];
        pick++;
      end
      sector_run_sector[sector] = random_range(0, 15);
      sector_tile[sector]       = random_range(0, OPEN_TILES - 1);
      sector_sent[sector]       = 0;
      sector_done[sector]       = 0;
      sector_results[sector]    = 0;
      sector_live_acc[sector]   = 1'b0;
      sector_dead[sector]       = (sector >= sectors);
      sector_finished[sector]   = 1'b0;
    end

    write_queue.delete();
    result_queue.delete();
    beat_pending = 1'b0;
  endtask

  // Each field is built whole and assigned once
  task automatic drive_query();
    logic signed [GROUP-1:0][   H_FULL-1:0][    Q_W-1:0] rows;
    logic signed [GROUP-1:0][ KEY_BITS-1:0][BOUND_W-1:0] upper;
    logic signed [GROUP-1:0][ KEY_BITS-1:0][BOUND_W-1:0] lower;
    logic        [GROUP-1:0][CONTEXT_W-1:0]              ends;
    for (int row = 0; row < GROUP; row++) begin
      for (int h = 0; h < H_FULL; h++) begin
        rows[row][h] = Q_W'(q_value[row][h]);
      end
      for (int plane = 0; plane < KEY_BITS; plane++) begin
        upper[row][plane] = BOUND_W'(positive_sum[row] * unseen(plane));
        lower[row][plane] = BOUND_W'(negative_sum[row] * unseen(plane));
      end
      ends[row] = CONTEXT_W'(visible_end[row]);
    end
    query.q           <= rows;
    query.ub_margin   <= upper;
    query.lb_margin   <= lower;
    query.visible_end <= ends;
    query.h128        <= h128;
  endtask

  // ==========================================================================
  // Key beat source
  // ==========================================================================

  function automatic bit sector_ready(int sector);
    return !sector_dead[sector] && !sector_finished[sector] && sector_sent[sector] < KEY_BITS
           && (sector_sent[sector] - sector_done[sector]) < lookahead_depth;
  endfunction

  task automatic present_beat(int sector);
    logic [DATA_W-1:0] data;
    int plane;
    plane = sector_sent[sector];
    data  = '0;
    for (int unit_token = 0; unit_token < sector_tokens; unit_token++) begin
      for (int h = 0; h < head_dim; h++) begin
        logic [Q_W-1:0] bits;
        bits = Q_W'(key_value[sector*sector_tokens+unit_token][h]);
        data[unit_token*head_dim+h] = bits[LAST_PLANE-plane];
      end
    end
    key_beat.valid      <= 1'b1;
    key_beat.data       <= data;
    key_beat.plane      <= PLANE_W'(plane);
    key_beat.tile       <= OPEN_TILE_W'(sector_tile[sector]);
    key_beat.token_base <= TOKEN_W'(first_token + sector * sector_tokens);
    for (int index = 0; index < SLOTS_PER_BEAT_MAX; index++) begin
      key_beat.slots[index] <= SB_SLOT_W'(sector_slot[sector][index]);
    end
    key_beat.slot_count <= 3'(slot_count);
    key_beat.run        <= 7'(sector);
    key_beat.run_sector <= 4'(sector_run_sector[sector]);
    beat_lookahead = (sector_sent[sector] != sector_done[sector]);
    key_beat.lookahead <= beat_lookahead;
    beat_pending = 1'b1;
    beat_sector  = sector;
    beat_plane   = plane;
  endtask

  task automatic accept_beat();
    int sector;
    sector = beat_sector;
    if (cycle_number == last_take_cycle + slot_count && sector == last_take_sector) begin
      take_streak++;
    end else begin
      take_streak = 1;
    end
    if (take_streak == 3) streaks_of_three++;
    if (take_streak == 3 && slot_count == 1) cycles_of_three++;
    if (take_streak > longest_streak) longest_streak = take_streak;
    last_take_cycle  = cycle_number;
    last_take_sector = sector;
    for (int index = 0; index < slot_count; index++) begin
      item_t item;
      item.sector     = sector;
      item.slot_index = index;
      item.slot       = sector_slot[sector][index];
      item.plane      = beat_plane;
      item.tile       = sector_tile[sector];
      item.run        = sector;
      item.run_sector = sector_run_sector[sector];
      item.lookahead  = beat_lookahead;
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        item.eta_early[query_index]       = $signed(lb.eta[item.tile][query_index]);
        item.eta_early_valid[query_index] = lb.eta_valid[item.tile][query_index];
        item.present[query_index]         = 1'b0;
        item.bound[query_index]           = 0;
      end
      item.slot_live = 1'b0;
      write_queue.push_back(item);
    end
    sector_sent[sector]++;
    beat_pending = 1'b0;
  endtask

  // ==========================================================================
  // Write, bound and result checks
  // ==========================================================================

  task automatic check_write();
    item_t item;
    if (write_queue.size() == 0) begin
      fail("scoreboard write with no beat outstanding");
      return;
    end
    item = write_queue.pop_front();
    if (sb.wr_slot != SB_SLOT_W'(item.slot)) begin
      fail($sformatf("write slot %0d, expected %0d", sb.wr_slot, item.slot));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int     query_index;
      int     token;
      longint score;
      longint upper;
      longint lower;
      bit     must_prune;
      bit     may_prune;
      longint eta_late;
      bit     eta_late_valid;
      query_index = lane % GROUP;
      token       = lane_token(item.sector, item.slot_index, lane);
      if (!pair_live[query_index][token]) begin
        if (sb.wr_live[lane]) begin
          fail($sformatf(
               "dead pair (%0d, %0d) written live at plane %0d", query_index, token, item.plane));
        end
        continue;
      end
      score = partial_score(query_index, token, item.plane);
      upper = score + positive_sum[query_index] * unseen(item.plane);
      lower = score + negative_sum[query_index] * unseen(item.plane);
      if ($signed(sb.wr_scores[lane]) != score) begin
        fail($sformatf(
             "pair (%0d, %0d) plane %0d score %0d, expected %0d",
             query_index,
             token,
             item.plane,
             $signed(
                 sb.wr_scores[lane]
             ),
             score
             ));
      end
      eta_late       = $signed(lb.eta[item.tile][query_index]);
      eta_late_valid = lb.eta_valid[item.tile][query_index];
      must_prune     = item.eta_early_valid[query_index] && upper < item.eta_early[query_index];
      may_prune      = eta_late_valid && upper < eta_late;
      if (must_prune && sb.wr_live[lane]) begin
        fail($sformatf(
             "pair (%0d, %0d) plane %0d bound %0d below %0d kept live",
             query_index,
             token,
             item.plane,
             upper,
             item.eta_early[query_index]
             ));
      end
      if (!may_prune && !sb.wr_live[lane]) begin
        fail($sformatf(
             "pair (%0d, %0d) plane %0d bound %0d pruned", query_index, token, item.plane, upper));
      end
      if (!sb.wr_live[lane]) pruned_pairs++;
      pair_live[query_index][token] = sb.wr_live[lane];
      if (!item.present[query_index] || lower > item.bound[query_index]) begin
        item.bound[query_index] = lower;
      end
      item.present[query_index] = 1'b1;
      checked_pairs++;
    end
    item.slot_live = (sb.wr_live != '0);
    checked_writes++;
    result_queue.push_back(item);
  endtask

  task automatic check_result();
    item_t item;
    if (result_queue.size() == 0) begin
      fail("lower bound with no write before it");
      return;
    end
    item = result_queue.pop_front();
    if (!beat_result.valid) fail("lower bound without a beat result");
    if (lb.lb_tile != OPEN_TILE_W'(item.tile)) fail("lower-bound tile");
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      if (lb.lb_present[query_index] != item.present[query_index]) begin
        fail($sformatf(
             "query %0d bound present %0b, expected %0b",
             query_index,
             lb.lb_present[query_index],
             item.present[query_index]
             ));
      end else if (item.present[query_index] && $signed(
              lb.lb[query_index]
          ) != item.bound[query_index]) begin
        fail($sformatf(
             "query %0d lower bound %0d, expected %0d",
             query_index,
             $signed(
                 lb.lb[query_index]
             ),
             item.bound[query_index]
             ));
      end
      if (item.present[query_index]
          && (!seen_valid[query_index] || item.bound[query_index] > seen_bound[query_index])) begin
        seen_bound[query_index] = item.bound[query_index];
        seen_valid[query_index] = 1'b1;
      end
    end
    if (beat_result.run != 7'(item.run) || beat_result.run_sector != 4'(item.run_sector)
        || beat_result.plane != PLANE_W'(item.plane) || beat_result.lookahead != item.lookahead) begin
      fail($sformatf(
           "beat result run %0d sector %0d plane %0d lookahead %0b, expected %0d %0d %0d %0b",
           beat_result.run,
           beat_result.run_sector,
           beat_result.plane,
           beat_result.lookahead,
           item.run,
           item.run_sector,
           item.plane,
           item.lookahead
           ));
    end
    if (beat_result.live != item.slot_live) fail("beat result live");
    if (beat_result.finished != (item.slot_live && item.plane == LAST_PLANE)) begin
      fail("beat result finished");
    end

    // Sector bookkeeping as the scheduler does it
    sector_results[item.sector]++;
    sector_live_acc[item.sector] |= item.slot_live;
    if (sector_results[item.sector] == slot_count) begin
      if (!sector_live_acc[item.sector]) begin
        sector_dead[item.sector] = 1'b1;
      end else if (item.plane == LAST_PLANE) begin
        sector_finished[item.sector] = 1'b1;
      end
      sector_done[item.sector]++;
      sector_results[item.sector]  = 0;
      sector_live_acc[item.sector] = 1'b0;
    end
  endtask

  function automatic bit job_complete();
    for (int sector = 0; sector < sectors; sector++) begin
      if (sector_sent[sector] != sector_done[sector]) return 1'b0;
      if (!sector_dead[sector] && !sector_finished[sector]) return 1'b0;
    end
    return !beat_pending && write_queue.size() == 0 && result_queue.size() == 0;
  endfunction

  // ==========================================================================
  // One clock edge: sample, model and drive
  // ==========================================================================

  task automatic step(bit allow_beats);
    logic [LANES*SCORE_W-1:0] old_scores;
    logic [        LANES-1:0] old_live;

    cycle_number++;
    if (rst_n && !job.stop) begin
      // Scoreboard RAM, read before write
      if (sb.stall && (sb.rd_valid || sb.wr_valid)) fail("scoreboard access during stall");
      old_scores = mem_scores[sb.rd_slot];
      old_live   = mem_live[sb.rd_slot];
      if (sb.wr_valid) begin
        check_write();
        mem_scores[sb.wr_slot] = sb.wr_scores;
        mem_live[sb.wr_slot]   = sb.wr_live;
      end
      if (sb.rd_valid) begin
        sb.rd_scores <= old_scores;
        sb.rd_live   <= old_live;
      end else if (sb.stall) begin
        // A retirement read replaces the RAM output
        sb.rd_scores <= {LANES{$urandom}};
        sb.rd_live   <= $urandom;
      end
      if (lb.lb_valid) begin
        check_result();
      end else if (beat_result.valid) begin
        fail("beat result without a lower bound");
      end

      // Key beats
      if (key_beat.valid && key_beat.ready) begin
        accept_beat();
        key_beat.valid <= 1'b0;
      end
    end
    sb.stall <= (int'($urandom % 100) < stall_percent);

    if (allow_beats && !beat_pending && int'($urandom % 100) >= gap_percent) begin
      int candidates[$];
      for (int sector = 0; sector < sectors; sector++) begin
        if (sector_ready(sector)) candidates.push_back(sector);
      end
      if (candidates.size() != 0) begin
        present_beat(candidates[$urandom%candidates.size()]);
      end
    end

    // Thresholds follow the bounds seen, with a lag
    if (int'($urandom % 100) < eta_percent) begin
      for (int tile = 0; tile < OPEN_TILES; tile++) begin
        for (int query_index = 0; query_index < GROUP; query_index++) begin
          lb.eta_valid[tile][query_index] <= seen_valid[query_index] && !offset_max;
          lb.eta[tile][query_index]       <= THR_W'(eta_value(tile, query_index));
        end
      end
    end
  endtask

  task automatic clear_thresholds();
    for (int tile = 0; tile < OPEN_TILES; tile++) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        lb.eta_valid[tile][query_index] <= 1'b0;
        lb.eta[tile][query_index]       <= '0;
      end
    end
  endtask

  // ==========================================================================
  // Job sequence
  // ==========================================================================

  initial begin
    int abort_at;
    int cycles;

    done              = 1'b0;
    errors            = 0;
    checked_writes    = 0;
    cycle_number      = 0;
    last_take_cycle   = -2;
    last_take_sector  = -1;
    take_streak       = 0;
    longest_streak    = 0;
    streaks_of_three  = 0;
    cycles_of_three   = 0;
    checked_pairs     = 0;
    pruned_pairs      = 0;
    rst_n             = 1'b0;
    job.start         = 1'b0;
    job.stop          = 1'b0;
    job.job           = '0;
    query.valid       = 1'b0;
    query.visible_max = '0;
    key_beat.valid    = 1'b0;
    sb.stall          = 1'b0;
    sb.rd_scores      = '0;
    sb.rd_live        = '0;
    stall_percent     = 0;
    clear_thresholds();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int number = 0; number < JOBS; number++) begin
      setup_job(number);
      @(posedge clk);
      job.start <= 1'b1;
      drive_query();
      clear_thresholds();
      @(posedge clk);
      job.start   <= 1'b0;
      query.valid <= 1'b1;

      // Some jobs end early by a stop or a reset in mid-traffic
      abort_at = (number % 5 == 4) ? random_range(20, 400) : -1;
      cycles   = 0;
      while (!job_complete()) begin
        @(posedge clk);
        step(1'b1);
        cycles++;
        if (cycles == abort_at) break;
        if (cycles > JOB_CYCLES) begin
          fail("job did not finish");
          break;
        end
      end

      if (cycles == abort_at) begin
        if (number % 10 == 4) begin
          job.stop <= 1'b1;
          @(posedge clk);
          step(1'b0);
          job.stop <= 1'b0;
        end else begin
          rst_n <= 1'b0;
          repeat (2) @(posedge clk);
          rst_n <= 1'b1;
        end
        key_beat.valid <= 1'b0;
        beat_pending = 1'b0;
        write_queue.delete();
        result_queue.delete();
      end

      // Quiet and idle between jobs
      query.valid <= 1'b0;
      repeat (3) begin
        @(posedge clk);
        if (rst_n && (sb.wr_valid || lb.lb_valid || beat_result.valid || sb.rd_valid)) begin
          fail("activity after the job ended");
        end
      end
      if (!idle) fail("not idle after the job");
    end

    $display("tb_lane_array GROUP %0d: %0d writes, %0d pairs checked, %0d pruned, %0d errors",
             GROUP, checked_writes, checked_pairs, pruned_pairs, errors);
    $display("tb_lane_array GROUP %0d: %0d runs of three beats of one sector taken back to back (%0d on consecutive cycles), longest %0d",
             GROUP, streaks_of_three, cycles_of_three, longest_streak);
    if (checked_writes == 0 || pruned_pairs == 0) fail("no traffic or no pruning exercised");
    if (streaks_of_three == 0) fail("no three beats of one sector taken back to back");
    if (TPS == 4 && cycles_of_three == 0) fail("no three beats of one slot on consecutive cycles");
    done = 1'b1;
  end

endmodule
