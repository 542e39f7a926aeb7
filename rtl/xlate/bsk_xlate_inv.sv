// ============================================================================
// bsk_xlate_inv.sv : invalidate queue, epoch flip and drain
// ============================================================================

module bsk_xlate_inv
  import bsk_pkg::*;
#(
    parameter int unsigned LINE_ADDR_W = ADDR_W - 6,
    parameter int unsigned REPLAY_HOLD = 32
) (
    input logic clk,
    input logic rst_n,

    // Command from the register file, range captured with the pulse
    input logic              cmd_valid,
    input logic              cmd_all,
    input logic [ADDR_W-1:0] cmd_base,
    input logic [      31:0] cmd_count,

    input logic [1:0][15:0] epoch_count,
    input logic             epoch,
    input logic             replay_wait,

    // Start: flip the epoch and drop the covered lines
    output logic                   flip,
    output logic                   drop_all,
    output logic                   drop_none,
    output logic [LINE_ADDR_W-1:0] drop_first,
    output logic [  LINE_ADDR_W:0] drop_last,

    output logic busy,
    output logic done
);

  localparam int unsigned REPLAY_HOLD_W = $clog2(REPLAY_HOLD + 1);

  typedef struct packed {
    logic                   all;
    logic                   none;
    logic [LINE_ADDR_W-1:0] first;
    logic [  LINE_ADDR_W:0] last;
  } range_t;

  // ==========================================================================
  // Commands not yet started
  // ==========================================================================

  // The register file passes at most two commands that have not completed.
  // The running one can complete while the next is still held by the replay
  // gate below, so two commands can wait with none running.
  logic [            1:0] queue_valid;
  range_t                   queue_range [2];
  range_t                   cmd_range;
  logic                     push_slot;
  logic                     run_valid;
  logic                     run_drained;
  logic                     replay_clear;
  logic [REPLAY_HOLD_W-1:0] replay_hold;

  // Last byte of the range, one bit wider so a range that runs past the top
  // of the address space still covers the lines up to it
  // verilator lint_off UNUSEDSIGNAL
  logic [         ADDR_W:0] cmd_end;
  // verilator lint_on UNUSEDSIGNAL

  assign cmd_end = (ADDR_W + 1)'(cmd_base) + (ADDR_W + 1)'({cmd_count, 2'b00}) - (ADDR_W + 1)'(1);

  assign cmd_range.all   = cmd_all;
  assign cmd_range.none  = !cmd_all && (cmd_count == '0);
  assign cmd_range.first = cmd_base[ADDR_W-1:6];
  assign cmd_range.last  = cmd_end[ADDR_W:6];

  // ==========================================================================
  // Drain and start
  // ==========================================================================

  // The old epoch is drained once its count is zero. The count is complete
  // only from the cycle after the flip, and run_valid rises at that edge.
  assign run_drained = run_valid && (epoch_count[!epoch] == '0);

  // A start waits until the lookups that the last flip replayed have been
  // answered, or it would make their new fills stale in turn. It then waits
  // REPLAY_HOLD cycles more, because the scheduler gives back a translation
  // that is still of the old epoch when it reaches AR issue, and a replayed
  // run needs that long to issue its read. Only the start waits, so the
  // running invalidate never waits on a fill of the new epoch.
  assign replay_clear = !replay_wait && (replay_hold == '0);

  assign flip       = queue_valid[0] && (!run_valid || run_drained) && replay_clear;
  assign drop_all   = queue_range[0].all;
  assign drop_none  = queue_range[0].none;
  assign drop_first = queue_range[0].first;
  assign drop_last  = queue_range[0].last;
  assign busy       = run_valid || (|queue_valid) || cmd_valid;
  assign push_slot  = flip ? queue_valid[1] : queue_valid[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid <= '0;
      queue_range <= '{default: '0};
      run_valid   <= 1'b0;
      done        <= 1'b0;
      replay_hold <= '0;
    end else begin
      done <= run_drained;

      if (replay_wait) begin
        replay_hold <= REPLAY_HOLD_W'(REPLAY_HOLD);
      end else if (replay_hold != '0) begin
        replay_hold <= replay_hold - 1'b1;
      end

      if (flip) begin
        run_valid <= 1'b1;
      end else if (run_drained) begin
        run_valid <= 1'b0;
      end

      if (flip) begin
        queue_valid[0] <= queue_valid[1];
        queue_range[0] <= queue_range[1];
        queue_valid[1] <= 1'b0;
      end

      if (cmd_valid) begin
        queue_valid[push_slot] <= 1'b1;
        queue_range[push_slot] <= cmd_range;
      end
    end
  end

endmodule
