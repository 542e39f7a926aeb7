// ============================================================================
// tb_kv_append.sv : KV append unit testbench
// ============================================================================

module tb_kv_append;
  import bsk_pkg::*;

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned WATCHDOG = 600000;
  localparam logic [WR_ID_W-1:0] WRITE_ID = WR_ID_W'(WR_IDS - 1);
  localparam longint unsigned BAD_TABLE = 64'h0000_0000_0010_0000;
  localparam longint unsigned SLOW_TABLE = 64'h0000_0000_0020_0000;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic               s_axis_tvalid;
  logic               s_axis_tready;
  logic [ DATA_W-1:0] s_axis_tdata;
  logic               s_axis_tlast;

  logic               ap_awvalid;
  logic               ap_awready;
  logic [WR_ID_W-1:0] ap_awid;
  logic [ ADDR_W-1:0] ap_awaddr;
  logic [  LEN_W-1:0] ap_awlen;
  logic [        2:0] ap_awsize;
  logic [        1:0] ap_awburst;
  logic [        3:0] ap_awcache;
  logic [        2:0] ap_awprot;
  logic               ap_wvalid;
  logic               ap_wready;
  logic [ DATA_W-1:0] ap_wdata;
  logic [ STRB_W-1:0] ap_wstrb;
  logic               ap_wlast;
  logic               ap_bvalid;
  logic               ap_bready;

  logic               wb_awvalid;
  logic               wb_awready;
  logic [WR_ID_W-1:0] wb_awid;
  logic [ ADDR_W-1:0] wb_awaddr;
  logic [  LEN_W-1:0] wb_awlen;
  logic               wb_wvalid;
  logic               wb_wready;
  logic [ DATA_W-1:0] wb_wdata;
  logic               wb_wlast;
  logic               wb_bvalid;
  logic               wb_bready;

  logic               awvalid;
  logic               awready;
  logic [WR_ID_W-1:0] awid;
  logic [ ADDR_W-1:0] awaddr;
  logic [  LEN_W-1:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic               wvalid;
  logic               wready;
  logic [ DATA_W-1:0] wdata;
  logic [ STRB_W-1:0] wstrb;
  logic               wlast;
  logic               bvalid;
  logic               bready;
  logic [WR_ID_W-1:0] bid;
  logic [        1:0] bresp;
  logic [       31:0] append_count;

  logic               read_waiting;

  bsk_xlate_if xlate ();
  bsk_append_table_if #(.ENTRIES(ENTRIES)) table_if ();
  bsk_fault_if fault ();

  bsk_kv_append #(
      .ENTRIES (ENTRIES),
      .WRITE_ID(WRITE_ID)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .m_axi_awvalid(ap_awvalid),
      .m_axi_awready(ap_awready),
      .m_axi_awid   (ap_awid),
      .m_axi_awaddr (ap_awaddr),
      .m_axi_awlen  (ap_awlen),
      .m_axi_awsize (ap_awsize),
      .m_axi_awburst(ap_awburst),
      .m_axi_awcache(ap_awcache),
      .m_axi_awprot (ap_awprot),
      .m_axi_wvalid (ap_wvalid),
      .m_axi_wready (ap_wready),
      .m_axi_wdata  (ap_wdata),
      .m_axi_wstrb  (ap_wstrb),
      .m_axi_wlast  (ap_wlast),
      .m_axi_bvalid (ap_bvalid),
      .m_axi_bready (ap_bready),
      .m_axi_bresp  (bresp),
      .xlate        (xlate),
      .table_out    (table_if),
      .read_waiting (read_waiting),
      .fault        (fault),
      .append_count (append_count)
  );

  // The append writes share the memory with a writeback model through the
  // write arbiter
  bsk_wr_arb #(
      .APPEND_ID(WRITE_ID)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .wb_awvalid   (wb_awvalid),
      .wb_awready   (wb_awready),
      .wb_awid      (wb_awid),
      .wb_awaddr    (wb_awaddr),
      .wb_awlen     (wb_awlen),
      .wb_awsize    (3'd6),
      .wb_awburst   (2'b01),
      .wb_awcache   (4'b0011),
      .wb_awprot    (3'b000),
      .wb_wvalid    (wb_wvalid),
      .wb_wready    (wb_wready),
      .wb_wdata     (wb_wdata),
      .wb_wstrb     ('1),
      .wb_wlast     (wb_wlast),
      .wb_bvalid    (wb_bvalid),
      .wb_bready    (wb_bready),
      .ap_awvalid   (ap_awvalid),
      .ap_awready   (ap_awready),
      .ap_awid      (ap_awid),
      .ap_awaddr    (ap_awaddr),
      .ap_awlen     (ap_awlen),
      .ap_awsize    (ap_awsize),
      .ap_awburst   (ap_awburst),
      .ap_awcache   (ap_awcache),
      .ap_awprot    (ap_awprot),
      .ap_wvalid    (ap_wvalid),
      .ap_wready    (ap_wready),
      .ap_wdata     (ap_wdata),
      .ap_wstrb     (ap_wstrb),
      .ap_wlast     (ap_wlast),
      .ap_bvalid    (ap_bvalid),
      .ap_bready    (ap_bready),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  typedef struct {
    longint unsigned bt_base;
    longint unsigned kv_base;
    int unsigned     token;
    int unsigned     bt_length;
    int unsigned     tag;
    int unsigned     head_dim;
    int unsigned     tenant;
    logic [15:0]     k[128];
    logic [15:0]     v[128];
    int unsigned     beats;       // beats sent, header included
    int unsigned     tlast_beat;  // beat index that carries tlast
  } packet_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    bit                last;
    bit                first;
  } beat_t;

  typedef struct {
    longint unsigned kv_base;
    int unsigned     ppn;
    int unsigned     sector;
  } sector_t;

  typedef struct {
    logic [WR_ID_W-1:0] id;
    longint unsigned    addr;
    int unsigned        beats;
    int unsigned        taken;
    bit                 error;
    longint unsigned    due;
  } burst_t;

  typedef struct {
    int unsigned     slot_tag;
    longint unsigned bt_base;
    int unsigned     lpage;
    int unsigned     bt_length;
    bit              epoch;
    longint unsigned due;
  } lookup_t;

  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     headers_taken;
  int unsigned     packets_good;
  longint unsigned bytes_checked;
  int unsigned     faults_seen;
  int unsigned     full_stalls;

  beat_t           beats          [$];
  byte unsigned    memory         [longint unsigned];
  byte unsigned    expected       [longint unsigned];
  bit              dontcare       [longint unsigned];
  bit              error_at       [longint unsigned];
  sector_t         owner          [longint unsigned];
  fault_rec_t      faults_expected[$];

  burst_t          aw_queue       [$];
  burst_t          b_queue        [$];
  lookup_t         lookups        [$];
  int unsigned     epoch_count    [2];

  // Knobs changed by the phases
  int unsigned     stream_gap;
  int unsigned     mem_bp;
  int unsigned     mem_latency;
  int unsigned     xlate_bp;
  int unsigned     xlate_latency;
  int unsigned     xlate_miss;
  int unsigned     xlate_epoch;
  int unsigned     fault_bp;
  bit              xlate_stall;

  function automatic void fail(input string text);
    errors++;
    $error("tb_kv_append: %s", text);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // ==========================================================================
  // Translation model
  // ==========================================================================

  // Tables at BAD_TABLE hold invalid entries; every other table maps a page
  // to a fixed hash of its table and page. Lookups in a table at SLOW_TABLE
  // take 400 cycles.
  function automatic int unsigned page_ppn(input longint unsigned bt_base,
                                           input int unsigned lpage);
    return int'((bt_base[23:6] * 37 + lpage * 11 + 5) & 32'h7FFFFF);
  endfunction

  function automatic bit page_faults(input longint unsigned bt_base, input int unsigned lpage,
                                     input int unsigned bt_length, output logic [31:0] entry);
    entry = '0;
    if (lpage >= bt_length) begin
      return 1'b1;
    end
    if ((bt_base & BAD_TABLE) != 0) begin
      entry = 32'h0012_3400 | lpage;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  bit      rsp_busy;
  lookup_t rsp_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookups.delete();
      epoch_count[0] = 0;
      epoch_count[1] = 0;
      rsp_busy = 0;
      xlate.req_ready <= 1'b0;
      xlate.rsp_valid <= 1'b0;
      xlate.rsp_ppn   <= '0;
      xlate.rsp_fault <= 1'b0;
      xlate.rsp_cause <= FC_NONE;
      xlate.rsp_entry <= '0;
      xlate.rsp_epoch <= 1'b0;
      xlate.rsp_tag   <= '0;
    end else begin
      if (xlate.req_valid && xlate.req_ready) begin
        lookup_t lookup;
        lookup.slot_tag  = int'(xlate.req_tag);
        lookup.bt_base   = xlate.req_bt_base;
        lookup.lpage     = int'(xlate.req_lpage);
        lookup.bt_length = xlate.req_bt_length;
        lookup.epoch     = (xlate_epoch < 2) ? xlate_epoch[0] : $urandom_range(1);
        lookup.due       = cycle + 1 + (chance(xlate_miss) ? 150 : $urandom_range(xlate_latency));
        if ((lookup.bt_base & SLOW_TABLE) != 0) lookup.due = cycle + 400;
        epoch_count[lookup.epoch]++;
        lookups.push_back(lookup);
      end
      if (xlate.rsp_valid && xlate.rsp_ready) begin
        rsp_busy = 0;
        xlate.rsp_valid <= 1'b0;
      end
      if (xlate.release_valid) begin
        if (epoch_count[xlate.release_epoch] == 0) begin
          fail($sformatf("epoch %0d released with no count", xlate.release_epoch));
        end else begin
          epoch_count[xlate.release_epoch]--;
        end
      end
      if (!rsp_busy && lookups.size() != 0 && lookups[0].due <= cycle) begin
        logic [31:0] entry;
        bit          bad;
        rsp_head = lookups.pop_front();
        bad      = page_faults(rsp_head.bt_base, rsp_head.lpage, rsp_head.bt_length, entry);
        rsp_busy = 1;
        xlate.rsp_valid <= 1'b1;
        xlate.rsp_fault <= bad;
        xlate.rsp_cause <= bad ? ((rsp_head.lpage >= rsp_head.bt_length) ? FC_PAGE_BOUND
                                                                           : FC_ENTRY_INVALID)
                               : FC_NONE;
        xlate.rsp_entry <= entry;
        xlate.rsp_ppn <= bad ? PPN_W'($urandom) : PPN_W'(page_ppn(
            rsp_head.bt_base, rsp_head.lpage
        ));
        xlate.rsp_epoch <= rsp_head.epoch;
        xlate.rsp_tag <= 8'(rsp_head.slot_tag);
      end
      xlate.req_ready <= !xlate_stall && !chance(xlate_bp);
    end
  end

  // ==========================================================================
  // Write memory model
  // ==========================================================================

  // Responses of one ID return in order and those of different IDs in any
  // order. An append address in error_at answers SLVERR once and writes
  // nothing.
  int b_current;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        if (awsize != 3'd6 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000)
          fail("AW attributes");
        if (awaddr[5:0] != '0) fail($sformatf("unaligned write %h", awaddr));
        if ((awaddr >> 12) != ((awaddr + 64 * (longint'(awlen) + 1) - 1) >> 12))
          fail($sformatf("burst %h len %0d crosses 4 KiB", awaddr, awlen));
        if (awid == WRITE_ID && !owner.exists(awaddr))
          fail($sformatf("write to %h that no packet expects", awaddr));
        burst.id    = awid;
        burst.addr  = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.taken = 0;
        burst.error = awid == WRITE_ID && error_at.exists(awaddr);
        if (burst.error) error_at.delete(awaddr);
        burst.due = 0;
        aw_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        longint unsigned line;
        line = aw_queue[0].addr + 64 * aw_queue[0].taken;
        if ($isunknown(wstrb)) fail("unknown strobes");
        for (int b = 0; b < 64; b++) begin
          if (wstrb[b] === 1'b1) begin
            if ($isunknown(wdata[8*b+:8])) fail($sformatf("unknown data at %h", line + b));
            if (!aw_queue[0].error) memory[line+b] = wdata[8*b+:8];
          end
        end
        aw_queue[0].taken++;
        if (wlast != (aw_queue[0].taken == aw_queue[0].beats))
          fail($sformatf(
               "wlast %0d on beat %0d of %0d at %h",
               wlast,
               aw_queue[0].taken,
               aw_queue[0].beats,
               aw_queue[0].addr
               ));
        if (aw_queue[0].taken == aw_queue[0].beats) begin
          burst_t done;
          done     = aw_queue.pop_front();
          done.due = cycle + 1 + $urandom_range(mem_latency);
          b_queue.push_back(done);
        end
      end
      if (bvalid && bready) begin
        b_queue.delete(b_current);
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && !chance(mem_bp)) begin
        int eligible[$];
        eligible.delete();
        for (int n = 0; n < b_queue.size(); n++) begin
          bit older;
          older = 0;
          for (int m = 0; m < n; m++) if (b_queue[m].id == b_queue[n].id) older = 1;
          if (!older && b_queue[n].due <= cycle) eligible.push_back(n);
        end
        if (eligible.size() != 0) begin
          b_current = eligible[$urandom_range(eligible.size()-1)];
          bvalid <= 1'b1;
          bid    <= b_queue[b_current].id;
          bresp  <= b_queue[b_current].error ? 2'b10 : 2'b00;
        end
      end
      awready <= !chance(mem_bp);
      wready  <= aw_queue.size() != 0 && !chance(mem_bp);
    end
  end

  // ==========================================================================
  // Writeback model
  // ==========================================================================

  // Bursts of full lines above WB_REGION with IDs 0 to 14, one burst at a
  // time as writeback issues them, with data presented with the address
  localparam longint unsigned WB_REGION = 64'h4000_0000_0000_0000;

  int unsigned              wb_rate;
  bit                       wb_active;
  bit                       wb_aw_done;
  int unsigned              wb_beat;
  int unsigned              wb_beats;
  logic        [WR_IDS-2:0] wb_id_busy;
  int unsigned              wb_bursts;
  int unsigned              aw_wait    [2];

  function automatic logic [DATA_W-1:0] wb_line(input longint unsigned addr);
    logic [DATA_W-1:0] line;
    for (int w = 0; w < DATA_W / 64; w++) line[64*w+:64] = addr * 64'h9E37_79B9_7F4A_7C15 + w;
    return line;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_active  = 0;
      wb_id_busy = '0;
      wb_awvalid <= 1'b0;
      wb_wvalid  <= 1'b0;
      wb_bready  <= 1'b0;
    end else begin
      if (wb_bvalid && wb_bready) begin
        if (bid == WRITE_ID || !wb_id_busy[bid])
          fail($sformatf("writeback response for ID %0d", bid));
        if (bresp != 2'b00) fail("writeback response not OKAY");
        wb_id_busy[bid] = 1'b0;
        wb_bursts++;
      end
      if (wb_awvalid && wb_awready) begin
        wb_awvalid <= 1'b0;
        wb_aw_done = 1;
      end
      if (wb_wvalid && wb_wready) begin
        for (int b = 0; b < 64; b++) begin
          expected[wb_awaddr+64*wb_beat+b] = wb_wdata[8*b+:8];
          if (dontcare.exists(wb_awaddr + 64 * wb_beat + b))
            dontcare.delete(wb_awaddr + 64 * wb_beat + b);
        end
        wb_beat++;
        wb_wvalid <= 1'b0;
        if (wb_beat < wb_beats) begin
          wb_wvalid <= 1'b1;
          wb_wdata  <= wb_line(wb_awaddr + 64 * wb_beat);
          wb_wlast  <= wb_beat + 1 == wb_beats;
        end
      end
      if (wb_active && wb_aw_done && wb_beat == wb_beats) wb_active = 0;
      if (!wb_active && wb_id_busy != '1 && chance(wb_rate)) begin
        longint unsigned addr;
        int unsigned id;
        id = 0;
        while (wb_id_busy[id]) id++;
        wb_id_busy[id] = 1'b1;
        wb_beats       = 1 + $urandom_range(15);
        addr           = WB_REGION + 64 * $urandom_range(511);
        if ((addr % 4096) / 64 + wb_beats > 64) addr = addr - 64 * wb_beats;
        wb_active  = 1;
        wb_aw_done = 0;
        wb_beat    = 0;
        wb_awvalid <= 1'b1;
        wb_awid    <= WR_ID_W'(id);
        wb_awaddr  <= addr;
        wb_awlen   <= LEN_W'(wb_beats - 1);
        wb_wvalid  <= 1'b1;
        wb_wdata   <= wb_line(addr);
        wb_wlast   <= wb_beats == 1;
      end
      wb_bready <= !chance(mem_bp);
    end
  end

  // The shared channels hold their payload until taken
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen}
  ))
  else fail("address changed before it was taken");

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else fail("data changed before it was taken");

  // Two addresses in a row go to one source only when the other has not
  // waited through both. The arbiter decides at a source's own handshake,
  // ahead of its address register.
  bit last_grant_valid;
  bit last_grant;
  bit last_other_waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_grant_valid = 0;
    end else if ((wb_awvalid && wb_awready) || (ap_awvalid && ap_awready)) begin
      bit grant;
      bit other_waiting;
      grant         = ap_awvalid && ap_awready;
      other_waiting = grant ? wb_awvalid : ap_awvalid;
      if (last_grant_valid && grant == last_grant && other_waiting && last_other_waiting)
        fail($sformatf("two bursts in a row to source %0d while the other waits", grant));
      last_grant         = grant;
      last_other_waiting = other_waiting;
      last_grant_valid   = 1;
    end
  end

  // Write data beats of the unit while a phase is measured
  bit              w_measure;
  int unsigned     w_beats;
  longint unsigned w_first;
  longint unsigned w_last;

  always @(posedge clk) begin
    if (rst_n && w_measure && ap_wvalid && ap_wready) begin
      if (w_beats == 0) w_first = cycle;
      w_last = cycle;
      w_beats++;
    end
  end

  // Neither source waits long for the shared address channel
  always @(posedge clk) begin
    if (rst_n) begin
      aw_wait[0] = (wb_awvalid && !wb_awready) ? aw_wait[0] + 1 : 0;
      aw_wait[1] = (ap_awvalid && !ap_awready) ? aw_wait[1] + 1 : 0;
      if (aw_wait[0] > 500 || aw_wait[1] > 500) begin
        fail($sformatf("address waits %0d and %0d cycles", aw_wait[0], aw_wait[1]));
        aw_wait[0] = 0;
        aw_wait[1] = 0;
      end
    end else begin
      aw_wait[0] = 0;
      aw_wait[1] = 0;
    end
  end

  // ==========================================================================
  // Stream source
  // ==========================================================================

  logic s_axis_first;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axis_tvalid && s_axis_tready) begin
        if (s_axis_first) headers_taken++;
        void'(beats.pop_front());
        s_axis_tvalid <= 1'b0;
      end
      if ((!s_axis_tvalid || s_axis_tready) && beats.size() != 0 && !chance(stream_gap)) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= beats[0].data;
        s_axis_tlast  <= beats[0].last;
        s_axis_first  <= beats[0].first;
      end
    end
  end

  // ==========================================================================
  // Faults
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      fault.ready <= 1'b0;
    end else begin
      if (fault.valid && fault.ready) begin
        int found;
        found = -1;
        for (int n = 0; n < faults_expected.size(); n++) begin
          if (found < 0 && faults_expected[n] == fault.rec) found = n;
        end
        faults_seen++;
        if (found < 0) begin
          fail($sformatf(
               "unexpected fault record cause %0d tag %h address %h lpage %0d entry %h",
               fault.rec.cause,
               fault.rec.tag,
               fault.rec.address,
               fault.rec.lpage,
               fault.rec.entry
               ));
        end else begin
          faults_expected.delete(found);
        end
      end
      fault.ready <= !chance(fault_bp);
    end
  end

  // ==========================================================================
  // Table checks
  // ==========================================================================

  function automatic bit table_holds(input sector_t sector, input bit need_translated);
    for (int e = 0; e < ENTRIES; e++) begin
      if (table_if.valid[e] && (!need_translated || table_if.translated[e])
          && table_if.kv_base[e] == sector.kv_base && table_if.sector[e] == sector.sector
          && (!need_translated || table_if.ppn[e] == sector.ppn)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every write in flight, from its address to its response, is covered by a
  // translated entry of its sector
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (aw_queue[n]) begin
        if (aw_queue[n].id == WRITE_ID && owner.exists(
                aw_queue[n].addr
            ) && !table_holds(
                owner[aw_queue[n].addr], 1'b1
            ))
          fail($sformatf("write at %h in flight without its table entry", aw_queue[n].addr));
      end
      foreach (b_queue[n]) begin
        if (b_queue[n].id == WRITE_ID && owner.exists(
                b_queue[n].addr
            ) && !table_holds(
                owner[b_queue[n].addr], 1'b1
            ))
          fail($sformatf("write at %h unanswered without its table entry", b_queue[n].addr));
      end
    end
  end

  // A well-formed header is registered, untranslated, at the edge that takes it
  logic    header_check;
  sector_t header_sector;

  always @(posedge clk) begin
    if (!rst_n) begin
      header_check <= 1'b0;
    end else begin
      if (header_check && !table_holds(header_sector, 1'b0)) begin
        fail($sformatf(
             "header for sector %0d of pool %h not registered",
             header_sector.sector,
             header_sector.kv_base
             ));
      end
      header_check <= 1'b0;
      if (s_axis_tvalid && s_axis_tready && s_axis_first && header_valid(
              s_axis_tdata
          ) && !s_axis_tlast) begin
        append_hdr_t header;
        header = append_hdr_t'(s_axis_tdata[$bits(append_hdr_t)-1:0]);
        header_check          <= 1'b1;
        header_sector.kv_base <= header.kv_base;
        header_sector.ppn     <= 0;
        header_sector.sector  <= (header.head_dim == 128) ? header.token[5:2] : header.token[5:3];
      end
    end
  end

  function automatic bit header_valid(input logic [DATA_W-1:0] data);
    append_hdr_t header;
    header = append_hdr_t'(data[$bits(append_hdr_t)-1:0]);
    return (header.head_dim == 64 || header.head_dim == 128) && header.kv_base[11:0] == 0
        && header.bt_base[5:0] == 0 && header.token < MAX_CONTEXT;
  endfunction

  // Stream backpressure from a full table
  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && !s_axis_tready && s_axis_first
        && !u_dut.u_intake.active && !u_dut.u_intake.discard) begin
      full_stalls++;
    end
  end


  // ==========================================================================
  // Read issue model
  // ==========================================================================

  // Reads of sectors of the packets in the stream are compared with the table
  // when taken and go to the bus through a channel register and a skid entry,
  // as at AR issue. A read taken before a header is accepted must not first
  // raise ARVALID in or after that cycle while the packet has writes to come
  // or unanswered. Packets are followed in header order while every packet
  // of the phase is well formed.
  typedef struct {
    sector_t         sector;
    longint unsigned taken;
  } read_t;

  typedef struct {
    sector_t         sector;
    longint unsigned accepted;
    int unsigned     beats;
    int unsigned     bursts;
    int unsigned     answered;
  } open_packet_t;

  int unsigned  read_rate;
  int unsigned  read_ready;
  bit           read_check;
  int unsigned  reads_issued;
  int unsigned  reads_raced;
  int unsigned  header_waits;
  sector_t      recent        [$];
  open_packet_t open_packets  [$];
  read_t        rd_out;
  read_t        rd_skid;
  bit           rd_out_valid;
  bit           rd_out_new;
  bit           rd_skid_valid;
  logic         rd_arready;

  function automatic sector_t header_sector_of(input logic [DATA_W-1:0] data);
    append_hdr_t header;
    sector_t     sector;
    header         = append_hdr_t'(data[$bits(append_hdr_t)-1:0]);
    sector.kv_base = header.kv_base;
    sector.ppn     = page_ppn(header.bt_base, header.token / 64);
    sector.sector  = (header.token % 64) / (512 / header.head_dim);
    return sector;
  endfunction

  function automatic bit read_held(input sector_t sector);
    if (table_if.offered) return 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (table_if.valid[e] && !table_if.translated[e]) return 1'b1;
    end
    return table_holds(sector, 1'b1);
  endfunction

  function automatic bit same_sector(input sector_t a, input sector_t b);
    return a.kv_base == b.kv_base && a.ppn == b.ppn && a.sector == b.sector;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      open_packets.delete();
      rd_out_valid  = 0;
      rd_out_new    = 0;
      rd_skid_valid = 0;
      read_waiting <= 1'b0;
      rd_arready   <= 1'b0;
    end else begin
      bit    load;
      bit    take;
      read_t next;

      // Headers in acceptance order, and their writes
      if (read_check && s_axis_tvalid && s_axis_tready && s_axis_first && !s_axis_tlast) begin
        open_packet_t packet;
        packet.sector   = header_sector_of(s_axis_tdata);
        packet.accepted = cycle;
        packet.beats    = 0;
        packet.bursts   = 0;
        packet.answered = 0;
        open_packets.push_back(packet);
      end
      if (read_check && ap_awvalid && ap_awready) begin
        int n;
        n = 0;
        while (n < open_packets.size() && open_packets[n].beats == 24) n++;
        if (n == open_packets.size()) begin
          fail($sformatf("append write at %h with no packet open", ap_awaddr));
        end else begin
          open_packets[n].beats += int'(ap_awlen) + 1;
          open_packets[n].bursts++;
        end
      end
      if (read_check && ap_bvalid && ap_bready) begin
        if (open_packets.size() == 0) begin
          fail("append response with no packet open");
        end else begin
          open_packets[0].answered++;
          if (open_packets[0].beats == 24 && open_packets[0].answered == open_packets[0].bursts)
            void'(open_packets.pop_front());
        end
      end

      // First cycle of ARVALID
      if (rd_out_valid && rd_out_new) begin
        reads_issued++;
        foreach (open_packets[n]) begin
          if (same_sector(open_packets[n].sector, rd_out.sector)) begin
            if (rd_out.taken < open_packets[n].accepted) begin
              fail($sformatf(
                   "read of sector %0d page %0d taken in cycle %0d first raised ARVALID in cycle %0d, header accepted in cycle %0d",
                   rd_out.sector.sector,
                   rd_out.sector.ppn,
                   rd_out.taken,
                   cycle,
                   open_packets[n].accepted
                   ));
            end
          end
        end
      end
      if (s_axis_tvalid && s_axis_first && read_waiting) header_waits++;

      // A read of the sector of the header in the stream when one is offered,
      // else of a recent packet's sector
      take = 0;
      if (chance(read_rate) && !rd_skid_valid) begin
        if (s_axis_tvalid && s_axis_first && header_valid(s_axis_tdata) && chance(80)) begin
          next.sector = header_sector_of(s_axis_tdata);
          take        = 1;
        end else if (recent.size() != 0) begin
          next.sector = recent[$urandom_range(recent.size()-1)];
          take        = 1;
        end
        next.taken = cycle;
        if (take && read_held(next.sector)) take = 0;
        if (take && read_check && s_axis_tvalid && s_axis_first && same_sector(
                next.sector, header_sector_of(s_axis_tdata)
            ))
          reads_raced++;
      end

      // Channel register and skid entry
      load       = !rd_out_valid || rd_arready;
      rd_out_new = 0;
      if (load) begin
        if (rd_skid_valid) begin
          rd_out     = rd_skid;
          rd_out_new = 1;
        end else if (take) begin
          rd_out     = next;
          rd_out_new = 1;
        end
        rd_out_valid  = rd_skid_valid || take;
        rd_skid_valid = 0;
      end else if (take) begin
        rd_skid       = next;
        rd_skid_valid = 1;
      end
      read_waiting <= rd_skid_valid;
      rd_arready   <= chance(read_ready);
    end
  end

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
  end

  // ==========================================================================
  // Packets and the expected memory image
  // ==========================================================================

  function automatic void random_packet(output packet_t p, input bit h128);
    p.head_dim  = h128 ? 128 : 64;
    p.bt_base   = {$urandom_range(32'hFF), 12'h0, 6'($urandom_range(63)), 6'h0} & ~BAD_TABLE;
    p.kv_base   = {24'($urandom), 8'($urandom), 20'($urandom), 12'h0};
    p.token     = $urandom_range(MAX_CONTEXT - 1);
    p.bt_length = p.token / 64 + 1 + $urandom_range(3);
    p.tag       = $urandom;
    p.tenant    = $urandom_range(255);
    for (int h = 0; h < 128; h++) begin
      p.k[h] = 16'($urandom);
      p.v[h] = 16'($urandom);
    end
    p.beats      = h128 ? 9 : 5;
    p.tlast_beat = p.beats - 1;
  endfunction

  function automatic void push_packet(input packet_t p);
    append_hdr_t header;
    int unsigned row_beats;
    header           = '0;
    header.bt_base   = p.bt_base;
    header.kv_base   = p.kv_base;
    header.token     = p.token;
    header.bt_length = p.bt_length;
    header.tag       = p.tag;
    header.head_dim  = 8'(p.head_dim);
    header.tenant    = 8'(p.tenant);
    row_beats        = (p.head_dim == 128) ? 4 : 2;
    for (int b = 0; b < p.beats; b++) begin
      beat_t beat;
      beat.first = (b == 0);
      beat.last = (b == p.tlast_beat);
      beat.data = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      if (b == 0) begin
        beat.data[$bits(append_hdr_t)-1:0]   = header;
        beat.data[$bits(append_hdr_t)-1-:16] = 16'($urandom);
      end else if (b <= 2 * row_beats) begin
        for (int e = 0; e < 32; e++) begin
          int unsigned index;
          index = (b - 1) % row_beats * 32 + e;
          beat.data[16*e+:16] = (b <= row_beats) ? p.k[index] : p.v[index];
        end
      end
      beats.push_back(beat);
    end
  endfunction

  function automatic fault_rec_t append_fault(input packet_t p, input fault_cause_e cause);
    fault_rec_t rec;
    rec         = '0;
    rec.tag     = p.tag;
    rec.cause   = cause;
    rec.qid     = 4'hF;
    rec.source  = FS_APPEND;
    rec.cluster = 8'hFF;
    rec.lpage   = p.token / 64;
    return rec;
  endfunction

  // Expected bytes of a well-formed packet whose translation succeeds, with
  // an optional failed burst (0 for none, else the burst's address)
  function automatic void expect_packet(input packet_t p, input longint unsigned failed);
    int unsigned     h_dim;
    int unsigned     tps;
    int unsigned     sector;
    int unsigned     position;
    int unsigned     ppn;
    longint unsigned page;
    sector_t         key;
    h_dim    = p.head_dim;
    tps      = 512 / h_dim;
    sector   = (p.token % 64) / tps;
    position = p.token % tps;
    ppn      = page_ppn(p.bt_base, p.token / 64);
    page     = p.kv_base + longint'(ppn) * 192 * h_dim;
    key      = '{kv_base: p.kv_base, ppn: ppn, sector: sector};
    recent.push_back(key);
    if (recent.size() > 16) void'(recent.pop_front());
    for (int k = 0; k < 12; k++) begin
      longint unsigned key_line;
      longint unsigned value_line;
      longint unsigned value_start;
      int unsigned     first;
      key_line        = page + k * 8 * h_dim + sector * 64;
      value_start     = page + 96 * h_dim + sector * 768;
      value_line      = value_start + k * 64;
      first           = (4096 - value_start % 4096) / 64;
      owner[key_line] = key;
      if (k == 0) owner[value_start] = key;
      if (k == first) owner[value_line] = key;
      for (int b = 0; b < h_dim / 8; b++) begin
        byte unsigned key_byte;
        byte unsigned value_byte;
        bit           key_lost;
        bit           value_lost;
        for (int i = 0; i < 8; i++) begin
          key_byte[i]   = p.k[8*b+i][11-k];
          value_byte[i] = p.v[8*b+i][11-k];
        end
        key_lost = failed == key_line;
        value_lost = (failed == value_start && (k < first || first >= 12))
                  || (failed == value_start + first * 64 && k >= first && first < 12);
        set_byte(key_line + position * h_dim / 8 + b, key_byte, key_lost);
        set_byte(value_line + position * h_dim / 8 + b, value_byte, value_lost);
      end
    end
    if (failed != 0) begin
      fault_rec_t rec;
      rec              = append_fault(p, FC_APPEND_WRITE);
      rec.address      = failed;
      error_at[failed] = 1'b1;
      faults_expected.push_back(rec);
    end
    packets_good++;
  endfunction

  function automatic void set_byte(input longint unsigned addr, input byte unsigned value,
                                   input bit lost);
    expected[addr] = value;
    if (lost) dontcare[addr] = 1'b1;
    else if (dontcare.exists(addr)) dontcare.delete(addr);
  endfunction

  function automatic void check_image();
    foreach (memory[addr]) begin
      if (!expected.exists(addr)) begin
        fail($sformatf("byte %h written, no packet holds it", addr));
      end else if (!dontcare.exists(addr) && memory[addr] != expected[addr]) begin
        fail($sformatf("byte %h is %h, expected %h", addr, memory[addr], expected[addr]));
      end else begin
        bytes_checked++;
      end
    end
    foreach (expected[addr]) begin
      if (!dontcare.exists(addr) && !memory.exists(addr))
        fail($sformatf("byte %h never written", addr));
    end
  endfunction

  function automatic void clear_image();
    memory.delete();
    expected.delete();
    dontcare.delete();
    error_at.delete();
    owner.delete();
    faults_expected.delete();
  endfunction

  // ==========================================================================
  // Phase helpers
  // ==========================================================================

  function automatic bit quiet();
    return beats.size() == 0 && !s_axis_tvalid && table_if.valid == '0 && aw_queue.size() == 0
        && b_queue.size() == 0 && !bvalid && lookups.size() == 0 && !xlate.rsp_valid
        && !awvalid && !wvalid && !fault.valid && !xlate.release_valid && !wb_active
        && wb_id_busy == '0;
  endfunction

  task automatic drain(input string phase);
    int unsigned waited;
    int unsigned saved_rate;
    waited = 0;
    // Writeback traffic goes on until the packets are through
    while (beats.size() != 0 || s_axis_tvalid || table_if.valid != '0 || lookups.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) break;
    end
    saved_rate = wb_rate;
    wb_rate    = 0;
    while (!quiet() || faults_expected.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) begin
        fail($sformatf(
             "%s: no drain, %0d beats, %0d faults expected, table %b",
             phase,
             beats.size(),
             faults_expected.size(),
             table_if.valid
             ));
        return;
      end
    end
    wb_rate = saved_rate;
    repeat (4) @(posedge clk);
    check_image();
    if (append_count != headers_taken)
      fail($sformatf("%s: APPEND_COUNT %0d, %0d headers taken", phase, append_count, headers_taken
           ));
    if (epoch_count[0] != 0 || epoch_count[1] != 0)
      fail($sformatf(
           "%s: epoch counts %0d and %0d not released", phase, epoch_count[0], epoch_count[1]));
    $display("tb_kv_append: %s done at cycle %0d, %0d headers", phase, cycle, headers_taken);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    beats.delete();
    s_axis_tvalid <= 1'b0;
    clear_image();
    headers_taken = 0;
    rst_n <= 1'b1;
  endtask

  packet_t last_packet;

  task automatic send_good(input int unsigned count, input int unsigned h128_percent,
                           input int unsigned error_percent);
    for (int n = 0; n < count; n++) begin
      packet_t         p;
      longint unsigned failed;
      bit              reuse;
      random_packet(p, chance(h128_percent));
      failed = 0;
      // Now and then the previous packet's sector or token again, so that
      // packets meet in the table and the later one must win
      reuse  = n > 0 && chance(25);
      if (reuse) begin
        p.bt_base = last_packet.bt_base;
        p.kv_base = last_packet.kv_base;
        p.head_dim = last_packet.head_dim;
        p.beats = last_packet.beats;
        p.tlast_beat = last_packet.tlast_beat;
        p.bt_length = last_packet.bt_length;
        p.token = chance(50) ? last_packet.token : (last_packet.token & ~32'h3) | $urandom_range(3);
      end else if (chance(error_percent)) begin
        int unsigned ppn;
        int unsigned sector;
        ppn = page_ppn(p.bt_base, p.token / 64);
        sector = (p.token % 64) / (512 / p.head_dim);
        failed = p.kv_base + longint'(ppn) * 192 * p.head_dim +
            (chance(50) ? longint'($urandom_range(11)) * 8 * p.head_dim + sector * 64 :
             96 * p.head_dim + sector * 768);
      end
      expect_packet(p, failed);
      push_packet(p);
      last_packet = p;
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  initial begin
    packet_t p;

    errors        = 0;
    packets_good  = 0;
    bytes_checked = 0;
    faults_seen   = 0;
    full_stalls   = 0;
    stream_gap    = 20;
    mem_bp        = 20;
    mem_latency   = 40;
    xlate_bp      = 20;
    xlate_latency = 8;
    fault_bp      = 30;
    xlate_miss    = 10;
    xlate_epoch   = 2;
    w_measure     = 0;
    w_beats       = 0;
    wb_rate       = 10;
    wb_bursts     = 0;
    xlate_stall   = 0;
    headers_taken = 0;
    read_rate     = 30;
    read_ready    = 50;
    read_check    = 0;
    reads_issued  = 0;
    reads_raced   = 0;
    header_waits  = 0;
    rst_n         = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tlast  = 1'b0;
    repeat (3) @(posedge clk);

    // A header waits through reset and is taken at the first edge after it
    random_packet(p, 1'b1);
    expect_packet(p, 0);
    push_packet(p);
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= beats[0].data;
    s_axis_tlast  <= beats[0].last;
    s_axis_first  <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    if (headers_taken != 1) fail("header not taken in the first cycle after reset");
    drain("first cycle");

    // Mixed head dimensions with repeated sectors
    send_good(150, 50, 0);
    drain("random packets");

    // Malformed packets. Lookups answer at once, so that most packets that
    // end late are dropped after their translation. Every lookup takes epoch
    // 1, so that a count given back to the wrong epoch cannot be hidden by
    // one given back wrongly to the other.
    xlate_epoch   = 1;
    xlate_latency = 0;
    xlate_miss    = 0;
    xlate_bp      = 0;
    begin
      random_packet(p, 1'b1);
      p.head_dim = 96;
      p.beats    = 7;
      p.tlast_beat = 6;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      random_packet(p, 1'b0);
      p.kv_base = p.kv_base | 64'h800;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      random_packet(p, 1'b1);
      p.bt_base = p.bt_base | 64'h20;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      random_packet(p, 1'b0);
      p.token = MAX_CONTEXT + $urandom_range(1000);
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      send_good(2, 50, 0);
      // Header alone
      random_packet(p, 1'b1);
      p.beats      = 1;
      p.tlast_beat = 0;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      // Early tlast in the K row and in the V row
      random_packet(p, 1'b1);
      p.beats      = 3;
      p.tlast_beat = 2;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      random_packet(p, 1'b0);
      p.beats      = 4;
      p.tlast_beat = 3;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      send_good(2, 50, 0);
      // No tlast on the last beat: the beats up to the next tlast are dropped
      random_packet(p, 1'b1);
      p.beats      = 12;
      p.tlast_beat = 11;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      random_packet(p, 1'b0);
      p.beats      = 6;
      p.tlast_beat = 5;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
      send_good(3, 50, 0);
    end
    drain("malformed packets");
    xlate_epoch   = 2;
    xlate_latency = 8;
    xlate_miss    = 10;
    xlate_bp      = 20;

    // Translation faults, mixed with good packets
    for (int n = 0; n < 24; n++) begin
      random_packet(p, chance(50));
      if (n % 3 == 0) begin
        fault_rec_t rec;
        if (chance(50)) begin
          p.bt_base = p.bt_base | BAD_TABLE;
          rec       = append_fault(p, FC_APPEND_XLATE);
          rec.entry = 32'h0012_3400 | (p.token / 64);
        end else begin
          p.bt_length = p.token / 64;
          rec         = append_fault(p, FC_APPEND_XLATE);
        end
        rec.address = p.bt_base + 4 * (p.token / 64);
        faults_expected.push_back(rec);
      end else begin
        expect_packet(p, 0);
      end
      push_packet(p);
    end
    drain("translation faults");

    // Packets dropped while their lookups are still out, then enough packets
    // to wrap the table before those lookups return
    for (int n = 0; n < 2; n++) begin
      random_packet(p, 1'b1);
      p.bt_base    = p.bt_base | SLOW_TABLE;
      p.beats      = (n == 0) ? 3 : 12;
      p.tlast_beat = p.beats - 1;
      faults_expected.push_back(append_fault(p, FC_APPEND_FORMAT));
      push_packet(p);
    end
    send_good(2 * ENTRIES, 50, 0);
    drain("dropped during lookup");

    // Write errors
    send_good(40, 50, 30);
    drain("write errors");

    // Full table: the translator holds every lookup
    xlate_stall = 1;
    stream_gap  = 0;
    send_good(ENTRIES + 4, 50, 0);
    repeat (300) @(posedge clk);
    if (table_if.valid != '1) fail($sformatf("table %b not full", table_if.valid));
    if (s_axis_tready) fail("stream taken with the table full");
    if (full_stalls < 100) fail($sformatf("only %0d full-table stall cycles", full_stalls));
    xlate_stall = 0;
    stream_gap  = 20;
    drain("full table");

    // Reset in the middle of a packet with writes outstanding
    send_good(12, 50, 0);
    while (!(u_dut.u_intake.active && b_queue.size() != 0)) begin
      @(posedge clk);
      if (quiet()) fail("reset phase: no packet arrived with writes outstanding");
    end
    $display("tb_kv_append: reset at cycle %0d with %0d writes unanswered", cycle, b_queue.size());
    repeat ($urandom_range(2)) @(posedge clk);
    apply_reset(2);
    if (append_count != 0) fail("APPEND_COUNT not cleared by reset");
    send_good(20, 50, 10);
    drain("after reset");

    // Heavy backpressure everywhere
    mem_bp        = 60;
    xlate_bp      = 50;
    fault_bp      = 60;
    stream_gap    = 50;
    mem_latency   = 150;
    xlate_latency = 30;
    send_good(60, 50, 10);
    drain("backpressure");

    // Reads race headers offered after a gap and straight after a last beat
    mem_bp        = 20;
    xlate_bp      = 20;
    fault_bp      = 30;
    mem_latency   = 40;
    xlate_latency = 8;
    read_rate     = 70;
    read_check    = 1;
    for (int n = 0; n < 8; n++) begin
      stream_gap = (n % 2 == 0) ? 70 : 0;
      read_ready = (n < 4) ? 50 : 20;
      send_good(20, 50, 0);
      drain("reads and headers");
    end
    read_check = 0;
    $display(
        "tb_kv_append: %0d reads issued, %0d beside their header, %0d header cycles behind a read",
        reads_issued, reads_raced, header_waits);
    if (reads_raced < 20 || header_waits < 20)
      fail($sformatf(
           "reads and headers: %0d reads beside their header, %0d header cycles behind a read",
           reads_raced,
           header_waits
           ));

    // No backpressure and no translation misses: the unit's own write data
    // channel must carry a beat in nearly every cycle while packets wait
    read_rate   = 0;
    mem_bp      = 0;
    xlate_bp    = 0;
    xlate_miss  = 0;
    fault_bp    = 0;
    stream_gap  = 0;
    mem_latency = 2;
    wb_rate     = 0;
    w_measure   = 1;
    send_good(60, 50, 0);
    drain("full rate");
    w_measure = 0;
    if (w_beats != 60 * 24 || w_beats * 100 < 90 * (w_last - w_first + 1))
      fail($sformatf(
           "write data: %0d beats in %0d cycles at full rate", w_beats, w_last - w_first + 1));
    $display("tb_kv_append: full rate, %0d write beats in %0d cycles", w_beats,
             w_last - w_first + 1);

    if (packets_good < 300 || bytes_checked < 100000 || faults_seen < 20 || wb_bursts < 100)
      fail($sformatf(
           "too little checked: %0d packets, %0d bytes, %0d faults, %0d writeback bursts",
           packets_good,
           bytes_checked,
           faults_seen,
           wb_bursts
           ));
    $display(
        "tb_kv_append: %0d packets, %0d bytes, %0d fault records, %0d writeback bursts checked, %0d errors",
        packets_good, bytes_checked, faults_seen, wb_bursts, errors);
    $finish;
  end

  initial begin
    @(posedge clk);
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_kv_append: watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
