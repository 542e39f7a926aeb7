// ============================================================================
// bsk_surv_if.sv : survivor records from the scoreboard to the softmax
// ============================================================================

interface bsk_surv_if
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP  = 8,
  parameter int unsigned NLANES = LANES
) ();

  logic                                  valid;
  logic                                  ready;
  rec_kind_e                            kind;
  logic [TILE_NUM_W-1:0]                 tile_number;
  logic [TOKEN_W-1:0]                    token_base;
  logic signed [NLANES-1:0][SCORE_W-1:0] scores;
  logic [NLANES-1:0]                     keep;
  logic signed [GROUP-1:0][SCORE_W-1:0]  m_tile;
  logic [GROUP-1:0]                      m_valid;
  logic signed [GROUP-1:0][SCORE_W-1:0]  g_old;
  logic [GROUP-1:0]                      g_old_valid;
  logic                                  job_last;

  modport sb(
    output valid, output kind, output tile_number, output token_base, output scores,
    output keep, output m_tile, output m_valid, output g_old, output g_old_valid,
    output job_last,
    input ready
  );

  modport smx(
    input valid, input kind, input tile_number, input token_base, input scores,
    input keep, input m_tile, input m_valid, input g_old, input g_old_valid,
    input job_last,
    output ready
  );

endinterface
