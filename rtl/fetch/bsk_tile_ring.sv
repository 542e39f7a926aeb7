// ============================================================================
// bsk_tile_ring.sv : open tiles, their slots, releases and retirement
// ============================================================================

module bsk_tile_ring
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned GROUP = 8
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic                 job_start,
    input logic                 job_stop,
    input logic                 halt,
    input logic                 query_valid,
    input logic                 query_h128,
    input logic [CONTEXT_W-1:0] visible_max,
    input logic [          4:0] burst_cap,
    input logic [          2:0] sps,
    input logic [          1:0] sps_shift,

    // Plane 0 runs towards the ready queue
    output logic       gen_valid,
    output ready_run_t gen_run,
    input  logic       gen_push,

    // Completed runs
    input  logic                                             done_tile_update,
    input  logic [                          OPEN_TILE_W-1:0] done_tile,
    input  logic [                                      6:0] done_settled,
    input  logic [                         TILE_SECTORS-1:0] done_finished,
    input  logic                                             rel_push,
    input  logic [OPEN_TILE_W+2+4+SECTORS_PER_PLANE_MAX-1:0] rel_entry,
    output logic                                             release_room,

    // Scoreboard slots
    input  logic [  SB_SLOT_W:0] slot_free_count,
    output logic                 slot_reserve_valid,
    output logic [  SB_SLOT_W:0] slot_reserve_count,
    output logic                 slot_alloc_valid,
    input  logic                 slot_alloc_ready,
    input  logic [SB_SLOT_W-1:0] slot_alloc_slot,
    output logic                 slot_release_valid,
    output logic [SB_SLOT_W-1:0] slot_release_slot,

    // Threshold tile open
    output logic                   open_valid,
    output logic [OPEN_TILE_W-1:0] open_tile,

    // Retirement
    output logic                   retire_valid,
    input  logic                   retire_ready,
    output logic [OPEN_TILE_W-1:0] retire_tile,
    output logic                   retire_slot_valid,
    output logic [  SB_SLOT_W-1:0] retire_slot,
    output logic [    TOKEN_W-1:0] retire_token_base,
    output logic                   retire_last,
    output logic                   retire_job_last,

    // Slot lookup for beats leaving the reorder buffer
    input  logic                   beat_slot_rd_en,
    input  logic [SECTOR_ID_W-1:0] beat_slot_rd_addr,
    output logic [SLOT_WORD_W-1:0] beat_slot_rd_data,

    output logic                                   job_active,
    output logic [OPEN_TILE_W-1:0]                 tile_head,
    output logic [ OPEN_TILES-1:0][TILE_NUM_W-1:0] tile_number,
    output logic                                   walks_busy
);

  localparam int unsigned TILE_SEC_W = 6;

  logic                flush;
  logic [TILE_NUM_W:0] next_tile;
  logic [TILE_NUM_W:0] tile_total;

  assign flush = job_stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_total <= '0;
    end else begin
      tile_total <= (TILE_NUM_W + 1)'((visible_max + CONTEXT_W'(TILE_TOKENS - 1)) >> 8);
    end
  end

  // ==========================================================================
  // Open tile ring
  // ==========================================================================

  logic [ OPEN_TILES-1:0]                   tile_valid;
  logic [ OPEN_TILES-1:0]                   tile_opened;
  logic [ OPEN_TILES-1:0]                   tile_last;
  logic [ OPEN_TILES-1:0][    TILE_SEC_W:0] tile_unfinished;
  logic [ OPEN_TILES-1:0][TILE_SECTORS-1:0] tile_finished;
  logic [OPEN_TILE_W-1:0]                   tile_tail;
  logic [  OPEN_TILE_W:0]                   tile_count;

  // ==========================================================================
  // Tile open sequence
  // ==========================================================================

  typedef enum logic [1:0] {
    OPEN_IDLE,
    OPEN_ALLOC,
    OPEN_GEN
  } open_state_e;

  open_state_e                   open_state;
  logic        [  CONTEXT_W-1:0] tile_rem_tokens;
  logic        [   TILE_SEC_W:0] tile_live_sectors;
  logic        [    SB_SLOT_W:0] first_page_need;
  logic                          page_reserved;
  logic                          page_reserve;
  logic        [    SB_SLOT_W:0] page_need;
  logic                          open_go;
  logic        [   TILE_SEC_W:0] alloc_index;
  logic        [            1:0] alloc_part;
  logic        [SLOT_WORD_W-1:0] alloc_word;
  logic                          alloc_word_done;
  logic        [SECTOR_ID_W-1:0] alloc_sector_id;
  logic        [            1:0] gen_page;
  logic        [            4:0] gen_first;
  logic        [            4:0] gen_page_live;
  logic        [            4:0] gen_len;
  logic                          gen_want;
  logic                          gen_take;
  logic        [            4:0] spp;
  logic        [            2:0] sector_shift;

  assign spp          = query_h128 ? 5'd16 : 5'd8;
  assign sector_shift = query_h128 ? 3'd2 : 3'd3;

  // Size of the next tile, three register stages behind next_tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_rem_tokens   <= '0;
      tile_live_sectors <= '0;
      first_page_need   <= '0;
    end else begin
      if (visible_max > CONTEXT_W'({next_tile, 8'd0})) begin
        tile_rem_tokens <= visible_max - CONTEXT_W'({next_tile, 8'd0});
      end else begin
        tile_rem_tokens <= '0;
      end
      if (tile_rem_tokens >= CONTEXT_W'(TILE_TOKENS)) begin
        tile_live_sectors <= query_h128 ? (TILE_SEC_W + 1)'(64) : (TILE_SEC_W + 1)'(32);
      end else begin
        tile_live_sectors <= (TILE_SEC_W + 1)'(
          (tile_rem_tokens + (CONTEXT_W'(1) << sector_shift) - CONTEXT_W'(1)) >> sector_shift);
      end
      if (tile_live_sectors >= (TILE_SEC_W + 1)'(spp)) begin
        first_page_need <= (SB_SLOT_W + 1)'(spp) << sps_shift;
      end else begin
        first_page_need <= (SB_SLOT_W + 1)'(tile_live_sectors) << sps_shift;
      end
    end
  end

  // A tile opens only once the size stages have settled after next_tile or
  // visible_max moved, so the reservation never uses a stale count.
  logic [2:0] open_settle;

  assign open_go = job_active && query_valid && !halt && (open_state == OPEN_IDLE)
                && (open_settle == 3'd0) && (next_tile < tile_total)
                && (tile_count < (OPEN_TILE_W + 1)'(OPEN_TILES))
                && (slot_free_count >= first_page_need) && !tile_valid[tile_tail];

  // Slots are reserved a page at a time. Only the tile being opened can wait
  // for slots, and every older tile holds all of its own, so the wait ends.
  // The page size comes from registered copies of the head size and slot
  // shift, which hold still while a tile is allocated, and the count is
  // chosen by the open state. No path then runs from the query port or the
  // free count to the reservation count.
  logic [4:0] page_spp;
  logic [1:0] page_shift;

  always_ff @(posedge clk) begin
    page_spp   <= spp;
    page_shift <= sps_shift;
  end

  always_comb begin
    logic [TILE_SEC_W:0] rest;
    rest = tile_live_sectors - alloc_index;
    if (rest >= (TILE_SEC_W + 1)'(page_spp)) begin
      page_need = (SB_SLOT_W + 1)'(page_spp) << page_shift;
    end else begin
      page_need = (SB_SLOT_W + 1)'(rest) << page_shift;
    end
  end

  assign page_reserve = (open_state == OPEN_ALLOC) && !page_reserved
                     && (slot_free_count >= page_need);

  assign slot_reserve_valid = open_go || page_reserve;
  assign slot_reserve_count = (open_state == OPEN_IDLE) ? first_page_need : page_need;
  assign open_valid = open_go;
  assign open_tile = tile_tail;

  assign slot_alloc_valid = (open_state == OPEN_ALLOC) && page_reserved;
  assign alloc_word_done = slot_alloc_valid && slot_alloc_ready && (alloc_part == 2'(sps - 3'd1));
  assign alloc_sector_id    = query_h128
                            ? {tile_tail, alloc_index[5:4], alloc_index[3:0]}
                            : {tile_tail, alloc_index[4:3], 1'b0, alloc_index[2:0]};

  // Plane 0 runs of a page are generated once its sectors hold their slots,
  // while the next page is still being allocated
  logic page_ready;

  always_comb begin
    logic [TILE_SEC_W:0] page_start;
    logic [TILE_SEC_W:0] page_end;
    page_start = (TILE_SEC_W + 1)'(gen_page) << (query_h128 ? 4 : 3);
    page_end   = page_start + (TILE_SEC_W + 1)'(spp);
    if (tile_live_sectors >= page_end) begin
      gen_page_live = spp;
    end else if (tile_live_sectors > page_start) begin
      gen_page_live = 5'(tile_live_sectors - page_start);
    end else begin
      gen_page_live = 5'd0;
    end
    if ((gen_page_live - gen_first) > burst_cap) begin
      gen_len = burst_cap;
    end else begin
      gen_len = gen_page_live - gen_first;
    end
    page_ready = (open_state == OPEN_GEN)
              || ((open_state == OPEN_ALLOC) && (alloc_index >= page_start + (TILE_SEC_W + 1)'(gen_page_live)));
  end

  assign gen_want = page_ready && (gen_first < gen_page_live);
  assign gen_take = gen_want && (!gen_valid || gen_push);

  // Runs leave through a register, so the slot allocation count does not
  // reach the ready queue and run table in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gen_valid <= 1'b0;
    end else if (gen_take) begin
      gen_valid <= 1'b1;
    end else if (gen_push) begin
      gen_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_take) begin
      gen_run.tile  <= tile_tail;
      gen_run.page  <= gen_page;
      gen_run.first <= 4'(gen_first);
      gen_run.count <= gen_len;
      gen_run.plane <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open_state    <= OPEN_IDLE;
      open_settle   <= '0;
      alloc_index   <= '0;
      alloc_part    <= '0;
      alloc_word    <= '0;
      gen_page      <= '0;
      gen_first     <= '0;
      next_tile     <= '0;
      tile_tail     <= '0;
      page_reserved <= 1'b0;
    end else begin
      if (page_reserve) begin
        page_reserved <= 1'b1;
      end
      if (open_settle != 3'd0) begin
        open_settle <= open_settle - 3'd1;
      end
      if (job_start || !query_valid) begin
        open_settle <= 3'd3;
      end
      if (job_start) begin
        next_tile <= '0;
        tile_tail <= '0;
      end
      case (open_state)
        OPEN_IDLE: begin
          if (open_go) begin
            open_state    <= (tile_live_sectors == '0) ? OPEN_GEN : OPEN_ALLOC;
            alloc_index   <= '0;
            alloc_part    <= '0;
            alloc_word    <= '0;
            gen_page      <= '0;
            gen_first     <= '0;
            page_reserved <= 1'b1;
          end
        end
        OPEN_ALLOC, OPEN_GEN: begin
          if (slot_alloc_valid && slot_alloc_ready) begin
            alloc_word[alloc_part*SB_SLOT_W+:SB_SLOT_W] <= slot_alloc_slot;
            alloc_part <= alloc_part + 2'd1;
            if (alloc_word_done) begin
              alloc_part  <= '0;
              alloc_word  <= '0;
              alloc_index <= alloc_index + (TILE_SEC_W + 1)'(1);
              if (((alloc_index + (TILE_SEC_W + 1)'(1)) & (TILE_SEC_W + 1)'(spp - 5'd1)) == '0) begin
                page_reserved <= 1'b0;
              end
              if (alloc_index + (TILE_SEC_W + 1)'(1) == tile_live_sectors) begin
                open_state <= OPEN_GEN;
              end
            end
          end
          if (gen_take) begin
            gen_first <= gen_first + gen_len;
          end
          if (page_ready && !gen_want) begin
            gen_first <= '0;
            if (gen_page == 2'd3) begin
              open_state  <= OPEN_IDLE;
              open_settle <= 3'd3;
              next_tile   <= next_tile + (TILE_NUM_W + 1)'(1);
              tile_tail   <= tile_tail + OPEN_TILE_W'(1);
            end else begin
              gen_page <= gen_page + 2'd1;
            end
          end
        end
        default: open_state <= OPEN_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Slot RAMs: one copy for beats, one for retirement and release
  // ==========================================================================

  logic [SLOT_WORD_W-1:0] alloc_word_next;
  logic                   walk_rd_en;
  logic [SECTOR_ID_W-1:0] walk_rd_addr;
  logic [SLOT_WORD_W-1:0] walk_rd_data;

  always_comb begin
    alloc_word_next = alloc_word;
    alloc_word_next[alloc_part*SB_SLOT_W+:SB_SLOT_W] = slot_alloc_slot;
  end

  // A sector's slot word reaches the macros from registers a cycle after
  // allocation, so the allocation counters drive no macro pins. Its first
  // lookup comes many cycles later, after its plane 0 beat returns. Each
  // table is split into four banks of four tiles, and every bank of both
  // tables has its own write registers, so no register drives more than four
  // macros. dont_touch keeps synthesis from merging the copies.
  localparam int unsigned SLOT_BANKS  = 4;
  localparam int unsigned SLOT_BANK_W = $clog2(SLOT_BANKS);
  localparam int unsigned BANK_ADDR_W = SECTOR_ID_W - SLOT_BANK_W;

  (* dont_touch = "true" *) logic [1:0][SLOT_BANKS-1:0]                  slot_write;
  (* dont_touch = "true" *) logic [1:0][SLOT_BANKS-1:0][BANK_ADDR_W-1:0] slot_write_addr;
  (* dont_touch = "true" *) logic [1:0][SLOT_BANKS-1:0][SLOT_WORD_W-1:0] slot_write_word;

  logic [SLOT_BANK_W-1:0] alloc_bank;

  assign alloc_bank = alloc_sector_id[SECTOR_ID_W-1-:SLOT_BANK_W];

  for (genvar copy = 0; copy < 2; copy++) begin : g_slot_copy
    for (genvar bank = 0; bank < SLOT_BANKS; bank++) begin : g_slot_bank
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          slot_write[copy][bank] <= 1'b0;
        end else begin
          slot_write[copy][bank] <= alloc_word_done && (alloc_bank == SLOT_BANK_W'(bank));
        end
      end

      always_ff @(posedge clk) begin
        if (alloc_word_done) begin
          slot_write_addr[copy][bank] <= BANK_ADDR_W'(alloc_sector_id);
          slot_write_word[copy][bank] <= alloc_word_next;
        end
      end
    end
  end

  // Tables: 0 for beats, 1 for the walks. The bank of a read is registered
  // with it and selects the read data.
  logic [1:0]                                    table_rd_en;
  logic [1:0][SECTOR_ID_W-1:0]                   table_rd_addr;
  logic [1:0][ SLOT_BANK_W-1:0]                  table_rd_bank;
  logic [1:0][  SLOT_BANKS-1:0][SLOT_WORD_W-1:0] table_bank_data;
  logic [1:0][SLOT_WORD_W-1:0]                   table_rd_data;

  assign table_rd_en[0]    = beat_slot_rd_en;
  assign table_rd_addr[0]  = beat_slot_rd_addr;
  assign table_rd_en[1]    = walk_rd_en;
  assign table_rd_addr[1]  = walk_rd_addr;
  assign beat_slot_rd_data = table_rd_data[0];
  assign walk_rd_data      = table_rd_data[1];

  for (genvar copy = 0; copy < 2; copy++) begin : g_table
    logic [SLOT_BANK_W-1:0] rd_bank;

    assign rd_bank = table_rd_addr[copy][SECTOR_ID_W-1-:SLOT_BANK_W];

    always_ff @(posedge clk) begin
      if (table_rd_en[copy]) begin
        table_rd_bank[copy] <= rd_bank;
      end
    end

    for (genvar bank = 0; bank < SLOT_BANKS; bank++) begin : g_bank
      bsk_ram_1r1w #(
          .WIDTH(SLOT_WORD_W),
          .DEPTH(1 << BANK_ADDR_W)
      ) u_slots (
          .clk    (clk),
          .wr_en  (slot_write[copy][bank]),
          .wr_addr(slot_write_addr[copy][bank]),
          .wr_data(slot_write_word[copy][bank]),
          .rd_en  (table_rd_en[copy] && (rd_bank == SLOT_BANK_W'(bank))),
          .rd_addr(BANK_ADDR_W'(table_rd_addr[copy])),
          .rd_data(table_bank_data[copy][bank])
      );
    end

    assign table_rd_data[copy] = table_bank_data[copy][table_rd_bank[copy]];
  end

  // ==========================================================================
  // Tile bookkeeping
  // ==========================================================================

  logic                   retire_tile_done;

  // The entries of an opened tile are written a cycle after the open, from
  // registers, so the open decision does not drive the wide tile arrays. No
  // run of the tile exists before then.
  logic                   open_write;
  logic [OPEN_TILE_W-1:0] open_write_tile;
  logic                   open_write_last;
  logic [ TILE_NUM_W-1:0] open_write_number;
  logic [   TILE_SEC_W:0] open_write_sectors;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open_write <= 1'b0;
    end else begin
      open_write <= open_go;
    end
  end

  always_ff @(posedge clk) begin
    if (open_go) begin
      open_write_tile    <= tile_tail;
      open_write_last    <= (next_tile + (TILE_NUM_W + 1)'(1) == tile_total);
      open_write_number  <= TILE_NUM_W'(next_tile);
      open_write_sectors <= tile_live_sectors;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tile_valid  <= '0;
      tile_opened <= '0;
      tile_last   <= '0;
      tile_head   <= '0;
      tile_count  <= '0;
    end else begin
      if (job_start) begin
        tile_head <= '0;
      end
      if (open_write) begin
        tile_valid[open_write_tile]  <= 1'b1;
        tile_opened[open_write_tile] <= 1'b0;
        tile_last[open_write_tile]   <= open_write_last;
      end
      if (page_ready && !gen_want && (gen_page == 2'd3)) begin
        tile_opened[tile_tail] <= 1'b1;
      end
      if (retire_tile_done) begin
        tile_valid[tile_head] <= 1'b0;
        tile_head             <= tile_head + OPEN_TILE_W'(1);
      end
      tile_count <= tile_count + (OPEN_TILE_W + 1)'(open_go) - (OPEN_TILE_W + 1)'(retire_tile_done);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_number     <= '0;
      tile_unfinished <= '0;
      tile_finished   <= '0;
    end else begin
      if (done_tile_update) begin
        tile_unfinished[done_tile] <= tile_unfinished[done_tile] - done_settled;
        tile_finished[done_tile]   <= tile_finished[done_tile] | done_finished;
      end
      if (open_write) begin
        tile_number[open_write_tile]     <= open_write_number;
        tile_unfinished[open_write_tile] <= open_write_sectors;
        tile_finished[open_write_tile]   <= '0;
      end
    end
  end

  // ==========================================================================
  // Slot walks: dead sector release and tile retirement
  // ==========================================================================

  logic                   rel_rd_req;
  logic                   rel_rd_grant;
  logic [SECTOR_ID_W-1:0] rel_rd_addr;

  bsk_slot_release u_release (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .sps               (sps),
      .rel_push          (rel_push),
      .rel_entry         (rel_entry),
      .release_room      (release_room),
      .rel_rd_req        (rel_rd_req),
      .rel_rd_grant      (rel_rd_grant),
      .rel_rd_addr       (rel_rd_addr),
      .walk_rd_data      (walk_rd_data),
      .slot_release_valid(slot_release_valid),
      .slot_release_slot (slot_release_slot),
      .busy              (walks_busy)
  );

  // Retirement of the oldest tile
  logic ret_ready_tile;

  assign ret_ready_tile = job_active && tile_valid[tile_head] && tile_opened[tile_head]
                       && (tile_unfinished[tile_head] == '0);

  bsk_tile_retire #(
      .GROUP(GROUP)
  ) u_retire (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .sps              (sps),
      .sector_shift     (sector_shift),
      .ret_ready_tile   (ret_ready_tile),
      .tile_head        (tile_head),
      .tile_finished    (tile_finished[tile_head]),
      .tile_number      (tile_number[tile_head]),
      .tile_last        (tile_last[tile_head]),
      .rel_rd_req       (rel_rd_req),
      .rel_rd_grant     (rel_rd_grant),
      .rel_rd_addr      (rel_rd_addr),
      .walk_rd_en       (walk_rd_en),
      .walk_rd_addr     (walk_rd_addr),
      .walk_rd_data     (walk_rd_data),
      .retire_valid     (retire_valid),
      .retire_ready     (retire_ready),
      .retire_tile      (retire_tile),
      .retire_slot_valid(retire_slot_valid),
      .retire_slot      (retire_slot),
      .retire_token_base(retire_token_base),
      .retire_last      (retire_last),
      .retire_job_last  (retire_job_last),
      .retire_tile_done (retire_tile_done)
  );

  // ==========================================================================
  // Job state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      job_active <= 1'b0;
    end else begin
      if (job_start) begin
        job_active <= 1'b1;
      end else if (retire_tile_done && tile_last[tile_head]) begin
        job_active <= 1'b0;
      end
    end
  end

endmodule
