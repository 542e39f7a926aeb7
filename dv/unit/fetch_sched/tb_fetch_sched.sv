// ============================================================================
// tb_fetch_sched.sv : fetch scheduler testbench, both builds
// ============================================================================

module tb_fetch_sched;

  import bsk_pkg::*;

  localparam longint WATCHDOG = 2000000;

  logic   clk;
  longint cycle;
  logic   small_done;
  logic   large_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no completion after %0d cycles", cycle);
      $finish;
    end
    if (small_done && large_done) begin
      $display("done: both builds at cycle %0d", cycle);
      $finish;
    end
  end

  // ==========================================================================
  // Builds, run side by side
  // ==========================================================================

  tb_fetch_env #(
      .BUILD(BUILD_SMALL)
  ) u_small (
      .clk  (clk),
      .cycle(cycle),
      .done (small_done)
  );

  tb_fetch_env #(
      .BUILD(BUILD_LARGE)
  ) u_large (
      .clk  (clk),
      .cycle(cycle),
      .done (large_done)
  );

endmodule
