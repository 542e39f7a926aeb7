// ============================================================================
// bsk_rec_if.sv : completion and fault record writes through writeback
// ============================================================================

interface bsk_rec_if
  import bsk_pkg::*;
();

  logic               req_valid;
  logic               req_ready;
  logic [ADDR_W-1:0]  req_addr;
  logic [255:0]       req_data;
  logic               req_fault;
  logic [QUEUE_W-1:0] req_queue;

  logic               rsp_valid;
  logic               rsp_fault;
  logic [QUEUE_W-1:0] rsp_queue;
  logic               rsp_err;

  modport cmd(
    output req_valid, output req_addr, output req_data, output req_fault, output req_queue,
    input req_ready,
    input rsp_valid, input rsp_fault, input rsp_queue, input rsp_err
  );

  modport wb(
    input req_valid, input req_addr, input req_data, input req_fault, input req_queue,
    output req_ready,
    output rsp_valid, output rsp_fault, output rsp_queue, output rsp_err
  );

endinterface
