// ============================================================================
// bsk_lane_core.sv : query loader and lane array as one unit
// ============================================================================

module bsk_lane_core
  import bsk_pkg::CONTEXT_W;
  import bsk_pkg::KEY_BITS;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned H_MAX = 128,
    parameter int unsigned KBITS = KEY_BITS,
    parameter int unsigned RUN_W = 7
) (
    input  logic                          clk,
    input  logic                          rst_n,
           bsk_job_if.unit                job,
           bsk_rd_if.client               query_rd,
           bsk_key_beat_if.lanes          key_beat,
           bsk_sb_port_if.lanes           sb,
           bsk_lb_if.lanes                lb,
           bsk_beat_result_if.lanes       beat_result,
    output logic                          query_valid,
    output logic                          query_h128,
    output logic          [CONTEXT_W-1:0] query_visible_max,
    output logic                          loader_idle,
    output logic                          lanes_idle
);

  // The query rows and margins stay inside, because they load every lane
  bsk_query_if #(
      .GROUP(GROUP),
      .H    (H_MAX),
      .KBITS(KBITS)
  ) query ();

  bsk_query_loader #(
      .GROUP(GROUP),
      .H_MAX(H_MAX),
      .KBITS(KBITS)
  ) u_query_loader (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job),
      .query_rd(query_rd),
      .query   (query),
      .idle    (loader_idle)
  );

  bsk_lane_array #(
      .GROUP(GROUP),
      .H_MAX(H_MAX),
      .KBITS(KBITS),
      .RUN_W(RUN_W)
  ) u_lane_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job),
      .query      (query),
      .key_beat   (key_beat),
      .sb         (sb),
      .lb         (lb),
      .beat_result(beat_result),
      .idle       (lanes_idle)
  );

  // Fields the fetch scheduler reads
  assign query_valid       = query.valid;
  assign query_h128        = query.h128;
  assign query_visible_max = query.visible_max;

endmodule
