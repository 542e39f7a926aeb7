// ============================================================================
// bsk_query_loader_chk.sv : query row read and load sequence assertions
// ============================================================================

module bsk_query_loader_chk
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       idle,
    input logic       job_start,
    input logic       job_stop,
    input logic [7:0] group_size,

    input logic              req_valid,
    input logic              req_ready,
    input logic [ADDR_W-1:0] req_addr,
    input logic [       8:0] req_beats,
    input logic              rsp_valid,
    input logic              rsp_last,

    input logic                                query_valid,
    input logic [    GROUP-1:0][CONTEXT_W-1:0] visible_end,
    input logic [CONTEXT_W-1:0]                visible_max,

    input logic waiting
);

  // Disable conditions are not sampled, so a one-cycle reset pulse is
  // stretched by a cycle here to cover attempts that straddle it.
  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_seen);

  // ==========================================================================
  // Row request
  // ==========================================================================

  a_req_hold :
  assert property (req_valid && !req_ready && !job_stop |=> req_valid);

  a_req_stable :
  assert property (req_valid && !req_ready && !job_stop |=> $stable(
      req_addr
  ) && $stable(
      req_beats
  ));

  a_req_aligned :
  assert property (req_valid |-> req_addr[5:0] == '0);

  a_req_length :
  assert property (req_valid |-> req_beats != '0 && req_beats <= 9'd256);

  // Response beats only arrive for an accepted request
  a_rsp_expected :
  assert property (rsp_valid |-> waiting);

  // One request, closed by its last beat
  logic [8:0] beats_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
    end else if (job_stop) begin
      beats_left <= '0;
    end else if (req_valid && req_ready) begin
      beats_left <= req_beats;
    end else if (rsp_valid) begin
      beats_left <= beats_left - 1'b1;
    end
  end

  a_rsp_counted :
  assert property (rsp_valid |-> beats_left != '0);

  a_rsp_last :
  assert property (rsp_valid |-> rsp_last == (beats_left == 9'd1));

  // ==========================================================================
  // Loaded rows
  // ==========================================================================

  a_valid_held :
  assert property (query_valid && !job_start && !job_stop |=> query_valid && $stable(
      visible_end
  ) && $stable(
      visible_max
  ));

  a_valid_idle :
  assert property (query_valid |-> idle);

  a_idle_after_stop :
  assert property (job_stop |=> !query_valid);

  for (genvar row = 0; row < GROUP; row++) begin : g_row
    a_dead_row :
    assert property (query_valid && 8'(row) >= group_size |-> visible_end[row] == '0);
    a_row_below_max :
    assert property (query_valid |-> visible_end[row] <= visible_max);
  end

endmodule

bind bsk_query_loader bsk_query_loader_chk #(
    .GROUP(GROUP)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .idle       (idle),
    .job_start  (job.start),
    .job_stop   (job.stop),
    .group_size (group_size),
    .req_valid  (query_rd.req_valid),
    .req_ready  (query_rd.req_ready),
    .req_addr   (query_rd.req_addr),
    .req_beats  (query_rd.req_beats),
    .rsp_valid  (query_rd.rsp_valid),
    .rsp_last   (query_rd.rsp_last),
    .query_valid(query.valid),
    .visible_end(query.visible_end),
    .visible_max(query.visible_max),
    .waiting    (state == LOAD_DATA)
);
