// ============================================================================
// bsk_job_err_merge.sv : first job error per cluster, one a cycle
// ============================================================================

module bsk_job_err_merge
  import bsk_pkg::*;
#(
  parameter int unsigned SOURCES  = 2,
  parameter int unsigned CLUSTERS = 1
) (
  input logic          clk,
  input logic          rst_n,
  bsk_job_err_if.sink  in  [SOURCES],
  bsk_job_err_if.src   out
);

  logic    [CLUSTERS-1:0] pending;
  status_e                pending_status [CLUSTERS];
  logic    [CLUSTERS-1:0] issue;

  logic    [SOURCES-1:0]                source_valid;
  logic    [SOURCES-1:0][CLUSTER_W-1:0] source_cluster;
  status_e                              source_status [SOURCES];

  for (genvar s = 0; s < SOURCES; s++) begin : g_unpack
    assign source_valid[s]   = in[s].valid;
    assign source_cluster[s] = in[s].cluster;
    assign source_status[s]  = in[s].status;
  end

  // Lowest pending cluster goes first; a cluster reports at most once per job
  // because the command processor stops it on the first report.
  always_comb begin
    issue = '0;
    for (int c = CLUSTERS - 1; c >= 0; c--) begin
      if (pending[c]) begin
        issue    = '0;
        issue[c] = 1'b1;
      end
    end
  end

  always_comb begin
    out.valid   = 1'b0;
    out.cluster = '0;
    out.status  = ST_OK;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (issue[c]) begin
        out.valid   = 1'b1;
        out.cluster = CLUSTER_W'(c);
        out.status  = pending_status[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      for (int c = 0; c < CLUSTERS; c++) begin
        pending_status[c] <= ST_OK;
      end
    end else begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (issue[c]) begin
          pending[c] <= 1'b0;
        end
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int s = SOURCES - 1; s >= 0; s--) begin
          if (source_valid[s] && (int'(source_cluster[s]) == c) && !pending[c]) begin
            pending[c]        <= 1'b1;
            pending_status[c] <= source_status[s];
          end
        end
      end
    end
  end

endmodule
