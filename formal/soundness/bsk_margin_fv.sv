// ============================================================================
// bsk_margin_fv.sv : plane margins bracket one element's exact product
// ============================================================================

module bsk_margin_fv
  import bsk_pkg::Q_W;
  import bsk_pkg::THR_W;
#(
  parameter int unsigned KBITS = 4
) (
  input logic signed [Q_W-1:0]   q,
  input logic        [KBITS-1:0] key,
  input logic        [3:0]       plane
);

  // ==========================================================================
  // Element terms
  // ==========================================================================

  logic signed [THR_W-1:0] partial[KBITS];
  logic signed [THR_W-1:0] exact;
  logic signed [THR_W-1:0] positive;
  logic signed [THR_W-1:0] negative;
  logic signed [THR_W-1:0] ub_margin[KBITS];
  logic signed [THR_W-1:0] lb_margin[KBITS];

  always_comb begin
    logic signed [THR_W-1:0] total;
    positive = (q < 0) ? '0 : THR_W'(q);
    negative = (q < 0) ? THR_W'(q) : '0;
    total    = '0;
    for (int index = 0; index < KBITS; index++) begin
      logic signed [THR_W-1:0] term;
      term = key[KBITS-1-index] ? (THR_W'(q) <<< (KBITS - 1 - index)) : '0;
      total = (index == 0) ? -term : total + term;
      partial[index]   = total;
      ub_margin[index] = (positive <<< (KBITS - 1 - index)) - positive;
      lb_margin[index] = (negative <<< (KBITS - 1 - index)) - negative;
    end
    exact = total;
  end

  // ==========================================================================
  // Bracket at every plane
  // ==========================================================================

  always_comb begin
    for (int index = 0; index < KBITS; index++) begin
      if (plane == 4'(index)) begin
        assert (partial[index] + lb_margin[index] <= exact);
        assert (exact <= partial[index] + ub_margin[index]);
      end
    end
  end

endmodule
