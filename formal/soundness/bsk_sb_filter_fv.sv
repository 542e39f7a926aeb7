// ============================================================================
// bsk_sb_filter_fv.sv : scoreboard final filter proof
// ============================================================================

module bsk_sb_filter_fv
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP = 8,
  parameter int unsigned SLOTS = 4,
  parameter int unsigned LANE  = 13
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Job
  input  logic                                 start_in,
  input  logic                                 stop_in,
  input  logic [OFFSET_W-1:0]                  offset_in,

  // Lane array port
  input  logic                                 rd_valid_in,
  input  logic [SB_SLOT_W-1:0]                 rd_slot_in,
  input  logic                                 wr_valid_in,
  input  logic [SB_SLOT_W-1:0]                 wr_slot_in,
  input  logic                                 wr_live_in,
  input  logic signed [SCORE_W-1:0]            wr_score_in,

  // Retire queue of the scheduler
  input  logic                                 retire_valid_in,
  input  logic [OPEN_TILE_W-1:0]               retire_tile_in,
  input  logic                                 retire_slot_valid_in,
  input  logic [SB_SLOT_W-1:0]                 retire_slot_in,
  input  logic [TOKEN_W-1:0]                   retire_token_in,
  input  logic                                 retire_last_in,
  input  logic                                 retire_job_last_in,

  // Threshold unit commit
  input  logic                                 commit_done_in,
  input  logic signed [GROUP-1:0][SCORE_W-1:0] m_tile_in,
  input  logic [GROUP-1:0]                     m_valid_in,

  // Survivor sink
  input  logic                                 surv_ready_in
);

  localparam int unsigned QUERY = LANE % GROUP;

  function automatic logic signed [THR_W-1:0] widen(input logic [SCORE_W-1:0] value);
    return THR_W'($signed(value));
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  // One reset at the start, then none
  logic first_cycle    = 1'b1;
  logic reset_released = 1'b0;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst_n) begin
      reset_released <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (reset_released) begin
      assume (rst_n);
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  bsk_job_if                             job ();
  bsk_sb_port_if                         sb ();
  bsk_slot_if                            slot ();
  bsk_retire_if                          retire ();
  bsk_tile_ctrl_if #(.GROUP(GROUP))      tile_ctrl ();
  bsk_surv_if #(.GROUP(GROUP))           surv ();

  logic [31:0] survivors;
  logic        sb_idle;

  bsk_scoreboard #(
    .GROUP(GROUP),
    .SLOTS(SLOTS)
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
    .idle     (sb_idle)
  );

  // Job fields hold from the start
  logic [OFFSET_W-1:0] offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset <= '0;
    end else if (start_in) begin
      offset <= offset_in;
    end
  end

  always_comb begin
    job.start                = rst_n && start_in;
    job.stop                 = rst_n && stop_in;
    job.job                  = '0;
    job.job.desc.offset      = start_in ? offset_in : offset;
  end

  // The lanes neither read nor write while stalled, and write all column
  // copies of one slot
  always_comb begin
    sb.rd_valid     = rd_valid_in && !sb.stall;
    sb.rd_slot      = rd_slot_in;
    sb.wr_valid     = wr_valid_in && !sb.stall;
    sb.wr_slot      = wr_slot_in;
    sb.wr_slot_copy = {SB_WRITE_COPIES{wr_slot_in}};
    sb.wr_live      = '0;
    sb.wr_scores    = '0;
    sb.wr_live[LANE]   = wr_live_in;
    sb.wr_scores[LANE] = wr_score_in;
  end

  assign slot.reserve_valid = 1'b0;
  assign slot.reserve_count = '0;
  assign slot.alloc_valid   = 1'b0;
  assign slot.release_valid = 1'b0;
  assign slot.release_slot  = '0;

  assign retire.valid      = retire_valid_in;
  assign retire.tile       = retire_tile_in;
  assign retire.slot_valid = retire_slot_valid_in;
  assign retire.slot       = retire_slot_in;
  assign retire.token_base = retire_token_in;
  assign retire.last       = retire_last_in;
  assign retire.job_last   = retire_job_last_in;

  assign tile_ctrl.open_valid  = 1'b0;
  assign tile_ctrl.open_tile   = '0;
  assign tile_ctrl.commit_done = commit_done_in;
  assign tile_ctrl.m_tile      = m_tile_in;
  assign tile_ctrl.m_valid     = m_valid_in;
  assign tile_ctrl.g_old       = '0;
  assign tile_ctrl.g_old_valid = '0;

  assign surv.ready = surv_ready_in;

  // ==========================================================================
  // Scheduler rules
  // ==========================================================================

  // Slots exist, a job starts only while the scoreboard is idle, never with
  // a stop or a retire entry, and the entries of one tile share its number
  // until the entry marked last
  logic                   tile_open;
  logic [OPEN_TILE_W-1:0] open_tile;

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop || job.start) begin
      tile_open <= 1'b0;
      open_tile <= '0;
    end else if (retire.valid && retire.ready) begin
      tile_open <= !retire.last;
      open_tile <= retire.tile;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(start_in && stop_in));
      assume (!start_in || (sb_idle && !retire_valid_in));
      assume (32'(rd_slot_in) < SLOTS && 32'(wr_slot_in) < SLOTS);
      if (retire_valid_in) begin
        assume (32'(retire_slot_in) < SLOTS);
        assume (!tile_open || retire_tile_in == open_tile);
      end
    end
  end

  // ==========================================================================
  // Expected record of the watched lane
  // ==========================================================================

  // Last word written to each slot, and the maximum committed for each tile
  logic                        word_live  [SLOTS];
  logic signed [SCORE_W-1:0]   word_score [SLOTS];
  logic signed [SCORE_W-1:0]   tile_m     [2**OPEN_TILE_W];
  logic                        tile_m_valid[2**OPEN_TILE_W];

  logic [SLOTS-1:0] word_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_written <= '0;
    end else if (sb.wr_valid) begin
      word_written[sb.wr_slot[$clog2(SLOTS)-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sb.wr_valid) begin
      word_live[sb.wr_slot[$clog2(SLOTS)-1:0]]  <= wr_live_in;
      word_score[sb.wr_slot[$clog2(SLOTS)-1:0]] <= wr_score_in;
    end
    if (tile_ctrl.commit_valid && tile_ctrl.commit_done) begin
      tile_m[tile_ctrl.commit_tile]       <= m_tile_in[QUERY];
      tile_m_valid[tile_ctrl.commit_tile] <= m_valid_in[QUERY];
    end
  end

  // Taken when the retirement reads the slot, checked at the filter stage.
  // A slot never written since reset holds no known word, so it is not
  // checked.
  logic                      expect_written;
  logic                      expect_live;
  logic signed [SCORE_W-1:0] expect_score;
  logic signed [SCORE_W-1:0] expect_m;
  logic                      expect_m_valid;
  logic                      expect_keep;

  always_ff @(posedge clk) begin
    if (u_dut.retire_issue) begin
      expect_written <= word_written[u_dut.head.slot[$clog2(SLOTS)-1:0]];
      expect_live    <= word_live[u_dut.head.slot[$clog2(SLOTS)-1:0]];
      expect_score   <= word_score[u_dut.head.slot[$clog2(SLOTS)-1:0]];
      expect_m       <= tile_m[u_dut.head.tile];
      expect_m_valid <= tile_m_valid[u_dut.head.tile];
    end
  end

  assign expect_keep = expect_live
                       && (!expect_m_valid
                           || widen(expect_score) >= widen(expect_m)
                                                     - $signed({2'b00, offset}));

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A slot record keeps the watched pair exactly when it was written live
  // and its score is at least the maximum of its own tile minus the offset
  always @(posedge clk) begin
    if (reset_released && rst_n && u_dut.pipe_valid_q && u_dut.pipe_slot && expect_written) begin
      assert (u_dut.filtered.keep[LANE] == expect_keep);
      assert (u_dut.filtered.scores[LANE] == expect_score);
    end
  end

  always @(posedge clk) begin
    if (reset_released && rst_n) begin
      cover (u_dut.pipe_valid_q && u_dut.pipe_slot && expect_written && expect_live
             && expect_m_valid && !u_dut.filtered.keep[LANE]);
      cover (u_dut.pipe_valid_q && u_dut.pipe_slot && expect_written && expect_m_valid
             && u_dut.filtered.keep[LANE]);
    end
  end

endmodule
