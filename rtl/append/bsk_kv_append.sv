// ============================================================================
// bsk_kv_append.sv : KV append unit with its in-flight packet table
// ============================================================================

module bsk_kv_append
  import bsk_pkg::*;
#(
    parameter int unsigned               ENTRIES    = 8,
    parameter logic        [WR_ID_W-1:0] WRITE_ID   = WR_ID_W'(WR_IDS - 1),
    parameter int unsigned               READ_PORTS = 1
) (
    input logic clk,
    input logic rst_n,

    // ==========================================================================
    // AXI4-Stream append slave
    // ==========================================================================
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [DATA_W-1:0] s_axis_tdata,
    input  logic              s_axis_tlast,

    // ==========================================================================
    // Append writes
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
    input  logic [        1:0] m_axi_bresp,

           bsk_xlate_if.sched                xlate,
           bsk_append_table_if.append        table_out,
    input  logic                      [READ_PORTS-1:0] read_waiting,
           bsk_fault_if.src                  fault,
    output logic                      [31:0] append_count
);

  localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned BUFFER_W = ENTRY_W + BEAT_W;
  localparam int unsigned RELEASE_W = ENTRY_W + 2;
  localparam int unsigned UPPER_W = ADDR_W - 12;

  localparam logic [2:0] AXI_SIZE_64 = 3'd6;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;

  // ==========================================================================
  // Packet table
  // ==========================================================================

  // Slots are taken at the tail in header order and retired at the head in
  // the same order. Every later step visits the slots in that order too.
  logic        [ ENTRIES-1:0]              busy;
  logic        [ ENTRIES-1:0]              live;
  logic        [ ENTRIES-1:0]              translated;
  logic        [ ENTRIES-1:0]              dropped;
  logic        [ ENTRIES-1:0]              loaded;
  logic        [ ENTRIES-1:0]              requested;
  logic        [ ENTRIES-1:0]              answered;
  logic        [ ENTRIES-1:0]              lookup_passed;
  logic        [ ENTRIES-1:0]              addressed;
  logic        [ ENTRIES-1:0]              issue_passed;
  logic        [ ENTRIES-1:0]              written;
  logic        [ ENTRIES-1:0]              slot_epoch;

  logic        [ ENTRIES-1:0][ ADDR_W-1:0] slot_bt_base;
  logic        [ ENTRIES-1:0][ ADDR_W-1:0] slot_kv_base;
  logic        [ ENTRIES-1:0][LPAGE_W-1:0] slot_lpage;
  logic        [ ENTRIES-1:0][        5:0] slot_page_token;
  logic        [ ENTRIES-1:0][       31:0] slot_bt_length;
  logic        [ ENTRIES-1:0][       31:0] slot_tag;
  logic        [ ENTRIES-1:0][        7:0] slot_tenant;
  logic        [ ENTRIES-1:0]              slot_h128;
  logic        [ ENTRIES-1:0][        3:0] slot_sector;
  logic        [ ENTRIES-1:0][  PPN_W-1:0] slot_ppn;
  logic        [ ENTRIES-1:0][ ADDR_W-1:0] slot_key_addr;
  logic        [ ENTRIES-1:0][ ADDR_W-1:0] slot_value_addr;
  logic        [ ENTRIES-1:0][        3:0] slot_first_beats;

  logic        [ ENTRY_W-1:0]              tail;
  logic        [ ENTRY_W-1:0]              head;
  logic        [ ENTRY_W-1:0]              lookup_ptr;
  logic        [ ENTRY_W-1:0]              issue_ptr;

  // ==========================================================================
  // Intake and packet buffer
  // ==========================================================================

  logic                                    run_hold;
  logic                                    header_take;
  logic                                    alloc;
  // Reserved header bytes are not read
  // verilator lint_off UNUSEDSIGNAL
  append_hdr_t                             alloc_header;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    beat_write;
  logic        [BUFFER_W-1:0]              beat_addr;
  logic        [  DATA_W-1:0]              beat_data;
  logic                                    packet_loaded;
  logic                                    packet_dropped;
  logic        [ ENTRY_W-1:0]              packet_slot;
  logic                                    loaded_set;
  logic        [ ENTRY_W-1:0]              loaded_slot;
  logic                                    format_valid;
  logic                                    format_ready;
  fault_rec_t                              format_rec;

  bsk_append_intake #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .BEAT_W (BEAT_W)
  ) u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .slot_free    (!busy[tail]),
      .slot         (tail),
      .read_waiting (|read_waiting),
      .hold         (run_hold),
      .header_take   (header_take),
      .alloc        (alloc),
      .alloc_header (alloc_header),
      .beat_write   (beat_write),
      .beat_addr    (beat_addr),
      .beat_data    (beat_data),
      .loaded       (packet_loaded),
      .dropped      (packet_dropped),
      .packet_slot  (packet_slot),
      .fault_valid  (format_valid),
      .fault_ready  (format_ready),
      .fault_rec    (format_rec)
  );

  logic                buffer_read;
  logic [BUFFER_W-1:0] buffer_addr;
  logic [  DATA_W-1:0] buffer_data;

  bsk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(ENTRIES << BEAT_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (beat_write),
      .wr_addr(beat_addr),
      .wr_data(beat_data),
      .rd_en  (buffer_read),
      .rd_addr(buffer_addr),
      .rd_data(buffer_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_count <= '0;
    end else if (header_take) begin
      append_count <= append_count + 32'd1;
    end
  end

  // ==========================================================================
  // Lookup requests
  // ==========================================================================

  logic lookup_skip;
  logic lookup_take;
  logic lookup_offered;

  // A request once offered stays up until taken, even when its packet is
  // dropped meanwhile, because the valid of a handshake must not fall back
  assign lookup_skip = busy[lookup_ptr] && !lookup_passed[lookup_ptr] && dropped[lookup_ptr]
                    && !lookup_offered;
  assign lookup_take = xlate.req_valid && xlate.req_ready;

  assign xlate.req_valid = rst_n && busy[lookup_ptr] && !lookup_passed[lookup_ptr]
                        && (!dropped[lookup_ptr] || lookup_offered);
  assign xlate.req_cluster = '0;
  assign xlate.req_bt_base = slot_bt_base[lookup_ptr];
  assign xlate.req_lpage = slot_lpage[lookup_ptr];
  assign xlate.req_bt_length = slot_bt_length[lookup_ptr];
  assign xlate.req_tenant = slot_tenant[lookup_ptr];

  always_comb begin
    xlate.req_tag              = '0;
    xlate.req_tag[ENTRY_W-1:0] = lookup_ptr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_ptr     <= '0;
      lookup_offered <= 1'b0;
    end else begin
      lookup_offered <= xlate.req_valid && !xlate.req_ready;
      if (lookup_take || lookup_skip) begin
        lookup_ptr <= lookup_ptr + ENTRY_W'(1);
      end
    end
  end

  // ==========================================================================
  // Lookup responses
  // ==========================================================================

  logic                     xlate_fault_valid;
  logic                     xlate_fault_ready;
  fault_rec_t               xlate_fault_rec;
  logic                     rsp_take;
  logic       [ENTRY_W-1:0] rsp_slot;
  logic                     rsp_gone;
  logic                     rsp_good;
  logic                     rsp_release;

  assign xlate.rsp_ready = rst_n && !xlate_fault_valid;
  assign rsp_take        = xlate.rsp_valid && xlate.rsp_ready;
  assign rsp_slot        = ENTRY_W'(xlate.rsp_tag);

  // A packet dropped by its format before or as its lookup returns only
  // gives the epoch count back
  assign rsp_gone        = dropped[rsp_slot] || (packet_dropped && (packet_slot == rsp_slot));
  assign rsp_good        = rsp_take && !xlate.rsp_fault && !rsp_gone;
  assign rsp_release     = rsp_take && (xlate.rsp_fault || rsp_gone);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xlate_fault_valid <= 1'b0;
      xlate_fault_rec   <= '0;
    end else begin
      if (xlate_fault_valid && xlate_fault_ready) begin
        xlate_fault_valid <= 1'b0;
      end
      if (rsp_take && xlate.rsp_fault && !rsp_gone) begin
        xlate_fault_valid       <= 1'b1;
        xlate_fault_rec         <= '0;
        xlate_fault_rec.tag     <= slot_tag[rsp_slot];
        xlate_fault_rec.cause   <= FC_APPEND_XLATE;
        xlate_fault_rec.qid     <= 4'hF;
        xlate_fault_rec.source  <= FS_APPEND;
        xlate_fault_rec.cluster <= 8'hFF;
        xlate_fault_rec.address <= slot_bt_base[rsp_slot] + (ADDR_W'(slot_lpage[rsp_slot]) << 2);
        xlate_fault_rec.lpage   <= 32'(slot_lpage[rsp_slot]);
        xlate_fault_rec.entry   <= xlate.rsp_entry;
      end
    end
  end

  // ==========================================================================
  // Write addresses
  // ==========================================================================

  // Page base in 4 KiB units: ppn * 192 * H / 4096 is 3 * ppn at H = 64 and
  // 6 * ppn at H = 128. Three stages keep each add alone in its cycle.
  logic               a1_valid;
  logic [ENTRY_W-1:0] a1_slot;
  logic [  PPN_W+1:0] a1_triple;
  logic               a2_valid;
  logic [ENTRY_W-1:0] a2_slot;
  logic [UPPER_W-1:0] a2_page;
  logic [       14:0] a2_value_offset;
  logic               a3_valid;
  logic [ENTRY_W-1:0] a3_slot;
  logic [ ADDR_W-1:0] a3_key_addr;
  logic [ ADDR_W-1:0] a3_value_addr;
  logic [        3:0] a3_first_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
      a2_valid <= 1'b0;
      a3_valid <= 1'b0;
    end else begin
      a1_valid <= rsp_good;
      a2_valid <= a1_valid;
      a3_valid <= a2_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [14:0] value_offset;
    logic [ 6:0] to_boundary;
    a1_slot <= rsp_slot;
    a1_triple <= (PPN_W + 2)'(xlate.rsp_ppn) + ((PPN_W + 2)'(xlate.rsp_ppn) << 1);

    a2_slot <= a1_slot;
    a2_page <= slot_kv_base[a1_slot][ADDR_W-1:12]
             + (UPPER_W'(a1_triple) << (slot_h128[a1_slot] ? 1 : 0));
    if (slot_h128[a1_slot]) begin
      value_offset = 15'd12288 + (15'(slot_sector[a1_slot]) << 9) + (15'(slot_sector[a1_slot]) << 8);
    end else begin
      value_offset = 15'd6144 + (15'(slot_sector[a1_slot]) << 9) + (15'(slot_sector[a1_slot]) << 8);
    end
    a2_value_offset <= value_offset;

    // The 12 value planes are split where they cross 4 KiB
    to_boundary = 7'd64 - 7'(a2_value_offset[11:6]);
    a3_slot        <= a2_slot;
    a3_key_addr    <= {a2_page, 12'(slot_sector[a2_slot]) << 6};
    a3_value_addr  <= {a2_page + UPPER_W'(a2_value_offset[14:12]), a2_value_offset[11:0]};
    a3_first_beats <= (to_boundary < 7'(PLANES)) ? 4'(to_boundary) : 4'(PLANES);
  end

  // ==========================================================================
  // Write issue
  // ==========================================================================

  logic       packet_ready;
  logic       issue_take;
  logic       issue_skip;
  logic [2:0] issue_position;

  assign issue_skip = busy[issue_ptr] && !issue_passed[issue_ptr] && dropped[issue_ptr];
  assign issue_take = busy[issue_ptr] && !issue_passed[issue_ptr] && !dropped[issue_ptr]
                   && loaded[issue_ptr] && addressed[issue_ptr] && packet_ready;

  // Token position within its sector
  assign issue_position = slot_h128[issue_ptr] ? {1'b0, slot_page_token[issue_ptr][1:0]}
                                               : slot_page_token[issue_ptr][2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr <= '0;
    end else if (issue_take || issue_skip) begin
      issue_ptr <= issue_ptr + ENTRY_W'(1);
    end
  end

  bsk_append_writer #(
      .ENTRIES (ENTRIES),
      .ENTRY_W (ENTRY_W),
      .BEAT_W  (BEAT_W),
      .WRITE_ID(WRITE_ID)
  ) u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .packet_valid      (issue_take),
      .packet_ready      (packet_ready),
      .packet_slot       (issue_ptr),
      .packet_h128       (slot_h128[issue_ptr]),
      .packet_position   (issue_position),
      .packet_key_addr   (slot_key_addr[issue_ptr]),
      .packet_value_addr (slot_value_addr[issue_ptr]),
      .packet_first_beats(slot_first_beats[issue_ptr]),
      .buffer_read       (buffer_read),
      .buffer_addr       (buffer_addr),
      .buffer_data       (buffer_data),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast)
  );

  assign m_axi_awsize  = AXI_SIZE_64;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic                     resp_last;
  logic       [ENTRY_W-1:0] resp_slot;
  logic                     write_fault_valid;
  logic                     write_fault_ready;
  fault_rec_t               write_fault_rec;

  bsk_append_resp #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) u_resp (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_take      (issue_take),
      .issue_slot      (issue_ptr),
      .slot_h128       (slot_h128),
      .slot_tag        (slot_tag),
      .slot_lpage      (slot_lpage),
      .slot_key_addr   (slot_key_addr),
      .slot_value_addr (slot_value_addr),
      .slot_first_beats(slot_first_beats),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bresp     (m_axi_bresp),
      .resp_last       (resp_last),
      .resp_slot       (resp_slot),
      .fault_valid     (write_fault_valid),
      .fault_ready     (write_fault_ready),
      .fault_rec       (write_fault_rec)
  );

  // ==========================================================================
  // Slot state
  // ==========================================================================

  logic retire;
  logic drop_release;

  // A slot retires once both walks have passed it, its lookup has returned
  // and its writes are answered
  assign retire = busy[head] && lookup_passed[head] && issue_passed[head]
               && (!requested[head] || answered[head])
               && (dropped[head] || written[head]);

  // The stream handshake reaches the loaded bits one cycle late, to keep
  // s_axis_tvalid off the slot decode. A loaded slot cannot retire or be
  // reallocated before its writes issue, so the late set is never lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_set <= 1'b0;
    end else begin
      loaded_set <= packet_loaded;
    end
  end

  // The packet slot is a register that cannot change in a last-beat cycle,
  // so it is copied every cycle, without the handshake as an enable
  always_ff @(posedge clk) begin
    loaded_slot <= packet_slot;
  end

  assign drop_release = packet_dropped && answered[packet_slot] && !dropped[packet_slot]
                     && !(rsp_take && (rsp_slot == packet_slot));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy          <= '0;
      live          <= '0;
      translated    <= '0;
      dropped       <= '0;
      loaded        <= '0;
      requested     <= '0;
      answered      <= '0;
      lookup_passed <= '0;
      addressed     <= '0;
      issue_passed  <= '0;
      written       <= '0;
      slot_epoch    <= '0;
      tail          <= '0;
      head          <= '0;
    end else begin
      if (alloc) begin
        busy[tail]          <= 1'b1;
        live[tail]          <= 1'b1;
        translated[tail]    <= 1'b0;
        dropped[tail]       <= 1'b0;
        loaded[tail]        <= 1'b0;
        requested[tail]     <= 1'b0;
        answered[tail]      <= 1'b0;
        lookup_passed[tail] <= 1'b0;
        addressed[tail]     <= 1'b0;
        issue_passed[tail]  <= 1'b0;
        written[tail]       <= 1'b0;
        tail                <= tail + ENTRY_W'(1);
      end
      if (lookup_take) begin
        requested[lookup_ptr]     <= 1'b1;
        lookup_passed[lookup_ptr] <= 1'b1;
      end
      if (lookup_skip) begin
        lookup_passed[lookup_ptr] <= 1'b1;
      end
      if (rsp_take) begin
        answered[rsp_slot]   <= 1'b1;
        slot_epoch[rsp_slot] <= xlate.rsp_epoch;
        if (rsp_good) begin
          translated[rsp_slot] <= 1'b1;
        end
        if (xlate.rsp_fault) begin
          dropped[rsp_slot] <= 1'b1;
          live[rsp_slot]    <= 1'b0;
        end
      end
      if (a3_valid) begin
        addressed[a3_slot] <= 1'b1;
      end
      if (loaded_set) begin
        loaded[loaded_slot] <= 1'b1;
      end
      if (packet_dropped) begin
        dropped[packet_slot] <= 1'b1;
        live[packet_slot]    <= 1'b0;
      end
      if (issue_take || issue_skip) begin
        issue_passed[issue_ptr] <= 1'b1;
      end
      if (resp_last) begin
        written[resp_slot] <= 1'b1;
        live[resp_slot]    <= 1'b0;
      end
      if (retire) begin
        busy[head] <= 1'b0;
        head       <= head + ENTRY_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      slot_bt_base[tail] <= alloc_header.bt_base;
      slot_kv_base[tail] <= alloc_header.kv_base;
      slot_lpage[tail] <= alloc_header.token[TOKEN_W-1:6];
      slot_page_token[tail] <= alloc_header.token[5:0];
      slot_bt_length[tail] <= alloc_header.bt_length;
      slot_tag[tail] <= alloc_header.tag;
      slot_tenant[tail] <= alloc_header.tenant;
      slot_h128[tail] <= alloc_header.head_dim == 8'd128;
      slot_sector[tail]     <= (alloc_header.head_dim == 8'd128) ? alloc_header.token[5:2]
                                                                 : {1'b0, alloc_header.token[5:3]};
    end
    if (rsp_good) begin
      slot_ppn[rsp_slot] <= xlate.rsp_ppn;
    end
    if (a3_valid) begin
      slot_key_addr[a3_slot]    <= a3_key_addr;
      slot_value_addr[a3_slot]  <= a3_value_addr;
      slot_first_beats[a3_slot] <= a3_first_beats;
    end
  end

  assign table_out.offered    = run_hold;
  assign table_out.valid      = live;
  assign table_out.translated = translated;
  assign table_out.kv_base    = slot_kv_base;
  assign table_out.ppn        = slot_ppn;
  assign table_out.sector     = slot_sector;

  // ==========================================================================
  // Epoch releases
  // ==========================================================================

  // Up to three packets can give back their count in one cycle, and the
  // translator takes one release a cycle
  logic [1:0][RELEASE_W-1:0] release_owed;
  logic [1:0][          1:0] release_new;
  logic                      release_pick;

  assign release_pick        = release_owed[0] == '0;
  assign xlate.release_valid = rst_n && ((release_owed[0] != '0) || (release_owed[1] != '0));
  assign xlate.release_epoch = release_pick;

  // The new releases of a cycle are counted per epoch into a register first,
  // which keeps the slot decodes of the packet and response off the owed
  // counters. A release reaches the translator a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_new  <= '0;
      release_owed <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        release_new[e] <= 2'(rsp_release && (xlate.rsp_epoch == e[0]))
                        + 2'(drop_release && (slot_epoch[packet_slot] == e[0]))
                        + 2'(resp_last && (slot_epoch[resp_slot] == e[0]));
        release_owed[e] <= release_owed[e] + RELEASE_W'(release_new[e])
                         - RELEASE_W'(xlate.release_valid && (release_pick == e[0]));
      end
    end
  end

  // ==========================================================================
  // Fault records
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault.valid <= 1'b0;
      fault.rec   <= '0;
    end else begin
      if (fault.valid && fault.ready) begin
        fault.valid <= 1'b0;
      end
      if (!fault.valid || fault.ready) begin
        if (write_fault_valid) begin
          fault.valid <= 1'b1;
          fault.rec   <= write_fault_rec;
        end else if (xlate_fault_valid) begin
          fault.valid <= 1'b1;
          fault.rec   <= xlate_fault_rec;
        end else if (format_valid) begin
          fault.valid <= 1'b1;
          fault.rec   <= format_rec;
        end
      end
    end
  end

  assign write_fault_ready = !fault.valid || fault.ready;
  assign xlate_fault_ready = (!fault.valid || fault.ready) && !write_fault_valid;
  assign format_ready = (!fault.valid || fault.ready) && !write_fault_valid && !xlate_fault_valid;

endmodule
