// ============================================================================
// bsk_fetch_pkg.sv : fetch scheduler internal request and burst records
// ============================================================================

package bsk_fetch_pkg;

  import bsk_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RUN_W = 7;
  localparam int unsigned RUNS = 1 << RUN_W;
  localparam int unsigned SECTOR_ID_W = OPEN_TILE_W + 2 + 4;
  localparam int unsigned TILE_SECTORS = PAGES_PER_TILE * SECTORS_PER_PLANE_MAX;
  localparam int unsigned SLOT_WORD_W = SLOTS_PER_BEAT_MAX * SB_SLOT_W;
  localparam int unsigned PAGE_OFFSET_W = 15;
  localparam int unsigned REQ_BEATS_W = 9;
  localparam int unsigned BURST_BEATS_W = 5;
  localparam int unsigned RD_TAG_W = 16;
  localparam int unsigned STAGE_W = 5;
  localparam int unsigned XLATE_TAG_W = 8;
  localparam int unsigned ID_COUNT_W = 7;

  // Burst records per port. A read takes one of the RD_IDS read credits
  // until its last beat arrives and keeps its record until that beat leaves
  // the reorder buffer, so records outnumber credits.
  localparam int unsigned RD_RECORDS = 2 * RD_IDS;
  localparam int unsigned RD_RECORD_W = $clog2(RD_RECORDS);

  // Reorder beats of port 0's first stream kept for block-table fills, one
  // for each fill the translator can have in flight
  localparam int unsigned FILL_BEATS = 4;

  // Planes a key request may run ahead of its sector's last scored plane,
  // by the plane requested. Chosen with the schedule model so that
  // discarded beats stay under 5% of the job's key beats. Lookahead for
  // planes below DENSE_PLANES + 1 goes ahead of ready runs.
  localparam int unsigned LOOKAHEAD_W = 4;
  localparam int unsigned DENSE_PLANES = 2;
  localparam logic [15:0][LOOKAHEAD_W-1:0] LOOKAHEAD_DEPTH = {
    4'd0,
    4'd0,
    4'd0,
    4'd0,  // planes 15 to 12, not used
    4'd2,
    4'd2,
    4'd2,
    4'd2,  // planes 11 to 8
    4'd1,
    4'd1,
    4'd1,
    4'd0,  // planes 7 to 4
    4'd0,
    4'd2,
    4'd1,
    4'd0  // planes 3 to 0
  };

  // Depth of a run whose sectors were all sure at their last scored plane
  localparam logic [LOOKAHEAD_W-1:0] SURE_DEPTH = 4'd11;

  // Sure lookahead goes ahead of ready runs while fewer reads than this are
  // at the memory
  localparam int unsigned SURE_FIRST_IDS = 16;

  // Discard budget of the lookahead past the dense planes: DISCARD_SHARE / 64
  // of the scored key beats, after the first DISCARD_START discarded beats
  localparam int unsigned DISCARD_SHARE = 4;
  localparam int unsigned DISCARD_START = 32;

  // ==========================================================================
  // Read clients
  // ==========================================================================

  typedef enum logic [2:0] {
    CL_DESC  = 3'd0,
    CL_FILL  = 3'd1,
    CL_QUERY = 3'd2,
    CL_KEY   = 3'd3,
    CL_VALUE = 3'd4
  } client_e;

  // A client request, and after splitting one AXI burst. For key and value
  // traffic addr holds the byte offset within the physical page until the
  // translation adds the page base.
  typedef struct packed {
    client_e                kind;
    logic [CLUSTER_W-1:0]   cluster;
    logic [ADDR_W-1:0]      addr;
    logic [REQ_BEATS_W-1:0] beats;
    logic [RD_TAG_W-1:0]    tag;
    logic                   last;
    logic [LPAGE_W-1:0]     lpage;
    logic [RUN_W-1:0]       run;
    logic [OPEN_TILE_W-1:0] tile;
    logic [3:0]             sector;
    logic [PLANE_W-1:0]     plane;
    logic [STAGE_W-1:0]     stage;
    logic                   lookahead;
    logic                   h128;
  } fetch_req_t;

  // Translation result carried with a burst
  typedef struct packed {
    logic             translated;
    logic             epoch;
    logic [PPN_W-1:0] ppn;
  } burst_xlate_t;

  // Burst record kept by read ID in the reorder buffer RAM. Kind and cluster
  // are held in flip-flops, so the word fits two 64-bit macro columns.
  typedef struct packed {
    logic [ADDR_W-1:0]              addr;
    logic [BURST_BEATS_W-1:0]       beats;
    logic [RD_TAG_W-1:0]            tag;
    logic                           last;
    logic [LPAGE_W-1:0]             lpage;
    logic [RUN_W-1:0]               run;
    logic [OPEN_TILE_W-1:0]         tile;
    logic [3:0]                     sector;
    logic [PLANE_W-1:0]             plane;
    logic [STAGE_W-1:0]             stage;
    logic                           lookahead;
    logic                           h128;
    logic                           translated;
    logic                           epoch;
  } burst_record_t;

  // Key run waiting for issue: sectors first .. first + count - 1 of one page
  typedef struct packed {
    logic [OPEN_TILE_W-1:0] tile;
    logic [1:0]             page;
    logic [3:0]             first;
    logic [4:0]             count;
    logic [PLANE_W-1:0]     plane;
  } ready_run_t;

  // Beat leaving the reorder buffer towards its client
  typedef struct packed {
    client_e                kind;
    logic [CLUSTER_W-1:0]   cluster;
    logic [RD_TAG_W-1:0]    tag;
    logic                   last;
    logic                   burst_end;
    logic                   err;
    logic                   fault;
    logic [ADDR_W-1:0]      addr;
    logic [LPAGE_W-1:0]     lpage;
    logic [PLANE_W-1:0]     plane;
    logic [OPEN_TILE_W-1:0] tile;
    logic [TOKEN_W-1:0]     token_base;
    logic [2:0]             slot_count;
    logic [RUN_W-1:0]       run;
    logic [3:0]             run_sector;
    logic                   lookahead;
    logic [STAGE_W-1:0]     stage;
  } beat_meta_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [4:0] burst_cap_beats(input logic [4:0] cap);
    if (cap == 5'd0) begin
      return 5'd1;
    end
    if (cap > 5'd16) begin
      return 5'd16;
    end
    return cap;
  endfunction

  function automatic logic [ID_COUNT_W-1:0] id_limit(input logic [6:0] limit);
    if (limit == 7'd0) begin
      return ID_COUNT_W'(1);
    end
    if (limit > 7'(RD_IDS)) begin
      return ID_COUNT_W'(RD_IDS);
    end
    return limit;
  endfunction

  // Scoreboard slots holding one key sector
  function automatic logic [2:0] slots_per_sector(input logic h128, input int unsigned group);
    logic [3:0] tokens;
    tokens = h128 ? 4'd4 : 4'd8;
    return (group == 16) ? 3'(tokens >> 1) : 3'(tokens >> 2);
  endfunction

endpackage
