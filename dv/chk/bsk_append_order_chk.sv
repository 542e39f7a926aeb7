// ============================================================================
// bsk_append_order_chk.sv : attention reads against append writes at the top
// ============================================================================

module bsk_append_order_chk
  import bsk_pkg::*;
#(
    parameter int unsigned RD_PORTS = 1,
    parameter int unsigned ENTRIES  = 8,
    parameter int unsigned ENTRY_W  = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [RD_PORTS-1:0]             arvalid,
    input logic [RD_PORTS-1:0]             arready,
    input logic [RD_PORTS-1:0][ADDR_W-1:0] araddr,
    input logic [RD_PORTS-1:0][ LEN_W-1:0] arlen,

    input logic               alloc,
    input logic [ENTRY_W-1:0] tail,
    input logic [ENTRIES-1:0] live,
    input logic               issue_take,
    input logic [ENTRY_W-1:0] issue_ptr,

    input logic              awvalid,
    input logic              awready,
    input logic [ADDR_W-1:0] awaddr,
    input logic [ LEN_W-1:0] awlen
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Packets and their writes
  // ==========================================================================

  // A packet is followed from the cycle its header is accepted until its
  // entry clears, which the append checker ties to its last write response.
  // Its writes are matched to it by issue order, 24 beats a packet.
  localparam int unsigned PACKET_BEATS = 2 * PLANES;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    longint unsigned cycle;
    int unsigned     port;
  } span_t;

  logic            [ ENTRIES-1:0] open;
  logic            [ ENTRIES-1:0] late;
  logic            [ ENTRIES-1:0] live_before;
  logic            [RD_PORTS-1:0] ar_waiting;
  longint unsigned                cycle;
  longint unsigned                accepted    [ENTRIES];
  int unsigned                    beats_issued[ENTRIES];
  span_t                          reads       [ENTRIES] [$];
  span_t                          writes      [ENTRIES] [$];
  int                             aw_order    [      $];

  function automatic bit overlap(input span_t a, input span_t b);
    return (a.first <= b.last) && (b.first <= a.last);
  endfunction

  function automatic span_t span_of(input logic [ADDR_W-1:0] addr, input logic [LEN_W-1:0] len,
                                    input longint unsigned when, input int unsigned port);
    span_t span;
    span.first = 64'(addr);
    span.last  = 64'(addr) + 64 * (64'(len) + 1) - 1;
    span.cycle = when;
    span.port  = port;
    return span;
  endfunction

  function automatic void report(input int unsigned e, input span_t read, input span_t write);
    $display("bsk_append_order_chk: port %0d read at %h first raised ARVALID in cycle %0d, %0s",
             read.port, read.first, read.cycle,
             $sformatf("header of slot %0d accepted in cycle %0d, write at %h unanswered", e,
                       accepted[e], write.first));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      open        <= '0;
      late        <= '0;
      live_before <= '0;
      ar_waiting  <= '0;
      aw_order.delete();
      for (int e = 0; e < ENTRIES; e++) begin
        reads[e].delete();
        writes[e].delete();
      end
    end else begin
      logic [ENTRIES-1:0] open_now;
      logic [ENTRIES-1:0] late_now;
      open_now = open;
      late_now = '0;

      // Header accepted
      if (alloc) begin
        open_now[tail] = 1'b1;
        accepted[tail] = cycle;
        beats_issued[tail] = 0;
        reads[tail].delete();
        writes[tail].delete();
      end

      // Append writes in packet order
      if (issue_take) begin
        aw_order.push_back(int'(issue_ptr));
      end
      if (awvalid && awready && aw_order.size() != 0) begin
        int    e;
        span_t write;
        e = aw_order[0];
        write = span_of(awaddr, awlen, cycle, 0);
        writes[e].push_back(write);
        for (int n = 0; n < reads[e].size(); n++) begin
          if (overlap(reads[e][n], write) && !late_now[e]) begin
            late_now[e] = 1'b1;
            report(e, reads[e][n], write);
          end
        end
        beats_issued[e] += int'(awlen) + 1;
        if (beats_issued[e] >= PACKET_BEATS) begin
          void'(aw_order.pop_front());
        end
      end

      // Reads in the first cycle of their ARVALID
      for (int p = 0; p < RD_PORTS; p++) begin
        if (arvalid[p] && !ar_waiting[p]) begin
          span_t read;
          read = span_of(araddr[p], arlen[p], cycle, p);
          for (int e = 0; e < ENTRIES; e++) begin
            if (open_now[e]) begin
              reads[e].push_back(read);
              for (int n = 0; n < writes[e].size(); n++) begin
                if (overlap(read, writes[e][n]) && !late_now[e]) begin
                  late_now[e] = 1'b1;
                  report(e, read, writes[e][n]);
                end
              end
            end
          end
        end
      end

      // Entry cleared
      for (int e = 0; e < ENTRIES; e++) begin
        if (live_before[e] && !live[e]) begin
          open_now[e] = 1'b0;
          reads[e].delete();
          writes[e].delete();
        end
      end

      open        <= open_now;
      late        <= late_now;
      live_before <= live;
      ar_waiting  <= arvalid & ~arready;
      cycle++;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // No read over a sector with append writes to come or unanswered first
  // raises ARVALID in or after the cycle in which the packet's header was
  // accepted. The flag marks the cycle in which a read and a write of one
  // packet are first seen to meet.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_slot
    read_after_header :
    assert property (!late[e]);
  end

endmodule

bind bsk_attn_top bsk_append_order_chk #(
    .RD_PORTS(RD_PORTS),
    .ENTRIES (APPEND_ENTRIES),
    .ENTRY_W ($clog2(APPEND_ENTRIES))
) u_append_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .arvalid   (m_axi_arvalid),
    .arready   (m_axi_arready),
    .araddr    (m_axi_araddr),
    .arlen     (m_axi_arlen),
    .alloc     (u_kv_append.alloc),
    .tail      (u_kv_append.tail),
    .live      (u_kv_append.live),
    .issue_take(u_kv_append.issue_take),
    .issue_ptr (u_kv_append.issue_ptr),
    .awvalid   (ap_awvalid),
    .awready   (ap_awready),
    .awaddr    (ap_awaddr),
    .awlen     (ap_awlen)
);
