// ============================================================================
// bsk_fetch_status.sv : per-cluster drain, read errors and job counters
// ============================================================================

module bsk_fetch_status
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1,
    parameter int unsigned COUNT_W  = 10,
    parameter int unsigned CIDX_W   = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [CLUSTERS-1:0] job_start,
    input logic [CLUSTERS-1:0] job_stop,
    input job_t [CLUSTERS-1:0] job_ctx,

    // Requests and bursts taken and ended per port
    input logic [CLUSTERS-1:0][          1:0] request_take,
    input logic [RD_PORTS-1:0]                split_take,
    input logic [RD_PORTS-1:0][CLUSTER_W-1:0] split_take_cluster,
    input logic [RD_PORTS-1:0]                split_final,
    input logic [RD_PORTS-1:0]                xl_drop_valid,
    input logic [RD_PORTS-1:0][CLUSTER_W-1:0] xl_drop_cluster,
    input logic [RD_PORTS-1:0]                xl_fault_valid,
    input logic [RD_PORTS-1:0][CLUSTER_W-1:0] xl_fault_cluster,
    input logic [CLUSTERS-1:0]                burst_done,

    // Read errors of jobs as they arrive at each port
    input logic [RD_PORTS-1:0]                arrive_valid,
    input logic [RD_PORTS-1:0][CLUSTER_W-1:0] arrive_cluster,

    // Error beats and marked read errors leaving the reorder buffer, and
    // delivered beats
    input logic         [CLUSTERS-1:0]              error_beat,
    input logic         [CLUSTERS-1:0]              error_event,
    input fault_cause_e [CLUSTERS-1:0]              error_event_cause,
    input logic         [CLUSTERS-1:0][ ADDR_W-1:0] error_event_addr,
    input logic         [CLUSTERS-1:0][LPAGE_W-1:0] error_event_lpage,
    input logic         [CLUSTERS-1:0]              key_delivered,
    input logic         [CLUSTERS-1:0]              value_delivered,

    output logic [CLUSTERS-1:0] stopping,
    output logic [CLUSTERS-1:0] errored,
    output logic [CLUSTERS-1:0] key_drop,
    output logic [CLUSTERS-1:0] drained,
    output logic [CLUSTERS-1:0] fault_room,
    output logic [CLUSTERS-1:0] faults_sent,

    bsk_job_err_if.src job_err,
    bsk_fault_if.src   fault,

    output logic [CLUSTERS-1:0][31:0] key_beats,
    output logic [CLUSTERS-1:0][31:0] value_beats,

    // Beats of every cluster for the performance counters
    input  logic [CLUSTERS-1:0]                discard_valid,
    input  logic [CLUSTERS-1:0][          4:0] discard_count,
    input  logic [RD_PORTS-1:0]                job_beat_valid,
    input  logic [RD_PORTS-1:0][CLUSTER_W-1:0] job_beat_cluster,
    output logic [ CLUSTER_W:0]                perf_key_beat,
    output logic [ CLUSTER_W:0]                perf_value_beat,
    output logic [         6:0]                perf_discard_beats,
    output logic [CLUSTERS-1:0]                perf_read_beats,
    output logic [CLUSTERS-1:0]                perf_stopping
);

  // A one-cluster build indexes its single entry with a constant
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [CIDX_W-1:0] cluster_index(input logic [CLUSTER_W-1:0] cluster);
    return (CLUSTERS > 1) ? CIDX_W'(cluster) : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [CLUSTERS-1:0][COUNT_W-1:0] request_count;
  logic [CLUSTERS-1:0][COUNT_W-1:0] burst_count;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_drain
    assign drained[c] = (request_count[c] == '0) && (burst_count[c] == '0);
  end

  // ==========================================================================
  // Request and burst accounting per cluster
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_count <= '0;
      burst_count   <= '0;
    end else begin
      for (int c = 0; c < CLUSTERS; c++) begin
        logic [COUNT_W-1:0] requests;
        logic [COUNT_W-1:0] bursts;
        requests = request_count[c] + COUNT_W'(request_take[c]);
        bursts   = burst_count[c];
        for (int p = 0; p < RD_PORTS; p++) begin
          if (split_take[p] && (split_take_cluster[p] == CLUSTER_W'(c))) begin
            bursts = bursts + COUNT_W'(1);
            if (split_final[p]) begin
              requests = requests - COUNT_W'(1);
            end
          end
          if (xl_drop_valid[p] && (xl_drop_cluster[p] == CLUSTER_W'(c))) begin
            bursts = bursts - COUNT_W'(1);
          end
        end
        if (burst_done[c]) begin
          bursts = bursts - COUNT_W'(1);
        end
        request_count[c] <= requests;
        burst_count[c]   <= bursts;
      end
    end
  end

  // ==========================================================================
  // Stop drain and read errors
  // ==========================================================================

  // A read error stops the job when it arrives at the port, so the status is
  // decided by whichever of the error and a stop reaches the command
  // processor first. The error's fault record is built when its beat leaves
  // the reorder buffer, and a stop does not drop it.
  logic       [CLUSTERS-1:0] arrive_error;
  logic       [CLUSTERS-1:0] error_seen;
  logic       [CLUSTERS-1:0] err_pending;
  logic       [CLUSTERS-1:0] fault_pending;
  fault_rec_t [CLUSTERS-1:0] fault_record;
  logic                      fault_take;
  logic       [  CIDX_W-1:0] fault_pick;
  logic                      fault_any;
  logic       [  CIDX_W-1:0] err_pick;
  logic                      err_any;

  always_comb begin
    arrive_error = '0;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (arrive_valid[p]) begin
        arrive_error[cluster_index(arrive_cluster[p])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopping      <= '0;
      errored       <= '0;
      key_drop      <= '0;
      error_seen    <= '0;
      err_pending   <= '0;
      fault_pending <= '0;
      fault_record  <= '0;
    end else begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (stopping[c] && drained[c]) begin
          stopping[c] <= 1'b0;
        end
        if (job_start[c]) begin
          errored[c]    <= 1'b0;
          key_drop[c]   <= 1'b0;
          error_seen[c] <= 1'b0;
        end
        for (int p = 0; p < RD_PORTS; p++) begin
          if (xl_fault_valid[p] && (xl_fault_cluster[p] == CLUSTER_W'(c))) begin
            errored[c] <= 1'b1;
          end
        end
        // Key beats behind a read error in the release order are dropped
        // before the lanes see them, so a lookahead plane never arrives
        // without the plane below it. A key beat that already waits for the
        // lanes is never withdrawn.
        if (error_beat[c]) begin
          key_drop[c] <= 1'b1;
        end
        if (arrive_error[c] && !error_seen[c]) begin
          errored[c]     <= 1'b1;
          error_seen[c]  <= 1'b1;
          err_pending[c] <= 1'b1;
        end
        if (error_event[c]) begin
          fault_pending[c]        <= 1'b1;
          fault_record[c]         <= '0;
          fault_record[c].tag     <= job_ctx[c].desc.tag;
          fault_record[c].cause   <= error_event_cause[c];
          fault_record[c].qid     <= 4'(job_ctx[c].qid);
          fault_record[c].source  <= FS_FETCH;
          fault_record[c].cluster <= 8'(c);
          fault_record[c].address <= error_event_addr[c];
          fault_record[c].lpage   <= 32'(error_event_lpage[c]);
        end
        if (job_stop[c]) begin
          stopping[c]    <= 1'b1;
          errored[c]     <= 1'b0;
          err_pending[c] <= 1'b0;
        end
      end
      if (job_err.valid) begin
        err_pending[cluster_index(CLUSTER_W'(err_pick))] <= 1'b0;
      end
      if (fault_take) begin
        fault_pending[cluster_index(CLUSTER_W'(fault_pick))] <= 1'b0;
      end
    end
  end

  // One job error and one fault record at a time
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

  assign job_err.valid = err_any;
  assign job_err.cluster = CLUSTER_W'(err_pick);
  assign job_err.status = ST_READ_ERROR;

  assign fault_take = fault_any && (!fault.valid || fault.ready);

  // A cluster is idle only once its fault records have left
  for (genvar c = 0; c < CLUSTERS; c++) begin : g_fault_room
    assign fault_room[c]  = !fault_pending[c];
    assign faults_sent[c] = !fault_pending[c] && !(fault.valid && (fault.rec.cluster == 8'(c)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault.valid <= 1'b0;
      fault.rec   <= '0;
    end else begin
      if (fault.valid && fault.ready) begin
        fault.valid <= 1'b0;
      end
      if (fault_take) begin
        fault.valid <= 1'b1;
        fault.rec   <= fault_record[cluster_index(CLUSTER_W'(fault_pick))];
      end
    end
  end

  // ==========================================================================
  // Job counters and performance events
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_beats   <= '0;
      value_beats <= '0;
    end else begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (job_start[c]) begin
          key_beats[c]   <= '0;
          value_beats[c] <= '0;
        end else begin
          key_beats[c]   <= key_beats[c] + 32'(key_delivered[c]);
          value_beats[c] <= value_beats[c] + 32'(value_delivered[c]);
        end
      end
    end
  end

  // ==========================================================================
  // Performance events
  // ==========================================================================

  // Several clusters can deliver in one cycle in the large build. The beat
  // events leave from a register, so no path runs from a port of the unit to
  // them. The read beats and stopping flags stay unregistered, because the
  // drain counter counts from the read beat and allows no further lag.
  logic [ CLUSTER_W:0] key_beat_sum;
  logic [ CLUSTER_W:0] value_beat_sum;
  logic [         6:0] discard_sum;
  logic [CLUSTERS-1:0] read_beat_any;

  always_comb begin
    key_beat_sum   = '0;
    value_beat_sum = '0;
    discard_sum    = '0;
    read_beat_any  = '0;
    for (int c = 0; c < CLUSTERS; c++) begin
      key_beat_sum   = key_beat_sum + (CLUSTER_W + 1)'(key_delivered[c]);
      value_beat_sum = value_beat_sum + (CLUSTER_W + 1)'(value_delivered[c]);
      discard_sum    = discard_sum + (discard_valid[c] ? 7'(discard_count[c]) : 7'd0);
    end
    for (int p = 0; p < RD_PORTS; p++) begin
      if (job_beat_valid[p]) begin
        read_beat_any[cluster_index(job_beat_cluster[p])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_key_beat      <= '0;
      perf_value_beat    <= '0;
      perf_discard_beats <= '0;
    end else begin
      perf_key_beat      <= key_beat_sum;
      perf_value_beat    <= value_beat_sum;
      perf_discard_beats <= discard_sum;
    end
  end

  assign perf_read_beats = read_beat_any;
  assign perf_stopping   = stopping | job_stop;

endmodule
