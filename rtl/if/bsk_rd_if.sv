// ============================================================================
// bsk_rd_if.sv : read client request and routed response
// ============================================================================

interface bsk_rd_if
  import bsk_pkg::*;
#(
  parameter int unsigned TAG_W = 16
) ();

  logic              req_valid;
  logic              req_ready;
  logic [ADDR_W-1:0] req_addr;
  logic [8:0]        req_beats;
  logic [TAG_W-1:0]  req_tag;

  logic              rsp_valid;
  logic [DATA_W-1:0] rsp_data;
  logic              rsp_last;
  logic              rsp_err;
  logic [TAG_W-1:0]  rsp_tag;

  modport client(
    output req_valid, output req_addr, output req_beats, output req_tag,
    input req_ready,
    input rsp_valid, input rsp_data, input rsp_last, input rsp_err, input rsp_tag
  );

  modport server(
    input req_valid, input req_addr, input req_beats, input req_tag,
    output req_ready,
    output rsp_valid, output rsp_data, output rsp_last, output rsp_err, output rsp_tag
  );

endinterface
