// ============================================================================
// bsk_fault_merge_chk.sv : fault merge handshake and record assertions
// ============================================================================

module bsk_fault_merge_chk
  import bsk_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic       [SOURCES-1:0] in_valid,
    input logic       [SOURCES-1:0] in_ready,
    input fault_rec_t [SOURCES-1:0] in_rec,
    input logic                     out_valid,
    input logic                     out_ready,
    input fault_rec_t               out_rec
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [SOURCES-1:0] taken;

  assign taken = in_valid & in_ready;

  // Sources hold their records until taken
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    in_hold :
    assume property (in_valid[s] && !in_ready[s] |=> in_valid[s] && $stable(in_rec[s]));

    // A record taken from a source leaves on the output in the same cycle
    in_to_out :
    assert property (taken[s] |-> out_valid && out_ready && out_rec == in_rec[s])
    else $error("fault record of source %0d not passed on", s);
  end

  // Every record on the output is taken from exactly one source
  one_taken :
  assert property ($onehot0(taken))
  else $error("fault records taken from two sources at once");
  out_from_in :
  assert property (out_valid && out_ready |-> taken != '0)
  else $error("fault record passed on without a source");

  out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_rec))
  else $error("fault record dropped or changed before ready");

endmodule

bind bsk_fault_merge bsk_fault_merge_chk #(
    .SOURCES(SOURCES)
) u_fault_merge_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (request),
    .in_ready (accept),
    .in_rec   (record),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_rec  (out.rec)
);
