// ============================================================================
// bsk_v_unit.sv : value fetch, MAC array and rescaled accumulators
// ============================================================================

module bsk_v_unit
  import bsk_pkg::*;
  import bsk_vu_pkg::*;
#(
    parameter int unsigned GROUP   = 8,
    // verilator lint_off VARHIDDEN
    // The head size keeps the package constant's name, and that constant is
    // its default.
    parameter int unsigned H_MAX   = bsk_pkg::H_MAX,
    // verilator lint_on VARHIDDEN
    // verilator lint_off UNUSEDPARAM
    // The cluster index is kept for the top level's naming and the checker.
    parameter int unsigned CLUSTER = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic            clk,
    input  logic            rst_n,
           bsk_job_if.unit  job,
           bsk_weight_if.vu weight,
           bsk_vrun_if.vu   vrun,
           bsk_acc_if.vu    acc,
    output logic            value_stall,
    output logic            idle
);

  localparam int unsigned SLOTS_PER_TILE = TILE_TOKENS * GROUP / LANES;
  // Two tiles of slot records and their tile marks, in whole RAM rows
  localparam int unsigned RAM_ROW = 128;
  localparam int unsigned WBUF_DEPTH = (2 * SLOTS_PER_TILE + 4 + RAM_ROW - 1) / RAM_ROW * RAM_ROW;
  localparam int unsigned QUERY_W = $clog2(GROUP);
  localparam int unsigned PICKS = 2 * HALF_SLICES;

  // ==========================================================================
  // Job control
  // ==========================================================================

  logic       active;
  logic       flush;
  logic       head128;
  logic [4:0] group_size;
  logic       drain_done;
  logic [3:0] last_query;

  assign flush = job.start || job.stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      head128    <= 1'b1;
      group_size <= 5'd1;
    end else begin
      if (job.start) begin
        active     <= 1'b1;
        head128    <= job.job.desc.head_dim == 8'd128;
        group_size <= 5'(job.job.desc.group_size);
      end else if (job.stop || drain_done) begin
        active <= 1'b0;
      end
    end
  end

  assign idle       = !active;
  assign last_query = 4'(group_size - 5'd1);

  // ==========================================================================
  // Intake and weight buffer
  // ==========================================================================

  logic                     wbuf_push;
  vu_record_t               wbuf_data;
  logic                     wbuf_space;
  logic                     head_valid;
  vu_record_t               head;
  logic                     head_pop;
  logic                     stage_release;
  logic                     wait_valid;
  logic       [STAGE_W-1:0] wait_stage;

  bsk_vu_intake #(
      .GROUP(GROUP)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .active          (active),
      .head128         (head128),
      .weight          (weight),
      .wbuf_push       (wbuf_push),
      .wbuf_data       (wbuf_data),
      .wbuf_space      (wbuf_space),
      .stage_release   (stage_release),
      .wait_valid      (wait_valid),
      .wait_stage      (wait_stage),
      .req_valid       (vrun.req_valid),
      .req_ready       (vrun.req_ready),
      .req_lpage       (vrun.req_lpage),
      .req_first_sector(vrun.req_first_sector),
      .req_sectors     (vrun.req_sectors),
      .req_stage       (vrun.req_stage)
  );

  bsk_vu_wbuf #(
      .WIDTH($bits(vu_record_t)),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (wbuf_push),
      .push_data (wbuf_data),
      .space     (wbuf_space),
      .head_valid(head_valid),
      .head_data (head),
      .pop       (head_pop)
  );

  // ==========================================================================
  // Value staging
  // ==========================================================================

  logic                                       buf_valid;
  logic [STAGE_W-1:0]                         buf_stage;
  logic                                       buf_index;
  logic                                       buf_pop;
  logic [        1:0][PLANES-1:0][DATA_W-1:0] sectors;

  // Beats that reach a stopped job are dropped, since the scheduler lets
  // issued reads return after a stop.
  bsk_vu_stage u_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .active       (active && !vrun.beat_err),
      .beat_valid   (vrun.beat_valid),
      .beat_data    (vrun.beat_data),
      .beat_stage   (vrun.beat_stage),
      .beat_plane   (vrun.beat_plane),
      .stage_release(stage_release),
      .buf_valid    (buf_valid),
      .buf_stage    (buf_stage),
      .buf_index    (buf_index),
      .buf_pop      (buf_pop),
      .sectors      (sectors)
  );

  // ==========================================================================
  // Issue and MAC array
  // ==========================================================================

  logic                              mac_busy;
  logic                              rescale_busy;
  logic                              rescale_start;
  logic [   GROUP-1:0][W_MANT_W-1:0] rescale_mant;
  logic [   GROUP-1:0][ W_EXP_W-1:0] rescale_exp;
  logic [   GROUP-1:0]               rescale_apply;
  logic                              drain_start;
  logic                              pair_valid;
  logic [  PLANES-1:0][   PICKS-1:0] pair_pick_low;
  logic [  PLANES-1:0][   PICKS-1:0] pair_pick_high;
  logic                              pair_use_low;
  logic                              pair_use_high;
  logic [ QUERY_W-1:0]               pair_query_low;
  logic [ QUERY_W-1:0]               pair_query_high;
  logic [W_MANT_W-1:0]               pair_mant_low;
  logic [W_MANT_W-1:0]               pair_mant_high;
  logic [ W_EXP_W-1:0]               pair_exp_low;
  logic [ W_EXP_W-1:0]               pair_exp_high;

  bsk_vu_issue #(
      .GROUP(GROUP)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .head128        (head128),
      .head_valid     (head_valid),
      .head           (head),
      .head_pop       (head_pop),
      .buf_valid      (buf_valid),
      .buf_stage      (buf_stage),
      .buf_index      (buf_index),
      .buf_pop        (buf_pop),
      .mac_busy       (mac_busy),
      .rescale_busy   (rescale_busy),
      .rescale_start  (rescale_start),
      .rescale_mant   (rescale_mant),
      .rescale_exp    (rescale_exp),
      .rescale_apply  (rescale_apply),
      .drain_start    (drain_start),
      .drain_done     (drain_done),
      .pair_valid     (pair_valid),
      .pair_pick_low  (pair_pick_low),
      .pair_pick_high (pair_pick_high),
      .pair_use_low   (pair_use_low),
      .pair_use_high  (pair_use_high),
      .pair_query_low (pair_query_low),
      .pair_query_high(pair_query_high),
      .pair_mant_low  (pair_mant_low),
      .pair_mant_high (pair_mant_high),
      .pair_exp_low   (pair_exp_low),
      .pair_exp_high  (pair_exp_high),
      .wait_valid     (wait_valid),
      .wait_stage     (wait_stage),
      .value_stall    (value_stall)
  );

  logic acc_valid;

  bsk_vu_mac #(
      .GROUP(GROUP),
      .MACS (H_MAX)
  ) u_mac (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .clear          (job.start),
      .head128        (head128),
      .last_query     (last_query),
      .sectors        (sectors),
      .pair_valid     (pair_valid),
      .pair_pick_low  (pair_pick_low),
      .pair_pick_high (pair_pick_high),
      .pair_use_low   (pair_use_low),
      .pair_use_high  (pair_use_high),
      .pair_query_low (pair_query_low),
      .pair_query_high(pair_query_high),
      .pair_mant_low  (pair_mant_low),
      .pair_mant_high (pair_mant_high),
      .pair_exp_low   (pair_exp_low),
      .pair_exp_high  (pair_exp_high),
      .mac_busy       (mac_busy),
      .rescale_start  (rescale_start),
      .rescale_mant   (rescale_mant),
      .rescale_exp    (rescale_exp),
      .rescale_apply  (rescale_apply),
      .rescale_busy   (rescale_busy),
      .drain_start    (drain_start),
      .drain_done     (drain_done),
      .acc_valid      (acc_valid),
      .acc_ready      (acc.ready),
      .acc_query      (acc.query),
      .acc_chunk      (acc.chunk),
      .acc_data       (acc.acc),
      .acc_den        (acc.den),
      .acc_last       (acc.last)
  );

  assign acc.valid = rst_n && acc_valid;

endmodule
