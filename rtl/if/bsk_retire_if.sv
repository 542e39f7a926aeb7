// ============================================================================
// bsk_retire_if.sv : in-order tile retirement list to the scoreboard
// ============================================================================

interface bsk_retire_if
  import bsk_pkg::*;
();

  logic                   valid;
  logic                   ready;
  logic [OPEN_TILE_W-1:0] tile;
  logic                   slot_valid;
  logic [SB_SLOT_W-1:0]   slot;
  logic [TOKEN_W-1:0]     token_base;
  logic                   last;
  logic                   job_last;

  modport sched(
    output valid, output tile, output slot_valid, output slot, output token_base,
    output last, output job_last,
    input ready
  );

  modport sb(
    input valid, input tile, input slot_valid, input slot, input token_base,
    input last, input job_last,
    output ready
  );

endinterface
