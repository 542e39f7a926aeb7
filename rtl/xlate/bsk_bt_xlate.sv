// ============================================================================
// bsk_bt_xlate.sv : block-table translation cache, checks and fills
// ============================================================================

module bsk_bt_xlate
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS    = 1,
    parameter int unsigned RD_PORTS    = 1,
    // Capacity in lines of 16 entries, fills in flight and the hold after
    // replayed lookups, smaller only in proofs
    parameter int unsigned LINES       = 4,
    parameter int unsigned FILLS       = 4,
    parameter int unsigned REPLAY_HOLD = 32
) (
    input logic      clk,
    input logic      rst_n,
    input settings_t settings,

    bsk_xlate_if.xlate xlate       [RD_PORTS],
    bsk_xlate_if.xlate append_xlate,
    bsk_rd_if.client   fill_rd,
    input  logic       fill_arrive,
    bsk_job_if.unit    job         [CLUSTERS],
    bsk_fault_if.src   fault,
    bsk_job_err_if.src job_err,

    // Invalidate command, range captured with the start pulse
    input  logic              inv_start,
    input  logic              inv_all,
    input  logic [ADDR_W-1:0] inv_base,
    input  logic [      31:0] inv_count,
    output logic              inv_busy,
    output logic              inv_done,

    output logic [CLUSTERS-1:0]       idle,
    output logic [         1:0][15:0] epoch_count,
    output logic                      epoch,
    output logic                      perf_lookup,
    output logic                      perf_miss
);

  localparam int unsigned LINE_ENTRIES = 16;
  localparam int unsigned LINE_ADDR_W = ADDR_W - 6;
  localparam int unsigned FILL_W = $clog2(FILLS);
  localparam int unsigned CIDX_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;

  // Lookup ports: the scheduler's read ports, then the append unit
  localparam int unsigned PORTS = RD_PORTS + 1;

  // Slots of one quarter line, the four entries of one tile
  localparam int unsigned SLOT_ENTRIES = 4;
  localparam int unsigned QUARTERS = LINE_ENTRIES / SLOT_ENTRIES;
  localparam int unsigned QUARTER_W = $clog2(QUARTERS);
  localparam int unsigned SLOTS = LINES * QUARTERS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  // Shares: every cluster the same whole number of slots, the append path
  // the rest and at least two
  localparam int unsigned OWNERS = CLUSTERS + 1;
  localparam int unsigned OWNER_W = $clog2(OWNERS);
  localparam int unsigned APPEND_OWNER = CLUSTERS;
  localparam int unsigned JOB_SHARE = (SLOTS - 2) / CLUSTERS;
  localparam int unsigned APPEND_SHARE = SLOTS - JOB_SHARE * CLUSTERS;

  // The next line is asked for when a job's head enters the second quarter
  // of a line, so that it arrives before the job's first lookup of it. A
  // share of less than two lines waits for the last quarter instead,
  // because an earlier fill pushes out the quarters that the job still reads.
  localparam int unsigned AHEAD_QUARTER = (JOB_SHARE >= 2 * QUARTERS) ? 1 : QUARTERS - 1;

  // A one-cluster build indexes its single entry with a constant. Builds with
  // fewer than four clusters leave upper bits of the field unused.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [CIDX_W-1:0] cluster_index(input logic [CLUSTER_W-1:0] cluster);
    return (CLUSTERS > 1) ? CIDX_W'(cluster) : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Job context
  // ==========================================================================

  logic [CLUSTERS-1:0] job_start;
  logic [CLUSTERS-1:0] job_stop;
  job_t [CLUSTERS-1:0] job_ctx;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_job
    assign job_start[c] = job[c].start;
    assign job_stop[c]  = job[c].stop;
    assign job_ctx[c]   = job[c].job;
  end

  // ==========================================================================
  // Invalidate command
  // ==========================================================================

  logic                   inv_flip;
  logic                   inv_replay_wait;
  logic                   inv_drop_all;
  logic                   inv_drop_none;
  logic [LINE_ADDR_W-1:0] inv_drop_first;
  logic [  LINE_ADDR_W:0] inv_drop_last;

  bsk_xlate_inv #(
      .LINE_ADDR_W(LINE_ADDR_W),
      .REPLAY_HOLD(REPLAY_HOLD)
  ) u_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (inv_start),
      .cmd_all    (inv_all),
      .cmd_base   (inv_base),
      .cmd_count  (inv_count),
      .epoch_count(epoch_count),
      .epoch      (epoch),
      .replay_wait(inv_replay_wait),
      .flip       (inv_flip),
      .drop_all   (inv_drop_all),
      .drop_none  (inv_drop_none),
      .drop_first (inv_drop_first),
      .drop_last  (inv_drop_last),
      .busy       (inv_busy),
      .done       (inv_done)
  );

  // ==========================================================================
  // Share of each slot
  // ==========================================================================

  function automatic logic [OWNER_W-1:0] slot_owner(input int unsigned s);
    return (s >= JOB_SHARE * CLUSTERS) ? OWNER_W'(APPEND_OWNER) : OWNER_W'(s / JOB_SHARE);
  endfunction

  function automatic logic [SLOT_W-1:0] share_base(input logic [OWNER_W-1:0] owner);
    return (32'(owner) >= CLUSTERS) ? SLOT_W'(JOB_SHARE * CLUSTERS) : SLOT_W'(32'(owner) * JOB_SHARE);
  endfunction

  function automatic logic [SLOT_W:0] share_size(input logic [OWNER_W-1:0] owner);
    return (32'(owner) >= CLUSTERS) ? (SLOT_W + 1)'(APPEND_SHARE) : (SLOT_W + 1)'(JOB_SHARE);
  endfunction

  // ==========================================================================
  // Cache slots, filled from one 64-byte read of 16 entries
  // ==========================================================================

  // Only entries whose valid bit is set are marked usable, so an invalid
  // entry is read from the table again at every lookup.
  logic [ SLOTS-1:0]                         slot_valid;
  logic [ SLOTS-1:0][ LINE_ADDR_W-1:0]       slot_line;
  logic [ SLOTS-1:0][   QUARTER_W-1:0]       slot_quarter;
  logic [ SLOTS-1:0][SLOT_ENTRIES-1:0]       slot_entry_ok;
  logic [ SLOTS-1:0][SLOT_ENTRIES-1:0][31:0] slot_data;
  logic [OWNERS-1:0][      SLOT_W-1:0]       share_next;

  // Slots read or written since the last of the periodic clears
  localparam int unsigned USE_PERIOD_W = 10;
  logic      [       SLOTS-1:0]                  slot_used;
  logic      [USE_PERIOD_W-1:0]                  use_period;

  // Fills in flight, answered in order. A stale fill is counted until it
  // returns but serves and installs nothing.
  logic      [       FILLS-1:0]                  fill_valid;
  logic      [       FILLS-1:0][LINE_ADDR_W-1:0] fill_line;
  logic      [       FILLS-1:0]                  fill_epoch;
  logic      [       FILLS-1:0]                  fill_stale;
  logic      [       FILLS-1:0][    OWNER_W-1:0] fill_owner;
  logic      [       FILLS-1:0][  QUARTER_W-1:0] fill_first;
  logic      [       FILLS-1:0]                  fill_open;
  logic      [      FILL_W-1:0]                  fill_wr_ptr;
  logic      [      FILL_W-1:0]                  fill_rd_ptr;
  logic      [        FILL_W:0]                  fill_count;

  // Fills whose beat has reached the read port, in issue order like the
  // returns
  logic      [       FILLS-1:0]                  fill_landed;
  logic      [      FILL_W-1:0]                  fill_land_ptr;

  // Copy of the fill table's entry at the read pointer
  logic      [ LINE_ADDR_W-1:0]                  oldest_line;
  logic                                          oldest_epoch;
  logic                                          oldest_stale;
  logic      [     OWNER_W-1:0]                  oldest_owner;
  logic      [   QUARTER_W-1:0]                  oldest_first;

  logic                                          ret_valid;
  logic      [ LINE_ADDR_W-1:0]                  ret_line;
  logic                                          ret_current;
  logic                                          ret_err;
  logic      [LINE_ENTRIES-1:0][           31:0] ret_data;
  bt_entry_t [LINE_ENTRIES-1:0]                  ret_fields;

  // A fill returning in the flip cycle counts as old
  assign ret_valid   = fill_rd.rsp_valid;
  assign ret_line    = oldest_line;
  assign ret_current = !oldest_stale && !inv_flip;
  assign ret_err     = fill_rd.rsp_err;
  assign ret_data    = fill_rd.rsp_data;
  assign ret_fields  = ret_data;
  assign fill_open   = fill_valid & ~fill_stale;

  function automatic logic first_quarter_cached(input logic [LINE_ADDR_W-1:0] addr,
                                                input logic [SLOTS-1:0] valid,
                                                input logic [SLOTS-1:0][LINE_ADDR_W-1:0] lines,
                                                input logic [SLOTS-1:0][QUARTER_W-1:0] quarters);
    logic found;
    found = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (valid[s] && (lines[s] == addr) && (quarters[s] == '0)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic line_filling(input logic [LINE_ADDR_W-1:0] addr,
                                        input logic [FILLS-1:0] open,
                                        input logic [FILLS-1:0][LINE_ADDR_W-1:0] tags);
    logic found;
    found = 1'b0;
    for (int f = 0; f < FILLS; f++) begin
      if (open[f] && (tags[f] == addr)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // ==========================================================================
  // Lookup pipelines
  // ==========================================================================

  logic         [PORTS-1:0]                  demand_want;
  logic         [PORTS-1:0][LINE_ADDR_W-1:0] demand_line;
  logic         [PORTS-1:0][  QUARTER_W-1:0] demand_quarter;
  logic         [PORTS-1:0][  CLUSTER_W-1:0] demand_cluster;
  logic         [PORTS-1:0]                  enter_valid;
  logic         [PORTS-1:0][  CLUSTER_W-1:0] enter_cluster;
  logic         [PORTS-1:0][LINE_ADDR_W-1:0] enter_line;
  logic         [PORTS-1:0][  QUARTER_W-1:0] enter_quarter;
  logic         [PORTS-1:0]                  enter_next_ok;
  logic         [PORTS-1:0]                  count_enter;
  logic         [PORTS-1:0]                  count_move;
  logic         [PORTS-1:0]                  release_valid;
  logic         [PORTS-1:0]                  release_epoch;
  logic         [PORTS-1:0]                  report_valid;
  logic         [PORTS-1:0][  CLUSTER_W-1:0] report_cluster;
  fault_cause_e [PORTS-1:0]                  report_cause;
  logic         [PORTS-1:0][     ADDR_W-1:0] report_addr;
  logic         [PORTS-1:0][    LPAGE_W-1:0] report_lpage;
  logic         [PORTS-1:0][           31:0] report_entry;
  logic         [PORTS-1:0]                  report_kept;
  logic         [PORTS-1:0]                  replayed;
  logic         [PORTS-1:0][   CLUSTERS-1:0] port_busy;
  logic         [PORTS-1:0][      SLOTS-1:0] hit_slot;
  logic         [PORTS-1:0]                  served;
  logic         [PORTS-1:0]                  served_by_fill;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    if (p < RD_PORTS) begin : g_sched
      bsk_xlate_lookup #(
          .CLUSTERS    (CLUSTERS),
          .JOB_PORT    (1),
          .SLOTS       (SLOTS),
          .SLOT_ENTRIES(SLOT_ENTRIES),
          .LINE_ENTRIES(LINE_ENTRIES),
          .LINE_ADDR_W (LINE_ADDR_W),
          .FILLS       (FILLS)
      ) u_lookup (
          .clk           (clk),
          .rst_n         (rst_n),
          .settings      (settings),
          .port          (xlate[p]),
          .job_stop      (job_stop),
          .epoch         (epoch),
          .slot_valid    (slot_valid),
          .slot_line     (slot_line),
          .slot_quarter  (slot_quarter),
          .slot_entry_ok (slot_entry_ok),
          .slot_data     (slot_data),
          .fill_open     (fill_open),
          .fill_landed   (fill_landed),
          .fill_line     (fill_line),
          .ret_valid     (ret_valid),
          .ret_current   (ret_current),
          .ret_line      (ret_line),
          .ret_err       (ret_err),
          .ret_data      (ret_data),
          .demand_want   (demand_want[p]),
          .demand_line   (demand_line[p]),
          .demand_quarter(demand_quarter[p]),
          .demand_cluster(demand_cluster[p]),
          .enter_valid   (enter_valid[p]),
          .enter_cluster (enter_cluster[p]),
          .enter_line    (enter_line[p]),
          .enter_quarter (enter_quarter[p]),
          .enter_next_ok (enter_next_ok[p]),
          .count_enter   (count_enter[p]),
          .count_move    (count_move[p]),
          .report_valid  (report_valid[p]),
          .report_cluster(report_cluster[p]),
          .report_cause  (report_cause[p]),
          .report_addr   (report_addr[p]),
          .report_lpage  (report_lpage[p]),
          .report_entry  (report_entry[p]),
          .report_kept   (report_kept[p]),
          .busy          (port_busy[p]),
          .replayed      (replayed[p]),
          .hit_slot      (hit_slot[p]),
          .served        (served[p]),
          .served_by_fill(served_by_fill[p])
      );

      assign release_valid[p] = xlate[p].release_valid;
      assign release_epoch[p] = xlate[p].release_epoch;
    end else begin : g_append
      bsk_xlate_lookup #(
          .CLUSTERS    (CLUSTERS),
          .JOB_PORT    (0),
          .SLOTS       (SLOTS),
          .SLOT_ENTRIES(SLOT_ENTRIES),
          .LINE_ENTRIES(LINE_ENTRIES),
          .LINE_ADDR_W (LINE_ADDR_W),
          .FILLS       (FILLS)
      ) u_lookup (
          .clk           (clk),
          .rst_n         (rst_n),
          .settings      (settings),
          .port          (append_xlate),
          .job_stop      (job_stop),
          .epoch         (epoch),
          .slot_valid    (slot_valid),
          .slot_line     (slot_line),
          .slot_quarter  (slot_quarter),
          .slot_entry_ok (slot_entry_ok),
          .slot_data     (slot_data),
          .fill_open     (fill_open),
          .fill_landed   (fill_landed),
          .fill_line     (fill_line),
          .ret_valid     (ret_valid),
          .ret_current   (ret_current),
          .ret_line      (ret_line),
          .ret_err       (ret_err),
          .ret_data      (ret_data),
          .demand_want   (demand_want[p]),
          .demand_line   (demand_line[p]),
          .demand_quarter(demand_quarter[p]),
          .demand_cluster(demand_cluster[p]),
          .enter_valid   (enter_valid[p]),
          .enter_cluster (enter_cluster[p]),
          .enter_line    (enter_line[p]),
          .enter_quarter (enter_quarter[p]),
          .enter_next_ok (enter_next_ok[p]),
          .count_enter   (count_enter[p]),
          .count_move    (count_move[p]),
          .report_valid  (report_valid[p]),
          .report_cluster(report_cluster[p]),
          .report_cause  (report_cause[p]),
          .report_addr   (report_addr[p]),
          .report_lpage  (report_lpage[p]),
          .report_entry  (report_entry[p]),
          .report_kept   (report_kept[p]),
          .busy          (port_busy[p]),
          .replayed      (replayed[p]),
          .hit_slot      (hit_slot[p]),
          .served        (served[p]),
          .served_by_fill(served_by_fill[p])
      );

      assign release_valid[p] = append_xlate.release_valid;
      assign release_epoch[p] = append_xlate.release_epoch;
    end
  end

  assign inv_replay_wait = |replayed;

  // ==========================================================================
  // Head of each job and its fill ahead
  // ==========================================================================

  // A job's tiles open in token order, so a served lookup past the job's
  // furthest quarter moves its head. Lookups of older tiles behind the head
  // move nothing. The quarters of a job's share from its head to the end of
  // the next line are kept, and the others can be replaced.
  logic [CLUSTERS-1:0]                            head_valid;
  logic [CLUSTERS-1:0][LINE_ADDR_W+QUARTER_W-1:0] head_position;
  logic [CLUSTERS-1:0]                            ahead_pending;
  logic [CLUSTERS-1:0][          LINE_ADDR_W-1:0] ahead_line;
  logic [CLUSTERS-1:0]                            ahead_room;
  logic                                           ahead_any;
  logic [  CIDX_W-1:0]                            ahead_pick;
  logic                                           ahead_needed;
  logic [CLUSTERS-1:0][          LINE_ADDR_W-1:0] head_next_line;
  logic [   SLOTS-1:0]                            slot_spare;
  logic [   SLOTS-1:0]                            slot_idle;
  logic [   SLOTS-1:0][LINE_ADDR_W+QUARTER_W-1:0] slot_position;

  always_comb begin
    for (int c = 0; c < CLUSTERS; c++) begin
      head_next_line[c] = head_position[c][QUARTER_W+:LINE_ADDR_W] + LINE_ADDR_W'(1);
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_position[s] = {slot_line[s], slot_quarter[s]};
      slot_idle[s]     = !slot_valid[s] || !slot_used[s];
      slot_spare[s]    = !slot_valid[s];
      if ((32'(slot_owner(s)) < CLUSTERS) && slot_valid[s]) begin
        slot_spare[s] = !head_valid[CIDX_W'(slot_owner(s))] ||
            (slot_position[s] < head_position[CIDX_W'(slot_owner(s))]) ||
            (slot_line[s] > head_next_line[CIDX_W'(slot_owner(s))]);
      end
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      ahead_room[c] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if ((32'(slot_owner(s)) == c) && slot_spare[s] && slot_idle[s]) begin
          ahead_room[c] = 1'b1;
        end
      end
    end
  end

  // A fill ahead waits for a spare slot in its share that has not been used
  // lately, so that it does not push out a quarter that older tiles still read
  always_comb begin
    ahead_any  = 1'b0;
    ahead_pick = '0;
    for (int c = CLUSTERS - 1; c >= 0; c--) begin
      if (ahead_pending[c] && ahead_room[c]) begin
        ahead_any  = 1'b1;
        ahead_pick = CIDX_W'(c);
      end
    end
    ahead_needed =
        !first_quarter_cached(ahead_line[ahead_pick], slot_valid, slot_line, slot_quarter) &&
        !line_filling(ahead_line[ahead_pick], fill_open, fill_line);
  end

  // ==========================================================================
  // Fill requests: misses first, then the fills ahead
  // ==========================================================================

  logic                   fill_req_valid;
  logic [LINE_ADDR_W-1:0] fill_req_line;
  logic [    OWNER_W-1:0] fill_req_owner;
  logic [  QUARTER_W-1:0] fill_req_first;
  logic                   fill_issue;
  logic                   fill_sent;
  logic                   fill_space;
  logic                   ahead_take;
  logic                   demand_any;
  logic [LINE_ADDR_W-1:0] demand_pick;
  logic [    OWNER_W-1:0] demand_owner;
  logic [  QUARTER_W-1:0] demand_first;

  always_comb begin
    demand_any   = 1'b0;
    demand_pick  = '0;
    demand_owner = '0;
    demand_first = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (demand_want[p]) begin
        demand_any = 1'b1;
        demand_pick = demand_line[p];
        demand_first = demand_quarter[p];
        demand_owner = (p < RD_PORTS) ? OWNER_W'(cluster_index(demand_cluster[p])) :
            OWNER_W'(APPEND_OWNER);
      end
    end
  end

  assign fill_space = (fill_count < (FILL_W + 1)'(FILLS));
  assign fill_sent  = fill_rd.req_valid && fill_rd.req_ready;

  // The request register holds one line until the port takes it
  always_comb begin
    fill_issue = 1'b0;
    ahead_take = 1'b0;
    if (!fill_req_valid && fill_space) begin
      fill_issue = demand_any || (ahead_any && ahead_needed);
      ahead_take = !demand_any && ahead_any;
    end
  end

  assign fill_rd.req_valid = fill_req_valid;
  assign fill_rd.req_addr  = {fill_req_line, 6'd0};
  assign fill_rd.req_beats = 9'd1;
  assign fill_rd.req_tag   = 16'(fill_wr_ptr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_req_valid <= 1'b0;
      fill_req_line  <= '0;
      fill_req_owner <= '0;
      fill_req_first <= '0;
    end else begin
      if (fill_sent) begin
        fill_req_valid <= 1'b0;
      end
      if (fill_issue) begin
        fill_req_valid <= 1'b1;
        fill_req_line  <= demand_any ? demand_pick : ahead_line[ahead_pick];
        fill_req_owner <= demand_any ? demand_owner : OWNER_W'(ahead_pick);
        fill_req_first <= demand_any ? demand_first : '0;
      end
    end
  end

  // A fill ahead is taken, or dropped when its line is cached or filling
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid    <= '0;
      head_position <= '0;
      ahead_pending <= '0;
      ahead_line    <= '0;
    end else begin
      if (ahead_take) begin
        ahead_pending[ahead_pick] <= 1'b0;
      end
      for (int p = 0; p < RD_PORTS; p++) begin
        logic [CIDX_W-1:0] c;
        c = cluster_index(enter_cluster[p]);
        if (enter_valid[p] && (!head_valid[c] || ({enter_line[p], enter_quarter[p]} > head_position[c]))) begin
          head_valid[c]    <= 1'b1;
          head_position[c] <= {enter_line[p], enter_quarter[p]};
          if ((enter_quarter[p] >= QUARTER_W'(AHEAD_QUARTER)) && (!head_valid[c]
              || (enter_line[p] != head_position[c][QUARTER_W+:LINE_ADDR_W])
              || (head_position[c][QUARTER_W-1:0] < QUARTER_W'(AHEAD_QUARTER)))) begin
            ahead_pending[c] <= enter_next_ok[p];
            ahead_line[c]    <= enter_line[p] + LINE_ADDR_W'(1);
          end
        end
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        if (job_start[c] || job_stop[c]) begin
          head_valid[c]    <= 1'b0;
          ahead_pending[c] <= 1'b0;
        end
      end
    end
  end

  // Fill table: entered when the port takes the request. A fill sent in the
  // flip cycle belongs to the old epoch, so it enters stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid    <= '0;
      fill_line     <= '0;
      fill_epoch    <= '0;
      fill_stale    <= '0;
      fill_owner    <= '0;
      fill_first    <= '0;
      fill_landed   <= '0;
      fill_wr_ptr   <= '0;
      fill_rd_ptr   <= '0;
      fill_land_ptr <= '0;
      fill_count    <= '0;
    end else begin
      if (inv_flip) begin
        fill_stale <= '1;
      end
      if (fill_sent) begin
        fill_valid[fill_wr_ptr]  <= 1'b1;
        fill_line[fill_wr_ptr]   <= fill_req_line;
        fill_epoch[fill_wr_ptr]  <= epoch;
        fill_stale[fill_wr_ptr]  <= inv_flip;
        fill_owner[fill_wr_ptr]  <= fill_req_owner;
        fill_first[fill_wr_ptr]  <= fill_req_first;
        fill_landed[fill_wr_ptr] <= 1'b0;
        fill_wr_ptr              <= fill_wr_ptr + 1'b1;
      end
      if (fill_arrive) begin
        fill_landed[fill_land_ptr] <= 1'b1;
        fill_land_ptr              <= fill_land_ptr + 1'b1;
      end
      if (ret_valid) begin
        fill_valid[fill_rd_ptr] <= 1'b0;
        fill_rd_ptr             <= fill_rd_ptr + 1'b1;
      end
      fill_count <= fill_count + (FILL_W + 1)'(fill_issue) - (FILL_W + 1)'(ret_valid);
    end
  end

  // The install and the lookups take the oldest fill from registers. Indexed
  // by the read pointer, the table's selects sat in front of every slot
  // compare of the install. The copy loads the entry that the pointer will
  // reach, including a fill sent in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest_line  <= '0;
      oldest_epoch <= 1'b0;
      oldest_stale <= 1'b0;
      oldest_owner <= '0;
      oldest_first <= '0;
    end else begin
      logic [FILL_W-1:0] next_ptr;
      next_ptr = ret_valid ? fill_rd_ptr + 1'b1 : fill_rd_ptr;
      if (fill_sent && (fill_wr_ptr == next_ptr)) begin
        oldest_line  <= fill_req_line;
        oldest_epoch <= epoch;
        oldest_stale <= inv_flip;
        oldest_owner <= fill_req_owner;
        oldest_first <= fill_req_first;
      end else begin
        oldest_line  <= fill_line[next_ptr];
        oldest_epoch <= fill_epoch[next_ptr];
        oldest_stale <= fill_stale[next_ptr] || inv_flip;
        oldest_owner <= fill_owner[next_ptr];
        oldest_first <= fill_first[next_ptr];
      end
    end
  end

  // ==========================================================================
  // Install into the fill's share, and invalidate
  // ==========================================================================

  // A fill installs its quarters from its first one on, in token order, as
  // far as its share has spare slots. A quarter already in the share is
  // rewritten in place. The others take spare slots in turn from the share's
  // pointer, so a job's quarters from its head to the end of the next line
  // are never replaced.
  logic                               install;
  logic                               install_behind;
  logic [ OWNER_W-1:0]                install_owner;
  logic [  SLOT_W-1:0]                install_base;
  logic [    SLOT_W:0]                install_size;
  logic [QUARTERS-1:0]                install_want;
  logic [QUARTERS-1:0]                install_here;
  logic [QUARTERS-1:0][   SLOT_W-1:0] install_here_slot;
  logic [QUARTERS-1:0]                install_new;
  logic [QUARTERS-1:0][  QUARTER_W:0] install_order;
  logic [ QUARTER_W:0]                install_taken;
  logic [    SLOT_W:0]                install_placed;
  logic [   SLOTS-1:0]                slot_mine;
  logic [   SLOTS-1:0]                slot_victim;
  logic [   SLOTS-1:0][     SLOT_W:0] slot_rank;
  logic [   SLOTS-1:0]                slot_dropped;
  logic [   SLOTS-1:0]                slot_write;
  logic [   SLOTS-1:0][QUARTER_W-1:0] slot_write_quarter;

  assign install       = ret_valid && ret_current && !ret_err;
  assign install_owner = oldest_owner;
  assign install_base  = share_base(install_owner);
  assign install_size  = share_size(install_owner);

  for (genvar s = 0; s < SLOTS; s++) begin : g_mine
    assign slot_mine[s] = (slot_owner(s) == install_owner);
  end

  // A miss behind its job's head comes from an older tile, and the other
  // quarters of its line are cached or no longer read. Only the missed
  // quarter is installed, to avoid pushing out quarters still in use.
  always_comb begin
    install_behind = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) begin
      if ((32'(install_owner) == c) && head_valid[c]
          && (ret_line < head_position[c][QUARTER_W+:LINE_ADDR_W])) begin
        install_behind = 1'b1;
      end
    end
  end

  // Quarters wanted, and those already in the share
  always_comb begin
    install_taken = '0;
    for (int q = 0; q < QUARTERS; q++) begin
      install_want[q] = install && (q >= 32'(oldest_first))
                     && (!install_behind || (q == 32'(oldest_first)));
      install_here[q] = 1'b0;
      install_here_slot[q] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_mine[s] && slot_valid[s] && (slot_line[s] == ret_line)
            && (slot_quarter[s] == QUARTER_W'(q))) begin
          install_here[q]      = 1'b1;
          install_here_slot[q] = SLOT_W'(s);
        end
      end
      install_new[q]   = install_want[q] && !install_here[q];
      install_order[q] = install_taken;
      if (install_new[q]) begin
        install_taken = install_taken + (QUARTER_W + 1)'(1);
      end
    end
  end

  // Spare slots of the share, those not used lately first, each group
  // ranked from the share's pointer
  always_comb begin
    logic [SLOTS-1:0][SLOT_W:0] turn;
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_W:0] offset;
      slot_victim[s] = slot_mine[s] && slot_spare[s] &&
          !(slot_valid[s] && (slot_line[s] == ret_line) &&
            (slot_quarter[s] >= oldest_first));
      offset = (SLOT_W + 1)'(s) - (SLOT_W + 1)'(install_base);
      turn[s] = (offset >= (SLOT_W + 1)'(share_next[install_owner]))
              ? offset - (SLOT_W + 1)'(share_next[install_owner])
              : offset + install_size - (SLOT_W + 1)'(share_next[install_owner]);
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_rank[s] = '0;
      for (int t = 0; t < SLOTS; t++) begin
        if (slot_victim[t] && ({!slot_idle[t], turn[t]} < {!slot_idle[s], turn[s]})) begin
          slot_rank[s] = slot_rank[s] + (SLOT_W + 1)'(1);
        end
      end
    end
    install_placed = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_victim[s] && (slot_rank[s] < (SLOT_W + 1)'(install_taken))) begin
        install_placed = install_placed + (SLOT_W + 1)'(1);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_write[s]         = 1'b0;
      slot_write_quarter[s] = '0;
      for (int q = 0; q < QUARTERS; q++) begin
        if ((install_want[q] && install_here[q] && (install_here_slot[q] == SLOT_W'(s)))
            || (install_new[q] && slot_victim[s]
                && (slot_rank[s] == (SLOT_W + 1)'(install_order[q])))) begin
          slot_write[s]         = 1'b1;
          slot_write_quarter[s] = QUARTER_W'(q);
        end
      end
      slot_dropped[s] = inv_flip && (inv_drop_all || (!inv_drop_none
                      && (slot_line[s] >= inv_drop_first)
                      && ((LINE_ADDR_W + 1)'(slot_line[s]) <= inv_drop_last)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid    <= '0;
      slot_line     <= '0;
      slot_quarter  <= '0;
      slot_entry_ok <= '0;
      share_next    <= '0;
      epoch         <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_write[s]) begin
          slot_valid[s]   <= 1'b1;
          slot_line[s]    <= ret_line;
          slot_quarter[s] <= slot_write_quarter[s];
          for (int e = 0; e < SLOT_ENTRIES; e++) begin
            slot_entry_ok[s][e] <= ret_fields[SLOT_ENTRIES*slot_write_quarter[s]+e].valid;
          end
        end
      end
      if (install) begin
        logic [SLOT_W:0] next;
        next = (SLOT_W + 1)'(share_next[install_owner]) + install_placed;
        if (next >= install_size) begin
          next = next - install_size;
        end
        share_next[install_owner] <= SLOT_W'(next);
      end
      if (inv_flip) begin
        epoch      <= !epoch;
        slot_valid <= slot_valid & ~slot_dropped;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_write[s]) begin
        slot_data[s] <= ret_data[SLOT_ENTRIES*slot_write_quarter[s]+:SLOT_ENTRIES];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used  <= '0;
      use_period <= '0;
    end else begin
      use_period <= use_period + USE_PERIOD_W'(1);
      if (use_period == '1) begin
        slot_used <= '0;
      end else begin
        logic [SLOTS-1:0] touched;
        touched = slot_write;
        for (int p = 0; p < PORTS; p++) begin
          touched = touched | hit_slot[p];
        end
        slot_used <= slot_used | touched;
      end
    end
  end

  // ==========================================================================
  // Epoch counts of translated accesses and fills
  // ==========================================================================

  // Releases are registered first, which only delays a drain by a cycle.
  // Lookups are counted at the edge that takes them, as the invalidate needs.
  logic [PORTS-1:0] release_valid_q;
  logic [PORTS-1:0] release_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= '0;
      release_epoch_q <= '0;
    end else begin
      release_valid_q <= release_valid;
      release_epoch_q <= release_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_count <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        logic [3:0] rise;
        logic [3:0] fall;
        rise = 4'(fill_sent && (epoch == e[0]));
        fall = 4'(ret_valid && (oldest_epoch == e[0]));
        for (int p = 0; p < PORTS; p++) begin
          rise = rise + 4'(count_enter[p] && (epoch == e[0]))
                      + 4'(count_move[p] && (epoch == e[0]));
          fall = fall + 4'(count_move[p] && (epoch != e[0]))
                      + 4'(release_valid_q[p] && (release_epoch_q[p] == e[0]));
        end
        epoch_count[e] <= epoch_count[e] + 16'(rise) - 16'(fall);
      end
    end
  end

  // ==========================================================================
  // Lookup events for the performance counters
  // ==========================================================================

  bsk_xlate_events #(
      .PORTS(PORTS)
  ) u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .served        (served),
      .served_by_fill(served_by_fill),
      .perf_lookup   (perf_lookup),
      .perf_miss     (perf_miss)
  );

  // ==========================================================================
  // Fault records and job errors
  // ==========================================================================

  logic       [CLUSTERS-1:0] quiet;
  logic       [CLUSTERS-1:0] reported;
  logic       [CLUSTERS-1:0] err_pending;
  logic       [CLUSTERS-1:0] fault_pending;
  fault_rec_t [CLUSTERS-1:0] fault_record;
  logic                      fault_take;
  logic       [  CIDX_W-1:0] fault_pick;
  logic                      fault_any;
  logic       [  CIDX_W-1:0] err_pick;
  logic                      err_any;

  always_comb begin
    fault_any  = 1'b0;
    fault_pick = '0;
    err_any    = 1'b0;
    err_pick   = '0;
    for (int c = CLUSTERS - 1; c >= 0; c--) begin
      if (fault_pending[c]) begin
        fault_any  = 1'b1;
        fault_pick = CIDX_W'(c);
      end
      if (err_pending[c]) begin
        err_any  = 1'b1;
        err_pick = CIDX_W'(c);
      end
    end
  end

  assign fault_take      = fault_any && (!fault.valid || fault.ready);
  assign job_err.valid   = err_any;
  assign job_err.cluster = CLUSTER_W'(err_pick);
  assign job_err.status  = ST_FAULT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet         <= '0;
      reported      <= '0;
      err_pending   <= '0;
      fault_pending <= '0;
      fault_record  <= '0;
      fault.valid   <= 1'b0;
      fault.rec     <= '0;
    end else begin
      if (err_any) begin
        err_pending[cluster_index(CLUSTER_W'(err_pick))] <= 1'b0;
      end
      if (fault.valid && fault.ready) begin
        fault.valid <= 1'b0;
      end
      if (fault_take) begin
        fault.valid <= 1'b1;
        fault.rec <= fault_record[cluster_index(CLUSTER_W'(fault_pick))];
        fault_pending[cluster_index(CLUSTER_W'(fault_pick))] <= 1'b0;
      end
      // A stop quiets the cluster, but a fault kept before the stop, or
      // returned by a fill that reached the port before it, still reports once
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int p = 0; p < RD_PORTS; p++) begin
          if (report_valid[p] && (report_cluster[p] == CLUSTER_W'(c))
              && (!quiet[c] || (report_kept[p] && !reported[c]))) begin
            quiet[c]                <= 1'b1;
            reported[c]             <= 1'b1;
            err_pending[c]          <= 1'b1;
            fault_pending[c]        <= 1'b1;
            fault_record[c]         <= '0;
            fault_record[c].tag     <= job_ctx[c].desc.tag;
            fault_record[c].cause   <= report_cause[p];
            fault_record[c].qid     <= 4'(job_ctx[c].qid);
            fault_record[c].source  <= FS_XLATE;
            fault_record[c].cluster <= 8'(c);
            fault_record[c].address <= report_addr[p];
            fault_record[c].lpage   <= 32'(report_lpage[p]);
            fault_record[c].entry   <= report_entry[p];
          end
        end
        if (job_start[c]) begin
          quiet[c]    <= 1'b0;
          reported[c] <= 1'b0;
        end
        if (job_stop[c]) begin
          quiet[c] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Idle per cluster
  // ==========================================================================

  // A cluster with a record or job error still to send is not idle, so its
  // next job cannot start under the old job's record
  always_comb begin
    for (int c = 0; c < CLUSTERS; c++) begin
      idle[c] = !fault_pending[c] && !err_pending[c];
      for (int p = 0; p < RD_PORTS; p++) begin
        if (port_busy[p][c]) begin
          idle[c] = 1'b0;
        end
      end
    end
  end

endmodule
