// ============================================================================
// bsk_kv_append_fv.sv : append table registration and clearing proof
// ============================================================================

module bsk_kv_append_fv
  import bsk_pkg::*;
#(
    parameter int unsigned ENTRIES   = 2,
    parameter bit          RESPONSES = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic              tvalid_in,
    input logic [DATA_W-1:0] tdata_in,
    input logic              tlast_in,
    input logic              awready_in,
    input logic              wready_in,
    input logic              bvalid_in,
    input logic [       1:0] bresp_in,
    input logic              req_ready_in,
    input logic              rsp_go_in,
    input logic              rsp_fault_in,
    input logic [ PPN_W-1:0] rsp_ppn_in,
    input logic              rsp_epoch_in,
    input logic              fault_ready_in
);

  // ==========================================================================
  // Reset once at the start
  // ==========================================================================

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !first_cycle);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  bsk_xlate_if xlate ();
  bsk_append_table_if #(.ENTRIES(ENTRIES)) table_out ();
  bsk_fault_if fault ();

  logic               awvalid;
  logic [WR_ID_W-1:0] awid;
  logic [ ADDR_W-1:0] awaddr;
  logic [  LEN_W-1:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic               wvalid;
  logic [ DATA_W-1:0] wdata;
  logic [ STRB_W-1:0] wstrb;
  logic               wlast;
  logic               bready;
  logic               tready;
  logic [       31:0] append_count;
  logic               bvalid;

  bsk_kv_append #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(tvalid_in),
      .s_axis_tready(tready),
      .s_axis_tdata (tdata_in),
      .s_axis_tlast (tlast_in),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready_in),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready_in),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bresp  (bresp_in),
      .xlate        (xlate),
      .table_out    (table_out),
      .fault        (fault),
      .append_count (append_count)
  );

  assign fault.ready = fault_ready_in;

  // ==========================================================================
  // Translator: answers in request order with the request's tag
  // ==========================================================================

  logic [1:0][7:0] tags;
  logic [1:0]      tag_count;
  logic            rsp_valid;

  assign xlate.req_ready = req_ready_in && (tag_count != 2'd2);
  assign xlate.rsp_valid = rsp_valid;
  assign xlate.rsp_tag   = tags[0];
  assign xlate.rsp_cause = rsp_fault_in ? FC_ENTRY_INVALID : FC_NONE;
  assign xlate.rsp_entry = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      tag_count <= '0;
    end else begin
      logic pop;
      logic push;
      logic [1:0] kept;
      pop  = rsp_valid && xlate.rsp_ready;
      push = xlate.req_valid && xlate.req_ready;
      kept = tag_count - 2'(pop);
      if (pop) begin
        rsp_valid <= 1'b0;
        tags[0]   <= tags[1];
      end
      if (push) begin
        tags[kept[1]||kept[0]] <= xlate.req_tag;
      end
      tag_count <= tag_count + 2'(push) - 2'(pop);
      if ((!rsp_valid || pop) && rsp_go_in && (kept != 2'd0)) begin
        rsp_valid       <= 1'b1;
        xlate.rsp_fault <= rsp_fault_in;
        xlate.rsp_ppn   <= rsp_ppn_in;
        xlate.rsp_epoch <= rsp_epoch_in;
      end
    end
  end

  // ==========================================================================
  // Memory responses
  // ==========================================================================

  // A response comes only after the address and the last data beat of its
  // burst
  logic [5:0] outstanding;
  logic [5:0] data_done;

  assign bvalid = bvalid_in && (outstanding != 0) && (data_done != 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      data_done   <= '0;
    end else begin
      outstanding <= outstanding + 6'(awvalid && awready_in) - 6'(bvalid && bready);
      data_done   <= data_done + 6'(wvalid && wready_in && wlast) - 6'(bvalid && bready);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Packet boundaries as the stream shows them
  logic               in_packet;
  logic               expect_entry;
  logic        [63:0] expect_kv_base;
  logic        [ 3:0] expect_sector;
  append_hdr_t        header;

  assign header = append_hdr_t'(tdata_in[$bits(append_hdr_t)-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet    <= 1'b0;
      expect_entry <= 1'b0;
    end else begin
      expect_entry <= 1'b0;
      if (tvalid_in && tready) begin
        in_packet <= !tlast_in;
        if (!in_packet && !tlast_in && (header.head_dim == 8'd64 || header.head_dim == 8'd128)
            && header.kv_base[11:0] == '0 && header.bt_base[5:0] == '0
            && header.token < 32'(MAX_CONTEXT)) begin
          expect_entry <= 1'b1;
          expect_kv_base <= header.kv_base;
          expect_sector  <= (header.head_dim == 8'd128) ? header.token[5:2]
                                                         : {1'b0, header.token[5:3]};
        end
      end
    end
  end

  logic last_answered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_answered <= 1'b0;
    end else begin
      last_answered <= bvalid && bready && (outstanding == 6'd1);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Registered, untranslated, at the edge that takes the header
      if (expect_entry) begin
        logic found;
        found = 1'b0;
        for (int e = 0; e < ENTRIES; e++) begin
          if (table_out.valid[e] && !table_out.translated[e]
              && table_out.kv_base[e] == expect_kv_base && table_out.sector[e] == expect_sector) begin
            found = 1'b1;
          end
        end
        assert (found);
      end

      // No append write is unanswered without a translated entry
      if (RESPONSES && outstanding != 0) begin
        assert ((table_out.valid & table_out.translated) != '0);
      end

      // The bound reaches a registered header, an answered write and a slot
      // cleared after the last answer
      cover (expect_entry);
      cover (bvalid && bready);
      cover (last_answered && table_out.valid == '0);
    end
  end

endmodule
