// ============================================================================
// bsk_client_req.sv : read client requests as burst records
// ============================================================================

module bsk_client_req
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1
) (
    // Request sides of the clients
    bsk_rd_if.server  desc_rd,
    bsk_rd_if.server  query_rd[CLUSTERS],
    bsk_vrun_if.sched vrun    [CLUSTERS],

    input logic [CLUSTERS-1:0] query_h128,

    // Requests towards the read ports
    output fetch_req_t                desc_req,
    input  logic                      desc_req_ready,
    output fetch_req_t [CLUSTERS-1:0] query_req,
    output logic       [CLUSTERS-1:0] query_req_valid,
    input  logic       [CLUSTERS-1:0] query_req_ready,
    output fetch_req_t [CLUSTERS-1:0] value_req,
    output logic       [CLUSTERS-1:0] value_req_valid,
    input  logic       [CLUSTERS-1:0] value_req_ready
);

  always_comb begin
    desc_req       = '0;
    desc_req.kind  = CL_DESC;
    desc_req.addr  = desc_rd.req_addr;
    desc_req.beats = desc_rd.req_beats;
    desc_req.tag   = desc_rd.req_tag;
    desc_req.last  = 1'b1;
  end

  assign desc_rd.req_ready = desc_req_ready;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_client
    logic [PAGE_OFFSET_W-1:0] value_offset;
    logic [              8:0] value_beats_req;

    // Value sector s of a page starts 768 * s bytes into its second half
    assign value_offset = (query_h128[c] ? PAGE_OFFSET_W'(12288) : PAGE_OFFSET_W'(6144))
                        + (PAGE_OFFSET_W'(vrun[c].req_first_sector) << 9)
                        + (PAGE_OFFSET_W'(vrun[c].req_first_sector) << 8);
    assign value_beats_req = (9'(vrun[c].req_sectors) << 3) + (9'(vrun[c].req_sectors) << 2);

    always_comb begin
      query_req[c]         = '0;
      query_req[c].kind    = CL_QUERY;
      query_req[c].cluster = CLUSTER_W'(c);
      query_req[c].addr    = query_rd[c].req_addr;
      query_req[c].beats   = query_rd[c].req_beats;
      query_req[c].tag     = query_rd[c].req_tag;
      query_req[c].last    = 1'b1;

      value_req[c]         = '0;
      value_req[c].kind    = CL_VALUE;
      value_req[c].cluster = CLUSTER_W'(c);
      value_req[c].addr    = ADDR_W'(value_offset);
      value_req[c].beats   = value_beats_req;
      value_req[c].last    = 1'b1;
      value_req[c].lpage   = vrun[c].req_lpage;
      value_req[c].sector  = vrun[c].req_first_sector;
      value_req[c].stage   = STAGE_W'(vrun[c].req_stage);
      value_req[c].h128    = query_h128[c];
    end

    assign query_req_valid[c]    = query_rd[c].req_valid;
    assign value_req_valid[c]    = vrun[c].req_valid;
    assign query_rd[c].req_ready = query_req_ready[c];
    assign vrun[c].req_ready     = value_req_ready[c];
  end

endmodule
