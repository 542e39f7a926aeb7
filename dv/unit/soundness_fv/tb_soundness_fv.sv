// ============================================================================
// tb_soundness_fv.sv : random jobs through the pruning soundness harness
// ============================================================================

module tb_soundness_fv;

  import bsk_pkg::*;

  localparam int unsigned JOBS   = 8;
  localparam int unsigned GROUP  = 8;
  localparam int unsigned H      = 4;
  localparam int unsigned KBITS  = 4;
  localparam int unsigned TOKENS = 8;
  localparam int unsigned CYCLES = 400;

  logic             clk;
  logic             rst_n;
  logic [JOBS-1:0]  job_done;
  logic [JOBS-1:0]  pruned_any;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Harness instances, one job each
  // ==========================================================================

  for (genvar job = 0; job < JOBS; job++) begin : g_job
    logic signed [GROUP-1:0][H-1:0][Q_W-1:0]    query_in;
    logic signed [TOKENS-1:0][H-1:0][KBITS-1:0] key_in;
    logic [OFFSET_W-1:0]                        offset_in;
    logic [7:0]                                 group_size_in;
    logic [31:0]                                context_in;
    logic [GROUP-1:0][31:0]                     position_in;
    logic [1:0][SB_SLOT_W-1:0]                  slot_id_in;
    logic [OPEN_TILE_W-1:0]                     tile_base_in;
    logic                                       two_tiles_in;
    logic                                       paired_in;
    logic                                       lookahead_in;
    logic                                       beat_go;
    logic                                       beat_sector;
    logic                                       stall_in;
    logic [1:0][GROUP-1:0]                      eta_valid_in;

    bsk_soundness_fv #(
      .GROUP (GROUP),
      .H     (H),
      .KBITS (KBITS),
      .TOKENS(TOKENS)
    ) u_fv (
      .clk          (clk),
      .rst_n        (rst_n),
      .query_in     (query_in),
      .key_in       (key_in),
      .offset_in    (offset_in),
      .group_size_in(group_size_in),
      .context_in   (context_in),
      .position_in  (position_in),
      .slot_id_in   (slot_id_in),
      .tile_base_in (tile_base_in),
      .two_tiles_in (two_tiles_in),
      .paired_in    (paired_in),
      .lookahead_in (lookahead_in),
      .beat_go      (beat_go),
      .beat_sector  (beat_sector),
      .stall_in     (stall_in),
      .eta_valid_in (eta_valid_in),
      .job_done     (job_done[job]),
      .pruned_any   (pruned_any[job])
    );

    // Job constants, legal by the descriptor checks. Job 3 takes the extreme
    // elements, whose equal scores never prune, so that job 1, the only one
    // with two tiles and lookahead, can prune.
    initial begin
      group_size_in = 8'(1 + $urandom % GROUP);
      context_in    = 32'(1 + $urandom % TOKENS);
      for (int row = 0; row < GROUP; row++) begin
        position_in[row] = 32'($urandom % context_in);
        for (int h = 0; h < H; h++) begin
          query_in[row][h] = (job == 3) ? 12'h800 : Q_W'($urandom);
        end
      end
      for (int token = 0; token < TOKENS; token++) begin
        for (int h = 0; h < H; h++) begin
          key_in[token][h] = (job == 3) ? 4'h8 : KBITS'($urandom);
        end
      end
      offset_in     = (job % 4 == 3) ? 32'hFFFF_FFFF : 32'($urandom % (1 << (job % 4 * 6)));
      slot_id_in[0] = 8'($urandom);
      slot_id_in[1] = slot_id_in[0] + 8'(1 + $urandom % 255);
      tile_base_in  = OPEN_TILE_W'($urandom);
      paired_in     = (job % 3 == 2);
      two_tiles_in  = !paired_in && (job % 2 == 1);
      lookahead_in  = (job % 4 < 2);
      beat_go       = 1'b0;
      beat_sector   = 1'b0;
      stall_in      = 1'b0;
      eta_valid_in  = '0;
    end

    // Scheduler choices and threshold validity
    always @(negedge clk) begin
      beat_go      <= ($urandom % 4 != 0);
      beat_sector  <= 1'($urandom);
      stall_in     <= ($urandom % 8 == 0);
      eta_valid_in <= ($urandom % 8 == 0) ? '0 : {2{GROUP'($urandom | $urandom)}};
    end
  end

  // ==========================================================================
  // Reset, run and verdict
  // ==========================================================================

  initial begin
    int unsigned done_count;
    int unsigned pruned_count;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);

    done_count   = 0;
    pruned_count = 0;
    for (int job = 0; job < JOBS; job++) begin
      done_count   += job_done[job];
      pruned_count += pruned_any[job];
    end
    if (done_count != JOBS) begin
      $error("tb_soundness_fv: %0d of %0d jobs finished", done_count, JOBS);
    end
    if (pruned_count == 0) begin
      $error("tb_soundness_fv: no job pruned a visible pair");
    end
    $display("tb_soundness_fv: %0d jobs finished, %0d with pruning", done_count, pruned_count);
    $finish;
  end

endmodule
