// ============================================================================
// bsk_lb_if.sv : lower bounds to the threshold unit and thresholds back
// ============================================================================

interface bsk_lb_if
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP = 8
) ();

  logic                                         lb_valid;
  logic [OPEN_TILE_W-1:0]                       lb_tile;
  logic [GROUP-1:0]                             lb_present;
  logic signed [GROUP-1:0][BOUND_W-1:0]         lb;

  // Threshold eta(t) per open tile and query; eta_valid low means minus infinity
  logic signed [OPEN_TILES-1:0][GROUP-1:0][THR_W-1:0] eta;
  logic [OPEN_TILES-1:0][GROUP-1:0]             eta_valid;

  modport lanes(
    output lb_valid, output lb_tile, output lb_present, output lb,
    input eta, input eta_valid
  );

  modport thr(
    input lb_valid, input lb_tile, input lb_present, input lb,
    output eta, output eta_valid
  );

endinterface
