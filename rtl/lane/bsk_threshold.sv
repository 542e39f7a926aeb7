// ============================================================================
// bsk_threshold.sv : per-tile lower-bound maxima and threshold broadcast
// ============================================================================

module bsk_threshold
  import bsk_pkg::BOUND_W;
  import bsk_pkg::OFFSET_W;
  import bsk_pkg::OPEN_TILES;
  import bsk_pkg::SCORE_W;
  import bsk_pkg::THR_W;
#(
    parameter int unsigned GROUP      = 8,
    parameter int unsigned TILES      = OPEN_TILES,
    parameter int unsigned BOUND_BITS = BOUND_W
) (
    input  logic                clk,
    input  logic                rst_n,
           bsk_job_if.unit      job,
           bsk_lb_if.thr        lb,
           bsk_tile_ctrl_if.thr tile_ctrl,
    output logic                idle
);

  // ==========================================================================
  // Value encoding
  // ==========================================================================

  // Maxima carry one extra bit so that minus infinity is the smallest code
  // and every maximum is a plain signed compare.
  localparam int unsigned TILE_W = $clog2(TILES);
  localparam int unsigned MAX_W = BOUND_BITS + 1;
  localparam int unsigned COUNT_W = TILE_W + 1;
  localparam logic signed [MAX_W-1:0] MINUS_INF = {1'b1, {BOUND_BITS{1'b0}}};

  if (TILES > OPEN_TILES || TILES != 2 ** TILE_W || BOUND_BITS > BOUND_W) begin : g_bad_size
    $error(
        "bsk_threshold: TILES must be a power of two up to OPEN_TILES, BOUND_BITS at most BOUND_W"
    );
  end

  logic [TILE_W-1:0] bus_tile;
  logic [TILE_W-1:0] open_tile;
  logic [TILE_W-1:0] commit_tile;

  assign bus_tile    = lb.lb_tile[TILE_W-1:0];
  assign open_tile   = tile_ctrl.open_tile[TILE_W-1:0];
  assign commit_tile = tile_ctrl.commit_tile[TILE_W-1:0];

  typedef logic signed [MAX_W-1:0] max_t;

  function automatic max_t max2(input max_t left, input max_t right);
    return (right > left) ? right : left;
  endfunction

  // Three compares side by side, so the stage holds one compare level
  function automatic max_t max3(input max_t first, input max_t second, input max_t third);
    logic second_over_first;
    logic third_over_first;
    logic third_over_second;
    second_over_first = second > first;
    third_over_first  = third > first;
    third_over_second = third > second;
    if (third_over_first && third_over_second) begin
      return third;
    end else if (second_over_first) begin
      return second;
    end
    return first;
  endfunction

  logic clear;

  assign clear = !rst_n || job.start || job.stop;

  // ==========================================================================
  // Lower-bound input register
  // ==========================================================================

  logic              bound_valid;
  logic [TILE_W-1:0] bound_tile;
  logic [ GROUP-1:0] bound_present;
  max_t              bound_value   [GROUP];

  always_ff @(posedge clk) begin
    if (clear) begin
      bound_valid <= 1'b0;
    end else begin
      bound_valid <= lb.lb_valid && (lb.lb_present != '0);
    end
  end

  // The RAM write address is a copy of the input tile, so that the macro
  // pins do not load the tile compares of the commit and the merge.
  (* dont_touch = "true" *) logic [TILE_W-1:0] write_tile;

  always_ff @(posedge clk) begin
    bound_tile    <= bus_tile;
    write_tile    <= bus_tile;
    bound_present <= lb.lb_present;
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      bound_value[query_index] <= MAX_W'($signed(lb.lb[query_index][BOUND_BITS-1:0]));
    end
  end

  // ==========================================================================
  // Open tiles
  // ==========================================================================

  // The open mask is kept for the checker and the proof, and synthesis drops
  // it
  // verilator lint_off UNUSEDSIGNAL
  logic [  TILES-1:0] open_mask;
  // verilator lint_on UNUSEDSIGNAL
  logic [ TILE_W-1:0] oldest;
  logic [  TILES-1:0] oldest_mask;
  logic [COUNT_W-1:0] open_count;
  logic               open_none;
  logic               open_one;
  logic               commit_take;
  logic               empty_after_commit;
  logic [COUNT_W-1:0] count_next;

  // The RAM read address is a copy of the oldest index, apart from its
  // compares
  (* dont_touch = "true" *) logic [TILE_W-1:0] oldest_pin;

  // The take arrives late, so the count is updated from both outcomes and
  // its zero and one flags are kept in registers
  assign empty_after_commit = open_none || (open_one && commit_take);
  assign count_next = commit_take ? open_count - COUNT_W'(1) + COUNT_W'(tile_ctrl.open_valid)
                                  : open_count + COUNT_W'(tile_ctrl.open_valid);

  always_ff @(posedge clk) begin
    if (clear) begin
      open_mask   <= '0;
      oldest      <= '0;
      oldest_pin  <= '0;
      oldest_mask <= TILES'(1);
      open_count  <= '0;
      open_none   <= 1'b1;
      open_one    <= 1'b0;
    end else begin
      if (commit_take) begin
        open_mask[commit_tile] <= 1'b0;
        oldest                 <= oldest + 1'b1;
        oldest_pin             <= oldest + 1'b1;
        oldest_mask            <= {oldest_mask[TILES-2:0], oldest_mask[TILES-1]};
      end
      if (tile_ctrl.open_valid) begin
        open_mask[open_tile] <= 1'b1;
        if (empty_after_commit) begin
          oldest      <= open_tile;
          oldest_pin  <= open_tile;
          oldest_mask <= TILES'(1) << open_tile;
        end
      end
      open_count <= count_next;
      open_none  <= count_next == '0;
      open_one   <= count_next == COUNT_W'(1);
    end
  end

  assign idle = (open_count == '0) && !bound_valid;

  // ==========================================================================
  // Largest lower bound per open tile
  // ==========================================================================

  // Two copies of the table take the same writes. One is read for the
  // read-modify-write of each lower bound, the other every cycle at the
  // oldest tile, so a commit finds its word ready. Both tables are read
  // every cycle, so that the present bits of the bus load only the hazard
  // and the input register.
  localparam int unsigned WORD_W = GROUP * MAX_W;

  logic              bus_bound;
  logic [WORD_W-1:0] bound_read;
  logic [WORD_W-1:0] oldest_read;
  logic [WORD_W-1:0] merged_word;

  assign bus_bound = lb.lb_valid && (lb.lb_present != '0);

  bsk_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(TILES)
  ) u_bound_table (
      .clk    (clk),
      .wr_en  (bound_valid),
      .wr_addr(write_tile),
      .wr_data(merged_word),
      .rd_en  (1'b1),
      .rd_addr(bus_tile),
      .rd_data(bound_read)
  );

  bsk_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(TILES)
  ) u_oldest_table (
      .clk    (clk),
      .wr_en  (bound_valid),
      .wr_addr(write_tile),
      .wr_data(merged_word),
      .rd_en  (1'b1),
      .rd_addr(oldest_pin),
      .rd_data(oldest_read)
  );

  // An opened tile reads as minus infinity until its first write, so opening
  // never takes a write port
  logic [TILES-1:0] fresh;

  always_ff @(posedge clk) begin
    for (int tile = 0; tile < TILES; tile++) begin
      if (clear) begin
        fresh[tile] <= 1'b1;
      end else if (tile_ctrl.open_valid && open_tile == TILE_W'(tile)) begin
        fresh[tile] <= 1'b1;
      end else if (bound_valid && bound_tile == TILE_W'(tile)) begin
        fresh[tile] <= 1'b0;
      end
    end
  end

  // Last write, forwarded over the read that missed it. Its valid and tile
  // are read only by the checker and the proof, since the forward and the own
  // term of the ring are decoded a cycle ahead.
  // verilator lint_off UNUSEDSIGNAL
  logic              written_valid;
  logic [TILE_W-1:0] written_tile;
  // verilator lint_on UNUSEDSIGNAL
  logic [WORD_W-1:0] written_word;

  always_ff @(posedge clk) begin
    if (clear) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= bound_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bound_valid) begin
      written_tile <= bound_tile;
      written_word <= merged_word;
    end
  end

  // Addressed tile read, merged and written back. Whether the word is fresh
  // or forwarded is decided on the bus cycle, so that the merge does not wait
  // on a compare and a select by the tile index.
  logic bound_fresh;
  logic bound_forward;
  max_t bound_old[GROUP];
  max_t bound_merged[GROUP];

  always_ff @(posedge clk) begin
    bound_fresh   <= clear || (tile_ctrl.open_valid && open_tile == bus_tile)
                     || (fresh[bus_tile] && !(bound_valid && bound_tile == bus_tile));
    bound_forward <= !clear && bound_valid && bound_tile == bus_tile;
  end

  always_comb begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      if (bound_fresh) begin
        bound_old[query_index] = MINUS_INF;
      end else if (bound_forward) begin
        bound_old[query_index] = written_word[query_index*MAX_W+:MAX_W];
      end else begin
        bound_old[query_index] = bound_read[query_index*MAX_W+:MAX_W];
      end
      bound_merged[query_index] = bound_present[query_index] ?
          max2(bound_old[query_index], bound_value[query_index]) : bound_old[query_index];
      merged_word[query_index*MAX_W+:MAX_W] = bound_merged[query_index];
    end
  end

  // ==========================================================================
  // Commit of the oldest tile
  // ==========================================================================

  max_t committed[GROUP];
  max_t commit_tile_max[GROUP];
  max_t commit_merged[GROUP];
  logic commit_ready;
  logic bus_hazard;

  // A lower bound of the committing tile still in the input register or on
  // the bus would be missed, so the commit waits for it. Only the bus term
  // comes late, so the wide registers of the commit load on commit_ready,
  // which does not wait for it. They are read only with commit_done, which
  // follows the take.
  assign commit_ready = tile_ctrl.commit_valid && !tile_ctrl.commit_done && !clear
                        && !(bound_valid && bound_tile == commit_tile);
  assign bus_hazard   = bus_bound && bus_tile == commit_tile;
  assign commit_take  = commit_ready && !bus_hazard;

  // The commit names the oldest tile. When the oldest index moves, the word
  // read in that cycle is of the tile before, but a commit, an open of a
  // fresh tile and a clear all keep the next cycle from committing from it.
  // The last write is forwarded over that read, and both selects of the
  // commit word are registered a cycle ahead at the present oldest index.
  // They are stale only after the index moves: after a commit, where
  // commit_done holds off the next one, or after an open into an empty ring,
  // where the fresh select is set for the new tile.
  logic commit_fresh;
  logic commit_forward;

  always_ff @(posedge clk) begin
    if (clear) begin
      commit_fresh   <= 1'b1;
      commit_forward <= 1'b0;
    end else begin
      commit_fresh   <= (tile_ctrl.open_valid && (empty_after_commit || open_tile == oldest))
                        || (fresh[oldest] && !(bound_valid && bound_tile == oldest));
      commit_forward <= bound_valid && bound_tile == oldest;
    end
  end

  always_comb begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      if (commit_fresh) begin
        commit_tile_max[query_index] = MINUS_INF;
      end else if (commit_forward) begin
        commit_tile_max[query_index] = written_word[query_index*MAX_W+:MAX_W];
      end else begin
        commit_tile_max[query_index] = oldest_read[query_index*MAX_W+:MAX_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      tile_ctrl.commit_done <= 1'b0;
    end else begin
      tile_ctrl.commit_done <= commit_take;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_ready) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        max_t merged;
        merged = max2(committed[query_index], commit_tile_max[query_index]);
        commit_merged[query_index]         <= merged;
        tile_ctrl.m_tile[query_index]      <= SCORE_W'(merged);
        tile_ctrl.m_valid[query_index]     <= (merged != MINUS_INF);
        tile_ctrl.g_old[query_index]       <= SCORE_W'(committed[query_index]);
        tile_ctrl.g_old_valid[query_index] <= (committed[query_index] != MINUS_INF);
      end
    end
  end

  // G takes the merged maximum in the cycle of commit_done. Until then the
  // ring sees the old G at the new oldest index, which is lower and so safe,
  // and no commit can be taken in that cycle.
  always_ff @(posedge clk) begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      if (clear) begin
        committed[query_index] <= MINUS_INF;
      end else if (tile_ctrl.commit_done) begin
        committed[query_index] <= commit_merged[query_index];
      end
    end
  end

  // ==========================================================================
  // Running maxima along the ring
  // ==========================================================================

  // Each tile index takes the maximum of its older neighbour (or G at the
  // oldest, marked by a one-hot copy of the oldest index), its own tile and
  // its previous value, one hop a cycle. Every value is at or below the
  // exact threshold, so the lag is safe, and the own term keeps a reopened
  // index from falling. The own term is the word just written, because a
  // tile's maximum only changes by a write and the index already holds every
  // earlier one.
  //
  // The own term is selected by a one-hot copy per tile and query, decoded
  // from the input register a cycle ahead. A bound's tile is open and cannot
  // commit while the bound is in the input register, so the written tile is
  // still open and no longer fresh when the word is taken.
  max_t ring_max[TILES][GROUP];

  (* dont_touch = "true" *) logic [TILES-1:0][GROUP-1:0] own_select;

  always_ff @(posedge clk) begin
    for (int tile = 0; tile < TILES; tile++) begin
      own_select[tile] <= {GROUP{!clear && bound_valid && bound_tile == TILE_W'(tile)}};
    end
  end

  always_ff @(posedge clk) begin
    for (int tile = 0; tile < TILES; tile++) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        max_t older;
        max_t own;
        older = oldest_mask[tile] ? committed[query_index]
                                          : ring_max[(tile+TILES-1)%TILES][query_index];
        own = own_select[tile][query_index] ? written_word[query_index*MAX_W+:MAX_W] : MINUS_INF;
        if (clear) begin
          ring_max[tile][query_index] <= MINUS_INF;
        end else begin
          ring_max[tile][query_index] <= max3(ring_max[tile][query_index], older, own);
        end
      end
    end
  end

  // ==========================================================================
  // Threshold broadcast
  // ==========================================================================

  // Each tile index subtracts its own copy of the offset. The copies load
  // every cycle, so they lag the context by a cycle after a start, when
  // every threshold is still invalid after the clear.
  (* dont_touch = "true" *) logic [TILES-1:0][OFFSET_W-1:0] offset_copy;

  always_ff @(posedge clk) begin
    offset_copy <= {TILES{job.job.desc.offset[OFFSET_W-1:0]}};
  end

  // The subtraction selects its upper half by the borrow of the lower one,
  // because synthesis builds these many subtractors as ripple chains, whose
  // full length misses the clock in the large build
  localparam int unsigned LOW_W = THR_W / 2;
  localparam int unsigned HIGH_W = THR_W - LOW_W;

  function automatic logic [THR_W-1:0] less_offset(input max_t value,
                                                   input logic [OFFSET_W-1:0] offset);
    logic [ THR_W-1:0] minuend;
    logic [ THR_W-1:0] subtrahend;
    logic [   LOW_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_borrow;
    minuend     = THR_W'(value);
    subtrahend  = THR_W'({1'b0, offset});
    low         = {1'b0, minuend[LOW_W-1:0]} - {1'b0, subtrahend[LOW_W-1:0]};
    high        = minuend[THR_W-1:LOW_W] + ~subtrahend[THR_W-1:LOW_W] + HIGH_W'(1);
    high_borrow = minuend[THR_W-1:LOW_W] + ~subtrahend[THR_W-1:LOW_W];
    return {low[LOW_W] ? high_borrow : high, low[LOW_W-1:0]};
  endfunction

  // Indices above TILES exist only in a reduced build and stay invalid
  always_ff @(posedge clk) begin
    for (int tile = 0; tile < OPEN_TILES; tile++) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        lb.eta[tile][query_index] <= less_offset(ring_max[tile%TILES][query_index],
                                                 offset_copy[tile%TILES]);
        if (clear || tile >= TILES) begin
          lb.eta_valid[tile][query_index] <= 1'b0;
        end else begin
          lb.eta_valid[tile][query_index] <= (ring_max[tile%TILES][query_index] != MINUS_INF);
        end
      end
    end
  end

endmodule
