// ============================================================================
// bsk_fetch_complete_chk.sv : reorder buffer releases every beat once
// ============================================================================

module bsk_fetch_complete_chk
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
  parameter int unsigned STREAMS     = 1,
  parameter int unsigned STREAM_W    = 1,
  parameter int unsigned READ_IDS    = RD_IDS,
  parameter int unsigned READ_ID_W   = $clog2(READ_IDS),
  parameter int unsigned BEAT_DATA_W = DATA_W
) (
  input logic                                  clk,
  input logic                                  rst_n,

  input logic                                  m_axi_rvalid,
  input logic                                  m_axi_rready,
  input logic [READ_ID_W-1:0]                    m_axi_rid,
  input logic [BEAT_DATA_W-1:0]                m_axi_rdata,
  input logic [1:0]                            m_axi_rresp,

  input logic                                  issue_valid,
  input logic [READ_ID_W-1:0]                  issue_id,
  input fetch_req_t                            issue_req,
  input logic [STREAM_W-1:0]                   issue_stream,

  input logic [STREAMS-1:0]                    out_valid,
  input logic [STREAMS-1:0]                    out_ready,
  input beat_meta_t [STREAMS-1:0]              out_meta,
  input logic [STREAMS-1:0][BEAT_DATA_W-1:0]   out_data
);

  localparam int unsigned BEAT_CNT_W     = 5;
  localparam int unsigned BURSTS         = 2 * READ_IDS;
  localparam int unsigned BURST_W        = $clog2(BURSTS);
  localparam int unsigned PROGRESS_LIMIT = 16;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Bursts in issue order
  // ==========================================================================

  // A read ID is freed when its last beat leaves the buffer, which can be
  // before that beat leaves its output queue, so the checker numbers bursts
  // itself.
  logic [BURST_W-1:0]                   burst_next;
  logic [BURSTS-1:0]                    burst_live;
  fetch_req_t                           burst_req      [BURSTS];
  logic [BURSTS-1:0][BEAT_CNT_W-1:0]    burst_returned;
  logic [BURSTS-1:0][15:0]              beat_back;
  logic [BURSTS-1:0][15:0]              beat_err;
  logic [BEAT_DATA_W-1:0]               beat_data      [BURSTS][16];
  logic [READ_IDS-1:0]                    id_busy;
  logic [READ_IDS-1:0][BURST_W-1:0]       id_burst;
  logic                                 r_take;
  logic [BURST_W-1:0]                   r_burst;
  logic [3:0]                           r_index;

  assign r_take  = m_axi_rvalid && m_axi_rready;
  assign r_burst = id_burst[m_axi_rid];
  assign r_index = burst_returned[r_burst][3:0];

  logic [STREAMS-1:0][BURSTS-1:0][BURST_W-1:0] queue_burst;
  logic [STREAMS-1:0][BURST_W:0]               queue_count;
  logic [STREAMS-1:0][BURST_W-1:0]             queue_head;
  logic [STREAMS-1:0][3:0]                     head_index;
  logic [STREAMS-1:0]                          release_take;
  logic [STREAMS-1:0][BURST_W-1:0]             head_burst;
  logic [STREAMS-1:0]                          head_final;

  assign release_take = out_valid & out_ready;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      head_burst[s] = queue_burst[s][queue_head[s]];
      head_final[s] = (REQ_BEATS_W'(head_index[s]) + REQ_BEATS_W'(1)
                       == burst_req[head_burst[s]].beats);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_next  <= '0;
      burst_live  <= '0;
      beat_back   <= '0;
      id_busy     <= '0;
      queue_count <= '0;
      queue_head  <= '0;
      head_index  <= '0;
    end else begin
      if (issue_valid) begin
        id_busy[issue_id] <= 1'b1;
      end

      if (issue_valid) begin
        burst_next                 <= burst_next + BURST_W'(1);
        burst_live[burst_next]     <= 1'b1;
        burst_req[burst_next]      <= issue_req;
        burst_returned[burst_next] <= '0;
        beat_back[burst_next]      <= '0;
        id_burst[issue_id]         <= burst_next;
      end

      if (r_take) begin
        burst_returned[r_burst]     <= burst_returned[r_burst] + BEAT_CNT_W'(1);
        beat_back[r_burst][r_index] <= 1'b1;
        beat_err[r_burst][r_index]  <= (m_axi_rresp == AXI_SLVERR) || (m_axi_rresp == AXI_DECERR);
        beat_data[r_burst][r_index] <= m_axi_rdata;
        if (REQ_BEATS_W'(burst_returned[r_burst]) + REQ_BEATS_W'(1) == burst_req[r_burst].beats) begin
          id_busy[m_axi_rid] <= 1'b0;
        end
      end

      for (int s = 0; s < STREAMS; s++) begin
        logic push;
        logic pop;
        push = issue_valid && (issue_stream == STREAM_W'(s));
        pop  = release_take[s] && head_final[s];
        if (push) begin
          queue_burst[s][BURST_W'(queue_head[s] + BURST_W'(queue_count[s]))] <= burst_next;
        end
        if (release_take[s]) begin
          beat_back[head_burst[s]][head_index[s]] <= 1'b0;
          head_index[s] <= pop ? 4'd0 : head_index[s] + 4'd1;
        end
        if (pop) begin
          queue_head[s]             <= queue_head[s] + BURST_W'(1);
          burst_live[head_burst[s]] <= 1'b0;
        end
        queue_count[s] <= queue_count[s] + (BURST_W + 1)'(push) - (BURST_W + 1)'(pop);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // No read ID is reused before all of its beats are back, and no beat
  // comes unasked
  a_id_free: assert property (issue_valid |-> !id_busy[issue_id]);

  a_beat_asked: assert property (
    r_take |-> id_busy[m_axi_rid] && !(issue_valid && issue_id == m_axi_rid)
               && (REQ_BEATS_W'(burst_returned[r_burst]) < burst_req[r_burst].beats));

  a_checker_room: assert property (issue_valid |-> !burst_live[burst_next]);

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    logic [BEAT_DATA_W-1:0] head_data;
    logic                   head_err;
    fetch_req_t             head_req;
    logic [7:0]             stall;

    assign head_data = beat_data[head_burst[s]][head_index[s]];
    assign head_err  = beat_err[head_burst[s]][head_index[s]];
    assign head_req  = burst_req[head_burst[s]];

    // Released once, in issue order, only after it came back
    a_release_expected: assert property (release_take[s] |-> queue_count[s] != '0);

    a_release_returned: assert property (
      release_take[s] |-> beat_back[head_burst[s]][head_index[s]]);

    a_release_beat: assert property (
      release_take[s] |-> out_meta[s].tag == head_req.tag
                          && out_meta[s].kind == head_req.kind
                          && out_meta[s].cluster == head_req.cluster
                          && out_meta[s].run_sector == head_index[s]
                          && out_meta[s].last == (head_req.last && head_final[s]));

    a_release_data: assert property (
      release_take[s] |-> out_data[s] == head_data && out_meta[s].err == head_err);

    // Its stream is the one of its cluster
    if (STREAMS > 1) begin : g_lane
      a_release_stream: assert property (
        release_take[s] |-> out_meta[s].cluster >> 1 == CLUSTER_W'(s));
    end

    // A beat that came back reaches the stream output
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stall <= '0;
      end else if (queue_count[s] != '0 && beat_back[head_burst[s]][head_index[s]] && !out_valid[s]) begin
        stall <= stall + 8'd1;
      end else begin
        stall <= '0;
      end
    end

    a_release_progress: assert property (stall < 8'(PROGRESS_LIMIT));
  end

endmodule

bind bsk_rob bsk_fetch_complete_chk #(
  .STREAMS    (STREAMS),
  .STREAM_W   (STREAM_W),
  .READ_IDS   (READ_IDS),
  .READ_ID_W  (READ_ID_W),
  .BEAT_DATA_W(BEAT_DATA_W)
) u_fetch_complete_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .m_axi_rvalid(m_axi_rvalid),
  .m_axi_rready(m_axi_rready),
  .m_axi_rid   (m_axi_rid),
  .m_axi_rdata (m_axi_rdata),
  .m_axi_rresp (m_axi_rresp),
  .issue_valid (issue_valid),
  .issue_id    (issue_id),
  .issue_req   (issue_req),
  .issue_stream(issue_stream),
  .out_valid   (out_valid),
  .out_ready   (out_ready),
  .out_meta    (out_meta),
  .out_data    (out_data)
);
