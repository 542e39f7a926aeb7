// ============================================================================
// tb_axi_wr_mem.sv : AXI4 write slave model over the testbench memory
// ============================================================================

module tb_axi_wr_mem #(
  parameter int unsigned ID_W   = 4,
  parameter int unsigned ADDR_W = 64,
  parameter int unsigned DATA_W = 512
) (
  input  logic                clk,
  input  logic                rst_n,

  input  logic                awvalid,
  output logic                awready,
  input  logic [ID_W-1:0]     awid,
  input  logic [ADDR_W-1:0]   awaddr,
  input  logic [7:0]          awlen,
  input  logic [2:0]          awsize,
  input  logic [1:0]          awburst,
  input  logic [3:0]          awcache,
  input  logic [2:0]          awprot,

  input  logic                wvalid,
  output logic                wready,
  input  logic [DATA_W-1:0]   wdata,
  input  logic [DATA_W/8-1:0] wstrb,
  input  logic                wlast,

  output logic                bvalid,
  input  logic                bready,
  output logic [ID_W-1:0]     bid,
  output logic [1:0]          bresp
);

  localparam int unsigned LINE_BYTES = DATA_W / 8;
  localparam logic [1:0]  BURST_INCR = 2'b01;

  typedef struct {
    logic [ID_W-1:0]  id;
    longint unsigned  addr;
    int unsigned      beats;
    int unsigned      taken;
    logic [1:0]       resp;
    longint unsigned  due;
    bit               held;
    int unsigned      generation;
    longint unsigned  release_at;
  } burst_t;

  burst_t           pending[$];   // address accepted, data still arriving
  burst_t           responses[$]; // data complete, response due
  longint unsigned  cycle;
  longint unsigned  rng;
  bit               presenting;
  int               current;
  longint unsigned  beats_written;
  longint unsigned  error_bursts;

  initial begin
    rng           = 64'd1;
    cycle         = 0;
    presenting    = 0;
    beats_written = 0;
    error_bursts  = 0;
  end

  final $display("write port: %0d beats, %0d error responses", beats_written, error_bursts);

  function automatic void protocol_error(input string text);
    tb_pkg::errors++;
    $error("write port: %s", text);
  endfunction

  function automatic void check_request();
    longint unsigned last;
    last = (awaddr & ~64'(LINE_BYTES - 1)) + (longint'(awlen) + 1) * LINE_BYTES - 1;
    if (awsize != 3'd6)
      protocol_error($sformatf("awsize %0d, expected 6 (addr %h)", awsize, awaddr));
    if (awburst != BURST_INCR)
      protocol_error($sformatf("awburst %0d, expected INCR (addr %h)", awburst, awaddr));
    if ((awaddr >> 12) != (last >> 12))
      protocol_error($sformatf("burst %h len %0d crosses 4 KiB", awaddr, awlen));
  endfunction

  function automatic bit released(input int n);
    if (!responses[n].held) return 1;
    if (responses[n].generation != tb_pkg::wr_hold_generation) return 1;
    return responses[n].release_at != 0 && cycle >= responses[n].release_at;
  endfunction

  // oldest complete response of an ID that has no older one waiting
  function automatic int pick_response();
    int eligible[$];
    for (int n = 0; n < responses.size(); n++) begin
      bit older_same_id;
      older_same_id = 0;
      for (int m = 0; m < n; m++) begin
        if (responses[m].id == responses[n].id) older_same_id = 1;
      end
      if (!older_same_id && responses[n].due <= cycle && released(n)) eligible.push_back(n);
    end
    if (eligible.size() == 0) return -1;
    return eligible[tb_pkg::rng_next(rng) % eligible.size()];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      responses.delete();
      awready    <= 1'b0;
      wready     <= 1'b0;
      bvalid     <= 1'b0;
      bid        <= '0;
      bresp      <= 2'b00;
      presenting  = 0;
      rng         = tb_pkg::rng_seed(64'd200);
      cycle       = 0;
    end else begin
      cycle++;

      // address
      if (awvalid && awready) begin
        burst_t burst;
        longint delay;
        check_request();
        burst.id    = awid;
        burst.addr  = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.taken = 0;
        burst.resp  = 2'b00;
        burst.due   = 0;
        delay = tb_pkg::hold_delay(tb_pkg::wr_hold, awaddr & ~64'(LINE_BYTES - 1),
                                   longint'(burst.beats) * LINE_BYTES);
        burst.held       = delay >= 0;
        burst.generation = tb_pkg::wr_hold_generation;
        burst.release_at = (delay > 0) ? cycle + longint'(delay) : 0;
        pending.push_back(burst);
      end

      // data, in address order
      if (wvalid && wready) begin
        if (pending.size() == 0) begin
          protocol_error("data beat with no address");
        end else begin
          longint unsigned beat_addr;
          logic [1:0] resp;
          // an unaligned start (a 32-byte record) addresses its whole line
          beat_addr = (pending[0].addr & ~64'(LINE_BYTES - 1))
                      + longint'(pending[0].taken) * LINE_BYTES;
          if (pending[0].taken == 0 &&
              (wstrb & ((64'd1 << (pending[0].addr % LINE_BYTES)) - 1)) != 0)
            protocol_error($sformatf("strobes %h below the start address %h", wstrb,
                                     pending[0].addr));
          resp = tb_pkg::wr_resp(beat_addr, wstrb);
          if (resp != 2'b00) begin
            if (pending[0].resp == 2'b00) pending[0].resp = resp;
          end else begin
            tb_pkg::mem_write(beat_addr, wdata, wstrb);
          end
          if ($isunknown(wstrb))
            protocol_error($sformatf("unknown strobes at %h", beat_addr));
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (wstrb[b] === 1'b1 && $isunknown(wdata[8*b +: 8])) begin
              protocol_error($sformatf("unknown data in strobed byte %0d at %h", b, beat_addr));
              break;
            end
          end
          pending[0].taken++;
          beats_written++;
          if (wlast != (pending[0].taken == pending[0].beats))
            protocol_error($sformatf("wlast %0d on beat %0d of %0d (addr %h)", wlast,
                                     pending[0].taken, pending[0].beats, pending[0].addr));
          if (pending[0].taken == pending[0].beats) begin
            burst_t done;
            done     = pending.pop_front();
            done.due = cycle + tb_pkg::cfg_wr_latency;
            responses.push_back(done);
          end
        end
      end

      // response
      if (bvalid && bready) begin
        responses.delete(current);
        presenting = 0;
      end
      if (!presenting) begin
        int index;
        index = -1;
        if (!tb_pkg::rng_percent(rng, tb_pkg::cfg_bp)) index = pick_response();
        if (index >= 0) begin
          current    = index;
          presenting = 1;
          bvalid <= 1'b1;
          bid    <= responses[index].id;
          bresp  <= responses[index].resp;
          if (responses[index].resp != 2'b00) error_bursts++;
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= !tb_pkg::rng_percent(rng, tb_pkg::cfg_bp) && !tb_pkg::cfg_wr_stall;
      wready  <= pending.size() != 0 && !tb_pkg::rng_percent(rng, tb_pkg::cfg_bp) &&
                 !tb_pkg::cfg_wr_stall;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  property p_aw_stable;
    @(posedge clk)
      rst_n && awvalid && !awready |=>
        !rst_n || (awvalid && $stable({awid, awaddr, awlen, awsize, awburst}));
  endproperty
  a_aw_stable: assert property (p_aw_stable)
    else begin
      tb_pkg::errors++;
      $error("write port: AW changed before it was accepted");
    end

  property p_w_stable;
    @(posedge clk)
      rst_n && wvalid && !wready |=> !rst_n || (wvalid && $stable({wdata, wstrb, wlast}));
  endproperty
  a_w_stable: assert property (p_w_stable)
    else begin
      tb_pkg::errors++;
      $error("write port: W changed before it was accepted");
    end

endmodule
