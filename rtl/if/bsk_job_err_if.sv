// ============================================================================
// bsk_job_err_if.sv : job error reports that stop a cluster
// ============================================================================

interface bsk_job_err_if
  import bsk_pkg::*;
();

  logic                 valid;
  logic [CLUSTER_W-1:0] cluster;
  status_e              status;

  modport src(output valid, output cluster, output status);
  modport sink(input valid, input cluster, input status);

endinterface
