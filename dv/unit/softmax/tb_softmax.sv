// ============================================================================
// tb_softmax.sv : softmax unit testbench for both group sizes
// ============================================================================

module tb_softmax;

  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic done_small;
  logic done_large;
  int   checked_small;
  int   checked_large;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_softmax_env #(
      .GROUP(8)
  ) u_small (
      .clk    (clk),
      .done   (done_small),
      .checked(checked_small)
  );

  tb_softmax_env #(
      .GROUP(16)
  ) u_large (
      .clk    (clk),
      .done   (done_large),
      .checked(checked_large)
  );

  initial begin
    int cycles;
    cycles = 0;
    // The environments clear done on their first edge
    @(posedge clk);
    while (done_small !== 1'b1 || done_large !== 1'b1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $error("watchdog: no finish after %0d cycles", WATCHDOG);
        $finish;
      end
    end
    if (checked_small < 100 || checked_large < 100) begin
      $error("too few records checked: %0d and %0d", checked_small, checked_large);
    end
    $display("tb_softmax: %0d and %0d weight records checked", checked_small, checked_large);
    $finish;
  end

endmodule
