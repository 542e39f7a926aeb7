// ============================================================================
// bsk_bt_xlate_chk.sv : translator handshake, fill, epoch and invalidate assertions
// ============================================================================

module bsk_bt_xlate_chk
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1,
    parameter int unsigned CIDX_W   = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1,
    parameter int unsigned SLOTS     = 16,
    parameter int unsigned JOB_SHARE = 14,
    parameter int unsigned OWNER_W   = 1,
    parameter int unsigned POSITION_W = 60,
    parameter int unsigned SLOT_W     = $clog2(SLOTS)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [CLUSTERS-1:0]       idle,
    input logic [         1:0][15:0] epoch_count,
    input logic                      epoch,
    input logic                      fill_req_valid,
    input logic [        57:0]       fill_req_line,
    input logic                      fill_sent,
    input logic [        15:0]       fill_req_tag,
    input logic [        15:0]       fill_rsp_tag,
    input logic                      fill_issue,
    input logic                      demand_any,
    input logic [         2:0]       fill_count,
    input logic                      ret_valid,
    input logic                      install,
    input logic                      ret_current,
    input logic                      fault_take,
    input logic [  CIDX_W-1:0]       fault_pick,
    input logic [CLUSTERS-1:0]       quiet,
    input logic [CLUSTERS-1:0]       job_start,
    input logic                      inv_start,
    input logic                      inv_flip,
    input logic                      inv_busy,
    input logic                      inv_drained,
    input logic                      inv_replay_wait,
    input logic [               5:0] inv_replay_hold,
    input logic                      inv_done,
    input logic [               1:0] inv_queue_valid,
    input logic [  RD_PORTS:0]       release_valid,
    input logic [  RD_PORTS:0]       release_epoch,
    input logic [         3:0]       fill_valid,
    input logic [         3:0]       fill_epoch,
    input logic                      fault_valid,
    input logic                      fault_ready,

    // Slots, shares and job heads
    input logic [   SLOTS-1:0]                 slot_valid,
    input logic [   SLOTS-1:0][POSITION_W-1:0] slot_position,
    input logic [   SLOTS-1:0]                 slot_write,
    input logic [ OWNER_W-1:0]                 install_owner,
    input logic [POSITION_W-3:0]               ret_line,
    input logic [CLUSTERS-1:0]                 head_valid,
    input logic [CLUSTERS-1:0][POSITION_W-1:0] head_position,
    input logic [  CLUSTERS:0][    SLOT_W-1:0] share_next
);

  localparam int unsigned FILLS = 4;
  localparam int unsigned PORTS = RD_PORTS + 1;
  localparam int unsigned COUNT_LIMIT = 16'h4000;

  logic                 rst_q;
  logic                 checking;
  logic [CLUSTER_W-1:0] g_fault_pick;

  assign g_fault_pick = CLUSTER_W'(fault_pick);

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  assign checking = rst_n && rst_q;

  // Response registers of the lookup pipelines, append port last. The
  // interface fields are read through the pipeline checker's ports, because
  // not every tool follows a name through an interface port.
  logic [RD_PORTS:0] rsp_valid;
  logic [RD_PORTS:0] rsp_ready;
  logic [RD_PORTS:0] rsp_epoch;
  logic [RD_PORTS:0] wait_valid;
  logic [RD_PORTS:0] wait_epoch;
  logic [RD_PORTS:0] second_valid;
  logic [RD_PORTS:0] second_epoch;

  for (genvar p = 0; p < PORTS; p++) begin : g_rsp
    if (p < RD_PORTS) begin : g_sched
      assign wait_valid[p] = g_port[p].g_sched.u_lookup.s2_valid;
      assign wait_epoch[p] = g_port[p].g_sched.u_lookup.s2_epoch;
      assign second_valid[p] = g_port[p].g_sched.u_lookup.second_valid;
      assign second_epoch[p] = g_port[p].g_sched.u_lookup.second_epoch;
      assign rsp_valid[p] = g_port[p].g_sched.u_lookup.r_valid;
      assign rsp_ready[p] = g_port[p].g_sched.u_lookup.u_lookup_chk.rsp_ready;
      assign rsp_epoch[p] = g_port[p].g_sched.u_lookup.u_lookup_chk.rsp_epoch;
    end else begin : g_append
      assign wait_valid[p] = g_port[p].g_append.u_lookup.s2_valid;
      assign wait_epoch[p] = g_port[p].g_append.u_lookup.s2_epoch;
      assign second_valid[p] = g_port[p].g_append.u_lookup.second_valid;
      assign second_epoch[p] = g_port[p].g_append.u_lookup.second_epoch;
      assign rsp_valid[p] = g_port[p].g_append.u_lookup.r_valid;
      assign rsp_ready[p] = g_port[p].g_append.u_lookup.u_lookup_chk.rsp_ready;
      assign rsp_epoch[p] = g_port[p].g_append.u_lookup.u_lookup_chk.rsp_epoch;
    end
  end

  // ==========================================================================
  // Fills
  // ==========================================================================

  a_fill_req_stable :
  assert property (@(posedge clk) disable iff (!checking)
    fill_req_valid && !fill_sent |=> fill_req_valid && $stable(
      fill_req_line
  ));

  a_fill_issue_free :
  assert property (@(posedge clk) disable iff (!checking) fill_issue |-> !fill_req_valid);

  a_fill_count :
  assert property (@(posedge clk) disable iff (!checking) fill_count <= 3'(FILLS));

  a_fill_return_known :
  assert property (@(posedge clk) disable iff (!checking) ret_valid |-> fill_count != '0);

  // ==========================================================================
  // Fill order: every fill the port takes comes back once, in order
  // ==========================================================================

  localparam longint FILL_AGE_LIMIT = 20000;

  logic   [FILLS-1:0][15:0] sent_tag;
  logic   [FILLS-1:0][57:0] sent_line;
  longint                   sent_cycle  [FILLS];
  int unsigned              sent_head;
  int unsigned              sent_tail;
  int unsigned              sent_count;
  longint                   cycle_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_head  <= 0;
      sent_tail  <= 0;
      sent_count <= 0;
      cycle_now  <= 0;
    end else begin
      cycle_now <= cycle_now + 1;
      if (fill_sent) begin
        sent_tag[sent_tail]   <= fill_req_tag;
        sent_line[sent_tail]  <= fill_req_line;
        sent_cycle[sent_tail] <= cycle_now;
        sent_tail             <= (sent_tail + 1) % FILLS;
      end
      if (ret_valid && (sent_count != 0)) begin
        sent_head <= (sent_head + 1) % FILLS;
      end
      sent_count <= sent_count + int'(fill_sent) - int'(ret_valid && (sent_count != 0));
    end
  end

  a_fill_sent_room :
  assert property (@(posedge clk) disable iff (!checking) fill_sent |-> sent_count < FILLS)
  else $error("fill taken with %0d fills already outstanding", sent_count);

  a_fill_return_sent :
  assert property (@(posedge clk) disable iff (!checking) ret_valid |-> sent_count != 0)
  else $error("fill return with no fill outstanding");

  // The tag names the fill that came back, so a lost fill shows as the tag
  // of the one after it
  a_fill_return_order :
  assert property (@(posedge clk) disable iff (!checking)
    ret_valid && (sent_count != 0) |-> (fill_rsp_tag == sent_tag[sent_head])
                                       && (ret_line == sent_line[sent_head]))
  else $error("fill return tag %h line %h, oldest fill outstanding is tag %h line %h",
              fill_rsp_tag, ret_line, sent_tag[sent_head], sent_line[sent_head]);

  // A fill lost with no later fill behind it is seen only as one that
  // never returns
  final begin
    if (checking && (sent_count != 0) && (cycle_now - sent_cycle[sent_head] > FILL_AGE_LIMIT)) begin
      $error("%m: fill tag %h line %h sent %0d cycles before the end never returned",
             sent_tag[sent_head], sent_line[sent_head], cycle_now - sent_cycle[sent_head]);
    end
  end

  a_install_current :
  assert property (@(posedge clk) disable iff (!checking) install |-> ret_valid && ret_current);

  a_install_not_in_flip :
  assert property (@(posedge clk) disable iff (!checking) inv_flip |-> !install);

  // ==========================================================================
  // Epoch counts never wrap
  // ==========================================================================

  a_epoch_count_0 :
  assert property (@(posedge clk) disable iff (!checking) epoch_count[0] < 16'(COUNT_LIMIT));

  a_epoch_count_1 :
  assert property (@(posedge clk) disable iff (!checking) epoch_count[1] < 16'(COUNT_LIMIT));

  // ==========================================================================
  // Invalidate: no translation outlives its invalidate
  // ==========================================================================

  // Translations held by the clients per epoch, counted at the ports from
  // the response register until the release
  logic [1:0][15:0] held;
  logic             running;
  logic             old_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        logic [15:0] count;
        count = held[e];
        for (int p = 0; p < PORTS; p++) begin
          if (rsp_valid[p] && rsp_ready[p] && (rsp_epoch[p] == e[0])) count = count + 16'd1;
          if (release_valid[p] && (release_epoch[p] == e[0])) count = count - 16'd1;
        end
        held[e] <= count;
      end
    end
  end

  // An invalidate runs from its flip until its old epoch has drained
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (inv_flip) begin
      running <= 1'b1;
    end else if (inv_drained) begin
      running <= 1'b0;
    end
  end

  assign old_epoch = !epoch;

  function automatic logic old_waiting(input logic [RD_PORTS:0] valid,
                                       input logic [RD_PORTS:0] epochs, input logic old);
    logic found;
    found = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (valid[p] && (epochs[p] == old)) found = 1'b1;
    end
    return found;
  endfunction

  // At completion no client holds a translation of the old epoch and none
  // waits in either response register
  a_inv_drained :
  assert property (@(posedge clk) disable iff (!checking)
    inv_drained |-> (held[old_epoch] == '0) && !old_waiting(rsp_valid, rsp_epoch, old_epoch)
                    && !old_waiting(second_valid, second_epoch, old_epoch));

  // A response of an older epoch appears only while an invalidate drains it
  for (genvar p = 0; p < PORTS; p++) begin : g_rsp_chk
    a_rsp_epoch :
    assert property (@(posedge clk) disable iff (!checking)
      rsp_valid[p] && (rsp_epoch[p] != epoch) |-> running);

    a_second_epoch :
    assert property (@(posedge clk) disable iff (!checking)
      second_valid[p] && (second_epoch[p] != epoch) |-> running);

    a_counted_nonzero :
    assert property (@(posedge clk) disable iff (!checking)
      wait_valid[p] |-> epoch_count[wait_epoch[p]] != '0);

    a_release_held :
    assert property (@(posedge clk) disable iff (!checking)
      release_valid[p] |-> held[release_epoch[p]] != '0);
  end

  // Drain bound: a running drain ends at most one cycle after the first
  // cycle in which it waits neither on memory for a fill of the old epoch,
  // nor on a client for a translation of it, nor on the fault sink. Lookups
  // that the flip replayed, their new fills and the hold after them are of
  // the current epoch and are not drain waits. A flip that ends one drain
  // starts the next, so the count restarts there.
  logic       drain_waits;
  logic [1:0] drain_idle;

  always_comb begin
    drain_waits = (fault_valid && !fault_ready) || (held[old_epoch] != '0);
    for (int f = 0; f < FILLS; f++) begin
      drain_waits = drain_waits || (fill_valid[f] && (fill_epoch[f] == old_epoch));
    end
    for (int p = 0; p < PORTS; p++) begin
      drain_waits = drain_waits || (rsp_valid[p] && !rsp_ready[p] && (rsp_epoch[p] == old_epoch));
    end
  end

  // The hold after the replayed lookups counts down from 32 without stopping
  a_replay_hold_max :
  assert property (@(posedge clk) disable iff (!checking) inv_replay_hold <= 6'd32);

  a_replay_hold_step :
  assert property (@(posedge clk) disable iff (!checking)
    !inv_replay_wait && (inv_replay_hold != '0) |=> inv_replay_hold == $past(inv_replay_hold) - 6'd1);

  always_ff @(posedge clk) begin
    if (!rst_n || !running || drain_waits || inv_flip) begin
      drain_idle <= '0;
    end else if (drain_idle != '1) begin
      drain_idle <= drain_idle + 2'd1;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!checking) running |-> drain_idle < 2'd2)
  else $error("invalidate drain still running two cycles after its last wait");

  // Current-epoch work left with the old epoch drained: a fill of the
  // current epoch requested or in flight, a response of it not taken, or a
  // replayed lookup not yet answered. None of it may hold the completion.
  logic       current_waits;
  logic [1:0] current_idle;

  always_comb begin
    current_waits = fill_req_valid || inv_replay_wait || (inv_replay_hold != '0);
    for (int f = 0; f < FILLS; f++) begin
      current_waits = current_waits || (fill_valid[f] && (fill_epoch[f] == epoch));
    end
    for (int p = 0; p < PORTS; p++) begin
      current_waits = current_waits || (rsp_valid[p] && (rsp_epoch[p] == epoch));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !running || drain_waits || !current_waits || inv_flip) begin
      current_idle <= '0;
    end else if (current_idle != '1) begin
      current_idle <= current_idle + 2'd1;
    end
  end

  a_done_not_current :
  assert property (@(posedge clk) disable iff (!checking) running |-> current_idle < 2'd2)
  else $error("invalidate completion waits on a fill or response of the current epoch");

  // Commands not yet started: two at most, and never one arriving with both
  // places taken unless a flip frees one in the same cycle
  a_inv_queue_room :
  assert property (@(posedge clk) disable iff (!checking)
    inv_start |-> (inv_queue_valid != 2'b11) || inv_flip)
  else $error("invalidate command arrived with both queue places taken");

  a_inv_queue_order :
  assert property (@(posedge clk) disable iff (!checking) inv_queue_valid[1] |-> inv_queue_valid[0]);

  // A flip never makes the fill of a lookup that the last flip replayed stale
  a_flip_after_replays :
  assert property (@(posedge clk) disable iff (!checking) inv_flip |-> !inv_replay_wait);

  a_flip_after_hold :
  assert property (@(posedge clk) disable iff (!checking) inv_flip |-> inv_replay_hold == '0);

  a_drained_running :
  assert property (@(posedge clk) disable iff (!checking) inv_drained |-> running);

  a_done_after_drain :
  assert property (@(posedge clk) disable iff (!checking) inv_done |-> $past(inv_drained));

  a_inv_busy :
  assert property (@(posedge clk) disable iff (!checking) running || inv_start |-> inv_busy);

  // ==========================================================================
  // Shares: a fill writes only its own share, and never over a quarter that
  // its job reaches next, from its head to the end of the following line
  // ==========================================================================

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_chk
    localparam int unsigned OWNER = (s >= JOB_SHARE * CLUSTERS) ? CLUSTERS : s / JOB_SHARE;

    a_write_in_share :
    assert property (@(posedge clk) disable iff (!checking)
      slot_write[s] |-> install && (32'(install_owner) == OWNER));

    if (OWNER < CLUSTERS) begin : g_job_slot
      a_head_kept :
      assert property (@(posedge clk) disable iff (!checking)
        slot_write[s] && slot_valid[s] && head_valid[OWNER]
        && (slot_position[s] >= head_position[OWNER])
        && (slot_position[s][POSITION_W-1:2] <= head_position[OWNER][POSITION_W-1:2] + 1'b1)
        |-> (slot_position[s][POSITION_W-1:2] == ret_line));
    end
  end

  // ==========================================================================
  // Share pointers: an install moves its share's pointer past the slots it
  // takes, and a pointer always names a slot of its own share
  // ==========================================================================

  localparam int unsigned APPEND_SHARE = SLOTS - JOB_SHARE * CLUSTERS;

  function automatic int unsigned share_slots(input int unsigned owner);
    return (owner < CLUSTERS) ? JOB_SHARE : APPEND_SHARE;
  endfunction

  logic                              step_known;
  logic                              install_q;
  logic [   OWNER_W-1:0]             install_owner_q;
  logic [     SLOTS-1:0]             slot_write_q;
  logic [     SLOTS-1:0]             slot_valid_q;
  logic [     SLOTS-1:0][POSITION_W-1:0] slot_position_q;
  logic [  CLUSTERS:0][    SLOT_W-1:0] share_next_q;
  int unsigned                       slots_taken;
  int unsigned                       pointer_expected;

  // The step is checked from the second cycle after reset, because the
  // registered copies hold the pointers of before the reset until then
  always_ff @(posedge clk) begin
    step_known      <= rst_n;
    install_q       <= install;
    install_owner_q <= install_owner;
    slot_write_q    <= slot_write;
    slot_valid_q    <= slot_valid;
    slot_position_q <= slot_position;
    share_next_q    <= share_next;
  end

  // A slot is taken when the install writes a quarter into it that it did
  // not already hold
  always_comb begin
    slots_taken = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_write_q[s] && !(slot_valid_q[s] && (slot_position_q[s] == slot_position[s]))) begin
        slots_taken++;
      end
    end
    pointer_expected = (int'(share_next_q[install_owner_q]) + slots_taken)
                     % share_slots(int'(install_owner_q));
  end

  for (genvar o = 0; o <= CLUSTERS; o++) begin : g_share_chk
    a_share_pointer_range :
    assert property (@(posedge clk) disable iff (!checking)
      int'(share_next[o]) < share_slots(o));

    a_share_pointer_step :
    assert property (@(posedge clk) disable iff (!checking)
      step_known |-> int'(share_next[o])
                     == ((install_q && (int'(install_owner_q) == o)) ? pointer_expected
                                                                      : int'(share_next_q[o])));
  end

  // ==========================================================================
  // Fill counts for the reports
  // ==========================================================================

  int unsigned fills;
  int unsigned fills_ahead;
  int unsigned fills_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fills       <= 0;
      fills_ahead <= 0;
      fills_stale <= 0;
    end else begin
      if (fill_issue) begin
        fills <= fills + 1;
      end
      if (fill_issue && !demand_any) begin
        fills_ahead <= fills_ahead + 1;
      end
      if (ret_valid && !ret_current) begin
        fills_stale <= fills_stale + 1;
      end
    end
  end

  final begin
    $display("%m: covers fills %0d fills_ahead %0d fills_stale %0d", fills, fills_ahead,
             fills_stale);
  end

  // ==========================================================================
  // One fault record per job
  // ==========================================================================

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster_chk
    logic reported;

    always_ff @(posedge clk) begin
      if (!rst_n || job_start[c]) begin
        reported <= 1'b0;
      end else if (fault_take && (g_fault_pick == CLUSTER_W'(c))) begin
        reported <= 1'b1;
      end
    end

    a_one_fault :
    assert property (@(posedge clk) disable iff (!checking)
      fault_take && (g_fault_pick == CLUSTER_W'(c)) |-> !reported && quiet[c]);
  end

endmodule

bind bsk_bt_xlate bsk_bt_xlate_chk #(
    .CLUSTERS  (CLUSTERS),
    .RD_PORTS  (RD_PORTS),
    .SLOTS     (SLOTS),
    .JOB_SHARE (JOB_SHARE),
    .OWNER_W   (OWNER_W),
    .POSITION_W(LINE_ADDR_W + QUARTER_W)
) u_bt_xlate_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .idle          (idle),
    .epoch_count   (epoch_count),
    .epoch         (epoch),
    .fill_req_valid(fill_req_valid),
    .fill_req_line (fill_req_line),
    .fill_sent     (fill_sent),
    .fill_req_tag  (fill_rd.req_tag),
    .fill_rsp_tag  (fill_rd.rsp_tag),
    .fill_issue    (fill_issue),
    .demand_any    (demand_any),
    .fill_count    (fill_count),
    .ret_valid     (ret_valid),
    .install       (install),
    .ret_current   (ret_current),
    .fault_take    (fault_take),
    .fault_pick    (fault_pick),
    .quiet         (quiet),
    .job_start     (job_start),
    .inv_start     (inv_start),
    .inv_flip      (inv_flip),
    .inv_busy      (inv_busy),
    .inv_drained   (u_inv.run_drained),
    .inv_replay_wait(inv_replay_wait),
    .inv_replay_hold(6'(u_inv.replay_hold)),
    .inv_done      (inv_done),
    .inv_queue_valid(u_inv.queue_valid),
    .release_valid (release_valid),
    .release_epoch (release_epoch),
    .fill_valid    (fill_valid),
    .fill_epoch    (fill_epoch),
    .fault_valid   (fault.valid),
    .fault_ready   (fault.ready),
    .slot_valid    (slot_valid),
    .slot_position (slot_position),
    .slot_write    (slot_write),
    .install_owner (install_owner),
    .ret_line      (ret_line),
    .head_valid    (head_valid),
    .head_position (head_position),
    .share_next    (share_next)
);
