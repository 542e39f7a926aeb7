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
  logic [COUNT_W-1:0] avail_q;
  logic [COUNT_W-1:0] reserved_q;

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
  assign alloc_ready = reserved_q != '0;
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

  // The reservation arrives late from the scheduler's page count, so both
  // outcomes are summed beforehand and reserve_valid only selects.
  logic [COUNT_W-1:0] avail_kept;
  logic [COUNT_W-1:0] avail_reserved;
  logic [COUNT_W-1:0] reserved_kept;
  logic [COUNT_W-1:0] reserved_added;

  assign avail_kept     = avail_q + COUNT_W'(push_count);
  assign avail_reserved = avail_kept - reserve_count;
  assign reserved_kept  = reserved_q - COUNT_W'(take);
  assign reserved_added = reserved_kept + reserve_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fresh_q      <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      list_count_q <= '0;
      avail_q      <= COUNT_W'(SLOTS);
      reserved_q   <= '0;
    end else begin
      if (take_fresh) begin
        fresh_q <= fresh_q + COUNT_W'(1);
      end
      if (take_list) begin
        head_q <= head_q + SLOT_W'(1);
      end
      tail_q <= tail_q + SLOT_W'(push_count);
      list_count_q <= list_count_q + COUNT_W'(push_count) - COUNT_W'(take_list);
      avail_q      <= reserve_valid ? avail_reserved : avail_kept;
      reserved_q   <= reserve_valid ? reserved_added : reserved_kept;
    end
  end

  assign free_count = avail_q;
  assign full       = avail_q == COUNT_W'(SLOTS) && reserved_q == '0;

endmodule
