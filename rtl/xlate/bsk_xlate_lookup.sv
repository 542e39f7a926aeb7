// ============================================================================
// bsk_xlate_lookup.sv : one translator lookup pipeline
// ============================================================================

module bsk_xlate_lookup
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS     = 1,
    parameter int unsigned JOB_PORT     = 1,
    parameter int unsigned SLOTS        = 16,
    parameter int unsigned SLOT_ENTRIES = 4,
    parameter int unsigned LINE_ENTRIES = 16,
    parameter int unsigned LINE_ADDR_W  = ADDR_W - 6,
    parameter int unsigned FILLS        = 4,
    parameter int unsigned QUARTER_W    = $clog2(LINE_ENTRIES / SLOT_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the tenant check and the page-pool limit apply here.
    input settings_t settings,
    // verilator lint_on UNUSEDSIGNAL

    bsk_xlate_if.xlate port,

    input logic [CLUSTERS-1:0] job_stop,
    input logic                epoch,

    // Cache slots and fill table
    input logic [SLOTS-1:0]                         slot_valid,
    input logic [SLOTS-1:0][ LINE_ADDR_W-1:0]       slot_line,
    input logic [SLOTS-1:0][   QUARTER_W-1:0]       slot_quarter,
    input logic [SLOTS-1:0][SLOT_ENTRIES-1:0]       slot_entry_ok,
    input logic [SLOTS-1:0][SLOT_ENTRIES-1:0][31:0] slot_data,
    input logic [FILLS-1:0]                         fill_open,
    input logic [FILLS-1:0]                         fill_landed,
    input logic [FILLS-1:0][ LINE_ADDR_W-1:0]       fill_line,

    // Fill returning in this cycle
    input logic                          ret_valid,
    input logic                          ret_current,
    input logic [ LINE_ADDR_W-1:0]       ret_line,
    input logic                          ret_err,
    input logic [LINE_ENTRIES-1:0][31:0] ret_data,

    // Fill for a miss, and the line a served job lookup entered
    output logic                   demand_want,
    output logic [LINE_ADDR_W-1:0] demand_line,
    output logic [  QUARTER_W-1:0] demand_quarter,
    output logic [  CLUSTER_W-1:0] demand_cluster,
    output logic                   enter_valid,
    output logic [  CLUSTER_W-1:0] enter_cluster,
    output logic [LINE_ADDR_W-1:0] enter_line,
    output logic [  QUARTER_W-1:0] enter_quarter,
    output logic                   enter_next_ok,

    // Epoch count events
    output logic count_enter,
    output logic count_move,

    // Fault report of a job lookup
    output logic                         report_valid,
    output logic         [CLUSTER_W-1:0] report_cluster,
    output fault_cause_e                 report_cause,
    output logic         [   ADDR_W-1:0] report_addr,
    output logic         [  LPAGE_W-1:0] report_lpage,
    output logic         [         31:0] report_entry,
    output logic                         report_kept,

    output logic [CLUSTERS-1:0] busy,
    output logic                replayed,
    output logic [   SLOTS-1:0] hit_slot,
    output logic                served,
    output logic                served_by_fill
);

  localparam int unsigned ENTRY_W = $clog2(LINE_ENTRIES);
  localparam int unsigned SLOT_ENTRY_W = $clog2(SLOT_ENTRIES);

  // ==========================================================================
  // Lookup matching
  // ==========================================================================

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

  // A job port removes the lookups of a stopped job. Append lookups belong
  // to no job.
  function automatic logic stopped(input logic [CLUSTER_W-1:0] cluster,
                                   input logic [CLUSTERS-1:0] stop);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (stop[c] && (cluster == CLUSTER_W'(c))) begin
        hit = 1'b1;
      end
    end
    return (JOB_PORT != 0) && hit;
  endfunction

  function automatic fault_cause_e entry_cause(input logic bound, input logic fill_err,
                                               input bt_entry_t fields, input logic [7:0] tenant,
                                               input logic tenant_check,
                                               input logic [PPN_W:0] pool_limit);
    if (bound) begin
      return FC_PAGE_BOUND;
    end else if (fill_err) begin
      return FC_FILL_READ;
    end else if (!fields.valid) begin
      return FC_ENTRY_INVALID;
    end else if (tenant_check && (fields.tenant != tenant)) begin
      return FC_TENANT;
    end else if ((PPN_W + 1)'(fields.ppn) >= pool_limit) begin
      return FC_POOL_BOUND;
    end
    return FC_NONE;
  endfunction

  // ==========================================================================
  // Stages
  // ==========================================================================

  // Accept stage: entry address and page bound
  logic                            s1_valid;
  logic         [   CLUSTER_W-1:0] s1_cluster;
  logic         [      ADDR_W-1:0] s1_entry_addr;
  logic         [     LPAGE_W-1:0] s1_lpage;
  logic         [            31:0] s1_bt_length;
  logic         [             7:0] s1_tenant;
  logic         [  port.TAG_W-1:0] s1_tag;
  logic                            s1_bound;
  logic                            s1_removed;
  logic                            s1_held;
  logic                            s1_kept;
  logic                            s1_kept_err;
  logic         [            31:0] s1_kept_entry;

  logic         [ LINE_ADDR_W-1:0] s1_line;
  logic         [     ENTRY_W-1:0] s1_index;
  logic         [            31:0] s1_ret_entry;
  logic                            s1_stopped;
  logic                            s1_landed;
  logic                            s1_wait;
  logic                            s1_catch;

  // Cache stage: hit, or wait for the fill of the line
  logic                            s2_valid;
  logic                            s2_epoch;
  logic         [   CLUSTER_W-1:0] s2_cluster;
  logic         [      ADDR_W-1:0] s2_entry_addr;
  logic         [     LPAGE_W-1:0] s2_lpage;
  logic         [            31:0] s2_bt_length;
  logic         [             7:0] s2_tenant;
  logic         [  port.TAG_W-1:0] s2_tag;
  logic                            s2_bound;
  logic                            s2_removed;
  logic                            s2_kept;
  logic                            s2_kept_err;
  logic         [            31:0] s2_kept_entry;
  logic                            s2_replayed;
  logic                            s2_held;

  logic         [ LINE_ADDR_W-1:0] s2_line;
  logic         [     ENTRY_W-1:0] s2_index;
  logic         [   QUARTER_W-1:0] s2_quarter;
  logic         [SLOT_ENTRY_W-1:0] s2_slot_entry;
  logic         [       SLOTS-1:0] s2_hit_slot;
  logic                            s2_cache_hit;
  logic                            s2_ret_match;
  logic                            s2_hit;
  logic                            s2_from_fill;
  logic         [            31:0] s2_entry;
  logic                            s2_fill_err;
  logic                            s2_stopped;
  logic                            s2_landed;
  logic                            s2_wait;
  logic                            s2_late_fault;
  logic                            s2_gone;
  logic                            s2_drop;
  logic                            s2_keep;
  logic                            s2_resolve;
  logic                            s2_advance;
  logic                            s1_advance;
  fault_cause_e                    s2_cause;
  logic                            s2_fault;
  bt_entry_t                       s2_fields;

  logic                            r_valid;
  logic                            r_replayed;
  logic                            rsp_free;
  logic                            rsp_take;

  // Second response register, so that rsp_ready never reaches the stages
  logic                            second_valid;
  logic                            second_replayed;
  logic         [       PPN_W-1:0] second_ppn;
  logic                            second_fault;
  fault_cause_e                    second_cause;
  logic         [            31:0] second_entry;
  logic                            second_epoch;
  logic         [  port.TAG_W-1:0] second_tag;
  logic                            req_take;

  assign req_take = port.req_valid && port.req_ready;
  assign rsp_take = r_valid && port.rsp_ready;
  assign rsp_free = !second_valid;
  assign s2_line = s2_entry_addr[ADDR_W-1:6];
  assign s2_index = s2_entry_addr[2+:ENTRY_W];
  assign s2_quarter = s2_index[ENTRY_W-1-:QUARTER_W];
  assign s2_slot_entry = s2_index[SLOT_ENTRY_W-1:0];
  assign s2_stopped = s2_removed || stopped(s2_cluster, job_stop);
  assign s1_line = s1_entry_addr[ADDR_W-1:6];
  assign s1_index = s1_entry_addr[2+:ENTRY_W];
  assign s1_stopped = s1_removed || stopped(s1_cluster, job_stop);

  // A lookup whose fill reached the read port before the stop waits for the
  // fill and reports its fault, because the error returned before the job
  // was stopped. It is not held for a fill that arrives later.
  assign s2_landed = line_filling(s2_line, fill_open & fill_landed, fill_line) && (s2_epoch == epoch);
  assign s2_wait = s2_stopped && !s2_kept && s2_landed && (s2_held || !s2_removed);
  assign s2_gone = s2_stopped && !s2_wait;

  // The same holds for a lookup stopped in the accept stage behind a busy
  // cache stage. Its fill can return before it moves on, and an invalid
  // entry is never cached, so the stage keeps the fault of that return and
  // hands it on. The wait is carried into the cache stage.
  assign s1_landed = line_filling(s1_line, fill_open & fill_landed, fill_line);
  assign s1_wait = s1_valid && s1_stopped && !s1_bound && !s1_kept && s1_landed
                && (s1_held || !s1_removed);
  assign s1_ret_entry = ret_data[s1_index];
  assign s1_catch = s1_wait && ret_valid && ret_current && (ret_line == s1_line)
                 && (entry_cause(1'b0, ret_err, bt_entry_t'(s1_ret_entry), s1_tenant,
                                 settings.tenant_check, settings.pool_limit) != FC_NONE);

  // Cached valid entry in any share, or the fill returning in this cycle. A
  // quarter can sit in two shares, so the lowest slot wins. A fault kept from
  // an earlier return answers before both.
  always_comb begin
    s2_cache_hit = 1'b0;
    s2_entry     = '0;
    s2_hit_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_valid[s] && (slot_line[s] == s2_line) && (slot_quarter[s] == s2_quarter)
          && slot_entry_ok[s][s2_slot_entry]) begin
        s2_cache_hit   = 1'b1;
        s2_entry       = slot_data[s][s2_slot_entry];
        s2_hit_slot    = '0;
        s2_hit_slot[s] = 1'b1;
      end
    end
    if (s2_kept) begin
      s2_entry = s2_kept_entry;
    end else if (!s2_cache_hit) begin
      s2_entry = ret_data[s2_index];
    end
  end

  // A lookup that hits the cache waits on no fill, so a failed fill
  // returning in the same cycle does not fault it
  assign s2_ret_match = !s2_cache_hit && ret_valid && ret_current && (ret_line == s2_line)
                     && (s2_epoch == epoch);
  assign s2_hit = s2_kept ? !s2_kept_err : (s2_cache_hit || (s2_ret_match && !ret_err));
  assign s2_from_fill = s2_kept ? !s2_kept_err : (s2_ret_match && !ret_err);
  assign s2_fill_err = s2_kept ? s2_kept_err : (s2_ret_match && ret_err);

  assign s2_fields = bt_entry_t'(s2_entry);

  assign s2_cause = entry_cause(s2_bound, s2_fill_err, s2_fields, s2_tenant, settings.tenant_check,
                                settings.pool_limit);

  assign s2_late_fault = s2_wait && s2_ret_match && (s2_cause != FC_NONE);
  assign s2_drop = s2_stopped && !s2_kept && !s2_late_fault;
  assign s2_fault = s2_drop || (s2_cause != FC_NONE);

  // A lookup answers only in the epoch it is counted in
  assign s2_resolve = s2_valid && (s2_epoch == epoch)
                   && (s2_gone || s2_bound || s2_kept || s2_cache_hit || s2_ret_match);
  assign s2_advance = s2_resolve && rsp_free;
  assign s1_advance = s1_valid && (!s2_valid || s2_advance);

  // A fault that a fill returned while both response registers were busy is
  // kept, so that a stop arriving before the answer leaves cannot remove it
  assign s2_keep = s2_valid && !s2_advance && !s2_kept && !s2_gone && !s2_bound
                && (s2_epoch == epoch) && (s2_from_fill || s2_fill_err) && (s2_cause != FC_NONE);

  assign port.req_ready = rst_n && (!s1_valid || s1_advance);

  // A lookup counts in the epoch of its cache read. One left from an older
  // epoch moves its count to the current one and reads again.
  assign count_enter = s1_advance;
  assign count_move = s2_valid && (s2_epoch != epoch);

  // A lookup replayed by a flip holds the next invalidate's start until its
  // client has taken the answer, so that the next flip cannot make its fill
  // stale
  assign replayed = s2_replayed || count_move || (r_valid && r_replayed)
                 || (second_valid && second_replayed);

  // ==========================================================================
  // Fill for a miss, and the line entered by a served job lookup
  // ==========================================================================

  assign demand_want = s2_valid && (s2_epoch == epoch) && !s2_gone && !s2_bound
                    && !s2_hit && !s2_fill_err && !line_filling(
      s2_line, fill_open, fill_line
  );
  assign demand_line = s2_line;
  assign demand_quarter = s2_quarter;
  assign demand_cluster = s2_cluster;

  // The next line exists when its first page lies below bt_length
  always_comb begin
    logic [LPAGE_W:0] next_page;
    next_page = (LPAGE_W + 1)'({s2_lpage[LPAGE_W-1:ENTRY_W], {ENTRY_W{1'b1}}}) + (LPAGE_W + 1)'(1);
    enter_next_ok = (32'(next_page) < s2_bt_length);
  end

  assign enter_valid   = (JOB_PORT != 0) && s2_advance && !s2_fault;
  assign enter_cluster = s2_cluster;
  assign enter_line    = s2_line;
  assign enter_quarter = s2_quarter;

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid        <= 1'b0;
      s1_cluster      <= '0;
      s1_entry_addr   <= '0;
      s1_lpage        <= '0;
      s1_bt_length    <= '0;
      s1_tenant       <= '0;
      s1_tag          <= '0;
      s1_bound        <= 1'b0;
      s1_removed      <= 1'b0;
      s1_held         <= 1'b0;
      s1_kept         <= 1'b0;
      s1_kept_err     <= 1'b0;
      s1_kept_entry   <= '0;
      s2_valid        <= 1'b0;
      s2_epoch        <= 1'b0;
      s2_cluster      <= '0;
      s2_entry_addr   <= '0;
      s2_lpage        <= '0;
      s2_bt_length    <= '0;
      s2_tenant       <= '0;
      s2_tag          <= '0;
      s2_bound        <= 1'b0;
      s2_removed      <= 1'b0;
      s2_kept         <= 1'b0;
      s2_kept_err     <= 1'b0;
      s2_kept_entry   <= '0;
      s2_replayed     <= 1'b0;
      s2_held         <= 1'b0;
      r_valid         <= 1'b0;
      r_replayed      <= 1'b0;
      port.rsp_ppn    <= '0;
      port.rsp_fault  <= 1'b0;
      port.rsp_cause  <= FC_NONE;
      port.rsp_entry  <= '0;
      port.rsp_epoch  <= 1'b0;
      port.rsp_tag    <= '0;
      second_valid    <= 1'b0;
      second_replayed <= 1'b0;
      second_ppn      <= '0;
      second_fault    <= 1'b0;
      second_cause    <= FC_NONE;
      second_entry    <= '0;
      second_epoch    <= 1'b0;
      second_tag      <= '0;
    end else begin
      if (req_take) begin
        s1_valid      <= 1'b1;
        s1_cluster    <= (JOB_PORT != 0) ? port.req_cluster : '0;
        s1_entry_addr <= port.req_bt_base + (ADDR_W'(port.req_lpage) << 2);
        s1_lpage      <= port.req_lpage;
        s1_bt_length  <= port.req_bt_length;
        s1_tenant     <= port.req_tenant;
        s1_tag        <= port.req_tag;
        s1_bound      <= (32'(port.req_lpage) >= port.req_bt_length);
        s1_removed    <= stopped(port.req_cluster, job_stop);
      end else if (s1_advance) begin
        s1_valid <= 1'b0;
      end else if (stopped(s1_cluster, job_stop)) begin
        s1_removed <= 1'b1;
      end
      s1_held <= s1_wait;
      if (s1_catch) begin
        s1_kept       <= 1'b1;
        s1_kept_err   <= ret_err;
        s1_kept_entry <= s1_ret_entry;
      end
      if (req_take || s1_advance) begin
        s1_held <= 1'b0;
        s1_kept <= 1'b0;
      end

      if (count_move) begin
        s2_epoch    <= epoch;
        s2_replayed <= 1'b1;
      end
      if (stopped(s2_cluster, job_stop)) begin
        s2_removed <= 1'b1;
      end
      s2_held <= s2_wait;
      if (s2_keep) begin
        s2_kept       <= 1'b1;
        s2_kept_err   <= s2_fill_err;
        s2_kept_entry <= s2_entry;
      end
      if (s2_advance) begin
        s2_valid    <= 1'b0;
        s2_kept     <= 1'b0;
        s2_replayed <= 1'b0;
      end
      if (s1_advance) begin
        s2_valid      <= 1'b1;
        s2_epoch      <= epoch;
        s2_cluster    <= s1_cluster;
        s2_entry_addr <= s1_entry_addr;
        s2_lpage      <= s1_lpage;
        s2_bt_length  <= s1_bt_length;
        s2_tenant     <= s1_tenant;
        s2_tag        <= s1_tag;
        s2_bound      <= s1_bound;
        s2_removed    <= s1_removed || stopped(s1_cluster, job_stop);
        s2_kept       <= s1_kept || s1_catch;
        s2_kept_err   <= s1_catch ? ret_err : s1_kept_err;
        s2_kept_entry <= s1_catch ? s1_ret_entry : s1_kept_entry;
        s2_replayed   <= 1'b0;
        s2_held       <= s1_wait;
      end

      // Responses in order: the second register refills the first
      if (rsp_take) begin
        r_valid <= second_valid;
        if (second_valid) begin
          second_valid   <= 1'b0;
          r_replayed     <= second_replayed;
          port.rsp_ppn   <= second_ppn;
          port.rsp_fault <= second_fault;
          port.rsp_cause <= second_cause;
          port.rsp_entry <= second_entry;
          port.rsp_epoch <= second_epoch;
          port.rsp_tag   <= second_tag;
        end
      end

      if (s2_advance && (!r_valid || rsp_take)) begin
        r_valid        <= 1'b1;
        r_replayed     <= s2_replayed;
        port.rsp_ppn   <= s2_fields.ppn;
        port.rsp_fault <= s2_fault;
        port.rsp_cause <= s2_drop ? FC_NONE : s2_cause;
        port.rsp_entry <= (s2_bound || s2_fill_err) ? '0 : s2_entry;
        port.rsp_epoch <= s2_epoch;
        port.rsp_tag   <= s2_tag;
      end else if (s2_advance) begin
        second_valid    <= 1'b1;
        second_replayed <= s2_replayed;
        second_ppn      <= s2_fields.ppn;
        second_fault    <= s2_fault;
        second_cause    <= s2_drop ? FC_NONE : s2_cause;
        second_entry    <= (s2_bound || s2_fill_err) ? '0 : s2_entry;
        second_epoch    <= s2_epoch;
        second_tag      <= s2_tag;
      end
    end
  end

  assign port.rsp_valid = r_valid;

  // ==========================================================================
  // Reports, occupancy and lookup events
  // ==========================================================================

  assign report_valid   = (JOB_PORT != 0) && s2_advance && !s2_drop && (s2_cause != FC_NONE);
  assign report_cluster = s2_cluster;
  assign report_cause   = s2_cause;
  assign report_addr    = s2_entry_addr;
  assign report_lpage   = s2_lpage;
  assign report_entry   = (s2_bound || s2_fill_err) ? '0 : s2_entry;
  assign report_kept    = s2_kept || s2_wait;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_busy
    assign busy[c] = (JOB_PORT != 0)
                  && ((s1_valid && (s1_cluster == CLUSTER_W'(c)))
                   || (s2_valid && (s2_cluster == CLUSTER_W'(c))));
  end

  assign served         = s2_advance && !s2_drop && !s2_bound && s2_hit;
  assign hit_slot       = (served && !s2_kept) ? s2_hit_slot : '0;
  assign served_by_fill = served && s2_from_fill;

endmodule
