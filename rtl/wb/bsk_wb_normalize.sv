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

  localparam int unsigned STAGES = 8;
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

  // Quotient Q carries 48 fraction bits (mantissa 23, reciprocal 25)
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
  logic [   FRAC_W-1:0] x2;
  logic [   FRAC_W-1:0] x3;
  logic [   SEED_W-1:0] seed3;
  logic [PRODUCT_W-1:0] product4;
  logic [   SEED_W-1:0] seed4;
  logic [   FRAC_W-1:0] error5;
  logic [   SEED_W-1:0] seed5;
  logic [  RECIP_W-1:0] recip6;

  logic [   FRAC_W-1:0] den_normal;
  logic [  PRODUCT_W:0] two_minus;
  logic [PRODUCT_W-1:0] refined;

  assign den_normal = FRAC_W'((den1 << (DEN_POS_W'(DEN_W - 1) - den_lead1)) >> (DEN_W - FRAC_W));
  assign two_minus  = (PRODUCT_W + 1)'(1) << PRODUCT_W;
  assign refined    = seed5 * error5;

  always_ff @(posedge clk) begin
    den1      <= in_den;
    den_lead1 <= lead_denominator(in_den);
    den_lead2 <= den_lead1;
    x2        <= den_normal;
    x3        <= x2;
    seed3     <= SEED[x2[FRAC_W-2-:INDEX_W]];
    product4  <= x3 * seed3;
    seed4     <= seed3;
    error5    <= FRAC_W'((two_minus - (PRODUCT_W + 1)'(product4)) >> SEED_W);
    seed5     <= seed4;
    recip6    <= RECIP_W'(refined >> (PRODUCT_W - RECIP_W));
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

  // ==========================================================================
  // Elements: magnitude, normalize, multiply, round
  // ==========================================================================

  for (genvar e = 0; e < ELEMENTS; e++) begin : g_element
    logic                  sign1;
    logic [     MAG_W-1:0] magnitude1;
    logic                  sign2;
    logic [     MAG_W-1:0] magnitude2;
    logic [ MAG_POS_W-1:0] lead2;
    logic                  sign3;
    logic                  zero3;
    logic [ MAG_POS_W-1:0] lead3;
    logic [    FRAC_W-1:0] mant3;
    logic                  sign4;
    logic                  zero4;
    logic [ MAG_POS_W-1:0] lead4;
    logic [    FRAC_W-1:0] mant4;
    logic                  sign5;
    logic                  zero5;
    logic [ MAG_POS_W-1:0] lead5;
    logic [    FRAC_W-1:0] mant5;
    logic                  sign6;
    logic                  zero6;
    logic [ MAG_POS_W-1:0] lead6;
    logic [    FRAC_W-1:0] mant6;
    logic                  sign7;
    logic                  zero7;
    logic [ MAG_POS_W-1:0] lead7;
    logic [QUOTIENT_W-1:0] quotient7;

    logic [    FRAC_W-1:0] shifted;

    assign shifted = FRAC_W'((magnitude2 << (MAG_POS_W'(MAG_W - 1) - lead2)) >> (MAG_W - FRAC_W));

    always_ff @(posedge clk) begin
      sign1      <= in_acc[e][ACC_W-1];
      magnitude1 <= in_acc[e][ACC_W-1] ? MAG_W'(-in_acc[e]) : MAG_W'(in_acc[e]);
      sign2      <= sign1;
      magnitude2 <= magnitude1;
      lead2      <= lead_magnitude(magnitude1);
      sign3      <= sign2;
      zero3      <= magnitude2 == '0;
      lead3      <= lead2;
      mant3      <= shifted;
      sign4      <= sign3;
      zero4      <= zero3;
      lead4      <= lead3;
      mant4      <= mant3;
      sign5      <= sign4;
      zero5      <= zero4;
      lead5      <= lead4;
      mant5      <= mant4;
      sign6      <= sign5;
      zero6      <= zero5;
      lead6      <= lead5;
      mant6      <= mant5;
      sign7      <= sign6;
      zero7      <= zero6;
      lead7      <= lead6;
      quotient7  <= mant6 * recip6;
    end

    // Round to nearest even on the leading eight bits of the quotient
    logic        [           1:0] top;
    logic        [QUOTIENT_W-1:0] aligned;
    logic        [    MANT_W-1:0] mant;
    logic                         round_bit;
    logic                         sticky;
    logic        [      MANT_W:0] rounded;
    logic signed [   SHIFT_W-1:0] exponent;
    logic        [           7:0] biased;
    logic        [    BF16_W-1:0] packed_value;

    always_comb begin
      if (quotient7[Q_POINT+1]) begin
        top = 2'd3;
      end else if (quotient7[Q_POINT]) begin
        top = 2'd2;
      end else if (quotient7[Q_POINT-1]) begin
        top = 2'd1;
      end else begin
        top = 2'd0;
      end
      aligned   = quotient7 << (2'd3 - top);
      mant      = aligned[QUOTIENT_W-1-:MANT_W];
      round_bit = aligned[QUOTIENT_W-1-MANT_W];
      sticky    = |aligned[QUOTIENT_W-2-MANT_W:0];
      rounded   = {1'b0, mant} + (MANT_W + 1)'(round_bit && (sticky || mant[0]));
      exponent  = SHIFT_W'(lead7) - den_lead7 + SHIFT_W'(top) - SHIFT_W'(2);
      biased    = 8'(exponent + SHIFT_W'(BIAS) + SHIFT_W'(rounded[MANT_W]));
      if (zero7) begin
        packed_value = '0;
      end else if (rounded[MANT_W]) begin
        packed_value = {sign7, biased, rounded[MANT_W-1:1]};
      end else begin
        packed_value = {sign7, biased, rounded[MANT_W-2:0]};
      end
    end

    always_ff @(posedge clk) begin
      out_data[e] <= packed_value;
    end
  end

endmodule
