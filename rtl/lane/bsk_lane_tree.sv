// ============================================================================
// bsk_lane_tree.sv : one lane's three-stage masked adder tree
// ============================================================================

module bsk_lane_tree
  import bsk_pkg::Q_W;
#(
    parameter int unsigned H_MAX = 128
) (
    input  logic                                         clk,
    input  logic                                         advance,
    input  logic        [            H_MAX-1:0]          key_bits,
    input  logic signed [            H_MAX-1:0][Q_W-1:0] q,
    output logic signed [Q_W+$clog2(H_MAX)-1:0]          dot
);

  // ==========================================================================
  // Tree shape
  // ==========================================================================

  localparam int unsigned DOT_BITS = Q_W + $clog2(H_MAX);
  localparam int unsigned FIRST_GROUP = (H_MAX >= 8) ? 8 : H_MAX;
  localparam int unsigned FIRST_SUMS = H_MAX / FIRST_GROUP;
  localparam int unsigned SECOND_GROUP = (FIRST_SUMS >= 4) ? 4 : FIRST_SUMS;
  localparam int unsigned SECOND_SUMS = FIRST_SUMS / SECOND_GROUP;
  localparam int unsigned FIRST_W = Q_W + $clog2(FIRST_GROUP);
  localparam int unsigned SECOND_W = FIRST_W + $clog2(SECOND_GROUP);

  logic signed [ FIRST_SUMS-1:0][ FIRST_W-1:0] first_sum;
  logic signed [SECOND_SUMS-1:0][SECOND_W-1:0] second_sum;

  // ==========================================================================
  // Masked sums of eight elements
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int group = 0; group < FIRST_SUMS; group++) begin
        logic signed [FIRST_W-1:0] total;
        total = '0;
        for (int element = 0; element < FIRST_GROUP; element++) begin
          if (key_bits[group*FIRST_GROUP+element]) begin
            total = total + FIRST_W'($signed(q[group*FIRST_GROUP+element]));
          end
        end
        first_sum[group] <= total;
      end
    end
  end

  // ==========================================================================
  // Sums of four partials
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int group = 0; group < SECOND_SUMS; group++) begin
        logic signed [SECOND_W-1:0] total;
        total = '0;
        for (int part = 0; part < SECOND_GROUP; part++) begin
          total = total + SECOND_W'($signed(first_sum[group*SECOND_GROUP+part]));
        end
        second_sum[group] <= total;
      end
    end
  end

  // ==========================================================================
  // Lane dot product
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (advance) begin
      logic signed [DOT_BITS-1:0] total;
      total = '0;
      for (int part = 0; part < SECOND_SUMS; part++) begin
        total = total + DOT_BITS'($signed(second_sum[part]));
      end
      dot <= total;
    end
  end

endmodule
