// ============================================================================
// bsk_scoreboard_chk.sv : scoreboard handshake, pool and stall assertions
// ============================================================================

module bsk_scoreboard_chk
  import bsk_pkg::*;
#(
    parameter int unsigned GROUP       = 8,
    parameter int unsigned SLOTS       = SB_SLOTS,
    parameter int unsigned RETIRE_WAIT = 4,
    parameter int unsigned IN_DEPTH    = 2,
    parameter int unsigned OUT_DEPTH   = 2
) (
    input logic clk,
    input logic rst_n,
    input logic idle,

    input logic job_start,
    input logic job_stop,

    input logic sb_stall,
    input logic sb_stall_copies_agree,
    input logic pool_head_agrees,
    input logic sb_rd_valid,
    input logic sb_rd_request,
    input logic stall_bank_agrees,
    input logic sb_wr_valid,

    input logic [  SB_SLOT_W:0] free_count,
    input logic                 reserve_valid,
    input logic [  SB_SLOT_W:0] reserve_count,
    input logic                 alloc_valid,
    input logic                 alloc_ready,
    input logic [SB_SLOT_W-1:0] alloc_slot,
    input logic                 release_valid,
    input logic [SB_SLOT_W-1:0] release_slot,

    input logic                   retire_valid,
    input logic                   retire_ready,
    input logic [OPEN_TILE_W-1:0] retire_tile,
    input logic                   retire_slot_valid,
    input logic [  SB_SLOT_W-1:0] retire_slot,
    input logic [    TOKEN_W-1:0] retire_token_base,
    input logic                   retire_last,
    input logic                   retire_job_last,

    input logic                   commit_valid,
    input logic [OPEN_TILE_W-1:0] commit_tile,
    input logic                   commit_done,

    input logic                                    surv_valid,
    input logic                                    surv_ready,
    input rec_kind_e                               surv_kind,
    input logic      [TILE_NUM_W-1:0]              surv_tile_number,
    input logic      [   TOKEN_W-1:0]              surv_token_base,
    input logic      [     LANES-1:0][SCORE_W-1:0] surv_scores,
    input logic      [     LANES-1:0]              surv_keep,
    input logic      [     GROUP-1:0][SCORE_W-1:0] surv_m_tile,
    input logic      [     GROUP-1:0]              surv_m_valid,
    input logic                                    surv_job_last,

    input logic                             read_ready,
    input logic                             freed_valid,
    input logic [            SB_SLOT_W-1:0] freed_slot,
    input logic [$clog2(RETIRE_WAIT+1)-1:0] wait_count,
    input logic [   $clog2(IN_DEPTH+1)-1:0] in_count,
    input logic [  $clog2(OUT_DEPTH+1)-1:0] out_count,
    input logic                             pipe_valid,

    input logic [SB_SLOT_W:0] pool_fresh,
    input logic [SB_SLOT_W:0] pool_list_count,
    input logic [SB_SLOT_W:0] pool_avail,
    input logic [SB_SLOT_W:0] pool_reserved
);

  localparam int unsigned TILE_SHIFT = $clog2(TILE_TOKENS);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic [$bits(retire_tile)+$bits(retire_token_base)+SB_SLOT_W+2:0] retire_payload;
  logic [$bits(surv_scores)+$bits(surv_m_tile)+LANES+GROUP+TILE_NUM_W+TOKEN_W+2:0] surv_payload;

  assign retire_payload = {
    retire_tile, retire_slot_valid, retire_slot, retire_token_base, retire_last, retire_job_last
  };
  assign surv_payload = {
    surv_kind,
    surv_tile_number,
    surv_token_base,
    surv_scores,
    surv_keep,
    surv_m_tile,
    surv_m_valid,
    surv_job_last
  };

  logic [$bits(retire_payload)-1:0] retire_payload_q;
  logic [  $bits(surv_payload)-1:0] surv_payload_q;
  logic [          OPEN_TILE_W-1:0] commit_tile_q;
  logic                             retire_same;
  logic                             surv_same;
  logic                             commit_same;

  always_ff @(posedge clk) begin
    retire_payload_q <= retire_payload;
    surv_payload_q   <= surv_payload;
    commit_tile_q    <= commit_tile;
  end

  assign retire_same = retire_valid && retire_payload == retire_payload_q;
  assign surv_same   = surv_valid && surv_payload == surv_payload_q;
  assign commit_same = commit_valid && commit_tile == commit_tile_q;

  // The scheduler may drop a waiting transfer in the stop cycle
  a_retire_hold :
  assert property (retire_valid && !retire_ready && !job_stop |=> retire_same || job_stop)
  else $error("retire transfer changed before it was taken");

  a_retire_empty_tile :
  assert property (retire_valid && !retire_slot_valid |-> retire_last)
  else $error("a retire transfer without a slot must close its tile");

  a_surv_hold :
  assert property (surv_valid && !surv_ready && !job_stop |=> surv_same)
  else $error("survivor record changed before it was taken");

  a_commit_hold :
  assert property (commit_valid && !commit_done && !job_stop |=> commit_same)
  else $error("commit request dropped before commit_done");

  a_commit_done_valid :
  assert property (commit_done |-> commit_valid)
  else $error("commit_done without a commit request");

  // ==========================================================================
  // Slot pool
  // ==========================================================================

  logic [SLOTS-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job_stop) begin
      held_q <= '0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        held_q[alloc_slot] <= 1'b1;
      end
      if (release_valid) begin
        held_q[release_slot] <= 1'b0;
      end
      if (freed_valid) begin
        held_q[freed_slot] <= 1'b0;
      end
    end
  end

  a_reserve_bound :
  assert property (reserve_valid && !job_stop |-> reserve_count <= free_count)
  else
    $error("reservation of %0d slots with %0d free", $sampled(reserve_count), $sampled(free_count));

  a_alloc_free :
  assert property (alloc_valid && alloc_ready && !job_stop |-> !held_q[alloc_slot]
                   && 32'(alloc_slot) < SLOTS)
  else $error("slot %0d handed out while held", $sampled(alloc_slot));

  a_release_held :
  assert property (release_valid && !job_stop |-> held_q[release_slot])
  else $error("slot %0d released but not held", $sampled(release_slot));

  a_freed_held :
  assert property (freed_valid && !job_stop |-> held_q[freed_slot])
  else $error("slot %0d retired but not held", $sampled(freed_slot));

  a_double_return :
  assert property (release_valid && freed_valid |-> release_slot != freed_slot)
  else $error("slot %0d returned twice in one cycle", $sampled(release_slot));

  a_pool_conserved :
  assert property (32'(pool_avail) + 32'(pool_reserved)
                   == SLOTS - 32'(pool_fresh) + 32'(pool_list_count)
                   && 32'(pool_avail) + 32'(pool_reserved) + 32'($countones(
      held_q
  )) == SLOTS)
  else $error("slot pool lost or duplicated a slot");

  a_pool_bounds :
  assert property (32'(pool_fresh) <= SLOTS && 32'(pool_list_count) <= SLOTS
                   && 32'(free_count) <= SLOTS)
  else $error("slot pool count out of range");

  // ==========================================================================
  // Bank sharing and stall
  // ==========================================================================

  a_stall_quiet :
  assert property (sb_stall |-> !sb_rd_valid && !sb_wr_valid)
  else $error("lane access during a stall cycle");

  a_read_requested :
  assert property (sb_rd_valid |-> sb_rd_request)
  else $error("lane read without a read request");

  a_stall_bank :
  assert property (stall_bank_agrees)
  else $error("a registered stall bank differs from the stall and the retirement head's bank");

  a_stall_copies :
  assert property (sb_stall_copies_agree)
  else $error("a lane copy of the stall differs from the stall");

  a_pool_head :
  assert property (pool_head_agrees)
  else $error("the slot pool's head register differs from the head of its list");

  a_stall_spacing :
  assert property (sb_stall |=> !sb_stall [* RETIRE_WAIT])
  else $error("stall raised again within %0d cycles", RETIRE_WAIT);

  a_stall_takes_bank :
  assert property (sb_stall && !job_stop |-> freed_valid)
  else $error("stall cycle without a retirement read");

  // Cycles the oldest retirement read has been held off by lane reads
  int unsigned waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job_stop || !read_ready || freed_valid) begin
      waited_q <= 0;
    end else begin
      waited_q <= waited_q + 1;
    end
  end

  a_wait_bound :
  assert property (read_ready && waited_q >= RETIRE_WAIT |-> freed_valid)
  else $error("retirement read waited more than %0d cycles", RETIRE_WAIT);

  a_wait_count :
  assert property (32'(wait_count) <= RETIRE_WAIT)
  else $error("retirement wait counter out of range");

  a_read_progress :
  assert property (read_ready && !freed_valid && !job_stop |=> read_ready || job_stop)
  else $error("retirement read withdrawn before it was issued");

  // ==========================================================================
  // Buffers
  // ==========================================================================

  a_in_bound :
  assert property (32'(in_count) <= IN_DEPTH)
  else $error("retire queue overflow");

  a_out_credit :
  assert property (32'(out_count) + 32'(pipe_valid) <= OUT_DEPTH)
  else $error("survivor buffer overflow");

  // ==========================================================================
  // Record order
  // ==========================================================================

  logic                  in_tile_q;
  logic                  seen_tile_q;
  logic [TILE_NUM_W-1:0] last_tile_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job_stop || job_start) begin
      in_tile_q   <= 1'b0;
      seen_tile_q <= 1'b0;
      last_tile_q <= '0;
    end else if (surv_valid && surv_ready) begin
      if (surv_kind == REC_TILE_START) begin
        in_tile_q   <= 1'b1;
        seen_tile_q <= 1'b1;
        last_tile_q <= surv_tile_number;
      end
      if (surv_kind == REC_TILE_END) begin
        in_tile_q <= 1'b0;
      end
    end
  end

  a_record_kind :
  assert property (surv_valid |-> surv_kind inside {REC_TILE_START, REC_SLOT, REC_TILE_END})
  else $error("unknown record kind");

  a_start_outside_tile :
  assert property (surv_valid && surv_kind == REC_TILE_START |-> !in_tile_q
                   && surv_tile_number == (seen_tile_q ? last_tile_q + 1'b1 : '0))
  else $error("tile start out of order");

  a_slot_inside_tile :
  assert property (surv_valid && surv_kind != REC_TILE_START |-> in_tile_q)
  else $error("slot or tile end outside a tile");

  a_slot_token :
  assert property (surv_valid && surv_kind == REC_SLOT
                   |-> surv_token_base[TOKEN_W-1:TILE_SHIFT] == surv_tile_number)
  else $error("slot record token base outside its tile");

  a_keep_only_slots :
  assert property (surv_valid && surv_kind != REC_SLOT |-> surv_keep == '0)
  else $error("keep bits on a tile record");

  a_job_last_on_end :
  assert property (surv_valid && surv_job_last |-> surv_kind == REC_TILE_END)
  else $error("job_last on a record other than tile end");

  // ==========================================================================
  // Job control
  // ==========================================================================

  a_start_idle :
  assert property (job_start |-> idle)
  else $error("job started while the scoreboard is busy");

  a_idle_empty :
  assert property (idle |-> !surv_valid && !commit_valid && !sb_stall && 32'(free_count) == SLOTS)
  else $error("idle while holding work");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  int unsigned two_returns;
  int unsigned stall_reads;
  int unsigned reused_slots;
  int unsigned empty_tiles;
  int unsigned buffer_full;
  int unsigned whole_pool;

  c_two_returns :
  cover property (release_valid && freed_valid && !job_stop) two_returns++;

  c_stall :
  cover property (sb_stall && freed_valid) stall_reads++;

  c_reuse :
  cover property (alloc_valid && alloc_ready && 32'(pool_fresh) == SLOTS) reused_slots++;

  c_empty_tile :
  cover property (retire_valid && retire_ready && !retire_slot_valid) empty_tiles++;

  c_buffer_full :
  cover property (32'(out_count) == OUT_DEPTH && !surv_ready) buffer_full++;

  c_whole_pool :
  cover property (reserve_valid && reserve_count == free_count && free_count != '0) whole_pool++;

  final begin
    $display("%m: covers two_returns %0d stall_reads %0d reused_slots %0d empty_tiles %0d",
             two_returns, stall_reads, reused_slots, empty_tiles);
    $display("%m: covers buffer_full %0d whole_pool %0d", buffer_full, whole_pool);
  end

endmodule

bind bsk_scoreboard bsk_scoreboard_chk #(
    .GROUP      (GROUP),
    .SLOTS      (SLOTS),
    .RETIRE_WAIT(RETIRE_WAIT),
    .IN_DEPTH   (IN_DEPTH),
    .OUT_DEPTH  (OUT_DEPTH)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .idle             (idle),
    .job_start        (job.start),
    .job_stop         (job.stop),
    .sb_stall         (sb.stall),
    .sb_stall_copies_agree(sb.stall_lanes == {$bits(sb.stall_lanes){sb.stall}}
                           && sb.stall_shared == sb.stall),
    .pool_head_agrees (u_pool.list_count_q == '0
                       || u_pool.list_head_q == u_pool.list_q[u_pool.head_q]),
    .sb_rd_valid      (sb.rd_valid),
    .sb_rd_request    (sb.rd_request),
    .stall_bank_agrees(stall_bank_q[0] == {SB_WRITE_COPIES{stall_q && !retire_slot[0]}}
                       && stall_bank_q[1] == {SB_WRITE_COPIES{stall_q && retire_slot[0]}}),
    .sb_wr_valid      (sb.wr_valid),
    .free_count       (slot.free_count),
    .reserve_valid    (slot.reserve_valid),
    .reserve_count    (slot.reserve_count),
    .alloc_valid      (slot.alloc_valid),
    .alloc_ready      (slot.alloc_ready),
    .alloc_slot       (slot.alloc_slot),
    .release_valid    (slot.release_valid),
    .release_slot     (slot.release_slot),
    .retire_valid     (retire.valid),
    .retire_ready     (retire.ready),
    .retire_tile      (retire.tile),
    .retire_slot_valid(retire.slot_valid),
    .retire_slot      (retire.slot),
    .retire_token_base(retire.token_base),
    .retire_last      (retire.last),
    .retire_job_last  (retire.job_last),
    .commit_valid     (tile_ctrl.commit_valid),
    .commit_tile      (tile_ctrl.commit_tile),
    .commit_done      (tile_ctrl.commit_done),
    .surv_valid       (surv.valid),
    .surv_ready       (surv.ready),
    .surv_kind        (surv.kind),
    .surv_tile_number (surv.tile_number),
    .surv_token_base  (surv.token_base),
    .surv_scores      (surv.scores),
    .surv_keep        (surv.keep),
    .surv_m_tile      (surv.m_tile),
    .surv_m_valid     (surv.m_valid),
    .surv_job_last    (surv.job_last),
    .read_ready       (read_ready),
    .freed_valid      (retire_issue),
    .freed_slot       (retire_slot),
    .wait_count       (wait_q),
    .in_count         (in_count_q),
    .out_count        (out_count_q),
    .pipe_valid       (pipe_valid_q),
    .pool_fresh       (u_pool.fresh_q),
    .pool_list_count  (u_pool.list_count_q),
    .pool_avail       (u_pool.avail),
    .pool_reserved    (u_pool.reserved)
);
