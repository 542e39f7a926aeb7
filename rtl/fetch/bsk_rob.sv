// ============================================================================
// bsk_rob.sv : per-port reorder buffer with one release order per stream
// ============================================================================

module bsk_rob
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned STREAMS = 1,
    parameter int unsigned STREAM_W = $clog2(STREAMS > 1 ? STREAMS : 2),
    parameter int unsigned READ_IDS = RD_IDS,
    parameter int unsigned READ_ID_W = $clog2(READ_IDS),
    parameter int unsigned REORDER_BEATS = ROB_BEATS,
    parameter int unsigned REORDER_IDX_W = $clog2(REORDER_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // R channel
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,
    input  logic [READ_ID_W-1:0] m_axi_rid,
    input  logic [   DATA_W-1:0] m_axi_rdata,
    input  logic [          1:0] m_axi_rresp,

    // Burst records by read ID
    input fetch_req_t   [ READ_IDS-1:0]                    id_req,
    input burst_xlate_t [ READ_IDS-1:0]                    id_xlate,
    input logic         [ READ_IDS-1:0][     STREAM_W-1:0] id_stream,
    input logic         [ READ_IDS-1:0][REORDER_IDX_W-1:0] id_rob_base,
    input logic                                            issue_valid,
    input logic         [READ_ID_W-1:0]                    issue_id,

    // Credits returned at release
    output logic                 id_free_valid,
    output logic [READ_ID_W-1:0] id_free_id,
    output logic                 rob_free_valid,
    output logic [ STREAM_W-1:0] rob_free_stream,
    output logic                 epoch_release_valid,
    output logic                 epoch_release_epoch,

    // Slot words of key sectors, one lookup port per stream
    output logic [STREAMS-1:0]                  slot_rd_en,
    output logic [STREAMS-1:0][SECTOR_ID_W-1:0] slot_rd_addr,
    input  logic [STREAMS-1:0][SLOT_WORD_W-1:0] slot_rd_data,

    // Released beats per stream
    output logic       [STREAMS-1:0]                  out_valid,
    input  logic       [STREAMS-1:0]                  out_ready,
    output beat_meta_t [STREAMS-1:0]                  out_meta,
    output logic       [STREAMS-1:0][     DATA_W-1:0] out_data,
    output logic       [STREAMS-1:0][SLOT_WORD_W-1:0] out_slots,

    output logic beat_accepted
);

  localparam int unsigned STREAM_BEATS = REORDER_BEATS / STREAMS;
  localparam int unsigned STREAM_IDX_W = $clog2(STREAM_BEATS);

  // A one-stream port indexes its single entry with a constant
  function automatic logic [STREAM_W-1:0] stream_index(input logic [STREAM_W-1:0] stream);
    return (STREAMS > 1) ? stream : '0;
  endfunction
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_PTR_W = 2;

  function automatic logic [REORDER_IDX_W-1:0] stream_addr(input logic [STREAM_W-1:0] stream,
                                                           input logic [STREAM_IDX_W-1:0] offset);
    return REORDER_IDX_W'(32'(stream) * STREAM_BEATS) + REORDER_IDX_W'(offset);
  endfunction

  // ==========================================================================
  // Beat arrival
  // ==========================================================================

  logic                                    r_valid;
  logic [    READ_ID_W-1:0]                r_id;
  logic [       DATA_W-1:0]                r_data;
  logic                                    r_err;
  logic [     READ_IDS-1:0][          3:0] beat_count;
  logic [REORDER_IDX_W-1:0]                write_addr;
  logic [ STREAM_IDX_W-1:0]                write_offset;

  logic [REORDER_BEATS-1:0]                entry_valid;
  logic [REORDER_BEATS-1:0][READ_ID_W-1:0] entry_id;
  logic [REORDER_BEATS-1:0][          3:0] entry_index;
  logic [REORDER_BEATS-1:0]                entry_err;

  // Reorder space is reserved at issue, so the port takes every beat whenever
  // it is out of reset
  assign m_axi_rready = rst_n;
  assign beat_accepted = m_axi_rvalid && m_axi_rready;
  assign write_offset = STREAM_IDX_W'(id_rob_base[r_id]) + STREAM_IDX_W'(beat_count[r_id]);

  assign write_addr = stream_addr(id_stream[r_id], write_offset);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_id    <= '0;
      r_err   <= 1'b0;
    end else begin
      r_valid <= beat_accepted;
      r_id    <= m_axi_rid;
      r_err   <= (m_axi_rresp == AXI_SLVERR) || (m_axi_rresp == AXI_DECERR);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accepted) begin
      r_data <= m_axi_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else begin
      if (issue_valid) begin
        beat_count[issue_id] <= '0;
      end
      if (r_valid) begin
        beat_count[r_id] <= beat_count[r_id] + 4'd1;
      end
    end
  end

  // ==========================================================================
  // Release in issue order per stream
  // ==========================================================================

  logic       [      STREAMS-1:0][STREAM_IDX_W-1:0] head;
  logic       [      STREAMS-1:0]                   head_ready;
  logic       [      STREAMS-1:0][     OUT_PTR_W:0] out_count;
  logic       [      STREAMS-1:0][     OUT_PTR_W:0] out_inflight;
  logic       [     STREAM_W-1:0]                   pointer;
  logic                                             read;
  logic       [     STREAM_W-1:0]                   read_stream;
  logic       [REORDER_IDX_W-1:0]                   read_addr;
  logic                                             sel_valid;
  logic       [     STREAM_W-1:0]                   sel_stream;
  logic       [    READ_ID_W-1:0]                   sel_id;
  logic       [              3:0]                   sel_index;
  logic                                             sel_err;
  fetch_req_t                                       sel_req;
  beat_meta_t                                       sel_meta;
  logic                                             sel_final;

  // A beat leaves in three steps: select and read the RAM, decode its burst
  // record and look up its slots, then load the output queue.
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      head_ready[s] = entry_valid[stream_addr(STREAM_W'(s), head[s])] &&
          ((out_count[s] + out_inflight[s]) < (OUT_PTR_W + 1)'(OUT_DEPTH));
    end
  end

  // Round robin over streams with a beat at their head
  always_comb begin
    read        = 1'b0;
    read_stream = '0;
    for (int s = STREAMS - 1; s >= 0; s--) begin
      if (head_ready[s] && (STREAM_W'(s) >= pointer)) begin
        read        = 1'b1;
        read_stream = STREAM_W'(s);
      end
    end
    if (!read) begin
      for (int s = STREAMS - 1; s >= 0; s--) begin
        if (head_ready[s]) begin
          read        = 1'b1;
          read_stream = STREAM_W'(s);
        end
      end
    end
  end

  assign read_addr = stream_addr(read_stream, head[stream_index(read_stream)]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      head        <= '0;
      pointer     <= '0;
      sel_valid   <= 1'b0;
      sel_stream  <= '0;
      sel_id      <= '0;
      sel_index   <= '0;
      sel_err     <= 1'b0;
    end else begin
      if (r_valid) begin
        entry_valid[write_addr] <= 1'b1;
      end
      sel_valid <= read;
      if (read) begin
        entry_valid[read_addr]          <= 1'b0;
        head[stream_index(read_stream)] <= head[stream_index(read_stream)] + STREAM_IDX_W'(1);
        sel_stream                      <= read_stream;
        sel_id                          <= entry_id[read_addr];
        sel_index                       <= entry_index[read_addr];
        sel_err                         <= entry_err[read_addr];
        if (32'(read_stream) == STREAMS - 1) begin
          pointer <= '0;
        end else begin
          pointer <= read_stream + STREAM_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      entry_id[write_addr]    <= r_id;
      entry_index[write_addr] <= beat_count[r_id];
      entry_err[write_addr]   <= r_err;
    end
  end

  logic [DATA_W-1:0] read_data;

  bsk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(REORDER_BEATS)
  ) u_data (
      .clk    (clk),
      .wr_en  (r_valid),
      .wr_addr(write_addr),
      .wr_data(r_data),
      .rd_en  (read),
      .rd_addr(read_addr),
      .rd_data(read_data)
  );

  // ==========================================================================
  // Burst record of the selected beat
  // ==========================================================================

  assign sel_req   = id_req[sel_id];
  assign sel_final = (REQ_BEATS_W'(sel_index) == sel_req.beats - REQ_BEATS_W'(1));

  always_comb begin
    logic [PLANE_W:0] plane_sum;
    logic [      1:0] stage_step;
    logic [STAGE_W:0] stage_sum;
    logic [      3:0] sector;
    sel_meta = '0;
    sel_meta.kind = sel_req.kind;
    sel_meta.cluster = sel_req.cluster;
    sel_meta.tag = sel_req.tag;
    sel_meta.last = sel_req.last && sel_final;
    sel_meta.burst_end = sel_final;
    sel_meta.err = sel_err;
    sel_meta.addr = sel_req.addr + (ADDR_W'(sel_index) << 6);
    sel_meta.lpage = sel_req.lpage;
    sel_meta.tile = sel_req.tile;
    sel_meta.run = sel_req.run;
    sel_meta.run_sector = sel_index;
    sel_meta.lookahead = sel_req.lookahead;
    sel_meta.slot_count = slots_per_sector(sel_req.h128, GROUP);
    sector = sel_req.sector + sel_index;
    sel_meta.token_base = TOKEN_W'({sel_req.lpage, 6'd0})
                        + (TOKEN_W'(sector) << (sel_req.h128 ? 2 : 3));
    plane_sum = (PLANE_W + 1)'(sel_req.plane) + (PLANE_W + 1)'(sel_index);
    stage_step = 2'd0;
    sel_meta.plane = sel_req.plane;
    if (sel_req.kind == CL_VALUE) begin
      sel_meta.plane = PLANE_W'(plane_sum);
      if (plane_sum >= (PLANE_W + 1)'(2 * PLANES)) begin
        stage_step     = 2'd2;
        sel_meta.plane = PLANE_W'(plane_sum - (PLANE_W + 1)'(2 * PLANES));
      end else if (plane_sum >= (PLANE_W + 1)'(PLANES)) begin
        stage_step     = 2'd1;
        sel_meta.plane = PLANE_W'(plane_sum - (PLANE_W + 1)'(PLANES));
      end
    end
    stage_sum = (STAGE_W + 1)'(sel_req.stage) + (STAGE_W + 1)'(stage_step);
    if (stage_sum >= (STAGE_W + 1)'(V_STAGE_SECTORS)) begin
      sel_meta.stage = STAGE_W'(stage_sum - (STAGE_W + 1)'(V_STAGE_SECTORS));
    end else begin
      sel_meta.stage = STAGE_W'(stage_sum);
    end
  end

  always_comb begin
    logic [3:0] sector;
    sector = sel_req.sector + sel_index;
    for (int s = 0; s < STREAMS; s++) begin
      slot_rd_en[s]   = sel_valid && (sel_stream == STREAM_W'(s)) && (sel_req.kind == CL_KEY);
      slot_rd_addr[s] = {sel_req.tile, sel_req.lpage[1:0], sector};
    end
  end

  assign rob_free_valid      = read;
  assign rob_free_stream     = read_stream;
  assign id_free_valid       = sel_valid && sel_final;
  assign id_free_id          = sel_id;
  assign epoch_release_valid = sel_valid && sel_final && id_xlate[sel_id].translated;
  assign epoch_release_epoch = id_xlate[sel_id].epoch;

  // ==========================================================================
  // Output queues, loaded when the slot word returns
  // ==========================================================================

  logic                      load_valid;
  logic       [STREAM_W-1:0] load_stream;
  beat_meta_t                load_meta;
  logic       [  DATA_W-1:0] load_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid  <= 1'b0;
      load_stream <= '0;
      load_meta   <= '0;
    end else begin
      load_valid  <= sel_valid;
      load_stream <= sel_stream;
      load_meta   <= sel_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid) begin
      load_data <= read_data;
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_out
    beat_meta_t [OUT_DEPTH-1:0]                  fifo_meta;
    logic       [OUT_DEPTH-1:0][     DATA_W-1:0] fifo_data;
    logic       [OUT_DEPTH-1:0][SLOT_WORD_W-1:0] fifo_slots;
    logic       [OUT_PTR_W-1:0]                  wr_ptr;
    logic       [OUT_PTR_W-1:0]                  rd_ptr;
    logic                                        push;
    logic                                        pop;
    logic       [  OUT_PTR_W:0]                  count;

    assign push = load_valid && (load_stream == STREAM_W'(s));
    assign pop = out_valid[s] && out_ready[s];

    assign out_inflight[s] = (OUT_PTR_W + 1)'(sel_valid && (sel_stream == STREAM_W'(s)))
                           + (OUT_PTR_W + 1)'(load_valid && (load_stream == STREAM_W'(s)));
    assign out_count[s] = count;
    assign out_valid[s] = (count != '0);
    assign out_meta[s] = fifo_meta[rd_ptr];
    assign out_data[s] = fifo_data[rd_ptr];
    assign out_slots[s] = fifo_slots[rd_ptr];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        count  <= '0;
      end else begin
        if (push) begin
          wr_ptr <= wr_ptr + 1'b1;
        end
        if (pop) begin
          rd_ptr <= rd_ptr + 1'b1;
        end
        count <= count + (OUT_PTR_W + 1)'(push) - (OUT_PTR_W + 1)'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        fifo_meta[wr_ptr]  <= load_meta;
        fifo_data[wr_ptr]  <= load_data;
        fifo_slots[wr_ptr] <= slot_rd_data[s];
      end
    end
  end

endmodule
