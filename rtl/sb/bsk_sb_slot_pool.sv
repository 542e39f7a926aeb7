// ============================================================================
// bsk_sb_slot_pool.sv : scoreboard slot free list and reservations
// ============================================================================

module bsk_sb_slot_pool
  import bsk_pkg::*;
#(
    parameter int unsigned SLOTS = SB_SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic               reserve_valid,
    input logic [SB_SLOT_W:0] reserve_count,

    input  logic                 alloc_valid,
    output logic                 alloc_ready,
    output logic [SB_SLOT_W-1:0] alloc_slot,

    input logic                 release_valid,
    input logic [SB_SLOT_W-1:0] release_slot,

    input logic                 retire_valid,
    input logic [SB_SLOT_W-1:0] retire_slot,

    output logic [SB_SLOT_W:0] free_count,
    output logic               full
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = SB_SLOT_W + 1;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  // Slots at or above fresh_q have not been handed out since the last clear,
  // so a clear is a pointer reset and the list itself never needs one.
  logic [COUNT_W-1:0] fresh_q;
  logic [ SLOT_W-1:0] list_q       [SLOTS];
  logic [ SLOT_W-1:0] head_q;
  logic [ SLOT_W-1:0] tail_q;
  logic [COUNT_W-1:0] list_count_q;
  logic [ SLOT_W-1:0] list_head_q;
  logic [COUNT_W-1:0] avail;
  logic [COUNT_W-1:0] reserved;

  logic               fresh_left;
  logic               take;
  logic               take_fresh;
  logic               take_list;
  logic [        1:0] push_count;
  logic [ SLOT_W-1:0] push_first;
  logic [ SLOT_W-1:0] push_second;
  logic               push_two;
  logic [ SLOT_W-1:0] tail_next;

  if (SLOTS > (1 << SB_SLOT_W) || SLOTS < 2 || (SLOTS & (SLOTS - 1)) != 0) begin : g_bad_slots
    $error("SLOTS must be a power of two between 2 and %0d", 1 << SB_SLOT_W);
  end

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  assign fresh_left  = fresh_q < COUNT_W'(SLOTS);
  assign alloc_ready = reserved != '0;
  assign alloc_slot  = fresh_left ? SB_SLOT_W'(fresh_q) : SB_SLOT_W'(list_head_q);
  assign take        = alloc_valid && alloc_ready;
  assign take_fresh  = take && fresh_left;
  assign take_list   = take && !fresh_left;

  // --------------------------------------------------------------------------
  // Returns
  // --------------------------------------------------------------------------

  // Release and retirement can return one slot each in the same cycle
  assign push_count  = {1'b0, release_valid} + {1'b0, retire_valid};
  assign push_two    = release_valid && retire_valid;
  assign push_first  = release_valid ? SLOT_W'(release_slot) : SLOT_W'(retire_slot);
  assign push_second = SLOT_W'(retire_slot);
  assign tail_next   = tail_q + SLOT_W'(1);

  always_ff @(posedge clk) begin
    if (push_count != 2'd0) begin
      list_q[tail_q] <= push_first;
    end
    if (push_two) begin
      list_q[tail_next] <= push_second;
    end
  end

  // The head entry is held in a register of its own, so that the list's
  // read mux is off the path to the scheduler's slot tables. A list that
  // empties takes the first slot returned in the same cycle as its head.
  logic [SLOT_W-1:0] head_after_take;

  assign head_after_take = list_q[head_q+SLOT_W'(1)];

  always_ff @(posedge clk) begin
    if (list_count_q == COUNT_W'(take_list)) begin
      list_head_q <= push_first;
    end else if (take_list) begin
      list_head_q <= head_after_take;
    end
  end

  // --------------------------------------------------------------------------
  // Pointers and counts
  // --------------------------------------------------------------------------

  // A reservation is registered as it arrives and counted a cycle later,
  // so the scheduler's page count ends at a register here. The counters
  // run ahead of or behind the true counts by the registered reservation,
  // which is taken off or added back combinationally.
  logic               pending_valid;
  logic [COUNT_W-1:0] pending_count;
  logic [COUNT_W-1:0] pending;
  logic [COUNT_W-1:0] avail_ahead_q;
  logic [COUNT_W-1:0] reserved_behind_q;

  assign pending  = pending_valid ? pending_count : '0;
  assign avail    = avail_ahead_q - pending;
  assign reserved = reserved_behind_q + pending;

  always_ff @(posedge clk) begin
    pending_count <= reserve_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fresh_q           <= '0;
      head_q            <= '0;
      tail_q            <= '0;
      list_count_q      <= '0;
      pending_valid     <= 1'b0;
      avail_ahead_q     <= COUNT_W'(SLOTS);
      reserved_behind_q <= '0;
    end else begin
      if (take_fresh) begin
        fresh_q <= fresh_q + COUNT_W'(1);
      end
      if (take_list) begin
        head_q <= head_q + SLOT_W'(1);
      end
      tail_q            <= tail_q + SLOT_W'(push_count);
      list_count_q      <= list_count_q + COUNT_W'(push_count) - COUNT_W'(take_list);
      pending_valid     <= reserve_valid;
      avail_ahead_q     <= avail_ahead_q + COUNT_W'(push_count) - pending;
      reserved_behind_q <= reserved_behind_q + pending - COUNT_W'(take);
    end
  end

  assign free_count = avail;
  assign full       = avail == COUNT_W'(SLOTS) && reserved == '0;

endmodule
