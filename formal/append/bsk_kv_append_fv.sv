// ============================================================================
// bsk_kv_append_fv.sv : append table registration and clearing proof
// ============================================================================

module bsk_kv_append_fv
  import bsk_pkg::*;
#(
    parameter int unsigned ENTRIES    = 2,
    parameter bit          RESPONSES  = 1'b1,
    parameter bit          INVARIANTS = 1'b0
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
    input logic              fault_ready_in,
    input logic              read_waiting_in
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
      .read_waiting (read_waiting_in),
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

  // Run hold and AR skid entry of the cycle before, with reset taken as a
  // held cycle
  logic hold_before;
  logic waiting_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_before    <= 1'b1;
      waiting_before <= 1'b0;
    end else begin
      hold_before    <= table_out.offered;
      waiting_before <= read_waiting_in;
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

      // A header is taken only with runs held in its cycle and the one
      // before, and no translated read waiting for the AR channel before it
      if (tvalid_in && tready && !in_packet) begin
        assert (table_out.offered && hold_before && !waiting_before);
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

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam int unsigned SUM_W   = 8;

  function automatic logic [SUM_W-1:0] value_bursts(input logic [3:0] first_beats);
    return (first_beats == 4'(PLANES)) ? SUM_W'(1) : SUM_W'(2);
  endfunction

  function automatic logic [SUM_W-1:0] packet_writes(input logic [3:0] first_beats);
    return value_bursts(first_beats) + SUM_W'(PLANES);
  endfunction

  // Last beats of a value row still to be loaded from a plane on
  function automatic logic [SUM_W-1:0] value_lasts(input logic [3:0] first_beats,
                                                   input logic [3:0] plane);
    return ((first_beats != 4'(PLANES)) && (plane <= first_beats - 4'd1)) ? SUM_W'(2)
                                                                         : SUM_W'(1);
  endfunction

  // Table state
  logic [ENTRIES-1:0] busy;
  logic [ENTRIES-1:0] live;
  logic [ENTRIES-1:0] translated;
  logic [ENTRIES-1:0] dropped;
  logic [ENTRIES-1:0] loaded;
  logic [ENTRIES-1:0] requested;
  logic [ENTRIES-1:0] answered;
  logic [ENTRIES-1:0] lookup_passed;
  logic [ENTRIES-1:0] addressed;
  logic [ENTRIES-1:0] issue_passed;
  logic [ENTRIES-1:0] written;
  logic [ENTRIES-1:0][3:0] first_beats;
  logic [ENTRY_W-1:0] head;
  logic [ENTRY_W-1:0] tail;

  assign busy          = u_dut.busy;
  assign live          = u_dut.live;
  assign translated    = u_dut.translated;
  assign dropped       = u_dut.dropped;
  assign loaded        = u_dut.loaded;
  assign requested     = u_dut.requested;
  assign answered      = u_dut.answered;
  assign lookup_passed = u_dut.lookup_passed;
  assign addressed     = u_dut.addressed;
  assign issue_passed  = u_dut.issue_passed;
  assign written       = u_dut.written;
  assign first_beats   = u_dut.slot_first_beats;
  assign head          = u_dut.head;
  assign tail          = u_dut.tail;

  // Writer state
  logic               load_active;
  logic               load_key;
  logic               load_sel;
  logic [1:0]         load_beat;
  logic [1:0]         load_last;
  logic [ENTRY_W-1:0] load_slot;
  logic [3:0]         load_first_beats;
  logic               load_row_key;
  logic               fill_valid;
  logic               fill_sel;
  logic               fill_end;
  logic [1:0]         row_full;
  logic [1:0]         row_aw_done;
  logic [1:0]         row_w_done;
  logic [1:0]         row_key;
  logic [3:0]         row_first_beats;
  logic               aw_sel;
  logic [3:0]         aw_index;
  logic               w_sel;
  logic [3:0]         w_plane;

  assign load_active      = u_dut.u_writer.load_active;
  assign load_key         = u_dut.u_writer.load_key;
  assign load_sel         = u_dut.u_writer.load_sel;
  assign load_beat        = u_dut.u_writer.load_beat;
  assign load_last        = u_dut.u_writer.load_last;
  assign load_slot        = u_dut.u_writer.load_slot;
  assign load_first_beats = u_dut.u_writer.load_row.first_beats;
  assign load_row_key     = u_dut.u_writer.load_row.key;
  assign fill_valid       = u_dut.u_writer.fill_valid;
  assign fill_sel         = u_dut.u_writer.fill_sel;
  assign fill_end         = u_dut.u_writer.fill_end;
  assign row_full         = u_dut.u_writer.row_full;
  assign row_aw_done      = u_dut.u_writer.row_aw_done;
  assign row_w_done       = u_dut.u_writer.row_w_done;
  assign row_key[0]       = u_dut.u_writer.row[0].key;
  assign row_key[1]       = u_dut.u_writer.row[1].key;
  assign row_first_beats  = u_dut.u_writer.row[0].first_beats;
  assign aw_sel           = u_dut.u_writer.aw_sel;
  assign aw_index         = u_dut.u_writer.aw_index;
  assign w_sel            = u_dut.u_writer.w_sel;
  assign w_plane          = u_dut.u_writer.w_plane;

  // Packet of each row buffer and of the registered address and data beat
  logic [1:0][ENTRY_W-1:0] row_slot;
  logic      [ENTRY_W-1:0] aw_slot;
  logic      [ENTRY_W-1:0] w_slot;

  always_ff @(posedge clk) begin
    if (u_dut.u_writer.load_issue && (load_beat == '0)) begin
      row_slot[load_sel] <= load_slot;
    end
    if (u_dut.u_writer.aw_load) begin
      aw_slot <= row_slot[aw_sel];
    end
    if (u_dut.u_writer.w_load) begin
      w_slot <= row_slot[w_sel];
    end
  end

  // Rows that have started to load, and the most recent one
  logic [1:0] occupied;
  logic       newest;
  logic       oldest;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      occupied[b] = row_full[b] || (load_active && (load_sel == b[0]) && (load_beat != '0))
                 || (fill_valid && fill_end && (fill_sel == b[0]));
    end
    newest = (load_active && (load_beat != '0)) ? load_sel : !load_sel;
    oldest = !newest;
  end

  // Counts and ages
  logic [ENTRIES-1:0]              in_writes;
  logic [COUNT_W-1:0]              busy_count;
  logic [COUNT_W-1:0]              lookup_count;
  logic [COUNT_W-1:0]              issue_count;
  logic [COUNT_W-1:0]              write_count;
  logic [ENTRIES-1:0][COUNT_W-1:0] age;

  always_comb begin
    busy_count   = '0;
    lookup_count = '0;
    issue_count  = '0;
    write_count  = '0;
    for (int s = 0; s < ENTRIES; s++) begin
      in_writes[s] = busy[s] && issue_passed[s] && !dropped[s] && !written[s];
      age[s]       = COUNT_W'(ENTRY_W'(ENTRY_W'(s) - head));
      busy_count   = busy_count + COUNT_W'(busy[s]);
      lookup_count = lookup_count + COUNT_W'(busy[s] && lookup_passed[s]);
      issue_count  = issue_count + COUNT_W'(busy[s] && issue_passed[s]);
      write_count  = write_count + COUNT_W'(in_writes[s]);
    end
  end

  // Writes and last beats each packet still has to send
  logic [ENTRIES-1:0][SUM_W-1:0] aw_left;
  logic [ENTRIES-1:0][SUM_W-1:0] w_left;
  logic [SUM_W-1:0]              aw_sent;
  logic [SUM_W-1:0]              w_sent;

  always_comb begin
    aw_sent = '0;
    w_sent  = '0;
    for (int s = 0; s < ENTRIES; s++) begin
      aw_left[s] = '0;
      w_left[s]  = '0;
      if (awvalid && (aw_slot == ENTRY_W'(s))) begin
        aw_left[s] = aw_left[s] + SUM_W'(1);
      end
      if (wvalid && wlast && (w_slot == ENTRY_W'(s))) begin
        w_left[s] = w_left[s] + SUM_W'(1);
      end
      if (occupied[0] && (row_slot[0] == ENTRY_W'(s))) begin
        if (!row_aw_done[0]) begin
          aw_left[s] = aw_left[s] + value_bursts(row_first_beats)
                     - ((aw_sel == 1'b0) ? SUM_W'(aw_index) : SUM_W'(0));
        end
        if (!row_w_done[0]) begin
          w_left[s] = w_left[s]
                    + value_lasts(row_first_beats, (w_sel == 1'b0) ? w_plane : 4'd0);
        end
      end
      if (occupied[1] && (row_slot[1] == ENTRY_W'(s))) begin
        if (!row_aw_done[1]) begin
          aw_left[s] = aw_left[s] + SUM_W'(PLANES)
                     - ((aw_sel == 1'b1) ? SUM_W'(aw_index) : SUM_W'(0));
        end
        if (!row_w_done[1]) begin
          w_left[s] = w_left[s] + SUM_W'(PLANES)
                    - ((w_sel == 1'b1) ? SUM_W'(w_plane) : SUM_W'(0));
        end
      end
      if (load_active && (load_slot == ENTRY_W'(s))) begin
        if (!load_key && (load_beat == '0)) begin
          aw_left[s] = aw_left[s] + value_bursts(load_first_beats);
          w_left[s]  = w_left[s] + value_bursts(load_first_beats);
        end
        if (!load_key || (load_beat == '0)) begin
          aw_left[s] = aw_left[s] + SUM_W'(PLANES);
          w_left[s]  = w_left[s] + SUM_W'(PLANES);
        end
      end
      if (in_writes[s]) begin
        aw_sent = aw_sent + packet_writes(first_beats[s]) - aw_left[s];
        w_sent  = w_sent + packet_writes(first_beats[s]) - w_left[s];
      end
    end
  end

  // Packets in write order
  logic [ENTRY_W-1:0] order_rd;
  logic [ENTRY_W-1:0] order_wr;
  logic [ENTRY_W-1:0] oldest_write;
  logic [ENTRY_W-1:0] newest_write;

  assign order_rd     = u_dut.u_resp.order_rd;
  assign order_wr     = u_dut.u_resp.order_wr;
  assign oldest_write = u_dut.u_resp.order[order_rd];
  assign newest_write = u_dut.u_resp.order[ENTRY_W'(order_wr - ENTRY_W'(1))];

  always_comb begin
    if (INVARIANTS && rst_n) begin

      // Slot ring and its two walks
      assert (tail == ENTRY_W'(head + ENTRY_W'(busy_count)));
      assert (u_dut.lookup_ptr == ENTRY_W'(head + ENTRY_W'(lookup_count)));
      assert (u_dut.issue_ptr == ENTRY_W'(head + ENTRY_W'(issue_count)));
      for (int s = 0; s < ENTRIES; s++) begin
        assert (busy[s] == (age[s] < busy_count));
        if (busy[s]) begin
          assert (lookup_passed[s] == (age[s] < lookup_count));
          assert (issue_passed[s] == (age[s] < issue_count));
        end
      end

      // Slot flags
      for (int s = 0; s < ENTRIES; s++) begin
        assert (live[s] == (busy[s] && !dropped[s] && !written[s]));
        if (busy[s]) begin
          assert (!requested[s] || lookup_passed[s]);
          assert (!answered[s] || requested[s]);
          assert (!lookup_passed[s] || requested[s] || dropped[s]);
          assert (!translated[s] || answered[s]);
          assert (!addressed[s] || translated[s]);
          assert (!addressed[s] || ((first_beats[s] != '0) && (first_beats[s] <= 4'(PLANES))));
          assert (!issue_passed[s] || dropped[s] || (loaded[s] && addressed[s]));
          assert (!written[s] || (issue_passed[s] && !dropped[s]));
        end
      end

      // Translator model holds the lookups in flight, oldest first
      assert (tag_count <= 2'd2);
      assert (!rsp_valid || (tag_count != '0));
      if (tag_count == 2'd2) begin
        assert (age[ENTRY_W'(tags[0])] < age[ENTRY_W'(tags[1])]);
      end
      for (int i = 0; i < 2; i++) begin
        if (2'(i) < tag_count) begin
          assert (busy[ENTRY_W'(tags[i])] && requested[ENTRY_W'(tags[i])]
                  && !answered[ENTRY_W'(tags[i])]);
        end
      end
      for (int s = 0; s < ENTRIES; s++) begin
        if (busy[s] && requested[s] && !answered[s]) begin
          assert (((tag_count != '0) && (ENTRY_W'(tags[0]) == ENTRY_W'(s)))
                  || ((tag_count == 2'd2) && (ENTRY_W'(tags[1]) == ENTRY_W'(s))));
        end
      end

      // Address stages
      if (u_dut.a1_valid && busy[u_dut.a1_slot]) begin
        assert (translated[u_dut.a1_slot] && !addressed[u_dut.a1_slot]);
      end
      if (u_dut.a2_valid && busy[u_dut.a2_slot]) begin
        assert (translated[u_dut.a2_slot] && !addressed[u_dut.a2_slot]);
      end
      if (u_dut.a3_valid) begin
        assert ((u_dut.a3_first_beats != '0) && (u_dut.a3_first_beats <= 4'(PLANES)));
        if (busy[u_dut.a3_slot]) begin
          assert (translated[u_dut.a3_slot] && !addressed[u_dut.a3_slot]);
        end
      end
      assert (!(u_dut.a1_valid && u_dut.a2_valid && (u_dut.a1_slot == u_dut.a2_slot)));
      assert (!(u_dut.a1_valid && u_dut.a3_valid && (u_dut.a1_slot == u_dut.a3_slot)));
      assert (!(u_dut.a2_valid && u_dut.a3_valid && (u_dut.a2_slot == u_dut.a3_slot)));

      // Intake
      assert (in_packet == (u_dut.u_intake.active || u_dut.u_intake.discard));
      assert (u_dut.u_intake.armed == (hold_before && !waiting_before));
      assert (!(u_dut.u_intake.active && u_dut.u_intake.discard));
      if (u_dut.u_intake.active || u_dut.loaded_set) begin
        assert (u_dut.u_intake.current_slot == ENTRY_W'(tail - ENTRY_W'(1)));
        assert (busy[u_dut.u_intake.current_slot] || (busy == '0));
        assert (!loaded[u_dut.u_intake.current_slot]);
        assert (!busy[u_dut.u_intake.current_slot] || !issue_passed[u_dut.u_intake.current_slot]
                || dropped[u_dut.u_intake.current_slot]);
      end
      if (u_dut.loaded_set) begin
        assert (!u_dut.u_intake.active && !u_dut.u_intake.discard);
        assert (u_dut.loaded_slot == u_dut.u_intake.current_slot);
      end
      for (int s = 0; s < ENTRIES; s++) begin
        if (busy[s] && !((u_dut.u_intake.active || u_dut.loaded_set)
                         && (u_dut.u_intake.current_slot == ENTRY_W'(s)))) begin
          assert (loaded[s] || dropped[s]);
        end
      end

      // Write order
      assert (order_wr == ENTRY_W'(order_rd + ENTRY_W'(write_count)));
      for (int i = 0; i < ENTRIES; i++) begin
        if (COUNT_W'(i) < write_count) begin
          assert (in_writes[u_dut.u_resp.order[ENTRY_W'(order_rd + ENTRY_W'(i))]]);
        end
        if (COUNT_W'(i + 1) < write_count) begin
          assert (age[u_dut.u_resp.order[ENTRY_W'(order_rd + ENTRY_W'(i))]]
                  < age[u_dut.u_resp.order[ENTRY_W'(order_rd + ENTRY_W'(i + 1))]]);
        end
      end
      if (write_count == '0) begin
        assert (u_dut.u_resp.resp_index == '0);
      end else begin
        assert (SUM_W'(u_dut.u_resp.resp_index) < packet_writes(first_beats[oldest_write]));
      end

      // Row loader
      if (load_active) begin
        assert (load_sel == load_key);
        assert (load_row_key == load_key);
        assert (load_beat <= load_last);
        assert (in_writes[load_slot] && (load_slot == newest_write));
        assert (load_first_beats == first_beats[load_slot]);
      end else begin
        assert (!load_sel && (load_beat == '0));
      end
      if (fill_valid && !fill_end) begin
        assert (load_active && (fill_sel == load_sel) && (load_beat != '0));
      end
      if (fill_valid && fill_end) begin
        assert ((fill_sel != load_sel) && !row_full[fill_sel]);
      end
      if (load_active && (load_beat != '0)) begin
        assert (row_slot[load_sel] == load_slot);
      end
      if (load_active && load_key && occupied[0]) begin
        assert (row_slot[0] == load_slot);
      end
      if (load_active && !load_key && occupied[1]) begin
        assert (row_slot[1] != load_slot);
      end
      if (load_active && !load_key && (load_beat == '0) && occupied[0]) begin
        assert (row_slot[0] != load_slot);
      end
      if (load_active && load_key && (load_beat == '0) && occupied[1]) begin
        assert (row_slot[1] != load_slot);
      end

      // Row buffers: buffer 0 holds value rows and buffer 1 key rows
      for (int b = 0; b < 2; b++) begin
        assert (!row_aw_done[b] || row_full[b]);
        assert (!row_w_done[b] || row_full[b]);
        assert (!(row_aw_done[b] && row_w_done[b]));
        if (row_full[b]) begin
          assert (!(load_active && (load_sel == b[0]) && (load_beat != '0)));
          assert (!(fill_valid && (fill_sel == b[0])));
        end
        if (occupied[b]) begin
          assert (row_key[b] == b[0]);
          assert (in_writes[row_slot[b]]);
        end
      end
      if (occupied[0]) begin
        assert (row_first_beats == first_beats[row_slot[0]]);
      end
      if (occupied[0] && !(load_active && (load_slot == row_slot[0]))) begin
        assert (occupied[1] && (row_slot[1] == row_slot[0]));
      end
      if (occupied == 2'b11) begin
        if (row_slot[0] == row_slot[1]) begin
          assert (newest == 1'b1);
        end else begin
          assert (newest == 1'b0);
          assert (age[row_slot[1]] < age[row_slot[0]]);
        end
      end

      // Address and data walks over the rows in load order
      if (aw_index != '0) begin
        assert (row_full[aw_sel] && !row_aw_done[aw_sel]);
      end
      if (row_full[aw_sel] && !row_aw_done[aw_sel]) begin
        assert (SUM_W'(aw_index) < (aw_sel ? SUM_W'(PLANES) : value_bursts(row_first_beats)));
      end
      if (w_plane != '0) begin
        assert (row_full[w_sel] && !row_w_done[w_sel]);
      end
      assert (w_plane < 4'(PLANES));
      case (occupied)
        2'b00: begin
          assert (aw_sel == load_sel);
          assert (w_sel == load_sel);
        end
        2'b01, 2'b10: begin
          assert (aw_sel == (occupied[1] ^ row_aw_done[occupied[1]]));
          assert (w_sel == (occupied[1] ^ row_w_done[occupied[1]]));
        end
        default: begin
          assert (!row_aw_done[newest] || row_aw_done[oldest]);
          assert (!row_w_done[newest] || row_w_done[oldest]);
          assert (aw_sel == ((row_aw_done[oldest] && !row_aw_done[newest]) ? newest : oldest));
          assert (w_sel == ((row_w_done[oldest] && !row_w_done[newest]) ? newest : oldest));
        end
      endcase
      if (awvalid) begin
        assert (in_writes[aw_slot]);
      end
      if (wvalid) begin
        assert (in_writes[w_slot]);
      end
      if (awvalid && (aw_index != '0)) begin
        assert (aw_slot == row_slot[aw_sel]);
      end
      if (awvalid && (aw_index == '0) && occupied[!aw_sel] && row_aw_done[!aw_sel]) begin
        assert (aw_slot == row_slot[!aw_sel]);
      end
      if (wvalid && (w_plane != '0)) begin
        assert (w_slot == row_slot[w_sel]);
      end
      if (wvalid && (w_plane == '0) && occupied[!w_sel] && row_w_done[!w_sel]) begin
        assert (w_slot == row_slot[!w_sel]);
      end
      if (awvalid && (aw_index == '0) && occupied[aw_sel] && !row_aw_done[aw_sel]) begin
        assert ((aw_slot == row_slot[aw_sel]) == aw_sel);
      end
      if (wvalid && (w_plane == '0) && occupied[w_sel] && !row_w_done[w_sel]) begin
        assert ((w_slot == row_slot[w_sel]) == w_sel);
      end
      if (wvalid && !wlast) begin
        assert (!w_sel && row_full[0] && !row_w_done[0] && (w_plane != '0)
                && (w_slot == row_slot[0]));
      end

      // Writes sent, answered and still to come
      for (int s = 0; s < ENTRIES; s++) begin
        if (in_writes[s]) begin
          assert (aw_left[s] <= packet_writes(first_beats[s]));
          assert (w_left[s] <= packet_writes(first_beats[s]));
        end else begin
          assert (aw_left[s] == '0);
          assert (w_left[s] == '0);
        end
      end
      assert (SUM_W'(outstanding) + SUM_W'(u_dut.u_resp.resp_index) == aw_sent);
      assert (SUM_W'(data_done) + SUM_W'(u_dut.u_resp.resp_index) == w_sent);
      for (int s = 0; s < ENTRIES; s++) begin
        if (in_writes[s] && (ENTRY_W'(s) != oldest_write)) begin
          assert ((aw_left[oldest_write] == '0) || (aw_left[s] == packet_writes(first_beats[s])));
          assert ((w_left[oldest_write] == '0) || (w_left[s] == packet_writes(first_beats[s])));
        end
      end
    end
  end

endmodule
