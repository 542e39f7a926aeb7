// ============================================================================
// bsk_vu_rescale_lane.sv : accumulator times rescale factor, shifted
// ============================================================================

module bsk_vu_rescale_lane
  import bsk_pkg::*;
  import bsk_vu_pkg::*;
(
    input  logic                                     clk,
    input  logic signed [   ACC_W-1:0]               value,
    input  logic        [RS_PARTS-1:0][W_MANT_W-1:0] mant,
    input  logic        [ W_EXP_W-1:0]               expo,
    output logic signed [   ACC_W-1:0]               result
);

  // Four stages: partial products, pair sums, full sum, shift
  localparam int unsigned PART_W = 16;
  localparam int unsigned TOP_W = ACC_W - 3 * PART_W;
  localparam int unsigned LOW_SUM_W = 2 * PART_W + W_MANT_W;
  localparam int unsigned HIGH_SUM_W = TOP_W + PART_W + W_MANT_W + 1;
  localparam int unsigned FULL_W = ACC_W + W_MANT_W;
  localparam int unsigned SHIFT_W = 7;

  logic        [    2*PART_W-1:0] part0;
  logic        [    2*PART_W-1:0] part1;
  logic        [    2*PART_W-1:0] part2;
  logic signed [TOP_W+W_MANT_W:0] part3;
  logic        [     W_EXP_W-1:0] expo1;
  logic        [   LOW_SUM_W-1:0] low_sum;
  logic signed [  HIGH_SUM_W-1:0] high_sum;
  logic        [     W_EXP_W-1:0] expo2;
  logic signed [      FULL_W-1:0] full_sum;
  logic        [     W_EXP_W-1:0] expo3;
  logic        [     SHIFT_W-1:0] shift;

  always_ff @(posedge clk) begin
    part0 <= value[PART_W-1:0] * mant[0];
    part1 <= value[2*PART_W-1:PART_W] * mant[1];
    part2 <= value[3*PART_W-1:2*PART_W] * mant[2];
    part3 <= $signed(value[ACC_W-1:3*PART_W]) * $signed({1'b0, mant[3]});
    expo1 <= expo;
  end

  always_ff @(posedge clk) begin
    low_sum  <= LOW_SUM_W'(part0) + {part1, PART_W'(0)};
    high_sum <= HIGH_SUM_W'($signed({1'b0, part2})) + (HIGH_SUM_W'(part3) <<< PART_W);
    expo2    <= expo1;
  end

  always_ff @(posedge clk) begin
    full_sum <= (FULL_W'(high_sum) <<< (2 * PART_W)) + FULL_W'($signed({1'b0, low_sum}));
    expo3    <= expo2;
  end

  assign shift = SHIFT_W'(W_MANT_W) + SHIFT_W'(expo3);

  always_ff @(posedge clk) begin
    result <= ACC_W'(full_sum >>> shift);
  end

endmodule
