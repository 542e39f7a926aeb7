// ============================================================================
// bsk_job_if.sv : job start, context and stop for one cluster
// ============================================================================

interface bsk_job_if
  import bsk_pkg::*;
();

  logic start;
  job_t job;
  logic stop;

  modport ctrl(output start, output job, output stop);
  modport unit(input start, input job, input stop);

endinterface
