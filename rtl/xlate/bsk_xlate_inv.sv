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

  // ==========================================================================
  // Pending command
  // ==========================================================================

  logic                     pend_valid;
  logic                     pend_all;
  logic                     pend_none;
  logic [  LINE_ADDR_W-1:0] pend_first;
  logic [    LINE_ADDR_W:0] pend_last;
  logic                     run_valid;
  logic                     run_drained;
  logic [REPLAY_HOLD_W-1:0] replay_hold;

  // Last byte of the range, one bit wider so a range that runs past the top
  // of the address space still covers the lines up to it
  // verilator lint_off UNUSEDSIGNAL
  logic [         ADDR_W:0] cmd_end;
  // verilator lint_on UNUSEDSIGNAL

  assign cmd_end = (ADDR_W + 1)'(cmd_base) + (ADDR_W + 1)'({cmd_count, 2'b00}) - (ADDR_W + 1)'(1);

  // The old epoch is drained once its count is zero. The count is complete
  // only from the cycle after the flip, and run_valid rises at that edge.
  // The lookups that the flip replayed must also have been answered, or a
  // pending invalidate would make their new fills stale in turn. The drain
  // then holds for REPLAY_HOLD cycles more, because the scheduler gives back
  // a translation that is still of the old epoch when it reaches AR issue,
  // and a replayed run needs that long to issue its read.
  assign run_drained = run_valid && (epoch_count[!epoch] == '0) && !replay_wait
                    && (replay_hold == '0);
  assign flip = pend_valid && (!run_valid || run_drained);
  assign drop_all = pend_all;
  assign drop_none = pend_none;
  assign drop_first = pend_first;
  assign drop_last = pend_last;
  assign busy = run_valid || pend_valid || cmd_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid  <= 1'b0;
      pend_all    <= 1'b0;
      pend_none   <= 1'b0;
      pend_first  <= '0;
      pend_last   <= '0;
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
        pend_valid <= 1'b0;
        run_valid  <= 1'b1;
      end else if (run_drained) begin
        run_valid <= 1'b0;
      end

      if (cmd_valid) begin
        pend_valid <= 1'b1;
        pend_all   <= cmd_all;
        pend_none  <= !cmd_all && (cmd_count == '0);
        pend_first <= cmd_base[ADDR_W-1:6];
        pend_last  <= cmd_end[ADDR_W:6];
      end
    end
  end

endmodule
