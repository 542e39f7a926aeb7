// ============================================================================
// tb_bt_xlate_bench.sv : translator bench with a block-table model
// ============================================================================

module tb_bt_xlate_bench
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1,
    parameter string       NAME     = "small"
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned PORTS = RD_PORTS + 1;
  localparam int unsigned APPEND = RD_PORTS;
  localparam int unsigned TABLES = 6;
  localparam int unsigned TABLE_ENTRIES = 40;
  localparam longint TABLE_BASE = 64'h0000_0040_1000_0000;
  localparam longint TABLE_STRIDE = 64'h400;
  localparam int unsigned DONE_LIMIT = 8;
  localparam int unsigned REPLAY_HOLD = 32;
  localparam int unsigned START_LIMIT = 4;
  localparam int unsigned STALE_DONE_LIMIT = 4;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                      rst_n;
  settings_t                 settings;
  logic                      inv_start;
  logic                      inv_all;
  logic       [ADDR_W-1:0]   inv_base;
  logic       [      31:0]   inv_count;
  logic                      inv_busy;
  logic                      inv_done;
  logic       [CLUSTERS-1:0] idle;
  logic       [1:0][15:0]    epoch_count;
  logic                      epoch;
  logic                      perf_lookup;
  logic                      perf_miss;

  bsk_xlate_if   xlate_port [RD_PORTS] ();
  bsk_xlate_if   append_port ();
  bsk_rd_if      fill_rd ();
  bsk_job_if     job [CLUSTERS] ();
  bsk_fault_if   fault ();
  bsk_job_err_if job_err ();

  bsk_bt_xlate #(
      .CLUSTERS(CLUSTERS),
      .RD_PORTS(RD_PORTS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .settings    (settings),
      .xlate       (xlate_port),
      .append_xlate(append_port),
      .fill_rd     (fill_rd),
      .fill_arrive (fill_arrive),
      .job         (job),
      .fault       (fault),
      .job_err     (job_err),
      .inv_start   (inv_start),
      .inv_all     (inv_all),
      .inv_base    (inv_base),
      .inv_count   (inv_count),
      .inv_busy    (inv_busy),
      .inv_done    (inv_done),
      .idle        (idle),
      .epoch_count (epoch_count),
      .epoch       (epoch),
      .perf_lookup (perf_lookup),
      .perf_miss   (perf_miss)
  );

  // Flat views of the lookup ports, the append port last
  logic [PORTS-1:0]                req_valid;
  logic [PORTS-1:0]                req_ready;
  logic [PORTS-1:0][CLUSTER_W-1:0] req_cluster;
  logic [PORTS-1:0][   ADDR_W-1:0] req_bt_base;
  logic [PORTS-1:0][  LPAGE_W-1:0] req_lpage;
  logic [PORTS-1:0][         31:0] req_bt_length;
  logic [PORTS-1:0][          7:0] req_tenant;
  logic [PORTS-1:0][          7:0] req_tag;
  logic [PORTS-1:0]                rsp_valid;
  logic [PORTS-1:0]                rsp_ready;
  logic [PORTS-1:0][    PPN_W-1:0] rsp_ppn;
  logic [PORTS-1:0]                rsp_fault;
  fault_cause_e [PORTS-1:0]        rsp_cause;
  logic [PORTS-1:0][         31:0] rsp_entry;
  logic [PORTS-1:0]                rsp_epoch;
  logic [PORTS-1:0][          7:0] rsp_tag;
  logic [PORTS-1:0]                release_valid;
  logic [PORTS-1:0]                release_epoch;
  bit   [PORTS-1:0]                release_late;
  bit   [PORTS-1:0]                release_late_epoch;

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port_map
    assign xlate_port[p].req_valid     = req_valid[p];
    assign xlate_port[p].req_cluster   = req_cluster[p];
    assign xlate_port[p].req_bt_base   = req_bt_base[p];
    assign xlate_port[p].req_lpage     = req_lpage[p];
    assign xlate_port[p].req_bt_length = req_bt_length[p];
    assign xlate_port[p].req_tenant    = req_tenant[p];
    assign xlate_port[p].req_tag       = req_tag[p];
    assign xlate_port[p].rsp_ready     = rsp_ready[p];
    assign xlate_port[p].release_valid = release_valid[p];
    assign xlate_port[p].release_epoch = release_epoch[p];
    assign req_ready[p]                = xlate_port[p].req_ready;
    assign rsp_valid[p]                = xlate_port[p].rsp_valid;
    assign rsp_ppn[p]                  = xlate_port[p].rsp_ppn;
    assign rsp_fault[p]                = xlate_port[p].rsp_fault;
    assign rsp_cause[p]                = xlate_port[p].rsp_cause;
    assign rsp_entry[p]                = xlate_port[p].rsp_entry;
    assign rsp_epoch[p]                = xlate_port[p].rsp_epoch;
    assign rsp_tag[p]                  = xlate_port[p].rsp_tag;
  end

  assign append_port.req_valid     = req_valid[APPEND];
  assign append_port.req_cluster   = req_cluster[APPEND];
  assign append_port.req_bt_base   = req_bt_base[APPEND];
  assign append_port.req_lpage     = req_lpage[APPEND];
  assign append_port.req_bt_length = req_bt_length[APPEND];
  assign append_port.req_tenant    = req_tenant[APPEND];
  assign append_port.req_tag       = req_tag[APPEND];
  assign append_port.rsp_ready     = rsp_ready[APPEND];
  assign append_port.release_valid = release_valid[APPEND];
  assign append_port.release_epoch = release_epoch[APPEND];
  assign req_ready[APPEND]         = append_port.req_ready;
  assign rsp_valid[APPEND]         = append_port.rsp_valid;
  assign rsp_ppn[APPEND]           = append_port.rsp_ppn;
  assign rsp_fault[APPEND]         = append_port.rsp_fault;
  assign rsp_cause[APPEND]         = append_port.rsp_cause;
  assign rsp_entry[APPEND]         = append_port.rsp_entry;
  assign rsp_epoch[APPEND]         = append_port.rsp_epoch;
  assign rsp_tag[APPEND]           = append_port.rsp_tag;

  // Job controls
  logic [CLUSTERS-1:0] job_start_drive;
  logic [CLUSTERS-1:0] job_stop_drive;
  job_t                job_drive [CLUSTERS];

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_job_map
    assign job[c].start = job_start_drive[c];
    assign job[c].stop  = job_stop_drive[c];
    assign job[c].job   = job_drive[c];
  end

  // ==========================================================================
  // Bench state
  // ==========================================================================

  typedef struct {
    int     cluster;
    int     job;
    longint bt_base;
    int     lpage;
    int     bt_length;
    int     tenant;
    longint taken;
    longint first_seen;
    longint formed;
    longint oldest_fill;
    longint stopped_at;
    logic [7:0] tag;
  } lookup_t;

  typedef struct {
    logic   held_epoch;
    longint due;
  } held_t;

  typedef struct {
    int          cluster;
    int          job;
    fault_cause_e cause;
    longint      addr;
    int          lpage;
    logic [31:0] entry;
  } fault_seen_t;

  lookup_t     pending  [PORTS][$];
  lookup_t     issued   [PORTS][$];
  held_t       held     [PORTS][$];
  fault_seen_t faulted  [$];
  fault_rec_t  records  [$];
  int          record_job[$];
  int          err_pulses[CLUSTERS];
  int          rsp_ready_pct;
  int          req_gap_pct;
  int          release_delay_max;
  int          served_count;
  int          invalid_served;
  int          lookup_pulses;
  int          miss_pulses;
  int          responses;
  logic  [1:0][15:0] ledger;

  int unsigned removed_seen;
  int unsigned stopped_answers;
  int          fault_ready_pct;
  int unsigned fill_errors_seen;
  int unsigned stale_returns;
  int unsigned pending_starts;
  int unsigned append_served;
  int unsigned job_id     [CLUSTERS];
  bit          job_stopped[CLUSTERS];
  longint      stop_time  [CLUSTERS];
  logic [31:0] job_tag    [CLUSTERS];

  // ==========================================================================
  // Errors and time
  // ==========================================================================

  longint now;

  always @(posedge clk) now <= now + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("[%s %0d] %s", NAME, now, text);
  endfunction

  // ==========================================================================
  // Block-table memory with its write history
  // ==========================================================================

  typedef struct {
    longint      time_written;
    logic [31:0] value;
  } write_t;

  logic   [31:0] table_word[longint];
  write_t        history   [longint][$];

  function automatic logic [31:0] mem_read(longint word);
    return table_word.exists(word) ? table_word[word] : 32'd0;
  endfunction

  function automatic void host_write(longint addr, logic [31:0] value);
    longint word;
    word = addr >> 2;
    if (!history.exists(word)) history[word].push_back('{0, 32'd0});
    table_word[word] = value;
    history[word].push_back('{now, value});
  endfunction

  // The entry held the value at some time in [low, high]
  function automatic bit held_between(longint addr, logic [31:0] value, longint low, longint high);
    longint word;
    word = addr >> 2;
    if (!history.exists(word)) return (value == 32'd0);
    for (int k = 0; k < history[word].size(); k++) begin
      longint start;
      longint stop;
      start = history[word][k].time_written;
      stop  = (k + 1 < history[word].size()) ? history[word][k+1].time_written : 64'h7FFF_FFFF_FFFF_FFFF;
      if (history[word][k].value == value && start <= high && stop > low) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] make_entry(bit valid, int tenant, int ppn);
    return {valid, 8'(tenant), 23'(ppn)};
  endfunction

  function automatic longint table_base(int table_index);
    return TABLE_BASE + TABLE_STRIDE * table_index;
  endfunction

  function automatic int table_tenant(int table_index);
    return 16 + table_index;
  endfunction

  // ==========================================================================
  // Fill server: in-order responses, sampled at acceptance
  // ==========================================================================

  typedef struct {
    longint      line;
    longint      accepted;
    longint      due;
    longint      returned;
    bit          err;
    bit          old_epoch;
    logic        fill_epoch;
    logic [15:0] tag;
    logic [511:0] data;
  } fill_t;

  fill_t  fills_open[$];
  fill_t  fills_done[$];
  logic   fill_ready_drive;
  logic   fill_arrive;
  localparam int FILL_LAND_LEAD = 6;
  int     fills_landed;
  bit     fill_ready_on_flip;
  int     flip_fills;
  int     line_reads[longint];
  longint line_first_fill[longint];
  longint line_first_take[longint];
  int     fill_ready_pct;
  int     fill_err_pct;
  int     fill_latency_min;
  int     fill_latency_max;
  longint fill_err_line;
  longint last_flip;
  int     fills_accepted;

  // A rewrite held back lands at the edge that starts the next invalidate,
  // after a fill taken at that edge has read the old line
  bit          deferred_valid;
  longint      deferred_addr;
  logic [31:0] deferred_value;

  function automatic void host_write_at_start(longint addr, logic [31:0] value);
    deferred_valid = 1'b1;
    deferred_addr  = addr;
    deferred_value = value;
  endfunction

  // Fills can be held until a flip cycle and taken only there
  assign fill_rd.req_ready = fill_ready_on_flip ? u_dut.inv_flip : fill_ready_drive;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_ready_drive  <= 1'b0;
      fill_rd.rsp_valid <= 1'b0;
      fill_rd.rsp_err   <= 1'b0;
      fill_rd.rsp_data  <= '0;
      fill_rd.rsp_last  <= 1'b0;
      fill_rd.rsp_tag   <= '0;
      fill_arrive       <= 1'b0;
      fills_landed = 0;
      fills_open.delete();
    end else begin
      // A response driven in this cycle returns at this edge
      if (fill_rd.rsp_valid) begin
        fill_t head;
        head          = fills_open.pop_front();
        fills_landed--;
        head.returned = now;
        ledger[head.fill_epoch]--;
        if (head.accepted <= last_flip) stale_returns++;
        fills_done.push_back(head);
      end

      if (fill_rd.req_valid && fill_rd.req_ready) begin
        fill_t entry;
        longint line;
        line = longint'(fill_rd.req_addr) >> 6;
        if (fill_rd.req_addr[5:0] != 6'd0) fail("fill address not line aligned");
        if (fill_rd.req_beats != 9'd1) fail("fill of more than one beat");
        foreach (fills_open[f]) begin
          if (fills_open[f].line == line && fills_open[f].accepted > last_flip)
            fail($sformatf("second fill of line %h while one of this epoch is in flight", line));
        end
        entry.line       = line;
        entry.accepted   = now;
        entry.fill_epoch = epoch;
        entry.old_epoch  = 1'b0;
        entry.returned   = -1;
        entry.tag        = fill_rd.req_tag;
        entry.err        = ($urandom_range(99) < fill_err_pct) || (line == fill_err_line);
        for (int e = 0; e < 16; e++) entry.data[32*e+:32] = mem_read(line * 16 + e);
        entry.due = now + $urandom_range(fill_latency_max, fill_latency_min);
        if (fills_open.size() != 0 && entry.due <= fills_open[$].due)
          entry.due = fills_open[$].due + 1;
        fills_open.push_back(entry);
        fills_accepted++;
        line_reads[line]++;
        if (!line_first_fill.exists(line)) line_first_fill[line] = now;
        if (u_dut.inv_flip) flip_fills++;
        ledger[epoch]++;
      end

      if (deferred_valid && u_dut.inv_flip) begin
        host_write(deferred_addr, deferred_value);
        deferred_valid = 1'b0;
      end

      // Each fill reaches the port a few cycles before it is returned, as
      // the reorder buffer delays it, and never after its return
      fill_arrive <= 1'b0;
      if (fills_landed < fills_open.size()
          && fills_open[fills_landed].due <= now + 1 + FILL_LAND_LEAD) begin
        fill_arrive <= 1'b1;
        fills_landed++;
      end

      fill_ready_drive <= ($urandom_range(99) < fill_ready_pct);
      fill_rd.rsp_valid <= 1'b0;
      fill_rd.rsp_err   <= 1'b0;
      fill_rd.rsp_data  <= {16{32'hDEAD_BEEF}};
      if (fills_open.size() > 0 && fills_open[0].due <= now + 1) begin
        fill_rd.rsp_valid <= 1'b1;
        fill_rd.rsp_err   <= fills_open[0].err;
        fill_rd.rsp_data  <= fills_open[0].data;
        fill_rd.rsp_last  <= 1'b1;
        fill_rd.rsp_tag   <= fills_open[0].tag;
      end
    end
  end

  // ==========================================================================
  // Jobs, stops and invalidate commands
  // ==========================================================================

  // As at dispatch, the cluster takes its next job once the translator is
  // idle for it
  task automatic start_job(int c);
    job_t context_value;
    int   waited;
    waited = 0;
    @(negedge clk);
    while (!idle[c] && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 20000) fail($sformatf("cluster %0d not idle for its next job", c));
    job_id[c]++;
    job_tag[c]             = $urandom();
    job_stopped[c]         = 1'b0;
    err_pulses[c]          = 0;
    context_value          = '0;
    context_value.qid      = QUEUE_W'(c + 1);
    context_value.desc.tag = job_tag[c];
    job_drive[c]           = context_value;
    job_start_drive[c]     = 1'b1;
    @(negedge clk);
    job_start_drive[c] = 1'b0;
  endtask

  // Lookups of the job that have not been answered are marked with the stop
  task automatic stop_job(int c);
    @(negedge clk);
    job_stopped[c] = 1'b1;
    stop_time[c]   = now;
    for (int p = 0; p < RD_PORTS; p++) begin
      foreach (issued[p][i]) if (issued[p][i].cluster == c && issued[p][i].stopped_at < 0) issued[p][i].stopped_at = now;
    end
    job_stop_drive[c] = 1'b1;
    @(negedge clk);
    job_stop_drive[c] = 1'b0;
  endtask

  typedef struct {
    bit     all;
    longint first;
    longint last;
    longint issued;
    longint started;
    longint finished;
    logic   old_epoch;
  } inv_t;

  inv_t inv_queue[$];
  int   inv_started;
  int   inv_finished;

  // The range registers carry other values outside the start pulse
  task automatic invalidate(bit all, longint base, int count);
    inv_t command;
    @(negedge clk);
    command.all      = all;
    command.first    = base;
    command.last     = base + 4 * longint'(count) - 1;
    command.issued   = now;
    command.started  = -1;
    command.finished = -1;
    inv_queue.push_back(command);
    inv_start = 1'b1;
    inv_all   = all;
    inv_base  = base;
    inv_count = count;
    @(negedge clk);
    inv_start = 1'b0;
    inv_all   = 1'($urandom());
    inv_base  = {$urandom(), $urandom()};
    inv_count = $urandom();
  endtask

  function automatic bit covers(inv_t command, longint addr);
    return command.all || (addr >= command.first && addr <= command.last);
  endfunction

  // Latest start of a covering invalidate that the lookup must see: one
  // that started before the lookup was taken, or before its answer was
  // formed. A lookup answered in the flip cycle itself may use the old entry.
  function automatic longint fresh_after(longint addr, longint taken, longint seen);
    longint low;
    low = 0;
    foreach (inv_queue[i]) begin
      if (inv_queue[i].started >= 0 && covers(inv_queue[i], addr) && inv_queue[i].started > low
          && (inv_queue[i].started < taken || seen >= inv_queue[i].started + 2))
        low = inv_queue[i].started;
    end
    return low;
  endfunction

  // ==========================================================================
  // Lookup clients, one per port, the append port last
  // ==========================================================================

  function automatic int outstanding_lookups();
    int total;
    total = 0;
    for (int p = 0; p < PORTS; p++) total += issued[p].size() + pending[p].size();
    return total;
  endfunction

  function automatic int held_total();
    int total;
    total = 0;
    for (int p = 0; p < PORTS; p++) total += held[p].size();
    return total;
  endfunction

  function automatic longint oldest_open_fill(longint line, longint taken);
    longint oldest;
    oldest = taken;
    foreach (fills_open[f]) begin
      if (fills_open[f].line == line && fills_open[f].accepted < oldest)
        oldest = fills_open[f].accepted;
    end
    return oldest;
  endfunction

  // An errored fill of the line returned while the lookup waited
  function automatic bit fill_error_seen(longint line, longint taken, longint seen);
    foreach (fills_done[f]) begin
      if (fills_done[f].line == line && fills_done[f].err && fills_done[f].returned > taken
          && fills_done[f].returned < seen)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check one response against the model
  function automatic void check_response(int p, lookup_t info, logic fault_bit,
                                         fault_cause_e cause, logic [22:0] ppn,
                                         logic [31:0] entry);
    longint    addr;
    longint    low;
    bt_entry_t fields;
    fault_cause_e expect_cause;
    bit        removed;
    addr    = info.bt_base + 4 * longint'(info.lpage);
    removed = (p != APPEND) && (info.stopped_at >= 0) && (info.first_seen > info.stopped_at);
    if (p == APPEND && fault_bit && cause == FC_NONE) begin
      fail("append lookup removed");
      return;
    end
    // A lookup answered before the stop, or one whose fault returned before
    // it, can still leave with its own answer after the stop
    if (removed && fault_bit && cause == FC_NONE) begin
      removed_seen++;
      return;
    end
    if (removed) stopped_answers++;
    if (fault_bit && cause == FC_NONE) begin
      fail($sformatf("port %0d: lookup removed without a stop", p));
      return;
    end
    if (info.lpage >= info.bt_length) begin
      if (!(fault_bit && cause == FC_PAGE_BOUND && entry == 0))
        fail($sformatf("port %0d: page %0d past bt_length %0d not faulted", p, info.lpage,
                       info.bt_length));
      else if (p != APPEND) faulted.push_back('{info.cluster, info.job, cause, addr, info.lpage, 32'd0});
      return;
    end
    if (cause == FC_FILL_READ) begin
      fill_errors_seen++;
      if (!fault_bit || !fill_error_seen(addr >> 6, info.taken, info.first_seen))
        fail($sformatf("port %0d: FILL_READ at %h without a failed fill", p, addr));
      else if (p != APPEND) faulted.push_back('{info.cluster, info.job, cause, addr, info.lpage, 32'd0});
      return;
    end

    // Freshness: at or after the latest covering invalidate's start, and an
    // invalid entry from a table read made for this lookup
    low = fresh_after(addr, info.taken, info.formed + 1);
    fields = bt_entry_t'(entry);
    if (!fields.valid && info.oldest_fill > low) low = info.oldest_fill;
    if (!held_between(addr, entry, low, info.first_seen))
      fail($sformatf("port %0d: entry %h at %h was not in the table between %0d and %0d",
                     p, entry, addr, low, info.first_seen));

    expect_cause = FC_NONE;
    if (!fields.valid) expect_cause = FC_ENTRY_INVALID;
    else if (settings.tenant_check && fields.tenant != 8'(info.tenant)) expect_cause = FC_TENANT;
    else if ((PPN_W + 1)'(fields.ppn) >= settings.pool_limit) expect_cause = FC_POOL_BOUND;
    if (cause != expect_cause || fault_bit != (expect_cause != FC_NONE))
      fail($sformatf("port %0d: entry %h gave cause %0d, expected %0d", p, entry, cause,
                     expect_cause));
    if (ppn != fields.ppn) fail($sformatf("port %0d: ppn %h for entry %h", p, ppn, entry));
    served_count++;
    if (p == APPEND) append_served++;
    if (!fields.valid) invalid_served++;
    if (expect_cause != FC_NONE && p != APPEND)
      faulted.push_back('{info.cluster, info.job, expect_cause, addr, info.lpage, entry});
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_client
    logic [7:0] next_tag;
    bit         presenting;
    longint     last_take;
    longint     last_seen;

    always @(posedge clk) begin
      if (!rst_n) begin
        req_valid[p]     <= 1'b0;
        req_cluster[p]   <= '0;
        req_bt_base[p]   <= '0;
        req_lpage[p]     <= '0;
        req_bt_length[p] <= '0;
        req_tenant[p]    <= '0;
        req_tag[p]       <= '0;
        rsp_ready[p]     <= 1'b0;
        release_valid[p] <= 1'b0;
        release_epoch[p] <= 1'b0;
        next_tag   = '0;
        presenting = 1'b0;
        last_take  = -1;
        last_seen  = -1;
        release_late[p] = 1'b0;
        issued[p].delete();
        held[p].delete();
      end else begin
        // Lookup taken at this edge, removed at once if its job stops now
        if (req_valid[p] && req_ready[p]) begin
          lookup_t info;
          info             = pending[p].pop_front();
          info.taken       = now;
          info.first_seen  = -1;
          info.formed      = -1;
          info.tag         = next_tag;
          info.stopped_at  = -1;
          info.oldest_fill = oldest_open_fill((info.bt_base + 4 * longint'(info.lpage)) >> 6, now);
          if (p != APPEND && job_stopped[info.cluster] && stop_time[info.cluster] == now)
            info.stopped_at = now;
          issued[p].push_back(info);
          begin
            longint line;
            line = (info.bt_base + 4 * longint'(info.lpage)) >> 6;
            if (p != APPEND && !line_first_take.exists(line)) line_first_take[line] = now;
          end
          next_tag++;
          presenting = 1'b0;
        end

        // Response
        if (rsp_valid[p]) begin
          if (issued[p].size() == 0) begin
            fail($sformatf("port %0d: response with no lookup", p));
          end else begin
            // An answer that appears as the one before it leaves may have
            // waited in the second register since that one appeared
            if (issued[p][0].first_seen < 0) begin
              issued[p][0].first_seen = now;
              issued[p][0].formed     = (last_take == now - 1) ? last_seen : now - 1;
            end
            if (rsp_ready[p]) begin
              lookup_t info;
              info = issued[p].pop_front();
              last_take = now;
              last_seen = info.first_seen;
              responses++;
              ledger[rsp_epoch[p]]++;
              if (rsp_tag[p] != info.tag)
                fail($sformatf("port %0d: tag %0d, expected %0d", p, rsp_tag[p], info.tag));
              check_response(p, info, rsp_fault[p], rsp_cause[p], rsp_ppn[p], rsp_entry[p]);
              held[p].push_back('{rsp_epoch[p], now + $urandom_range(release_delay_max)});
            end
          end
        end

        // Release one translation a cycle. The translator registers it and
        // counts it one edge later.
        if (release_late[p]) ledger[release_late_epoch[p]]--;
        release_late[p]       = release_valid[p];
        release_late_epoch[p] = release_epoch[p];
        release_valid[p] <= 1'b0;
        for (int h = 0; h < held[p].size(); h++) begin
          if (held[p][h].due <= now) begin
            release_valid[p] <= 1'b1;
            release_epoch[p] <= held[p][h].held_epoch;
            held[p].delete(h);
            break;
          end
        end

        rsp_ready[p] <= ($urandom_range(99) < rsp_ready_pct);

        // Present the next lookup, never one of a stopped job
        if (presenting && p != APPEND && job_stopped[pending[p][0].cluster]) begin
          void'(pending[p].pop_front());
          presenting = 1'b0;
        end
        if (!presenting) begin
          while (p != APPEND && pending[p].size() > 0 && job_stopped[pending[p][0].cluster])
            void'(pending[p].pop_front());
          if (pending[p].size() > 0 && $urandom_range(99) >= req_gap_pct) presenting = 1'b1;
        end
        req_valid[p] <= presenting;
        if (presenting) begin
          req_cluster[p]   <= (p == APPEND) ? CLUSTER_W'($urandom()) : CLUSTER_W'(pending[p][0].cluster);
          req_bt_base[p]   <= pending[p][0].bt_base;
          req_lpage[p]     <= LPAGE_W'(pending[p][0].lpage);
          req_bt_length[p] <= pending[p][0].bt_length;
          req_tenant[p]    <= 8'(pending[p][0].tenant);
          req_tag[p]       <= next_tag;
        end
      end
    end
  end

  // Queue a lookup on a port
  function automatic void lookup(int p, int cluster, int table_index, int lpage,
                                 int bt_length = TABLE_ENTRIES, int tenant = -1);
    lookup_t info;
    info.cluster   = (p == APPEND) ? 0 : cluster;
    info.job       = (p == APPEND) ? -1 : job_id[cluster];
    info.bt_base   = table_base(table_index);
    info.lpage     = lpage;
    info.bt_length = bt_length;
    info.tenant    = (tenant < 0) ? table_tenant(table_index) : tenant;
    pending[p].push_back(info);
  endfunction

  // ==========================================================================
  // Fault records, job errors and lookup events
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      fault.ready <= 1'b0;
    end else begin
      if (fault.valid && fault.ready) begin
        int c;
        c = int'(fault.rec.cluster);
        if (fault.rec.source != FS_XLATE) fail("fault record source is not the translator");
        if (c >= CLUSTERS) begin
          fail($sformatf("fault record for cluster %0d", c));
        end else begin
          if (fault.rec.tag != job_tag[c]) fail("fault record tag is not the job's");
          if (fault.rec.qid != 4'(c + 1)) fail("fault record queue is not the job's");
          records.push_back(fault.rec);
          record_job.push_back(job_id[c]);
        end
      end
      fault.ready <= ($urandom_range(99) < fault_ready_pct);

      if (job_err.valid) begin
        if (int'(job_err.cluster) >= CLUSTERS || job_err.status != ST_FAULT)
          fail("job error for a missing cluster or with another status");
        else err_pulses[job_err.cluster]++;
      end
      if (perf_lookup) lookup_pulses++;
      if (perf_miss) miss_pulses++;
    end
  end

  // ==========================================================================
  // Epoch and invalidate monitor
  // ==========================================================================

  logic   epoch_seen;
  longint old_holders_gone;
  longint replay_seen;
  longint start_ready;
  int     done_pulses;
  int     held_starts;

  // A lookup taken up to the flip and not yet taken back may have been
  // replayed by it. The next start waits until its answer is taken and for
  // REPLAY_HOLD cycles after that.
  function automatic bit replay_left(longint flip);
    for (int p = 0; p < PORTS; p++) begin
      foreach (issued[p][i]) if (issued[p][i].taken <= flip + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit replay_gate_open();
    return (replay_seen < 0) || (now - replay_seen > REPLAY_HOLD + 2);
  endfunction

  function automatic bit old_translation_left(logic old);
    for (int p = 0; p < PORTS; p++) begin
      for (int h = 0; h < held[p].size(); h++) if (held[p][h].held_epoch == old) return 1'b1;
      if (release_valid[p] && release_epoch[p] == old) return 1'b1;
    end
    // A fill taken at this edge belongs to the epoch after any flip
    foreach (fills_open[f]) if (fills_open[f].fill_epoch == old && fills_open[f].accepted < now) return 1'b1;
    return 1'b0;
  endfunction

  // Responses leave in order, so an old answer in the second register sits
  // behind one at the port
  function automatic bit old_response_left(logic old);
    for (int p = 0; p < PORTS; p++) if (rsp_valid[p] && rsp_epoch[p] == old) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int running_index();
    foreach (inv_queue[i]) if (inv_queue[i].started >= 0 && inv_queue[i].finished < 0) return i;
    return -1;
  endfunction

  function automatic int waiting_index();
    foreach (inv_queue[i]) if (inv_queue[i].started < 0) return i;
    return -1;
  endfunction

  // Lines dropped by a start, as the command gave them
  function automatic bit drop_matches(inv_t command);
    if (command.all) return u_dut.inv_drop_all;
    if (u_dut.inv_drop_all) return 1'b0;
    if (command.last < command.first) return u_dut.inv_drop_none;
    return !u_dut.inv_drop_none && (longint'(u_dut.inv_drop_first) == (command.first >> 6))
        && (longint'(u_dut.inv_drop_last) == (command.last >> 6));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen       <= 1'b0;
      old_holders_gone = -1;
      last_flip        = -1;
      replay_seen      = -1;
      start_ready      = -1;
      done_pulses      = 0;
      held_starts      = 0;
    end else begin
      // Completion: nothing of the old epoch remains
      if (inv_done) begin
        int index;
        done_pulses++;
        index = running_index();
        if (index < 0) begin
          fail("invalidate done with none running");
        end else begin
          logic old;
          old = inv_queue[index].old_epoch;
          inv_queue[index].finished = now;
          inv_finished++;
          if (old_translation_left(old))
            fail("invalidate done while a translation or fill of its old epoch is outstanding");
          if (old_response_left(old))
            fail("invalidate done while a response of its old epoch waits");
          // A command waiting at completion starts at the same edge, unless
          // the lookups that the last flip replayed still hold it
          if (index + 1 < inv_queue.size() && inv_queue[index+1].issued <= now - 2) begin
            pending_starts++;
            if (epoch == epoch_seen) begin
              held_starts++;
              if (replay_gate_open())
                fail("pending invalidate did not start at the completion of the running one");
            end
          end
        end
      end

      // Flip: the oldest command that has not started started at the last edge
      if (epoch != epoch_seen) begin
        int index;
        index = waiting_index();
        if (index < 0) begin
          fail("epoch flipped with no invalidate command");
        end else begin
          if (inv_started != inv_finished)
            fail("an invalidate started before the running one completed");
          inv_queue[index].started   = now - 1;
          inv_queue[index].old_epoch = epoch_seen;
          inv_started++;
          last_flip = now - 1;
        end
      end
      epoch_seen <= epoch;

      // Start: the oldest waiting command drops its own range. The flip of
      // the last cycle is already booked.
      if (u_dut.inv_flip) begin
        int index;
        index = waiting_index();
        if (index >= 0 && !drop_matches(inv_queue[index]))
          fail($sformatf("invalidate %0d started with another command's range", index));
      end

      // Completion follows the last old-epoch holder within a bound. Lookups
      // replayed into the new epoch do not count.
      if (running_index() >= 0 && !old_translation_left(inv_queue[running_index()].old_epoch)
          && !old_response_left(inv_queue[running_index()].old_epoch)) begin
        if (old_holders_gone < 0) old_holders_gone = now;
        if (now - old_holders_gone == DONE_LIMIT)
          fail($sformatf("invalidate not done %0d cycles after its old epoch drained", DONE_LIMIT));
      end else begin
        old_holders_gone = -1;
      end

      // A waiting command starts once none runs and the replayed lookups
      // have been answered and held for
      if (last_flip >= 0 && replay_left(last_flip)) replay_seen = now;
      if (running_index() < 0 && waiting_index() >= 0 && inv_queue[waiting_index()].issued <= now - 2
          && replay_gate_open()) begin
        if (start_ready < 0) start_ready = now;
        if (now - start_ready == START_LIMIT)
          fail($sformatf("invalidate not started %0d cycles after the replayed lookups were answered",
                         START_LIMIT));
      end else begin
        start_ready = -1;
      end
    end
  end

  // Counts at rest equal the translations held and the fills in flight. Every
  // update of the edge has been made by the falling edge.
  int unsigned ledger_checks;

  always @(negedge clk) begin
    if (rst_n) begin
      bit quiet;
      quiet = 1'b1;
      for (int p = 0; p < PORTS; p++) if (issued[p].size() != 0) quiet = 1'b0;
      if (quiet && (held_total() != 0 || fills_open.size() != 0)) ledger_checks++;
      if (quiet && epoch_count != ledger)
        fail($sformatf("epoch counts %0d/%0d, expected %0d/%0d", epoch_count[0], epoch_count[1],
                       ledger[0], ledger[1]));
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic apply_reset();
    rst_n  = 1'b0;
    ledger = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic set_traffic(int ready_pct, int gap_pct, int release_max, int latency_min,
                             int latency_max, int error_pct);
    rsp_ready_pct     = ready_pct;
    req_gap_pct       = gap_pct;
    release_delay_max = release_max;
    fill_latency_min  = latency_min;
    fill_latency_max  = latency_max;
    fill_err_pct      = error_pct;
    fill_ready_pct    = 80;
  endtask

  // Tables: valid entries of the table's tenant, a few faults of each kind
  task automatic fill_tables(int invalid_pct, int tenant_pct, int pool_pct);
    for (int t = 0; t < TABLES; t++) begin
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        int  roll;
        bit  valid;
        int  tenant;
        int  ppn;
        roll   = $urandom_range(99);
        valid  = roll >= invalid_pct;
        tenant = ($urandom_range(99) < tenant_pct) ? table_tenant(t) + 100 : table_tenant(t);
        ppn    = ($urandom_range(99) < pool_pct) ? 4096 + $urandom_range(100) : $urandom_range(4095);
        host_write(table_base(t) + 4 * e, make_entry(valid, tenant, ppn));
      end
    end
  endtask

  task automatic wait_drained(string what);
    int waited;
    waited = 0;
    while ((outstanding_lookups() != 0 || held_total() != 0 || fills_open.size() != 0
            || inv_started != inv_finished || inv_started != inv_queue.size()) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) fail($sformatf("%s: not drained", what));
    repeat (30) @(posedge clk);
    @(negedge clk);
    if (inv_busy) fail($sformatf("%s: invalidate busy with none outstanding", what));
  endtask

  // Fault records and job errors match the faulting lookups of each job
  task automatic check_records(string what);
    for (int c = 0; c < CLUSTERS; c++) begin
      int faults;
      int recs;
      faults = 0;
      recs   = 0;
      foreach (faulted[f]) if (faulted[f].cluster == c && faulted[f].job == job_id[c]) faults++;
      foreach (records[r]) begin
        if (int'(records[r].cluster) == c && record_job[r] == job_id[c]) begin
          bit match;
          recs++;
          match = 1'b0;
          foreach (faulted[f]) begin
            if (faulted[f].cluster == c && faulted[f].job == job_id[c]
                && faulted[f].cause == records[r].cause && faulted[f].addr == longint'(records[r].address)
                && faulted[f].lpage == int'(records[r].lpage) && faulted[f].entry == records[r].entry)
              match = 1'b1;
          end
          if (!match) fail($sformatf("%s: cluster %0d fault record matches no faulting lookup", what, c));
        end
      end
      // A stop takes no record of a fault answered before it
      if (recs != (faults > 0 ? 1 : 0))
        fail($sformatf("%s: cluster %0d has %0d records for %0d faulting lookups", what, c, recs, faults));
      if (err_pulses[c] != recs)
        fail($sformatf("%s: cluster %0d has %0d job errors and %0d records", what, c, err_pulses[c], recs));
    end
  endtask

  task automatic new_jobs();
    faulted.delete();
    records.delete();
    record_job.delete();
    for (int c = 0; c < CLUSTERS; c++) start_job(c);
  endtask

  task automatic check_events(string what);
    if (lookup_pulses != served_count)
      fail($sformatf("%s: %0d lookup events for %0d lookups served", what, lookup_pulses, served_count));
    if (miss_pulses > lookup_pulses || miss_pulses < invalid_served)
      fail($sformatf("%s: %0d miss events, %0d lookups, %0d invalid entries served", what,
                     miss_pulses, lookup_pulses, invalid_served));
    if (idle != '1) fail($sformatf("%s: translator not idle after the drain", what));
  endtask

  // Random lookups on every port over the tables
  task automatic random_lookups(int count, int spread);
    for (int n = 0; n < count; n++) begin
      int p;
      int t;
      p = $urandom_range(PORTS - 1);
      t = $urandom_range(spread - 1);
      lookup(p, $urandom_range(CLUSTERS - 1), t, $urandom_range(TABLE_ENTRIES - 1));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_hits_and_misses();
    $display("[%s %0d] test_hits_and_misses", NAME, now);
    set_traffic(90, 20, 10, 4, 30, 0);
    fill_tables(0, 0, 0);
    new_jobs();
    for (int n = 0; n < 8; n++) lookup(0, 0, 0, n);
    random_lookups(300, 2);
    wait_drained("hits");
    random_lookups(400, TABLES);
    wait_drained("misses");
    check_records("hits and misses");
    check_events("hits and misses");
    if (miss_pulses == 0 || miss_pulses == lookup_pulses)
      fail("hits and misses: no hit or no miss counted");
  endtask

  // Lookups of one line while its fill is in flight join it
  task automatic test_fill_merge();
    int fills_before;
    $display("[%s %0d] test_fill_merge", NAME, now);
    set_traffic(100, 0, 5, 150, 150, 0);
    new_jobs();
    fills_before = fills_accepted;
    for (int n = 0; n < 12; n++) lookup(n % PORTS, 0, 5, n % 4);
    wait_drained("merge");
    if (fills_accepted - fills_before > 2)
      fail($sformatf("merge: %0d fills for one line", fills_accepted - fills_before));
    check_records("merge");
  endtask

  // An entry rewritten while its fill is in flight: the lookup of the old
  // job is removed, the stale fill serves nothing and installs nothing
  task automatic test_stale_fill();
    longint addr;
    $display("[%s %0d] test_stale_fill", NAME, now);
    set_traffic(100, 0, 3, 200, 200, 0);
    new_jobs();
    addr = table_base(3) + 4 * 5;
    host_write(addr, make_entry(1, table_tenant(3), 100));
    invalidate(1'b1, 0, 0);
    wait_drained("stale setup");
    lookup(0, 0, 3, 5);
    repeat (20) @(posedge clk);
    stop_job(0);
    host_write(addr, make_entry(1, table_tenant(3), 200));
    invalidate(1'b0, addr, 1);
    repeat (10) @(posedge clk);
    start_job(0);
    lookup(0, 0, 3, 5);
    lookup(APPEND, 0, 3, 5);
    wait_drained("stale fill");
    check_records("stale fill");
    // The cache must now hold the new entry
    lookup(0, 0, 3, 5);
    wait_drained("stale fill reread");

    // The stale fill fails after the cluster took another job: nothing
    // reaches that job
    addr = table_base(3) + 4 * 21;
    fill_err_line = addr >> 6;
    lookup(0, 0, 3, 21);
    repeat (20) @(posedge clk);
    stop_job(0);
    host_write(addr, make_entry(1, table_tenant(3), 201));
    invalidate(1'b0, addr, 1);
    start_job(0);
    lookup(0, 0, 3, 2);
    repeat (250) @(posedge clk);
    fill_err_line = -1;
    lookup(0, 0, 3, 21);
    wait_drained("stale fill error");
    check_records("stale fill error");
  endtask

  // A lookup waiting on a fill when the epoch flips is replayed in the new
  // epoch and served with the rewritten entry
  task automatic test_epoch_replay();
    longint addr;
    $display("[%s %0d] test_epoch_replay", NAME, now);
    set_traffic(100, 0, 20, 120, 160, 0);
    new_jobs();
    addr = table_base(4) + 4 * 17;
    host_write(addr, make_entry(1, table_tenant(4), 300));
    invalidate(1'b1, 0, 0);
    wait_drained("replay setup");
    for (int p = 0; p < PORTS; p++) lookup(p, 0, 4, 17);
    repeat (30) @(posedge clk);
    host_write(addr, make_entry(1, table_tenant(4), 301));
    invalidate(1'b0, addr - 8, 4);
    wait_drained("replay");
    check_records("replay");
  endtask

  // A fill sent in the flip cycle reads the table before the rewrite that
  // the invalidate covers. It must count as stale, so the lookup waiting on
  // it is replayed and served with the new entry.
  // The lookups stay in the first quarter of their line, because a head in a
  // later quarter fills the next line ahead and the next round would hit it.
  task automatic test_flip_cycle_fill();
    longint addr;
    int     flips_before;
    int     started_before;
    $display("[%s %0d] test_flip_cycle_fill", NAME, now);
    set_traffic(100, 0, 3, 40, 60, 0);
    new_jobs();
    flips_before = flip_fills;
    for (int round = 0; round < 3; round++) begin
      addr = table_base(2) + 4 * (2 + 16 * round);
      host_write(addr, make_entry(1, table_tenant(2), 500 + round));
      invalidate(1'b1, 0, 0);
      wait_drained("flip fill setup");
      fill_ready_on_flip = 1'b1;
      lookup(0, 0, 2, 2 + 16 * round);
      if (round == 1) lookup(APPEND, 0, 2, 2 + 16 * round);
      repeat (12) @(posedge clk);
      started_before = inv_started;
      host_write_at_start(addr, make_entry(1, table_tenant(2), 600 + round));
      invalidate(1'b0, addr - 4 * round, 1 + 2 * round);
      while (inv_started == started_before) @(posedge clk);
      @(negedge clk);
      fill_ready_on_flip = 1'b0;
      wait_drained("flip fill");
      lookup(0, 0, 2, 2 + 16 * round);
      lookup(APPEND, 0, 2, 2 + 16 * round);
      wait_drained("flip fill reread");
      check_records("flip fill");
    end
    if (flip_fills - flips_before < 3)
      fail($sformatf("flip fill: %0d fills taken in a flip cycle, expected 3", flip_fills - flips_before));
  endtask

  // Each job reads its table in token order, a few lookups a page. The next
  // line is filled ahead, so every line is read once where the share holds a
  // line and its successor, and each later line is asked for before its
  // first lookup.
  task automatic test_token_order();
    int lines;
    int misses_before;
    $display("[%s %0d] test_token_order", NAME, now);
    set_traffic(100, 0, 5, 30, 80, 0);
    invalidate(1'b1, 0, 0);
    wait_drained("token order setup");
    new_jobs();
    line_reads.delete();
    line_first_fill.delete();
    line_first_take.delete();
    misses_before = miss_pulses;
    for (int page = 0; page < TABLE_ENTRIES; page++) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int n = 0; n < 3; n++) lookup(c % RD_PORTS, c, c, page);
      end
    end
    wait_drained("token order");
    check_records("token order");
    lines = (TABLE_ENTRIES + 15) / 16;
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int l = 0; l < lines; l++) begin
        longint line;
        int     reads;
        line  = (table_base(c) >> 6) + l;
        reads = line_reads.exists(line) ? line_reads[line] : 0;
        $display("[%s %0d] token order: cluster %0d line %0d read %0d times", NAME, now, c, l, reads);
        // A large-build share of three quarters holds less than a line
        if (reads == 0 || reads > ((CLUSTERS == 1) ? 1 : 3))
          fail($sformatf("token order: line %0d of cluster %0d read %0d times", l, c, reads));
        if (CLUSTERS == 1 && l > 0 && reads > 0 && line_first_fill[line] >= line_first_take[line])
          fail($sformatf("token order: line %0d read at %0d, not ahead of its first lookup at %0d",
                         l, line_first_fill[line], line_first_take[line]));
      end
    end
    if (CLUSTERS == 1 && miss_pulses - misses_before > lines)
      fail($sformatf("token order: %0d misses for %0d lines", miss_pulses - misses_before, lines));
  endtask

  // Append lookups install in their own share while every job holds its
  // head line and the next one, and take nothing from the jobs
  task automatic test_append_share();
    longint append_line;
    $display("[%s %0d] test_append_share", NAME, now);
    set_traffic(100, 0, 5, 30, 60, 0);
    invalidate(1'b1, 0, 0);
    wait_drained("append share setup");
    new_jobs();
    for (int page = 0; page < 16; page++) begin
      for (int c = 0; c < CLUSTERS; c++) lookup(c % RD_PORTS, c, c, page);
    end
    wait_drained("append share jobs");
    line_reads.delete();
    for (int n = 0; n < 2; n++) begin
      for (int page = 0; page < 8; page++) lookup(APPEND, 0, 5, page);
    end
    wait_drained("append share lookups");
    for (int c = 0; c < CLUSTERS; c++) lookup(c % RD_PORTS, c, c, 15);
    wait_drained("append share jobs again");
    // A job's head line must stay cached. Its next line may still be filled
    // ahead.
    append_line = table_base(5) >> 6;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (line_reads.exists(table_base(c) >> 6))
        fail($sformatf("append share: head line of cluster %0d read again", c));
    end
    if (!line_reads.exists(append_line) || line_reads[append_line] != 1)
      fail("append share: the append line was not read exactly once");
    // The append path's own slots, after every cluster's, hold its line
    for (int slot = u_dut.JOB_SHARE * CLUSTERS; slot < u_dut.SLOTS; slot++) begin
      if (!u_dut.slot_valid[slot] || longint'(u_dut.slot_line[slot]) != append_line)
        fail($sformatf("append share: slot %0d does not hold the append line", slot));
    end
    check_records("append share");
  endtask

  // A second command waits for the first, keeps its own range and starts
  // once the first has completed and the lookups it replayed are answered
  task automatic test_pending_invalidate();
    longint first_addr;
    longint second_addr;
    $display("[%s %0d] test_pending_invalidate", NAME, now);
    set_traffic(100, 0, 200, 20, 40, 0);
    new_jobs();
    first_addr  = table_base(1) + 4 * 2;
    second_addr = table_base(2) + 4 * 33;
    for (int n = 0; n < 6; n++) lookup(n % PORTS, 0, 1, 2);
    for (int n = 0; n < 6; n++) lookup(n % PORTS, 0, 2, 33);
    repeat (80) @(posedge clk);
    host_write(first_addr, make_entry(1, table_tenant(1), 401));
    host_write(second_addr, make_entry(1, table_tenant(2), 402));
    invalidate(1'b0, first_addr, 1);
    repeat (5) @(posedge clk);
    if (!inv_busy) fail("pending: no invalidate busy");
    invalidate(1'b0, second_addr, 1);
    wait_drained("pending");
    for (int n = 0; n < 4; n++) lookup(n % PORTS, 0, 1, 2);
    for (int n = 0; n < 4; n++) lookup(n % PORTS, 0, 2, 33);
    wait_drained("pending reread");
    check_records("pending");
  endtask

  // Stale fill returned by the last flip's drain, and the first of its
  // lookups that has not been answered
  function automatic longint stale_return(longint flip);
    longint returned;
    returned = -1;
    foreach (fills_done[f]) if (fills_done[f].accepted <= flip) returned = fills_done[f].returned;
    return returned;
  endfunction

  task automatic wait_finished(int index, string what);
    int waited;
    waited = 0;
    while ((inv_queue[index].finished < 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000) fail($sformatf("%s: invalidate %0d not done", what, index));
  endtask

  // A lookup waits on a fill when an invalidate of every entry starts. The
  // fill returns stale and the replayed lookup's new fill is answered 1,500
  // cycles later. The invalidate must be done a few cycles after the stale
  // fill's return, with the replayed lookup still waiting.
  task automatic test_replay_completion();
    longint addr;
    longint returned;
    int     index;
    $display("[%s %0d] test_replay_completion", NAME, now);
    set_traffic(100, 0, 3, 60, 60, 0);
    fill_ready_pct = 100;
    addr = table_base(4) + 4 * 5;
    host_write(addr, make_entry(1, table_tenant(4), 800));
    invalidate(1'b1, 0, 0);
    wait_drained("replay completion setup");
    new_jobs();
    lookup(0, 0, 4, 5, 16);
    while (fills_open.size() == 0) @(posedge clk);
    repeat (10) @(posedge clk);
    host_write(addr, make_entry(1, table_tenant(4), 801));
    fill_latency_min = 1500;
    fill_latency_max = 1500;
    index = inv_queue.size();
    invalidate(1'b1, 0, 0);
    wait_finished(index, "replay completion");
    returned = stale_return(inv_queue[index].started);
    $display("[%s %0d] replay completion: started %0d, stale fill returned %0d, done %0d", NAME, now,
             inv_queue[index].started, returned, inv_queue[index].finished);
    if (returned < 0 || returned < inv_queue[index].started)
      fail("replay completion: no fill returned stale");
    else if (inv_queue[index].finished - returned > STALE_DONE_LIMIT)
      fail($sformatf("replay completion: done %0d cycles after the stale fill returned, limit %0d",
                     inv_queue[index].finished - returned, STALE_DONE_LIMIT));
    if (issued[0].size() == 0 || fills_open.size() == 0)
      fail("replay completion: the replayed lookup was answered before the completion");
    fill_latency_min = 20;
    fill_latency_max = 20;
    wait_drained("replay completion");
    check_records("replay completion");
  endtask

  // The running command completes while the lookup its start replayed waits
  // 1,500 cycles for its fill. The command written during its run is held
  // until that lookup is answered, and a third is written meanwhile. Both
  // start in order, each drops its own lines, and each completes.
  task automatic test_held_invalidates();
    longint replay_addr;
    longint second_addr;
    longint third_addr;
    longint kept_line;
    int     first;
    int     pulses_before;
    $display("[%s %0d] test_held_invalidates", NAME, now);
    set_traffic(100, 0, 3, 20, 20, 0);
    fill_ready_pct = 100;
    invalidate(1'b1, 0, 0);
    wait_drained("held invalidates setup");
    new_jobs();

    // Quarter 3 of line 0 of tables 1 to 3, cached by clusters other than
    // the replayed lookup's where there are any
    for (int t = 1; t <= 3; t++) lookup((t % CLUSTERS) % RD_PORTS, t % CLUSTERS, t, 12, 16);
    wait_drained("held invalidates warm");
    replay_addr = table_base(4) + 4 * 5;
    second_addr = table_base(1) + 4 * 12;
    third_addr  = table_base(2) + 4 * 12;
    kept_line   = table_base(3) >> 6;
    host_write(replay_addr, make_entry(1, table_tenant(4), 810));
    host_write(second_addr, make_entry(1, table_tenant(1), 811));
    host_write(third_addr, make_entry(1, table_tenant(2), 812));
    host_write(table_base(3) + 4 * 12, make_entry(1, table_tenant(3), 813));
    line_reads.delete();

    set_traffic(100, 0, 3, 60, 60, 0);
    fill_ready_pct = 100;
    lookup(0, 0, 4, 5, 16);
    while (fills_open.size() == 0) @(posedge clk);
    repeat (10) @(posedge clk);
    fill_latency_min = 1500;
    fill_latency_max = 1500;
    first = inv_queue.size();
    invalidate(1'b0, replay_addr, 1);
    while (inv_queue[first].started < 0) @(posedge clk);
    invalidate(1'b0, second_addr, 1);
    wait_finished(first, "held invalidates");
    pulses_before = done_pulses;
    if (inv_queue[first].finished - stale_return(inv_queue[first].started) > STALE_DONE_LIMIT)
      fail("held invalidates: first command not done at its stale fill's return");
    repeat (10) @(posedge clk);
    if (inv_queue[first + 1].started >= 0)
      fail("held invalidates: second command started before the replayed lookup was answered");
    if (inv_queue.size() - inv_finished >= 2)
      fail("held invalidates: no room for a third command");
    invalidate(1'b0, third_addr, 1);
    repeat (3) @(posedge clk);
    if (inv_started != inv_finished || inv_queue.size() - inv_started != 2)
      fail("held invalidates: two commands not waiting with none running");
    fill_latency_min = 20;
    fill_latency_max = 20;
    wait_drained("held invalidates");
    $display("[%s %0d] held invalidates: done %0d, started %0d and %0d, done %0d and %0d", NAME, now,
             inv_queue[first].finished, inv_queue[first + 1].started, inv_queue[first + 2].started,
             inv_queue[first + 1].finished, inv_queue[first + 2].finished);
    if (done_pulses - pulses_before != 2)
      fail($sformatf("held invalidates: %0d done pulses for two commands", done_pulses - pulses_before));
    if (!(inv_queue[first + 1].started < inv_queue[first + 2].started
          && inv_queue[first + 1].finished < inv_queue[first + 2].finished))
      fail("held invalidates: commands not started and done in order");

    // Covered entries are read again and give their new value, the line
    // left out stays cached
    for (int t = 1; t <= 3; t++) lookup((t % CLUSTERS) % RD_PORTS, t % CLUSTERS, t, 12, 16);
    wait_drained("held invalidates reread");
    if (!line_reads.exists(second_addr >> 6) || !line_reads.exists(third_addr >> 6))
      fail("held invalidates: a covered line was not read again");
    if (line_reads.exists(kept_line))
      fail("held invalidates: a line outside both ranges was read again");
    check_records("held invalidates");
  endtask

  // Invalid entries fault and are read again on every lookup
  task automatic test_invalid_reread();
    longint addr;
    int fills_before;
    $display("[%s %0d] test_invalid_reread", NAME, now);
    set_traffic(100, 0, 3, 10, 20, 0);
    new_jobs();
    addr = table_base(0) + 4 * 9;
    host_write(addr, make_entry(0, table_tenant(0), 77));
    invalidate(1'b1, 0, 0);
    wait_drained("invalid setup");
    lookup(0, 0, 0, 9);
    wait_drained("invalid first");
    fills_before = fills_accepted;
    lookup(0, 0, 0, 8);
    lookup(0, 0, 0, 9);
    wait_drained("invalid second");
    if (fills_accepted == fills_before) fail("invalid: second lookup of an invalid entry read no table line");
    // Made valid without an invalidate, the next lookup must see it
    new_jobs();
    host_write(addr, make_entry(1, table_tenant(0), 78));
    lookup(0, 0, 0, 9);
    wait_drained("invalid made valid");
    check_records("invalid");
  endtask

  // Fill read errors fault only the waiting lookups
  task automatic test_fill_errors();
    $display("[%s %0d] test_fill_errors", NAME, now);
    set_traffic(80, 30, 10, 10, 60, 15);
    for (int round = 0; round < 4; round++) begin
      new_jobs();
      invalidate(1'b1, 0, 0);
      random_lookups(150, TABLES);
      if (CLUSTERS > 1) begin
        repeat (40) @(posedge clk);
        stop_job(1);
      end
      wait_drained("fill errors");
      check_records("fill errors");
    end
    fill_err_pct = 0;
  endtask

  // Tenant, pool and page-bound faults with their records
  task automatic test_faults();
    $display("[%s %0d] test_faults", NAME, now);
    set_traffic(90, 20, 10, 4, 30, 0);
    settings.pool_limit = 24'd4096;
    fill_tables(10, 10, 10);
    invalidate(1'b1, 0, 0);
    for (int round = 0; round < 3; round++) begin
      new_jobs();
      for (int n = 0; n < 100; n++) begin
        int t;
        t = $urandom_range(TABLES - 1);
        lookup($urandom_range(PORTS - 1), $urandom_range(CLUSTERS - 1), t,
               $urandom_range(TABLE_ENTRIES - 1), ($urandom_range(9) == 0) ? 3 : TABLE_ENTRIES);
      end
      wait_drained("faults");
      check_records("faults");
    end
    settings.tenant_check = 1'b0;
    new_jobs();
    random_lookups(100, TABLES);
    wait_drained("faults without tenant check");
    check_records("faults without tenant check");
    settings.tenant_check = 1'b1;
    settings.pool_limit   = {1'b1, {PPN_W{1'b0}}};
  endtask

  // Stops remove the waiting lookups of their job, never append lookups
  task automatic test_abort();
    $display("[%s %0d] test_abort", NAME, now);
    set_traffic(70, 10, 10, 50, 200, 5);
    fill_tables(5, 5, 0);
    for (int round = 0; round < 5; round++) begin
      new_jobs();
      invalidate(1'b1, 0, 0);
      random_lookups(120, TABLES);
      for (int n = 0; n < 30; n++) lookup(APPEND, 0, $urandom_range(TABLES - 1), $urandom_range(39));
      repeat ($urandom_range(150, 20)) @(posedge clk);
      for (int c = 0; c < CLUSTERS; c++) if ($urandom_range(1) == 0 || c == 0) stop_job(c);
      wait_drained("abort");
      check_records("abort");
    end
  endtask

  // A fault returned while both response registers are full is answered
  // with its cause after a stop that comes before the client takes it, and
  // its record and job error go out
  task automatic test_stop_after_fault();
    longint addr;
    int     removed_before;
    int     records_before;
    $display("[%s %0d] test_stop_after_fault", NAME, now);
    for (int round = 0; round < 2; round++) begin
      set_traffic(100, 0, 3, 20, 20, 0);
      invalidate(1'b1, 0, 0);
      wait_drained("stop after fault setup");
      new_jobs();
      addr = table_base(1) + 4 * (16 + 5);
      host_write(table_base(1), make_entry(1, table_tenant(1), 88));
      host_write(table_base(1) + 4, make_entry(1, table_tenant(1), 89));
      host_write(addr, make_entry(round == 0 ? 0 : 1, table_tenant(1), 90));
      fill_err_line = (round == 1) ? (addr >> 6) : -1;
      lookup(0, 0, 1, 0);
      lookup(0, 0, 1, 1);
      wait_drained("stop after fault warm");
      rsp_ready_pct = 0;
      repeat (2) @(posedge clk);
      removed_before = removed_seen;
      lookup(0, 0, 1, 0);
      lookup(0, 0, 1, 1);
      lookup(0, 0, 1, 16 + 5);
      repeat (60) @(posedge clk);
      if (fills_open.size() != 0 || fills_done.size() == 0 || fills_done[$].line != (addr >> 6))
        fail("stop after fault: the fill of the faulting line has not returned");
      stop_job(0);
      repeat (5) @(posedge clk);
      rsp_ready_pct = 100;
      fill_err_line = -1;
      wait_drained("stop after fault");
      if (removed_seen != removed_before)
        fail($sformatf("stop after fault: %0d lookups removed, the fault returned before the stop",
                       removed_seen - removed_before));
      if (records.size() != 1)
        fail($sformatf("stop after fault: %0d fault records, expected 1", records.size()));
      else if (records[0].cause != ((round == 0) ? FC_ENTRY_INVALID : FC_FILL_READ))
        fail($sformatf("stop after fault: record cause %0d", records[0].cause));
      check_records("stop after fault");
    end

    // A record that waits for the fault sink is still sent after its stop
    set_traffic(100, 0, 3, 20, 20, 0);
    addr = table_base(2) + 4 * 3;
    host_write(addr, make_entry(0, table_tenant(2), 91));
    invalidate(1'b1, 0, 0);
    wait_drained("stop with record waiting setup");
    new_jobs();
    fault_ready_pct = 0;
    repeat (3) @(posedge clk);
    records_before = records.size();
    for (int c = 0; c < CLUSTERS; c++) lookup(c % RD_PORTS, c, 2, 3);
    repeat (80) @(posedge clk);
    for (int c = 0; c < CLUSTERS; c++) stop_job(c);
    repeat (5) @(posedge clk);
    fault_ready_pct = 70;
    wait_drained("stop with record waiting");
    if (records.size() - records_before != CLUSTERS)
      fail($sformatf("stop with record waiting: %0d records for %0d faulting jobs",
                     records.size() - records_before, CLUSTERS));
    check_records("stop with record waiting");
  endtask

  // Two lookups of one job on one line: the first misses and waits in the
  // cache stage, the second waits behind it in the accept stage. The stop
  // comes after the line's fill has reached the port and before it returns.
  // An invalid entry for the second lookup must still give its record, and
  // valid entries for both must leave both removed.
  task automatic test_stop_behind_wait();
    longint first_addr;
    longint second_addr;
    int     removed_before;
    int     records_before;
    int     waited;
    $display("[%s %0d] test_stop_behind_wait", NAME, now);
    for (int round = 0; round < 2; round++) begin
      set_traffic(100, 0, 3, 60, 60, 0);
      fill_ready_pct = 100;
      first_addr  = table_base(4) + 4 * (16 + 2);
      second_addr = table_base(4) + 4 * (16 + 9);
      host_write(first_addr, make_entry(1, table_tenant(4), 700 + round));
      host_write(second_addr, make_entry(round, table_tenant(4), 710 + round));
      invalidate(1'b1, 0, 0);
      wait_drained("stop behind wait setup");
      new_jobs();
      removed_before = removed_seen;
      records_before = records.size();
      lookup(0, 0, 4, 16 + 2);
      lookup(0, 0, 4, 16 + 9);

      // The stop is taken at the edge after the check, with both stages
      // held and the line's fill landed
      waited = 0;
      while ((u_dut.fill_landed & u_dut.fill_open) == '0 && waited < 200) begin
        @(negedge clk);
        waited++;
      end
      fork
        stop_job(0);
        begin
          @(negedge clk);
          if (!u_dut.g_port[0].g_sched.u_lookup.s2_valid || !u_dut.g_port[0].g_sched.u_lookup.s1_valid
              || u_dut.g_port[0].g_sched.u_lookup.s2_entry_addr != first_addr
              || u_dut.g_port[0].g_sched.u_lookup.s1_entry_addr != second_addr
              || (u_dut.fill_landed & u_dut.fill_open) == '0)
            fail($sformatf("stop behind wait: lookups not held on a landed fill at the stop (round %0d)",
                           round));
        end
      join
      wait_drained("stop behind wait");

      if (round == 0) begin
        if (records.size() - records_before != 1)
          fail($sformatf("stop behind wait: %0d fault records, expected 1",
                         records.size() - records_before));
        else if (records[$].cause != FC_ENTRY_INVALID || longint'(records[$].address) != second_addr
                 || records[$].entry != make_entry(0, table_tenant(4), 710))
          fail($sformatf("stop behind wait: record cause %0d at %h", records[$].cause,
                         records[$].address));
        if (removed_seen - removed_before != 1)
          fail($sformatf("stop behind wait: %0d lookups removed, expected the first only",
                         removed_seen - removed_before));
      end else begin
        if (records.size() != records_before)
          fail("stop behind wait: a record for valid entries");
        if (removed_seen - removed_before != 2)
          fail($sformatf("stop behind wait: %0d of 2 lookups with valid entries removed",
                         removed_seen - removed_before));
      end
      check_records("stop behind wait");
    end
  endtask

  // Invalidates of every entry written faster than a fill returns: each one
  // still completes, and the job's lookups keep being answered
  task automatic test_invalidate_stream();
    int     answered_before;
    int     finished_before;
    int     pages;
    longint begin_time;
    $display("[%s %0d] test_invalidate_stream", NAME, now);
    set_traffic(100, 0, 5, 250, 250, 0);
    for (int e = 0; e < TABLE_ENTRIES; e++)
      host_write(table_base(0) + 4 * e, make_entry(1, table_tenant(0), 200 + e));
    invalidate(1'b1, 0, 0);
    wait_drained("invalidate stream setup");
    new_jobs();
    pages = TABLE_ENTRIES;
    answered_before = served_count;
    finished_before = inv_finished;
    begin_time = now;
    for (int page = 0; page < pages; page++) lookup(0, 0, 0, page);
    // A start written while one waits is ignored, as at the register
    while (now - begin_time < 6000) begin
      if (inv_queue.size() - inv_finished < 2) invalidate(1'b1, 0, 0);
      repeat (148) @(posedge clk);
    end
    $display("[%s %0d] invalidate stream: %0d of %0d lookups answered, %0d invalidates completed",
             NAME, now, served_count - answered_before, pages, inv_finished - finished_before);
    if (served_count - answered_before != pages)
      fail($sformatf("invalidate stream: %0d of %0d lookups answered in 6,000 cycles",
                     served_count - answered_before, pages));
    wait_drained("invalidate stream");
    check_records("invalidate stream");
  endtask

  // Everything together, with rewrites followed by invalidates
  task automatic test_random();
    $display("[%s %0d] test_random", NAME, now);
    for (int round = 0; round < 6; round++) begin
      set_traffic($urandom_range(100, 40), $urandom_range(50), $urandom_range(80),
                  2, $urandom_range(250, 10), $urandom_range(8));
      new_jobs();
      fork
        random_lookups(250, TABLES);
        begin
          for (int n = 0; n < 6; n++) begin
            int     t;
            int     e;
            longint addr;
            repeat ($urandom_range(80, 5)) @(posedge clk);
            t    = $urandom_range(TABLES - 1);
            e    = $urandom_range(TABLE_ENTRIES - 1);
            addr = table_base(t) + 4 * e;
            host_write(addr, make_entry($urandom_range(9) != 0, table_tenant(t), $urandom_range(4095)));
            if (inv_queue.size() - inv_finished < 2) begin
              if ($urandom_range(3) == 0) invalidate(1'b1, 0, 0);
              else invalidate(1'b0, addr - 4 * $urandom_range(3), $urandom_range(20, 1));
            end
          end
        end
      join
      if (CLUSTERS > 1 && $urandom_range(1) == 0) stop_job($urandom_range(CLUSTERS - 1));
      wait_drained("random");
      check_records("random");
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    done      = 1'b0;
    errors    = 0;
    now       = 0;
    rst_n     = 1'b0;
    inv_start = 1'b0;
    inv_all   = 1'b0;
    inv_base  = '0;
    inv_count = '0;
    settings  = SETTINGS_RESET;
    job_start_drive = '0;
    job_stop_drive  = '0;
    foreach (job_drive[c]) job_drive[c] = '0;
    foreach (job_id[c]) begin
      job_id[c]      = 0;
      job_stopped[c] = 1'b0;
      stop_time[c]   = 0;
      job_tag[c]     = 0;
    end
    fill_err_line = -1;
    fault_ready_pct = 70;
    fill_ready_on_flip = 1'b0;
    flip_fills = 0;
    deferred_valid = 1'b0;
    set_traffic(100, 0, 5, 4, 20, 0);
    apply_reset();
    served_count   = 0;
    invalid_served = 0;
    lookup_pulses  = 0;
    miss_pulses    = 0;
    ledger_checks  = 0;
    removed_seen     = 0;
    stopped_answers  = 0;
    fill_errors_seen = 0;
    stale_returns    = 0;
    pending_starts   = 0;
    append_served    = 0;
    test_hits_and_misses();
    test_fill_merge();
    test_stale_fill();
    test_epoch_replay();
    test_flip_cycle_fill();
    test_token_order();
    test_append_share();
    test_pending_invalidate();
    test_replay_completion();
    test_held_invalidates();
    test_invalid_reread();
    test_fill_errors();
    test_faults();
    test_abort();
    test_stop_after_fault();
    test_stop_behind_wait();
    test_invalidate_stream();
    test_random();
    check_events("end");
    if (ledger_checks < 300) fail($sformatf("epoch counts compared in only %0d busy cycles", ledger_checks));
    if (removed_seen == 0 || fill_errors_seen == 0 || stale_returns == 0 || pending_starts == 0
        || append_served == 0)
      fail($sformatf("scenario not reached: %0d removed, %0d fill errors, %0d stale fills, %0d pending starts, %0d append lookups",
                     removed_seen, fill_errors_seen, stale_returns, pending_starts, append_served));
    $display("[%s %0d] %0d lookups answered, %0d fills, %0d invalidates, counts compared in %0d busy cycles",
             NAME, now, responses, fills_accepted, inv_finished, ledger_checks);
    $display("[%s %0d] %0d removed, %0d fill errors, %0d stale fills, %0d pending starts (%0d held), %0d append lookups",
             NAME, now, removed_seen, fill_errors_seen, stale_returns, pending_starts, held_starts,
             append_served);
    done = 1'b1;
  end

endmodule
