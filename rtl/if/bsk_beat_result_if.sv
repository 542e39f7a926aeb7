// ============================================================================
// bsk_beat_result_if.sv : per-sector outcome of a scored key beat
// ============================================================================

interface bsk_beat_result_if
  import bsk_pkg::*;
#(
  parameter int unsigned RUN_W = 7
) ();

  logic                 valid;
  logic [RUN_W-1:0]     run;
  logic [3:0]           run_sector;
  logic [PLANE_W-1:0]   plane;
  logic                 live;
  logic                 finished;
  logic                 sure;
  logic                 lookahead;

  modport lanes(
    output valid, output run, output run_sector, output plane, output live,
    output finished, output sure, output lookahead
  );

  modport sched(
    input valid, input run, input run_sector, input plane, input live,
    input finished, input sure, input lookahead
  );

endinterface
