// ============================================================================
// tb_axi_rd_mem.sv : AXI4 read slave model over the testbench memory
// ============================================================================

module tb_axi_rd_mem #(
  parameter int unsigned PORT   = 0,
  parameter int unsigned ID_W   = 6,
  parameter int unsigned ADDR_W = 64,
  parameter int unsigned DATA_W = 512
) (
  input  logic              clk,
  input  logic              rst_n,

  input  logic              arvalid,
  output logic              arready,
  input  logic [ID_W-1:0]   arid,
  input  logic [ADDR_W-1:0] araddr,
  input  logic [7:0]        arlen,
  input  logic [2:0]        arsize,
  input  logic [1:0]        arburst,
  input  logic [3:0]        arcache,
  input  logic [2:0]        arprot,

  output logic              rvalid,
  input  logic              rready,
  output logic [ID_W-1:0]   rid,
  output logic [DATA_W-1:0] rdata,
  output logic [1:0]        rresp,
  output logic              rlast
);

  localparam int unsigned LINE_BYTES = DATA_W / 8;
  localparam int unsigned MAX_LEN    = 15;
  localparam logic [1:0]  BURST_INCR = 2'b01;

  typedef struct {
    int unsigned       uid;
    logic [ID_W-1:0]   id;
    longint unsigned   addr;
    int unsigned       beats;
    int unsigned       sent;
    longint unsigned   due;
    bit                held;
    int unsigned       generation;
    longint unsigned   release_at;
    tb_pkg::line_t     lines[$];
    logic [1:0]        resps[$];
  } burst_t;

  burst_t           bursts[$];
  longint unsigned  cycle;
  longint unsigned  rng;
  int unsigned      next_uid;
  int unsigned      current_uid;
  bit               presenting;
  longint unsigned  bursts_seen;
  longint unsigned  beats_sent;
  longint unsigned  error_beats;

  initial begin
    rng         = 64'd1;
    cycle       = 0;
    next_uid    = 0;
    presenting  = 0;
    bursts_seen = 0;
    beats_sent  = 0;
    error_beats = 0;
  end

  final $display("read port %0d: %0d bursts, %0d beats, %0d error beats", PORT, bursts_seen,
                 beats_sent, error_beats);

  function automatic void protocol_error(input string text);
    tb_pkg::errors++;
    $error("read port %0d: %s", PORT, text);
  endfunction

  // ==========================================================================
  // Request checks
  // ==========================================================================

  function automatic void check_request();
    longint unsigned first;
    longint unsigned last;
    first = araddr;
    last  = araddr + (longint'(arlen) + 1) * LINE_BYTES - 1;
    if (arsize != 3'd6)
      protocol_error($sformatf("arsize %0d, expected 6 (addr %h)", arsize, araddr));
    if (arburst != BURST_INCR)
      protocol_error($sformatf("arburst %0d, expected INCR (addr %h)", arburst, araddr));
    if (arlen > MAX_LEN)
      protocol_error($sformatf("arlen %0d above 15 (addr %h)", arlen, araddr));
    if (araddr[5:0] != 0)
      protocol_error($sformatf("address %h not 64-byte aligned", araddr));
    if ((first >> 12) != (last >> 12))
      protocol_error($sformatf("burst %h len %0d crosses 4 KiB", araddr, arlen));
    if (arcache != 4'b0011)
      protocol_error($sformatf("arcache %b, expected 0011", arcache));
    if (arprot != 3'b000)
      protocol_error($sformatf("arprot %b, expected 000", arprot));
  endfunction

  // Reads outstanding, counting the one being accepted. Several reads may
  // share an ID, which AXI4 allows; the memory returns them in issue order.
  function automatic void check_read_limit();
    if (bursts.size() + 1 > tb_pkg::cfg_rd_id_limit)
      protocol_error($sformatf("%0d reads outstanding, limit %0d", bursts.size() + 1,
                               tb_pkg::cfg_rd_id_limit));
  endfunction

  // ==========================================================================
  // Beat selection
  // ==========================================================================

  // A burst may send when its latency has passed and no older burst of the
  // same ID is still open; among those, one is picked at random, so bursts of
  // different IDs return out of order and interleave beat by beat. In issue
  // order the oldest one is taken, so a started burst runs to its last beat.
  function automatic bit released(input int n);
    if (!bursts[n].held) return 1;
    if (bursts[n].generation != tb_pkg::rd_hold_generation) return 1;
    return bursts[n].release_at != 0 && cycle >= bursts[n].release_at;
  endfunction

  function automatic int pick_burst();
    int eligible[$];
    for (int n = 0; n < bursts.size(); n++) begin
      bit older_same_id;
      older_same_id = 0;
      for (int m = 0; m < n; m++) begin
        if (bursts[m].id == bursts[n].id) older_same_id = 1;
      end
      if (!older_same_id && bursts[n].due <= cycle && released(n)) eligible.push_back(n);
    end
    if (eligible.size() == 0) return -1;
    if (tb_pkg::cfg_rd_in_order) return eligible[0];
    return eligible[tb_pkg::rng_next(rng) % eligible.size()];
  endfunction

  function automatic int find_uid(input int unsigned uid);
    for (int n = 0; n < bursts.size(); n++) begin
      if (bursts[n].uid == uid) return n;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Channel state
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      arready    <= 1'b0;
      rvalid     <= 1'b0;
      rid        <= '0;
      rdata      <= '0;
      rresp      <= 2'b00;
      rlast      <= 1'b0;
      presenting  = 0;
      rng         = tb_pkg::rng_seed(64'd100 + PORT);
      cycle       = 0;
    end else begin
      int index;
      cycle++;

      // address
      if (arvalid && arready) begin
        burst_t burst;
        longint delay;
        check_request();
        if (tb_pkg::cfg_rd_id_limit != 0) check_read_limit();
        burst.uid   = next_uid++;
        burst.id    = arid;
        burst.addr  = araddr;
        burst.beats = int'(arlen) + 1;
        burst.sent  = 0;
        burst.due   = cycle + tb_pkg::port_latency(PORT);
        burst.lines.delete();
        burst.resps.delete();
        delay = tb_pkg::hold_delay(tb_pkg::rd_hold, araddr, longint'(burst.beats) * LINE_BYTES);
        burst.held       = delay >= 0;
        burst.generation = tb_pkg::rd_hold_generation;
        burst.release_at = (delay > 0) ? cycle + longint'(delay) : 0;
        if (burst.held) begin
          for (int beat = 0; beat < burst.beats; beat++) begin
            burst.lines.push_back(tb_pkg::mem_read(araddr + longint'(beat) * LINE_BYTES));
            burst.resps.push_back(tb_pkg::rd_resp(araddr + longint'(beat) * LINE_BYTES));
          end
        end
        bursts.push_back(burst);
        bursts_seen++;
      end

      // data accepted
      if (rvalid && rready) begin
        index = find_uid(current_uid);
        bursts[index].sent++;
        beats_sent++;
        if (bursts[index].sent == bursts[index].beats) bursts.delete(index);
        presenting = 0;
      end

      // next beat, held until accepted
      if (!presenting) begin
        index = -1;
        if (!tb_pkg::rng_percent(rng, tb_pkg::port_bp(PORT))) index = pick_burst();
        if (index >= 0) begin
          longint unsigned beat_addr;
          beat_addr   = bursts[index].addr + longint'(bursts[index].sent) * LINE_BYTES;
          current_uid = bursts[index].uid;
          presenting  = 1;
          rvalid <= 1'b1;
          rid    <= bursts[index].id;
          if (bursts[index].held) begin
            rdata <= bursts[index].lines[bursts[index].sent];
            rresp <= bursts[index].resps[bursts[index].sent];
            if (bursts[index].resps[bursts[index].sent] != 2'b00) error_beats++;
          end else begin
            rdata <= tb_pkg::mem_read(beat_addr);
            rresp <= tb_pkg::rd_resp(beat_addr);
            if (tb_pkg::rd_resp(beat_addr) != 2'b00) error_beats++;
          end
          rlast  <= (bursts[index].sent + 1 == bursts[index].beats);
        end else begin
          rvalid <= 1'b0;
        end
      end

      arready <= !tb_pkg::rng_percent(rng, tb_pkg::port_bp(PORT));
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  property p_rready_high;
    @(posedge clk) rst_n && $past(rst_n) |-> rready;
  endproperty
  a_rready_high: assert property (p_rready_high)
    else begin
      tb_pkg::errors++;
      $error("read port %0d: rready low out of reset", PORT);
    end

  property p_ar_stable;
    @(posedge clk)
      rst_n && arvalid && !arready |=>
        !rst_n || (arvalid && $stable({arid, araddr, arlen, arsize, arburst}));
  endproperty
  a_ar_stable: assert property (p_ar_stable)
    else begin
      tb_pkg::errors++;
      $error("read port %0d: AR changed before it was accepted", PORT);
    end

  property p_ar_known;
    @(posedge clk) rst_n && arvalid |-> !$isunknown({arid, araddr, arlen});
  endproperty
  a_ar_known: assert property (p_ar_known)
    else begin
      tb_pkg::errors++;
      $error("read port %0d: AR payload unknown", PORT);
    end

endmodule
