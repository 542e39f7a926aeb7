// ============================================================================
// bsk_slot_if.sv : scoreboard slot reservation, allocation and release
// ============================================================================

interface bsk_slot_if
  import bsk_pkg::*;
();

  logic [SB_SLOT_W:0]    free_count;

  logic                  reserve_valid;
  logic [SB_SLOT_W:0]    reserve_count;

  logic                  alloc_valid;
  logic                  alloc_ready;
  logic [SB_SLOT_W-1:0]  alloc_slot;

  logic                  release_valid;
  logic [SB_SLOT_W-1:0]  release_slot;

  modport sched(
    input free_count,
    output reserve_valid, output reserve_count,
    output alloc_valid, input alloc_ready, input alloc_slot,
    output release_valid, output release_slot
  );

  modport sb(
    output free_count,
    input reserve_valid, input reserve_count,
    input alloc_valid, output alloc_ready, output alloc_slot,
    input release_valid, input release_slot
  );

endinterface
