// ============================================================================
// bsk_wr_arb.sv : burst arbiter of writeback and append writes
// ============================================================================

module bsk_wr_arb
  import bsk_pkg::*;
#(
    parameter logic        [WR_ID_W-1:0] APPEND_ID   = WR_ID_W'(WR_IDS - 1),
    parameter int unsigned               ORDER_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // ==========================================================================
    // Writeback
    // ==========================================================================
    input  logic               wb_awvalid,
    output logic               wb_awready,
    input  logic [WR_ID_W-1:0] wb_awid,
    input  logic [ ADDR_W-1:0] wb_awaddr,
    input  logic [  LEN_W-1:0] wb_awlen,
    input  logic [        2:0] wb_awsize,
    input  logic [        1:0] wb_awburst,
    input  logic [        3:0] wb_awcache,
    input  logic [        2:0] wb_awprot,
    input  logic               wb_wvalid,
    output logic               wb_wready,
    input  logic [ DATA_W-1:0] wb_wdata,
    input  logic [ STRB_W-1:0] wb_wstrb,
    input  logic               wb_wlast,
    output logic               wb_bvalid,
    input  logic               wb_bready,

    // ==========================================================================
    // Append unit
    // ==========================================================================
    input  logic               ap_awvalid,
    output logic               ap_awready,
    input  logic [WR_ID_W-1:0] ap_awid,
    input  logic [ ADDR_W-1:0] ap_awaddr,
    input  logic [  LEN_W-1:0] ap_awlen,
    input  logic [        2:0] ap_awsize,
    input  logic [        1:0] ap_awburst,
    input  logic [        3:0] ap_awcache,
    input  logic [        2:0] ap_awprot,
    input  logic               ap_wvalid,
    output logic               ap_wready,
    input  logic [ DATA_W-1:0] ap_wdata,
    input  logic [ STRB_W-1:0] ap_wstrb,
    input  logic               ap_wlast,
    output logic               ap_bvalid,
    input  logic               ap_bready,

    // ==========================================================================
    // Shared write master
    // ==========================================================================
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output logic [WR_ID_W-1:0] m_axi_awid,
    output logic [ ADDR_W-1:0] m_axi_awaddr,
    output logic [  LEN_W-1:0] m_axi_awlen,
    output logic [        2:0] m_axi_awsize,
    output logic [        1:0] m_axi_awburst,
    output logic [        3:0] m_axi_awcache,
    output logic [        2:0] m_axi_awprot,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    output logic [ DATA_W-1:0] m_axi_wdata,
    output logic [ STRB_W-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    input  logic [WR_ID_W-1:0] m_axi_bid
);

  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  // ==========================================================================
  // Address channel
  // ==========================================================================

  // The writeback is source 0 and the append unit source 1. A taken address
  // waits in a slice of the channel register and a skid entry, so that the
  // m_axi_aw* outputs and both sources' ready come from registers and
  // m_axi_awready loads only the enables of the slice.
  typedef struct packed {
    logic               owner;
    logic [WR_ID_W-1:0] id;
    logic [ADDR_W-1:0]  addr;
    logic [LEN_W-1:0]   len;
    logic [2:0]         size;
    logic [1:0]         burst;
    logic [3:0]         cache;
    logic [2:0]         prot;
  } aw_entry_t;

  aw_entry_t aw_next;
  aw_entry_t aw_out;
  aw_entry_t aw_skid;
  logic      aw_pending;
  logic      skid_valid;
  logic      aw_free;
  logic      aw_load;
  logic      last_owner;
  logic      pick;
  logic      offer;
  logic      take;
  logic      order_full;
  logic      aw_take;

  always_comb begin
    if (wb_awvalid && ap_awvalid) begin
      pick = !last_owner;
    end else begin
      pick = ap_awvalid;
    end
  end

  assign aw_free    = !skid_valid;
  assign offer      = pick ? ap_awvalid : wb_awvalid;
  assign wb_awready = rst_n && aw_free && !pick;
  assign ap_awready = rst_n && aw_free && pick;
  assign take       = rst_n && aw_free && offer;

  always_comb begin
    if (pick) begin
      aw_next = '{
          owner: 1'b1,
          id: ap_awid,
          addr: ap_awaddr,
          len: ap_awlen,
          size: ap_awsize,
          burst: ap_awburst,
          cache: ap_awcache,
          prot: ap_awprot
      };
    end else begin
      aw_next = '{
          owner: 1'b0,
          id: wb_awid,
          addr: wb_awaddr,
          len: wb_awlen,
          size: wb_awsize,
          burst: wb_awburst,
          cache: wb_awcache,
          prot: wb_awprot
      };
    end
  end

  // The registers below test offer where reset or the skid entry has already
  // decided the branch. With take there, whose terms repeat those conditions,
  // synthesis writes the branches as an exclusive select with an x default,
  // and the glue's equivalence reference must hold no x.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_owner <= 1'b1;
    end else if (aw_free && offer) begin
      last_owner <= pick;
    end
  end

  // The order table is written when the address leaves on m_axi_aw*, so the
  // slice's valid is held back while the table is full. The table fills only
  // at such a handshake, so a valid once shown stays up until it is taken.
  assign m_axi_awvalid = rst_n && aw_pending && !order_full;
  assign aw_take       = m_axi_awvalid && m_axi_awready;
  assign aw_load       = !aw_pending || aw_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      skid_valid <= 1'b0;
      aw_out     <= '0;
    end else begin
      if (aw_load) begin
        aw_pending <= skid_valid || take;
        skid_valid <= 1'b0;
        if (skid_valid) begin
          aw_out <= aw_skid;
        end else if (offer) begin
          aw_out <= aw_next;
        end
      end else if (take) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // A taken address always finds the skid entry empty
  always_ff @(posedge clk) begin
    if (take) begin
      aw_skid <= aw_next;
    end
  end

  assign m_axi_awid    = aw_out.id;
  assign m_axi_awaddr  = aw_out.addr;
  assign m_axi_awlen   = aw_out.len;
  assign m_axi_awsize  = aw_out.size;
  assign m_axi_awburst = aw_out.burst;
  assign m_axi_awcache = aw_out.cache;
  assign m_axi_awprot  = aw_out.prot;

  // ==========================================================================
  // Data channel
  // ==========================================================================

  // Data follows the granted addresses in order, one whole burst at a time
  logic [ORDER_DEPTH-1:0] order;
  logic [    ORDER_W-1:0] order_wr;
  logic [    ORDER_W-1:0] order_rd;
  logic [      ORDER_W:0] order_count;
  logic                   order_any;
  logic                   w_owner;
  logic                   w_last_take;

  assign order_full   = order_count == (ORDER_W + 1)'(ORDER_DEPTH);
  assign order_any    = order_count != '0;
  assign w_owner      = order[order_rd];

  assign m_axi_wvalid = rst_n && order_any && (w_owner ? ap_wvalid : wb_wvalid);
  assign wb_wready    = order_any && !w_owner && m_axi_wready;
  assign ap_wready    = order_any && w_owner && m_axi_wready;
  assign m_axi_wdata  = w_owner ? ap_wdata : wb_wdata;
  assign m_axi_wstrb  = w_owner ? ap_wstrb : wb_wstrb;
  assign m_axi_wlast  = w_owner ? ap_wlast : wb_wlast;
  assign w_last_take  = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr    <= '0;
      order_rd    <= '0;
      order_count <= '0;
    end else begin
      if (aw_take) begin
        order_wr <= order_wr + ORDER_W'(1);
      end
      if (w_last_take) begin
        order_rd <= order_rd + ORDER_W'(1);
      end
      order_count <= order_count + (ORDER_W + 1)'(aw_take) - (ORDER_W + 1)'(w_last_take);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      order[order_wr] <= aw_out.owner;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Ready is high only when both sources can take a response, so that it
  // does not depend on the response ID. Each source sees a response only in
  // a cycle where the other one is ready too.
  logic to_append;

  assign to_append    = m_axi_bid == APPEND_ID;
  assign wb_bvalid    = m_axi_bvalid && !to_append && ap_bready;
  assign ap_bvalid    = m_axi_bvalid && to_append && wb_bready;
  assign m_axi_bready = rst_n && wb_bready && ap_bready;

endmodule
