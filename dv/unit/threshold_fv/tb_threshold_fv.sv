// ============================================================================
// tb_threshold_fv.sv : random tile traffic through the threshold harness
// ============================================================================

module tb_threshold_fv;

  import bsk_pkg::*;

  localparam int unsigned GROUP  = 2;
  localparam int unsigned CODE_W = 9;
  localparam int unsigned CYCLES = 20000;

  logic                          clk;
  logic                          rst_n;
  logic [OFFSET_W-1:0]           offset_in;
  logic                          start_go;
  logic                          stop_go;
  logic                          open_go;
  logic [OPEN_TILE_W-1:0]        first_index;
  logic                          commit_go;
  logic                          bound_go;
  logic [OPEN_TILE_W-1:0]        bound_tile;
  logic [GROUP-1:0]              bound_present;
  logic [GROUP-1:0][CODE_W-1:0]  bound_code;
  logic [OPEN_TILE_W:0]          open_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bsk_threshold_fv #(
    .GROUP (GROUP),
    .CODE_W(CODE_W)
  ) u_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .offset_in    (offset_in),
    .start_go     (start_go),
    .stop_go      (stop_go),
    .open_go      (open_go),
    .first_index  (first_index),
    .commit_go    (commit_go),
    .bound_go     (bound_go),
    .bound_tile   (bound_tile),
    .bound_present(bound_present),
    .bound_code   (bound_code),
    .open_count   (open_count)
  );

  // Phases lean towards a full ring, then towards draining it
  always @(negedge clk) begin
    logic filling;
    filling       = ($time / 2000) % 2 == 0;
    offset_in     <= ($urandom % 4 == 0) ? 32'hFFFF_FFFF : 32'($urandom % 4096);
    start_go      <= ($urandom % 3000 == 0);
    stop_go       <= ($urandom % 5000 == 0);
    open_go       <= ($urandom % 8) < (filling ? 5 : 1);
    first_index   <= OPEN_TILE_W'($urandom);
    commit_go     <= ($urandom % 8) < (filling ? 1 : 4);
    bound_go      <= ($urandom % 2 == 0);
    bound_tile    <= OPEN_TILE_W'($urandom);
    bound_present <= GROUP'($urandom);
    bound_code    <= {GROUP{CODE_W'($urandom)}} ^ (GROUP * CODE_W)'($urandom);
  end

  int unsigned full_count;
  int unsigned commit_count;

  always @(posedge clk) begin
    if (open_count == (OPEN_TILE_W + 1)'(OPEN_TILES)) full_count++;
    if (u_fv.commit_end) commit_count++;
  end

  initial begin
    rst_n         = 1'b0;
    offset_in     = '0;
    start_go      = 1'b0;
    stop_go       = 1'b0;
    open_go       = 1'b0;
    first_index   = '0;
    commit_go     = 1'b0;
    bound_go      = 1'b0;
    bound_tile    = '0;
    bound_present = '0;
    bound_code    = '0;
    full_count    = 0;
    commit_count  = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (full_count == 0 || commit_count < 100) begin
      $error("tb_threshold_fv: ring full %0d cycles, %0d commits", full_count, commit_count);
    end
    $display("tb_threshold_fv: ring full %0d cycles, %0d commits", full_count, commit_count);
    $finish;
  end

endmodule
