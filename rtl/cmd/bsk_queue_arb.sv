// ============================================================================
// bsk_queue_arb.sv : weighted round robin between submission queues
// ============================================================================

module bsk_queue_arb
  import bsk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [QUEUES-1:0]      eligible,
    input logic [QUEUES-1:0]      backlog,
    input logic [QUEUES-1:0]      running,
    input logic                   cluster_free,
    input logic [QUEUES-1:0][3:0] weights,
    input logic                   grant_enable,

    output logic               grant_valid,
    output logic [QUEUE_W-1:0] grant_queue
);

  logic [ QUEUES-1:0][3:0] credit;
  logic [QUEUE_W-1:0]      pointer;
  logic [ QUEUES-1:0]      has_credit;
  logic [ QUEUES-1:0]      candidate;
  logic                    reload;
  logic                    starved;
  logic                    found;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      has_credit[q] = credit[q] != 4'd0;
    end
  end

  assign candidate = eligible & has_credit;

  // A round ends once no queue with work left holds a credit. A busy queue
  // with credit keeps the round open, otherwise one job in flight per queue
  // would reduce every weight to one. The round also ends early when a
  // cluster stands free and only queues whose jobs are on clusters hold
  // credit, so that a long job never leaves the other clusters idle.
  assign starved = cluster_free && |(eligible & ~has_credit) &&
                   !(|(backlog & has_credit & ~running));
  assign reload = !(|(backlog & has_credit)) || starved;

  // Rotating priority from the last granted queue
  always_comb begin
    logic [QUEUE_W-1:0] index;
    found       = 1'b0;
    grant_queue = pointer;
    for (int step = 0; step < QUEUES; step++) begin
      index = pointer + QUEUE_W'(step);
      if (!found && candidate[index]) begin
        found       = 1'b1;
        grant_queue = index;
      end
    end
  end

  assign grant_valid = grant_enable && found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit  <= '0;
      pointer <= '0;
    end else begin
      if (reload) begin
        for (int q = 0; q < QUEUES; q++) begin
          credit[q] <= (weights[q] == 4'd0) ? 4'd1 : weights[q];
        end
      end else if (grant_valid) begin
        credit[grant_queue] <= credit[grant_queue] - 4'd1;
        pointer             <= grant_queue;
      end
    end
  end

endmodule
