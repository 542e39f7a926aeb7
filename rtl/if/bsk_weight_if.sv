// ============================================================================
// bsk_weight_if.sv : softmax weights and rescale factors to the V unit
// ============================================================================

interface bsk_weight_if
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP  = 8,
  parameter int unsigned NLANES = LANES
) ();

  logic                                  valid;
  logic                                  ready;
  rec_kind_e                             kind;
  logic [TILE_NUM_W-1:0]                 tile_number;
  logic [TOKEN_W-1:0]                    token_base;
  logic [NLANES-1:0][W_MANT_W-1:0]       w_mant;
  logic [NLANES-1:0][W_EXP_W-1:0]        w_exp;
  logic [NLANES-1:0]                     keep;
  logic [GROUP-1:0][W_MANT_W-1:0]        f_mant;
  logic [GROUP-1:0][W_EXP_W-1:0]         f_exp;
  logic [GROUP-1:0]                      f_apply;
  logic                                  job_last;

  modport smx(
    output valid, output kind, output tile_number, output token_base, output w_mant,
    output w_exp, output keep, output f_mant, output f_exp, output f_apply, output job_last,
    input ready
  );

  modport vu(
    input valid, input kind, input tile_number, input token_base, input w_mant,
    input w_exp, input keep, input f_mant, input f_exp, input f_apply, input job_last,
    output ready
  );

endinterface
