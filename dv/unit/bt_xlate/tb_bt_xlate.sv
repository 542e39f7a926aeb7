// ============================================================================
// tb_bt_xlate.sv : translator unit testbench, both builds
// ============================================================================

module tb_bt_xlate;

  localparam int unsigned CYCLE_LIMIT = 600000;

  logic        clk;
  logic        small_done;
  logic        large_done;
  int unsigned small_errors;
  int unsigned large_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Benches for one cluster and port, and four clusters and two ports
  // ==========================================================================

  tb_bt_xlate_bench #(
      .CLUSTERS(1),
      .RD_PORTS(1),
      .NAME    ("small")
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .errors(small_errors)
  );

  tb_bt_xlate_bench #(
      .CLUSTERS(4),
      .RD_PORTS(2),
      .NAME    ("large")
  ) u_large (
      .clk   (clk),
      .done  (large_done),
      .errors(large_errors)
  );

  // ==========================================================================
  // End of test and watchdog
  // ==========================================================================

  initial begin
    fork
      begin
        wait (small_done === 1'b1 && large_done === 1'b1);
      end
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        $error("watchdog: %0d cycles without finishing", CYCLE_LIMIT);
        $finish;
      end
    join_any
    if (small_errors + large_errors != 0) begin
      $error("FAIL: %0d errors", small_errors + large_errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
