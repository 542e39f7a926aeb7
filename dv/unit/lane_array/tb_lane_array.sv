// ============================================================================
// tb_lane_array.sv : lane array testbench for both group sizes
// ============================================================================

module tb_lane_array;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic done_small;
  logic done_large;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_lane_array_env #(
      .GROUP(8)
  ) u_small (
      .clk (clk),
      .done(done_small)
  );

  tb_lane_array_env #(
      .GROUP(16)
  ) u_large (
      .clk (clk),
      .done(done_large)
  );

  // Finish and watchdog
  initial begin
    int cycles;
    cycles = 0;
    // The environments clear done on their first edge
    @(posedge clk);
    while (!(done_small === 1'b1 && done_large === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $error("watchdog: no finish after %0d cycles", cycles);
        $finish;
      end
    end
    $display("tb_lane_array: done after %0d cycles", cycles);
    $finish;
  end

endmodule
