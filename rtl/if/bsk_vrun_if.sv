// ============================================================================
// bsk_vrun_if.sv : value run requests and value beats
// ============================================================================

interface bsk_vrun_if
  import bsk_pkg::*;
#(
  parameter int unsigned STAGE_W = 5
) ();

  // Run request: sectors first_sector .. first_sector + sectors - 1 of one page
  logic                    req_valid;
  logic                    req_ready;
  logic [LPAGE_W-1:0]      req_lpage;
  logic [3:0]              req_first_sector;
  logic [4:0]              req_sectors;
  logic [STAGE_W-1:0]      req_stage;

  // Value beats in plane order within a sector, sectors in run order
  logic                    beat_valid;
  logic [DATA_W-1:0]       beat_data;
  logic [STAGE_W-1:0]      beat_stage;
  logic [PLANE_W-1:0]      beat_plane;
  logic                    beat_err;

  modport vu(
    output req_valid, output req_lpage, output req_first_sector, output req_sectors,
    output req_stage, input req_ready,
    input beat_valid, input beat_data, input beat_stage, input beat_plane, input beat_err
  );

  modport sched(
    input req_valid, input req_lpage, input req_first_sector, input req_sectors,
    input req_stage, output req_ready,
    output beat_valid, output beat_data, output beat_stage, output beat_plane, output beat_err
  );

endinterface
