// ============================================================================
// bsk_wb_resp.sv : write IDs, responses, fault records, job completion
// ============================================================================

module bsk_wb_resp
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS      = 1,
    parameter int unsigned WRITE_IDS     = WR_IDS,
    parameter int unsigned CLUSTER_IDX_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Burst grants
    input  logic                     grant,
    input  logic                     grant_output,
    input  logic                     grant_job_last,
    input  logic [CLUSTER_IDX_W-1:0] grant_cluster,
    input  logic                     grant_fault_record,
    input  logic [      QUEUE_W-1:0] grant_queue,
    input  logic [       ADDR_W-1:0] grant_address,
    input  logic [             31:0] grant_tag,
    input  logic [              7:0] grant_record_cluster,
    output logic [      WR_ID_W-1:0] free_id,
    output logic                     id_available,

    // Job entry
    input logic                     take_new,
    input logic [CLUSTER_IDX_W-1:0] take_cluster,

    // Write responses
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    input  logic [WR_ID_W-1:0] m_axi_bid,
    input  logic [        1:0] m_axi_bresp,

    // Record write responses
    output logic               rsp_valid,
    output logic               rsp_fault,
    output logic [QUEUE_W-1:0] rsp_queue,
    output logic               rsp_err,

    // RECORD_WRITE fault records
    bsk_fault_if.src fault,

    // Output rows written
    output logic                 done_valid,
    input  logic                 done_ready,
    output logic [CLUSTER_W-1:0] done_cluster,
    output logic                 done_write_error,

    output logic [CLUSTERS-1:0] idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned CLUSTER_SLOTS = 1 << CLUSTER_IDX_W;
  localparam int unsigned OUT_COUNT_W = $clog2(WR_IDS + 1);
  localparam int unsigned FAULT_PTR_W = WR_ID_W;

  // Per ID: what routes the response, and what a fault record needs
  typedef struct packed {
    logic                     record;
    logic                     fault_record;
    logic [CLUSTER_IDX_W-1:0] cluster;
    logic [QUEUE_W-1:0]       qid;
  } id_route_t;

  typedef struct packed {
    logic [ADDR_W-1:0] address;
    logic [31:0]       tag;
    logic [7:0]        record_cluster;
  } id_detail_t;

  // ==========================================================================
  // Response register
  // ==========================================================================

  // Every response is taken at once and looked up a cycle later, so that
  // the response ID reaches only these flops.
  logic               b_valid;
  logic [WR_ID_W-1:0] b_id;
  logic               b_error;

  assign m_axi_bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= m_axi_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid) begin
      b_id    <= m_axi_bid;
      b_error <= (m_axi_bresp == AXI_SLVERR) || (m_axi_bresp == AXI_DECERR);
    end
  end

  // ==========================================================================
  // Write ID table
  // ==========================================================================

  id_route_t                route         [WR_IDS];
  id_detail_t               detail        [WR_IDS];
  id_route_t                response;
  logic                     record_failed;
  logic       [ WR_IDS-1:0] id_busy;
  logic       [ WR_IDS-1:0] id_busy_next;
  logic                     fault_load;
  logic       [WR_ID_W-1:0] fault_id;

  assign response      = route[b_id];
  assign record_failed = b_valid && response.record && !response.fault_record && b_error;

  // The ID of a failed completion record stays busy until its fault record
  // has been built from the table
  always_comb begin
    id_busy_next = id_busy;
    if (grant) begin
      id_busy_next[free_id] = 1'b1;
    end
    if (b_valid && !record_failed) begin
      id_busy_next[b_id] = 1'b0;
    end
    if (fault_load) begin
      id_busy_next[fault_id] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy      <= '0;
      free_id      <= '0;
      id_available <= 1'b0;
    end else begin
      id_busy      <= id_busy_next;
      free_id      <= '0;
      id_available <= 1'b0;
      for (int id = WRITE_IDS - 1; id >= 0; id--) begin
        if (!id_busy_next[id]) begin
          free_id      <= WR_ID_W'(id);
          id_available <= 1'b1;
        end
      end
    end
  end

  // Whole entries are written, because a write of some fields is a masked
  // memory write that the equivalence reference holds as x elsewhere
  id_route_t  grant_route;
  id_detail_t grant_detail;

  always_comb begin
    grant_route                 = '0;
    grant_route.record          = !grant_output;
    grant_route.fault_record    = grant_fault_record;
    grant_route.cluster         = grant_cluster;
    grant_route.qid             = grant_queue;
    grant_detail                = '0;
    grant_detail.address        = grant_address;
    grant_detail.tag            = grant_tag;
    grant_detail.record_cluster = grant_record_cluster;
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      route[free_id]  <= grant_route;
      detail[free_id] <= grant_detail;
    end
  end

  // ==========================================================================
  // Record responses
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_fault <= 1'b0;
      rsp_queue <= '0;
      rsp_err   <= 1'b0;
    end else begin
      rsp_valid <= b_valid && response.record;
      if (b_valid) begin
        rsp_fault <= response.fault_record;
        rsp_queue <= response.qid;
        rsp_err   <= b_error;
      end
    end
  end

  // ==========================================================================
  // RECORD_WRITE fault records
  // ==========================================================================

  // A failed completion record write is reported as a fault record. A failed
  // fault record write is not, so that a broken fault ring cannot loop.
  // Failed IDs queue in response order, and a fault record is loaded only
  // while none is offered, so the ready input reaches one flop.
  logic       [     WR_IDS-1:0][WR_ID_W-1:0] fault_queue;
  logic       [FAULT_PTR_W-1:0]              fault_write_ptr;
  logic       [FAULT_PTR_W-1:0]              fault_read_ptr;
  logic       [  FAULT_PTR_W:0]              fault_count;
  logic                                      fault_valid;
  fault_rec_t                                fault_record;
  id_detail_t                                failed;
  logic       [    QUEUE_W-1:0]              failed_queue;

  assign fault_id     = fault_queue[fault_read_ptr];
  assign failed       = detail[fault_id];
  assign failed_queue = route[fault_id].qid;
  assign fault_load   = (fault_count != '0) && !fault_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_write_ptr <= '0;
      fault_read_ptr  <= '0;
      fault_count     <= '0;
      fault_valid     <= 1'b0;
    end else begin
      if (record_failed) begin
        fault_write_ptr <= fault_write_ptr + FAULT_PTR_W'(1);
      end
      if (fault_load) begin
        fault_read_ptr <= fault_read_ptr + FAULT_PTR_W'(1);
      end
      fault_count <= fault_count + (FAULT_PTR_W + 1)'(record_failed) - (FAULT_PTR_W + 1)'(fault_load);
      if (fault_load) begin
        fault_valid <= 1'b1;
      end else if (fault.ready) begin
        fault_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_failed) begin
      fault_queue[fault_write_ptr] <= b_id;
    end
  end

  always_ff @(posedge clk) begin
    if (fault_load) begin
      fault_record         <= '0;
      fault_record.tag     <= failed.tag;
      fault_record.cause   <= FC_RECORD_WRITE;
      fault_record.qid     <= 4'(failed_queue);
      fault_record.source  <= FS_WB;
      fault_record.cluster <= failed.record_cluster;
      fault_record.address <= failed.address;
    end
  end

  assign fault.valid = rst_n && fault_valid;
  assign fault.rec   = fault_record;

  // ==========================================================================
  // Job completion per cluster
  // ==========================================================================

  logic [     CLUSTERS-1:0]                  cluster_busy;
  logic [     CLUSTERS-1:0]                  all_issued;
  logic [CLUSTER_SLOTS-1:0]                  write_error;
  logic [     CLUSTERS-1:0][OUT_COUNT_W-1:0] outstanding;
  logic [     CLUSTERS-1:0]                  done_pending;
  logic [CLUSTER_IDX_W-1:0]                  done_select;
  logic                                      done_take;

  logic [CLUSTER_IDX_W-1:0]                  done_first;
  logic                                      done_locked;
  logic [CLUSTER_IDX_W-1:0]                  done_locked_select;

  always_comb begin
    done_first = '0;
    for (int c = CLUSTERS - 1; c >= 0; c--) begin
      if (done_pending[c]) begin
        done_first = CLUSTER_IDX_W'(c);
      end
    end
  end

  // An offered report keeps its cluster until taken, even when a lower
  // cluster becomes pending meanwhile
  assign done_select = done_locked ? done_locked_select : done_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_locked        <= 1'b0;
      done_locked_select <= '0;
    end else if (done_take) begin
      done_locked <= 1'b0;
    end else if (done_valid) begin
      done_locked        <= 1'b1;
      done_locked_select <= done_select;
    end
  end

  assign done_valid       = rst_n && (|done_pending);
  assign done_cluster     = CLUSTER_W'(done_select);
  assign done_write_error = write_error[done_select];
  assign done_take        = done_valid && done_ready;

  for (genvar c = CLUSTERS; c < CLUSTER_SLOTS; c++) begin : g_error_unused
    assign write_error[c] = 1'b0;
  end

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster_state
    logic issue_here;
    logic response_here;

    assign issue_here      = grant && grant_output && (grant_cluster == CLUSTER_IDX_W'(c));
    assign response_here   = b_valid && !response.record && (response.cluster == CLUSTER_IDX_W'(c));
    assign done_pending[c] = all_issued[c] && (outstanding[c] == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cluster_busy[c] <= 1'b0;
        all_issued[c]   <= 1'b0;
        write_error[c]  <= 1'b0;
        outstanding[c]  <= '0;
      end else begin
        if (take_new && take_cluster == CLUSTER_IDX_W'(c)) begin
          cluster_busy[c] <= 1'b1;
        end else if (done_take && done_select == CLUSTER_IDX_W'(c)) begin
          cluster_busy[c] <= 1'b0;
        end
        if (issue_here && grant_job_last) begin
          all_issued[c] <= 1'b1;
        end else if (done_take && done_select == CLUSTER_IDX_W'(c)) begin
          all_issued[c] <= 1'b0;
        end
        if (response_here && b_error) begin
          write_error[c] <= 1'b1;
        end else if (done_take && done_select == CLUSTER_IDX_W'(c)) begin
          write_error[c] <= 1'b0;
        end
        outstanding[c] <= outstanding[c] + OUT_COUNT_W'(issue_here) - OUT_COUNT_W'(response_here);
      end
    end

    assign idle[c] = !cluster_busy[c];
  end

endmodule
