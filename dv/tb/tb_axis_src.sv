// ============================================================================
// tb_axis_src.sv : AXI4-Stream append packet source
// ============================================================================

module tb_axis_src #(
  parameter int unsigned DATA_W = 512
) (
  input  logic              clk,
  input  logic              rst_n,
  output logic              tvalid,
  input  logic              tready,
  output logic [DATA_W-1:0] tdata,
  output logic              tlast
);

  typedef struct {
    logic [DATA_W-1:0] data;
    logic              last;
  } beat_t;

  beat_t            beats[$];
  longint unsigned  rng;
  longint unsigned  sent;
  bit               keep;
  bit               launch;
  bit               paused;
  bit               in_reset;

  initial begin
    tvalid   = 1'b0;
    tdata    = '0;
    tlast    = 1'b0;
    rng      = 64'd1;
    sent     = 0;
    keep     = 0;
    launch   = 0;
    paused   = 0;
    in_reset = 0;
  end

  // With keep set, a reset leaves the queued beats in place. With launch set
  // at the last edge of a reset, the first beat is presented in the first
  // cycle after it, before the source sees rst_n high. A paused source
  // queues beats without presenting them. Only beats queued before the reset
  // are dropped, because a script that queues beats right after a reset runs
  // in the same time step as the last reset edge. After a one-cycle reset
  // that edge is also the first, so beats are queued only after a wait.
  function automatic void push(input logic [DATA_W-1:0] data, input logic last);
    beat_t beat;
    beat.data = data;
    beat.last = last;
    beats.push_back(beat);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!keep && !in_reset) beats.delete();
      in_reset = 1;
      tvalid <= launch && beats.size() != 0;
      if (launch && beats.size() != 0) begin
        tdata <= beats[0].data;
        tlast <= beats[0].last;
      end
      rng     = tb_pkg::rng_seed(64'd300);
    end else begin
      in_reset = 0;
      if (tvalid && tready) begin
        void'(beats.pop_front());
        sent++;
      end
      if (!(tvalid && !tready)) begin
        if (beats.size() != 0 && !paused && !tb_pkg::rng_percent(rng, tb_pkg::cfg_bp)) begin
          tvalid <= 1'b1;
          tdata  <= beats[0].data;
          tlast  <= beats[0].last;
        end else begin
          tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
