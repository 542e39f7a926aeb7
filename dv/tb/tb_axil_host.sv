// ============================================================================
// tb_axil_host.sv : AXI4-Lite host driver with register access tasks
// ============================================================================

module tb_axil_host #(
  parameter int unsigned ADDR_W = 12,
  parameter int unsigned DATA_W = 32
) (
  input  logic                clk,

  output logic                awvalid,
  input  logic                awready,
  output logic [ADDR_W-1:0]   awaddr,
  output logic [2:0]          awprot,
  output logic                wvalid,
  input  logic                wready,
  output logic [DATA_W-1:0]   wdata,
  output logic [DATA_W/8-1:0] wstrb,
  input  logic                bvalid,
  output logic                bready,
  input  logic [1:0]          bresp,

  output logic                arvalid,
  input  logic                arready,
  output logic [ADDR_W-1:0]   araddr,
  output logic [2:0]          arprot,
  input  logic                rvalid,
  output logic                rready,
  input  logic [DATA_W-1:0]   rdata,
  input  logic [1:0]          rresp
);

  localparam int unsigned HANDSHAKE_LIMIT = 10000;

  longint unsigned rng;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = 3'b000;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = 3'b000;
    rready  = 1'b0;
    rng     = 64'd1;
  end

  task automatic seed(input longint unsigned salt);
    rng = tb_pkg::rng_seed(salt);
  endtask

  // The request is driven in the current cycle without waiting for an edge,
  // so a call right after reset release lands in the first cycle out of reset.
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [DATA_W/8-1:0] strb, output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int waited;
    awvalid <= 1'b1;
    awaddr  <= addr;
    awprot  <= tb_pkg::rng_next(rng) % 8;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    aw_done = 0;
    w_done  = 0;
    waited  = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (++waited > HANDSHAKE_LIMIT) begin
        $error("AXI4-Lite write %h: no address or data handshake", addr);
        $finish;
      end
    end
    bready <= !tb_pkg::rng_percent(rng, tb_pkg::cfg_bp);
    waited = 0;
    forever begin
      @(posedge clk);
      if (bvalid && bready) break;
      bready <= !tb_pkg::rng_percent(rng, tb_pkg::cfg_bp);
      if (++waited > HANDSHAKE_LIMIT) begin
        $error("AXI4-Lite write %h: no response", addr);
        $finish;
      end
    end
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic [1:0] resp);
    int waited;
    arvalid <= 1'b1;
    araddr  <= addr;
    arprot  <= tb_pkg::rng_next(rng) % 8;
    waited  = 0;
    forever begin
      @(posedge clk);
      if (arvalid && arready) break;
      if (++waited > HANDSHAKE_LIMIT) begin
        $error("AXI4-Lite read %h: no address handshake", addr);
        $finish;
      end
    end
    arvalid <= 1'b0;
    rready  <= !tb_pkg::rng_percent(rng, tb_pkg::cfg_bp);
    waited  = 0;
    forever begin
      @(posedge clk);
      if (rvalid && rready) break;
      rready <= !tb_pkg::rng_percent(rng, tb_pkg::cfg_bp);
      if (++waited > HANDSHAKE_LIMIT) begin
        $error("AXI4-Lite read %h: no data", addr);
        $finish;
      end
    end
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

endmodule
