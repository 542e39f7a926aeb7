// ============================================================================
// bsk_append_table_if.sv : append in-flight sector table seen by the scheduler
// ============================================================================

interface bsk_append_table_if
  import bsk_pkg::*;
#(
  parameter int unsigned ENTRIES = 8
) ();

  // An untranslated entry holds every run; a translated one holds runs that
  // cover its physical key or value sector. A header about to be taken holds
  // every run as well.
  logic                              offered;
  logic [ENTRIES-1:0]                valid;
  logic [ENTRIES-1:0]                translated;
  logic [ENTRIES-1:0][ADDR_W-1:0]    kv_base;
  logic [ENTRIES-1:0][PPN_W-1:0]     ppn;
  logic [ENTRIES-1:0][3:0]           sector;

  modport append(output offered, output valid, output translated, output kv_base, output ppn,
                 output sector);
  modport sched(input offered, input valid, input translated, input kv_base, input ppn,
                input sector);

endinterface
