// ============================================================================
// bsk_wb_normalize.sv : accumulator row divide and BF16 rounding
// ============================================================================

module bsk_wb_normalize
  import bsk_pkg::*;
#(
    parameter int unsigned ELEMENTS = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic signed [ELEMENTS-1:0][ ACC_W-1:0] in_acc,
    input  logic        [   DEN_W-1:0]             in_den,
    output logic                                   out_valid,
    output logic        [ELEMENTS-1:0][BF16_W-1:0] out_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned STAGES = 11;
  localparam int unsigned MAG_W = ACC_W;
  localparam int unsigned MAG_POS_W = $clog2(MAG_W);
  localparam int unsigned DEN_POS_W = $clog2(DEN_W);
  localparam int unsigned FRAC_W = 24;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned SEED_W = 16;
  localparam int unsigned PRODUCT_W = FRAC_W + SEED_W;
  localparam int unsigned RECIP_W = 26;
  localparam int unsigned QUOTIENT_W = FRAC_W + RECIP_W;
  localparam int unsigned SHIFT_W = 10;
  localparam int unsigned MANT_W = 8;
  localparam int unsigned BIAS = 127;
  localparam int unsigned ENTRIES = 1 << INDEX_W;
  localparam int unsigned MIDPOINT_W = MANT_W + 1;
  localparam int unsigned PRODUCT_EXACT_W = MIDPOINT_W + DEN_W;
  localparam int unsigned MIDPOINT_SHIFT_MAX = 5;
  localparam int unsigned COMPARE_W = PRODUCT_EXACT_W + MIDPOINT_SHIFT_MAX;

  // The estimate keeps the quotient from 2^1 down to 2^-9, so bit ONE_BIT
  // has weight 1
  localparam int unsigned ESTIMATE_W = MANT_W + 3;
  localparam int unsigned ONE_BIT = ESTIMATE_W - 2;
  localparam int unsigned Q_POINT = 48;

  // ==========================================================================
  // Reciprocal seed table
  // ==========================================================================

  // Entry i is round(2^23 / (129 + 2i)), the reciprocal of the middle of the
  // bin [1 + i/64, 1 + (i+1)/64) with 16 fraction bits. It is built by shift
  // and subtract so that no divide reaches synthesis.
  function automatic logic [SEED_W-1:0] seed_entry(input int unsigned index);
    logic [31:0] divisor;
    logic [31:0] quotient;
    logic [31:0] remainder;
    divisor   = 32'(129 + 2 * index);
    quotient  = '0;
    remainder = '0;
    for (int bit_index = 23; bit_index >= 0; bit_index--) begin
      remainder = {remainder[30:0], (bit_index == 23) ? 1'b1 : 1'b0};
      if (remainder >= divisor) begin
        remainder = remainder - divisor;
        quotient[bit_index] = 1'b1;
      end
    end
    if ((remainder << 1) >= divisor) begin
      quotient = quotient + 32'd1;
    end
    return quotient[SEED_W-1:0];
  endfunction

  function automatic logic [ENTRIES-1:0][SEED_W-1:0] seed_table();
    logic [ENTRIES-1:0][SEED_W-1:0] table_values;
    for (int index = 0; index < ENTRIES; index++) begin
      table_values[index] = seed_entry(index);
    end
    return table_values;
  endfunction

  localparam logic [ENTRIES-1:0][SEED_W-1:0] SEED = seed_table();

  // Leading one positions
  function automatic logic [MAG_POS_W-1:0] lead_magnitude(input logic [MAG_W-1:0] value);
    logic [MAG_POS_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (value[bit_index]) begin
        position = MAG_POS_W'(bit_index);
      end
    end
    return position;
  endfunction

  function automatic logic [DEN_POS_W-1:0] lead_denominator(input logic [DEN_W-1:0] value);
    logic [DEN_POS_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < DEN_W; bit_index++) begin
      if (value[bit_index]) begin
        position = DEN_POS_W'(bit_index);
      end
    end
    return position;
  endfunction

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [STAGES-1:0] valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid[STAGES-1];

  // ==========================================================================
  // Reciprocal: normalize, seed, one Newton step
  // ==========================================================================

  logic [    DEN_W-1:0] den1;
  logic [DEN_POS_W-1:0] den_lead1;
  logic [DEN_POS_W-1:0] den_lead2;
  logic [    DEN_W-1:0] den_normal2;
  logic [   FRAC_W-1:0] x3;
  logic [   SEED_W-1:0] seed3;
  logic [PRODUCT_W-1:0] product4;
  logic [   SEED_W-1:0] seed4;
  logic [   FRAC_W-1:0] error5;
  logic [   SEED_W-1:0] seed5;
  logic [  RECIP_W-1:0] recip6;

  logic [   FRAC_W-1:0] x2;
  logic [  PRODUCT_W:0] two_minus;
  logic [PRODUCT_W-1:0] refined;

  assign x2        = den_normal2[DEN_W-1-:FRAC_W];
  assign two_minus = (PRODUCT_W + 1)'(1) << PRODUCT_W;
  assign refined   = seed5 * error5;

  always_ff @(posedge clk) begin
    den1        <= in_den;
    den_lead1   <= lead_denominator(in_den);
    den_lead2   <= den_lead1;
    den_normal2 <= den1 << (DEN_POS_W'(DEN_W - 1) - den_lead1);
    x3          <= x2;
    seed3       <= SEED[x2[FRAC_W-2-:INDEX_W]];
    product4    <= x3 * seed3;
    seed4       <= seed3;
    error5      <= FRAC_W'((two_minus - (PRODUCT_W + 1)'(product4)) >> SEED_W);
    seed5       <= seed4;
    recip6      <= RECIP_W'(refined >> (PRODUCT_W - RECIP_W));
  end

  // Exponent difference travels with the elements from stage 3
  logic signed [SHIFT_W-1:0] den_lead3;
  logic signed [SHIFT_W-1:0] den_lead4;
  logic signed [SHIFT_W-1:0] den_lead5;
  logic signed [SHIFT_W-1:0] den_lead6;
  logic signed [SHIFT_W-1:0] den_lead7;

  always_ff @(posedge clk) begin
    den_lead3 <= SHIFT_W'(den_lead2);
    den_lead4 <= den_lead3;
    den_lead5 <= den_lead4;
    den_lead6 <= den_lead5;
    den_lead7 <= den_lead6;
  end

  // Full normalized denominator for the exact midpoint product
  logic [DEN_W-1:0] den_normal3;
  logic [DEN_W-1:0] den_normal4;
  logic [DEN_W-1:0] den_normal5;
  logic [DEN_W-1:0] den_normal6;
  logic [DEN_W-1:0] den_normal7;
  logic [DEN_W-1:0] den_normal8;

  always_ff @(posedge clk) begin
    den_normal3 <= den_normal2;
    den_normal4 <= den_normal3;
    den_normal5 <= den_normal4;
    den_normal6 <= den_normal5;
    den_normal7 <= den_normal6;
    den_normal8 <= den_normal7;
  end

  // ==========================================================================
  // Elements: magnitude, normalize, estimate, exact rounding
  // ==========================================================================

  for (genvar e = 0; e < ELEMENTS; e++) begin : g_element

    // ------------------------------------------------------------------------
    // Magnitude and normalize
    // ------------------------------------------------------------------------

    logic                 sign1;
    logic [    MAG_W-1:0] magnitude1;
    logic                 sign2;
    logic [    MAG_W-1:0] magnitude2;
    logic [MAG_POS_W-1:0] lead2;
    logic                 sign3;
    logic                 zero3;
    logic [MAG_POS_W-1:0] lead3;
    logic [    MAG_W-1:0] normal3;

    always_ff @(posedge clk) begin
      sign1      <= in_acc[e][ACC_W-1];
      magnitude1 <= in_acc[e][ACC_W-1] ? MAG_W'(-in_acc[e]) : MAG_W'(in_acc[e]);
      sign2      <= sign1;
      magnitude2 <= magnitude1;
      lead2      <= lead_magnitude(magnitude1);
      sign3      <= sign2;
      zero3      <= magnitude2 == '0;
      lead3      <= lead2;
      normal3    <= magnitude2 << (MAG_POS_W'(MAG_W - 1) - lead2);
    end

    // ------------------------------------------------------------------------
    // Quotient estimate
    // ------------------------------------------------------------------------

    logic                  sign4;
    logic                  zero4;
    logic [ MAG_POS_W-1:0] lead4;
    logic [     MAG_W-1:0] normal4;
    logic                  sign5;
    logic                  zero5;
    logic [ MAG_POS_W-1:0] lead5;
    logic [     MAG_W-1:0] normal5;
    logic                  sign6;
    logic                  zero6;
    logic [ MAG_POS_W-1:0] lead6;
    logic [     MAG_W-1:0] normal6;
    logic                  sign7;
    logic                  zero7;
    logic [ MAG_POS_W-1:0] lead7;
    logic [     MAG_W-1:0] normal7;
    logic [ESTIMATE_W-1:0] estimate7;

    always_ff @(posedge clk) begin
      sign4   <= sign3;
      zero4   <= zero3;
      lead4   <= lead3;
      normal4 <= normal3;
      sign5   <= sign4;
      zero5   <= zero4;
      lead5   <= lead4;
      normal5 <= normal4;
      sign6   <= sign5;
      zero6   <= zero5;
      lead6   <= lead5;
      normal6 <= normal5;
      sign7   <= sign6;
      zero7   <= zero6;
      lead7   <= lead6;
      normal7 <= normal6;
    end

    always_ff @(posedge clk) begin
      estimate7 <= ESTIMATE_W'((QUOTIENT_W'(normal6[MAG_W-1-:FRAC_W]) * QUOTIENT_W'(recip6))
                               >> (Q_POINT - ONE_BIT));
    end

    // ------------------------------------------------------------------------
    // Candidate mantissa
    // ------------------------------------------------------------------------

    // The estimate is within a small fraction of a BF16 ulp, so its truncated
    // mantissa mant is the result or one below it. The exact compare against
    // the midpoint above mant decides between the two.
    logic [       1:0] top;
    logic [MANT_W-1:0] mant;

    always_comb begin
      if (estimate7[ONE_BIT+1]) begin
        top = 2'd3;
      end else if (estimate7[ONE_BIT]) begin
        top = 2'd2;
      end else if (estimate7[ONE_BIT-1]) begin
        top = 2'd1;
      end else begin
        top = 2'd0;
      end
      case (top)
        2'd3:    mant = estimate7[ESTIMATE_W-1-:MANT_W];
        2'd2:    mant = estimate7[ESTIMATE_W-2-:MANT_W];
        2'd1:    mant = estimate7[ESTIMATE_W-3-:MANT_W];
        default: mant = estimate7[ESTIMATE_W-4-:MANT_W];
      endcase
    end

    logic                      sign8;
    logic                      zero8;
    logic        [  MAG_W-1:0] normal8;
    logic        [ MANT_W-1:0] mant8;
    logic        [        1:0] top8;
    logic signed [SHIFT_W-1:0] exponent8;

    always_ff @(posedge clk) begin
      sign8     <= sign7;
      zero8     <= zero7;
      normal8   <= normal7;
      mant8     <= mant;
      top8      <= top;
      exponent8 <= SHIFT_W'(lead7) - den_lead7 + SHIFT_W'(top) - SHIFT_W'(2);
    end

    // ------------------------------------------------------------------------
    // Midpoint times denominator
    // ------------------------------------------------------------------------

    logic                              sign9;
    logic                              zero9;
    logic        [          MAG_W-1:0] normal9;
    logic        [         MANT_W-1:0] mant9;
    logic        [                1:0] top9;
    logic signed [        SHIFT_W-1:0] exponent9;
    logic        [PRODUCT_EXACT_W-1:0] midpoint_product9;

    always_ff @(posedge clk) begin
      sign9             <= sign8;
      zero9             <= zero8;
      normal9           <= normal8;
      mant9             <= mant8;
      top9              <= top8;
      exponent9         <= exponent8;
      midpoint_product9 <= {mant8, 1'b1} * den_normal8;
    end

    // ------------------------------------------------------------------------
    // Exact compare
    // ------------------------------------------------------------------------

    // With a = normal / 2^57 and d = den / 2^45, the quotient sits above the
    // midpoint exactly when normal > midpoint << (top + 2).
    logic [COMPARE_W-1:0] scaled_midpoint;

    assign scaled_midpoint = COMPARE_W'(midpoint_product9) << (3'(top9) + 3'd2);

    logic                      sign10;
    logic                      zero10;
    logic        [ MANT_W-1:0] mant10;
    logic signed [SHIFT_W-1:0] exponent10;
    logic                      above10;
    logic                      tie10;

    always_ff @(posedge clk) begin
      sign10     <= sign9;
      zero10     <= zero9;
      mant10     <= mant9;
      exponent10 <= exponent9;
      above10    <= COMPARE_W'(normal9) > scaled_midpoint;
      tie10      <= COMPARE_W'(normal9) == scaled_midpoint;
    end

    // ------------------------------------------------------------------------
    // Round and pack
    // ------------------------------------------------------------------------

    logic              round_up;
    logic [  MANT_W:0] rounded;
    logic [       7:0] biased;
    logic [BF16_W-1:0] packed_value;

    always_comb begin
      round_up = above10 || (tie10 && mant10[0]);
      rounded  = {1'b0, mant10} + (MANT_W + 1)'(round_up);
      biased   = 8'(exponent10 + SHIFT_W'(BIAS) + SHIFT_W'(rounded[MANT_W]));
      if (zero10) begin
        packed_value = '0;
      end else if (rounded[MANT_W]) begin
        packed_value = {sign10, biased, rounded[MANT_W-1:1]};
      end else begin
        packed_value = {sign10, biased, rounded[MANT_W-2:0]};
      end
    end

    always_ff @(posedge clk) begin
      out_data[e] <= packed_value;
    end
  end

endmodule
