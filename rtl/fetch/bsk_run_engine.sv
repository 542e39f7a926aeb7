// ============================================================================
// bsk_run_engine.sv : per-cluster tile opening, key runs and retirement
// ============================================================================

module bsk_run_engine
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned                         CLUSTER     = 0,
    parameter int unsigned                         GROUP       = 8,
    parameter logic        [15:0][LOOKAHEAD_W-1:0] DEPTH_TABLE = LOOKAHEAD_DEPTH
) (
    input logic       clk,
    input logic       rst_n,
    input logic       lookahead_enable,
    input logic [4:0] burst_cap_setting,

    // Job
    input logic                 job_start,
    input logic                 job_stop,
    input logic                 halt,
    input logic                 query_valid,
    input logic                 query_h128,
    input logic [CONTEXT_W-1:0] visible_max,

    // Key runs towards the read port
    output logic                   key_valid,
    input  logic                   key_ready,
    output fetch_req_t             key_req,
    input  logic                   key_issued_valid,
    input  logic       [RUN_W-1:0] key_issued_run,
    input  logic                   port_room,
    input  logic                   ids_scarce,
    input  logic                   ids_idle,

    // Scored beats
    input logic               result_valid,
    input logic [  RUN_W-1:0] result_run,
    input logic [        3:0] result_sector,
    // verilator lint_off UNUSEDSIGNAL
    // The plane of a result is checked against its run in the bound checker.
    input logic [PLANE_W-1:0] result_plane,
    // verilator lint_on UNUSEDSIGNAL
    input logic               result_live,
    input logic               result_finished,
    input logic               result_sure,

    // Scoreboard slots
    input  logic [  SB_SLOT_W:0] slot_free_count,
    output logic                 slot_reserve_valid,
    output logic [  SB_SLOT_W:0] slot_reserve_count,
    output logic                 slot_alloc_valid,
    input  logic                 slot_alloc_ready,
    input  logic [SB_SLOT_W-1:0] slot_alloc_slot,
    output logic                 slot_release_valid,
    output logic [SB_SLOT_W-1:0] slot_release_slot,

    // Threshold tile open
    output logic                   open_valid,
    output logic [OPEN_TILE_W-1:0] open_tile,

    // Retirement
    output logic                   retire_valid,
    input  logic                   retire_ready,
    output logic [OPEN_TILE_W-1:0] retire_tile,
    output logic                   retire_slot_valid,
    output logic [  SB_SLOT_W-1:0] retire_slot,
    output logic [    TOKEN_W-1:0] retire_token_base,
    output logic                   retire_last,
    output logic                   retire_job_last,

    // Slot lookup for beats leaving the reorder buffer
    input  logic                   beat_slot_rd_en,
    input  logic [SECTOR_ID_W-1:0] beat_slot_rd_addr,
    output logic [SLOT_WORD_W-1:0] beat_slot_rd_data,

    // Lookahead beats fetched for sectors their parent run found dead
    output logic       discard_valid,
    output logic [4:0] discard_count,

    output logic active
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned DONE_DEPTH = RUNS;
  localparam int unsigned DONE_PTR_W = RUN_W;
  localparam int unsigned TILE_SEC_W = 6;
  localparam int unsigned PENDING_W = 7;

  // ==========================================================================
  // Job state
  // ==========================================================================

  logic                                         job_active;
  logic                                         walks_busy;
  logic       [            4:0]                 burst_cap;
  logic       [            2:0]                 sps;
  logic       [            1:0]                 sps_shift;
  logic                                         flush;
  logic       [OPEN_TILE_W-1:0]                 tile_head;
  logic       [ OPEN_TILES-1:0][TILE_NUM_W-1:0] tile_number;
  logic                                         gen_valid;
  ready_run_t                                   gen_run;
  logic                                         gen_push;
  logic                                         split_push;
  logic                                         release_room;

  assign flush     = job_stop;
  assign burst_cap = burst_cap_beats(burst_cap_setting);
  assign sps       = slots_per_sector(query_h128, GROUP);
  assign sps_shift = (sps == 3'd4) ? 2'd2 : ((sps == 3'd2) ? 2'd1 : 2'd0);

  // ==========================================================================
  // Open tiles
  // ==========================================================================

  logic                                             done_tile_update;
  logic [                          OPEN_TILE_W-1:0] done_tile;
  logic [                             TILE_SEC_W:0] done_settled;
  logic [                         TILE_SECTORS-1:0] done_finished;
  logic                                             rel_push;
  logic [OPEN_TILE_W+2+4+SECTORS_PER_PLANE_MAX-1:0] rel_entry;

  bsk_tile_ring #(
      .GROUP(GROUP)
  ) u_tiles (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start),
      .job_stop          (job_stop),
      .halt              (halt),
      .query_valid       (query_valid),
      .query_h128        (query_h128),
      .visible_max       (visible_max),
      .burst_cap         (burst_cap),
      .sps               (sps),
      .sps_shift         (sps_shift),
      .gen_valid         (gen_valid),
      .gen_run           (gen_run),
      .gen_push          (gen_push),
      .done_tile_update  (done_tile_update),
      .done_tile         (done_tile),
      .done_settled      (done_settled),
      .done_finished     (done_finished),
      .rel_push          (rel_push),
      .rel_entry         (rel_entry),
      .release_room      (release_room),
      .slot_free_count   (slot_free_count),
      .slot_reserve_valid(slot_reserve_valid),
      .slot_reserve_count(slot_reserve_count),
      .slot_alloc_valid  (slot_alloc_valid),
      .slot_alloc_ready  (slot_alloc_ready),
      .slot_alloc_slot   (slot_alloc_slot),
      .slot_release_valid(slot_release_valid),
      .slot_release_slot (slot_release_slot),
      .open_valid        (open_valid),
      .open_tile         (open_tile),
      .retire_valid      (retire_valid),
      .retire_ready      (retire_ready),
      .retire_tile       (retire_tile),
      .retire_slot_valid (retire_slot_valid),
      .retire_slot       (retire_slot),
      .retire_token_base (retire_token_base),
      .retire_last       (retire_last),
      .retire_job_last   (retire_job_last),
      .beat_slot_rd_en   (beat_slot_rd_en),
      .beat_slot_rd_addr (beat_slot_rd_addr),
      .beat_slot_rd_data (beat_slot_rd_data),
      .job_active        (job_active),
      .tile_head         (tile_head),
      .tile_number       (tile_number),
      .walks_busy        (walks_busy)
  );

  // ==========================================================================
  // Ready run pool
  // ==========================================================================

  ready_run_t split_run;
  logic       split_sure;
  ready_run_t push_run;
  logic       push_valid;
  logic       push_sure;
  logic       pool_any;
  ready_run_t pool_pick_run;
  logic       pool_pick_sure;
  logic       pool_take;
  logic       pool_drained;

  assign gen_push   = gen_valid && !split_push;
  assign push_valid = split_push || gen_push;
  assign push_run   = split_push ? split_run : gen_run;
  assign push_sure  = split_push && split_sure;

  bsk_run_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .push_valid   (push_valid),
      .push_run     (push_run),
      .push_sure    (push_sure),
      .tile_head    (tile_head),
      .ids_scarce   (ids_scarce),
      .pool_any     (pool_any),
      .pool_pick_run(pool_pick_run),
      .pool_pick_sure(pool_pick_sure),
      .pool_take    (pool_take),
      .drained      (pool_drained)
  );

  // ==========================================================================
  // Run table
  // ==========================================================================

  logic       [ RUNS-1:0]                            run_valid;
  logic       [ RUNS-1:0]                            run_issued;
  logic       [ RUNS-1:0]                            run_has_child;
  logic       [ RUNS-1:0]                            run_sure;
  logic       [ RUNS-1:0][          LOOKAHEAD_W-1:0] run_depth;
  logic       [ RUNS-1:0][          LOOKAHEAD_W-1:0] run_limit;
  ready_run_t [ RUNS-1:0]                            run_info;
  logic       [ RUNS-1:0][            PENDING_W-1:0] run_pending;
  logic       [ RUNS-1:0][SECTORS_PER_PLANE_MAX-1:0] run_live;
  logic       [ RUNS-1:0][SECTORS_PER_PLANE_MAX-1:0] run_fin;
  logic       [ RUNS-1:0][SECTORS_PER_PLANE_MAX-1:0] run_sure_sectors;

  logic                                              load;
  logic                                              load_lookahead;
  logic       [RUN_W-1:0]                            load_run;
  ready_run_t                                        load_info;
  logic                                              run_free_any;
  logic       [RUN_W-1:0]                            run_free_index;
  logic                                              run_retire_valid;
  logic       [RUN_W-1:0]                            run_retire_index;
  logic                                              done_push;
  logic                                              completions_idle;
  logic                                              split_busy;

  always_comb begin
    run_free_any   = 1'b0;
    run_free_index = '0;
    for (int i = RUNS - 1; i >= 0; i--) begin
      if (!run_valid[i]) begin
        run_free_any   = 1'b1;
        run_free_index = RUN_W'(i);
      end
    end
  end

  // Discard budget. Lookahead past plane DENSE_PLANES is made only while the
  // job's discarded lookahead beats, with half the slots of such lookahead
  // still in flight, stay under DISCARD_SHARE / 64 of its scored key beats
  // plus a start allowance. Discards are counted when the parent run
  // completes, so the slots in flight stand in for the ones not yet known.
  // Dense lookahead stops only at twice that share, which long jobs with a
  // strong threshold reach.
  localparam int unsigned BUDGET_W = 24;

  logic [BUDGET_W-1:0] scored_slots;
  logic [BUDGET_W-1:0] discarded_slots;
  logic [BUDGET_W-1:0] extended_slots;
  logic                over_budget;
  logic                far_over_budget;
  logic [    RUNS-1:0] run_extended;
  logic                load_extended;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      scored_slots    <= '0;
      discarded_slots <= '0;
      extended_slots  <= '0;
      over_budget     <= 1'b0;
      far_over_budget <= 1'b0;
    end else begin
      if (result_valid && job_active) begin
        scored_slots <= scored_slots + BUDGET_W'(1);
      end
      if (discard_valid) begin
        discarded_slots <= discarded_slots + (BUDGET_W'(discard_count) << sps_shift);
      end
      extended_slots <= extended_slots
                      + (load_extended ? (BUDGET_W'(load_info.count) << sps_shift) : '0)
                      - BUDGET_W'(result_valid && job_active && run_extended[result_run]);
      over_budget <= ((discarded_slots << 7) + (extended_slots << 6))
                  >= ((BUDGET_W'(DISCARD_SHARE) * scored_slots + (BUDGET_W'(DISCARD_START) << 6)) << 1);
      far_over_budget <= (discarded_slots << 6)
                      >= ((BUDGET_W'(DISCARD_SHARE) * scored_slots) << 1) + (BUDGET_W'(DISCARD_START) << 6);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      run_extended <= '0;
    end else if (load) begin
      run_extended[load_run] <= load_extended;
    end
  end

  // Lookahead candidates, found one cycle ahead and checked again at load. A
  // run may have a lookahead child while the child's plane allows one more
  // plane in flight than the run itself has. Children at planes 1 and 2 are
  // dense, because few sectors die before plane 3, and they go ahead of
  // ready runs, as do those of sure runs while few reads are at the memory.
  // Other children wait until no run is ready.
  logic [ RUNS-1:0] la_eligible;
  logic [ RUNS-1:0] dense_eligible;
  logic             la_found;
  logic [RUN_W-1:0] la_index;
  logic             dense_found;
  logic [RUN_W-1:0] dense_index;
  logic             la_cand_valid;
  logic [RUN_W-1:0] la_cand;
  logic             la_cand_ok;
  logic             dense_cand_valid;
  logic [RUN_W-1:0] dense_cand;
  logic             dense_cand_ok;

  always_comb begin
    for (int i = 0; i < RUNS; i++) begin
      run_limit[i] = run_sure[i] ? SURE_DEPTH : DEPTH_TABLE[run_info[i].plane+PLANE_W'(1)];
      if (far_over_budget || (over_budget && (run_info[i].plane >= PLANE_W'(DENSE_PLANES)))) begin
        run_limit[i] = '0;
      end
      la_eligible[i] = run_valid[i] && run_issued[i] && !run_has_child[i]
                    && (run_pending[i] != '0)
                    && (run_info[i].plane != PLANE_W'(PLANES - 1))
                    && (run_depth[i] < run_limit[i]);
      dense_eligible[i] = la_eligible[i]
                       && ((run_info[i].plane < PLANE_W'(DENSE_PLANES)) || (run_sure[i] && ids_idle));
    end
    la_found    = 1'b0;
    la_index    = '0;
    dense_found = 1'b0;
    dense_index = '0;
    for (int i = RUNS - 1; i >= 0; i--) begin
      if (la_eligible[i]) begin
        la_found = 1'b1;
        la_index = RUN_W'(i);
      end
      if (dense_eligible[i]) begin
        dense_found = 1'b1;
        dense_index = RUN_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      la_cand_valid    <= 1'b0;
      la_cand          <= '0;
      dense_cand_valid <= 1'b0;
      dense_cand       <= '0;
    end else begin
      la_cand_valid    <= la_found;
      la_cand          <= la_index;
      dense_cand_valid <= dense_found;
      dense_cand       <= dense_index;
    end
  end

  assign la_cand_ok    = la_cand_valid && la_eligible[la_cand];
  assign dense_cand_ok = dense_cand_valid && dense_eligible[dense_cand];

  // Output register towards the port
  logic             out_free;
  logic             load_room;
  logic             dense_take;
  logic [RUN_W-1:0] load_parent;

  assign out_free   = !key_valid || key_ready;
  assign load_room  = out_free && run_free_any && job_active && !halt;
  assign dense_take = load_room && lookahead_enable && port_room && dense_cand_ok;
  assign pool_take  = load_room && pool_any && !dense_take;

  always_comb begin
    load           = 1'b0;
    load_lookahead = 1'b0;
    load_parent    = dense_take ? dense_cand : la_cand;
    load_info      = pool_pick_run;
    if (dense_take || (!pool_take && load_room && lookahead_enable
                       && port_room && la_cand_ok && pool_drained && !gen_valid
                       && completions_idle)) begin
      load            = 1'b1;
      load_lookahead  = 1'b1;
      load_info       = run_info[load_parent];
      load_info.plane = run_info[load_parent].plane + PLANE_W'(1);
    end else if (pool_take) begin
      load = 1'b1;
    end
  end

  assign load_run = run_free_index;
  assign load_extended = load && load_lookahead && (load_info.plane > PLANE_W'(DENSE_PLANES));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      key_valid <= 1'b0;
      key_req   <= '0;
    end else begin
      if (key_valid && key_ready) begin
        key_valid <= 1'b0;
      end
      if (load) begin
        key_valid <= 1'b1;
        key_req <= '0;
        key_req.kind <= CL_KEY;
        key_req.cluster <= CLUSTER_W'(CLUSTER);
        key_req.addr          <= query_h128
                               ? ADDR_W'({load_info.plane, load_info.first, 6'd0})
                               : ADDR_W'({load_info.plane, load_info.first[2:0], 6'd0});
        key_req.beats <= REQ_BEATS_W'(load_info.count);
        key_req.last <= 1'b1;
        key_req.lpage <= LPAGE_W'({tile_number[load_info.tile], load_info.page});
        key_req.run <= load_run;
        key_req.tile <= load_info.tile;
        key_req.sector <= load_info.first;
        key_req.plane <= load_info.plane;
        key_req.lookahead <= load_lookahead;
        key_req.h128 <= query_h128;
      end
    end
  end

  // Run table updates
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      run_valid     <= '0;
      run_issued    <= '0;
      run_has_child <= '0;
      run_sure      <= '0;
      run_depth     <= '0;
    end else begin
      if (key_issued_valid) begin
        run_issued[key_issued_run] <= 1'b1;
      end
      if (run_retire_valid) begin
        run_valid[run_retire_index]     <= 1'b0;
        run_issued[run_retire_index]    <= 1'b0;
        run_has_child[run_retire_index] <= 1'b0;
      end
      if (load) begin
        run_valid[load_run]     <= 1'b1;
        run_issued[load_run]    <= 1'b0;
        run_has_child[load_run] <= 1'b0;
        run_depth[load_run]     <= load_lookahead ? run_depth[load_parent] + LOOKAHEAD_W'(1) : '0;
        run_sure[load_run]      <= load_lookahead ? run_sure[load_parent] : pool_pick_sure;
        if (load_lookahead) begin
          run_has_child[load_parent] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      run_info[load_run] <= load_info;
    end
  end

  // Results fold into their run; the last one queues the run for completion
  logic [PENDING_W-1:0] result_pending_next;

  assign result_pending_next = run_pending[result_run] - PENDING_W'(1);
  assign done_push = result_valid && job_active && (result_pending_next == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_pending      <= '0;
      run_live         <= '0;
      run_fin          <= '0;
      run_sure_sectors <= '0;
    end else begin
      if (result_valid && job_active) begin
        run_pending[result_run] <= result_pending_next;
        if (result_live) begin
          run_live[result_run][result_sector] <= 1'b1;
        end
        if (result_finished) begin
          run_fin[result_run][result_sector] <= 1'b1;
        end
        if (result_sure) begin
          run_sure_sectors[result_run][result_sector] <= 1'b1;
        end
      end
      if (load) begin
        run_pending[load_run] <= PENDING_W'(load_info.count) << sps_shift;
        run_live[load_run]    <= '0;
        run_fin[load_run]     <= '0;
        run_sure_sectors[load_run] <= '0;
      end
    end
  end

  // ==========================================================================
  // Completed runs
  // ==========================================================================

  logic       [           DONE_DEPTH-1:0][RUN_W-1:0] done_fifo;
  logic       [           DONE_PTR_W-1:0]            done_wr_ptr;
  logic       [           DONE_PTR_W-1:0]            done_rd_ptr;
  logic       [             DONE_PTR_W:0]            done_count;
  logic                                              done_fetch;
  logic                                              done_pop;
  logic                                              done_valid;
  logic       [                RUN_W-1:0]            done_run;
  ready_run_t                                        done_info;
  logic       [SECTORS_PER_PLANE_MAX-1:0]            done_live;
  logic       [SECTORS_PER_PLANE_MAX-1:0]            done_fin;
  logic       [SECTORS_PER_PLANE_MAX-1:0]            done_sure;
  logic                                              done_child;

  assign completions_idle = (done_count == '0) && !done_valid && !split_busy;

  // The oldest completed run and its table entries are read into a register
  // a cycle before they are used, which takes two table reads off the
  // retirement path. A completed run has no results left and cannot gain a
  // lookahead child, so the copy stays current.
  assign done_fetch = (done_count != '0) && (!done_valid || done_pop);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_wr_ptr <= '0;
      done_rd_ptr <= '0;
      done_count  <= '0;
      done_valid  <= 1'b0;
    end else begin
      if (done_push) begin
        done_wr_ptr <= done_wr_ptr + 1'b1;
      end
      if (done_fetch) begin
        done_rd_ptr <= done_rd_ptr + 1'b1;
      end
      done_count <= done_count + (DONE_PTR_W + 1)'(done_push) - (DONE_PTR_W + 1)'(done_fetch);
      if (done_fetch) begin
        done_valid <= 1'b1;
      end else if (done_pop) begin
        done_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_push) begin
      done_fifo[done_wr_ptr] <= result_run;
    end
  end

  always_ff @(posedge clk) begin
    if (done_fetch) begin
      done_run   <= done_fifo[done_rd_ptr];
      done_info  <= run_info[done_fifo[done_rd_ptr]];
      done_live  <= run_live[done_fifo[done_rd_ptr]];
      done_fin   <= run_fin[done_fifo[done_rd_ptr]];
      done_sure  <= run_sure_sectors[done_fifo[done_rd_ptr]];
      done_child <= run_has_child[done_fifo[done_rd_ptr]];
    end
  end

  // Split the surviving sectors of a run into next-plane runs, one a cycle
  logic [SECTORS_PER_PLANE_MAX-1:0] split_mask;
  logic [SECTORS_PER_PLANE_MAX-1:0] split_sure_mask;
  logic [          OPEN_TILE_W-1:0] split_tile;
  logic [                      1:0] split_page;
  logic [                      3:0] split_first;
  logic [              PLANE_W-1:0] split_plane;
  logic [                      3:0] split_lead;
  logic [                      4:0] split_len;
  logic [SECTORS_PER_PLANE_MAX-1:0] split_clear;

  logic [SECTORS_PER_PLANE_MAX-1:0] done_range;
  logic [SECTORS_PER_PLANE_MAX-1:0] done_cont;
  logic [SECTORS_PER_PLANE_MAX-1:0] done_dead;
  logic [SECTORS_PER_PLANE_MAX-1:0] done_fin_rel;

  always_comb begin
    done_range   = SECTORS_PER_PLANE_MAX'((32'd1 << done_info.count) - 32'd1);
    done_cont    = done_live & ~done_fin & done_range;
    done_dead    = ~done_live & done_range;
    done_fin_rel = done_fin & done_range;
  end

  assign done_pop = done_valid && !split_busy && release_room;

  // Every dead sector of a run with a lookahead child costs the child one beat
  always_comb begin
    discard_count = '0;
    for (int i = 0; i < SECTORS_PER_PLANE_MAX; i++) begin
      discard_count = discard_count + 5'(done_dead[i]);
    end
  end

  assign discard_valid = done_pop && done_child && job_active;
  assign rel_push = done_pop && !done_child && (done_dead != '0);

  assign run_retire_valid = done_pop;
  assign run_retire_index = done_run;
  assign done_tile_update = done_pop && !done_child;
  assign done_tile = done_info.tile;
  assign rel_entry = {done_info.tile, done_info.page, done_info.first, done_dead};

  always_comb begin
    logic [TILE_SEC_W:0] cont_count;
    cont_count = '0;
    for (int i = 0; i < SECTORS_PER_PLANE_MAX; i++) begin
      cont_count = cont_count + (TILE_SEC_W + 1)'(done_cont[i]);
    end
    done_settled  = (TILE_SEC_W + 1)'(done_info.count) - cont_count;
    done_finished = TILE_SECTORS'(done_fin_rel) << ({done_info.page, 4'd0} + 6'(done_info.first));
  end

  // Leading run of ones in the working mask
  always_comb begin
    logic [SECTORS_PER_PLANE_MAX-1:0] shifted;
    logic                             running;
    split_lead = '0;
    for (int i = SECTORS_PER_PLANE_MAX - 1; i >= 0; i--) begin
      if (split_mask[i]) begin
        split_lead = 4'(i);
      end
    end
    shifted   = split_mask >> split_lead;
    split_len = '0;
    running   = 1'b1;
    for (int i = 0; i < SECTORS_PER_PLANE_MAX; i++) begin
      if (running && shifted[i] && (split_len < burst_cap)) begin
        split_len = split_len + 5'd1;
      end else begin
        running = 1'b0;
      end
    end
    split_clear = SECTORS_PER_PLANE_MAX'(((32'd1 << split_len) - 32'd1) << split_lead);
  end

  assign split_push      = split_busy;
  assign split_run.tile  = split_tile;
  assign split_run.page  = split_page;
  assign split_run.first = split_first + split_lead;
  assign split_run.count = split_len;
  assign split_run.plane = split_plane;
  assign split_sure      = (split_clear & ~split_sure_mask) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      split_busy  <= 1'b0;
      split_mask  <= '0;
      split_sure_mask <= '0;
      split_tile  <= '0;
      split_page  <= '0;
      split_first <= '0;
      split_plane <= '0;
    end else begin
      if (split_busy) begin
        split_mask <= split_mask & ~split_clear;
        if ((split_mask & ~split_clear) == '0) begin
          split_busy <= 1'b0;
        end
      end
      if (done_pop && !done_child && (done_cont != '0)) begin
        split_busy  <= 1'b1;
        split_mask  <= done_cont;
        split_sure_mask <= done_sure;
        split_tile  <= done_info.tile;
        split_page  <= done_info.page;
        split_first <= done_info.first;
        split_plane <= done_info.plane + PLANE_W'(1);
      end
    end
  end

  assign active = job_active || walks_busy;

endmodule
