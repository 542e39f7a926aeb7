// ============================================================================
// bsk_kv_append_chk.sv : append stream, table and write channel assertions
// ============================================================================

module bsk_kv_append_chk
  import bsk_pkg::*;
#(
    parameter int unsigned ENTRIES    = 8,
    parameter int unsigned ENTRY_W    = 3,
    parameter int unsigned HOLD_LIMIT = 50000
) (
    input logic clk,
    input logic rst_n,

    input logic                      s_axis_tvalid,
    input logic                      s_axis_tready,
    input logic                      s_axis_tlast,
    input logic                      hold,
    input logic                      read_waiting,
    input logic                      last_due,
    input logic                      header_take,
    input logic                      alloc,
    input append_hdr_t               alloc_header,
    input logic        [ENTRY_W-1:0] tail,

    input logic [ENTRIES-1:0] live,
    input logic [ENTRIES-1:0] translated,
    input logic [ENTRIES-1:0] busy,
    input logic [ENTRIES-1:0] dropped,

    input logic               load_issue,
    input logic               fill_valid,
    input logic               issue_take,
    input logic [ENTRY_W-1:0] issue_ptr,
    input logic [        3:0] first_beats,

    input logic              awvalid,
    input logic              awready,
    input logic [ADDR_W-1:0] awaddr,
    input logic [ LEN_W-1:0] awlen,
    input logic              wvalid,
    input logic              wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic              wlast,
    input logic              bvalid,
    input logic              bready,

    input logic                     req_valid,
    input logic                     req_ready,
    input logic       [ ADDR_W-1:0] req_bt_base,
    input logic       [LPAGE_W-1:0] req_lpage,
    input logic                     fault_valid,
    input logic                     fault_ready,
    input fault_rec_t               fault_rec
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // Nothing is taken or offered in reset. Registered valids drop at the
  // first edge of reset.
  // The flag starts clear because the bench may start the unit from a
  // random state, where registers hold no reset value before the first edge.
  logic in_reset;

  initial in_reset = 1'b0;

  always @(posedge clk) begin
    in_reset <= !rst_n;
  end

  no_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n |-> !s_axis_tready && !bready && !req_valid);
  no_valid_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n && in_reset |-> !awvalid && !wvalid && !fault_valid);

  aw_hold :
  assert property (awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awlen));
  w_hold :
  assert property (wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ));
  req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      req_bt_base
  ) && $stable(
      req_lpage
  ));
  fault_hold :
  assert property (fault_valid && !fault_ready |=> fault_valid && $stable(fault_rec));

  // A header is taken only into a free slot, and a well-formed one is
  // registered, untranslated, at that edge
  header_slot_free :
  assert property (alloc |-> !busy[tail]);
  header_registered :
  assert property (alloc |=> live[$past(tail)] && !translated[$past(tail)]);
  alloc_is_header :
  assert property (alloc |-> header_take);

  // Runs are held in the cycle a header is taken and in the cycle before,
  // when no translated read waited in an AR skid entry. A run compared in
  // the cycle before raises ARVALID in the header's cycle at the earliest.
  header_held :
  assert property (header_take |-> hold && $past(hold) && !$past(read_waiting));

  // An idle stream holds no run, so the hold follows only an offered header,
  // the last beat of a packet, a last beat that is due, or reset. The sampled
  // reset in the antecedent skips the edge that ends reset, where the hold
  // still has its reset value.
  idle_not_held :
  assert property (rst_n && !s_axis_tvalid |=> !hold || last_due);

  // Packet buffer data is taken only for the read of the cycle before
  logic read_before;

  always @(posedge clk) begin
    read_before <= load_issue;
  end

  fill_after_read :
  assert property (fill_valid |-> read_before);

  // ==========================================================================
  // Writes per packet
  // ==========================================================================

  // The checker follows each packet's writes by its own count: 13 or 14
  // bursts and 24 data beats, addresses and responses in issue order.
  localparam int unsigned PACKET_BEATS = 2 * PLANES;

  logic        [ENTRIES-1:0][63:0] token_mask;
  logic        [ENTRIES-1:0][ 4:0] bursts_total;
  logic        [ENTRIES-1:0][ 4:0] bursts_sent;
  logic        [ENTRIES-1:0][ 4:0] bursts_answered;
  logic        [ENTRIES-1:0][ 4:0] beats_sent;
  int unsigned                     hold_cycles     [ENTRIES];
  int                              aw_order        [      $];
  int                              w_order         [      $];
  int                              b_order         [      $];
  int unsigned                     aw_beats        [      $];
  int unsigned                     w_count;

  function automatic logic [63:0] mask_of(input append_hdr_t header);
    if (header.head_dim == 8'd128) begin
      return 64'(16'hFFFF) << (16 * header.token[1:0]);
    end
    return 64'(8'hFF) << (8 * header.token[2:0]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_order.delete();
      w_order.delete();
      b_order.delete();
      aw_beats.delete();
      w_count = 0;
      for (int e = 0; e < ENTRIES; e++) begin
        bursts_total[e]    <= '0;
        bursts_sent[e]     <= '0;
        bursts_answered[e] <= '0;
        beats_sent[e]      <= '0;
        hold_cycles[e] = 0;
      end
    end else begin
      if (alloc) begin
        token_mask[tail]      <= mask_of(alloc_header);
        bursts_total[tail]    <= '0;
        bursts_sent[tail]     <= '0;
        bursts_answered[tail] <= '0;
        beats_sent[tail]      <= '0;
      end
      if (issue_take) begin
        bursts_total[issue_ptr] <= (first_beats == 4'(PLANES)) ? 5'd13 : 5'd14;
        aw_order.push_back(int'(issue_ptr));
        w_order.push_back(int'(issue_ptr));
        b_order.push_back(int'(issue_ptr));
      end

      if (awvalid && awready) begin
        if (aw_order.size() == 0) begin
          $error("bsk_kv_append_chk: write address with no packet issued");
        end else begin
          int e;
          e = aw_order[0];
          bursts_sent[e] <= bursts_sent[e] + 5'd1;
          aw_beats.push_back(int'(awlen) + 1);
          if (32'(bursts_sent[e]) + 1 == 32'(bursts_total[e]) || bursts_total[e] == 0) begin
            void'(aw_order.pop_front());
          end
        end
      end

      // Data beats carry only the token's bytes, and WLAST closes each burst
      // at the length of the matching address
      if (wvalid && wready) begin
        if (w_order.size() == 0) begin
          $error("bsk_kv_append_chk: write data with no packet issued");
        end else begin
          int e;
          e = w_order[0];
          if (wstrb != token_mask[e]) begin
            $error("bsk_kv_append_chk: strobes %h outside token mask %h", wstrb, token_mask[e]);
          end
          w_count++;
          if (aw_beats.size() != 0 && wlast != (w_count == aw_beats[0])) begin
            $error("bsk_kv_append_chk: wlast %0d on beat %0d of %0d", wlast, w_count, aw_beats[0]);
          end
          if (wlast) begin
            w_count = 0;
            if (aw_beats.size() != 0) void'(aw_beats.pop_front());
          end
          beats_sent[e] <= beats_sent[e] + 5'd1;
          if (32'(beats_sent[e]) + 1 == PACKET_BEATS) begin
            void'(w_order.pop_front());
          end
        end
      end

      if (bvalid && bready) begin
        if (b_order.size() == 0) begin
          $error("bsk_kv_append_chk: write response with no packet issued");
        end else begin
          int e;
          e = b_order[0];
          bursts_answered[e] <= bursts_answered[e] + 5'd1;
          if (bursts_answered[e] >= bursts_sent[e]) begin
            $error("bsk_kv_append_chk: response before its address for slot %0d", e);
          end
          if (32'(bursts_answered[e]) + 1 == 32'(bursts_total[e])) begin
            void'(b_order.pop_front());
          end
        end
      end

      for (int e = 0; e < ENTRIES; e++) begin
        hold_cycles[e] = live[e] ? hold_cycles[e] + 1 : 0;
        if (hold_cycles[e] > HOLD_LIMIT) begin
          $error("bsk_kv_append_chk: slot %0d held for %0d cycles", e, HOLD_LIMIT);
          hold_cycles[e] = 0;
        end
      end
    end
  end

  // A slot clears only when every write it issued has been answered, and a
  // packet that was written has all 24 of its beats out. The edge after reset
  // is skipped because reset itself clears every slot.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_slot
    clear_after_responses :
    assert property (!in_reset && $fell(
        live[e]
    ) |-> bursts_answered[e] == bursts_sent[e] &&
        (dropped[e] || bursts_answered[e] == bursts_total[e]));
    written_whole :
    assert property (!in_reset && $fell(
        live[e]
    ) && !dropped[e] |-> beats_sent[e] == 5'(PACKET_BEATS));
    no_write_when_clear :
    assert property (bursts_sent[e] != bursts_answered[e] |-> live[e]);
  end

  tlast_known :
  assert property (s_axis_tvalid && s_axis_tready |-> !$isunknown(s_axis_tlast));

endmodule

bind bsk_kv_append bsk_kv_append_chk #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W)
) u_kv_append_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .hold         (run_hold),
    .read_waiting (|read_waiting),
    .last_due     (u_intake.active && (u_intake.beat == u_intake.last_beat)),
    .header_take  (header_take),
    .alloc        (alloc),
    .alloc_header (alloc_header),
    .tail         (tail),
    .live         (live),
    .translated   (translated),
    .busy         (busy),
    .dropped      (dropped),
    .load_issue   (u_writer.load_issue),
    .fill_valid   (u_writer.fill_valid),
    .issue_take   (issue_take),
    .issue_ptr    (issue_ptr),
    .first_beats  (slot_first_beats[issue_ptr]),
    .awvalid      (m_axi_awvalid),
    .awready      (m_axi_awready),
    .awaddr       (m_axi_awaddr),
    .awlen        (m_axi_awlen),
    .wvalid       (m_axi_wvalid),
    .wready       (m_axi_wready),
    .wdata        (m_axi_wdata),
    .wstrb        (m_axi_wstrb),
    .wlast        (m_axi_wlast),
    .bvalid       (m_axi_bvalid),
    .bready       (m_axi_bready),
    .req_valid    (xlate.req_valid),
    .req_ready    (xlate.req_ready),
    .req_bt_base  (xlate.req_bt_base),
    .req_lpage    (xlate.req_lpage),
    .fault_valid  (fault.valid),
    .fault_ready  (fault.ready),
    .fault_rec    (fault.rec)
);
