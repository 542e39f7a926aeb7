// ============================================================================
// bsk_run_pool.sv : ready key runs and the oldest-tile selection
// ============================================================================

module bsk_run_pool
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Runs entering the queue
    input logic       push_valid,
    input ready_run_t push_run,
    input logic       push_sure,

    // Selection order
    input logic [OPEN_TILE_W-1:0] tile_head,
    input logic                   ids_scarce,

    // Selected run, removed on pool_take
    output logic       pool_any,
    output ready_run_t pool_pick_run,
    output logic       pool_pick_sure,
    input  logic       pool_take,
    output logic       drained
);

  localparam int unsigned READY_DEPTH = SB_SLOTS;
  localparam int unsigned READY_PTR_W = $clog2(READY_DEPTH);
  localparam int unsigned POOL = 16;
  localparam int unsigned POOL_W = $clog2(POOL);
  localparam int unsigned POOL_COUNT_W = $clog2(POOL + 1);
  localparam int unsigned PICK_KEY_W = OPEN_TILE_W + 6;

  // ==========================================================================
  // Ready run queue
  // ==========================================================================

  logic       [READY_PTR_W-1:0] ready_wr_ptr;
  logic       [READY_PTR_W-1:0] ready_rd_ptr;
  logic       [  READY_PTR_W:0] ready_count;
  logic                         ready_pop;
  ready_run_t                   ready_rd_data;
  logic                         ready_rd_sure;
  logic                         ready_rd_pending;

  bsk_ram_1r1w #(
      .WIDTH($bits(ready_run_t) + 1),
      .DEPTH(READY_DEPTH)
  ) u_ready_runs (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(ready_wr_ptr),
      .wr_data({push_sure, push_run}),
      .rd_en  (ready_pop),
      .rd_addr(ready_rd_ptr),
      .rd_data({ready_rd_sure, ready_rd_data})
  );

  // ==========================================================================
  // Pool of runs visible to the selection
  // ==========================================================================

  logic       [        POOL-1:0] pool_valid;
  ready_run_t [        POOL-1:0] pool_run;
  logic       [        POOL-1:0] pool_sure;
  logic       [POOL_COUNT_W-1:0] pool_used;
  logic       [      POOL_W-1:0] pool_pick;
  logic       [      POOL_W-1:0] pool_free_index;

  always_comb begin
    pool_used = '0;
    pool_free_index = '0;
    for (int i = POOL - 1; i >= 0; i--) begin
      if (pool_valid[i]) begin
        pool_used = pool_used + 1'b1;
      end else begin
        pool_free_index = POOL_W'(i);
      end
    end
  end

  assign ready_pop = (ready_count != '0)
                  && ((pool_used + POOL_COUNT_W'(ready_rd_pending)) < POOL_COUNT_W'(POOL));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ready_wr_ptr     <= '0;
      ready_rd_ptr     <= '0;
      ready_count      <= '0;
      ready_rd_pending <= 1'b0;
      pool_valid       <= '0;
    end else begin
      if (push_valid) begin
        ready_wr_ptr <= ready_wr_ptr + 1'b1;
      end
      if (ready_pop) begin
        ready_rd_ptr <= ready_rd_ptr + 1'b1;
      end
      ready_count <= ready_count + (READY_PTR_W + 1)'(push_valid) - (READY_PTR_W + 1)'(ready_pop);
      ready_rd_pending <= ready_pop;
      if (pool_take) begin
        pool_valid[pool_pick] <= 1'b0;
      end
      if (ready_rd_pending) begin
        pool_valid[pool_free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ready_rd_pending) begin
      pool_run[pool_free_index]  <= ready_rd_data;
      pool_sure[pool_free_index] <= ready_rd_sure;
    end
  end

  // Oldest tile first, and its longest run when read IDs are scarce. The
  // keys are registered, so they lag the tile head and the ID count by one
  // cycle, which only affects the order.
  logic [POOL-1:0][PICK_KEY_W-1:0] pool_key;

  always_ff @(posedge clk) begin
    for (int i = 0; i < POOL; i++) begin
      logic [OPEN_TILE_W-1:0] tile;
      logic [            4:0] count;
      if (ready_rd_pending && (pool_free_index == POOL_W'(i))) begin
        tile  = ready_rd_data.tile;
        count = ready_rd_data.count;
      end else begin
        tile  = pool_run[i].tile;
        count = pool_run[i].count;
      end
      pool_key[i] <= {1'b0, tile - tile_head, ids_scarce ? ~count : 5'd0};
    end
  end

  // Selection tree, lower index on a tie
  always_comb begin
    logic [2*POOL-1:1]                 node_valid;
    logic [2*POOL-1:1][PICK_KEY_W-1:0] node_key;
    logic [2*POOL-1:1][    POOL_W-1:0] node_index;
    node_valid = '0;
    node_key   = '0;
    node_index = '0;
    for (int i = 0; i < POOL; i++) begin
      node_valid[POOL+i] = pool_valid[i];
      node_key[POOL+i]   = pool_key[i];
      node_index[POOL+i] = POOL_W'(i);
    end
    for (int n = POOL - 1; n >= 1; n--) begin
      if (node_valid[2*n+1] && (!node_valid[2*n] || (node_key[2*n+1] < node_key[2*n]))) begin
        node_valid[n] = 1'b1;
        node_key[n]   = node_key[2*n+1];
        node_index[n] = node_index[2*n+1];
      end else begin
        node_valid[n] = node_valid[2*n];
        node_key[n]   = node_key[2*n];
        node_index[n] = node_index[2*n];
      end
    end
    pool_any  = node_valid[1];
    pool_pick = node_index[1];
  end

  assign pool_pick_run  = pool_run[pool_pick];
  assign pool_pick_sure = pool_sure[pool_pick];
  assign drained       = !pool_any && (ready_count == '0) && !ready_rd_pending;

endmodule
