// ============================================================================
// bsk_beat_router.sv : deliver released beats of one stream to clients
// ============================================================================

module bsk_beat_router
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned BEAT_DATA_W = DATA_W
) (
    // Beat at the head of the stream
    input  logic                         in_valid,
    output logic                         in_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The cluster field selected this stream already.
    input  beat_meta_t                   in_meta,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [BEAT_DATA_W-1:0] in_data,
    input  logic       [SLOT_WORD_W-1:0] in_slots,

    // Cluster state
    input logic drop_all,
    input logic drop_key,
    input logic error_ready,

    // Read clients: descriptor, fill and query rows
    output logic                   desc_valid,
    output logic                   fill_valid,
    output logic                   query_valid,
    output logic [BEAT_DATA_W-1:0] rsp_data,
    output logic                   rsp_last,
    output logic                   rsp_err,
    output logic [   RD_TAG_W-1:0] rsp_tag,

    // Key beat
    output logic                   key_valid,
    input  logic                   key_ready,
    output logic [    PLANE_W-1:0] key_plane,
    output logic [OPEN_TILE_W-1:0] key_tile,
    output logic [    TOKEN_W-1:0] key_token_base,
    output logic [SLOT_WORD_W-1:0] key_slots,
    output logic [            2:0] key_slot_count,
    output logic [      RUN_W-1:0] key_run,
    output logic [            3:0] key_run_sector,
    output logic                   key_lookahead,

    // Value beat
    output logic               value_valid,
    output logic [STAGE_W-1:0] value_stage,
    output logic [PLANE_W-1:0] value_plane,
    output logic               value_err,

    // Error beat of a job taken, and a read error marked at arrival for its
    // fault record
    output logic                       error_beat,
    output logic                       error_valid,
    output fault_cause_e               error_cause,
    output logic         [ ADDR_W-1:0] error_addr,
    output logic         [LPAGE_W-1:0] error_lpage
);

  logic dropped;
  logic job_kind;
  logic held;

  assign job_kind = (in_meta.kind == CL_QUERY) || (in_meta.kind == CL_KEY)
                 || (in_meta.kind == CL_VALUE);
  assign dropped = job_kind && (drop_all || (drop_key && (in_meta.kind == CL_KEY)));

  // A marked error beat waits while its cluster's previous fault record is
  // still held, also after a stop, so that no record is lost
  assign held = in_meta.fault && !error_ready;

  assign rsp_data = in_data;
  assign rsp_last = in_meta.last;
  assign rsp_err = in_meta.err;
  assign rsp_tag = in_meta.tag;
  assign desc_valid = in_valid && (in_meta.kind == CL_DESC);
  assign fill_valid = in_valid && (in_meta.kind == CL_FILL);
  assign query_valid = in_valid && (in_meta.kind == CL_QUERY) && !dropped && !held;

  assign key_valid = in_valid && (in_meta.kind == CL_KEY) && !dropped && !in_meta.err;
  assign key_plane = in_meta.plane;
  assign key_tile = in_meta.tile;
  assign key_token_base = in_meta.token_base;
  assign key_slots = in_slots;
  assign key_slot_count = in_meta.slot_count;
  assign key_run = in_meta.run;
  assign key_run_sector = in_meta.run_sector;
  assign key_lookahead = in_meta.lookahead;

  assign value_valid = in_valid && (in_meta.kind == CL_VALUE) && !dropped && !held;
  assign value_stage = in_meta.stage;
  assign value_plane = in_meta.plane;
  assign value_err = in_meta.err;

  // Key beats wait for the lanes; every other client always accepts
  always_comb begin
    if (held) begin
      in_ready = 1'b0;
    end else if ((in_meta.kind == CL_KEY) && !dropped && !in_meta.err) begin
      in_ready = key_ready;
    end else begin
      in_ready = 1'b1;
    end
  end

  assign error_beat  = in_valid && in_ready && job_kind && !drop_all && in_meta.err;
  assign error_valid = in_valid && in_meta.fault && error_ready;
  assign error_addr = in_meta.addr;
  assign error_lpage = (in_meta.kind == CL_QUERY) ? '0 : in_meta.lpage;

  always_comb begin
    case (in_meta.kind)
      CL_QUERY: error_cause = FC_QUERY_READ;
      CL_KEY:   error_cause = FC_KEY_READ;
      default:  error_cause = FC_VALUE_READ;
    endcase
  end

endmodule
