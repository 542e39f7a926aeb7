// ============================================================================
// tb_gls_reset.sv : control outputs known after reset from X
// ============================================================================

module tb_gls_reset
  import bsk_pkg::*;
#(
  parameter int unsigned BUILD = BUILD_SMALL
);

  localparam int unsigned PORTS = build_rd_ports(BUILD);

  // ==========================================================================
  // Clock, reset and limits
  // ==========================================================================

  logic clk;
  logic rst_n;

  int unsigned reset_cycles;
  int unsigned settle_cycles;
  int unsigned check_cycles;
  bit          no_reset;

  initial begin
    clk = 1'b0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
    if (!$value$plusargs("settle_cycles=%d", settle_cycles)) settle_cycles = 3;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 200;
    no_reset = $test$plusargs("no_reset");
  end

  always #1 clk = ~clk;

  // ==========================================================================
  // Block ports
  // ==========================================================================

  logic                           s_axil_awready;
  logic                           s_axil_wready;
  logic                           s_axil_bvalid;
  logic [1:0]                     s_axil_bresp;
  logic                           s_axil_arready;
  logic                           s_axil_rvalid;
  logic [AXIL_DATA_W-1:0]         s_axil_rdata;
  logic [1:0]                     s_axil_rresp;

  logic [PORTS-1:0]               m_axi_arvalid;
  logic [PORTS-1:0][RD_ID_W-1:0]  m_axi_arid;
  logic [PORTS-1:0][ADDR_W-1:0]   m_axi_araddr;
  logic [PORTS-1:0][LEN_W-1:0]    m_axi_arlen;
  logic [PORTS-1:0][2:0]          m_axi_arsize;
  logic [PORTS-1:0][1:0]          m_axi_arburst;
  logic [PORTS-1:0][3:0]          m_axi_arcache;
  logic [PORTS-1:0][2:0]          m_axi_arprot;
  logic [PORTS-1:0]               m_axi_rready;

  logic                           m_axi_awvalid;
  logic [WR_ID_W-1:0]             m_axi_awid;
  logic [ADDR_W-1:0]              m_axi_awaddr;
  logic [LEN_W-1:0]               m_axi_awlen;
  logic [2:0]                     m_axi_awsize;
  logic [1:0]                     m_axi_awburst;
  logic [3:0]                     m_axi_awcache;
  logic [2:0]                     m_axi_awprot;
  logic                           m_axi_wvalid;
  logic [DATA_W-1:0]              m_axi_wdata;
  logic [STRB_W-1:0]              m_axi_wstrb;
  logic                           m_axi_wlast;
  logic                           m_axi_bready;

  logic                           s_axis_tready;
  logic                           irq;

  // Every input is held idle and known, so an unknown output comes from the
  // block's own state
  bsk_attn_top u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (1'b0),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  ('0),
    .s_axil_awprot  ('0),
    .s_axil_wvalid  (1'b0),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   ('0),
    .s_axil_wstrb   ('0),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (1'b1),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (1'b0),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  ('0),
    .s_axil_arprot  ('0),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (1'b1),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  ('0),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   ('0),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      ('0),
    .m_axi_rdata    ('0),
    .m_axi_rresp    ('0),
    .m_axi_rlast    ('0),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (1'b0),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (1'b0),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (1'b0),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      ('0),
    .m_axi_bresp    ('0),
    .s_axis_tvalid  (1'b0),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   ('0),
    .s_axis_tlast   (1'b0),
    .irq            (irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  localparam int unsigned CONTROLS = 14;

  string names [CONTROLS] = '{
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp", "s_axil_arready",
    "s_axil_rvalid", "s_axil_rresp", "m_axi_arvalid", "m_axi_rready", "m_axi_awvalid",
    "m_axi_wvalid", "m_axi_bready", "s_axis_tready", "irq"
  };

  function automatic logic [3:0] control(input int unsigned n);
    case (n)
      0:       return 4'(s_axil_awready);
      1:       return 4'(s_axil_wready);
      2:       return 4'(s_axil_bvalid);
      3:       return 4'(s_axil_bresp);
      4:       return 4'(s_axil_arready);
      5:       return 4'(s_axil_rvalid);
      6:       return 4'(s_axil_rresp);
      7:       return 4'(m_axi_arvalid);
      8:       return 4'(m_axi_rready);
      9:       return 4'(m_axi_awvalid);
      10:      return 4'(m_axi_wvalid);
      11:      return 4'(m_axi_bready);
      12:      return 4'(s_axis_tready);
      default: return 4'(irq);
    endcase
  endfunction

  function automatic bit all_known(output string unknown);
    unknown = "";
    for (int unsigned n = 0; n < CONTROLS; n++) begin
      if ($isunknown(control(n))) unknown = {unknown, " ", names[n]};
    end
    return unknown == "";
  endfunction

  function automatic bit any_high();
    return (|{s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
              m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
              s_axis_tready, irq}) !== 1'b0;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int unsigned errors;
  int unsigned first_known;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endtask

  initial begin
    string unknown;
    errors      = 0;
    first_known = 0;
    rst_n       = no_reset ? 1'b1 : 1'b0;
    if (reset_cycles < 3) fail($sformatf("+reset_cycles=%0d, at least 3 are checked", reset_cycles));

    // in reset: from the second edge every control is known and low, and
    // rst_n is sampled low at exactly reset_cycles edges
    repeat (2) @(posedge clk);
    for (int unsigned n = 2; n < reset_cycles; n++) begin
      @(negedge clk);
      if (!no_reset && (!all_known(unknown) || any_high()))
        fail($sformatf("reset cycle %0d: unknown%s, or a valid, ready or irq high", n,
                       unknown));
      @(posedge clk);
    end
    rst_n <= 1'b1;

    // released: known from the settle limit on, and the first known cycle
    for (int unsigned n = 0; n < settle_cycles + check_cycles; n++) begin
      @(negedge clk);
      if (all_known(unknown)) begin
        if (first_known == 0) first_known = n + 1;
      end else if (n >= settle_cycles) begin
        fail($sformatf("cycle %0d after reset: unknown%s", n, unknown));
      end
      @(posedge clk);
    end

    if (first_known == 0)
      fail($sformatf("no cycle with every control known in %0d cycles after reset",
                     settle_cycles + check_cycles));
    else
      $display("GLS reset: %0d reset cycles, controls known from cycle %0d after release, %0d cycles checked",
               reset_cycles, first_known, settle_cycles + check_cycles);
    if (errors == 0) $display("PASS gls reset");
    else $error("FAIL gls reset: %0d errors", errors);
    $finish;
  end

endmodule
