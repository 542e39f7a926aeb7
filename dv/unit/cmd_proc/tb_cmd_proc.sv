// ============================================================================
// tb_cmd_proc.sv : command processor testbench, both builds
// ============================================================================

module tb_cmd_proc;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic        clk;
  logic        done_small;
  logic        done_large;
  int unsigned errors_small;
  int unsigned errors_large;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tb_cmd_proc_bench #(
      .BUILD(0)
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  tb_cmd_proc_bench #(
      .BUILD(1)
  ) u_large (
      .clk   (clk),
      .done  (done_large),
      .errors(errors_large)
  );

  initial begin
    cycle = 0;
    // The environments clear done on their first edge
    @(posedge clk);
    while (!(done_small === 1'b1 && done_large === 1'b1)) begin
      @(posedge clk);
      cycle++;
      if (cycle >= WATCHDOG_CYCLES) begin
        $error("watchdog: no finish after %0d cycles (small done %0b, large done %0b)", cycle,
               done_small, done_large);
        $finish;
      end
    end
    if (errors_small + errors_large != 0) begin
      $error("FAIL: %0d errors in the small build, %0d in the large build", errors_small,
             errors_large);
    end else begin
      $display("PASS: command processor, both builds, %0d cycles", cycle);
    end
    $finish;
  end

endmodule
