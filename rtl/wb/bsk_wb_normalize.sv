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

  localparam int unsigned STAGES = 6;
  localparam int unsigned MAG_W = ACC_W;
  localparam int unsigned BYTES = (MAG_W + 7) / 8;
  localparam int unsigned BYTE_POS_W = $clog2(BYTES);
  localparam int unsigned DEN_POS_W = $clog2(DEN_W);
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned ENTRIES = 1 << INDEX_W;
  localparam int unsigned SEED_W = 16;
  localparam int unsigned X_W = 16;
  localparam int unsigned PRODUCT_W = X_W + SEED_W;
  localparam int unsigned ERROR_W = 17;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned NUM_W = 16;
  localparam int unsigned ESTIMATE_W = 10;
  localparam int unsigned MANT_W = 8;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned BIAS = 127;
  localparam int unsigned EXP_TOP = MAG_W - 1 + BIAS - 2;
  localparam int unsigned MIDPOINT_W = MANT_W + 1;
  localparam int unsigned PRODUCT_EXACT_W = MIDPOINT_W + DEN_W;
  localparam int unsigned COMPARE_W = PRODUCT_EXACT_W + 4;

  // Denominator copies, one for each group of elements, to keep fan-out low
  localparam int unsigned GROUP = 4;
  localparam int unsigned COPIES = (ELEMENTS + GROUP - 1) / GROUP;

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

  // Leading zero bytes, and leading zeros of the top byte
  function automatic logic [BYTE_POS_W-1:0] zero_bytes(input logic [MAG_W-1:0] value);
    logic [BYTES*8-1:0]    padded;
    logic [BYTE_POS_W-1:0] count;
    padded = {value, (BYTES * 8 - MAG_W)'(0)};
    count  = BYTE_POS_W'(BYTES - 1);
    for (int byte_index = BYTES - 1; byte_index >= 0; byte_index--) begin
      if (padded[BYTES*8-1-8*byte_index-:8] != '0) begin
        count = BYTE_POS_W'(byte_index);
      end
    end
    return count;
  endfunction

  function automatic logic [2:0] zero_bits(input logic [7:0] value);
    logic [2:0] count;
    count = 3'd7;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[bit_index]) begin
        count = 3'(7 - bit_index);
      end
    end
    return count;
  endfunction

  // Leading one position of the denominator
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

  // The 16-bit operands keep the element estimate within 2^-12 of the
  // quotient, inside the half ulp that the exact compare needs. Keep the
  // widths in step with scripts/wb_estimate_bound.py, which checks the bound
  // over every 16-bit denominator prefix.
  logic [         DEN_W-1:0] den_normal1;
  logic [     DEN_POS_W-1:0] den_lead1;
  logic [        SEED_W-1:0] seed2;
  logic [       ERROR_W-1:0] error2;
  logic [         DEN_W-1:0] den_normal2;
  logic [           X_W-1:0] x1;
  logic [        SEED_W-1:0] seed1;
  logic [     PRODUCT_W-1:0] product1;
  logic [SEED_W+ERROR_W-1:0] refined2;

  assign x1       = den_normal1[DEN_W-1-:X_W];
  assign seed1    = SEED[x1[X_W-2-:INDEX_W]];
  assign product1 = x1 * seed1;
  assign refined2 = seed2 * error2;

  // Inverting the product's top bits gives 2 - x * seed one ulp low, which
  // saves a carry chain and stays inside the bound

  always_ff @(posedge clk) begin
    den_lead1   <= lead_denominator(in_den);
    den_normal1 <= in_den << (DEN_POS_W'(DEN_W - 1) - lead_denominator(in_den));
    seed2       <= seed1;
    error2      <= ~ERROR_W'(product1 >> (PRODUCT_W - ERROR_W));
    den_normal2 <= den_normal1;
  end

  logic [RECIP_W-1:0] recip3;

  always_ff @(posedge clk) begin
    recip3 <= RECIP_W'(refined2 >> (SEED_W + ERROR_W - 1 - RECIP_W));
  end

  // Copies of the denominator fields that every element reads. They load
  // straight from one register, and dont_touch keeps synthesis from merging
  // them back into it. Each element then takes its own copy of the
  // normalized denominator for its midpoint product.
  (* dont_touch = "true" *) logic [COPIES-1:0][DEN_POS_W-1:0] den_lead_copy2;
  (* dont_touch = "true" *) logic [COPIES-1:0][    DEN_W-1:0] den_normal3;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    always_ff @(posedge clk) begin
      den_lead_copy2[copy] <= den_lead1;
      den_normal3[copy]    <= den_normal2;
    end
  end

  // ==========================================================================
  // Elements: magnitude, normalize, estimate, exact rounding
  // ==========================================================================

  for (genvar e = 0; e < ELEMENTS; e++) begin : g_element

    localparam int unsigned COPY = e / GROUP;

    // ------------------------------------------------------------------------
    // Magnitude and normalize
    // ------------------------------------------------------------------------

    // The shift is split into whole bytes and the bits within the top byte,
    // so that each of the two stages holds half of its levels.
    logic                  sign1;
    logic [     MAG_W-1:0] magnitude1;
    logic [BYTE_POS_W-1:0] zero_bytes1;
    logic                  sign2;
    logic [     MAG_W-1:0] coarse2;
    logic [BYTE_POS_W-1:0] zero_bytes2;
    logic [           2:0] zero_bits2;
    logic                  sign3;
    logic [     MAG_W-1:0] normal3;
    logic [           5:0] zero_count2;
    logic [     EXP_W-1:0] exponent_base3;

    assign zero_bytes1 = zero_bytes(magnitude1);
    assign zero_bits2  = zero_bits(coarse2[MAG_W-1-:8]);
    assign zero_count2 = {zero_bytes2, zero_bits2};

    always_ff @(posedge clk) begin
      sign1          <= in_acc[e][ACC_W-1];
      magnitude1     <= in_acc[e][ACC_W-1] ? MAG_W'(-in_acc[e]) : MAG_W'(in_acc[e]);
      sign2          <= sign1;
      coarse2        <= magnitude1 << {zero_bytes1, 3'd0};
      zero_bytes2    <= zero_bytes1;
      sign3          <= sign2;
      normal3        <= coarse2 << zero_bits2;
      exponent_base3 <= EXP_W'(EXP_TOP) - EXP_W'(zero_count2) - EXP_W'(den_lead_copy2[COPY]);
    end

    // ------------------------------------------------------------------------
    // Quotient estimate and candidate mantissa
    // ------------------------------------------------------------------------

    // The estimate keeps the quotient from 2^0 down to 2^-9. Its truncated
    // mantissa is the result or one below it, and the exact compare against
    // the midpoint above it decides between the two.
    logic [NUM_W+RECIP_W-1:0] estimate_full;
    logic [   ESTIMATE_W-1:0] estimate;
    logic [              1:0] top;
    logic [       MANT_W-1:0] mant;

    assign estimate_full = normal3[MAG_W-1-:NUM_W] * recip3;
    assign estimate      = ESTIMATE_W'(estimate_full >> (NUM_W + RECIP_W - ESTIMATE_W));

    always_comb begin
      if (estimate[ESTIMATE_W-1]) begin
        top  = 2'd2;
        mant = estimate[ESTIMATE_W-1-:MANT_W];
      end else if (estimate[ESTIMATE_W-2]) begin
        top  = 2'd1;
        mant = estimate[ESTIMATE_W-2-:MANT_W];
      end else begin
        top  = 2'd0;
        mant = estimate[ESTIMATE_W-3-:MANT_W];
      end
    end

    logic              sign4;
    logic [ MAG_W-1:0] normal4;
    logic [MANT_W-1:0] mant4;
    logic [       1:0] top4;
    logic [ EXP_W-1:0] exponent4;

    // The midpoint product takes its operands from registers of its own,
    // apart from the mantissa that is carried on
    (* dont_touch = "true" *) logic [MANT_W-1:0] mant_product4;
    (* dont_touch = "true" *) logic [ DEN_W-1:0] den_normal4;

    always_ff @(posedge clk) begin
      sign4         <= sign3;
      normal4       <= normal3;
      mant4         <= mant;
      mant_product4 <= mant;
      den_normal4   <= den_normal3[COPY];
      top4          <= top;
      exponent4     <= exponent_base3 + EXP_W'(top);
    end

    // ------------------------------------------------------------------------
    // Midpoint times denominator
    // ------------------------------------------------------------------------

    logic                       sign5;
    logic [          MAG_W-1:0] normal5;
    logic [         MANT_W-1:0] mant5;
    logic [                1:0] top5;
    logic [          EXP_W-1:0] exponent5;
    logic [PRODUCT_EXACT_W-1:0] midpoint_product5;

    always_ff @(posedge clk) begin
      sign5             <= sign4;
      normal5           <= normal4;
      mant5             <= mant4;
      top5              <= top4;
      exponent5         <= exponent4;
      midpoint_product5 <= {mant_product4, 1'b1} * den_normal4;
    end

    // ------------------------------------------------------------------------
    // Exact compare, round and pack
    // ------------------------------------------------------------------------

    // With a = normal / 2^57 and d = den / 2^45, the quotient sits above the
    // midpoint exactly when normal > midpoint << (top + 2).
    logic [COMPARE_W-1:0] scaled_midpoint;
    logic                 above;
    logic                 tie;
    logic                 round_up;
    logic [     MANT_W:0] rounded;
    logic [    EXP_W-1:0] biased;
    logic [   BF16_W-1:0] packed_value;

    assign scaled_midpoint = COMPARE_W'(midpoint_product5) << (3'(top5) + 3'd2);

    always_comb begin
      above    = COMPARE_W'(normal5) > scaled_midpoint;
      tie      = COMPARE_W'(normal5) == scaled_midpoint;
      round_up = above || (tie && mant5[0]);
      rounded  = {1'b0, mant5} + (MANT_W + 1)'(round_up);
      biased   = exponent5 + EXP_W'(rounded[MANT_W]);
      if (!normal5[MAG_W-1]) begin
        packed_value = '0;
      end else if (rounded[MANT_W]) begin
        packed_value = {sign5, biased, rounded[MANT_W-1:1]};
      end else begin
        packed_value = {sign5, biased, rounded[MANT_W-2:0]};
      end
    end

    always_ff @(posedge clk) begin
      out_data[e] <= packed_value;
    end
  end

endmodule
