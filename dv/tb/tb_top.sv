// ============================================================================
// tb_top.sv : top-level testbench playing generated cases
// ============================================================================

module tb_top #(
  parameter int unsigned BUILD = 0
);

  import bsk_pkg::*;

  localparam int unsigned PORTS      = build_rd_ports(BUILD);
  localparam int unsigned LINE_BYTES = DATA_W / 8;
  localparam int unsigned PRINT_MAX  = 20;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #1 clk = ~clk;

  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  initial cycle = 0;

  // ==========================================================================
  // Block ports
  // ==========================================================================

  logic                           s_axil_awvalid;
  logic                           s_axil_awready;
  logic [AXIL_ADDR_W-1:0]         s_axil_awaddr;
  logic [2:0]                     s_axil_awprot;
  logic                           s_axil_wvalid;
  logic                           s_axil_wready;
  logic [AXIL_DATA_W-1:0]         s_axil_wdata;
  logic [AXIL_DATA_W/8-1:0]       s_axil_wstrb;
  logic                           s_axil_bvalid;
  logic                           s_axil_bready;
  logic [1:0]                     s_axil_bresp;
  logic                           s_axil_arvalid;
  logic                           s_axil_arready;
  logic [AXIL_ADDR_W-1:0]         s_axil_araddr;
  logic [2:0]                     s_axil_arprot;
  logic                           s_axil_rvalid;
  logic                           s_axil_rready;
  logic [AXIL_DATA_W-1:0]         s_axil_rdata;
  logic [1:0]                     s_axil_rresp;

  logic [PORTS-1:0]               m_axi_arvalid;
  logic [PORTS-1:0]               m_axi_arready;
  logic [PORTS-1:0][RD_ID_W-1:0]  m_axi_arid;
  logic [PORTS-1:0][ADDR_W-1:0]   m_axi_araddr;
  logic [PORTS-1:0][LEN_W-1:0]    m_axi_arlen;
  logic [PORTS-1:0][2:0]          m_axi_arsize;
  logic [PORTS-1:0][1:0]          m_axi_arburst;
  logic [PORTS-1:0][3:0]          m_axi_arcache;
  logic [PORTS-1:0][2:0]          m_axi_arprot;
  logic [PORTS-1:0]               m_axi_rvalid;
  logic [PORTS-1:0]               m_axi_rready;
  logic [PORTS-1:0][RD_ID_W-1:0]  m_axi_rid;
  logic [PORTS-1:0][DATA_W-1:0]   m_axi_rdata;
  logic [PORTS-1:0][1:0]          m_axi_rresp;
  logic [PORTS-1:0]               m_axi_rlast;

  logic                           m_axi_awvalid;
  logic                           m_axi_awready;
  logic [WR_ID_W-1:0]             m_axi_awid;
  logic [ADDR_W-1:0]              m_axi_awaddr;
  logic [LEN_W-1:0]               m_axi_awlen;
  logic [2:0]                     m_axi_awsize;
  logic [1:0]                     m_axi_awburst;
  logic [3:0]                     m_axi_awcache;
  logic [2:0]                     m_axi_awprot;
  logic                           m_axi_wvalid;
  logic                           m_axi_wready;
  logic [DATA_W-1:0]              m_axi_wdata;
  logic [STRB_W-1:0]              m_axi_wstrb;
  logic                           m_axi_wlast;
  logic                           m_axi_bvalid;
  logic                           m_axi_bready;
  logic [WR_ID_W-1:0]             m_axi_bid;
  logic [1:0]                     m_axi_bresp;

  logic                           s_axis_tvalid;
  logic                           s_axis_tready;
  logic [DATA_W-1:0]              s_axis_tdata;
  logic                           s_axis_tlast;

  logic                           irq;

  // ==========================================================================
  // Block under test
  // ==========================================================================

  // The netlist of one build has no parameters
`ifdef BSK_GLS
  bsk_attn_top u_dut (
`else
  bsk_attn_top #(
    .BUILD (BUILD)
  ) u_dut (
`endif
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rdata    (m_axi_rdata),
    .m_axi_rresp    (m_axi_rresp),
    .m_axi_rlast    (m_axi_rlast),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_bresp    (m_axi_bresp),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tlast   (s_axis_tlast),
    .irq            (irq)
  );

  // ==========================================================================
  // Behavioral models
  // ==========================================================================

  tb_axil_host #(
    .ADDR_W (AXIL_ADDR_W),
    .DATA_W (AXIL_DATA_W)
  ) u_host (
    .clk     (clk),
    .awvalid (s_axil_awvalid),
    .awready (s_axil_awready),
    .awaddr  (s_axil_awaddr),
    .awprot  (s_axil_awprot),
    .wvalid  (s_axil_wvalid),
    .wready  (s_axil_wready),
    .wdata   (s_axil_wdata),
    .wstrb   (s_axil_wstrb),
    .bvalid  (s_axil_bvalid),
    .bready  (s_axil_bready),
    .bresp   (s_axil_bresp),
    .arvalid (s_axil_arvalid),
    .arready (s_axil_arready),
    .araddr  (s_axil_araddr),
    .arprot  (s_axil_arprot),
    .rvalid  (s_axil_rvalid),
    .rready  (s_axil_rready),
    .rdata   (s_axil_rdata),
    .rresp   (s_axil_rresp)
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_rd_mem
    tb_axi_rd_mem #(
      .PORT   (port),
      .ID_W   (RD_ID_W),
      .ADDR_W (ADDR_W),
      .DATA_W (DATA_W)
    ) u_rd_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .arvalid (m_axi_arvalid[port]),
      .arready (m_axi_arready[port]),
      .arid    (m_axi_arid[port]),
      .araddr  (m_axi_araddr[port]),
      .arlen   (m_axi_arlen[port]),
      .arsize  (m_axi_arsize[port]),
      .arburst (m_axi_arburst[port]),
      .arcache (m_axi_arcache[port]),
      .arprot  (m_axi_arprot[port]),
      .rvalid  (m_axi_rvalid[port]),
      .rready  (m_axi_rready[port]),
      .rid     (m_axi_rid[port]),
      .rdata   (m_axi_rdata[port]),
      .rresp   (m_axi_rresp[port]),
      .rlast   (m_axi_rlast[port])
    );
  end

  tb_axi_wr_mem #(
    .ID_W   (WR_ID_W),
    .ADDR_W (ADDR_W),
    .DATA_W (DATA_W)
  ) u_wr_mem (
    .clk     (clk),
    .rst_n   (rst_n),
    .awvalid (m_axi_awvalid),
    .awready (m_axi_awready),
    .awid    (m_axi_awid),
    .awaddr  (m_axi_awaddr),
    .awlen   (m_axi_awlen),
    .awsize  (m_axi_awsize),
    .awburst (m_axi_awburst),
    .awcache (m_axi_awcache),
    .awprot  (m_axi_awprot),
    .wvalid  (m_axi_wvalid),
    .wready  (m_axi_wready),
    .wdata   (m_axi_wdata),
    .wstrb   (m_axi_wstrb),
    .wlast   (m_axi_wlast),
    .bvalid  (m_axi_bvalid),
    .bready  (m_axi_bready),
    .bid     (m_axi_bid),
    .bresp   (m_axi_bresp)
  );

  tb_axis_src #(
    .DATA_W (DATA_W)
  ) u_stream (
    .clk    (clk),
    .rst_n  (rst_n),
    .tvalid (s_axis_tvalid),
    .tready (s_axis_tready),
    .tdata  (s_axis_tdata),
    .tlast  (s_axis_tlast)
  );

  // The netlist keeps no bsk_cluster, so scores and survivors are not
  // compared there. Outputs and records still are.
`ifndef BSK_GLS
  bind bsk_cluster bsk_surv_mon #(
    .CLUSTER (CLUSTER),
    .GROUP   ($bits(surv.m_valid))
  ) u_surv_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (surv.valid),
    .ready       (surv.ready),
    .kind        (surv.kind),
    .tile_number (surv.tile_number),
    .token_base  (surv.token_base),
    .scores      (surv.scores),
    .keep        (surv.keep),
    .m_tile      (surv.m_tile),
    .m_valid     (surv.m_valid),
    .g_old       (surv.g_old),
    .g_old_valid (surv.g_old_valid),
    .job_last    (surv.job_last)
  );
`endif

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  always @(posedge clk) begin
    if (cycle > tb_pkg::cfg_timeout) begin
      $error("watchdog: %0d cycles without the end of the case", cycle);
      $finish;
    end
  end

  // ==========================================================================
  // Reset checks
  // ==========================================================================

  // The first edge of the run is skipped because nothing is reset before it
  property p_quiet_in_reset;
    @(posedge clk) disable iff (cycle < 2)
      !rst_n |-> !(|{irq, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
                     m_axi_rready, s_axil_awready, s_axil_wready, s_axil_bvalid,
                     s_axil_arready, s_axil_rvalid, s_axis_tready});
  endproperty
  a_quiet_in_reset: assert property (p_quiet_in_reset)
    else begin
      tb_pkg::errors++;
      $error("output high while rst_n is low: irq %b arvalid %b awvalid %b wvalid %b bready %b rready %b axil awready %b wready %b bvalid %b arready %b rvalid %b tready %b",
             $sampled(irq), $sampled(m_axi_arvalid), $sampled(m_axi_awvalid),
             $sampled(m_axi_wvalid), $sampled(m_axi_bready), $sampled(m_axi_rready),
             $sampled(s_axil_awready), $sampled(s_axil_wready), $sampled(s_axil_bvalid),
             $sampled(s_axil_arready), $sampled(s_axil_rvalid), $sampled(s_axis_tready));
    end

  // ==========================================================================
  // Key-phase bandwidth on read port 0
  // ==========================================================================

  longint unsigned perf_kv_base;
  longint unsigned perf_page_bytes;
  longint unsigned perf_key_bytes;
  longint unsigned perf_pages;
  bit              perf_on;
  bit              perf_started;
  longint unsigned perf_first_ar;
  longint unsigned perf_last_key_beat;
  longint unsigned perf_beats;
  longint unsigned perf_beats_at_last_key;
  bit              perf_id_key [1 << RD_ID_W][$];

  initial begin
    perf_on      = 0;
    perf_started = 0;
  end

  function automatic bit is_key_address(input longint unsigned addr);
    longint unsigned rel;
    if (!perf_on || addr < perf_kv_base) return 0;
    rel = addr - perf_kv_base;
    if (rel >= perf_pages * perf_page_bytes) return 0;
    return (rel % perf_page_bytes) < perf_key_bytes;
  endfunction

  always @(posedge clk) begin
    if (rst_n && perf_on) begin
      if (m_axi_arvalid[0] && m_axi_arready[0]) begin
        bit key;
        key = is_key_address(m_axi_araddr[0]);
        for (int beat = 0; beat <= int'(m_axi_arlen[0]); beat++)
          perf_id_key[m_axi_arid[0]].push_back(key);
        if (key && !perf_started) begin
          perf_started  = 1;
          perf_first_ar = cycle;
          perf_beats    = 0;
        end
      end
      if (m_axi_rvalid[0] && m_axi_rready[0]) begin
        bit key;
        key = 0;
        if (perf_id_key[m_axi_rid[0]].size() != 0) key = perf_id_key[m_axi_rid[0]].pop_front();
        if (perf_started) perf_beats++;
        if (key) begin
          perf_last_key_beat     = cycle;
          perf_beats_at_last_key = perf_beats;
        end
      end
    end
  end

  // ==========================================================================
  // Drain time after a quiesce or abort
  // ==========================================================================

  longint unsigned last_read_beat;
  longint unsigned poll_hit_cycle;
  longint unsigned poll_hit_read_beat;

  initial last_read_beat = 0;

  always @(posedge clk) begin
    if (|(m_axi_rvalid & m_axi_rready)) last_read_beat <= cycle;
  end

  // ==========================================================================
  // Script
  // ==========================================================================

  string           case_dir;
  int              checks;
  bit              script_done;
  longint unsigned script_rng;
  longint unsigned tallies[string];

  function automatic longint unsigned tally_of(string name);
    return tallies.exists(name) ? tallies[name] : 0;
  endfunction

  function automatic string next_word(inout string text);
    int start;
    int stop;
    start = 0;
    while (start < text.len() && (text[start] == " " || text[start] == "\t")) start++;
    stop = start;
    while (stop < text.len() && text[stop] != " " && text[stop] != "\t" && text[stop] != "\n")
      stop++;
    next_word = (stop > start) ? text.substr(start, stop - 1) : "";
    text = (stop < text.len()) ? text.substr(stop, text.len() - 1) : "";
  endfunction

  // string atohex and atoi return 32 bits, too few for an address
  function automatic longint unsigned hex_word(inout string text);
    string word;
    longint unsigned value;
    word  = next_word(text);
    value = 0;
    void'($sscanf(word, "%h", value));
    return value;
  endfunction

  function automatic longint unsigned dec_word(inout string text);
    string word;
    longint unsigned value;
    word  = next_word(text);
    value = 0;
    void'($sscanf(word, "%d", value));
    return value;
  endfunction

  function automatic void fail(input string text);
    tb_pkg::errors++;
    if (tb_pkg::errors <= PRINT_MAX) $error("%s", text);
  endfunction

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, input logic [1:0] resp_expect);
    logic [1:0] resp;
    u_host.write(addr, data, strb, resp);
    checks++;
    if (resp !== resp_expect)
      fail($sformatf("register write %h: response %0d, expected %0d", addr, resp, resp_expect));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    u_host.read(addr, data, resp);
  endtask

  task automatic do_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ==========================================================================
  // Final comparison
  // ==========================================================================

  function automatic real bf16_real(input logic [15:0] bits);
    int exponent;
    real mantissa;
    exponent = int'(bits[14:7]);
    if (exponent == 0) mantissa = real'(bits[6:0]) / 128.0 * 2.0 ** (-126);
    else mantissa = (1.0 + real'(bits[6:0]) / 128.0) * 2.0 ** (exponent - 127);
    return bits[15] ? -mantissa : mantissa;
  endfunction

  function automatic int bf16_order(input logic [15:0] bits);
    return bits[15] ? -int'(bits[14:0]) : int'(bits[14:0]);
  endfunction

  function automatic void check_memory(input string path);
    int fd;
    string text;
    longint unsigned addr;
    tb_pkg::line_t expected;
    tb_pkg::line_t mask;
    tb_pkg::line_t actual;
    int lines;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    lines = 0;
    while (!$feof(fd)) begin
      text = "";
      void'($fgets(text, fd));
      if (text.len() < 2 || text[0] != "@") continue;
      if ($sscanf(text, "@%h %h %h", addr, expected, mask) != 3) continue;
      actual = tb_pkg::mem_read(addr);
      lines++;
      checks++;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if ((actual[8*b +: 8] & mask[8*b +: 8]) !== (expected[8*b +: 8] & mask[8*b +: 8])) begin
          fail($sformatf("memory %h byte %0d: %h, expected %h (line %h)", addr, b,
                         actual[8*b +: 8], expected[8*b +: 8], actual));
          break;
        end
      end
    end
    $fclose(fd);
    $display("CHECK memory: %0d lines compared", lines);
  endfunction

  function automatic void check_outputs(input string path);
    int fd;
    string text;
    longint unsigned addr;
    logic [15:0] model;
    logic [15:0] actual;
    real reference;
    real bound;
    real value;
    real worst;
    int elements;
    int ulp_fail;
    int bound_fail;
    int off_by_one;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    elements   = 0;
    ulp_fail   = 0;
    bound_fail = 0;
    off_by_one = 0;
    worst      = 0.0;
    while (!$feof(fd)) begin
      text = "";
      void'($fgets(text, fd));
      if (text.len() < 2 || text[0] == "/") continue;
      if ($sscanf(text, "%h %h %f %f", addr, model, reference, bound) != 4) begin
        fail($sformatf("%s: line not understood: %s", path, text));
        continue;
      end
      actual = tb_pkg::mem_read16(addr);
      elements++;
      checks++;
      if ($isunknown(actual) || bf16_order(actual) - bf16_order(model) > 1 ||
          bf16_order(model) - bf16_order(actual) > 1) begin
        ulp_fail++;
        fail($sformatf("output %h: %h, model %h (more than 1 ulp)", addr, actual, model));
        continue;
      end

      // Outputs are rounded exactly, so a neighbour of the model's value is
      // a fault as well
      if (actual !== model) begin
        off_by_one++;
        fail($sformatf("output %h: %h, model %h (1 ulp)", addr, actual, model));
      end
      value = bf16_real(actual);
      if (value - reference > bound || reference - value > bound) begin
        bound_fail++;
        fail($sformatf("output %h: %f, float64 %f, bound %f", addr, value, reference, bound));
      end
      if (bound > 0.0) begin
        real ratio;
        ratio = (value > reference ? value - reference : reference - value) / bound;
        if (ratio > worst) worst = ratio;
      end
    end
    $fclose(fd);
    $display("CHECK outputs: %0d elements, %0d at 1 ulp, %0d beyond 1 ulp, %0d beyond the bound, worst error %.3f of the bound",
             elements, off_by_one, ulp_fail, bound_fail, worst);
  endfunction

  task automatic perf_report(input int target_percent);
    logic [31:0] block_cycles;
    logic [31:0] block_beats;
    logic [1:0]  resp;
    longint unsigned cycles;
    real ratio;
    if (!perf_started) begin
      fail("PERF: no key read seen on port 0");
      return;
    end
    reg_read(12'h100, block_cycles, resp);
    reg_read(12'h104, block_beats, resp);
    cycles = perf_last_key_beat - perf_first_ar + 1;
    ratio  = real'(perf_beats_at_last_key) / real'(cycles);
    $display("PERF key_phase_cycles=%0d beats=%0d ratio=%.4f", cycles, perf_beats_at_last_key,
             ratio);
    $display("PERF read order %s", tb_pkg::cfg_rd_in_order ? "issue" : "random");
    $display("PERF block KEY_CYCLES_P0=%0d KEY_BEATS_P0=%0d ratio=%.4f", block_cycles,
             block_beats, real'(block_beats) / real'(block_cycles == 0 ? 1 : block_cycles));
    begin
      logic [31:0] discarded;
      logic [31:0] key_data;
      reg_read(12'h128, discarded, resp);
      reg_read(12'h110, key_data, resp);
      $display("PERF discarded beats=%0d of %0d key beats (%.4f) ratio_without=%.4f", discarded,
               key_data, real'(discarded) / real'(key_data == 0 ? 1 : key_data),
               real'(perf_beats_at_last_key - discarded) / real'(cycles));
    end
    // the counters start and stop on registered events, so allow a few cycles
    if (longint'(block_cycles) > cycles + 4 || longint'(block_cycles) + 4 < cycles)
      fail($sformatf("PERF: KEY_CYCLES_P0 %0d, bus shows %0d", block_cycles, cycles));
    if (longint'(block_beats) > perf_beats_at_last_key + 4 ||
        longint'(block_beats) + 4 < perf_beats_at_last_key)
      fail($sformatf("PERF: KEY_BEATS_P0 %0d, bus shows %0d", block_beats,
                     perf_beats_at_last_key));
    begin
      longint unsigned starts[$];
      longint unsigned ends[$];
      int slack;
      starts.push_back(perf_first_ar);
      ends.push_back(perf_last_key_beat);
      slack = (longint'(block_cycles) == cycles) ? 0 : 4;
      idle_report(0, starts, ends, cycles, slack);
      if (PORTS == 1) idle_zero(1);
    end
    if (target_percent > 0) begin
      if (ratio * 100.0 >= real'(target_percent))
        $display("PERF target %0d%% met", target_percent);
      else
        fail($sformatf("PERF target %0d%% missed: %.2f%%", target_percent, ratio * 100.0));
    end
  endtask

  // ==========================================================================
  // Append, invalidate and quiesce monitors
  // ==========================================================================

  typedef struct {
    longint unsigned addr;
    longint unsigned bytes;
  } xfer_t;

  xfer_t           rd_open [PORTS][1 << RD_ID_W][$];
  xfer_t           wr_open [1 << WR_ID_W][$];
  longint unsigned hazard_pending[$];
  longint unsigned hazard_armed[$];
  longint unsigned hazard_header[$];
  longint unsigned ar_raised[PORTS];
  bit              ar_waiting[PORTS];
  longint unsigned last_affected;
  longint unsigned poll_hit_affected;
  longint unsigned mark_cycle;
  longint unsigned headers_seen;
  bit              stream_inside;
  longint unsigned watch_base;
  longint unsigned watch_size;
  bit              watch_write;
  bit              watch_hit;
  bit              calm;
  int              dump_fd;

  initial begin
    last_affected     = 0;
    poll_hit_affected = 0;
    mark_cycle        = 0;
    headers_seen      = 0;
    stream_inside     = 0;
    watch_size        = 0;
    watch_hit         = 0;
    dump_fd           = 0;
    calm              = $test$plusargs("calm");
  end

  function automatic void check_read_issue(input int port, input longint unsigned addr,
                                           input longint unsigned bytes,
                                           input longint unsigned raised);
    int index;
    index = tb_pkg::region_index(tb_pkg::rd_forbid, addr, bytes);
    if (index >= 0)
      fail($sformatf("read port %0d: read of %h (%0d bytes) inside a forbidden region at %h",
                     port, addr, bytes, tb_pkg::rd_forbid[index].base));
    // A read is issued in the first cycle its ARVALID is high, because it
    // cannot be withdrawn after that. Runs are held from the cycle in which a
    // header can be accepted, so one raised in the header's own cycle fails.
    foreach (hazard_armed[n]) begin
      if (raised >= hazard_header[n] && tb_pkg::range_touches(addr, bytes, hazard_armed[n], 64))
        fail($sformatf("read port %0d: read of %h issued at cycle %0d, after the append header of cycle %0d and before the write response of sector %h",
                       port, addr, raised, hazard_header[n], hazard_armed[n]));
    end
    if (!watch_write && watch_size != 0 &&
        tb_pkg::range_touches(addr, bytes, watch_base, watch_size))
      watch_hit = 1;
  endfunction

  function automatic void write_response(input logic [WR_ID_W-1:0] id);
    xfer_t xfer;
    if (wr_open[id].size() == 0) return;
    xfer = wr_open[id].pop_front();
    if (tb_pkg::region_index(tb_pkg::tracked, xfer.addr, xfer.bytes) >= 0) last_affected = cycle;
    for (int n = hazard_armed.size() - 1; n >= 0; n--) begin
      if (tb_pkg::range_touches(xfer.addr, xfer.bytes, hazard_armed[n], 64)) begin
        hazard_armed.delete(n);
        hazard_header.delete(n);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rd_open[port, id]) rd_open[port][id].delete();
      foreach (wr_open[id]) wr_open[id].delete();
      hazard_armed.delete();
      hazard_header.delete();
      foreach (ar_waiting[port]) ar_waiting[port] = 0;
      headers_seen  = 0;
      stream_inside = 0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (m_axi_arvalid[port] && !ar_waiting[port]) ar_raised[port] = cycle;
        ar_waiting[port] = m_axi_arvalid[port] && !m_axi_arready[port];
        if (m_axi_arvalid[port] && m_axi_arready[port]) begin
          xfer_t xfer;
          xfer.addr  = m_axi_araddr[port];
          xfer.bytes = (longint'(m_axi_arlen[port]) + 1) * LINE_BYTES;
          check_read_issue(port, xfer.addr, xfer.bytes, ar_raised[port]);
          rd_open[port][m_axi_arid[port]].push_back(xfer);
        end
        if (m_axi_rvalid[port] && m_axi_rready[port] &&
            rd_open[port][m_axi_rid[port]].size() != 0) begin
          if (tb_pkg::region_index(tb_pkg::tracked, rd_open[port][m_axi_rid[port]][0].addr,
                                   rd_open[port][m_axi_rid[port]][0].bytes) >= 0)
            last_affected = cycle;
          if (m_axi_rlast[port]) void'(rd_open[port][m_axi_rid[port]].pop_front());
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        xfer_t xfer;
        int index;
        xfer.addr  = m_axi_awaddr & ~64'(LINE_BYTES - 1);
        xfer.bytes = (longint'(m_axi_awlen) + 1) * LINE_BYTES;
        index = tb_pkg::region_index(tb_pkg::wr_forbid, xfer.addr, xfer.bytes);
        if (index >= 0)
          fail($sformatf("write of %h (%0d bytes) inside a forbidden region at %h", m_axi_awaddr,
                         xfer.bytes, tb_pkg::wr_forbid[index].base));
        if (watch_write && watch_size != 0 &&
            tb_pkg::range_touches(xfer.addr, xfer.bytes, watch_base, watch_size))
          watch_hit = 1;
        wr_open[m_axi_awid].push_back(xfer);
      end
      if (m_axi_bvalid && m_axi_bready) write_response(m_axi_bid);

      // the first beat after a tlast, or after reset, is a header
      if (s_axis_tvalid && s_axis_tready) begin
        if (!stream_inside) begin
          headers_seen++;
          foreach (hazard_pending[n]) begin
            hazard_armed.push_back(hazard_pending[n]);
            hazard_header.push_back(cycle);
          end
          hazard_pending.delete();
        end
        stream_inside = !s_axis_tlast;
      end
    end
  end

  task automatic reset_launch(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    u_stream.keep = 1;
    repeat (cycles - 1) @(posedge clk);
    u_stream.launch = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    u_stream.launch <= 0;
    u_stream.keep   <= 0;
    u_stream.paused <= 0;
  endtask

  task automatic wait_watch(input bit write, inout string text);
    longint unsigned limit;
    longint unsigned start;
    watch_base  = hex_word(text);
    watch_size  = dec_word(text);
    limit       = dec_word(text);
    watch_write = write;
    watch_hit   = 0;
    start       = cycle;
    while (!watch_hit && cycle - start <= limit) @(posedge clk);
    checks++;
    if (!watch_hit)
      fail($sformatf("no %s of %h within %0d cycles", write ? "write" : "read", watch_base, limit));
    watch_size = 0;
  endtask

  function automatic void dump_bytes(input longint unsigned addr, input longint unsigned bytes);
    string text;
    if (dump_fd == 0) begin
      string path;
      if (!$value$plusargs("dump=%s", path)) return;
      dump_fd = $fopen(path, "w");
      if (dump_fd == 0) begin
        fail($sformatf("cannot open %s", path));
        return;
      end
    end
    text = "";
    for (longint unsigned b = 0; b < bytes; b++)
      text = {text, $sformatf("%02h", tb_pkg::mem_read(addr + b)[8*((addr + b) % LINE_BYTES) +: 8])};
    $fdisplay(dump_fd, "%h %s", addr, text);
    checks++;
  endfunction

  // Commands of the append, invalidate and quiesce cases. A line that starts
  // with D is a disturbance, which a +calm run skips to give the reference
  // run of the other queues.
  task automatic run_reconfig_command(input string op, inout string text, output bit known);
    known = 1;
    case (op)
      "D": if (!calm) run_command(text);

      "BEAT": begin
        tb_pkg::line_t data;
        string word;
        word = next_word(text);
        data = '0;
        void'($sscanf(word, "%h", data));
        u_stream.push(data, dec_word(text) != 0);
      end

      "STREAM_IDLE": begin
        longint unsigned limit;
        longint unsigned start;
        limit = dec_word(text);
        start = cycle;
        while ((u_stream.beats.size() != 0 || s_axis_tvalid) && cycle - start <= limit)
          @(posedge clk);
        checks++;
        if (u_stream.beats.size() != 0)
          fail($sformatf("append stream: %0d beats not accepted after %0d cycles (%0d headers seen)",
                         u_stream.beats.size(), limit, headers_seen));
      end

      "HEADERS": begin
        longint unsigned count;
        count = dec_word(text);
        checks++;
        if (headers_seen != count)
          fail($sformatf("append stream: %0d headers accepted, expected %0d", headers_seen, count));
      end

      "RESET_LAUNCH": reset_launch(int'(dec_word(text)));

      "STREAM_PAUSE": u_stream.paused = dec_word(text) != 0;

      "HOLD_RD", "HOLD_WR": begin
        tb_pkg::hold_t hold;
        hold.base   = hex_word(text);
        hold.size   = dec_word(text);
        hold.cycles = dec_word(text);
        if (op == "HOLD_RD") tb_pkg::rd_hold.push_back(hold);
        else tb_pkg::wr_hold.push_back(hold);
      end

      "RELEASE_RD": begin
        tb_pkg::rd_hold.delete();
        tb_pkg::rd_hold_generation++;
      end

      "UNHOLD_RD": tb_pkg::rd_hold.delete();

      "RELEASE_WR": begin
        tb_pkg::wr_hold.delete();
        tb_pkg::wr_hold_generation++;
      end

      "FORBID_RD", "FORBID_WR", "TRACK": begin
        tb_pkg::region_t region;
        region.base = hex_word(text);
        region.size = dec_word(text);
        region.resp = 2'b00;
        if (op == "FORBID_RD") tb_pkg::rd_forbid.push_back(region);
        else if (op == "FORBID_WR") tb_pkg::wr_forbid.push_back(region);
        else tb_pkg::tracked.push_back(region);
      end

      "ALLOW": begin
        tb_pkg::rd_forbid.delete();
        tb_pkg::wr_forbid.delete();
      end

      "UNTRACK": tb_pkg::tracked.delete();

      "HAZARD": begin
        string word;
        forever begin
          longint unsigned addr;
          word = next_word(text);
          if (word == "") break;
          void'($sscanf(word, "%h", addr));
          hazard_pending.push_back(addr);
        end
      end

      "HAZARD_DONE": begin
        checks++;
        if (hazard_pending.size() != 0 || hazard_armed.size() != 0)
          fail($sformatf("append hazard: %0d sectors without a header, %0d without a write response",
                         hazard_pending.size(), hazard_armed.size()));
      end

      "WAIT_AR": wait_watch(0, text);

      "WAIT_AW": wait_watch(1, text);

      "MARK": mark_cycle = cycle;

      "RDRAIN": begin
        string kind;
        longint unsigned limit;
        longint unsigned from;
        kind  = next_word(text);
        limit = dec_word(text);
        from  = (poll_hit_affected > mark_cycle) ? poll_hit_affected : mark_cycle;
        checks++;
        $display("RECONFIG %s %0d cycles from the last affected transfer or the request to done",
                 kind, poll_hit_cycle - from);
        // the poll loop sees the bit up to about 30 cycles late
        if (poll_hit_cycle - from > limit + 40)
          fail($sformatf("%s done %0d cycles after the last affected transfer, limit %0d", kind,
                         poll_hit_cycle - from, limit));
      end

      "MEMW": begin
        longint unsigned addr;
        longint unsigned value;
        tb_pkg::line_t line;
        tb_pkg::strb_t strb;
        addr  = hex_word(text);
        value = hex_word(text);
        line  = '0;
        line[8*(addr % LINE_BYTES) +: 32] = value[31:0];
        strb  = tb_pkg::strb_t'(64'hF) << (addr % LINE_BYTES);
        tb_pkg::mem_write(addr, line, strb);
      end

      "DUMP": begin
        longint unsigned addr;
        addr = hex_word(text);
        dump_bytes(addr, dec_word(text));
      end

      default: run_race_command(op, text, known);
    endcase
  endtask

  // ==========================================================================
  // Read beats by job region, key windows per port
  // ==========================================================================

  localparam int unsigned REGIONS_MAX = 32;

  typedef struct {
    longint unsigned base;
    longint unsigned page_bytes;
    longint unsigned pages;
  } kv_region_t;

  typedef struct {
    int              region;    // -1 outside every job region
    bit              key;
    bit              counted;
    longint unsigned addr;
  } beat_t;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
  } window_t;

  kv_region_t      kv_regions[$];
  beat_t           beat_queue     [PORTS][1 << RD_ID_W][$];
  longint unsigned beat_cycles    [PORTS][$];
  bit              key_window_on  [PORTS][REGIONS_MAX];
  longint unsigned key_window_ar  [PORTS][REGIONS_MAX];
  longint unsigned key_window_end [PORTS][REGIONS_MAX];
  longint unsigned bus_key_beats;
  longint unsigned bus_value_beats;
  bit              bus_on;

  window_t         watch_windows[$];
  int              watch_port;
  bit              watch_seen;
  longint unsigned watch_last_beat;

  window_t         count_window;
  longint unsigned count_beats;
  window_t         aw_window;
  bit              aw_hit;

  bit              irq_armed;
  bit              irq_seen;
  longint unsigned irq_rise;

  initial begin
    bus_on       = 0;
    watch_seen   = 0;
    watch_port   = 0;
    irq_armed    = 0;
    irq_seen     = 0;
    count_window = '{base: 0, size: 0};
    aw_window    = '{base: 0, size: 0};
    count_beats  = 0;
    aw_hit       = 0;
  end

  function automatic bit in_window(input window_t window, input longint unsigned addr);
    return addr >= window.base && addr < window.base + window.size;
  endfunction

  function automatic beat_t classify(input int port, input longint unsigned addr);
    beat_t beat;
    beat.region  = -1;
    beat.key     = 0;
    beat.addr    = addr;
    beat.counted = in_window(count_window, addr);
    foreach (kv_regions[n]) begin
      if (addr >= kv_regions[n].base &&
          addr < kv_regions[n].base + kv_regions[n].pages * kv_regions[n].page_bytes) begin
        beat.region = n;
        beat.key    = ((addr - kv_regions[n].base) % kv_regions[n].page_bytes) <
                      kv_regions[n].page_bytes / 2;
      end
    end
    return beat;
  endfunction

  function automatic int watched_pending();
    int count;
    count = 0;
    for (int id = 0; id < (1 << RD_ID_W); id++) begin
      for (int n = 0; n < beat_queue[watch_port][id].size(); n++) begin
        if (watched(watch_port, beat_queue[watch_port][id][n].addr)) count++;
      end
    end
    return count;
  endfunction

  function automatic bit watched(input int port, input longint unsigned addr);
    if (port != watch_port) return 0;
    foreach (watch_windows[n]) begin
      if (in_window(watch_windows[n], addr)) return 1;
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Issue backlog of each read port
  // --------------------------------------------------------------------------

  // The backlog gains the beats of each AR handshake and loses one a cycle,
  // floored at zero. For the cycles where the monitors may open or close a
  // window it keeps the backlog and the beats issued before and after them.
  typedef struct {
    longint unsigned backlog_before;
    longint unsigned issued_before;
    longint unsigned backlog_after;
    longint unsigned issued_after;
  } backlog_mark_t;

  longint unsigned backlog      [PORTS] = '{default: 0};
  longint unsigned issued_beats [PORTS] = '{default: 0};
  backlog_mark_t   backlog_marks[PORTS][longint unsigned];
  longint unsigned merged_starts[PORTS][$];
  longint unsigned merged_ends  [PORTS][$];

  function automatic void backlog_step(input int port);
    backlog_mark_t   mark;
    longint unsigned beats;
    beats = (m_axi_arvalid[port] && m_axi_arready[port]) ? longint'(m_axi_arlen[port]) + 1 : 0;
    mark.backlog_before = backlog[port];
    mark.issued_before  = issued_beats[port];
    issued_beats[port] += beats;
    backlog[port] = (backlog[port] + beats == 0) ? 0 : backlog[port] + beats - 1;
    mark.backlog_after = backlog[port];
    mark.issued_after  = issued_beats[port];
    if ((bus_on || perf_on) && (beats != 0 || (m_axi_rvalid[port] && m_axi_rready[port])))
      backlog_marks[port][cycle] = mark;
  endfunction

  function automatic void bus_clear();
    for (int port = 0; port < PORTS; port++) begin
      beat_cycles[port].delete();
      for (int n = 0; n < REGIONS_MAX; n++) key_window_on[port][n] = 0;
    end
    bus_key_beats   = 0;
    bus_value_beats = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int id = 0; id < (1 << RD_ID_W); id++) beat_queue[port][id].delete();
        backlog[port] = 0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        backlog_step(port);

        // address: one entry per beat
        if (m_axi_arvalid[port] && m_axi_arready[port]) begin
          for (int beat = 0; beat <= int'(m_axi_arlen[port]); beat++) begin
            beat_t entry;
            entry = classify(port, m_axi_araddr[port] + longint'(beat) * LINE_BYTES);
            beat_queue[port][m_axi_arid[port]].push_back(entry);
            if (beat == 0 && bus_on && entry.key && entry.region < REGIONS_MAX &&
                !key_window_on[port][entry.region]) begin
              key_window_on[port][entry.region]  = 1;
              key_window_ar[port][entry.region]  = cycle;
              key_window_end[port][entry.region] = cycle;
            end
          end
        end

        // data
        if (m_axi_rvalid[port] && m_axi_rready[port]) begin
          beat_t entry;
          if (beat_queue[port][m_axi_rid[port]].size() == 0) begin
            fail($sformatf("read port %0d: beat of ID %0d with no open burst", port,
                           m_axi_rid[port]));
          end else begin
            entry = beat_queue[port][m_axi_rid[port]].pop_front();
            if (bus_on) begin
              beat_cycles[port].push_back(cycle);
              if (entry.region >= 0 && entry.key) begin
                bus_key_beats++;
                if (entry.region < REGIONS_MAX && key_window_on[port][entry.region])
                  key_window_end[port][entry.region] = cycle;
              end
              if (entry.region >= 0 && !entry.key) bus_value_beats++;
            end
            if (watched(port, entry.addr)) begin
              watch_seen      = 1;
              watch_last_beat = cycle;
            end
            if (entry.counted) count_beats++;
          end
        end
      end

      if (m_axi_awvalid && m_axi_awready && in_window(aw_window, m_axi_awaddr)) aw_hit = 1;

      if (irq_armed && irq && !irq_seen) begin
        irq_seen = 1;
        irq_rise = cycle;
      end
    end
  end

  // Issued beat slots of a window: the backlog it opens with, plus the beats
  // issued inside it, less the backlog left after it
  function automatic longint unsigned issued_slots(input int port, input longint unsigned first,
                                                   input longint unsigned last);
    if (!backlog_marks[port].exists(first) || !backlog_marks[port].exists(last)) begin
      fail($sformatf("PERF: port %0d has no backlog record at cycle %0d or %0d", port, first,
                     last));
      return 0;
    end
    return backlog_marks[port][first].backlog_before + backlog_marks[port][last].issued_after
         - backlog_marks[port][first].issued_before - backlog_marks[port][last].backlog_after;
  endfunction

  // Idle slots of the windows by cause. A slot is a window cycle without
  // backlog, so the causes add up to the window's cycles less its issued
  // beat slots, exactly, where the block and the bus agree on the window.
  task automatic idle_report(input int port, input longint unsigned starts[$],
                             input longint unsigned ends[$], input longint unsigned cycles,
                             input int slack);
    string           names[6] = '{"ar", "ids", "rob", "xlate", "norun", "other"};
    logic [31:0]     value;
    logic [1:0]      resp;
    longint unsigned idle;
    longint unsigned slots;
    string           line;
    idle = 0;
    slots = 0;
    line = $sformatf("PERF idle port=%0d", port);
    for (int cause = 0; cause < 6; cause++) begin
      reg_read(12'h100 + 12'(4 * (13 + 6 * port + cause)), value, resp);
      idle += value;
      line = {line, $sformatf(" %s=%0d", names[cause], value)};
    end
    $display("%s", line);
    foreach (starts[k]) slots += issued_slots(port, starts[k], ends[k]);
    checks++;
    if (longint'(idle) + longint'(slots) > longint'(cycles) + slack ||
        longint'(idle) + longint'(slots) + slack < longint'(cycles))
      fail($sformatf("PERF: port %0d idle causes add to %0d, window %0d cycles less %0d slots",
                     port, idle, cycles, slots));
  endtask

  task automatic idle_zero(input int port);
    logic [31:0] value;
    logic [1:0]  resp;
    for (int cause = 0; cause < 6; cause++) begin
      reg_read(12'h100 + 12'(4 * (13 + 6 * port + cause)), value, resp);
      if (value != 0)
        fail($sformatf("PERF: idle counter %0d of absent port %0d reads %0d", cause, port,
                       value));
    end
  endtask

  // Key windows of the jobs on one port are merged, and the beats of any
  // client inside the merged windows are counted, as the block's counters do
  task automatic key_windows(input int port, output longint unsigned cycles,
                             output longint unsigned beats);
    longint unsigned starts[$];
    longint unsigned ends[$];
    int order[$];
    longint unsigned open_start;
    longint unsigned open_end;
    bit open;
    int next_beat;
    cycles = 0;
    beats  = 0;
    for (int n = 0; n < REGIONS_MAX; n++) begin
      if (key_window_on[port][n]) order.push_back(n);
    end
    order.sort() with (key_window_ar[port][item]);
    open = 0;
    next_beat = 0;
    foreach (order[k]) begin
      longint unsigned first;
      longint unsigned last;
      first = key_window_ar[port][order[k]];
      last  = key_window_end[port][order[k]];
      if (open && first <= open_end + 1) begin
        if (last > open_end) open_end = last;
      end else begin
        if (open) begin
          starts.push_back(open_start);
          ends.push_back(open_end);
        end
        open       = 1;
        open_start = first;
        open_end   = last;
      end
    end
    if (open) begin
      starts.push_back(open_start);
      ends.push_back(open_end);
    end
    merged_starts[port] = starts;
    merged_ends[port]   = ends;
    foreach (starts[k]) begin
      cycles += ends[k] - starts[k] + 1;
      while (next_beat < beat_cycles[port].size() && beat_cycles[port][next_beat] < starts[k])
        next_beat++;
      while (next_beat < beat_cycles[port].size() && beat_cycles[port][next_beat] <= ends[k]) begin
        beats++;
        next_beat++;
      end
    end
  endtask

  task automatic check_counter(input logic [11:0] addr, input string name,
                               input longint unsigned expected);
    logic [31:0] value;
    logic [1:0]  resp;
    reg_read(addr, value, resp);
    checks++;
    $display("COUNTER %s=%0d bus=%0d", name, value, expected);
    if (longint'(value) != expected)
      fail($sformatf("%s reads %0d, the bus shows %0d", name, value, expected));
  endtask

  task automatic bus_counters();
    for (int port = 0; port < PORTS; port++) begin
      longint unsigned cycles;
      longint unsigned beats;
      key_windows(port, cycles, beats);
      $display("PERF port %0d key windows %0d cycles, %0d beats, ratio %.4f", port, cycles, beats,
               real'(beats) / real'(cycles == 0 ? 1 : cycles));
      check_counter(12'h100 + 12'(8 * port), $sformatf("KEY_CYCLES_P%0d", port), cycles);
      check_counter(12'h104 + 12'(8 * port), $sformatf("KEY_BEATS_P%0d", port), beats);
      idle_report(port, merged_starts[port], merged_ends[port], cycles, 0);
    end
    if (PORTS == 1) begin
      check_counter(12'h108, "KEY_CYCLES_P1", 0);
      check_counter(12'h10C, "KEY_BEATS_P1", 0);
      idle_zero(1);
    end
    check_counter(12'h110, "KEY_DATA_BEATS", bus_key_beats);
    check_counter(12'h114, "VALUE_BEATS", bus_value_beats);
  endtask

  // ==========================================================================
  // Append guard, latency range, invalidate storm and read progress
  // ==========================================================================

  localparam int unsigned GUARD_PLANES    = 24;
  localparam logic [3:0]  APPEND_WRITE_ID = 4'hF;
  localparam logic [11:0] REG_IRQ_CAUSE   = 12'h010;
  localparam logic [11:0] REG_INV_CMD     = 12'h06C;
  localparam int unsigned IRQ_INVALIDATE  = 12;

  typedef struct {
    longint unsigned         header;
    longint unsigned         token;
    longint unsigned         key_base;
    longint unsigned         key_step;
    longint unsigned         value_base;
    logic [GUARD_PLANES-1:0] written;
  } guard_packet_t;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
    longint unsigned from;
    int              seen;
  } stale_page_t;

  bit              guard_on;
  bit              guard_inside;
  bit              guard_ar_busy[PORTS];
  guard_packet_t   guard_packets[$];
  xfer_t           guard_writes[$];
  longint unsigned guard_headers;
  longint unsigned guard_skipped;
  longint unsigned guard_retired;
  longint unsigned guard_reads;

  int unsigned     latency_low;
  int unsigned     latency_high;
  longint unsigned latency_rng;

  bit              irq_before;
  longint unsigned inv_done_seen;
  stale_page_t     stale_pages[$];
  longint unsigned stale_forbidden;

  longint unsigned race_addr[PORTS][1 << RD_ID_W][$];
  longint unsigned race_key_beats;

  bit              progress_on;
  bit              progress_started;
  window_t         progress_region;
  window_t         progress_stop;
  longint unsigned progress_window;
  longint unsigned progress_least;
  longint unsigned progress_first;
  longint unsigned progress_beats;
  longint unsigned progress_windows;
  longint unsigned progress_fewest;

  initial begin
    guard_on         = 0;
    guard_inside     = 0;
    guard_headers    = 0;
    guard_skipped    = 0;
    guard_retired    = 0;
    guard_reads      = 0;
    latency_high     = 0;
    irq_before       = 0;
    inv_done_seen    = 0;
    stale_forbidden  = 0;
    race_key_beats   = 0;
    progress_on      = 0;
    progress_started = 0;
  end

  // --------------------------------------------------------------------------
  // Append guard
  // --------------------------------------------------------------------------

  // Planes 0 to 11 are the key sectors of the packet's token, 12 to 23 its
  // value sectors
  function automatic longint unsigned guard_plane(input guard_packet_t packet, input int plane);
    if (plane < 12) return packet.key_base + longint'(plane) * packet.key_step;
    return packet.value_base + longint'(plane - 12) * LINE_BYTES;
  endfunction

  function automatic bit guard_touches(input guard_packet_t packet, input longint unsigned addr,
                                       input longint unsigned bytes);
    for (int plane = 0; plane < GUARD_PLANES; plane++) begin
      if (tb_pkg::range_touches(addr, bytes, guard_plane(packet, plane), LINE_BYTES)) return 1;
    end
    return 0;
  endfunction

  // The sectors come from the block table in testbench memory. A header that
  // cannot translate there is counted as skipped.
  function automatic void guard_arm(input tb_pkg::line_t beat);
    guard_packet_t   packet;
    longint unsigned bt_base;
    longint unsigned kv_base;
    longint unsigned bt_length;
    longint unsigned head_dim;
    longint unsigned lpage;
    longint unsigned entry_addr;
    longint unsigned page;
    longint unsigned sector;
    logic [31:0]     entry;
    bt_base      = beat[63:0];
    kv_base      = beat[127:64];
    packet.token = beat[159:128];
    bt_length    = beat[191:160];
    head_dim     = beat[231:224];
    lpage        = packet.token / 64;
    entry_addr   = bt_base + 4 * lpage;
    entry        = tb_pkg::mem_read(entry_addr)[8*(entry_addr % LINE_BYTES) +: 32];
    guard_headers++;
    if (!(head_dim == 64 || head_dim == 128) || kv_base[11:0] != 0 || bt_base[5:0] != 0 ||
        packet.token >= 131072 || lpage >= bt_length || !entry[31]) begin
      guard_skipped++;
      return;
    end
    page              = kv_base + longint'(entry[22:0]) * 192 * head_dim;
    sector            = (packet.token % 64) / (512 / head_dim);
    packet.header     = cycle;
    packet.key_base   = page + sector * LINE_BYTES;
    packet.key_step   = 8 * head_dim;
    packet.value_base = page + 96 * head_dim + sector * 768;
    packet.written    = '0;
    guard_packets.push_back(packet);
  endfunction

  // Append writes respond in issue order, so a response belongs to the
  // oldest packet that still waits for a plane of its burst
  function automatic void guard_response(input xfer_t xfer);
    foreach (guard_packets[n]) begin
      logic [GUARD_PLANES-1:0] planes;
      planes = '0;
      for (int plane = 0; plane < GUARD_PLANES; plane++) begin
        if (!guard_packets[n].written[plane] &&
            tb_pkg::range_touches(xfer.addr, xfer.bytes, guard_plane(guard_packets[n], plane),
                                  LINE_BYTES))
          planes[plane] = 1'b1;
      end
      if (planes != 0) begin
        guard_packets[n].written |= planes;
        if (&guard_packets[n].written) begin
          guard_packets.delete(n);
          guard_retired++;
        end
        return;
      end
    end
  endfunction

  function automatic void guard_read(input int port, input longint unsigned addr,
                                     input longint unsigned bytes);
    guard_reads++;
    foreach (guard_packets[n]) begin
      if (guard_touches(guard_packets[n], addr, bytes)) begin
        fail($sformatf("read port %0d: burst %h raised ARVALID at cycle %0d, after the append header of token %0d accepted at cycle %0d, with %0d of its 24 sector planes still without a write response",
                       port, addr, cycle, guard_packets[n].token, guard_packets[n].header,
                       GUARD_PLANES - $countones(guard_packets[n].written)));
        return;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Invalidate completions and old pages
  // --------------------------------------------------------------------------

  // A rise of irq while only invalidate_done is enabled is one completion.
  // The second completion after a rewrite belongs to an invalidate that
  // started after it, so reads of the old page are refused from then on.
  function automatic void stale_step();
    for (int n = stale_pages.size() - 1; n >= 0; n--) begin
      if (cycle >= stale_pages[n].from + 2) stale_pages[n].seen++;
      if (stale_pages[n].seen >= 2) begin
        tb_pkg::region_t region;
        region.base = stale_pages[n].base;
        region.size = stale_pages[n].size;
        region.resp = 2'b00;
        tb_pkg::rd_forbid.push_back(region);
        stale_forbidden++;
        $display("STALE page %h refused from cycle %0d", region.base, cycle);
        stale_pages.delete(n);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Read progress
  // --------------------------------------------------------------------------

  function automatic void progress_report();
    $display("PROGRESS %0d windows of %0d cycles, fewest %0d beats, least allowed %0d",
             progress_windows, progress_window, progress_fewest, progress_least);
  endfunction

  // Windows follow each other from the first beat in the region, and each
  // must carry the least number of beats
  function automatic void progress_step(input longint unsigned beats);
    if (!progress_on) return;
    if (!progress_started && beats != 0) begin
      progress_started = 1;
      progress_first   = cycle;
      progress_beats   = 0;
    end
    if (!progress_started) return;
    progress_beats += beats;
    if (cycle + 1 - progress_first >= progress_window) begin
      progress_windows++;
      if (progress_beats < progress_fewest) progress_fewest = progress_beats;
      if (progress_beats < progress_least)
        fail($sformatf("progress: %0d read beats in the window of cycles %0d to %0d, at least %0d expected",
                       progress_beats, progress_first, cycle, progress_least));
      progress_first = cycle + 1;
      progress_beats = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      guard_packets.delete();
      guard_writes.delete();
      foreach (guard_ar_busy[port]) guard_ar_busy[port] = 0;
      foreach (race_addr[port, id]) race_addr[port][id].delete();
      guard_inside = 0;
      irq_before   = 0;
    end else begin
      longint unsigned region_beats;

      // A header is registered before the reads of its cycle are judged
      if (s_axis_tvalid && s_axis_tready) begin
        if (guard_on && !guard_inside) guard_arm(s_axis_tdata);
        guard_inside = !s_axis_tlast;
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == APPEND_WRITE_ID) begin
        xfer_t xfer;
        xfer.addr  = m_axi_awaddr & ~64'(LINE_BYTES - 1);
        xfer.bytes = (longint'(m_axi_awlen) + 1) * LINE_BYTES;
        guard_writes.push_back(xfer);
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == APPEND_WRITE_ID &&
          guard_writes.size() != 0)
        guard_response(guard_writes.pop_front());

      region_beats = 0;
      for (int port = 0; port < PORTS; port++) begin
        if (guard_on && m_axi_arvalid[port] && !guard_ar_busy[port])
          guard_read(port, m_axi_araddr[port], (longint'(m_axi_arlen[port]) + 1) * LINE_BYTES);
        guard_ar_busy[port] = m_axi_arvalid[port] && !m_axi_arready[port];

        if (m_axi_arvalid[port] && m_axi_arready[port]) begin
          for (int beat = 0; beat <= int'(m_axi_arlen[port]); beat++)
            race_addr[port][m_axi_arid[port]].push_back(m_axi_araddr[port] +
                                                        longint'(beat) * LINE_BYTES);
        end
        if (m_axi_rvalid[port] && m_axi_rready[port] &&
            race_addr[port][m_axi_rid[port]].size() != 0) begin
          longint unsigned addr;
          beat_t           beat;
          addr = race_addr[port][m_axi_rid[port]].pop_front();
          beat = classify(port, addr);
          if (beat.region >= 0 && beat.key) race_key_beats++;
          if (in_window(progress_region, addr)) region_beats++;
        end
      end

      progress_step(region_beats);
      if (progress_on && m_axi_awvalid && m_axi_awready &&
          in_window(progress_stop, m_axi_awaddr)) begin
        progress_on = 0;
        progress_report();
      end

      if (irq && !irq_before) begin
        inv_done_seen++;
        stale_step();
      end
      irq_before = irq;

      if (latency_high != 0) begin
        longint unsigned draw;
        draw = tb_pkg::rng_next(latency_rng) % (latency_high - latency_low + 1);
        tb_pkg::cfg_latency = latency_low + int'(draw);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------

  // Starts of the given INV_CMD value every period cycles. In between, an
  // interrupt is answered by clearing invalidate_done, so each completion
  // raises irq again.
  task automatic inv_storm(input logic [31:0] command, input longint unsigned period,
                           input longint unsigned cycles);
    longint unsigned first;
    longint unsigned next;
    longint unsigned writes;
    longint unsigned seen;
    first  = cycle;
    next   = cycle;
    writes = 0;
    seen   = inv_done_seen;
    while (cycle - first < cycles) begin
      if (cycle >= next) begin
        reg_write(REG_INV_CMD, command, 4'hF, 2'b00);
        writes++;
        next += period;
      end else if (irq) begin
        reg_write(REG_IRQ_CAUSE, 32'(1) << IRQ_INVALIDATE, 4'hF, 2'b00);
      end else begin
        @(posedge clk);
      end
    end
    $display("INV_STORM %0d starts written in %0d cycles, %0d completions seen", writes,
             cycles, inv_done_seen - seen);
  endtask

  // Polls INV_CMD until busy and pending are clear, as POLL does. Whenever
  // irq is high invalidate_done is cleared first, so each later completion
  // raises irq again and STALE can count it.
  task automatic inv_wait(input longint unsigned limit);
    logic [31:0] data;
    logic [1:0]  resp;
    longint unsigned start;
    longint unsigned seen;
    start = cycle;
    seen  = inv_done_seen;
    forever begin
      if (irq) reg_write(REG_IRQ_CAUSE, 32'(1) << IRQ_INVALIDATE, 4'hF, 2'b00);
      reg_read(REG_INV_CMD, data, resp);
      if (resp == 2'b00 && data[1:0] == 2'b00) begin
        poll_hit_cycle     = cycle;
        poll_hit_read_beat = last_read_beat;
        poll_hit_affected  = last_affected;
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf("INV_WAIT: INV_CMD %h resp %0d after %0d cycles", data, resp, limit));
        break;
      end
      repeat (4) @(posedge clk);
    end
    checks++;
    $display("INV_WAIT idle after %0d cycles, %0d completions seen", cycle - start,
             inv_done_seen - seen);
  endtask

  task automatic run_race_command(input string op, inout string text, output bit known);
    known = 1;
    case (op)
      "APPEND_GUARD": guard_on = dec_word(text) != 0;

      "APPEND_GUARD_DONE": begin
        longint unsigned packets;
        packets = dec_word(text);
        checks++;
        $display("APPEND_GUARD %0d headers, %0d skipped, %0d written back, %0d reads judged",
                 guard_headers, guard_skipped, guard_retired, guard_reads);
        if (guard_headers != packets || guard_skipped != 0 || guard_packets.size() != 0)
          fail($sformatf("append guard: %0d headers (expected %0d), %0d skipped, %0d still waiting for write responses",
                         guard_headers, packets, guard_skipped, guard_packets.size()));
      end

      "LATENCY_RANGE": begin
        int override_value;
        latency_low  = int'(dec_word(text));
        latency_high = int'(dec_word(text));
        latency_rng  = tb_pkg::rng_seed(64'd600);
        if ($value$plusargs("latency=%d", override_value)) latency_high = 0;
      end

      "INV_STORM": begin
        longint unsigned command;
        longint unsigned period;
        command = hex_word(text);
        period  = dec_word(text);
        inv_storm(command[31:0], period, dec_word(text));
      end

      "INV_WAIT": inv_wait(dec_word(text));

      "STALE": begin
        stale_page_t page;
        page.base = hex_word(text);
        page.size = dec_word(text);
        page.from = cycle;
        page.seen = 0;
        stale_pages.push_back(page);
      end

      "STALE_REPORT": begin
        $display("STALE %0d pages refused after two completions, %0d waiting", stale_forbidden,
                 stale_pages.size());
      end

      "PROGRESS": begin
        progress_region.base = hex_word(text);
        progress_region.size = dec_word(text);
        progress_window      = dec_word(text);
        progress_least       = dec_word(text);
        progress_stop.base   = hex_word(text);
        progress_stop.size   = dec_word(text);
        progress_windows     = 0;
        progress_fewest      = '1;
        progress_started     = 0;
        progress_on          = 1;
      end

      "PROGRESS_END": begin
        checks++;
        if (progress_on) progress_report();
        progress_on = 0;
        if (progress_windows == 0) fail("progress: no whole window was judged");
      end

      "WAIT_KEYS": begin
        longint unsigned beats;
        longint unsigned limit;
        longint unsigned first;
        longint unsigned start;
        beats = dec_word(text);
        limit = dec_word(text);
        first = race_key_beats;
        start = cycle;
        while (race_key_beats - first < beats && cycle - start <= limit) @(posedge clk);
        checks++;
        if (race_key_beats - first < beats)
          fail($sformatf("WAIT_KEYS: %0d of %0d key beats within %0d cycles",
                         race_key_beats - first, beats, limit));
      end

      default: known = 0;
    endcase
  endtask

  // ==========================================================================
  // Command interpreter
  // ==========================================================================

  task automatic run_command(input string line);
    string text;
    string op;
    logic [31:0] data;
    logic [1:0]  resp;
    text = line;
    op   = next_word(text);

    case (op)
      "CFG": begin
        string name;
        longint unsigned value;
        int override_value;
        name  = next_word(text);
        value = dec_word(text);
        case (name)
          "latency":  if (!$value$plusargs("latency=%d", override_value))
                        tb_pkg::cfg_latency = int'(value);
          "latency_p0", "latency_p1":
                      tb_pkg::cfg_port_latency[name == "latency_p1"] = int'(value);
          "bp_p0", "bp_p1":
                      tb_pkg::cfg_port_bp[name == "bp_p1"] = int'(value);
          "wlatency": tb_pkg::cfg_wr_latency = int'(value);
          "bp":       if (!$value$plusargs("bp=%d", override_value))
                        tb_pkg::cfg_bp = int'(value);
          "timeout":  tb_pkg::cfg_timeout = value;
          "wstall":   tb_pkg::cfg_wr_stall = value != 0;
          "rdlimit":  tb_pkg::cfg_rd_id_limit = int'(value);
          "inorder":  if (!$value$plusargs("inorder=%d", override_value))
                        tb_pkg::cfg_rd_in_order = value != 0;
          default:    fail($sformatf("unknown setting %s", name));
        endcase
      end

      "W": begin
        longint unsigned addr;
        addr = hex_word(text);
        reg_write(addr[11:0], hex_word(text), 4'hF, 2'b00);
      end

      "WS": begin
        longint unsigned addr;
        longint unsigned value;
        longint unsigned strb;
        addr  = hex_word(text);
        value = hex_word(text);
        strb  = hex_word(text);
        reg_write(addr[11:0], value[31:0], strb[3:0], 2'(dec_word(text)));
      end

      "R": begin
        longint unsigned addr;
        longint unsigned value;
        longint unsigned mask;
        longint unsigned resp_expect;
        addr        = hex_word(text);
        value       = hex_word(text);
        mask        = hex_word(text);
        resp_expect = dec_word(text);
        reg_read(addr[11:0], data, resp);
        checks++;
        if ((data & mask[31:0]) !== value[31:0] || resp !== resp_expect[1:0])
          fail($sformatf("register %h: %h resp %0d, expected %h under mask %h resp %0d",
                         addr[11:0], data, resp, value[31:0], mask[31:0], resp_expect));
      end

      "SHOW": begin
        longint unsigned addr;
        string           label;
        addr  = hex_word(text);
        label = next_word(text);
        reg_read(addr[11:0], data, resp);
        checks++;
        if (resp !== 2'b00) fail($sformatf("register %h: resp %0d", addr[11:0], resp));
        $display("SHOW %s %0d", label, data);
      end

      "POLL": begin
        longint unsigned addr;
        longint unsigned mask;
        longint unsigned value;
        longint unsigned limit;
        longint unsigned start;
        addr  = hex_word(text);
        mask  = hex_word(text);
        value = hex_word(text);
        limit = dec_word(text);
        start = cycle;
        forever begin
          reg_read(addr[11:0], data, resp);
          if ((data & mask[31:0]) == value[31:0]) begin
            poll_hit_cycle     = cycle;
            poll_hit_read_beat = last_read_beat;
            poll_hit_affected  = last_affected;
            break;
          end
          if (cycle - start > limit) begin
            fail($sformatf("poll %h: %h after %0d cycles, waiting for %h under mask %h",
                           addr[11:0], data, limit, value[31:0], mask[31:0]));
            break;
          end
          repeat (20) @(posedge clk);
        end
        checks++;
      end

      "WAITIRQ": begin
        longint unsigned limit;
        longint unsigned start;
        limit = dec_word(text);
        start = cycle;
        while (!irq && cycle - start <= limit) @(posedge clk);
        checks++;
        if (!irq) fail($sformatf("no interrupt within %0d cycles", limit));
      end

      "IRQ": begin
        longint unsigned level;
        level = dec_word(text);
        repeat (3) @(posedge clk);
        checks++;
        if (irq !== level[0]) fail($sformatf("irq %b, expected %0d", irq, level));
      end

      "WAIT": begin
        longint unsigned low;
        longint unsigned high;
        longint unsigned cycles;
        low  = dec_word(text);
        high = dec_word(text);
        cycles = low;
        if (high > low) cycles = low + (tb_pkg::rng_next(script_rng) % (high - low + 1));
        repeat (cycles) @(posedge clk);
      end

      "DRAIN": begin
        longint unsigned limit;
        longint unsigned drain;
        limit = dec_word(text);
        drain = poll_hit_cycle - poll_hit_read_beat;
        checks++;
        $display("DRAIN %0d cycles from the last read beat to the done bit seen by the host",
                 drain);
        // the poll loop sees the bit up to about 30 cycles late
        if (drain > limit + 40)
          fail($sformatf("done %0d cycles after the last read beat, limit %0d", drain, limit));
      end

      "RESET": begin
        do_reset(int'(dec_word(text)));
      end

      "ERR_RD", "ERR_WR": begin
        tb_pkg::region_t region;
        region.base = hex_word(text);
        region.size = dec_word(text);
        region.resp = 2'(dec_word(text));
        if (op == "ERR_RD") tb_pkg::rd_err.push_back(region);
        else tb_pkg::wr_err.push_back(region);
      end

      "ERR_CLEAR": begin
        tb_pkg::rd_err.delete();
        tb_pkg::wr_err.delete();
      end

      "KV_REGION": begin
        kv_region_t region;
        region.base       = hex_word(text);
        region.page_bytes = dec_word(text);
        region.pages      = dec_word(text);
        if (kv_regions.size() == 0) bus_clear();
        kv_regions.push_back(region);
        bus_on = 1;
      end

      "BUS_COUNTERS": begin
        bus_counters();
      end

      "WATCH": begin
        window_t window;
        watch_port  = int'(dec_word(text));
        window.base = hex_word(text);
        window.size = dec_word(text);
        watch_windows.push_back(window);
        watch_seen  = 0;
      end

      "ARM_IRQ": begin
        irq_seen  = 0;
        irq_armed = 1;
      end

      "FENCE_DRAIN": begin
        longint unsigned limit;
        longint unsigned drain;
        logic [31:0] counter;
        bit compare;
        limit   = dec_word(text);
        compare = dec_word(text) != 0;
        checks++;
        // A poll can return FENCE_STATUS in the cycle irq rises, before the
        // monitor has sampled it
        repeat (2) @(posedge clk);
        if (!irq_seen) fail("FENCE_DRAIN: no fence_done interrupt seen");
        else if (!watch_seen) fail("FENCE_DRAIN: no read of the fenced job seen on its port");
        else if (watch_last_beat >= irq_rise || watched_pending() != 0)
          fail($sformatf("fence done at cycle %0d, a read of the stopped job returned at %0d and %0d beats are still open",
                         irq_rise, watch_last_beat, watched_pending()));
        else begin
          drain = irq_rise - watch_last_beat;
          reg_read(12'h120, counter, resp);
          $display("FENCE drain %0d cycles from the last read beat of the job to the interrupt, DRAIN_CYCLES %0d",
                   drain, counter);
          // the interrupt follows FENCE_STATUS by one cycle
          if (drain > limit + 1)
            fail($sformatf("fence done %0d cycles after the last read beat, limit %0d", drain,
                           limit));
          if (compare && (longint'(counter) > drain + 2 || longint'(counter) + 2 < drain))
            fail($sformatf("DRAIN_CYCLES %0d, the bus shows %0d", counter, drain));
        end
        watch_windows.delete();
        irq_armed = 0;
      end

      "RD_WINDOW": begin
        count_window.base = hex_word(text);
        count_window.size = dec_word(text);
        count_beats       = 0;
      end

      "WAIT_RD": begin
        longint unsigned beats;
        longint unsigned limit;
        longint unsigned start;
        beats = dec_word(text);
        limit = dec_word(text);
        start = cycle;
        while (count_beats < beats && cycle - start <= limit) @(posedge clk);
        checks++;
        if (count_beats < beats)
          fail($sformatf("WAIT_RD: %0d of %0d beats within %0d cycles", count_beats, beats,
                         limit));
      end

      "RD_CHECK": begin
        longint unsigned beats;
        beats = dec_word(text);
        checks++;
        if (count_beats != beats)
          fail($sformatf("%0d read beats at %h, expected %0d", count_beats, count_window.base,
                         beats));
      end

      "WAIT_AW": begin
        longint unsigned limit;
        longint unsigned start;
        aw_window.base = hex_word(text);
        aw_window.size = dec_word(text);
        limit = dec_word(text);
        aw_hit = 0;
        start  = cycle;
        while (!aw_hit && cycle - start <= limit) @(posedge clk);
        checks++;
        if (!aw_hit) fail($sformatf("WAIT_AW: no write to %h within %0d cycles", aw_window.base,
                                    limit));
      end

      "REC_CLUSTERS": begin
        longint unsigned mask;
        longint unsigned count;
        logic [7:0] used;
        mask  = hex_word(text);
        count = dec_word(text);
        used  = '0;
        for (int n = 0; n < int'(count); n++) begin
          longint unsigned addr;
          tb_pkg::line_t line;
          addr = hex_word(text) + 6;
          line = tb_pkg::mem_read(addr);
          if (line[8*(addr & 63) +: 8] < 8) used[line[8*(addr & 63) +: 3]] = 1'b1;
          else fail($sformatf("record at %h: cluster %0d", addr - 6, line[8*(addr & 63) +: 8]));
        end
        checks++;
        $display("REC_CLUSTERS %b", used);
        if (used != mask[7:0])
          fail($sformatf("records name clusters %b, expected %b", used, mask[7:0]));
      end

      "PERF_KEYS": begin
        perf_kv_base    = hex_word(text);
        perf_page_bytes = dec_word(text);
        perf_key_bytes  = dec_word(text);
        perf_pages      = dec_word(text);
        perf_on         = 1;
        perf_started    = 0;
      end

      "PERF_REPORT": begin
        perf_report(int'(dec_word(text)));
      end

      // ----------------------------------------------------------------------
      // Stop races, writes timed to read beats and checks of either outcome
      // ----------------------------------------------------------------------

      // A beat is counted at the falling edge before the rising edge that
      // takes it, so that a delay of 0 presents the write at that same edge
      "W_AFTER": begin
        longint unsigned beats;
        longint unsigned delay;
        longint unsigned limit;
        longint unsigned addr;
        longint unsigned value;
        longint unsigned seen;
        longint unsigned start;
        longint unsigned beat_cycle;
        longint unsigned accepted;
        window_t         windows[$];
        beats = dec_word(text);
        delay = dec_word(text);
        limit = dec_word(text);
        addr  = hex_word(text);
        value = hex_word(text);
        forever begin
          window_t window;
          string   word;
          word = next_word(text);
          if (word == "") break;
          void'($sscanf(word, "%h", window.base));
          window.size = dec_word(text);
          windows.push_back(window);
        end
        seen  = 0;
        start = cycle;
        while (seen < beats && cycle - start <= limit) begin
          @(negedge clk);
          for (int port = 0; port < PORTS; port++) begin
            if (rst_n && m_axi_rvalid[port] && m_axi_rready[port] &&
                beat_queue[port][m_axi_rid[port]].size() != 0) begin
              foreach (windows[n]) begin
                if (in_window(windows[n], beat_queue[port][m_axi_rid[port]][0].addr)) begin
                  seen++;
                  break;
                end
              end
            end
          end
        end
        checks++;
        if (seen < beats) begin
          fail($sformatf("W_AFTER: %0d of %0d beats within %0d cycles", seen, beats, limit));
        end else begin
          beat_cycle = cycle;
          repeat (delay) @(negedge clk);
          fork
            reg_write(addr[11:0], value[31:0], 4'hF, 2'b00);
            begin
              bit aw_taken;
              bit w_taken;
              aw_taken = 0;
              w_taken  = 0;
              while (!(aw_taken && w_taken)) begin
                @(posedge clk);
                if (s_axil_awvalid && s_axil_awready) aw_taken = 1;
                if (s_axil_wvalid && s_axil_wready) w_taken = 1;
              end
              accepted = cycle;
            end
          join
          $display("W_AFTER %03h=%h accepted %0d cycles after beat %0d (cycle %0d)", addr[11:0],
                   value[31:0], accepted - beat_cycle, beats, beat_cycle);
        end
      end

      "MEM": begin
        longint unsigned addr;
        tb_pkg::line_t   expected;
        tb_pkg::line_t   mask;
        tb_pkg::line_t   actual;
        string           word;
        addr = hex_word(text);
        word = next_word(text);
        void'($sscanf(word, "%h", expected));
        word = next_word(text);
        void'($sscanf(word, "%h", mask));
        actual = tb_pkg::mem_read(addr);
        checks++;
        if ((actual & mask) !== (expected & mask))
          fail($sformatf("memory %h: %h, expected %h under mask %h", addr, actual, expected,
                         mask));
      end

      "BYTE_IN", "REG_IN": begin
        longint unsigned addr;
        longint unsigned mask;
        longint unsigned found;
        string           allowed;
        bit              hit;
        addr = hex_word(text);
        mask = 64'hFF;
        if (op == "REG_IN") begin
          mask = hex_word(text);
          reg_read(addr[11:0], data, resp);
          found = data & mask[31:0];
        end else begin
          found = tb_pkg::mem_read(addr)[8*(addr % LINE_BYTES) +: 8];
        end
        allowed = text;
        hit     = 0;
        forever begin
          string word;
          longint unsigned value;
          word = next_word(text);
          if (word == "") break;
          void'($sscanf(word, "%h", value));
          if (found == (value & mask)) hit = 1;
        end
        checks++;
        $display("%s %0h: %0h", op, addr, found);
        if (!hit) fail($sformatf("%s %h: %h, expected one of%s", op, addr, found, allowed));
      end

      "IF_BYTE", "IF_REG": begin
        longint unsigned addr;
        longint unsigned mask;
        longint unsigned value;
        longint unsigned found;
        addr = hex_word(text);
        mask = 64'hFF;
        if (op == "IF_REG") begin
          mask = hex_word(text);
          reg_read(addr[11:0], data, resp);
          found = data & mask[31:0];
        end else begin
          found = tb_pkg::mem_read(addr)[8*(addr % LINE_BYTES) +: 8];
        end
        value = hex_word(text);
        if (found == (value & mask)) run_command(text);
      end

      // Counts kept by the script. A TALLY run under IF_REG records which
      // way a race went, so that later checks can follow that outcome.
      "TALLY": begin
        string name;
        name = next_word(text);
        tallies[name] = tally_of(name) + 1;
      end

      "IF_TALLY": begin
        string           name;
        longint unsigned value;
        name  = next_word(text);
        value = dec_word(text);
        if (tally_of(name) == value) run_command(text);
      end

      "R_TALLY": begin
        longint unsigned addr;
        longint unsigned base;
        longint unsigned expected;
        string           name;
        addr     = hex_word(text);
        name     = next_word(text);
        base     = dec_word(text);
        expected = base + tally_of(name);
        reg_read(addr[11:0], data, resp);
        checks++;
        $display("R_TALLY %h: %0d, expected %0d plus %s %0d", addr[11:0], data, base, name,
                 tally_of(name));
        if (data !== expected[31:0] || resp !== 2'b00)
          fail($sformatf("register %h: %0d resp %0d, expected %0d plus %s %0d", addr[11:0],
                         data, resp, base, name, tally_of(name)));
      end

      // Records of 32 bytes at base + 32 n for n below entries, of which low
      // to high must match
      "REC_FIND": begin
        longint unsigned base;
        longint unsigned entries;
        longint unsigned low;
        longint unsigned high;
        logic [255:0]    expected;
        logic [255:0]    mask;
        int              hits;
        string           word;
        base    = hex_word(text);
        entries = dec_word(text);
        low     = dec_word(text);
        high    = dec_word(text);
        word    = next_word(text);
        void'($sscanf(word, "%h", expected));
        word    = next_word(text);
        void'($sscanf(word, "%h", mask));
        hits = 0;
        for (longint unsigned n = 0; n < entries; n++) begin
          longint unsigned addr;
          addr = base + 32 * n;
          if ((tb_pkg::mem_read(addr)[8*(addr % LINE_BYTES) +: 256] & mask) === (expected & mask))
            hits++;
        end
        checks++;
        $display("REC_FIND %h: %0d records match", base, hits);
        if (hits < low || hits > high)
          fail($sformatf("REC_FIND %h: %0d records match %h under %h, expected %0d to %0d", base,
                         hits, expected, mask, low, high));
      end

      "CHECK": begin
        checks++;
        check_memory({case_dir, "/expect_mem.txt"});
        check_outputs({case_dir, "/expect_out.txt"});
`ifdef BSK_GLS
        $display("CHECK survivors: not compared on the netlist");
`else
        if (tb_pkg::surv_monitors != int'(build_clusters(BUILD)))
          fail($sformatf("%0d survivor monitors bound, the build has %0d clusters",
                         tb_pkg::surv_monitors, build_clusters(BUILD)));
        if (tb_pkg::surv_jobs.size() != 0) begin
          checks++;
          if (tb_pkg::surv_monitors == 0)
            fail("survivor monitor not bound: no bsk_cluster instance");
          else if (tb_pkg::surv_unfinished() != 0)
            fail($sformatf("survivor monitor: %0d expected jobs not seen to their last tile",
                           tb_pkg::surv_unfinished()));
        end
`endif
      end

      "END": begin
        repeat (10) @(posedge clk);
        if (checks == 0) fail("the case checked nothing");
        if (tb_pkg::errors == 0)
          $display("PASS %s: %0d checks, %0d cycles", case_dir, checks, cycle);
        else
          $error("FAIL %s: %0d errors", case_dir, tb_pkg::errors);
        script_done = 1;
        $finish;
      end

      "": ;

      default: begin
        bit known;
        run_reconfig_command(op, text, known);
        if (!known) fail($sformatf("unknown command: %s", line));
      end
    endcase
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    int fd;
    int lines;
    string line;
    longint unsigned seed;
    int in_order;

    checks = 0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $error("no +case=<directory>");
      $finish;
    end
    if ($value$plusargs("seed=%d", seed)) tb_pkg::cfg_seed = seed;
    else tb_pkg::cfg_seed = {$urandom, $urandom};
    void'($value$plusargs("latency=%d", tb_pkg::cfg_latency));
    void'($value$plusargs("bp=%d", tb_pkg::cfg_bp));
    if ($value$plusargs("inorder=%d", in_order)) tb_pkg::cfg_rd_in_order = in_order != 0;
    u_host.seed(64'd400);
    script_rng = tb_pkg::rng_seed(64'd500);

    lines = tb_pkg::load_hex({case_dir, "/mem.hex"});
    if (lines < 0) begin
      $error("cannot open %s/mem.hex", case_dir);
      $finish;
    end
    if (tb_pkg::load_surv({case_dir, "/expect_surv.txt"}) < 0) begin
      $error("cannot open %s/expect_surv.txt", case_dir);
      $finish;
    end
    $display("case %s: %0d memory lines, %0d jobs at the cluster, seed %0d", case_dir, lines,
             tb_pkg::surv_jobs.size(), tb_pkg::cfg_seed);

    fd = $fopen({case_dir, "/regs.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/regs.txt", case_dir);
      $finish;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    script_done = 0;
    while (!script_done && !$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      run_command(line);
    end
    $fclose(fd);
    if (!script_done) begin
      fail("the script ended without END");
      $finish;
    end
  end

endmodule
