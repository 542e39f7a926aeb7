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
    input settings_t settings,

    bsk_xlate_if.xlate xlate  [RD_PORTS],
    bsk_xlate_if.xlate append_xlate,
    bsk_rd_if.client   fill_rd,
    bsk_job_if.unit    job    [CLUSTERS],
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

  localparam int unsigned LINES = 4;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned LINE_ENTRIES = 16;
  localparam int unsigned LINE_ADDR_W = ADDR_W - 6;
  localparam int unsigned FILLS = 4;
  localparam int unsigned FILL_W = $clog2(FILLS);
  localparam int unsigned CIDX_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;

  // Lookup ports: the scheduler's read ports, then the append unit
  localparam int unsigned PORTS = RD_PORTS + 1;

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
  logic                   inv_drop_all;
  logic                   inv_drop_none;
  logic [LINE_ADDR_W-1:0] inv_drop_first;
  logic [  LINE_ADDR_W:0] inv_drop_last;

  bsk_xlate_inv #(
      .LINE_ADDR_W(LINE_ADDR_W)
  ) u_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (inv_start),
      .cmd_all    (inv_all),
      .cmd_base   (inv_base),
      .cmd_count  (inv_count),
      .epoch_count(epoch_count),
      .epoch      (epoch),
      .flip       (inv_flip),
      .drop_all   (inv_drop_all),
      .drop_none  (inv_drop_none),
      .drop_first (inv_drop_first),
      .drop_last  (inv_drop_last),
      .busy       (inv_busy),
      .done       (inv_done)
  );

  // ==========================================================================
  // Cache lines of 16 entries, filled by one 64-byte read
  // ==========================================================================

  // Only entries whose valid bit is set are marked usable, so an invalid
  // entry is read from the table again at every lookup.
  logic [LINES-1:0]                                line_valid;
  logic [LINES-1:0][ LINE_ADDR_W-1:0]              line_addr;
  logic [LINES-1:0][LINE_ENTRIES-1:0]              line_entry_ok;
  logic [LINES-1:0][LINE_ENTRIES-1:0][       31:0] line_data;
  logic [LINE_W-1:0]                               line_victim;

  // Fills in flight, answered in order. A stale fill is counted until it
  // returns but serves and installs nothing.
  logic [ FILLS-1:0]                   fill_valid;
  logic [ FILLS-1:0][LINE_ADDR_W-1:0]  fill_line;
  logic [ FILLS-1:0]                   fill_epoch;
  logic [ FILLS-1:0]                   fill_stale;
  logic [ FILLS-1:0]                   fill_open;
  logic [FILL_W-1:0]                   fill_wr_ptr;
  logic [FILL_W-1:0]                   fill_rd_ptr;
  logic [  FILL_W:0]                   fill_count;

  logic                                ret_valid;
  logic [LINE_ADDR_W-1:0]              ret_line;
  logic                                ret_current;
  logic                                ret_err;
  logic [LINE_ENTRIES-1:0][31:0]       ret_data;
  bt_entry_t [LINE_ENTRIES-1:0]        ret_fields;

  // A fill returning in the flip cycle counts as old
  assign ret_valid   = fill_rd.rsp_valid;
  assign ret_line    = fill_line[fill_rd_ptr];
  assign ret_current = !fill_stale[fill_rd_ptr] && !inv_flip;
  assign ret_err     = fill_rd.rsp_err;
  assign ret_data    = fill_rd.rsp_data;
  assign ret_fields  = ret_data;
  assign fill_open   = fill_valid & ~fill_stale;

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
  logic         [PORTS-1:0]                  prefetch_want;
  logic         [PORTS-1:0][LINE_ADDR_W-1:0] prefetch_line;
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
  logic         [PORTS-1:0][   CLUSTERS-1:0] port_busy;
  logic         [PORTS-1:0]                  served;
  logic         [PORTS-1:0]                  served_by_fill;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    if (p < RD_PORTS) begin : g_sched
      bsk_xlate_lookup #(
          .CLUSTERS    (CLUSTERS),
          .JOB_PORT    (1),
          .LINES       (LINES),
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
          .line_valid    (line_valid),
          .line_addr     (line_addr),
          .line_entry_ok (line_entry_ok),
          .line_data     (line_data),
          .fill_open     (fill_open),
          .fill_line     (fill_line),
          .ret_valid     (ret_valid),
          .ret_current   (ret_current),
          .ret_line      (ret_line),
          .ret_err       (ret_err),
          .ret_data      (ret_data),
          .demand_want   (demand_want[p]),
          .demand_line   (demand_line[p]),
          .prefetch_want (prefetch_want[p]),
          .prefetch_line (prefetch_line[p]),
          .count_enter   (count_enter[p]),
          .count_move    (count_move[p]),
          .report_valid  (report_valid[p]),
          .report_cluster(report_cluster[p]),
          .report_cause  (report_cause[p]),
          .report_addr   (report_addr[p]),
          .report_lpage  (report_lpage[p]),
          .report_entry  (report_entry[p]),
          .busy          (port_busy[p]),
          .served        (served[p]),
          .served_by_fill(served_by_fill[p])
      );

      assign release_valid[p] = xlate[p].release_valid;
      assign release_epoch[p] = xlate[p].release_epoch;
    end else begin : g_append
      bsk_xlate_lookup #(
          .CLUSTERS    (CLUSTERS),
          .JOB_PORT    (0),
          .LINES       (LINES),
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
          .line_valid    (line_valid),
          .line_addr     (line_addr),
          .line_entry_ok (line_entry_ok),
          .line_data     (line_data),
          .fill_open     (fill_open),
          .fill_line     (fill_line),
          .ret_valid     (ret_valid),
          .ret_current   (ret_current),
          .ret_line      (ret_line),
          .ret_err       (ret_err),
          .ret_data      (ret_data),
          .demand_want   (demand_want[p]),
          .demand_line   (demand_line[p]),
          .prefetch_want (prefetch_want[p]),
          .prefetch_line (prefetch_line[p]),
          .count_enter   (count_enter[p]),
          .count_move    (count_move[p]),
          .report_valid  (report_valid[p]),
          .report_cluster(report_cluster[p]),
          .report_cause  (report_cause[p]),
          .report_addr   (report_addr[p]),
          .report_lpage  (report_lpage[p]),
          .report_entry  (report_entry[p]),
          .busy          (port_busy[p]),
          .served        (served[p]),
          .served_by_fill(served_by_fill[p])
      );

      assign release_valid[p] = append_xlate.release_valid;
      assign release_epoch[p] = append_xlate.release_epoch;
    end
  end

  // ==========================================================================
  // Fill requests: misses first, then one pending read-ahead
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
    for (int p = PORTS - 1; p >= 0; p--) begin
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
      end else if (prefetch_pending
                   && !line_cached(prefetch_pending_line, line_valid, line_addr)
                   && !line_filling(prefetch_pending_line, fill_open, fill_line)) begin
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
      for (int p = 0; p < PORTS; p++) begin
        if (prefetch_want[p] && !(fill_issue && !demand_any)) begin
          prefetch_pending      <= 1'b1;
          prefetch_pending_line <= prefetch_line[p];
        end
      end
    end
  end

  // Fill table: entered when the port takes the request. A fill sent in the
  // flip cycle belongs to the old epoch, so it enters stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid  <= '0;
      fill_line   <= '0;
      fill_epoch  <= '0;
      fill_stale  <= '0;
      fill_wr_ptr <= '0;
      fill_rd_ptr <= '0;
      fill_count  <= '0;
    end else begin
      if (inv_flip) begin
        fill_stale <= '1;
      end
      if (fill_sent) begin
        fill_valid[fill_wr_ptr] <= 1'b1;
        fill_line[fill_wr_ptr]  <= fill_req_line;
        fill_epoch[fill_wr_ptr] <= epoch;
        fill_stale[fill_wr_ptr] <= inv_flip;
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
  logic [LINES-1:0]  line_dropped;

  always_comb begin
    install      = ret_valid && ret_current && !ret_err;
    install_line = line_victim;
    for (int l = 0; l < LINES; l++) begin
      if (line_valid[l] && (line_addr[l] == ret_line)) begin
        install_line = LINE_W'(l);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      line_dropped[l] = inv_flip && (inv_drop_all || (!inv_drop_none
                      && (line_addr[l] >= inv_drop_first)
                      && ((LINE_ADDR_W + 1)'(line_addr[l]) <= inv_drop_last)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid    <= '0;
      line_addr     <= '0;
      line_entry_ok <= '0;
      line_victim   <= '0;
      epoch         <= 1'b0;
    end else begin
      if (install) begin
        line_valid[install_line] <= 1'b1;
        line_addr[install_line]  <= ret_line;
        for (int e = 0; e < LINE_ENTRIES; e++) begin
          line_entry_ok[install_line][e] <= ret_fields[e].valid;
        end
        if (install_line == line_victim) begin
          line_victim <= line_victim + LINE_W'(1);
        end
      end
      if (inv_flip) begin
        epoch      <= !epoch;
        line_valid <= line_valid & ~line_dropped;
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
        for (int p = 0; p < PORTS; p++) begin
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
  // Lookup events for the performance counters
  // ==========================================================================

  // Several ports can answer in one cycle. The events are owed and given out
  // one a cycle, so a counter of the pulses misses none. The owed count
  // saturates at 255, which a burst of hits on every port reaches only after
  // hundreds of cycles without a miss.
  localparam int unsigned OWED_W = 8;
  localparam int unsigned SUM_W = OWED_W + 2;

  function automatic logic [OWED_W-1:0] owed_next(input logic [OWED_W-1:0] owed,
                                                  input logic [OWED_W-1:0] events,
                                                  input logic given);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(owed) + SUM_W'(events) - SUM_W'(given);
    return (sum > SUM_W'({OWED_W{1'b1}})) ? {OWED_W{1'b1}} : OWED_W'(sum);
  endfunction

  logic [OWED_W-1:0] lookup_owed;
  logic [OWED_W-1:0] miss_owed;
  logic [OWED_W-1:0] lookup_events;
  logic [OWED_W-1:0] miss_events;

  always_comb begin
    lookup_events = '0;
    miss_events   = '0;
    for (int p = 0; p < PORTS; p++) begin
      lookup_events = lookup_events + OWED_W'(served[p]);
      miss_events   = miss_events + OWED_W'(served_by_fill[p]);
    end
  end

  assign perf_lookup = (lookup_owed != '0);
  assign perf_miss   = (miss_owed != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_owed <= '0;
      miss_owed   <= '0;
    end else begin
      lookup_owed <= owed_next(lookup_owed, lookup_events, perf_lookup);
      miss_owed   <= owed_next(miss_owed, miss_events, perf_miss);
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
