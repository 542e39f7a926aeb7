// ============================================================================
// bsk_cluster.sv : per-cluster key scoring, softmax and value path
// ============================================================================

module bsk_cluster
  import bsk_pkg::*;
#(
  parameter int unsigned CLUSTER = 0,
  parameter int unsigned GROUP   = 8,
  parameter int unsigned H_MAX_P = H_MAX,
  parameter int unsigned KBITS   = KEY_BITS
) (
  input  logic                 clk,
  input  logic                 rst_n,

  // Job control and shared-unit links
  bsk_job_if.unit              job,
  bsk_rd_if.client             query_rd,
  bsk_query_if                 query,
  bsk_key_beat_if.lanes        key_beat,
  bsk_beat_result_if.lanes     beat_result,
  bsk_slot_if.sb               slot,
  bsk_retire_if.sb             retire,
  bsk_tile_ctrl_if             tile_ctrl,
  bsk_vrun_if.vu               vrun,
  bsk_acc_if.vu                acc,

  // Job counters and status
  output logic [31:0]          survivors,
  output logic [31:0]          weight_underflow,
  output logic                 value_stall,
  output logic                 idle
);

  // ==========================================================================
  // Internal links
  // ==========================================================================

  bsk_sb_port_if sb_port ();
  bsk_lb_if #(.GROUP(GROUP)) bounds ();
  bsk_surv_if #(.GROUP(GROUP)) surv ();
  bsk_weight_if #(.GROUP(GROUP)) weight ();

  logic loader_idle;
  logic lanes_idle;
  logic threshold_idle;
  logic scoreboard_idle;
  logic softmax_idle;
  logic v_unit_idle;

  // ==========================================================================
  // Key path
  // ==========================================================================

  bsk_lane_core #(
    .GROUP(GROUP),
    .H_MAX(H_MAX_P),
    .KBITS(KBITS)
  ) u_lane_core (
    .clk              (clk),
    .rst_n            (rst_n),
    .job              (job),
    .query_rd         (query_rd),
    .key_beat         (key_beat),
    .sb               (sb_port),
    .lb               (bounds),
    .beat_result      (beat_result),
    .query_valid      (query.valid),
    .query_h128       (query.h128),
    .query_visible_max(query.visible_max),
    .loader_idle      (loader_idle),
    .lanes_idle       (lanes_idle)
  );

  // The query rows stay inside the lane core. The fetch scheduler reads
  // only the fields above.
  for (genvar row = 0; row < GROUP; row++) begin : g_query_row
    assign query.q[row]           = '0;
    assign query.ub_margin[row]   = '0;
    assign query.lb_margin[row]   = '0;
    assign query.visible_end[row] = '0;
  end

  bsk_threshold #(
    .GROUP(GROUP)
  ) u_threshold (
    .clk      (clk),
    .rst_n    (rst_n),
    .job      (job),
    .lb       (bounds),
    .tile_ctrl(tile_ctrl),
    .idle     (threshold_idle)
  );

  bsk_scoreboard #(
    .GROUP(GROUP)
  ) u_scoreboard (
    .clk      (clk),
    .rst_n    (rst_n),
    .job      (job),
    .sb       (sb_port),
    .slot     (slot),
    .retire   (retire),
    .tile_ctrl(tile_ctrl),
    .surv     (surv),
    .survivors(survivors),
    .idle     (scoreboard_idle)
  );

  // ==========================================================================
  // Value path
  // ==========================================================================

  bsk_softmax #(
    .GROUP(GROUP)
  ) u_softmax (
    .clk             (clk),
    .rst_n           (rst_n),
    .job             (job),
    .surv            (surv),
    .weight          (weight),
    .weight_underflow(weight_underflow),
    .idle            (softmax_idle)
  );

  bsk_v_unit #(
    .GROUP  (GROUP),
    .H_MAX  (H_MAX_P),
    .CLUSTER(CLUSTER)
  ) u_v_unit (
    .clk        (clk),
    .rst_n      (rst_n),
    .job        (job),
    .weight     (weight),
    .vrun       (vrun),
    .acc        (acc),
    .value_stall(value_stall),
    .idle       (v_unit_idle)
  );

  assign idle = loader_idle && lanes_idle && threshold_idle && scoreboard_idle
      && softmax_idle && v_unit_idle;

endmodule
