// ============================================================================
// bsk_slot_gate.sv : at most two key beats per slot in the lanes
// ============================================================================

module bsk_slot_gate
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Key beats from the router
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [SLOT_WORD_W-1:0] in_slots,
    input  logic [            2:0] in_slot_count,

    // Key beats towards the lanes
    output logic out_valid,
    input  logic out_ready,

    // One result per scored slot, in beat order
    input logic result_valid
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [ SB_SLOTS-1:0][          1:0] inflight;
  logic [      PTR_W:0]                pending;
  logic [    DEPTH-1:0][SB_SLOT_W-1:0] slot_fifo;
  logic [    PTR_W-1:0]                wr_ptr;
  logic [    PTR_W-1:0]                rd_ptr;
  logic                                blocked;
  logic                                take;
  logic                                result_take;
  logic [SB_SLOT_W-1:0]                head_slot;
  logic [SB_SLOT_W-1:0]                head_stay;
  logic [SB_SLOT_W-1:0]                head_step;
  logic [ SB_SLOTS-1:0]                head_hit;
  logic [ SB_SLOTS-1:0][          1:0] added;
  logic [ SB_SLOTS-1:0][          1:0] raised;
  logic [ SB_SLOTS-1:0][          1:0] lowered;

  // A deep tail lookahead can bring a third plane of a sector while two are
  // still being scored, which the lanes do not forward. Such a beat waits.
  always_comb begin
    blocked = 1'b0;
    for (int n = 0; n < SLOTS_PER_BEAT_MAX; n++) begin
      if ((n < int'(in_slot_count)) && (inflight[in_slots[n*SB_SLOT_W+:SB_SLOT_W]] == 2'd2)) begin
        blocked = 1'b1;
      end
    end
  end

  assign out_valid   = in_valid && !blocked
                    && ((pending + (PTR_W + 1)'(SLOTS_PER_BEAT_MAX)) <= (PTR_W + 1)'(DEPTH));
  assign in_ready = out_valid && out_ready;
  assign take = out_valid && out_ready;
  assign result_take = result_valid && (pending != '0);

  // The scoreboard's result arrives late in the cycle, so each slot's count
  // is formed with and without the result's decrement, and the result only
  // selects between the two
  always_comb begin
    for (int i = 0; i < SB_SLOTS; i++) begin
      added[i] = '0;
      for (int n = 0; n < SLOTS_PER_BEAT_MAX; n++) begin
        if (take && (n < int'(in_slot_count)) && (in_slots[n*SB_SLOT_W+:SB_SLOT_W] == SB_SLOT_W'(i))) begin
          added[i] = added[i] + 2'd1;
        end
      end
      raised[i]  = inflight[i] + added[i];
      lowered[i] = raised[i] - 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      inflight <= '0;
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      pending  <= '0;
    end else begin
      for (int i = 0; i < SB_SLOTS; i++) begin
        inflight[i] <= (result_take && head_hit[i]) ? lowered[i] : raised[i];
      end
      if (result_take) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (take) begin
        wr_ptr <= wr_ptr + PTR_W'(in_slot_count);
      end
      pending <= pending + (take ? (PTR_W + 1)'(in_slot_count) : '0) - (PTR_W + 1)'(result_take);
    end
  end

  // The slot at the read pointer is kept in a register, loaded a cycle
  // ahead from the queue or from a slot written in that cycle, so the
  // in-flight counts are decoded from a flip-flop. Both candidates are read
  // before the result arrives.
  always_comb begin
    head_stay = slot_fifo[rd_ptr];
    head_step = slot_fifo[rd_ptr+1'b1];
    if (take) begin
      for (int n = 0; n < SLOTS_PER_BEAT_MAX; n++) begin
        if (n < int'(in_slot_count)) begin
          if (wr_ptr + PTR_W'(n) == rd_ptr) begin
            head_stay = in_slots[n*SB_SLOT_W+:SB_SLOT_W];
          end
          if (wr_ptr + PTR_W'(n) == rd_ptr + 1'b1) begin
            head_step = in_slots[n*SB_SLOT_W+:SB_SLOT_W];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    head_slot <= result_take ? head_step : head_stay;
  end

  for (genvar i = 0; i < SB_SLOTS; i++) begin : g_head
    assign head_hit[i] = (head_slot == SB_SLOT_W'(i));
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int n = 0; n < SLOTS_PER_BEAT_MAX; n++) begin
        if (n < int'(in_slot_count)) begin
          slot_fifo[wr_ptr+PTR_W'(n)] <= in_slots[n*SB_SLOT_W+:SB_SLOT_W];
        end
      end
    end
  end

endmodule
