// ============================================================================
// bsk_key_beat_if.sv : key plane beat from the scheduler to the lanes
// ============================================================================

interface bsk_key_beat_if
  import bsk_pkg::*;
#(
  parameter int unsigned RUN_W = 7
) ();

  logic                                      valid;
  logic                                      ready;
  logic [DATA_W-1:0]                         data;
  logic [PLANE_W-1:0]                        plane;
  logic [OPEN_TILE_W-1:0]                    tile;
  logic [TOKEN_W-1:0]                        token_base;
  logic [SLOTS_PER_BEAT_MAX-1:0][SB_SLOT_W-1:0] slots;
  logic [2:0]                                slot_count;
  logic [RUN_W-1:0]                          run;
  logic [3:0]                                run_sector;
  logic                                      lookahead;

  modport sched(
    output valid, output data, output plane, output tile, output token_base,
    output slots, output slot_count, output run, output run_sector, output lookahead,
    input ready
  );

  modport lanes(
    input valid, input data, input plane, input tile, input token_base,
    input slots, input slot_count, input run, input run_sector, input lookahead,
    output ready
  );

endinterface
