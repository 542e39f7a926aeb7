// ============================================================================
// bsk_softmax.sv : online softmax weights and rescale factors
// ============================================================================

module bsk_softmax
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
           bsk_job_if.unit          job,
           bsk_surv_if.smx          surv,
           bsk_weight_if.smx        weight,
    output logic             [31:0] weight_underflow,
    output logic                    idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned EVALS = 8;
  localparam int unsigned EVAL_SHIFT = $clog2(EVALS);
  localparam int unsigned SLOT_BEATS = LANES / EVALS;
  localparam int unsigned START_BEATS = GROUP / EVALS;
  localparam int unsigned BEAT_W = $clog2(SLOT_BEATS);
  localparam int unsigned DIFF_W = SCORE_W;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = DIFF_W - LOW_W;
  localparam int unsigned LOW_PROD_W = LOW_W + LS_MANT_W;
  localparam int unsigned HIGH_PROD_W = HIGH_W + LS_MANT_W;
  localparam int unsigned PRODUCT_W = DIFF_W + LS_MANT_W;
  localparam int unsigned INTERP_W = 15;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned POP_W = $clog2(EVALS + 1);

  localparam logic [W_MANT_W-1:0] MANT_MAX = '1;

  typedef struct packed {
    rec_kind_e             kind;
    logic [BEAT_W-1:0]     beat;
    logic                  last;
    logic [TILE_NUM_W-1:0] tile_number;
    logic [TOKEN_W-1:0]    token_base;
    logic                  job_last;
  } beat_info_t;

  typedef struct packed {
    rec_kind_e                      kind;
    logic [TILE_NUM_W-1:0]          tile_number;
    logic [TOKEN_W-1:0]             token_base;
    logic                           job_last;
    logic [LANES-1:0][W_MANT_W-1:0] mant;
    logic [LANES-1:0][W_EXP_W-1:0]  expo;
    logic [LANES-1:0]               flag;
  } out_entry_t;

  // ==========================================================================
  // Job settings
  // ==========================================================================

  logic                  flush;
  logic [ LS_MANT_W-1:0] ls_mant;
  logic [LS_SHIFT_W-1:0] ls_shift;

  assign flush = job.start || job.stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ls_mant  <= '0;
      ls_shift <= '0;
    end else if (job.start) begin
      ls_mant  <= job.job.desc.ls_mant;
      ls_shift <= job.job.desc.ls_shift;
    end
  end

  // ==========================================================================
  // Beat sequencing
  // ==========================================================================

  // A record is held by the scoreboard until its last beat issues, so it is
  // read in place. Beat 0 reserves an output entry for the whole record.

  logic [ BEAT_W-1:0] beat;
  logic [ BEAT_W-1:0] last_beat;
  logic               issue;
  logic               issue_last;
  logic [COUNT_W-1:0] free_entries;
  logic               reserve;
  logic               release_entry;

  always_comb begin
    case (surv.kind)
      REC_SLOT:       last_beat = BEAT_W'(SLOT_BEATS - 1);
      REC_TILE_START: last_beat = BEAT_W'(START_BEATS - 1);
      default:        last_beat = '0;
    endcase
  end

  assign issue      = surv.valid && (beat != '0 || free_entries != '0);
  assign issue_last = issue && (beat == last_beat);
  assign reserve    = issue && (beat == '0);
  assign surv.ready = rst_n && issue_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat <= '0;
    end else if (issue) begin
      beat <= issue_last ? '0 : beat + BEAT_W'(1);
    end
  end

  // Tile maximum for the slots of the current tile
  logic signed [GROUP-1:0][SCORE_W-1:0] tile_max;

  always_ff @(posedge clk) begin
    if (surv.valid && surv.ready && surv.kind == REC_TILE_START) begin
      tile_max <= surv.m_tile;
    end
  end

  // ==========================================================================
  // Stage 1: subtract and clamp
  // ==========================================================================

  logic signed [EVALS-1:0][SCORE_W-1:0] minuend;
  logic signed [EVALS-1:0][SCORE_W-1:0] subtrahend;
  logic        [EVALS-1:0]              evaluate;

  for (genvar e = 0; e < EVALS; e++) begin : g_select
    always_comb begin
      minuend[e]    = '0;
      subtrahend[e] = '0;
      evaluate[e]   = 1'b0;
      if (surv.kind == REC_TILE_START) begin
        for (int b = 0; b < START_BEATS; b++) begin
          if (beat == BEAT_W'(b)) begin
            minuend[e] = surv.m_tile[b*EVALS+e];
            subtrahend[e] = surv.g_old[b*EVALS+e];
            evaluate[e]   = surv.m_valid[b*EVALS+e] && surv.g_old_valid[b*EVALS+e] &&
                            (surv.m_tile[b*EVALS+e] != surv.g_old[b*EVALS+e]);
          end
        end
      end else if (surv.kind == REC_SLOT) begin
        for (int b = 0; b < SLOT_BEATS; b++) begin
          if (beat == BEAT_W'(b)) begin
            minuend[e]    = tile_max[(b*EVALS+e)&(GROUP-1)];
            subtrahend[e] = surv.scores[b*EVALS+e];
            evaluate[e]   = surv.keep[b*EVALS+e];
          end
        end
      end
    end
  end

  logic                               s1_valid;
  beat_info_t                         s1_info;
  logic       [EVALS-1:0]             s1_eval;
  logic       [EVALS-1:0][DIFF_W-1:0] s1_diff;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_info.kind        <= surv.kind;
      s1_info.beat        <= beat;
      s1_info.last        <= beat == last_beat;
      s1_info.tile_number <= surv.tile_number;
      s1_info.token_base  <= surv.token_base;
      s1_info.job_last    <= surv.job_last;
      s1_eval             <= evaluate;
    end
  end

  for (genvar e = 0; e < EVALS; e++) begin : g_stage1
    logic signed [SCORE_W:0] difference;

    assign difference = {minuend[e][SCORE_W-1], minuend[e]} -
                        {subtrahend[e][SCORE_W-1], subtrahend[e]};

    always_ff @(posedge clk) begin
      if (issue) begin
        s1_diff[e] <= difference[SCORE_W] ? '0 : difference[DIFF_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Stages 2 and 3: scale multiply in two halves, then their sum
  // ==========================================================================

  logic                                    s2_valid;
  beat_info_t                              s2_info;
  logic       [EVALS-1:0]                  s2_eval;
  logic       [EVALS-1:0][ LOW_PROD_W-1:0] s2_low;
  logic       [EVALS-1:0][HIGH_PROD_W-1:0] s2_high;

  logic                                    s3_valid;
  beat_info_t                              s3_info;
  logic       [EVALS-1:0]                  s3_eval;
  logic       [EVALS-1:0][  PRODUCT_W-1:0] s3_product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_info <= s1_info;
    s2_eval <= s1_eval;
    s3_info <= s2_info;
    s3_eval <= s2_eval;
  end

  for (genvar e = 0; e < EVALS; e++) begin : g_stage23
    always_ff @(posedge clk) begin
      s2_low[e]     <= s1_diff[e][LOW_W-1:0] * ls_mant;
      s2_high[e]    <= s1_diff[e][DIFF_W-1:LOW_W] * ls_mant;
      s3_product[e] <= PRODUCT_W'(s2_low[e]) + {s2_high[e], LOW_W'(0)};
    end
  end

  // ==========================================================================
  // Stage 4: shift, clamp and table lookup
  // ==========================================================================

  logic                                      s4_valid;
  beat_info_t                                s4_info;
  logic       [EVALS-1:0]                    s4_eval;
  logic       [EVALS-1:0][      W_EXP_W-1:0] s4_expo;
  logic       [EVALS-1:0][EXP2_INTERP_W-1:0] s4_interp;
  logic       [EVALS-1:0][ EXP2_TABLE_W-1:0] s4_base;
  logic       [EVALS-1:0][ EXP2_TABLE_W-1:0] s4_next;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_info <= s3_info;
    s4_eval <= s3_eval;
  end

  for (genvar e = 0; e < EVALS; e++) begin : g_stage4
    logic [   PRODUCT_W-1:0] shifted;
    logic [      EXPO_W-1:0] exponent;
    logic [EXP2_TABLE_W-1:0] base;
    logic [EXP2_TABLE_W-1:0] next;

    assign shifted  = s3_product[e] >> ls_shift;
    assign exponent = (|shifted[PRODUCT_W-1:EXPO_W]) ? '1 : shifted[EXPO_W-1:0];

    bsk_exp2_table u_table (
        .index(exponent[EXPO_FRAC_W-1:EXP2_INTERP_W]),
        .base (base),
        .next (next)
    );

    always_ff @(posedge clk) begin
      s4_expo[e]   <= exponent[EXPO_W-1:EXPO_FRAC_W];
      s4_interp[e] <= exponent[EXP2_INTERP_W-1:0];
      s4_base[e]   <= base;
      s4_next[e]   <= next;
    end
  end

  // ==========================================================================
  // Stage 5: interpolation multiply
  // ==========================================================================

  logic                                     s5_valid;
  beat_info_t                               s5_info;
  logic       [EVALS-1:0]                   s5_eval;
  logic       [EVALS-1:0][     W_EXP_W-1:0] s5_expo;
  logic       [EVALS-1:0][EXP2_TABLE_W-1:0] s5_base;
  logic       [EVALS-1:0][    INTERP_W-1:0] s5_step;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_info <= s4_info;
    s5_eval <= s4_eval;
  end

  for (genvar e = 0; e < EVALS; e++) begin : g_stage5
    logic [EXP2_TABLE_W-1:0] slope;

    assign slope = s4_base[e] - s4_next[e];

    always_ff @(posedge clk) begin
      s5_expo[e] <= s4_expo[e];
      s5_base[e] <= s4_base[e];
      s5_step[e] <= INTERP_W'(slope * s4_interp[e]) + INTERP_W'(8);
    end
  end

  // ==========================================================================
  // Stage 6: add and shift into the output entry
  // ==========================================================================

  logic [EVALS-1:0][W_MANT_W-1:0] mant;

  for (genvar e = 0; e < EVALS; e++) begin : g_stage6
    logic [EXP2_TABLE_W-1:0] interpolated;

    assign interpolated = s5_base[e] - EXP2_TABLE_W'(s5_step[e] >> EXP2_INTERP_W);
    assign mant[e] = interpolated[EXP2_TABLE_W-1] ? MANT_MAX : interpolated[W_MANT_W-1:0];
  end

  // ==========================================================================
  // Output entries
  // ==========================================================================

  // The entries are a packed array, so that a write of some fields of an
  // entry is not a masked memory write, whose other bits the equivalence
  // reference would hold as x
  out_entry_t [OUT_DEPTH-1:0] entries;
  logic       [    PTR_W-1:0] write_ptr;
  logic       [    PTR_W-1:0] read_ptr;
  logic       [  COUNT_W-1:0] count;
  logic                       push;
  logic                       pop;

  assign push          = s5_valid && s5_info.last;
  assign pop           = weight.valid && weight.ready;
  assign release_entry = pop;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      count        <= '0;
      free_entries <= COUNT_W'(OUT_DEPTH);
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(OUT_DEPTH - 1)) ? '0 : write_ptr + PTR_W'(1);
      end
      if (pop) begin
        read_ptr <= (read_ptr == PTR_W'(OUT_DEPTH - 1)) ? '0 : read_ptr + PTR_W'(1);
      end
      count        <= count + COUNT_W'(push) - COUNT_W'(pop);
      free_entries <= free_entries - COUNT_W'(reserve) + COUNT_W'(release_entry);
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      entries[write_ptr].kind        <= s5_info.kind;
      entries[write_ptr].tile_number <= s5_info.tile_number;
      entries[write_ptr].token_base  <= s5_info.token_base;
      entries[write_ptr].job_last    <= s5_info.job_last;
      for (int lane = 0; lane < LANES; lane++) begin
        if (s5_info.beat == BEAT_W'(lane >> EVAL_SHIFT)) begin
          entries[write_ptr].mant[lane] <= s5_eval[lane&(EVALS-1)] ? mant[lane&(EVALS-1)] : '0;
          entries[write_ptr].expo[lane] <= s5_eval[lane&(EVALS-1)] ? s5_expo[lane&(EVALS-1)] : '0;
          entries[write_ptr].flag[lane] <= s5_eval[lane&(EVALS-1)];
        end
      end
    end
  end

  // Weight stream
  out_entry_t head;

  assign head               = entries[read_ptr];
  assign weight.valid       = rst_n && (count != '0);
  assign weight.kind        = head.kind;
  assign weight.tile_number = head.tile_number;
  assign weight.token_base  = head.token_base;
  assign weight.job_last    = head.job_last;
  assign weight.w_mant      = head.mant;
  assign weight.w_exp       = head.expo;
  assign weight.keep        = (head.kind == REC_SLOT) ? head.flag : '0;

  for (genvar q = 0; q < GROUP; q++) begin : g_factor
    assign weight.f_mant[q]  = head.mant[q];
    assign weight.f_exp[q]   = head.expo[q];
    assign weight.f_apply[q] = (head.kind == REC_TILE_START) && head.flag[q];
  end

  // ==========================================================================
  // Underflow count and idle
  // ==========================================================================

  logic [POP_W-1:0] underflows;

  always_comb begin
    underflows = '0;
    for (int e = 0; e < EVALS; e++) begin
      underflows += POP_W'(s5_eval[e] && (s5_expo[e] >= W_EXP_W'(UNDERFLOW_EXP)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      weight_underflow <= '0;
    end else if (s5_valid && s5_info.kind == REC_SLOT && !job.stop) begin
      weight_underflow <= weight_underflow + 32'(underflows);
    end
  end

  assign idle = (free_entries == COUNT_W'(OUT_DEPTH)) && (beat == '0);

endmodule
