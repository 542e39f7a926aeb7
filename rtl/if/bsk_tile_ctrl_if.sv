// ============================================================================
// bsk_tile_ctrl_if.sv : threshold tile open and commit
// ============================================================================

interface bsk_tile_ctrl_if
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP = 8
) ();

  // Scheduler opens a tile index
  logic                                 open_valid;
  logic [OPEN_TILE_W-1:0]               open_tile;

  // Scoreboard commits the oldest tile; result is held while commit_done
  logic                                 commit_valid;
  logic [OPEN_TILE_W-1:0]               commit_tile;
  logic                                 commit_done;
  logic signed [GROUP-1:0][SCORE_W-1:0] m_tile;
  logic [GROUP-1:0]                     m_valid;
  logic signed [GROUP-1:0][SCORE_W-1:0] g_old;
  logic [GROUP-1:0]                     g_old_valid;

  modport sched(output open_valid, output open_tile);

  modport sb(
    output commit_valid, output commit_tile,
    input commit_done, input m_tile, input m_valid, input g_old, input g_old_valid
  );

  modport thr(
    input open_valid, input open_tile,
    input commit_valid, input commit_tile,
    output commit_done, output m_tile, output m_valid, output g_old, output g_old_valid
  );

endinterface
