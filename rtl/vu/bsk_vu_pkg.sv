// ============================================================================
// bsk_vu_pkg.sv : V unit record format and staging sizes
// ============================================================================

package bsk_vu_pkg;

  import bsk_pkg::*;

  localparam int unsigned STAGE_W = $clog2(V_STAGE_SECTORS);
  localparam int unsigned STAGE_CODES = 1 << STAGE_W;
  localparam int unsigned STAGE_WORDS = V_STAGE_SECTORS * PLANES;
  localparam int unsigned SECTOR_W = 4;
  localparam int unsigned TOKEN_IDX_W = 3;
  localparam int unsigned HALF_SLICES = 1 << TOKEN_IDX_W;
  localparam int unsigned CHUNK_W = 2;
  localparam int unsigned CHUNK_ELEMS = 32;
  localparam int unsigned CONTRIB_W = W_MANT_W + KEY_BITS + ACC_FRAC_SHIFT;
  localparam int unsigned DEN_TERM_W = W_MANT_W + ACC_FRAC_SHIFT;
  localparam int unsigned RS_PARTS = 4;

  // One accumulator chunk: 32 elements of one query row
  typedef logic signed [CHUNK_ELEMS-1:0][ACC_W-1:0] acc_chunk_t;

  // Weight record as held in the weight buffer. A tile start carries the
  // rescale factor of query q in lane q.
  typedef struct packed {
    rec_kind_e                      kind;
    logic                           job_last;
    logic [TOKEN_W-1:0]             token_base;
    logic [STAGE_W-1:0]             stage;
    logic [LANES-1:0][W_MANT_W-1:0] mant;
    logic [LANES-1:0][W_EXP_W-1:0]  expo;
    logic [LANES-1:0]               flag;
  } vu_record_t;

endpackage
