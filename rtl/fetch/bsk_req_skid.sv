// ============================================================================
// bsk_req_skid.sv : registered ready for one read client
// ============================================================================

module bsk_req_skid
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       in_valid,
    output logic       in_ready,
    input  fetch_req_t in_req,

    output logic       out_valid,
    input  logic       out_ready,
    output fetch_req_t out_req
);

  // A request passes straight through while both entries are empty, so the
  // client sees no added latency and its ready depends on the count alone
  logic       [1:0] count;
  logic             head;
  fetch_req_t [1:0] entry;
  logic             push;
  logic             pop;

  assign in_ready  = rst_n && (count != 2'd2);
  assign out_valid = (count != 2'd0) || in_valid;
  assign out_req   = (count != 2'd0) ? entry[head] : in_req;
  assign pop       = out_valid && out_ready && (count != 2'd0);
  assign push      = in_valid && in_ready && ((count != 2'd0) || !out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      head  <= 1'b0;
    end else begin
      if (pop) begin
        head <= !head;
      end
      count <= count + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[head^count[0]] <= in_req;
    end
  end

endmodule
