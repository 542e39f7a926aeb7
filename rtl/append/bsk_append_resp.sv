// ============================================================================
// bsk_append_resp.sv : append write responses and APPEND_WRITE records
// ============================================================================

module bsk_append_resp
  import bsk_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Packets handed to the writer, in issue order
    input logic               issue_take,
    input logic [ENTRY_W-1:0] issue_slot,

    input logic [ENTRIES-1:0]              slot_h128,
    input logic [ENTRIES-1:0][       31:0] slot_tag,
    input logic [ENTRIES-1:0][LPAGE_W-1:0] slot_lpage,
    input logic [ENTRIES-1:0][ ADDR_W-1:0] slot_key_addr,
    input logic [ENTRIES-1:0][ ADDR_W-1:0] slot_value_addr,
    input logic [ENTRIES-1:0][        3:0] slot_first_beats,

    input  logic       m_axi_bvalid,
    output logic       m_axi_bready,
    input  logic [1:0] m_axi_bresp,

    // Last response of a packet
    output logic               resp_last,
    output logic [ENTRY_W-1:0] resp_slot,

    output logic       fault_valid,
    input  logic       fault_ready,
    output fault_rec_t fault_rec
);

  localparam int unsigned RESPONSE_W = 4;

  // Every append write carries the same ID, so the responses return in issue
  // order and belong to the oldest packet whose writes are not all answered.
  logic [   ENTRIES-1:0][ENTRY_W-1:0] order;
  logic [   ENTRY_W-1:0]              order_wr;
  logic [   ENTRY_W-1:0]              order_rd;
  logic [RESPONSE_W-1:0]              resp_index;
  logic [RESPONSE_W-1:0]              resp_total;
  logic                               resp_split;
  logic                               resp_error_seen;
  logic                               b_take;
  logic                               b_error;
  logic [    ADDR_W-1:0]              resp_addr;

  assign resp_slot    = order[order_rd];
  assign resp_split   = slot_first_beats[resp_slot] != 4'(PLANES);
  assign resp_total   = resp_split ? RESPONSE_W'(PLANES + 2) : RESPONSE_W'(PLANES + 1);

  assign m_axi_bready = rst_n && !fault_valid;
  assign b_take       = m_axi_bvalid && m_axi_bready;
  assign b_error      = (m_axi_bresp == AXI_SLVERR) || (m_axi_bresp == AXI_DECERR);
  assign resp_last    = b_take && (resp_index == resp_total - RESPONSE_W'(1));

  // Address of the write being answered: the value bursts come first, then
  // the key planes in order
  always_comb begin
    logic [RESPONSE_W-1:0] value_bursts;
    logic [RESPONSE_W-1:0] plane;
    value_bursts = resp_split ? RESPONSE_W'(2) : RESPONSE_W'(1);
    plane        = resp_index - value_bursts;
    if (resp_index == '0) begin
      resp_addr = slot_value_addr[resp_slot];
    end else if (resp_index < value_bursts) begin
      resp_addr = slot_value_addr[resp_slot] + (ADDR_W'(slot_first_beats[resp_slot]) << 6);
    end else begin
      resp_addr = slot_key_addr[resp_slot] + (ADDR_W'(plane) << (slot_h128[resp_slot] ? 10 : 9));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr        <= '0;
      order_rd        <= '0;
      resp_index      <= '0;
      resp_error_seen <= 1'b0;
    end else begin
      if (issue_take) begin
        order_wr <= order_wr + ENTRY_W'(1);
      end
      if (b_take) begin
        resp_index <= resp_index + RESPONSE_W'(1);
        if (b_error) begin
          resp_error_seen <= 1'b1;
        end
      end
      if (resp_last) begin
        order_rd        <= order_rd + ENTRY_W'(1);
        resp_index      <= '0;
        resp_error_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_take) begin
      order[order_wr] <= issue_slot;
    end
  end

  // One APPEND_WRITE record per packet, for its first failed write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
      fault_rec   <= '0;
    end else begin
      if (fault_valid && fault_ready) begin
        fault_valid <= 1'b0;
      end
      if (b_take && b_error && !resp_error_seen) begin
        fault_valid       <= 1'b1;
        fault_rec         <= '0;
        fault_rec.tag     <= slot_tag[resp_slot];
        fault_rec.cause   <= FC_APPEND_WRITE;
        fault_rec.qid     <= 4'hF;
        fault_rec.source  <= FS_APPEND;
        fault_rec.cluster <= 8'hFF;
        fault_rec.address <= resp_addr;
        fault_rec.lpage   <= 32'(slot_lpage[resp_slot]);
      end
    end
  end

endmodule
