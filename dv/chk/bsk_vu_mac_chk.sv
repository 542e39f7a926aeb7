// ============================================================================
// bsk_vu_mac_chk.sv : MAC pipeline flush and chunk path assertions
// ============================================================================

module bsk_vu_mac_chk #(
    parameter int unsigned RS_LATENCY = 6,
    parameter int unsigned BANKS      = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                m1_valid,
    input logic                m2_valid,
    input logic [RS_LATENCY:0] rs_valid,
    input logic [   BANKS-1:0] mac_read,
    input logic                chunk_read,
    input logic                rs_active,
    input logic                drain_active,
    input logic                pin_valid,
    input logic                held_valid,
    input logic                move,
    input logic [         1:0] in_flight
);

  // A reset or flush empties the multiply and rescale stages in one cycle, so
  // no product of a dropped job reaches the accumulators of the next one.
  property p_flush_empties_pipeline;
    @(posedge clk) (!rst_n || flush) |=> !m1_valid && (rs_valid == '0);
  endproperty
  a_flush_empties_pipeline :
  assert property (p_flush_empties_pipeline)
  else $error("MAC pipeline holds work after a flush");

  property p_flush_empties_accumulate;
    @(posedge clk) (!rst_n || flush) ##1 (!rst_n || flush) |=> !m2_valid;
  endproperty
  a_flush_empties_accumulate :
  assert property (p_flush_empties_accumulate)
  else $error("accumulate stage holds work after a flush");

  // The chunk reads share the bank read ports with the MACs
  a_chunk_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(chunk_read && (mac_read != '0)))
  else $error("chunk read in the same cycle as a MAC read");

  a_rescale_drain_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(rs_active && drain_active))
  else $error("rescale and drain active together");

  // A chunk waiting in the bank's read register leaves before the next read
  // lands there
  a_held_chunk_kept :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pin_valid |-> !held_valid || move)
  else $error("chunk in the read register overwritten");

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_flight <= 2'd2)
  else $error("more than two chunks in flight to writeback");

endmodule

bind bsk_vu_mac bsk_vu_mac_chk #(
    .RS_LATENCY(RS_LATENCY),
    .BANKS     (BANKS)
) u_vu_mac_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .m1_valid    (m1_valid),
    .m2_valid    (m2_valid),
    .rs_valid    (rs_valid),
    .mac_read    (mac_read),
    .chunk_read  (chunk_read),
    .rs_active   (rs_active),
    .drain_active(drain_active),
    .pin_valid   (pin_valid),
    .held_valid  (held_valid),
    .move        (move),
    .in_flight   (in_flight)
);
