// ============================================================================
// bsk_bt_xlate_chk.sv : translator handshake, fill and epoch assertions
// ============================================================================

module bsk_bt_xlate_chk
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1,
    parameter int unsigned CIDX_W   = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [CLUSTERS-1:0]       idle,
    input logic [         1:0][15:0] epoch_count,
    input logic                      epoch,
    input logic                      fill_req_valid,
    input logic [        57:0]       fill_req_line,
    input logic                      fill_sent,
    input logic                      fill_issue,
    input logic [         2:0]       fill_count,
    input logic                      ret_valid,
    input logic                      install,
    input logic                      ret_current,
    input logic                      fault_take,
    input logic [  CIDX_W-1:0]       fault_pick,
    input logic [CLUSTERS-1:0]       quiet,
    input logic [CLUSTERS-1:0]       job_start
);

  localparam int unsigned FILLS = 4;
  localparam int unsigned COUNT_LIMIT = 16'h4000;

  logic                 rst_q;
  logic                 checking;
  logic [CLUSTER_W-1:0] g_fault_pick;

  assign g_fault_pick = CLUSTER_W'(fault_pick);

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  assign checking = rst_n && rst_q;

  // ==========================================================================
  // Fills
  // ==========================================================================

  a_fill_req_stable :
  assert property (@(posedge clk) disable iff (!checking)
    fill_req_valid && !fill_sent |=> fill_req_valid && $stable(
      fill_req_line
  ));

  a_fill_issue_free :
  assert property (@(posedge clk) disable iff (!checking) fill_issue |-> !fill_req_valid);

  a_fill_count :
  assert property (@(posedge clk) disable iff (!checking) fill_count <= 3'(FILLS));

  a_fill_return_known :
  assert property (@(posedge clk) disable iff (!checking) ret_valid |-> fill_count != '0);

  a_install_current :
  assert property (@(posedge clk) disable iff (!checking) install |-> ret_valid && ret_current);

  // ==========================================================================
  // Epoch counts never wrap
  // ==========================================================================

  a_epoch_count_0 :
  assert property (@(posedge clk) disable iff (!checking) epoch_count[0] < 16'(COUNT_LIMIT));

  a_epoch_count_1 :
  assert property (@(posedge clk) disable iff (!checking) epoch_count[1] < 16'(COUNT_LIMIT));

  // ==========================================================================
  // Lookup pipelines
  // ==========================================================================

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port_chk

    a_rsp_stable :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].r_valid && !g_port[p].rsp_accept |=> g_port[p].r_valid);

    // A lookup counts in one epoch exactly while it waits in the cache stage
    a_counted_epoch :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].s2_resolve |-> (g_port[p].s2_epoch == epoch));

    a_counted_nonzero :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].s2_valid |-> epoch_count[g_port[p].s2_epoch] != '0);

    a_stage_order :
    assert property (@(posedge clk) disable iff (!checking)
      g_port[p].s1_advance |-> !g_port[p].s2_valid || g_port[p].s2_advance);

    for (genvar c = 0; c < CLUSTERS; c++) begin : g_idle_chk
      a_idle_empty :
      assert property (@(posedge clk) disable iff (!checking)
        idle[c] |-> !(g_port[p].s2_valid && (g_port[p].s2_cluster == CLUSTER_W'(c))));
    end
  end

  // ==========================================================================
  // One fault record per job
  // ==========================================================================

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster_chk
    logic reported;

    always_ff @(posedge clk) begin
      if (!rst_n || job_start[c]) begin
        reported <= 1'b0;
      end else if (fault_take && (g_fault_pick == CLUSTER_W'(c))) begin
        reported <= 1'b1;
      end
    end

    a_one_fault :
    assert property (@(posedge clk) disable iff (!checking)
      fault_take && (g_fault_pick == CLUSTER_W'(c)) |-> !reported && quiet[c]);
  end

endmodule

bind bsk_bt_xlate bsk_bt_xlate_chk #(
    .CLUSTERS(CLUSTERS),
    .RD_PORTS(RD_PORTS)
) u_bt_xlate_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .idle          (idle),
    .epoch_count   (epoch_count),
    .epoch         (epoch),
    .fill_req_valid(fill_req_valid),
    .fill_req_line (fill_req_line),
    .fill_sent     (fill_sent),
    .fill_issue    (fill_issue),
    .fill_count    (fill_count),
    .ret_valid     (ret_valid),
    .install       (install),
    .ret_current   (ret_current),
    .fault_take    (fault_take),
    .fault_pick    (fault_pick),
    .quiet         (quiet),
    .job_start     (job_start)
);
