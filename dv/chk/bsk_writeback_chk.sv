// ============================================================================
// bsk_writeback_chk.sv : writeback AXI, credit and write ID assertions
// ============================================================================

module bsk_writeback_chk
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS    = 1,
    parameter int unsigned FIFO_BEATS  = 64,
    parameter int unsigned COUNT_W     = 7,
    parameter int unsigned OUT_COUNT_W = 5
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic       [            CLUSTERS-1:0]                  acc_valid,
    input logic       [            CLUSTERS-1:0]                  acc_ready,
    input logic       [            CLUSTERS-1:0]                  start,
    input logic       [            CLUSTERS-1:0]                  stop,
    input logic                                                   entered,
    input logic       [           CLUSTER_W-1:0]                  entered_cluster,
    input logic                                                   awvalid,
    input logic                                                   awready,
    input logic       [WR_ID_W+ADDR_W+LEN_W-1:0]                  aw_payload,
    input logic                                                   wvalid,
    input logic                                                   wready,
    input logic       [         DATA_W+STRB_W:0]                  w_payload,
    input logic                                                   bvalid,
    input logic                                                   bready,
    input logic       [             WR_ID_W-1:0]                  bid,
    input logic                                                   rec_valid,
    input logic                                                   rec_ready,
    input logic       [              ADDR_W-1:0]                  rec_addr,
    input logic                                                   done_valid,
    input logic                                                   done_ready,
    input logic       [           CLUSTER_W+1:0]                  done_payload,
    input logic                                                   fault_valid,
    input logic                                                   fault_ready,
    input fault_rec_t                                             fault_rec,
    input logic       [             COUNT_W-1:0]                  credits,
    input logic       [             COUNT_W-1:0]                  fifo_total,
    input logic       [                     1:0]                  job_count,
    input logic       [              WR_IDS-1:0]                  id_busy,
    input logic                                                   grant,
    input logic       [             WR_ID_W-1:0]                  free_id,
    input logic       [            CLUSTERS-1:0][OUT_COUNT_W-1:0] outstanding,
    input logic       [            CLUSTERS-1:0]                  idle,
    input logic       [                     1:0]                  slice_count,
    input logic       [               WR_ID_W:0]                  fault_count,
    input logic                                                   fault_load,
    input logic       [             WR_ID_W-1:0]                  fault_id
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Inputs are held until taken
  rec_hold :
  assume property (rec_valid && !rec_ready |=> rec_valid && $stable(rec_addr));
  rec_aligned :
  assume property (rec_valid |-> rec_addr[4:0] == '0);

  // Write master holds its channels until taken
  aw_hold :
  assert property (awvalid && !awready |=> awvalid && $stable(aw_payload));
  w_hold :
  assert property (wvalid && !wready |=> wvalid && $stable(w_payload));
  done_hold :
  assert property (done_valid && !done_ready |=> done_valid && $stable(done_payload));
  fault_hold :
  assert property (fault_valid && !fault_ready |=> fault_valid && $stable(fault_rec));

  // At most one cluster is taken from at a time
  one_source :
  assert property ($onehot0(acc_valid & acc_ready));

  // A stopped job never enters, because the dispatch has already decided
  // that it did not. Its cluster gets no ready until the next start.
  logic [CLUSTERS-1:0] stop_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_seen <= '0;
    end else begin
      stop_seen <= (stop_seen | stop) & ~start;
    end
  end

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_stop
    stopped_no_entry :
    assert property (entered && 32'(entered_cluster) == c |-> !stop[c] && !stop_seen[c]);
    stopped_no_ready :
    assert property (stop_seen[c] |-> !acc_ready[c]);
  end

  // Beat buffer credits
  credit_bound :
  assert property (32'(credits) + 32'(fifo_total) <= FIFO_BEATS);

  // Write IDs: granted only when free, answered only when busy
  id_free :
  assert property (grant |-> !id_busy[free_id]);
  id_answer :
  assert property (bvalid && bready |-> id_busy[bid]);

  // Responses are always taken, and a failed record keeps its ID until its
  // fault record is built
  always_ready :
  assert property (rst_n |-> bready);
  fault_queue_bound :
  assert property (32'(fault_count) <= WR_IDS);
  fault_id_held :
  assert property (fault_load |-> id_busy[fault_id]);

  // Data channel slice
  slice_bound :
  assert property (slice_count <= 2'd2);

  // A cluster with writes outstanding is not idle
  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    outstanding_bound :
    assert property (32'(outstanding[c]) <= WR_IDS);
    busy_not_idle :
    assert property (outstanding[c] != '0 |-> !idle[c]);
  end

  // No transfer while in reset
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n |->
      !awvalid && !wvalid && !bready && !rec_ready && !done_valid && !fault_valid &&
      (acc_ready == '0));

endmodule

bind bsk_writeback bsk_writeback_chk #(
    .CLUSTERS   (CLUSTERS),
    .FIFO_BEATS (FIFO_BEATS),
    .COUNT_W    (FIFO_COUNT_W),
    .OUT_COUNT_W($clog2(WR_IDS + 1))
) u_writeback_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .acc_valid      (acc_valid[CLUSTERS-1:0]),
    .acc_ready      (acc_ready),
    .start          (job_start),
    .stop           (job_stop),
    .entered        (wb_done.entered),
    .entered_cluster(wb_done.entered_cluster),
    .awvalid        (m_axi_awvalid),
    .awready        (m_axi_awready),
    .aw_payload     ({m_axi_awid, m_axi_awaddr, m_axi_awlen}),
    .wvalid         (m_axi_wvalid),
    .wready         (m_axi_wready),
    .w_payload      ({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
    .bvalid         (m_axi_bvalid),
    .bready         (m_axi_bready),
    .bid            (m_axi_bid),
    .rec_valid      (rec.req_valid),
    .rec_ready      (rec.req_ready),
    .rec_addr       (rec.req_addr),
    .done_valid     (wb_done.valid),
    .done_ready     (wb_done.ready),
    .done_payload   ({wb_done.cluster, wb_done.write_error, 1'b0}),
    .fault_valid    (fault.valid),
    .fault_ready    (fault.ready),
    .fault_rec      (fault.rec),
    .credits        (credits),
    .fifo_total     (fifo_total),
    .job_count      (job_count),
    .id_busy        (u_response.id_busy),
    .grant          (|grant),
    .free_id        (free_id),
    .outstanding    (u_response.outstanding),
    .idle           (idle),
    .slice_count    (u_w_slice.count),
    .fault_count    (u_response.fault_count),
    .fault_load     (u_response.fault_load),
    .fault_id       (u_response.fault_id)
);
