// ============================================================================
// bsk_scoreboard.sv : score RAM, slot pool and tile retirement
// ============================================================================

module bsk_scoreboard
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned SLOTS = SB_SLOTS
) (
    input  logic                      clk,
    input  logic                      rst_n,
           bsk_job_if.unit            job,
           bsk_sb_port_if.sb          sb,
           bsk_slot_if.sb             slot,
           bsk_retire_if.sb           retire,
           bsk_tile_ctrl_if.sb        tile_ctrl,
           bsk_surv_if.sb             surv,
    output logic               [31:0] survivors,
    output logic                      idle
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BANK_DEPTH = SLOTS / SB_BANKS;
  localparam int unsigned BANK_ADDR_W = SLOT_W - 1;
  localparam int unsigned WORD_W = LANES * SCORE_W + LANES;
  localparam int unsigned RETIRE_WAIT = 4;
  localparam int unsigned WAIT_W = $clog2(RETIRE_WAIT + 1);
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned TILE_SHIFT = $clog2(TILE_TOKENS);
  localparam int unsigned POP_W = $clog2(LANES + 1);

  typedef logic signed [LANES-1:0][SCORE_W-1:0] scores_t;

  typedef struct packed {
    logic [LANES-1:0] live;
    scores_t          scores;
  } word_t;

  typedef struct packed {
    logic [OPEN_TILE_W-1:0] tile;
    logic                   slot_valid;
    logic [SB_SLOT_W-1:0]   slot;
    logic [TOKEN_W-1:0]     token_base;
    logic                   last;
    logic                   job_last;
  } transfer_t;

  typedef struct packed {
    rec_kind_e          kind;
    logic [TOKEN_W-1:0] token_base;
    scores_t            scores;
    logic [LANES-1:0]   keep;
    logic               job_last;
  } record_t;

  function automatic logic signed [THR_W-1:0] widen(input logic [SCORE_W-1:0] value);
    return THR_W'($signed(value));
  endfunction

  typedef enum logic [2:0] {
    PH_COMMIT,
    PH_LIMIT,
    PH_START,
    PH_SLOTS,
    PH_END,
    PH_DRAIN
  } phase_e;

  if ((32 % GROUP) != 0 || GROUP > GROUP_MAX) begin : g_bad_group
    $error("GROUP must divide 32 and be at most %0d", GROUP_MAX);
  end

  // ==========================================================================
  // Score banks
  // ==========================================================================

  logic  [ SB_BANKS-1:0][     WORD_W-1:0] bank_rd_data;
  logic                                   lane_rd_bank_q;
  word_t                                  lane_rd_word;
  word_t                                  lane_wr_word;

  logic                                   retire_issue;
  logic                                   read_ready;
  logic  [SB_SLOT_W-1:0]                  retire_slot;

  assign lane_wr_word.live   = sb.wr_live;
  assign lane_wr_word.scores = sb.wr_scores;

  // Each bank is split into column groups, each written at its own copy of
  // the write slot, bank bit included, so that no net drives the address or
  // enable pins of every tile.
  //
  // A bank reads at the lane slot whenever the lanes ask for it, because
  // retirement only takes a bank the lanes leave free, or any bank in a stall
  // cycle. The lanes' request has no stall term, and the bank that a stall
  // hands to retirement is registered a cycle ahead, once per column group,
  // so no stall logic reaches the address pins.
  //
  // The banks read in every cycle out of reset. Read data is used only in the
  // cycle after its read, so a read that nobody asked for is harmless, and
  // the enable pins are driven by register copies alone.
  localparam int unsigned GROUP_W = WORD_W / SB_WRITE_COPIES;

  if (WORD_W % SB_WRITE_COPIES != 0) begin : g_bad_copies
    $error("SB_WRITE_COPIES must divide the scoreboard word");
  end

  (* dont_touch = "true" *) logic [SB_BANKS-1:0][SB_WRITE_COPIES-1:0] stall_bank_q;
  (* dont_touch = "true" *) logic [SB_BANKS-1:0][SB_WRITE_COPIES-1:0] read_on_q;
  logic                                                             stall_next;

  for (genvar b = 0; b < SB_BANKS; b++) begin : g_bank
    logic lane_wants;

    assign lane_wants = sb.rd_request && sb.rd_slot[0] == 1'(b);

    for (genvar g = 0; g < SB_WRITE_COPIES; g++) begin : g_columns
      logic                   write_here;
      logic [BANK_ADDR_W-1:0] read_addr;

      assign write_here = sb.wr_valid && sb.wr_slot_copy[g][0] == 1'(b);

      assign read_addr = (lane_wants && !stall_bank_q[b][g]) ? BANK_ADDR_W'(sb.rd_slot[SLOT_W-1:1])
                                                             : BANK_ADDR_W'(retire_slot[SLOT_W-1:1]);

      bsk_ram_1r1w #(
          .WIDTH(GROUP_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_here),
          .wr_addr(BANK_ADDR_W'(sb.wr_slot_copy[g][SLOT_W-1:1])),
          .wr_data(lane_wr_word[g*GROUP_W+:GROUP_W]),
          .rd_en  (read_on_q[b][g]),
          .rd_addr(read_addr),
          .rd_data(bank_rd_data[b][g*GROUP_W+:GROUP_W])
      );
    end
  end

  // Lane read return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_rd_bank_q <= 1'b0;
    end else if (sb.rd_valid) begin
      lane_rd_bank_q <= sb.rd_slot[0];
    end
  end

  assign lane_rd_word = bank_rd_data[lane_rd_bank_q];
  assign sb.rd_scores = lane_rd_word.scores;
  assign sb.rd_live   = lane_rd_word.live;

  // ==========================================================================
  // Slot pool
  // ==========================================================================

  logic pool_full;

  bsk_sb_slot_pool #(
      .SLOTS(SLOTS)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job.stop),
      .reserve_valid(slot.reserve_valid),
      .reserve_count(slot.reserve_count),
      .alloc_valid  (slot.alloc_valid),
      .alloc_ready  (slot.alloc_ready),
      .alloc_slot   (slot.alloc_slot),
      .release_valid(slot.release_valid),
      .release_slot (slot.release_slot),
      .retire_valid (retire_issue),
      .retire_slot  (retire_slot),
      .free_count   (slot.free_count),
      .full         (pool_full)
  );

  // ==========================================================================
  // Retire transfer queue
  // ==========================================================================

  transfer_t                          in_mem      [IN_DEPTH];
  logic      [  $clog2(IN_DEPTH)-1:0] in_wr_ptr_q;
  logic      [  $clog2(IN_DEPTH)-1:0] in_rd_ptr_q;
  logic      [$clog2(IN_DEPTH+1)-1:0] in_count_q;
  logic                               in_push;
  logic                               in_pop;
  logic                               head_valid;
  transfer_t                          head;
  transfer_t                          in_entry;

  assign retire.ready        = in_count_q != IN_DEPTH[$clog2(IN_DEPTH+1)-1:0];
  assign in_push             = retire.valid && retire.ready;
  assign in_entry.tile       = retire.tile;
  assign in_entry.slot_valid = retire.slot_valid;
  assign in_entry.slot       = retire.slot;
  assign in_entry.token_base = retire.token_base;
  assign in_entry.last       = retire.last;
  assign in_entry.job_last   = retire.job_last;
  assign head_valid          = in_count_q != '0;
  assign head                = in_mem[in_rd_ptr_q];

  always_ff @(posedge clk) begin
    if (in_push) begin
      in_mem[in_wr_ptr_q] <= in_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      in_wr_ptr_q <= '0;
      in_rd_ptr_q <= '0;
      in_count_q  <= '0;
    end else begin
      if (in_push) begin
        in_wr_ptr_q <= in_wr_ptr_q + 1'b1;
      end
      if (in_pop) begin
        in_rd_ptr_q <= in_rd_ptr_q + 1'b1;
      end
      in_count_q <= in_count_q + in_push - in_pop;
    end
  end

  // ==========================================================================
  // Tile sequence
  // ==========================================================================

  phase_e                                             phase_q;
  phase_e                                             phase_d;
  logic        [         TILE_NUM_W-1:0]              tile_number_q;
  logic signed [              GROUP-1:0][SCORE_W-1:0] m_tile_q;
  logic        [              GROUP-1:0]              m_valid_q;
  logic signed [              GROUP-1:0][SCORE_W-1:0] g_old_q;
  logic        [              GROUP-1:0]              g_old_valid_q;
  logic signed [              GROUP-1:0][  THR_W-1:0] limit_q;
  logic                                               end_job_last_q;

  logic                                               credit;
  logic                                               bank_busy;
  logic                                               commit_take;
  logic                                               issue_start;
  logic                                               issue_end;
  logic                                               stage_busy;

  logic                                               pipe_valid_q;
  logic        [$clog2(OUT_DEPTH+1)-1:0]              out_count_q;

  assign commit_take = tile_ctrl.commit_valid && tile_ctrl.commit_done;
  assign tile_ctrl.commit_valid = phase_q == PH_COMMIT && head_valid;
  assign tile_ctrl.commit_tile = head.tile;

  // Records may enter the output stage only when the buffer has room for
  // every record already in flight, because RAM read data is not held.
  assign credit = 32'(out_count_q) + 32'(pipe_valid_q) < OUT_DEPTH;
  assign stage_busy = pipe_valid_q || out_count_q != '0;

  assign read_ready = phase_q == PH_SLOTS && head_valid && head.slot_valid && credit;
  assign bank_busy = sb.rd_request && sb.rd_slot[0] == head.slot[0];
  assign issue_start = phase_q == PH_START && credit;
  assign issue_end = phase_q == PH_END && credit;
  assign in_pop = phase_q == PH_SLOTS && head_valid && (retire_issue || !head.slot_valid);
  assign retire_slot = head.slot;

  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PH_COMMIT: if (commit_take) phase_d = PH_LIMIT;
      PH_LIMIT:  phase_d = PH_START;
      PH_START:  if (issue_start) phase_d = PH_SLOTS;
      PH_SLOTS:  if (in_pop && head.last) phase_d = PH_END;
      PH_END:    if (issue_end) phase_d = PH_DRAIN;
      PH_DRAIN:  if (!stage_busy) phase_d = PH_COMMIT;
      default:   phase_d = PH_COMMIT;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop || job.start) begin
      phase_q        <= PH_COMMIT;
      tile_number_q  <= '0;
      end_job_last_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      if (phase_q == PH_DRAIN && !stage_busy) begin
        tile_number_q <= tile_number_q + 1'b1;
      end
      if (in_pop && head.last) begin
        end_job_last_q <= head.job_last;
      end
    end
  end

  // Committed maxima and the final filter limit M(t) - offset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_valid_q     <= '0;
      g_old_valid_q <= '0;
    end else if (commit_take) begin
      m_valid_q     <= tile_ctrl.m_valid;
      g_old_valid_q <= tile_ctrl.g_old_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_take) begin
      m_tile_q <= tile_ctrl.m_tile;
      g_old_q  <= tile_ctrl.g_old;
    end
    if (phase_q == PH_LIMIT) begin
      for (int q = 0; q < GROUP; q++) begin
        limit_q[q] <= widen(m_tile_q[q]) -
            $signed({{(THR_W - OFFSET_W) {1'b0}}, job.job.desc.offset});
      end
    end
  end

  // ==========================================================================
  // Bank arbitration and stall
  // ==========================================================================

  logic [WAIT_W-1:0] wait_q;
  logic              stall_q;

  // The lanes keep their bank unless retirement has waited RETIRE_WAIT
  // cycles. The stall then frees both banks for one cycle.
  assign retire_issue = read_ready && (stall_q || !bank_busy);
  assign stall_next   = read_ready && !retire_issue && wait_q == WAIT_W'(RETIRE_WAIT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      wait_q  <= '0;
      stall_q <= 1'b0;
    end else if (retire_issue || !read_ready) begin
      wait_q  <= '0;
      stall_q <= 1'b0;
    end else begin
      if (wait_q != WAIT_W'(RETIRE_WAIT)) begin
        wait_q <= wait_q + 1'b1;
      end
      stall_q <= stall_next;
    end
  end

  // A head that is about to stall the lanes cannot pop in that cycle, so its
  // bank is already known
  always_ff @(posedge clk) begin
    for (int b = 0; b < SB_BANKS; b++) begin
      if (!rst_n || job.stop) begin
        stall_bank_q[b] <= '0;
      end else begin
        stall_bank_q[b] <= {SB_WRITE_COPIES{stall_next && retire_slot[0] == 1'(b)}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_on_q <= '0;
    end else begin
      read_on_q <= '1;
    end
  end

  assign sb.stall = stall_q;

  // Lane datapath copies of stall_q. They load exactly as stall_q does, and
  // dont_touch keeps synthesis from merging them back into one register.
  (* dont_touch = "true" *) logic [LANES/SB_STALL_LANES-1:0] stall_lanes_q;
  (* dont_touch = "true" *) logic                            stall_shared_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      stall_lanes_q  <= '0;
      stall_shared_q <= 1'b0;
    end else if (retire_issue || !read_ready) begin
      stall_lanes_q  <= '0;
      stall_shared_q <= 1'b0;
    end else begin
      stall_lanes_q  <= {(LANES / SB_STALL_LANES) {wait_q == WAIT_W'(RETIRE_WAIT - 1)}};
      stall_shared_q <= wait_q == WAIT_W'(RETIRE_WAIT - 1);
    end
  end

  assign sb.stall_lanes  = stall_lanes_q;
  assign sb.stall_shared = stall_shared_q;

  // ==========================================================================
  // Final filter stage
  // ==========================================================================

  rec_kind_e               pipe_kind_q;
  logic      [TOKEN_W-1:0] pipe_token_base_q;
  logic                    pipe_job_last_q;
  logic                    pipe_bank_q;
  word_t                   retire_word;
  record_t                 filtered;
  logic                    pipe_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= issue_start || retire_issue || issue_end;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_start || retire_issue || issue_end) begin
      pipe_kind_q       <= issue_start ? REC_TILE_START : (issue_end ? REC_TILE_END : REC_SLOT);
      pipe_token_base_q <= retire_issue ? head.token_base : {tile_number_q, {TILE_SHIFT{1'b0}}};
      pipe_job_last_q   <= issue_end && end_job_last_q;
      pipe_bank_q       <= retire_slot[0];
    end
  end

  assign retire_word         = bank_rd_data[pipe_bank_q];
  assign pipe_slot           = pipe_kind_q == REC_SLOT;

  assign filtered.kind       = pipe_kind_q;
  assign filtered.token_base = pipe_token_base_q;
  assign filtered.job_last   = pipe_job_last_q;
  assign filtered.scores     = pipe_slot ? retire_word.scores : '0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_keep
    localparam int unsigned QUERY = lane % GROUP;

    logic at_limit;

    assign at_limit = widen(retire_word.scores[lane]) >= $signed(limit_q[QUERY]);
    assign filtered.keep[lane] = pipe_slot && retire_word.live[lane]
        && (!m_valid_q[QUERY] || at_limit);
  end

  // ==========================================================================
  // Survivor record buffer
  // ==========================================================================

  record_t                         out_mem      [OUT_DEPTH];
  logic    [$clog2(OUT_DEPTH)-1:0] out_wr_ptr_q;
  logic    [$clog2(OUT_DEPTH)-1:0] out_rd_ptr_q;
  logic                            out_push;
  logic                            out_pop;
  record_t                         out_head;

  assign out_push = pipe_valid_q;
  assign out_pop  = surv.valid && surv.ready;
  assign out_head = out_mem[out_rd_ptr_q];

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_mem[out_wr_ptr_q] <= filtered;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
      out_count_q  <= '0;
    end else begin
      if (out_push) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
      end
      out_count_q <= out_count_q + out_push - out_pop;
    end
  end

  assign surv.valid       = out_count_q != '0;
  assign surv.kind        = out_head.kind;
  assign surv.tile_number = tile_number_q;
  assign surv.token_base  = out_head.token_base;
  assign surv.scores      = out_head.scores;
  assign surv.keep        = out_head.keep;
  assign surv.job_last    = out_head.job_last;
  assign surv.m_tile      = m_tile_q;
  assign surv.m_valid     = m_valid_q;
  assign surv.g_old       = g_old_q;
  assign surv.g_old_valid = g_old_valid_q;

  // ==========================================================================
  // Survivor count
  // ==========================================================================

  logic [LANES-1:0] count_keep_q;
  logic [POP_W-1:0] count_pop_q;
  logic [      1:0] count_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop || job.start) begin
      count_keep_q <= '0;
      count_pop_q  <= '0;
      count_busy_q <= '0;
    end else begin
      count_keep_q <= out_push ? filtered.keep : '0;
      count_pop_q  <= POP_W'($countones(count_keep_q));
      count_busy_q <= {count_busy_q[0], out_push};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      survivors <= '0;
    end else begin
      survivors <= survivors + 32'(count_pop_q);
    end
  end

  // ==========================================================================
  // Idle
  // ==========================================================================

  assign idle = phase_q == PH_COMMIT && !head_valid && !stage_busy && count_busy_q == '0
                && pool_full;

endmodule
