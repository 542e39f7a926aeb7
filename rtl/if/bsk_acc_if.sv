// ============================================================================
// bsk_acc_if.sv : accumulator rows from the V unit to writeback
// ============================================================================

interface bsk_acc_if
  import bsk_pkg::*;
();

  // One beat of output: 32 elements of one query row
  logic                                valid;
  logic                                ready;
  logic [3:0]                          query;
  logic [1:0]                          chunk;
  logic signed [31:0][ACC_W-1:0]       acc;
  logic [DEN_W-1:0]                    den;
  logic                                last;

  modport vu(
    output valid, output query, output chunk, output acc, output den, output last,
    input ready
  );

  modport wb(
    input valid, input query, input chunk, input acc, input den, input last,
    output ready
  );

endinterface
