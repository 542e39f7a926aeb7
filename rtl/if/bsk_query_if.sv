// ============================================================================
// bsk_query_if.sv : loaded query rows, margins and visibility
// ============================================================================

interface bsk_query_if
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP = 8,
  parameter int unsigned H     = H_MAX,
  parameter int unsigned KBITS = KEY_BITS
) ();

  logic                                         valid;
  logic                                         h128;
  logic signed [GROUP-1:0][H-1:0][Q_W-1:0]      q;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] ub_margin;
  logic signed [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] lb_margin;
  logic [GROUP-1:0][CONTEXT_W-1:0]              visible_end;
  logic [CONTEXT_W-1:0]                         visible_max;

  modport loader(
    output valid, output h128, output q, output ub_margin, output lb_margin,
    output visible_end, output visible_max
  );

  modport user(
    input valid, input h128, input q, input ub_margin, input lb_margin,
    input visible_end, input visible_max
  );

  // Fetch scheduler's view, without the rows and margins
  modport sched(
    input valid, input h128, input visible_max
  );

endinterface
