// ============================================================================
// bsk_sb_port_if.sv : lane pipeline access to the scoreboard RAM
// ============================================================================

interface bsk_sb_port_if
  import bsk_pkg::*;
#(
  parameter int unsigned NLANES = LANES
) ();

  // Read data returns SB_RD_LATENCY cycles after rd_valid. rd_request is
  // the lanes' registered request without the stall, for the address select.
  logic                                     rd_valid;
  logic                                     rd_request;
  logic [SB_SLOT_W-1:0]                     rd_slot;
  logic signed [NLANES-1:0][SCORE_W-1:0]    rd_scores;
  logic [NLANES-1:0]                        rd_live;

  // wr_slot_copy repeats wr_slot for each column group of the banks
  logic                                     wr_valid;
  logic [SB_SLOT_W-1:0]                     wr_slot;
  logic [SB_WRITE_COPIES-1:0][SB_SLOT_W-1:0] wr_slot_copy;
  logic signed [NLANES-1:0][SCORE_W-1:0]    wr_scores;
  logic [NLANES-1:0]                        wr_live;

  // Retirement takes a bank for one cycle. The stall register is repeated
  // for every SB_STALL_LANES lanes and once for the per-query registers, so
  // that no single net enables the whole lane datapath.
  logic                                     stall;
  logic [NLANES/SB_STALL_LANES-1:0]         stall_lanes;
  logic                                     stall_shared;

  modport lanes(
    output rd_valid, output rd_request, output rd_slot, input rd_scores, input rd_live,
    output wr_valid, output wr_slot, output wr_slot_copy, output wr_scores, output wr_live,
    input stall, input stall_lanes, input stall_shared
  );

  modport sb(
    input rd_valid, input rd_request, input rd_slot, output rd_scores, output rd_live,
    input wr_valid, input wr_slot, input wr_slot_copy, input wr_scores, input wr_live,
    output stall, output stall_lanes, output stall_shared
  );

endinterface
