// ============================================================================
// bsk_ar_issue.sv : read ID and reorder space allocation, AR channel
// ============================================================================

module bsk_ar_issue
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned RD_PORTS = 1,
    parameter int unsigned STREAMS = 1,
    parameter int unsigned READ_IDS = RD_IDS,
    parameter int unsigned READ_ID_W = $clog2(READ_IDS),
    parameter int unsigned REORDER_BEATS = ROB_BEATS,
    parameter int unsigned REORDER_IDX_W = $clog2(REORDER_BEATS),
    parameter int unsigned STREAM_W = $clog2(STREAMS > 1 ? STREAMS : 2),
    parameter int unsigned ISSUE_LANES = 1,
    parameter int unsigned FILL_RESERVE = 0,
    parameter int unsigned BUS_READS = 0,
    parameter int unsigned ORDER_W = $clog2(3 * STREAMS + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [6:0] rd_id_limit,

    // Block-table fill, one beat
    input  logic                fill_valid,
    output logic                fill_ready,
    input  logic [  ADDR_W-1:0] fill_addr,
    input  logic [RD_TAG_W-1:0] fill_tag,

    // Bursts that need no translation
    input  logic       direct_valid,
    output logic       direct_ready,
    input  fetch_req_t direct_req,

    // Translated key and value bursts, one lane each per stream
    input  logic         [ISSUE_LANES-1:0] xlated_valid,
    output logic         [ISSUE_LANES-1:0] xlated_ready,
    input  fetch_req_t   [ISSUE_LANES-1:0] xlated_req,
    // verilator lint_off UNUSEDSIGNAL
    // The page number is already part of the burst address.
    input  burst_xlate_t [ISSUE_LANES-1:0] xlated_xlate,
    // verilator lint_on UNUSEDSIGNAL

    // AR channel
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    output logic [READ_ID_W-1:0] m_axi_arid,
    output logic [   ADDR_W-1:0] m_axi_araddr,
    output logic [    LEN_W-1:0] m_axi_arlen,
    output logic [          2:0] m_axi_arsize,
    output logic [          1:0] m_axi_arburst,
    output logic [          3:0] m_axi_arcache,
    output logic [          2:0] m_axi_arprot,

    // Kind and stream of the request on the AR channel
    output client_e                ar_kind,
    output logic    [STREAM_W-1:0] ar_stream,
    output logic    [ORDER_W-1:0]  ar_order,

    // Issued burst, written into the reorder buffer tables by read ID
    output logic                           issue_valid,
    output logic       [    READ_ID_W-1:0] issue_id,
    output fetch_req_t                     issue_req,
    output logic                           issue_translated,
    output logic                           issue_epoch,
    output logic       [     STREAM_W-1:0] issue_stream,
    output logic       [REORDER_IDX_W-1:0] issue_rob_base,
    output logic       [      ORDER_W-1:0] issue_order,

    // Returns from the reorder buffer
    input logic                 id_free_valid,
    input logic [READ_ID_W-1:0] id_free_id,
    input logic                 rob_free_valid,
    input logic [ STREAM_W-1:0] rob_free_stream,

    // Last beat of a read arrived, for the read credits
    input logic read_done_valid,

    // Key runs issued, for lookahead
    output logic                 key_issued_valid,
    output logic [CLUSTER_W-1:0] key_issued_cluster,
    output logic [    RUN_W-1:0] key_issued_run,

    output logic [ID_COUNT_W-1:0]                  ids_free,
    output logic [   STREAMS-1:0][REORDER_IDX_W:0] rob_free,

    // Issue held by read IDs or reorder space
    output logic ids_full,
    output logic rob_wait,

    // Translated burst waiting in the skid entry
    output logic skid_xlated,

    output logic [READ_IDS-1:0] ids_busy
);

  localparam int unsigned STREAM_BEATS = REORDER_BEATS / STREAMS;
  localparam int unsigned STREAM_IDX_W = $clog2(STREAM_BEATS);

  // A one-stream port indexes its single entry with a constant
  function automatic logic [STREAM_W-1:0] stream_index(input logic [STREAM_W-1:0] stream);
    return (STREAMS > 1) ? stream : '0;
  endfunction
  localparam int unsigned PORT_SHIFT = $clog2(RD_PORTS);

  // ==========================================================================
  // Read IDs
  // ==========================================================================

  // Without BUS_READS a read ID is a credit until its record is released.
  // With it, at most BUS_READS reads are at the memory, each from its AR
  // until its last beat, and the records may outnumber them.
  localparam int unsigned CREDITS = (BUS_READS != 0) ? BUS_READS : READ_IDS;
  localparam int unsigned USED_W = $clog2(READ_IDS + 1);

  logic [  READ_IDS-1:0] id_busy;
  logic [    USED_W-1:0] ids_used;
  logic [ID_COUNT_W-1:0] reads_out;
  logic [ID_COUNT_W-1:0] limit;
  logic                  id_found;
  logic [ READ_ID_W-1:0] id_next;

  always_comb begin
    if (rd_id_limit == '0) begin
      limit = ID_COUNT_W'(1);
    end else if (32'(rd_id_limit) > CREDITS) begin
      limit = ID_COUNT_W'(CREDITS);
    end else begin
      limit = ID_COUNT_W'(rd_id_limit);
    end
  end

  assign ids_free = (!id_found || (reads_out >= limit)) ? '0 : limit - reads_out;

  always_comb begin
    id_found = 1'b0;
    id_next  = '0;
    for (int i = READ_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_found = 1'b1;
        id_next  = READ_ID_W'(i);
      end
    end
  end

  // ==========================================================================
  // Selection: fills first, then direct and translated bursts in turn
  // ==========================================================================

  // Each translated lane is offered only when its own stream has reorder
  // space, so a full stream never holds back another. Stream 0 of the fill
  // port keeps FILL_RESERVE beats that only fills may take.
  localparam int unsigned LANE_W = (ISSUE_LANES > 1) ? $clog2(ISSUE_LANES) : 1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [STREAM_W-1:0] stream_of(input logic [CLUSTER_W-1:0] cluster);
    return (STREAMS > 1) ? STREAM_W'(cluster >> PORT_SHIFT) : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic fits(input fetch_req_t req, input logic fill,
                                input logic [STREAMS-1:0][REORDER_IDX_W:0] free);
    logic [STREAM_W-1:0] stream;
    logic [REORDER_IDX_W+1:0] need;
    stream = stream_of(req.cluster);
    need   = (REORDER_IDX_W + 2)'(req.beats);
    if (!fill && (stream == '0)) begin
      need = need + (REORDER_IDX_W + 2)'(FILL_RESERVE);
    end
    return (REORDER_IDX_W + 2)'(free[stream_index(stream)]) >= need;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic                         ar_free;
  logic                         ar_pending;
  logic                         prefer_xlated;
  logic       [ISSUE_LANES-1:0] lane_fits;
  logic       [ISSUE_LANES-1:0] lane_ready;
  logic       [     LANE_W-1:0] lane_pointer;
  logic       [     LANE_W-1:0] lane_pick;
  logic                         lane_any;
  logic                         direct_fits;
  logic                         fill_fits;
  fetch_req_t                   fill_req;
  fetch_req_t                   pick_req;
  logic                         pick_translated;
  logic                         pick_epoch;
  logic                         pick_valid;
  logic       [   STREAM_W-1:0] pick_stream;
  logic                         take;
  logic                         take_fill;
  logic                         take_direct;
  logic                         take_xlated;

  always_comb begin
    fill_req       = '0;
    fill_req.kind  = CL_FILL;
    fill_req.addr  = fill_addr;
    fill_req.beats = REQ_BEATS_W'(1);
    fill_req.tag   = fill_tag;
    fill_req.last  = 1'b1;
  end

  assign fill_fits   = fits(fill_req, 1'b1, rob_free);
  assign direct_fits = fits(direct_req, 1'b0, rob_free);

  for (genvar j = 0; j < ISSUE_LANES; j++) begin : g_lane_fits
    assign lane_fits[j]  = fits(xlated_req[j], 1'b0, rob_free);
    assign lane_ready[j] = xlated_valid[j] && lane_fits[j];
  end

  // First ready lane at or after the pointer, else the first one overall
  always_comb begin
    logic found_upper;
    logic [LANE_W-1:0] upper;
    logic [LANE_W-1:0] lowest;
    found_upper = 1'b0;
    lane_any    = 1'b0;
    upper       = '0;
    lowest      = '0;
    for (int j = ISSUE_LANES - 1; j >= 0; j--) begin
      if (lane_ready[j]) begin
        lane_any = 1'b1;
        lowest   = LANE_W'(j);
        if (LANE_W'(j) >= lane_pointer) begin
          found_upper = 1'b1;
          upper       = LANE_W'(j);
        end
      end
    end
    lane_pick = found_upper ? upper : lowest;
  end

  always_comb begin
    take_fill       = 1'b0;
    take_direct     = 1'b0;
    take_xlated     = 1'b0;
    pick_req        = fill_req;
    pick_translated = 1'b0;
    pick_epoch      = 1'b0;
    pick_valid      = 1'b0;
    if (fill_valid && fill_fits) begin
      pick_valid = 1'b1;
      take_fill  = 1'b1;
    end else if (lane_any && (prefer_xlated || !direct_valid || !direct_fits)) begin
      pick_valid      = 1'b1;
      take_xlated     = 1'b1;
      pick_req        = xlated_req[lane_pick];
      pick_translated = xlated_xlate[lane_pick].translated;
      pick_epoch      = xlated_xlate[lane_pick].epoch;
    end else if (direct_valid && direct_fits) begin
      pick_valid  = 1'b1;
      take_direct = 1'b1;
      pick_req    = direct_req;
    end
    pick_stream = stream_of(pick_req.cluster);
  end

  assign take = rst_n && pick_valid && ar_free && (ids_free != '0);

  assign ids_busy = id_busy;
  assign ids_full = (ids_free == '0);
  assign rob_wait = !pick_valid && ((xlated_valid != '0) || direct_valid || fill_valid);

  assign fill_ready = take && take_fill;
  assign direct_ready = take && take_direct;
  for (genvar j = 0; j < ISSUE_LANES; j++) begin : g_lane_ready
    assign xlated_ready[j] = take && take_xlated && (lane_pick == LANE_W'(j));
  end

  // ==========================================================================
  // Reorder space per stream
  // ==========================================================================

  logic [STREAMS-1:0][STREAM_IDX_W-1:0] rob_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_tail      <= '0;
      prefer_xlated <= 1'b0;
      lane_pointer  <= '0;
      id_busy       <= '0;
      ids_used      <= '0;
      for (int s = 0; s < STREAMS; s++) begin
        rob_free[s] <= (REORDER_IDX_W + 1)'(STREAM_BEATS);
      end
    end else begin
      if (take && (take_direct || take_xlated)) begin
        prefer_xlated <= take_direct;
      end
      if (take && take_xlated) begin
        lane_pointer <= (32'(lane_pick) == ISSUE_LANES - 1) ? '0 : lane_pick + LANE_W'(1);
      end
      for (int s = 0; s < STREAMS; s++) begin
        rob_free[s] <= rob_free[s]
                     - ((take && (pick_stream == STREAM_W'(s))) ? (REORDER_IDX_W + 1)'(pick_req.beats) : '0)
                     + (REORDER_IDX_W + 1)'(rob_free_valid && (rob_free_stream == STREAM_W'(s)));
      end
      if (take) begin
        rob_tail[stream_index(
            pick_stream
        )] <= rob_tail[stream_index(
            pick_stream
        )] + STREAM_IDX_W'(pick_req.beats);
        id_busy[id_next] <= 1'b1;
      end
      if (id_free_valid) begin
        id_busy[id_free_id] <= 1'b0;
      end
      ids_used <= ids_used + USED_W'(take) - USED_W'(id_free_valid);
    end
  end

  if (BUS_READS != 0) begin : g_bus_reads
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_out <= '0;
      end else begin
        reads_out <= reads_out + ID_COUNT_W'(take) - ID_COUNT_W'(read_done_valid);
      end
    end
  end else begin : g_record_reads
    assign reads_out = ID_COUNT_W'(ids_used);
  end

  assign issue_valid        = take;
  assign issue_id           = id_next;
  assign issue_req          = pick_req;
  assign issue_translated   = pick_translated;
  assign issue_epoch        = pick_epoch;
  assign issue_stream       = pick_stream;
  assign issue_rob_base     = REORDER_IDX_W'(rob_tail[stream_index(pick_stream)]);
  assign key_issued_valid   = take && take_xlated && (pick_req.kind == CL_KEY);
  assign key_issued_cluster = pick_req.cluster;
  assign key_issued_run     = pick_req.run;

  // ==========================================================================
  // AXI read IDs
  // ==========================================================================

  // The memory returns the reads of one AXI ID in issue order. Each stream's
  // key reads take two IDs in turn and its value reads a third, so a stream's
  // release order is never held by a younger burst of the same kind.
  // Descriptors, queries and fills share the last ID. The read ID above
  // stays the index of the burst's record.
  logic [STREAMS-1:0] key_turn;
  logic [ORDER_W-1:0] order_next;

  always_comb begin
    case (pick_req.kind)
      CL_KEY:   order_next = ORDER_W'(3 * 32'(pick_stream)) + ORDER_W'(key_turn[stream_index(pick_stream)]);
      CL_VALUE: order_next = ORDER_W'(3 * 32'(pick_stream) + 2);
      default:  order_next = ORDER_W'(3 * STREAMS);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_turn <= '0;
    end else if (take && (pick_req.kind == CL_KEY)) begin
      key_turn[stream_index(pick_stream)] <= !key_turn[stream_index(pick_stream)];
    end
  end

  assign issue_order = order_next;

  // ==========================================================================
  // AR channel
  // ==========================================================================

  // The channel register and a skid entry form a full slice: issue waits only
  // on the registered skid flag, so m_axi_arready loads no more than the
  // enables of these two registers
  typedef struct packed {
    logic [READ_ID_W-1:0] id;
    logic [ADDR_W-1:0]    addr;
    logic [LEN_W-1:0]     len;
    client_e              kind;
    logic [STREAM_W-1:0]  stream;
    logic [ORDER_W-1:0]   order;
  } ar_entry_t;

  ar_entry_t ar_next;
  ar_entry_t ar_out;
  ar_entry_t ar_skid;
  logic      skid_valid;
  logic      ar_load;

  always_comb begin
    ar_next        = '0;
    ar_next.id     = id_next;
    ar_next.addr   = pick_req.addr;
    ar_next.len    = LEN_W'(pick_req.beats - REQ_BEATS_W'(1));
    ar_next.kind   = pick_req.kind;
    ar_next.stream = pick_stream;
    ar_next.order  = order_next;
  end

  assign ar_free = !skid_valid;
  assign ar_load = !ar_pending || m_axi_arready;

  // A translated burst in the skid entry was compared with the append table
  // when it was taken, but raises ARVALID only after the channel register is
  // accepted. The append intake takes no header while it waits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pending  <= 1'b0;
      skid_valid  <= 1'b0;
      skid_xlated <= 1'b0;
      ar_out      <= '0;
    end else begin
      if (ar_load) begin
        ar_pending  <= skid_valid || take;
        skid_valid  <= 1'b0;
        skid_xlated <= 1'b0;
        if (skid_valid) begin
          ar_out <= ar_skid;
        end else if (take) begin
          ar_out <= ar_next;
        end
      end else if (take) begin
        skid_valid  <= 1'b1;
        skid_xlated <= take_xlated;
      end
    end
  end

  // A taken request always finds the skid entry empty, so a skid write needs
  // no enable from the channel
  always_ff @(posedge clk) begin
    if (take) begin
      ar_skid <= ar_next;
    end
  end

  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  // The slice is cleared only at the first reset edge, so ARVALID is also
  // gated with rst_n to stay low from the cycle reset is asserted
  assign m_axi_arvalid = rst_n && ar_pending;
  assign m_axi_arid    = ar_out.id;
  assign m_axi_araddr  = ar_out.addr;
  assign m_axi_arlen   = ar_out.len;
  assign ar_kind       = ar_out.kind;
  assign ar_stream     = ar_out.stream;
  assign ar_order      = ar_out.order;

endmodule
