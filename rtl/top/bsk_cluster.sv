// ============================================================================
// bsk_cluster.sv : per-cluster key scoring, softmax and value path
// ============================================================================

module bsk_cluster
  import bsk_pkg::*;
#(
  parameter int unsigned CLUSTER = 0,
  parameter int unsigned GROUP   = 8,
  parameter int unsigned H_MAX_P = H_MAX,
  parameter int unsigned KBITS   = KEY_BITS,
  parameter bit          JOB_REG = 1'b0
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
  // Job border
  // ==========================================================================

  // Each unit takes its own copy of the job link
  localparam int unsigned LANE_CORE  = 0;
  localparam int unsigned THRESHOLD  = 1;
  localparam int unsigned SCOREBOARD = 2;
  localparam int unsigned SOFTMAX    = 3;
  localparam int unsigned V_UNIT     = 4;
  localparam int unsigned UNITS      = 5;

  bsk_job_if unit_job [UNITS] ();

  if (JOB_REG) begin : g_job_reg

    // The large build registers the job link here, because its clusters sit
    // far from the dispatch. Every unit of the cluster then sees start and
    // stop a cycle after the fetch scheduler. This is safe because the
    // scheduler lets the query rows settle for three cycles after a start,
    // and the dispatch waits a cycle after a stop before it reads the
    // cluster's idle.
    job_t job_q;

    (* dont_touch = "true" *) logic [UNITS-1:0] start_q;
    (* dont_touch = "true" *) logic [UNITS-1:0] stop_q;

    always_ff @(posedge clk) begin
      job_q <= job.job;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_q <= '0;
        stop_q  <= '0;
      end else begin
        start_q <= {UNITS{job.start}};
        stop_q  <= {UNITS{job.stop}};
      end
    end

    for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
      assign unit_job[unit].start = start_q[unit];
      assign unit_job[unit].job   = job_q;
      assign unit_job[unit].stop  = stop_q[unit];
    end

  end else begin : g_job_direct

    for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
      assign unit_job[unit].start = job.start;
      assign unit_job[unit].job   = job.job;
      assign unit_job[unit].stop  = job.stop;
    end

  end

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
    .job              (unit_job[LANE_CORE]),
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
    .job      (unit_job[THRESHOLD]),
    .lb       (bounds),
    .tile_ctrl(tile_ctrl),
    .idle     (threshold_idle)
  );

  bsk_scoreboard #(
    .GROUP(GROUP)
  ) u_scoreboard (
    .clk      (clk),
    .rst_n    (rst_n),
    .job      (unit_job[SCOREBOARD]),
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
    .job             (unit_job[SOFTMAX]),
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
    .job        (unit_job[V_UNIT]),
    .weight     (weight),
    .vrun       (vrun),
    .acc        (acc),
    .value_stall(value_stall),
    .idle       (v_unit_idle)
  );

  assign idle = loader_idle && lanes_idle && threshold_idle && scoreboard_idle
      && softmax_idle && v_unit_idle;

endmodule
