// ============================================================================
// bsk_xlate_if.sv : block-table lookups, results and epoch releases
// ============================================================================

interface bsk_xlate_if
  import bsk_pkg::*;
#(
  parameter int unsigned TAG_W = 8
) ();

  logic                    req_valid;
  logic                    req_ready;
  logic [CLUSTER_W-1:0]    req_cluster;
  logic [ADDR_W-1:0]       req_bt_base;
  logic [LPAGE_W-1:0]      req_lpage;
  logic [31:0]             req_bt_length;
  logic [7:0]              req_tenant;
  logic [TAG_W-1:0]        req_tag;

  logic                    rsp_valid;
  logic                    rsp_ready;
  logic [PPN_W-1:0]        rsp_ppn;
  logic                    rsp_fault;
  fault_cause_e            rsp_cause;
  logic [31:0]             rsp_entry;
  logic                    rsp_epoch;
  logic [TAG_W-1:0]        rsp_tag;

  // A translated access ends: its last beat returned or it was dropped
  logic                    release_valid;
  logic                    release_epoch;

  modport sched(
    output req_valid, output req_cluster, output req_bt_base, output req_lpage,
    output req_bt_length, output req_tenant, output req_tag, input req_ready,
    input rsp_valid, input rsp_ppn, input rsp_fault, input rsp_cause, input rsp_entry,
    input rsp_epoch, input rsp_tag, output rsp_ready,
    output release_valid, output release_epoch
  );

  modport xlate(
    input req_valid, input req_cluster, input req_bt_base, input req_lpage,
    input req_bt_length, input req_tenant, input req_tag, output req_ready,
    output rsp_valid, output rsp_ppn, output rsp_fault, output rsp_cause, output rsp_entry,
    output rsp_epoch, output rsp_tag, input rsp_ready,
    input release_valid, input release_epoch
  );

endinterface
