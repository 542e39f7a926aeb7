// ============================================================================
// bsk_append_intake.sv : append stream parser and header checks
// ============================================================================

module bsk_append_intake
  import bsk_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ENTRY_W = $clog2(ENTRIES),
    parameter int unsigned BEAT_W  = 3
) (
    input logic clk,
    input logic rst_n,

    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [DATA_W-1:0] s_axis_tdata,
    input  logic              s_axis_tlast,

    // Table slot at the tail
    input logic               slot_free,
    input logic [ENTRY_W-1:0] slot,

    // Translated read waiting in an AR skid entry
    input logic read_waiting,

    // Run hold, header accepted, and registered when well formed
    output logic        hold,
    output logic        header_take,
    output logic        alloc,
    output append_hdr_t alloc_header,

    // Packet beats into the buffer
    output logic                      beat_write,
    output logic [ENTRY_W+BEAT_W-1:0] beat_addr,
    output logic [        DATA_W-1:0] beat_data,

    // Packet end
    output logic               loaded,
    output logic               dropped,
    output logic [ENTRY_W-1:0] packet_slot,

    // APPEND_FORMAT record
    output logic       fault_valid,
    input  logic       fault_ready,
    output fault_rec_t fault_rec
);

  localparam logic [7:0] HEAD_DIM_64 = 8'd64;
  localparam logic [7:0] HEAD_DIM_128 = 8'd128;

  append_hdr_t               header;
  logic                      header_ok;
  logic                      take;
  logic                      active;
  logic                      discard;
  logic        [ BEAT_W-1:0] beat;
  logic        [ BEAT_W-1:0] last_beat;
  logic        [ENTRY_W-1:0] current_slot;
  logic        [       31:0] packet_tag;
  logic        [       31:0] packet_lpage;
  logic                      early_end;
  logic                      late_end;
  logic                      packet_end;
  logic                      raise_fault;
  logic        [       31:0] raise_tag;
  logic        [       31:0] raise_lpage;
  logic                      header_wait;
  logic                      last_next;
  logic                      armed;

  // ==========================================================================
  // Header checks
  // ==========================================================================

  assign header = append_hdr_t'(s_axis_tdata[$bits(append_hdr_t)-1:0]);

  assign header_ok = ((header.head_dim == HEAD_DIM_64) || (header.head_dim == HEAD_DIM_128))
                  && (header.kv_base[11:0] == '0)
                  && (header.bt_base[5:0] == '0)
                  && (header.token < 32'(MAX_CONTEXT));

  // ==========================================================================
  // Stream handshake
  // ==========================================================================

  // A beat that can end in a fault waits for room in the fault register, so
  // every beat is taken only when room exists.
  assign s_axis_tready = rst_n && !fault_valid && (active || discard || (slot_free && hold && armed));
  assign take = s_axis_tvalid && s_axis_tready;

  // ==========================================================================
  // Run hold
  // ==========================================================================

  // A run compared in one cycle raises ARVALID in the next at the earliest,
  // so runs are held from the cycle before a header can be taken. A header
  // waits for a cycle after one with the hold set and no translated read left
  // in an AR skid entry. The hold is also set while the last beat of a packet
  // is due, so that a header straight after it is taken at once.
  assign header_wait = s_axis_tvalid && !take && !active && !discard && slot_free && !fault_valid;
  assign last_next = active && !packet_end && ((beat + BEAT_W'(beat_write)) == last_beat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold  <= 1'b1;
      armed <= 1'b1;
    end else begin
      hold  <= header_wait || (take && s_axis_tlast) || last_next;
      armed <= hold && !read_waiting;
    end
  end

  assign header_take = take && !active && !discard;
  assign alloc = header_take && header_ok && !s_axis_tlast;
  assign alloc_header = header;

  assign beat_write = take && active;
  assign beat_addr = {current_slot, beat};
  assign beat_data = s_axis_tdata;

  assign early_end = beat_write && s_axis_tlast && (beat != last_beat);
  assign late_end = beat_write && !s_axis_tlast && (beat == last_beat);

  assign loaded = beat_write && s_axis_tlast && (beat == last_beat);
  assign dropped = early_end || late_end;
  assign packet_slot = current_slot;

  // Each register takes one select under its own enable. Nested branches
  // that load some of them would leave selects with an x default in the
  // equivalence reference.
  assign packet_end = beat_write && (s_axis_tlast || (beat == last_beat));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active    <= 1'b0;
      discard   <= 1'b0;
      beat      <= '0;
      last_beat <= '0;
    end else begin
      if (header_take || packet_end) begin
        active <= alloc;
      end
      if ((take && !active) || packet_end) begin
        discard <= packet_end ? late_end : !s_axis_tlast && (discard || !header_ok);
      end
      if (header_take || beat_write) begin
        beat <= header_take ? '0 : beat + BEAT_W'(1);
      end
      if (header_take) begin
        last_beat <= (header.head_dim == HEAD_DIM_128) ? BEAT_W'(7) : BEAT_W'(3);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_take) begin
      current_slot <= slot;
      packet_tag   <= header.tag;
      packet_lpage <= header.token >> 6;
    end
  end

  // ==========================================================================
  // APPEND_FORMAT record
  // ==========================================================================

  assign raise_fault = (header_take && !(header_ok && !s_axis_tlast)) || dropped;
  assign raise_tag   = header_take ? header.tag : packet_tag;
  assign raise_lpage = header_take ? (header.token >> 6) : packet_lpage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
      fault_rec   <= '0;
    end else begin
      if (fault_valid && fault_ready) begin
        fault_valid <= 1'b0;
      end
      if (raise_fault) begin
        fault_valid       <= 1'b1;
        fault_rec         <= '0;
        fault_rec.tag     <= raise_tag;
        fault_rec.cause   <= FC_APPEND_FORMAT;
        fault_rec.qid     <= 4'hF;
        fault_rec.source  <= FS_APPEND;
        fault_rec.cluster <= 8'hFF;
        fault_rec.lpage   <= raise_lpage;
      end
    end
  end

endmodule
