// ============================================================================
// bsk_vu_mac.sv : value MAC array, accumulators, rescale and drain
// ============================================================================

module bsk_vu_mac
  import bsk_pkg::*;
  import bsk_vu_pkg::*;
#(
    parameter int unsigned GROUP   = 8,
    parameter int unsigned QUERY_W = $clog2(GROUP),
    parameter int unsigned MACS    = 128,
    parameter int unsigned PICKS   = 2 * HALF_SLICES
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               clear,
    input logic                               head128,
    input logic [3:0]                         last_query,
    input logic [1:0][PLANES-1:0][DATA_W-1:0] sectors,

    // Pairs
    input  logic                           pair_valid,
    input  logic [  PLANES-1:0][PICKS-1:0] pair_pick_low,
    input  logic [  PLANES-1:0][PICKS-1:0] pair_pick_high,
    input  logic                           pair_use_low,
    input  logic                           pair_use_high,
    input  logic [ QUERY_W-1:0]            pair_query_low,
    input  logic [ QUERY_W-1:0]            pair_query_high,
    input  logic [W_MANT_W-1:0]            pair_mant_low,
    input  logic [W_MANT_W-1:0]            pair_mant_high,
    input  logic [ W_EXP_W-1:0]            pair_exp_low,
    input  logic [ W_EXP_W-1:0]            pair_exp_high,
    output logic                           mac_busy,

    // Rescale
    input  logic                           rescale_start,
    input  logic [GROUP-1:0][W_MANT_W-1:0] rescale_mant,
    input  logic [GROUP-1:0][ W_EXP_W-1:0] rescale_exp,
    input  logic [GROUP-1:0]               rescale_apply,
    output logic                           rescale_busy,

    // Drain
    input  logic                     drain_start,
    output logic                     drain_done,
    output logic                     acc_valid,
    input  logic                     acc_ready,
    output logic       [        3:0] acc_query,
    output logic       [CHUNK_W-1:0] acc_chunk,
    output acc_chunk_t               acc_data,
    output logic       [  DEN_W-1:0] acc_den,
    output logic                     acc_last
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned HALF = MACS / 2;
  localparam int unsigned CHUNKS = MACS / CHUNK_ELEMS;
  localparam int unsigned PRODUCT_W = W_MANT_W + KEY_BITS;
  localparam int unsigned RS_LATENCY = 6;
  localparam int unsigned RS_LANES = CHUNK_ELEMS + 1;
  localparam int unsigned BANKS = CHUNKS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned COPY_MACS = 8;
  localparam int unsigned COPIES = MACS / COPY_MACS;

  if (BANKS != 4 || HALF * HALF_SLICES != DATA_W) begin : g_bad_macs
    $error("bsk_vu_mac: the bank map needs MACS of 4 chunks and half rows of 8 slices");
  end

  function automatic logic [BANK_W-1:0] chunk_bank(input logic head128_mode, input logic odd_query,
                                                   input logic [CHUNK_W-1:0] chunk);
    return head128_mode ? BANK_W'(chunk) : {odd_query, chunk[0]};
  endfunction

  // The head size is registered again for the bank map and the chunk count.
  // The copy lags by a cycle, which is safe because a job start flushes the
  // MACs and no pair follows in the next cycle.
  logic head128_control;

  always_ff @(posedge clk) begin
    head128_control <= head128;
  end

  // ==========================================================================
  // Stage R: row reassembly
  // ==========================================================================

  // Plane k of the sector holds bit 11-k of every element, so plane 0 lands
  // on the sign bit. Each half row is an AND-OR over the 16 slices of both
  // sector buffers.
  logic [MACS-1:0][KEY_BITS-1:0] row_value;

  always_comb begin
    for (int k = 0; k < PLANES; k++) begin
      logic [HALF-1:0] low;
      logic [HALF-1:0] high;
      low  = '0;
      high = '0;
      for (int p = 0; p < PICKS; p++) begin
        logic [HALF-1:0] slice;
        slice = sectors[p/HALF_SLICES][k][(p%HALF_SLICES)*HALF+:HALF];
        low   = low | (slice & {HALF{pair_pick_low[k][p]}});
        high  = high | (slice & {HALF{pair_pick_high[k][p]}});
      end
      for (int e = 0; e < HALF; e++) begin
        row_value[e][KEY_BITS-1-k]      = low[e];
        row_value[HALF+e][KEY_BITS-1-k] = high[e];
      end
    end
  end

  // The weight mantissa and exponent are registered once per 8 MACs, so that
  // no operand bit drives the whole array. dont_touch keeps the copies.
  logic                                    r_valid;
  logic                                    r_use_low;
  logic                                    r_use_high;
  logic        [QUERY_W-1:0]               r_query_low;
  logic        [QUERY_W-1:0]               r_query_high;
  logic signed [   MACS-1:0][KEY_BITS-1:0] r_value;

  (* dont_touch = "true" *) logic [COPIES-1:0][W_MANT_W-1:0] r_mant;
  (* dont_touch = "true" *) logic [COPIES-1:0][W_EXP_W-1:0] r_exp;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    r_use_low    <= pair_use_low;
    r_use_high   <= pair_use_high;
    r_query_low  <= pair_query_low;
    r_query_high <= pair_query_high;
    r_value      <= row_value;
    for (int g = 0; g < COPIES; g++) begin
      r_mant[g] <= (g < COPIES / 2) ? pair_mant_low : pair_mant_high;
      r_exp[g]  <= (g < COPIES / 2) ? pair_exp_low : pair_exp_high;
    end
  end

  // ==========================================================================
  // Stage M1: multiply
  // ==========================================================================

  logic                                      m1_valid;
  logic                                      m1_use_low;
  logic                                      m1_use_high;
  logic        [ QUERY_W-1:0]                m1_query_low;
  logic        [ QUERY_W-1:0]                m1_query_high;
  logic        [W_MANT_W-1:0]                m1_mant_low;
  logic        [W_MANT_W-1:0]                m1_mant_high;
  logic        [ W_EXP_W-1:0]                m1_exp_low;
  logic        [ W_EXP_W-1:0]                m1_exp_high;
  logic signed [    MACS-1:0][PRODUCT_W-1:0] m1_product;

  (* dont_touch = "true" *) logic [COPIES-1:0][W_EXP_W-1:0] m1_exp;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    m1_use_low    <= r_use_low;
    m1_use_high   <= r_use_high;
    m1_query_low  <= r_query_low;
    m1_query_high <= r_query_high;
    m1_mant_low   <= r_mant[0];
    m1_mant_high  <= r_mant[COPIES-1];
    m1_exp_low    <= r_exp[0];
    m1_exp_high   <= r_exp[COPIES-1];
    m1_exp        <= r_exp;
  end

  for (genvar e = 0; e < MACS; e++) begin : g_multiply
    always_ff @(posedge clk) begin
      m1_product[e] <= PRODUCT_W'($signed({1'b0, r_mant[e/COPY_MACS]}) * $signed(r_value[e]));
    end
  end

  // Accumulator reads leave from registers in this stage, so the words are
  // at the RAM outputs when the terms are
  logic [BANKS-1:0]              mac_read;
  logic [BANKS-1:0][QUERY_W-1:0] mac_addr;

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      mac_read[k] = r_valid && ((k < BANKS / 2) ? r_use_low : r_use_high);
      mac_addr[k] = (k < BANKS / 2) ? r_query_low : r_query_high;
    end
  end

  // ==========================================================================
  // Stage M2: weight exponent shift
  // ==========================================================================

  logic                                        m2_valid;
  logic                                        m2_use_low;
  logic                                        m2_use_high;
  logic        [   QUERY_W-1:0]                m2_query_low;
  logic        [   QUERY_W-1:0]                m2_query_high;
  logic        [DEN_TERM_W-1:0]                m2_den_low;
  logic        [DEN_TERM_W-1:0]                m2_den_high;
  logic signed [      MACS-1:0][CONTRIB_W-1:0] m2_term;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      m2_valid <= 1'b0;
    end else begin
      m2_valid <= m1_valid;
    end
  end

  always_ff @(posedge clk) begin
    m2_use_low    <= m1_use_low;
    m2_use_high   <= m1_use_high;
    m2_query_low  <= m1_query_low;
    m2_query_high <= m1_query_high;
    m2_den_low    <= {m1_mant_low, ACC_FRAC_SHIFT'(0)} >> m1_exp_low;
    m2_den_high   <= {m1_mant_high, ACC_FRAC_SHIFT'(0)} >> m1_exp_high;
  end

  for (genvar e = 0; e < MACS; e++) begin : g_shift
    logic signed [CONTRIB_W-1:0] scaled;

    assign scaled = CONTRIB_W'($signed(m1_product[e])) <<< ACC_FRAC_SHIFT;

    always_ff @(posedge clk) begin
      m2_term[e] <= scaled >>> m1_exp[e/COPY_MACS];
    end
  end

  assign mac_busy = r_valid || m1_valid || m2_valid;

  // ==========================================================================
  // Rescale sequencing
  // ==========================================================================

  logic                                     rs_active;
  logic        [ QUERY_W-1:0]               rs_query;
  logic        [ CHUNK_W-1:0]               rs_chunk;
  logic        [   GROUP-1:0][W_MANT_W-1:0] rs_mant;
  logic        [   GROUP-1:0][ W_EXP_W-1:0] rs_exp;
  logic        [   GROUP-1:0]               rs_apply;
  logic        [ CHUNK_W-1:0]               last_chunk;
  logic                                     rs_step;
  logic                                     rs_query_done;

  logic        [RS_LATENCY:0]               rs_valid;
  logic        [RS_LATENCY:0][ QUERY_W-1:0] rs_pipe_query;
  logic        [RS_LATENCY:0][ CHUNK_W-1:0] rs_pipe_chunk;
  logic signed [RS_LANES-1:0][   ACC_W-1:0] rs_result;
  logic                                     rs_write;
  logic        [ QUERY_W-1:0]               rs_write_query;
  logic        [ CHUNK_W-1:0]               rs_write_chunk;
  acc_chunk_t                               rs_write_data;

  assign last_chunk    = head128_control ? CHUNK_W'(CHUNKS - 1) : CHUNK_W'(CHUNKS / 2 - 1);
  assign rs_step       = rs_active && rs_apply[rs_query];
  assign rs_query_done = !rs_apply[rs_query] || (rs_chunk == last_chunk);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rs_active <= 1'b0;
      rs_query  <= '0;
      rs_chunk  <= '0;
    end else if (rescale_start) begin
      rs_active <= 1'b1;
      rs_query  <= '0;
      rs_chunk  <= '0;
    end else if (rs_active) begin
      if (rs_query_done) begin
        rs_chunk <= '0;
        rs_query <= rs_query + QUERY_W'(1);
        if (rs_query == QUERY_W'(GROUP - 1)) begin
          rs_active <= 1'b0;
        end
      end else begin
        rs_chunk <= rs_chunk + CHUNK_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rescale_start) begin
      rs_mant  <= rescale_mant;
      rs_exp   <= rescale_exp;
      rs_apply <= rescale_apply;
    end
  end

  // A rescaled chunk is written six cycles after its read: the pin register,
  // the RAM, the chunk register and the lane's three stages.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rs_valid <= '0;
    end else begin
      rs_valid <= {rs_valid[RS_LATENCY-1:0], rs_step};
    end
  end

  always_ff @(posedge clk) begin
    rs_pipe_query <= {rs_pipe_query[RS_LATENCY-1:0], rs_query};
    rs_pipe_chunk <= {rs_pipe_chunk[RS_LATENCY-1:0], rs_chunk};
  end

  assign rs_write       = rs_valid[RS_LATENCY];
  assign rs_write_query = rs_pipe_query[RS_LATENCY];
  assign rs_write_chunk = rs_pipe_chunk[RS_LATENCY];

  for (genvar i = 0; i < CHUNK_ELEMS; i++) begin : g_rescale_word
    assign rs_write_data[i] = rs_result[i];
  end

  assign rescale_busy = rs_active || (|rs_valid);

  // ==========================================================================
  // Chunk reads
  // ==========================================================================

  logic                     drain_active;
  logic       [        3:0] drain_query;
  logic       [CHUNK_W-1:0] drain_chunk;
  logic                     drain_final;
  logic                     drain_read;
  logic                     chunk_read;
  logic       [QUERY_W-1:0] read_query;
  logic       [CHUNK_W-1:0] read_chunk;
  logic       [ BANK_W-1:0] read_bank;
  acc_chunk_t               chunk_value;

  // The rescale and the drain share the chunk read and never run together
  assign chunk_read = rs_step || drain_read;
  assign read_query = drain_active ? QUERY_W'(drain_query) : rs_query;
  assign read_chunk = drain_active ? drain_chunk : rs_chunk;
  assign read_bank  = chunk_bank(head128_control, read_query[0], read_chunk);

  // ==========================================================================
  // Accumulator banks
  // ==========================================================================

  logic signed [BANKS-1:0][CHUNK_ELEMS-1:0][CONTRIB_W-1:0] mac_term;

  assign mac_term = m2_term;

  bsk_vu_acc #(
      .GROUP(GROUP),
      .BANKS(BANKS)
  ) u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .clear(clear),
      .mac_read(mac_read),
      .mac_addr(mac_addr),
      .mac_term(mac_term),
      .chunk_read(chunk_read),
      .chunk_bank(read_bank),
      .chunk_query(read_query),
      .chunk_value(chunk_value),
      .rescale_next(rs_valid[RS_LATENCY-1]),
      .rescale_bank(chunk_bank(
          head128_control, rs_pipe_query[RS_LATENCY-1][0], rs_pipe_chunk[RS_LATENCY-1]
      )),
      .rescale_query(rs_pipe_query[RS_LATENCY-1]),
      .rescale_data(rs_write_data)
  );

  // ==========================================================================
  // Denominators
  // ==========================================================================

  // At H = 128 both halves carry one query, whose denominator is added once
  logic [DEN_W-1:0] den[GROUP];

  always_ff @(posedge clk) begin
    for (int q = 0; q < GROUP; q++) begin
      if (clear) begin
        den[q] <= '0;
      end else if (m2_valid && m2_use_low && m2_query_low == QUERY_W'(q)) begin
        den[q] <= den[q] + DEN_W'(m2_den_low);
      end else if (m2_valid && m2_use_high && !head128_control && m2_query_high == QUERY_W'(q)) begin
        den[q] <= den[q] + DEN_W'(m2_den_high);
      end else if (rs_write && rs_write_query == QUERY_W'(q) && rs_write_chunk == '0) begin
        den[q] <= DEN_W'(rs_result[CHUNK_ELEMS]);
      end
    end
  end

  // ==========================================================================
  // Chunk register
  // ==========================================================================

  // A chunk read spends a cycle in the pin register and then waits in the
  // bank's read register until the chunk register takes it. The chunk
  // register is the operand of the rescale lanes and the drain output. The
  // drain reads only while at most one chunk is held past this cycle, so a
  // chunk in the read register is never overwritten.
  logic                         pin_valid;
  logic                         pin_drain;
  logic       [    QUERY_W-1:0] pin_query;
  logic       [    CHUNK_W-1:0] pin_chunk;
  logic                         pin_last;
  logic                         held_drain;
  logic       [    QUERY_W-1:0] held_query;
  logic       [    CHUNK_W-1:0] held_chunk;
  logic                         held_last;
  logic                         move;
  logic                         handshake;
  logic       [            1:0] in_flight;
  logic       [      DEN_W-1:0] chunk_den;
  acc_chunk_t                   chunk_q;

  // Copies of the move terms per element, so that the load enable of each
  // element is a gate away from acc_ready, and copies of the valid and last
  // that drive only the ports
  (* dont_touch = "true" *) logic                   held_valid;
  (* dont_touch = "true" *) logic [CHUNK_ELEMS-1:0] held_valid_copy;
  (* dont_touch = "true" *) logic [CHUNK_ELEMS-1:0] acc_valid_copy;
  (* dont_touch = "true" *) logic                   acc_valid_port;
  (* dont_touch = "true" *) logic                   acc_last_port;
  logic                                             acc_valid_q;
  logic                                             acc_last_q;

  assign handshake = acc_valid_q && acc_ready;
  assign move      = held_valid && (!acc_valid_q || acc_ready);
  assign in_flight = 2'(pin_valid) + 2'(held_valid) + 2'(acc_valid_q && !acc_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pin_valid       <= 1'b0;
      held_valid      <= 1'b0;
      held_valid_copy <= '0;
    end else begin
      pin_valid <= chunk_read;
      if (pin_valid) begin
        held_valid      <= 1'b1;
        held_valid_copy <= '1;
      end else if (move) begin
        held_valid      <= 1'b0;
        held_valid_copy <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    pin_drain <= drain_read;
    pin_query <= read_query;
    pin_chunk <= read_chunk;
    pin_last  <= drain_final;
    if (pin_valid) begin
      held_drain <= pin_drain;
      held_query <= pin_query;
      held_chunk <= pin_chunk;
      held_last  <= pin_last;
    end
  end

  for (genvar e = 0; e < CHUNK_ELEMS; e++) begin : g_chunk
    always_ff @(posedge clk) begin
      if (held_valid_copy[e] && (!acc_valid_copy[e] || acc_ready)) begin
        chunk_q[e] <= chunk_value[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      chunk_den <= den[held_query];
    end
  end

  // ==========================================================================
  // Rescale lanes
  // ==========================================================================

  // Each lane keeps its own copy of the factor, and the mantissa has one
  // copy for each partial product, so that a register bit loads one
  // multiplier only
  logic signed [RS_LANES-1:0][   ACC_W-1:0] rs_operand;

  (* dont_touch = "true" *) logic [RS_LANES-1:0][RS_PARTS-1:0][W_MANT_W-1:0] rs_lane_mant;
  (* dont_touch = "true" *) logic [RS_LANES-1:0][W_EXP_W-1:0] rs_lane_exp;

  assign rs_operand = {ACC_W'(chunk_den), chunk_q};

  always_ff @(posedge clk) begin
    rs_lane_mant <= {(RS_LANES * RS_PARTS) {rs_mant[held_query]}};
    rs_lane_exp  <= {RS_LANES{rs_exp[held_query]}};
  end

  for (genvar i = 0; i < RS_LANES; i++) begin : g_rescale
    bsk_vu_rescale_lane u_lane (
        .clk   (clk),
        .value (rs_operand[i]),
        .mant  (rs_lane_mant[i]),
        .expo  (rs_lane_exp[i]),
        .result(rs_result[i])
    );
  end

  // ==========================================================================
  // Drain to writeback
  // ==========================================================================

  assign drain_final = (drain_query == last_query) && (drain_chunk == last_chunk);
  assign drain_read  = drain_active && (in_flight <= 2'd1);
  assign drain_done  = handshake && acc_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_active   <= 1'b0;
      drain_query    <= '0;
      drain_chunk    <= '0;
      acc_valid_q    <= 1'b0;
      acc_valid_port <= 1'b0;
      acc_valid_copy <= '0;
    end else begin
      if (drain_start) begin
        drain_active <= 1'b1;
        drain_query  <= '0;
        drain_chunk  <= '0;
      end else if (drain_read) begin
        if (drain_final) begin
          drain_active <= 1'b0;
        end
        if (drain_chunk == last_chunk) begin
          drain_chunk <= '0;
          drain_query <= drain_query + 4'd1;
        end else begin
          drain_chunk <= drain_chunk + CHUNK_W'(1);
        end
      end
      if (move && held_drain) begin
        acc_valid_q    <= 1'b1;
        acc_valid_port <= 1'b1;
        acc_valid_copy <= '1;
      end else if (handshake) begin
        acc_valid_q    <= 1'b0;
        acc_valid_port <= 1'b0;
        acc_valid_copy <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      acc_query     <= 4'(held_query);
      acc_chunk     <= held_chunk;
      acc_last_q    <= held_last;
      acc_last_port <= held_last;
    end
  end

  assign acc_valid = acc_valid_port;
  assign acc_last  = acc_last_port;
  assign acc_data  = chunk_q;
  assign acc_den   = chunk_den;

endmodule
