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
    parameter int unsigned REORDER_IDX_W = $clog2(REORDER_BEATS),
    parameter int unsigned BEAT_DATA_W = DATA_W
) (
    input logic clk,
    input logic rst_n,

    // R channel
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    input  logic [  READ_ID_W-1:0] m_axi_rid,
    input  logic [BEAT_DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,

    // Issued burst
    input logic                           issue_valid,
    input logic       [    READ_ID_W-1:0] issue_id,
    input fetch_req_t                     issue_req,
    input logic                           issue_translated,
    input logic                           issue_epoch,
    input logic       [     STREAM_W-1:0] issue_stream,
    input logic       [REORDER_IDX_W-1:0] issue_rob_base,

    // Accepted beat and its burst's kind, for the key window and drain time
    output logic                    beat_accepted,
    output client_e                 beat_kind,
    output logic    [CLUSTER_W-1:0] beat_cluster,
    output logic    [ STREAM_W-1:0] beat_stream,

    // Read errors taken as they arrive, unless the stream's job was stopped
    input  logic [  STREAMS-1:0] stopped,
    output logic                 fault_valid,
    output logic [CLUSTER_W-1:0] fault_cluster,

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
    output logic       [STREAMS-1:0][BEAT_DATA_W-1:0] out_data,
    output logic       [STREAMS-1:0][SLOT_WORD_W-1:0] out_slots
);

  localparam int unsigned STREAM_BEATS = REORDER_BEATS / STREAMS;
  localparam int unsigned STREAM_IDX_W = $clog2(STREAM_BEATS);
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned RECORD_W = $bits(burst_record_t);
  localparam int unsigned ENTRY_BANKS = (REORDER_BEATS >= 64) ? 4 : 1;
  localparam int unsigned BANK_BEATS = REORDER_BEATS / ENTRY_BANKS;
  localparam int unsigned BANK_IDX_W = $clog2(BANK_BEATS);

  // A one-stream port indexes its single entry with a constant
  function automatic logic [STREAM_W-1:0] stream_index(input logic [STREAM_W-1:0] stream);
    return (STREAMS > 1) ? stream : '0;
  endfunction

  function automatic logic [REORDER_IDX_W-1:0] stream_addr(input logic [STREAM_W-1:0] stream,
                                                           input logic [STREAM_IDX_W-1:0] offset);
    return REORDER_IDX_W'(32'(stream) * STREAM_BEATS) + REORDER_IDX_W'(offset);
  endfunction

  // ==========================================================================
  // Burst tables by read ID
  // ==========================================================================

  client_e       [READ_IDS-1:0]                    id_kind;
  logic          [READ_IDS-1:0][    CLUSTER_W-1:0] id_cluster;
  logic          [READ_IDS-1:0][     STREAM_W-1:0] id_stream;
  logic          [READ_IDS-1:0][REORDER_IDX_W-1:0] id_rob_base;
  logic          [READ_IDS-1:0][  SECTOR_ID_W-1:0] id_slot_base;
  burst_record_t                                   issue_record;

  // The slot table address of a burst's first sector stays in flip-flops as
  // well, so the slot lookup does not wait for the record RAM
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      id_kind[issue_id]      <= issue_req.kind;
      id_cluster[issue_id]   <= issue_req.cluster;
      id_stream[issue_id]    <= issue_stream;
      id_rob_base[issue_id]  <= issue_rob_base;
      id_slot_base[issue_id] <= {issue_req.tile, issue_req.lpage[1:0], issue_req.sector};
    end
  end

  always_comb begin
    issue_record            = '0;
    issue_record.addr       = issue_req.addr;
    issue_record.beats      = BURST_BEATS_W'(issue_req.beats);
    issue_record.tag        = issue_req.tag;
    issue_record.last       = issue_req.last;
    issue_record.lpage      = issue_req.lpage;
    issue_record.run        = issue_req.run;
    issue_record.tile       = issue_req.tile;
    issue_record.sector     = issue_req.sector;
    issue_record.plane      = issue_req.plane;
    issue_record.stage      = issue_req.stage;
    issue_record.lookahead  = issue_req.lookahead;
    issue_record.h128       = issue_req.h128;
    issue_record.translated = issue_translated;
    issue_record.epoch      = issue_epoch;
  end

  // ==========================================================================
  // Beat arrival
  // ==========================================================================

  logic                                    r_valid;
  logic [    READ_ID_W-1:0]                r_id;
  logic [              3:0]                r_index;
  logic                                    r_err;
  logic [REORDER_IDX_W-1:0]                r_addr;
  logic [  BEAT_DATA_W-1:0]                r_data;
  logic [     READ_IDS-1:0][          3:0] beat_count;
  logic [ STREAM_IDX_W-1:0]                arrive_offset;
  logic [REORDER_IDX_W-1:0]                arrive_addr;

  logic [REORDER_BEATS-1:0]                entry_valid;
  logic [REORDER_BEATS-1:0][READ_ID_W-1:0] entry_id;
  logic [REORDER_BEATS-1:0][          3:0] entry_index;
  logic [REORDER_BEATS-1:0]                entry_err;

  // Reorder space is reserved at issue, so the port takes every beat whenever
  // it is out of reset
  assign m_axi_rready = rst_n;
  assign beat_accepted = m_axi_rvalid && m_axi_rready;
  assign beat_kind = id_kind[m_axi_rid];
  assign beat_cluster = id_cluster[m_axi_rid];
  assign beat_stream = id_stream[m_axi_rid];

  // The buffer address is formed as the beat is accepted and registered
  // with it, so the entry decode starts from a flip-flop
  assign arrive_offset = STREAM_IDX_W'(id_rob_base[m_axi_rid])
                       + STREAM_IDX_W'(beat_count[m_axi_rid]);
  assign arrive_addr = stream_addr(id_stream[m_axi_rid], arrive_offset);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_id    <= '0;
      r_addr  <= '0;
      r_index <= '0;
      r_err   <= 1'b0;
    end else begin
      r_valid <= beat_accepted;
      r_id    <= m_axi_rid;
      r_addr  <= arrive_addr;
      r_index <= beat_count[m_axi_rid];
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
      if (beat_accepted) begin
        beat_count[m_axi_rid] <= beat_count[m_axi_rid] + 4'd1;
      end
    end
  end

  // Each bank of entries has its own registered write port, loaded only for
  // a beat of that bank, so no write select fans out to every entry
  logic [ENTRY_BANKS-1:0]                 bank_write;
  logic [ENTRY_BANKS-1:0][BANK_IDX_W-1:0] bank_offset;
  logic [ENTRY_BANKS-1:0][ READ_ID_W-1:0] bank_id;
  logic [ENTRY_BANKS-1:0][           3:0] bank_index;
  logic [ENTRY_BANKS-1:0]                 bank_err;

  for (genvar b = 0; b < ENTRY_BANKS; b++) begin : g_bank
    logic arrive;

    assign arrive = beat_accepted && ((32'(arrive_addr) >> BANK_IDX_W) == b);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_write[b] <= 1'b0;
      end else begin
        bank_write[b] <= arrive;
      end
    end

    always_ff @(posedge clk) begin
      if (arrive) begin
        bank_offset[b] <= BANK_IDX_W'(arrive_addr);
        bank_id[b]     <= m_axi_rid;
        bank_index[b]  <= beat_count[m_axi_rid];
        bank_err[b]    <= (m_axi_rresp == AXI_SLVERR) || (m_axi_rresp == AXI_DECERR);
      end
    end

  end

  // ==========================================================================
  // Read errors at arrival
  // ==========================================================================

  // The first error beat of a job's burst that arrives before its job was
  // stopped is marked in the burst's flags. The mark stays with the burst, so
  // the beat gets its fault record when it leaves the buffer, also after the
  // stop has come.
  logic [READ_IDS-1:0]      id_faulted;
  logic [READ_IDS-1:0][3:0] id_fault_index;
  logic                     r_job;

  assign r_job = (id_kind[r_id] == CL_QUERY) || (id_kind[r_id] == CL_KEY)
              || (id_kind[r_id] == CL_VALUE);
  assign fault_valid = r_valid && r_err && r_job && !id_faulted[r_id]
                    && !stopped[stream_index(id_stream[r_id])];
  assign fault_cluster = id_cluster[r_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_faulted <= '0;
    end else begin
      if (issue_valid) begin
        id_faulted[issue_id] <= 1'b0;
      end
      if (fault_valid) begin
        id_faulted[r_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fault_valid) begin
      id_fault_index[r_id] <= r_index;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < ENTRY_BANKS; b++) begin
      if (bank_write[b]) begin
        entry_id[b*BANK_BEATS+32'(bank_offset[b])]    <= bank_id[b];
        entry_index[b*BANK_BEATS+32'(bank_offset[b])] <= bank_index[b];
        entry_err[b*BANK_BEATS+32'(bank_offset[b])]   <= bank_err[b];
      end
    end
  end

  // ==========================================================================
  // Release in issue order per stream
  // ==========================================================================

  // A beat leaves in four steps: select its entry, read the beat and its
  // burst record, decode the record and look up the slots, then load the
  // output queue. The queue admits a beat only with room for every beat in
  // those steps.
  logic [      STREAMS-1:0][STREAM_IDX_W-1:0] head;
  logic [      STREAMS-1:0]                   head_valid;
  logic [      STREAMS-1:0][   READ_ID_W-1:0] head_id;
  logic [      STREAMS-1:0][             3:0] head_index;
  logic [      STREAMS-1:0]                   head_err;
  logic [      STREAMS-1:0]                   head_ready;
  logic [      STREAMS-1:0][ OUT_COUNT_W-1:0] out_count;
  logic [      STREAMS-1:0][   OUT_COUNT_W:0] out_inflight;
  logic [     STREAM_W-1:0]                   pointer;
  logic                                       read;
  logic [     STREAM_W-1:0]                   read_stream;
  logic [REORDER_IDX_W-1:0]                   read_addr;

  logic                                       sel_valid;
  logic [     STREAM_W-1:0]                   sel_stream;
  logic [REORDER_IDX_W-1:0]                   sel_addr;
  logic [    READ_ID_W-1:0]                   sel_id;
  logic [              3:0]                   sel_index;
  logic                                       sel_err;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      head_ready[s] = head_valid[s] &&
          ((OUT_COUNT_W + 1)'(out_count[s]) + out_inflight[s] < (OUT_COUNT_W + 1)'(OUT_DEPTH));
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

  // Each stream keeps a copy of its head entry, loaded one entry ahead, so
  // the selection never indexes the entry arrays. A beat written to the
  // entry being loaded is taken from the arrival registers, and the match is
  // made on its bank's write port, whose address has a smaller load.
  function automatic logic bank_hit(input logic [REORDER_IDX_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < ENTRY_BANKS; b++) begin
      if (bank_write[b] && ((32'(addr) >> BANK_IDX_W) == b)
          && (bank_offset[b] == BANK_IDX_W'(addr))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  for (genvar s = 0; s < STREAMS; s++) begin : g_head
    logic [REORDER_IDX_W-1:0] current_addr;
    logic [REORDER_IDX_W-1:0] next_addr;
    logic                     advance;

    assign current_addr = stream_addr(STREAM_W'(s), head[s]);
    assign next_addr    = stream_addr(STREAM_W'(s), head[s] + STREAM_IDX_W'(1));
    assign advance      = read && (read_stream == STREAM_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head[s]       <= '0;
        head_valid[s] <= 1'b0;
        head_id[s]    <= '0;
        head_index[s] <= '0;
        head_err[s]   <= 1'b0;
      end else if (advance) begin
        head[s] <= head[s] + STREAM_IDX_W'(1);
        if (bank_hit(next_addr)) begin
          head_valid[s] <= 1'b1;
          head_id[s]    <= r_id;
          head_index[s] <= r_index;
          head_err[s]   <= r_err;
        end else begin
          head_valid[s] <= entry_valid[next_addr];
          head_id[s]    <= entry_id[next_addr];
          head_index[s] <= entry_index[next_addr];
          head_err[s]   <= entry_err[next_addr];
        end
      end else if (bank_hit(current_addr)) begin
        head_valid[s] <= 1'b1;
        head_id[s]    <= r_id;
        head_index[s] <= r_index;
        head_err[s]   <= r_err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      pointer     <= '0;
      sel_valid   <= 1'b0;
      sel_stream  <= '0;
      sel_addr    <= '0;
      sel_id      <= '0;
      sel_index   <= '0;
      sel_err     <= 1'b0;
    end else begin
      for (int b = 0; b < ENTRY_BANKS; b++) begin
        if (bank_write[b]) begin
          entry_valid[b*BANK_BEATS+32'(bank_offset[b])] <= 1'b1;
        end
      end
      sel_valid <= read;
      if (read) begin
        entry_valid[read_addr] <= 1'b0;
        sel_stream             <= read_stream;
        sel_addr               <= read_addr;
        sel_id                 <= head_id[stream_index(read_stream)];
        sel_index              <= head_index[stream_index(read_stream)];
        sel_err                <= head_err[stream_index(read_stream)];
        if (32'(read_stream) == STREAMS - 1) begin
          pointer <= '0;
        end else begin
          pointer <= read_stream + STREAM_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Beat data and burst record reads
  // ==========================================================================

  logic [BEAT_DATA_W-1:0] read_data;
  logic [RECORD_W-1:0] record_word;

  bsk_ram_1r1w #(
      .WIDTH(BEAT_DATA_W),
      .DEPTH(REORDER_BEATS)
  ) u_data (
      .clk    (clk),
      .wr_en  (r_valid),
      .wr_addr(r_addr),
      .wr_data(r_data),
      .rd_en  (sel_valid),
      .rd_addr(sel_addr),
      .rd_data(read_data)
  );

  // The record of a read ID is written at issue and read while its beats
  // leave. The ID is not issued again before its last beat has been decoded,
  // so a read never meets a write of the same word.
  bsk_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(READ_IDS)
  ) u_record (
      .clk    (clk),
      .wr_en  (issue_valid),
      .wr_addr(issue_id),
      .wr_data(issue_record),
      .rd_en  (sel_valid),
      .rd_addr(sel_id),
      .rd_data(record_word)
  );

  logic                 rec_valid;
  logic [ STREAM_W-1:0] rec_stream;
  logic [READ_ID_W-1:0] rec_id;
  logic [          3:0] rec_index;
  logic                 rec_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid  <= 1'b0;
      rec_stream <= '0;
      rec_id     <= '0;
      rec_index  <= '0;
      rec_err    <= 1'b0;
    end else begin
      rec_valid  <= sel_valid;
      rec_stream <= sel_stream;
      rec_id     <= sel_id;
      rec_index  <= sel_index;
      rec_err    <= sel_err;
    end
  end

  // Slot lookup of key beats, registered per stream from the selected entry.
  // Each copy drives the address pins of one slot table, and dont_touch keeps
  // synthesis from merging them.
  logic [SECTOR_ID_W-1:0] sel_slot_addr;

  (* dont_touch = "true" *) logic [STREAMS-1:0]                  lookup_en;
  (* dont_touch = "true" *) logic [STREAMS-1:0][SECTOR_ID_W-1:0] lookup_addr;

  always_comb begin
    sel_slot_addr = id_slot_base[sel_id];
    sel_slot_addr[3:0] = id_slot_base[sel_id][3:0] + sel_index;
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_lookup
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lookup_en[s]   <= 1'b0;
        lookup_addr[s] <= '0;
      end else begin
        lookup_en[s]   <= sel_valid && (sel_stream == STREAM_W'(s)) && (id_kind[sel_id] == CL_KEY);
        lookup_addr[s] <= sel_slot_addr;
      end
    end
  end

  // ==========================================================================
  // Burst record of the beat
  // ==========================================================================

  burst_record_t rec;
  client_e       rec_kind;
  beat_meta_t    rec_meta;
  logic          rec_final;

  assign rec       = burst_record_t'(record_word);
  assign rec_kind  = id_kind[rec_id];
  assign rec_final = (BURST_BEATS_W'(rec_index) == rec.beats - BURST_BEATS_W'(1));

  always_comb begin
    logic [PLANE_W:0] plane_sum;
    logic [      1:0] stage_step;
    logic [STAGE_W:0] stage_sum;
    logic [      3:0] sector;
    rec_meta = '0;
    rec_meta.kind = rec_kind;
    rec_meta.cluster = id_cluster[rec_id];
    rec_meta.tag = rec.tag;
    rec_meta.last = rec.last && rec_final;
    rec_meta.burst_end = rec_final;
    rec_meta.err = rec_err;
    rec_meta.fault = id_faulted[rec_id] && (id_fault_index[rec_id] == rec_index);
    rec_meta.addr = rec.addr + (ADDR_W'(rec_index) << 6);
    rec_meta.lpage = rec.lpage;
    rec_meta.tile = rec.tile;
    rec_meta.run = rec.run;
    rec_meta.run_sector = rec_index;
    rec_meta.lookahead = rec.lookahead;
    rec_meta.slot_count = slots_per_sector(rec.h128, GROUP);
    sector = rec.sector + rec_index;
    rec_meta.token_base = TOKEN_W'({rec.lpage, 6'd0}) + (TOKEN_W'(sector) << (rec.h128 ? 2 : 3));
    plane_sum = (PLANE_W + 1)'(rec.plane) + (PLANE_W + 1)'(rec_index);
    stage_step = 2'd0;
    rec_meta.plane = rec.plane;
    if (rec_kind == CL_VALUE) begin
      rec_meta.plane = PLANE_W'(plane_sum);
      if (plane_sum >= (PLANE_W + 1)'(2 * PLANES)) begin
        stage_step     = 2'd2;
        rec_meta.plane = PLANE_W'(plane_sum - (PLANE_W + 1)'(2 * PLANES));
      end else if (plane_sum >= (PLANE_W + 1)'(PLANES)) begin
        stage_step     = 2'd1;
        rec_meta.plane = PLANE_W'(plane_sum - (PLANE_W + 1)'(PLANES));
      end
    end
    stage_sum = (STAGE_W + 1)'(rec.stage) + (STAGE_W + 1)'(stage_step);
    if (stage_sum >= (STAGE_W + 1)'(V_STAGE_SECTORS)) begin
      rec_meta.stage = STAGE_W'(stage_sum - (STAGE_W + 1)'(V_STAGE_SECTORS));
    end else begin
      rec_meta.stage = STAGE_W'(stage_sum);
    end
  end

  assign slot_rd_en   = lookup_en;
  assign slot_rd_addr = lookup_addr;

  assign rob_free_valid      = read;
  assign rob_free_stream     = read_stream;
  assign id_free_valid       = rec_valid && rec_final;
  assign id_free_id          = rec_id;
  assign epoch_release_valid = rec_valid && rec_final && rec.translated;
  assign epoch_release_epoch = rec.epoch;

  // ==========================================================================
  // Output queues, loaded when the slot word returns
  // ==========================================================================

  logic                         load_valid;
  logic       [   STREAM_W-1:0] load_stream;
  beat_meta_t                   load_meta;
  logic       [BEAT_DATA_W-1:0] load_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid  <= 1'b0;
      load_stream <= '0;
      load_meta   <= '0;
    end else begin
      load_valid  <= rec_valid;
      load_stream <= rec_stream;
      load_meta   <= rec_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      load_data <= read_data;
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_out
    beat_meta_t [  OUT_DEPTH-1:0]                  fifo_meta;
    logic       [  OUT_DEPTH-1:0][BEAT_DATA_W-1:0] fifo_data;
    logic       [  OUT_DEPTH-1:0][SLOT_WORD_W-1:0] fifo_slots;
    logic       [  OUT_PTR_W-1:0]                  wr_ptr;
    logic       [  OUT_PTR_W-1:0]                  rd_ptr;
    logic                                          push;
    logic                                          pop;
    logic       [OUT_COUNT_W-1:0]                  count;

    assign push = load_valid && (load_stream == STREAM_W'(s));
    assign pop = out_valid[s] && out_ready[s];

    assign out_inflight[s] = (OUT_COUNT_W + 1)'(sel_valid && (sel_stream == STREAM_W'(s)))
                           + (OUT_COUNT_W + 1)'(rec_valid && (rec_stream == STREAM_W'(s)))
                           + (OUT_COUNT_W + 1)'(load_valid && (load_stream == STREAM_W'(s)));
    assign out_count[s] = count;
    assign out_valid[s] = (count != '0);
    // The queue has five entries, so the read select is decoded entry by
    // entry rather than indexed
    always_comb begin
      out_meta[s]  = fifo_meta[0];
      out_data[s]  = fifo_data[0];
      out_slots[s] = fifo_slots[0];
      for (int i = 1; i < OUT_DEPTH; i++) begin
        if (rd_ptr == OUT_PTR_W'(i)) begin
          out_meta[s]  = fifo_meta[i];
          out_data[s]  = fifo_data[i];
          out_slots[s] = fifo_slots[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        count  <= '0;
      end else begin
        if (push) begin
          wr_ptr <= (32'(wr_ptr) == OUT_DEPTH - 1) ? '0 : wr_ptr + OUT_PTR_W'(1);
        end
        if (pop) begin
          rd_ptr <= (32'(rd_ptr) == OUT_DEPTH - 1) ? '0 : rd_ptr + OUT_PTR_W'(1);
        end
        count <= count + OUT_COUNT_W'(push) - OUT_COUNT_W'(pop);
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
