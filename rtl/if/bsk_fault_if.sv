// ============================================================================
// bsk_fault_if.sv : fault record stream to the command processor
// ============================================================================

interface bsk_fault_if
  import bsk_pkg::*;
();

  logic       valid;
  logic       ready;
  fault_rec_t rec;

  modport src(output valid, output rec, input ready);
  modport sink(input valid, input rec, output ready);

endinterface
