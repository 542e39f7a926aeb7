// ============================================================================
// bsk_vu_mac_chk.sv : MAC pipeline flush assertions
// ============================================================================

module bsk_vu_mac_chk #(
    parameter int unsigned RS_LATENCY = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  m1_valid,
    input logic                  m2_valid,
    input logic [RS_LATENCY:0]   rs_valid
);

  // A reset or flush empties the multiply and rescale stages in one cycle, so
  // no product of a dropped job reaches the accumulators of the next one.
  property p_flush_empties_pipeline;
    @(posedge clk) (!rst_n || flush) |=> !m1_valid && (rs_valid == '0);
  endproperty
  a_flush_empties_pipeline: assert property (p_flush_empties_pipeline)
  else $error("MAC pipeline holds work after a flush");

  property p_flush_empties_accumulate;
    @(posedge clk) (!rst_n || flush) ##1 (!rst_n || flush) |=> !m2_valid;
  endproperty
  a_flush_empties_accumulate: assert property (p_flush_empties_accumulate)
  else $error("accumulate stage holds work after a flush");

endmodule

bind bsk_vu_mac bsk_vu_mac_chk #(
    .RS_LATENCY(RS_LATENCY)
) u_vu_mac_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .m1_valid(m1_valid),
    .m2_valid(m2_valid),
    .rs_valid(rs_valid)
);
