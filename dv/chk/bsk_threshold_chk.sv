// ============================================================================
// bsk_threshold_chk.sv : threshold tile ring and monotonicity assertions
// ============================================================================

module bsk_threshold_chk
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8
) (
    input logic clk,
    input logic rst_n,
    input logic idle,
    input logic job_start,
    input logic job_stop,

    input logic                                         lb_valid,
    input logic [OPEN_TILE_W-1:0]                       lb_tile,
    input logic [      GROUP-1:0]                       lb_present,
    input logic [ OPEN_TILES-1:0][GROUP-1:0][THR_W-1:0] eta,
    input logic [ OPEN_TILES-1:0][GROUP-1:0]            eta_valid,

    input logic                   open_valid,
    input logic [OPEN_TILE_W-1:0] open_tile,
    input logic                   commit_valid,
    input logic [OPEN_TILE_W-1:0] commit_tile,
    input logic                   commit_done,

    input logic [ OPEN_TILES-1:0] open_mask,
    input logic [OPEN_TILE_W-1:0] oldest,
    input logic                   oldest_mask_agrees,
    input logic [  OPEN_TILE_W:0] open_count,
    input logic                   commit_take
);

  default clocking cb @(posedge clk);
  endclocking

  // Disable conditions are not sampled, so a one-cycle reset pulse is
  // stretched by a cycle here to cover attempts that straddle it.
  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  default disable iff (!rst_n || reset_seen);

  // ==========================================================================
  // Commit handshake
  // ==========================================================================

  a_commit_hold :
  assert property (
    commit_valid && !commit_done && !job_stop && !job_start |=> commit_valid && $stable(
      commit_tile
  ));

  a_commit_done_pulse :
  assert property (commit_done |=> !commit_done);

  a_commit_done_asked :
  assert property (commit_done && $past(rst_n) |-> $past(commit_valid));

  a_commit_oldest :
  assert property (commit_take |-> commit_tile == oldest && open_mask[commit_tile]);

  // ==========================================================================
  // Tile ring
  // ==========================================================================

  a_oldest_mask :
  assert property (oldest_mask_agrees);

  a_open_free :
  assert property (
    open_valid |-> !open_mask[open_tile] || (commit_take && commit_tile == open_tile));

  a_open_in_order :
  assert property (
    open_valid && open_count != '0 |-> open_tile == oldest + OPEN_TILE_W'(open_count));

  a_open_room :
  assert property (open_valid |-> open_count < (OPEN_TILE_W + 1)'(OPEN_TILES) || commit_take);

  a_count_matches :
  assert property ($countones(open_mask) == int'(open_count));

  // A retired or unopened tile never receives a lower bound
  a_bound_open :
  assert property (lb_valid && lb_present != '0 |-> open_mask[lb_tile]);

  a_idle_after_stop :
  assert property (job_stop |=> idle);

  // ==========================================================================
  // Thresholds never fall within a job
  // ==========================================================================

  for (genvar tile = 0; tile < OPEN_TILES; tile++) begin : g_tile
    for (genvar query_index = 0; query_index < GROUP; query_index++) begin : g_query
      a_eta_rises :
      assert property ($past(
          rst_n
      ) && $past(
          eta_valid[tile][query_index]
      ) && !$past(
          job_start
      ) && !$past(
          job_stop
      ) |-> eta_valid[tile][query_index] && $signed(
          eta[tile][query_index]
      ) >= $signed(
          $past(eta[tile][query_index])
      ));
    end
  end

endmodule

bind bsk_threshold bsk_threshold_chk #(
    .GROUP(GROUP)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .idle        (idle),
    .job_start   (job.start),
    .job_stop    (job.stop),
    .lb_valid    (lb.lb_valid),
    .lb_tile     (lb.lb_tile),
    .lb_present  (lb.lb_present),
    .eta         (lb.eta),
    .eta_valid   (lb.eta_valid),
    .open_valid  (tile_ctrl.open_valid),
    .open_tile   (tile_ctrl.open_tile),
    .commit_valid(tile_ctrl.commit_valid),
    .commit_tile (tile_ctrl.commit_tile),
    .commit_done (tile_ctrl.commit_done),
    .open_mask   (open_mask),
    .oldest      (oldest),
    .oldest_mask_agrees(oldest_mask == TILES'(1) << oldest),
    .open_count  (open_count),
    .commit_take (commit_take)
);
