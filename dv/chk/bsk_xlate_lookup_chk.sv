// ============================================================================
// bsk_xlate_lookup_chk.sv : translator lookup pipeline assertions
// ============================================================================

module bsk_xlate_lookup_chk
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned JOB_PORT = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 epoch,
    input logic [CLUSTERS-1:0]  job_stop,
    input logic                 req_valid,
    input logic                 req_ready,
    input logic                 r_valid,
    input logic                 second_valid,
    input logic                 rsp_ready,
    input logic                 rsp_epoch,
    input logic                 s1_valid,
    input logic                 s1_advance,
    input logic                 s2_valid,
    input logic                 s2_epoch,
    input logic                 s2_resolve,
    input logic                 s2_advance,
    input logic                 s2_gone,
    input logic                 s2_wait,
    input logic                 s2_kept,
    input logic [CLUSTER_W-1:0] s2_cluster,
    input logic                 demand_want,
    input logic                 report_valid,
    input logic [CLUSTERS-1:0]  busy
);

  logic rst_q;
  logic checking;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  assign checking = rst_n && rst_q;

  // ==========================================================================
  // Handshakes and stage order
  // ==========================================================================

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!checking) r_valid && !rsp_ready |=> r_valid);

  // The second response register fills only behind the first
  a_second_behind :
  assert property (@(posedge clk) disable iff (!checking) second_valid |-> r_valid);

  a_second_full :
  assert property (@(posedge clk) disable iff (!checking) second_valid |-> !s2_advance);

  a_counted_epoch :
  assert property (@(posedge clk) disable iff (!checking) s2_resolve |-> (s2_epoch == epoch));

  a_stage_order :
  assert property (@(posedge clk) disable iff (!checking)
    s1_advance |-> !s2_valid || s2_advance);

  a_ready_free :
  assert property (@(posedge clk) disable iff (!checking)
    req_valid && req_ready |-> !s1_valid || s1_advance);

  // ==========================================================================
  // Removed lookups
  // ==========================================================================

  // A removed lookup neither fills nor reports, and leaves in the first
  // cycle with a free second response register. One that kept its fault
  // from before the stop still reports it. One held for a fill that reached
  // the port before the stop asks for no fill either.
  a_gone_no_fill :
  assert property (@(posedge clk) disable iff (!checking) s2_gone |-> !demand_want);

  a_wait_no_fill :
  assert property (@(posedge clk) disable iff (!checking) s2_wait |-> !demand_want);

  a_gone_no_report :
  assert property (@(posedge clk) disable iff (!checking) s2_gone && !s2_kept |-> !report_valid);

  a_gone_leaves :
  assert property (@(posedge clk) disable iff (!checking)
    s2_valid && s2_gone && (s2_epoch == epoch) && !second_valid |-> s2_advance);

  if (JOB_PORT == 0) begin : g_append_chk
    a_append_not_removed :
    assert property (@(posedge clk) disable iff (!checking) !s2_gone && !s2_wait);

    a_append_no_report :
    assert property (@(posedge clk) disable iff (!checking) !report_valid);

    a_append_not_busy :
    assert property (@(posedge clk) disable iff (!checking) busy == '0);
  end else begin : g_job_chk
    a_kept_reports :
    assert property (@(posedge clk) disable iff (!checking) s2_kept && s2_advance |-> report_valid);

    for (genvar c = 0; c < CLUSTERS; c++) begin : g_stop_chk
      a_stop_removes :
      assert property (@(posedge clk) disable iff (!checking)
        job_stop[c] && s2_valid && (s2_cluster == CLUSTER_W'(c)) |-> s2_gone || s2_wait);
    end
  end

endmodule

bind bsk_xlate_lookup bsk_xlate_lookup_chk #(
    .CLUSTERS(CLUSTERS),
    .JOB_PORT(JOB_PORT)
) u_lookup_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .epoch       (epoch),
    .job_stop    (job_stop),
    .req_valid   (port.req_valid),
    .req_ready   (port.req_ready),
    .r_valid     (r_valid),
    .second_valid     (second_valid),
    .rsp_ready   (port.rsp_ready),
    .rsp_epoch   (port.rsp_epoch),
    .s1_valid    (s1_valid),
    .s1_advance  (s1_advance),
    .s2_valid    (s2_valid),
    .s2_epoch    (s2_epoch),
    .s2_resolve  (s2_resolve),
    .s2_advance  (s2_advance),
    .s2_gone     (s2_gone),
    .s2_wait     (s2_wait),
    .s2_kept     (s2_kept),
    .s2_cluster  (s2_cluster),
    .demand_want (demand_want),
    .report_valid(report_valid),
    .busy        (busy)
);
