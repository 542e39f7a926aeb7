// ============================================================================
// bsk_wb_done_if.sv : output rows written for a cluster's job
// ============================================================================

interface bsk_wb_done_if
  import bsk_pkg::*;
();

  // Writeback has taken the job's first accumulator beat
  logic                 entered;
  logic [CLUSTER_W-1:0] entered_cluster;

  // Every output write response has returned
  logic                 valid;
  logic                 ready;
  logic [CLUSTER_W-1:0] cluster;
  logic                 write_error;

  modport wb(
    output entered, output entered_cluster,
    output valid, output cluster, output write_error, input ready
  );

  modport cmd(
    input entered, input entered_cluster,
    input valid, input cluster, input write_error, output ready
  );

endinterface
