// ============================================================================
// bsk_lane_max_fv.sv : reported lower bound is the slot's live maximum
// ============================================================================

module bsk_lane_max_fv
  import bsk_pkg::*;
#(
  parameter int unsigned GROUP = 8,
  parameter int unsigned H     = 4,
  parameter int unsigned KBITS = 4
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  // Every input of the lane array is free
  input  logic                                    query_valid,
  input  logic signed [GROUP-1:0][H-1:0][Q_W-1:0] query_q,
  input  logic [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] ub_margin,
  input  logic [GROUP-1:0][KBITS-1:0][BOUND_W-1:0] lb_margin,
  input  logic [GROUP-1:0][CONTEXT_W-1:0]         visible_end,
  input  logic                                    beat_valid,
  input  logic [DATA_W-1:0]                       beat_data,
  input  logic [PLANE_W-1:0]                      beat_plane,
  input  logic [OPEN_TILE_W-1:0]                  beat_tile,
  input  logic [TOKEN_W-1:0]                      beat_token_base,
  input  logic [SLOTS_PER_BEAT_MAX-1:0][SB_SLOT_W-1:0] beat_slots,
  input  logic [2:0]                              beat_count,
  input  logic signed [LANES-1:0][SCORE_W-1:0]    read_scores,
  input  logic [LANES-1:0]                        read_live,
  input  logic                                    stall,
  input  logic signed [OPEN_TILES-1:0][GROUP-1:0][THR_W-1:0] eta,
  input  logic [OPEN_TILES-1:0][GROUP-1:0]        eta_valid
);

  localparam int unsigned TPS   = LANES / GROUP;
  localparam int unsigned RUN_W = 6;

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Lane array with free surroundings
  // ==========================================================================

  bsk_job_if job ();
  bsk_query_if #(
    .GROUP(GROUP),
    .H    (H),
    .KBITS(KBITS)
  ) query ();
  bsk_key_beat_if #(.RUN_W(RUN_W)) key_beat ();
  bsk_sb_port_if sb ();
  bsk_lb_if #(.GROUP(GROUP)) lb ();
  bsk_beat_result_if #(.RUN_W(RUN_W)) beat_result ();

  logic lanes_idle;

  assign job.start = 1'b0;
  assign job.stop  = 1'b0;
  assign job.job   = '0;

  always_comb begin
    query.valid       = query_valid;
    query.h128        = 1'b1;
    query.q           = query_q;
    query.ub_margin   = ub_margin;
    query.lb_margin   = lb_margin;
    query.visible_end = visible_end;
    query.visible_max = '0;

    key_beat.valid      = beat_valid;
    key_beat.data       = beat_data;
    key_beat.plane      = beat_plane;
    key_beat.tile       = beat_tile;
    key_beat.token_base = beat_token_base;
    key_beat.slots      = beat_slots;
    key_beat.slot_count = beat_count;
    key_beat.run        = '0;
    key_beat.run_sector = '0;
    key_beat.lookahead  = 1'b0;

    sb.rd_scores = read_scores;
    sb.rd_live   = read_live;
    sb.stall        = stall;
    sb.stall_lanes  = {(LANES / SB_STALL_LANES) {stall}};
    sb.stall_shared = stall;

    lb.eta       = eta;
    lb.eta_valid = eta_valid;
  end

  bsk_lane_array #(
    .GROUP(GROUP),
    .H_MAX(H),
    .KBITS(KBITS),
    .RUN_W(RUN_W)
  ) u_lane_array (
    .clk        (clk),
    .rst_n      (rst_n),
    .job        (job),
    .query      (query),
    .key_beat   (key_beat),
    .sb         (sb),
    .lb         (lb),
    .beat_result(beat_result),
    .idle       (lanes_idle)
  );

  // ==========================================================================
  // Live maximum of each query at stage 6, carried to stage 8
  // ==========================================================================

  logic signed [BOUND_W-1:0] best_6[GROUP];
  logic        [GROUP-1:0]   found_6;
  logic signed [BOUND_W-1:0] best_7[GROUP];
  logic        [GROUP-1:0]   found_7;
  logic signed [BOUND_W-1:0] best_8[GROUP];
  logic        [GROUP-1:0]   found_8;

  always_comb begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      best_6[query_index]  = '0;
      found_6[query_index] = 1'b0;
      for (int token = 0; token < TPS; token++) begin
        int unsigned lane;
        lane = token * GROUP + query_index;
        if (u_lane_array.live_in_6[lane]
            && (!found_6[query_index] || u_lane_array.lower_6[lane] > best_6[query_index])) begin
          best_6[query_index] = u_lane_array.lower_6[lane];
        end
        found_6[query_index] = found_6[query_index] || u_lane_array.live_in_6[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_lane_array.advance) begin
      best_7  <= best_6;
      found_7 <= found_6;
      best_8  <= best_7;
      found_8 <= found_7;
    end
  end

  // Stage 7 pairs reduce to the same maximum
  logic signed [BOUND_W-1:0] pair_best[GROUP];
  logic        [GROUP-1:0]   pair_found;

  always_comb begin
    for (int query_index = 0; query_index < GROUP; query_index++) begin
      pair_best[query_index]  = '0;
      pair_found[query_index] = 1'b0;
      for (int pair = 0; pair < (TPS + 1) / 2; pair++) begin
        if (u_lane_array.pair_present_7[pair][query_index]
            && (!pair_found[query_index]
                || u_lane_array.pair_bound_7[query_index][pair] > pair_best[query_index])) begin
          pair_best[query_index] = u_lane_array.pair_bound_7[query_index][pair];
        end
        pair_found[query_index] = pair_found[query_index]
                                  || u_lane_array.pair_present_7[pair][query_index];
      end
    end
  end

  // Slot report: live when any lane of the slot left stage 6 live
  logic any_live_7;
  logic any_live_8;

  always_ff @(posedge clk) begin
    if (u_lane_array.advance) begin
      any_live_7 <= (u_lane_array.live_out_6 != '0);
      any_live_8 <= any_live_7;
    end
  end

  always_comb begin
    if (!first_cycle && rst_n) begin
      assert (u_lane_array.slot_live_7 == any_live_7);
      assert (u_lane_array.slot_live_8 == any_live_8);
      if (beat_result.valid) begin
        assert (beat_result.live == any_live_8);
        assert (beat_result.finished
                == (any_live_8 && u_lane_array.stage_item[8].plane == PLANE_W'(KBITS - 1)));
      end
    end
  end

  always_comb begin
    if (!first_cycle && rst_n) begin
      for (int query_index = 0; query_index < GROUP; query_index++) begin
        if (u_lane_array.stage_valid[7]) begin
          assert (pair_found[query_index] == found_7[query_index]);
          if (found_7[query_index]) begin
            assert (pair_best[query_index] == best_7[query_index]);
          end
        end
        if (u_lane_array.stage_valid[8]) begin
          assert (u_lane_array.present_8[query_index] == found_8[query_index]);
          if (found_8[query_index]) begin
            assert (u_lane_array.bound_8[query_index] == best_8[query_index]);
          end
        end
        if (lb.lb_valid) begin
          assert (lb.lb_present[query_index] == found_8[query_index]);
          if (found_8[query_index]) begin
            assert ($signed(lb.lb[query_index]) == best_8[query_index]);
          end
        end
      end
    end
  end

endmodule
