// ============================================================================
// bsk_rec_writer.sv : completion and fault record write requests
// ============================================================================

module bsk_rec_writer
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1
) (
    input logic clk,
    input logic rst_n,

    // Completion ring of each queue
    input logic [ADDR_W-1:0] cq_base[QUEUES],
    input logic [      31:0] cq_tail[QUEUES],

    // Records that use no cluster
    input  logic     qrec_valid,
    input  cpl_rec_t qrec,
    output logic     qrec_accept,

    // Records of the clusters
    input  logic     [CLUSTERS-1:0] crec_valid,
    input  cpl_rec_t                crec       [CLUSTERS],
    output logic     [CLUSTERS-1:0] crec_accept,

    // Fault records
    input  logic                    frec_valid,
    input  logic       [ADDR_W-1:0] frec_addr,
    input  fault_rec_t              frec,
    output logic                    frec_accept,

    bsk_rec_if.cmd rec,

    // Completion request taken, and counts at its response
    output logic        cpl_accept,
    input  logic [31:0] underflow_add,
    output logic        job_written,
    output logic [31:0] underflow_step
);

  localparam int unsigned SOURCES = CLUSTERS + 1;

  logic                             hold_valid;
  logic                             hold_fault;
  logic     [          QUEUE_W-1:0] hold_queue;
  logic     [                255:0] hold_data;
  logic     [           ADDR_W-1:0] hold_fault_addr;
  logic                             hold_take;
  logic                             fault_turn;
  logic     [          SOURCES-1:0] cpl_request;
  logic                             cpl_any;
  logic     [$clog2(SOURCES+1)-1:0] cpl_select;
  cpl_rec_t                         cpl_chosen;
  logic                             choose_fault;
  logic                             choose_cpl;

  logic                             req_valid;
  logic     [           ADDR_W-1:0] req_addr;
  logic     [                255:0] req_data;
  logic                             req_fault;
  logic     [          QUEUE_W-1:0] req_queue;

  logic                             rec_handshake;

  // ==========================================================================
  // Source choice
  // ==========================================================================

  // Completion sources by priority, clusters first
  assign cpl_request = {qrec_valid, crec_valid};

  always_comb begin
    cpl_any    = 1'b0;
    cpl_select = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (cpl_request[source]) begin
        cpl_any    = 1'b1;
        cpl_select = ($clog2(SOURCES+1))'(source);
      end
    end
    cpl_chosen = qrec;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (32'(cpl_select) == c) begin
        cpl_chosen = crec[c];
      end
    end
  end

  // Completion and fault records take turns
  assign hold_take    = !hold_valid || (!req_valid || rec_handshake);
  assign choose_fault = hold_take && frec_valid && (fault_turn || !cpl_any);
  assign choose_cpl   = hold_take && cpl_any && !choose_fault;
  assign frec_accept  = choose_fault;
  assign qrec_accept  = choose_cpl && 32'(cpl_select) == CLUSTERS;

  always_comb begin
    for (int c = 0; c < CLUSTERS; c++) begin
      crec_accept[c] = choose_cpl && 32'(cpl_select) == c;
    end
  end

  // ==========================================================================
  // Request stages
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid      <= 1'b0;
      hold_fault      <= 1'b0;
      hold_queue      <= '0;
      hold_data       <= '0;
      hold_fault_addr <= '0;
      fault_turn      <= 1'b0;
      req_valid       <= 1'b0;
      req_addr        <= '0;
      req_data        <= '0;
      req_fault       <= 1'b0;
      req_queue       <= '0;
    end else begin
      // Second stage: completion address from the queue's ring
      if (hold_valid && (!req_valid || rec_handshake)) begin
        req_valid <= 1'b1;
        req_data <= hold_data;
        req_fault <= hold_fault;
        req_queue <= hold_queue;
        req_addr  <= hold_fault ? hold_fault_addr : cq_base[hold_queue] + {27'd0, cq_tail[hold_queue], 5'd0};
      end else if (rec_handshake) begin
        req_valid <= 1'b0;
      end

      // First stage: source choice
      if (choose_fault) begin
        hold_valid      <= 1'b1;
        hold_fault      <= 1'b1;
        hold_queue      <= QUEUE_W'(frec.qid);
        hold_data       <= frec;
        hold_fault_addr <= frec_addr;
        fault_turn      <= 1'b0;
      end else if (choose_cpl) begin
        hold_valid <= 1'b1;
        hold_fault <= 1'b0;
        hold_queue <= QUEUE_W'(cpl_chosen.qid);
        hold_data  <= cpl_chosen;
        fault_turn <= 1'b1;
      end else if (hold_take) begin
        hold_valid <= 1'b0;
      end
    end
  end

  assign rec.req_valid = req_valid;
  assign rec.req_addr  = req_addr;
  assign rec.req_data  = req_data;
  assign rec.req_fault = req_fault;
  assign rec.req_queue = req_queue;

  assign rec_handshake = rec.req_valid && rec.req_ready;
  assign cpl_accept    = rec_handshake && !req_fault;

  // ==========================================================================
  // Job count and underflow
  // ==========================================================================

  // Job counts follow the record's write response, and the underflow count
  // of the record in flight is kept per queue until then.
  /* verilator lint_off UNUSEDSIGNAL */  // only weight_underflow of the record is used
  cpl_rec_t        written;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [31:0] underflow_held[QUEUES];

  assign written = cpl_rec_t'(req_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        underflow_held[q] <= '0;
      end
      job_written    <= 1'b0;
      underflow_step <= '0;
    end else begin
      if (cpl_accept) begin
        underflow_held[req_queue] <= written.weight_underflow;
      end
      job_written    <= rec.rsp_valid && !rec.rsp_fault && !rec.rsp_err;
      underflow_step <= underflow_held[rec.rsp_queue] + underflow_add;
    end
  end

endmodule
