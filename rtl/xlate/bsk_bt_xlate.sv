// ============================================================================
// bsk_bt_xlate.sv : block-table translation cache, checks and fills
// ============================================================================

module bsk_bt_xlate
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1
) (
    input logic      clk,
    input logic      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tenant check and the page-pool limit apply here.
    input settings_t settings,
    // verilator lint_on UNUSEDSIGNAL

    bsk_xlate_if.xlate xlate  [RD_PORTS],
    bsk_xlate_if.xlate append_xlate,
    bsk_rd_if.client   fill_rd,
    bsk_job_if.unit    job    [CLUSTERS],
    bsk_fault_if.src   fault,
    bsk_job_err_if.src job_err,

    output logic [CLUSTERS-1:0]       idle,
    output logic [         1:0][15:0] epoch_count,
    output logic                      epoch
);

  localparam int unsigned LINES = 4;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned LINE_ENTRIES = 16;
  localparam int unsigned LINE_ADDR_W = ADDR_W - 6;
  localparam int unsigned FILLS = 4;
  localparam int unsigned FILL_W = $clog2(FILLS);
  localparam int unsigned XTAG_W = 8;
  localparam int unsigned CIDX_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;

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
  // Append lookups
  // ==========================================================================

  // The append unit's lookup port is not served yet
  assign append_xlate.req_ready = 1'b0;
  assign append_xlate.rsp_valid = 1'b0;
  assign append_xlate.rsp_ppn   = '0;
  assign append_xlate.rsp_fault = 1'b0;
  assign append_xlate.rsp_cause = fault_cause_e'('0);
  assign append_xlate.rsp_entry = '0;
  assign append_xlate.rsp_epoch = 1'b0;
  assign append_xlate.rsp_tag   = '0;

  // ==========================================================================
  // Invalidate hook
  // ==========================================================================

  // The invalidate command has no register yet. These requests flip the epoch
  // and drop cached lines once the command processor drives them.
  logic                   inv_start;
  logic                   inv_all;
  logic [LINE_ADDR_W-1:0] inv_first_line;
  logic [LINE_ADDR_W-1:0] inv_last_line;

  assign inv_start      = 1'b0;
  assign inv_all        = 1'b0;
  assign inv_first_line = '0;
  assign inv_last_line  = '0;

  // ==========================================================================
  // Cache lines of 16 entries, filled by one 64-byte read
  // ==========================================================================

  logic [       LINES-1:0]                         line_valid;
  logic [       LINES-1:0][ LINE_ADDR_W-1:0]       line_addr;
  logic [       LINES-1:0][LINE_ENTRIES-1:0][31:0] line_data;
  logic [      LINE_W-1:0]                         line_victim;

  // Fills in flight, answered in order
  logic [       FILLS-1:0]                         fill_valid;
  logic [       FILLS-1:0][ LINE_ADDR_W-1:0]       fill_line;
  logic [       FILLS-1:0]                         fill_epoch;
  logic [      FILL_W-1:0]                         fill_wr_ptr;
  logic [      FILL_W-1:0]                         fill_rd_ptr;
  logic [        FILL_W:0]                         fill_count;

  logic                                            ret_valid;
  logic [ LINE_ADDR_W-1:0]                         ret_line;
  logic                                            ret_current;
  logic                                            ret_err;
  logic [LINE_ENTRIES-1:0][            31:0]       ret_data;

  assign ret_valid   = fill_rd.rsp_valid;
  assign ret_line    = fill_line[fill_rd_ptr];
  assign ret_current = (fill_epoch[fill_rd_ptr] == epoch);
  assign ret_err     = fill_rd.rsp_err;
  assign ret_data    = fill_rd.rsp_data;

  function automatic logic line_cached(input logic [LINE_ADDR_W-1:0] addr,
                                       input logic [LINES-1:0] valid,
                                       input logic [LINES-1:0][LINE_ADDR_W-1:0] tags);
    logic found;
    found = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      if (valid[l] && (tags[l] == addr)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic line_filling(
      input logic [LINE_ADDR_W-1:0] addr, input logic current_epoch, input logic [FILLS-1:0] valid,
      input logic [FILLS-1:0][LINE_ADDR_W-1:0] tags, input logic [FILLS-1:0] epochs);
    logic found;
    found = 1'b0;
    for (int f = 0; f < FILLS; f++) begin
      if (valid[f] && (tags[f] == addr) && (epochs[f] == current_epoch)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // ==========================================================================
  // Lookup pipelines, one per port
  // ==========================================================================

  logic         [RD_PORTS-1:0]                  demand_want;
  logic         [RD_PORTS-1:0][LINE_ADDR_W-1:0] demand_line;
  logic         [RD_PORTS-1:0]                  prefetch_want;
  logic         [RD_PORTS-1:0][LINE_ADDR_W-1:0] prefetch_line;
  logic         [RD_PORTS-1:0]                  count_enter;
  logic         [RD_PORTS-1:0]                  count_move;
  logic         [RD_PORTS-1:0]                  release_valid;
  logic         [RD_PORTS-1:0]                  release_epoch;
  logic         [RD_PORTS-1:0]                  report_valid;
  logic         [RD_PORTS-1:0][  CLUSTER_W-1:0] report_cluster;
  fault_cause_e [RD_PORTS-1:0]                  report_cause;
  logic         [RD_PORTS-1:0][     ADDR_W-1:0] report_addr;
  logic         [RD_PORTS-1:0][    LPAGE_W-1:0] report_lpage;
  logic         [RD_PORTS-1:0][           31:0] report_entry;
  logic         [RD_PORTS-1:0][   CLUSTERS-1:0] port_busy;

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port

    // Accept stage: entry address and page bound
    logic                           s1_valid;
    logic         [  CLUSTER_W-1:0] s1_cluster;
    logic         [     ADDR_W-1:0] s1_entry_addr;
    logic         [     ADDR_W-1:0] s1_bt_base;
    logic         [    LPAGE_W-1:0] s1_lpage;
    logic         [           31:0] s1_bt_length;
    logic         [            7:0] s1_tenant;
    logic         [     XTAG_W-1:0] s1_tag;
    logic                           s1_bound;

    // Cache stage: hit, or wait for the fill of the line
    logic                           s2_valid;

    logic                           s2_epoch;
    logic         [  CLUSTER_W-1:0] s2_cluster;
    logic         [     ADDR_W-1:0] s2_entry_addr;
    logic         [     ADDR_W-1:0] s2_bt_base;
    logic         [    LPAGE_W-1:0] s2_lpage;
    logic         [           31:0] s2_bt_length;
    logic         [            7:0] s2_tenant;
    logic         [     XTAG_W-1:0] s2_tag;
    logic                           s2_bound;
    logic         [LINE_ADDR_W-1:0] s2_line;
    logic                           s2_hit;
    logic         [           31:0] s2_entry;
    logic                           s2_fill_err;
    logic                           s2_removed;
    logic                           s2_resolve;
    logic                           s2_advance;
    logic                           s1_advance;
    fault_cause_e                   s2_cause;
    logic                           s2_fault;
    bt_entry_t                      s2_fields;
    logic                           rsp_free;
    logic                           rsp_accept;
    logic                           req_take;

    // Response register
    logic                           r_valid;

    assign rsp_accept = xlate[p].rsp_ready;
    assign req_take   = xlate[p].req_valid && xlate[p].req_ready;
    assign rsp_free   = !r_valid || rsp_accept;
    assign s2_line    = s2_entry_addr[ADDR_W-1:6];
    assign s2_removed = s2_valid && job_stop[cluster_index(s2_cluster)];

    // Cached line, or the fill returning in this cycle
    always_comb begin
      s2_hit      = 1'b0;
      s2_entry    = '0;
      s2_fill_err = 1'b0;
      for (int l = 0; l < LINES; l++) begin
        if (line_valid[l] && (line_addr[l] == s2_line)) begin
          s2_hit   = 1'b1;
          s2_entry = line_data[l][s2_entry_addr[5:2]];
        end
      end
      if (ret_valid && ret_current && (ret_line == s2_line) && (s2_epoch == epoch)) begin
        if (ret_err) begin
          s2_fill_err = 1'b1;
        end else begin
          s2_hit   = 1'b1;
          s2_entry = ret_data[s2_entry_addr[5:2]];
        end
      end
    end

    assign s2_fields = bt_entry_t'(s2_entry);

    always_comb begin
      s2_cause = FC_NONE;
      if (s2_bound) begin
        s2_cause = FC_PAGE_BOUND;
      end else if (s2_fill_err) begin
        s2_cause = FC_FILL_READ;
      end else if (!s2_fields.valid) begin
        s2_cause = FC_ENTRY_INVALID;
      end else if (settings.tenant_check && (s2_fields.tenant != s2_tenant)) begin
        s2_cause = FC_TENANT;
      end else if ((PPN_W + 1)'(s2_fields.ppn) >= settings.pool_limit) begin
        s2_cause = FC_POOL_BOUND;
      end
      s2_fault = s2_removed || (s2_cause != FC_NONE);
    end

    assign s2_resolve = s2_valid && (s2_epoch == epoch)
                     && (s2_bound || s2_hit || s2_fill_err || s2_removed);
    assign s2_advance = s2_resolve && rsp_free;
    assign s1_advance = s1_valid && (!s2_valid || s2_advance);

    assign xlate[p].req_ready = rst_n && (!s1_valid || s1_advance);

    // A lookup counts in the epoch of its cache read. One left from an older
    // epoch moves its count to the current one and reads again.
    assign count_enter[p] = s1_advance;
    assign count_move[p] = s2_valid && (s2_epoch != epoch);

    // Fill for a miss, and prefetch of the next tile's entries
    assign demand_want[p] = s2_valid && (s2_epoch == epoch) && !s2_bound
                         && !s2_hit && !s2_fill_err && !s2_removed
                         && !line_filling(
        s2_line, epoch, fill_valid, fill_line, fill_epoch
    );
    assign demand_line[p] = s2_line;

    always_comb begin
      logic [LPAGE_W:0] next_page;
      next_page = (LPAGE_W + 1)'({s2_lpage[LPAGE_W-1:2], 2'b11}) + (LPAGE_W + 1)'(1);
      prefetch_line[p] = LINE_ADDR_W'((s2_bt_base + (ADDR_W'(next_page) << 2)) >> 6);
      prefetch_want[p]  = s2_advance && !s2_fault && (32'(next_page) < s2_bt_length)
                       && (prefetch_line[p] != s2_line)
                       && !line_cached(prefetch_line[p], line_valid, line_addr) &&
          !line_filling(prefetch_line[p], epoch, fill_valid, fill_line, fill_epoch);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        s1_valid           <= 1'b0;
        s1_cluster         <= '0;
        s1_entry_addr      <= '0;
        s1_bt_base         <= '0;
        s1_lpage           <= '0;
        s1_bt_length       <= '0;
        s1_tenant          <= '0;
        s1_tag             <= '0;
        s1_bound           <= 1'b0;
        s2_valid           <= 1'b0;

        s2_epoch           <= 1'b0;
        s2_cluster         <= '0;
        s2_entry_addr      <= '0;
        s2_bt_base         <= '0;
        s2_lpage           <= '0;
        s2_bt_length       <= '0;
        s2_tenant          <= '0;
        s2_tag             <= '0;
        s2_bound           <= 1'b0;
        r_valid            <= 1'b0;
        xlate[p].rsp_ppn   <= '0;
        xlate[p].rsp_fault <= 1'b0;
        xlate[p].rsp_cause <= FC_NONE;
        xlate[p].rsp_entry <= '0;
        xlate[p].rsp_epoch <= 1'b0;
        xlate[p].rsp_tag   <= '0;
      end else begin
        if (req_take) begin
          s1_valid      <= 1'b1;
          s1_cluster    <= xlate[p].req_cluster;
          s1_entry_addr <= xlate[p].req_bt_base + (ADDR_W'(xlate[p].req_lpage) << 2);
          s1_bt_base    <= xlate[p].req_bt_base;
          s1_lpage      <= xlate[p].req_lpage;
          s1_bt_length  <= xlate[p].req_bt_length;
          s1_tenant     <= xlate[p].req_tenant;
          s1_tag        <= xlate[p].req_tag;
          s1_bound      <= (32'(xlate[p].req_lpage) >= xlate[p].req_bt_length);
        end else if (s1_advance) begin
          s1_valid <= 1'b0;
        end

        if (count_move[p]) begin
          s2_epoch <= epoch;
        end
        if (s2_advance) begin
          s2_valid <= 1'b0;
        end
        if (s1_advance) begin
          s2_valid      <= 1'b1;
          s2_epoch      <= epoch;
          s2_cluster    <= s1_cluster;
          s2_entry_addr <= s1_entry_addr;
          s2_bt_base    <= s1_bt_base;
          s2_lpage      <= s1_lpage;
          s2_bt_length  <= s1_bt_length;
          s2_tenant     <= s1_tenant;
          s2_tag        <= s1_tag;
          s2_bound      <= s1_bound;
        end

        if (r_valid && rsp_accept) begin
          r_valid <= 1'b0;
        end
        if (s2_advance) begin
          r_valid            <= 1'b1;
          xlate[p].rsp_ppn   <= s2_fields.ppn;
          xlate[p].rsp_fault <= s2_fault;
          xlate[p].rsp_cause <= s2_removed ? FC_NONE : s2_cause;
          xlate[p].rsp_entry <= s2_bound ? '0 : s2_entry;
          xlate[p].rsp_epoch <= s2_epoch;
          xlate[p].rsp_tag   <= s2_tag;
        end
      end
    end

    assign xlate[p].rsp_valid = r_valid;

    // Fault report for the job, once per job
    assign report_valid[p]   = s2_advance && !s2_removed && (s2_cause != FC_NONE);
    assign report_cluster[p] = s2_cluster;
    assign report_cause[p]   = s2_cause;
    assign report_addr[p]    = s2_entry_addr;
    assign report_lpage[p]   = s2_lpage;
    assign report_entry[p]   = (s2_bound || s2_fill_err) ? '0 : s2_entry;

    assign release_valid[p] = xlate[p].release_valid;
    assign release_epoch[p] = xlate[p].release_epoch;

    for (genvar c = 0; c < CLUSTERS; c++) begin : g_busy
      assign port_busy[p][c] = (s1_valid && (s1_cluster == CLUSTER_W'(c)))
                            || (s2_valid && (s2_cluster == CLUSTER_W'(c)));
    end
  end

  // ==========================================================================
  // Fill requests: misses first, then one pending prefetch
  // ==========================================================================

  logic                   prefetch_pending;
  logic [LINE_ADDR_W-1:0] prefetch_pending_line;
  logic                   fill_req_valid;
  logic [LINE_ADDR_W-1:0] fill_req_line;
  logic                   fill_issue;
  logic                   fill_sent;
  logic                   fill_space;
  logic                   demand_any;
  logic [LINE_ADDR_W-1:0] demand_pick;

  always_comb begin
    demand_any  = 1'b0;
    demand_pick = '0;
    for (int p = RD_PORTS - 1; p >= 0; p--) begin
      if (demand_want[p]) begin
        demand_any  = 1'b1;
        demand_pick = demand_line[p];
      end
    end
  end

  assign fill_space = (fill_count < (FILL_W + 1)'(FILLS));
  assign fill_sent  = fill_rd.req_valid && fill_rd.req_ready;

  // The request register holds one line until the port takes it
  always_comb begin
    fill_issue = 1'b0;
    if (!fill_req_valid && fill_space) begin
      if (demand_any) begin
        fill_issue = 1'b1;
      end else if (prefetch_pending && !line_cached(
              prefetch_pending_line, line_valid, line_addr
          ) && !line_filling(
              prefetch_pending_line, epoch, fill_valid, fill_line, fill_epoch
          )) begin
        fill_issue = 1'b1;
      end
    end
  end

  assign fill_rd.req_valid = fill_req_valid;
  assign fill_rd.req_addr  = {fill_req_line, 6'd0};
  assign fill_rd.req_beats = 9'd1;
  assign fill_rd.req_tag   = 16'(fill_wr_ptr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_req_valid        <= 1'b0;
      fill_req_line         <= '0;
      prefetch_pending      <= 1'b0;
      prefetch_pending_line <= '0;
    end else begin
      if (fill_sent) begin
        fill_req_valid <= 1'b0;
      end
      if (fill_issue) begin
        fill_req_valid <= 1'b1;
        fill_req_line  <= demand_any ? demand_pick : prefetch_pending_line;
        if (!demand_any) begin
          prefetch_pending <= 1'b0;
        end
      end
      for (int p = 0; p < RD_PORTS; p++) begin
        if (prefetch_want[p] && !(fill_issue && !demand_any)) begin
          prefetch_pending      <= 1'b1;
          prefetch_pending_line <= prefetch_line[p];
        end
      end
    end
  end

  // Fill table: entered when the port takes the request

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid  <= '0;
      fill_line   <= '0;
      fill_epoch  <= '0;
      fill_wr_ptr <= '0;
      fill_rd_ptr <= '0;
      fill_count  <= '0;
    end else begin
      if (fill_sent) begin
        fill_valid[fill_wr_ptr] <= 1'b1;
        fill_line[fill_wr_ptr]  <= fill_req_line;
        fill_epoch[fill_wr_ptr] <= epoch;
        fill_wr_ptr             <= fill_wr_ptr + 1'b1;
      end
      if (ret_valid) begin
        fill_valid[fill_rd_ptr] <= 1'b0;
        fill_rd_ptr             <= fill_rd_ptr + 1'b1;
      end
      fill_count <= fill_count + (FILL_W + 1)'(fill_issue) - (FILL_W + 1)'(ret_valid);
    end
  end

  // ==========================================================================
  // Line install and invalidate
  // ==========================================================================

  logic              install;
  logic [LINE_W-1:0] install_line;

  always_comb begin
    install      = ret_valid && ret_current && !ret_err;
    install_line = line_victim;
    for (int l = 0; l < LINES; l++) begin
      if (line_valid[l] && (line_addr[l] == ret_line)) begin
        install_line = LINE_W'(l);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid  <= '0;
      line_addr   <= '0;
      line_victim <= '0;
      epoch       <= 1'b0;
    end else begin
      if (install) begin
        line_valid[install_line] <= 1'b1;
        line_addr[install_line]  <= ret_line;
        if (install_line == line_victim) begin
          line_victim <= line_victim + LINE_W'(1);
        end
      end
      if (inv_start) begin
        epoch <= !epoch;
        for (int l = 0; l < LINES; l++) begin
          if (inv_all || ((line_addr[l] - inv_first_line) <= (inv_last_line - inv_first_line))) begin
            line_valid[l] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install) begin
      line_data[install_line] <= ret_data;
    end
  end

  // ==========================================================================
  // Epoch counts of translated accesses and fills
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_count <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        logic [15:0] count;
        count = epoch_count[e];
        for (int p = 0; p < RD_PORTS; p++) begin
          if (count_enter[p] && (epoch == e[0])) begin
            count = count + 16'd1;
          end
          if (count_move[p]) begin
            if (epoch == e[0]) begin
              count = count + 16'd1;
            end else begin
              count = count - 16'd1;
            end
          end
          if (release_valid[p] && (release_epoch[p] == e[0])) begin
            count = count - 16'd1;
          end
        end
        if (fill_sent && (epoch == e[0])) begin
          count = count + 16'd1;
        end
        if (ret_valid && (fill_epoch[fill_rd_ptr] == e[0])) begin
          count = count - 16'd1;
        end
        epoch_count[e] <= count;
      end
    end
  end

  // ==========================================================================
  // Fault records and job errors
  // ==========================================================================

  logic       [CLUSTERS-1:0] quiet;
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
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int p = 0; p < RD_PORTS; p++) begin
          if (report_valid[p] && (report_cluster[p] == CLUSTER_W'(c)) && !quiet[c]) begin
            quiet[c]                <= 1'b1;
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
          quiet[c] <= 1'b0;
        end
        if (job_stop[c]) begin
          quiet[c]         <= 1'b1;
          err_pending[c]   <= 1'b0;
          fault_pending[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Idle per cluster
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < CLUSTERS; c++) begin
      idle[c] = 1'b1;
      for (int p = 0; p < RD_PORTS; p++) begin
        if (port_busy[p][c]) begin
          idle[c] = 1'b0;
        end
      end
    end
  end

endmodule
