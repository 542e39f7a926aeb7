// ============================================================================
// bsk_burst_split.sv : split read requests at 4 KiB and 16 beats
// ============================================================================

module bsk_burst_split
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

  logic                         busy;
  fetch_req_t                   work;
  logic       [REQ_BEATS_W-1:0] to_boundary;
  logic       [REQ_BEATS_W-1:0] length;
  logic                         final_burst;
  logic                         emit;
  logic       [      PLANE_W:0] plane_sum;
  logic       [    PLANE_W-1:0] next_plane;
  logic       [    STAGE_W-1:0] next_stage;
  logic       [            1:0] stage_step;
  logic       [      STAGE_W:0] stage_sum;

  // Beats left before the next 4 KiB boundary
  assign to_boundary = REQ_BEATS_W'(7'd64 - 7'(work.addr[11:6]));

  always_comb begin
    length = work.beats;
    if (length > REQ_BEATS_W'(MAX_BURST_BEATS)) begin
      length = REQ_BEATS_W'(MAX_BURST_BEATS);
    end
    if (length > to_boundary) begin
      length = to_boundary;
    end
  end

  assign final_burst = (length == work.beats);
  assign emit        = busy && (!out_valid || out_ready);
  assign in_ready    = !busy || (emit && final_burst);

  // Value planes wrap into the next staging sector every 12 beats
  always_comb begin
    plane_sum  = (PLANE_W + 1)'(work.plane) + (PLANE_W + 1)'(length);
    stage_step = 2'd0;
    next_plane = PLANE_W'(plane_sum);
    if (plane_sum >= (PLANE_W + 1)'(2 * PLANES)) begin
      stage_step = 2'd2;
      next_plane = PLANE_W'(plane_sum - (PLANE_W + 1)'(2 * PLANES));
    end else if (plane_sum >= (PLANE_W + 1)'(PLANES)) begin
      stage_step = 2'd1;
      next_plane = PLANE_W'(plane_sum - (PLANE_W + 1)'(PLANES));
    end
    stage_sum = (STAGE_W + 1)'(work.stage) + (STAGE_W + 1)'(stage_step);
    if (stage_sum >= (STAGE_W + 1)'(V_STAGE_SECTORS)) begin
      next_stage = STAGE_W'(stage_sum - (STAGE_W + 1)'(V_STAGE_SECTORS));
    end else begin
      next_stage = STAGE_W'(stage_sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      work      <= '0;
      out_valid <= 1'b0;
      out_req   <= '0;
    end else begin
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end
      if (emit) begin
        out_valid     <= 1'b1;
        out_req       <= work;
        out_req.beats <= length;
        out_req.last  <= work.last && final_burst;
        work.addr     <= work.addr + (ADDR_W'(length) << 6);
        work.beats    <= work.beats - length;
        if (work.kind == CL_VALUE) begin
          work.plane  <= next_plane;
          work.stage  <= next_stage;
          work.sector <= work.sector + 4'(stage_step);
        end
        if (final_burst) begin
          busy <= 1'b0;
        end
      end
      if (in_valid && in_ready) begin
        busy <= 1'b1;
        work <= in_req;
      end
    end
  end

endmodule
