// ============================================================================
// bsk_vu_mac.sv : value MAC array, accumulators, rescale and drain
// ============================================================================

module bsk_vu_mac
  import bsk_pkg::*;
  import bsk_vu_pkg::*;
#(
    parameter int unsigned GROUP = 8,
    parameter int unsigned QUERY_W = $clog2(GROUP),
    parameter int unsigned MACS = 128
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               clear,
    input logic                               head128,
    input logic [3:0]                         last_query,
    input logic [1:0][PLANES-1:0][DATA_W-1:0] sectors,

    // Pairs
    input  logic                   pair_valid,
    input  logic                   pair_buffer,
    input  logic                   pair_second,
    input  logic [TOKEN_IDX_W-1:0] pair_token_a,
    input  logic [TOKEN_IDX_W-1:0] pair_token_b,
    input  logic [    QUERY_W-1:0] pair_query_a,
    input  logic [    QUERY_W-1:0] pair_query_b,
    input  logic [   W_MANT_W-1:0] pair_mant_a,
    input  logic [   W_MANT_W-1:0] pair_mant_b,
    input  logic [    W_EXP_W-1:0] pair_exp_a,
    input  logic [    W_EXP_W-1:0] pair_exp_b,
    output logic                   mac_busy,

    // Rescale
    input  logic                           rescale_start,
    input  logic [GROUP-1:0][W_MANT_W-1:0] rescale_mant,
    input  logic [GROUP-1:0][ W_EXP_W-1:0] rescale_exp,
    input  logic [GROUP-1:0]               rescale_apply,
    output logic                           rescale_busy,

    // Drain
    input  logic                                     drain_start,
    output logic                                     drain_done,
    output logic                                     acc_valid,
    input  logic                                     acc_ready,
    output logic        [            3:0]            acc_query,
    output logic        [    CHUNK_W-1:0]            acc_chunk,
    output logic signed [CHUNK_ELEMS-1:0][ACC_W-1:0] acc_data,
    output logic        [      DEN_W-1:0]            acc_den,
    output logic                                     acc_last
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned HALF = MACS / 2;
  localparam int unsigned CHUNKS = MACS / CHUNK_ELEMS;
  localparam int unsigned PRODUCT_W = W_MANT_W + KEY_BITS;
  localparam int unsigned RS_LATENCY = 4;
  localparam int unsigned RS_LANES = CHUNK_ELEMS + 1;
  localparam int unsigned BANKS = CHUNKS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned WORD_W = CHUNK_ELEMS * ACC_W;

  typedef logic signed [CHUNK_ELEMS-1:0][ACC_W-1:0] chunk_t;

  if (BANKS != 4) begin : g_bad_macs
    $error("bsk_vu_mac: the bank map needs MACS of 4 chunks");
  end

  // ==========================================================================
  // Accumulator banks
  // ==========================================================================

  // Bank k holds chunk k of every query at H = 128. At H = 64 a query has two
  // chunks, and query q keeps them in banks 2 * q[0] and 2 * q[0] + 1, so the
  // two queries of a pair, which issue gives opposite parity, never share a
  // bank. A word reads as zero until it is written in the job, which stands
  // in for clearing the RAM.
  logic        [  BANKS-1:0]               bank_read;
  logic        [  BANKS-1:0][QUERY_W-1:0] bank_read_addr;
  chunk_t                                  bank_read_data [BANKS];
  logic        [  BANKS-1:0]               bank_write;
  logic        [  BANKS-1:0][QUERY_W-1:0] bank_write_addr;
  chunk_t                                  bank_write_data[BANKS];
  logic        [  BANKS-1:0][  GROUP-1:0] written;
  logic        [  DEN_W-1:0]               den            [GROUP];

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    bsk_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(GROUP)
    ) u_ram (
        .clk    (clk),
        .wr_en  (bank_write[k]),
        .wr_addr(bank_write_addr[k]),
        .wr_data(bank_write_data[k]),
        .rd_en  (bank_read[k]),
        .rd_addr(bank_read_addr[k]),
        .rd_data(bank_read_data[k])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      written <= '0;
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        if (bank_write[k]) begin
          written[k][bank_write_addr[k]] <= 1'b1;
        end
      end
    end
  end

  function automatic logic [BANK_W-1:0] chunk_bank(input logic head128_mode,
                                                   input logic odd_query,
                                                   input logic [CHUNK_W-1:0] chunk);
    return head128_mode ? BANK_W'(chunk) : {odd_query, chunk[0]};
  endfunction

  // ==========================================================================
  // Head size copies
  // ==========================================================================

  // The head size selects across the whole datapath, so it is registered
  // again per plane of the row reassembly, per chunk of MACs and once for
  // control. The copies lag by a cycle, which is safe because a job start
  // flushes the MACs and no pair follows in the next cycle.
  (* dont_touch = "true" *) logic [PLANES-1:0] head128_plane;
  (* dont_touch = "true" *) logic [CHUNKS-1:0] head128_chunk;
  (* dont_touch = "true" *) logic              head128_control;

  always_ff @(posedge clk) begin
    head128_plane   <= {PLANES{head128}};
    head128_chunk   <= {CHUNKS{head128}};
    head128_control <= head128;
  end

  // ==========================================================================
  // Stage R: row reassembly
  // ==========================================================================

  logic                                     r_valid;
  logic                                     r_second;
  logic        [ QUERY_W-1:0]               r_query_a;
  logic        [ QUERY_W-1:0]               r_query_b;
  logic        [W_MANT_W-1:0]               r_mant_a;
  logic        [W_MANT_W-1:0]               r_mant_b;
  logic        [ W_EXP_W-1:0]               r_exp_a;
  logic        [ W_EXP_W-1:0]               r_exp_b;
  logic signed [    MACS-1:0][KEY_BITS-1:0] r_value;

  // Plane k of the sector holds bit 11-k of every element, so plane 0 lands
  // on the sign bit.
  logic        [    MACS-1:0][KEY_BITS-1:0] row_value;

  always_comb begin
    for (int k = 0; k < PLANES; k++) begin
      logic [DATA_W-1:0] plane;
      logic [  MACS-1:0] row;
      plane = sectors[pair_buffer][k];
      if (head128_plane[k]) begin
        row = plane[pair_token_a[1:0]*MACS+:MACS];
      end else begin
        row = {plane[pair_token_b*HALF+:HALF], plane[pair_token_a*HALF+:HALF]};
      end
      for (int e = 0; e < MACS; e++) begin
        row_value[e][KEY_BITS-1-k] = row[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      r_second  <= pair_second && !head128_control;
      r_query_a <= pair_query_a;
      r_query_b <= pair_query_b;
      r_mant_a  <= pair_mant_a;
      r_mant_b  <= pair_mant_b;
      r_exp_a   <= pair_exp_a;
      r_exp_b   <= pair_exp_b;
      r_value   <= row_value;
    end
  end

  // ==========================================================================
  // Stage M1: multiply
  // ==========================================================================

  logic                                      m1_valid;
  logic                                      m1_second;
  logic        [ QUERY_W-1:0]                m1_query_a;
  logic        [ QUERY_W-1:0]                m1_query_b;
  logic        [W_MANT_W-1:0]                m1_mant_a;
  logic        [W_MANT_W-1:0]                m1_mant_b;
  logic        [ W_EXP_W-1:0]                m1_exp_a;
  logic        [ W_EXP_W-1:0]                m1_exp_b;
  logic signed [    MACS-1:0][PRODUCT_W-1:0] m1_product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    m1_second  <= r_second;
    m1_query_a <= r_query_a;
    m1_query_b <= r_query_b;
    m1_mant_a  <= r_mant_a;
    m1_mant_b  <= r_mant_b;
    m1_exp_a   <= r_exp_a;
    m1_exp_b   <= r_exp_b;
  end

  for (genvar e = 0; e < MACS; e++) begin : g_multiply
    logic [W_MANT_W-1:0] mant;

    assign mant = (head128_chunk[e/CHUNK_ELEMS] || e < HALF) ? r_mant_a : r_mant_b;

    always_ff @(posedge clk) begin
      m1_product[e] <= PRODUCT_W'($signed({1'b0, mant}) * $signed(r_value[e]));
    end
  end

  // ==========================================================================
  // Stage M2: weight exponent shift
  // ==========================================================================

  logic                                        m2_valid;
  logic                                        m2_second;
  logic        [   QUERY_W-1:0]                m2_query_a;
  logic        [   QUERY_W-1:0]                m2_query_b;
  logic        [DEN_TERM_W-1:0]                m2_den_a;
  logic        [DEN_TERM_W-1:0]                m2_den_b;
  logic signed [      MACS-1:0][CONTRIB_W-1:0] m2_term;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      m2_valid <= 1'b0;
    end else begin
      m2_valid <= m1_valid;
    end
  end

  always_ff @(posedge clk) begin
    m2_second  <= m1_second;
    m2_query_a <= m1_query_a;
    m2_query_b <= m1_query_b;
    m2_den_a   <= {m1_mant_a, ACC_FRAC_SHIFT'(0)} >> m1_exp_a;
    m2_den_b   <= {m1_mant_b, ACC_FRAC_SHIFT'(0)} >> m1_exp_b;
  end

  for (genvar e = 0; e < MACS; e++) begin : g_shift
    logic        [  W_EXP_W-1:0] expo;
    logic signed [CONTRIB_W-1:0] scaled;

    assign expo   = (head128_chunk[e/CHUNK_ELEMS] || e < HALF) ? m1_exp_a : m1_exp_b;
    assign scaled = CONTRIB_W'($signed(m1_product[e])) <<< ACC_FRAC_SHIFT;

    always_ff @(posedge clk) begin
      m2_term[e] <= scaled >>> expo;
    end
  end

  assign mac_busy = r_valid || m1_valid || m2_valid;

  // ==========================================================================
  // Accumulator read for stage M2
  // ==========================================================================

  // At H = 64 a bank of the other parity than query A serves query B, with
  // the upper half of the MACs.
  logic [BANKS-1:0]              mac_read;
  logic [BANKS-1:0]              mac_serves_b;
  logic [BANKS-1:0]              m2_read;
  logic [BANKS-1:0]              m2_serves_b;
  logic [BANKS-1:0][QUERY_W-1:0] m2_addr;
  logic [BANKS-1:0]              m2_written;

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      mac_serves_b[k] = !head128_control && (m1_query_a[0] != 1'(k >> 1));
      mac_read[k]     = m1_valid && (!mac_serves_b[k] || m1_second);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) begin
      m2_read[k]     <= mac_read[k];
      m2_serves_b[k] <= mac_serves_b[k];
      m2_addr[k]     <= mac_serves_b[k] ? m1_query_b : m1_query_a;
      m2_written[k]  <= written[k][mac_serves_b[k] ? m1_query_b : m1_query_a];
    end
  end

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
  logic signed [RS_LANES-1:0][   ACC_W-1:0] rs_operand;
  logic signed [   ACC_W-1:0]               rs_operand_den;
  logic        [W_MANT_W-1:0]               rs_operand_mant;
  logic        [ W_EXP_W-1:0]               rs_operand_exp;
  logic signed [RS_LANES-1:0][   ACC_W-1:0] rs_result;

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

  logic                                     drain_active;
  logic        [            3:0]            drain_query;
  logic        [    CHUNK_W-1:0]            drain_chunk;
  logic                                     drain_final;
  logic                                     load;
  logic                                     handshake;

  // One chunk of one query and its denominator, shared by the rescale and
  // the drain, which never run together. The bank's read register holds the
  // chunk until the next read, so it also serves as the drain output.
  logic                                     chunk_read;
  logic        [    QUERY_W-1:0]            read_query;
  logic        [    CHUNK_W-1:0]            read_chunk;
  logic        [     BANK_W-1:0]            read_bank;
  logic        [     BANK_W-1:0]            chunk_bank_q;
  logic                                     chunk_written_q;
  chunk_t                                   chunk_value;
  logic        [      DEN_W-1:0]            den_value;

  assign chunk_read = rs_step || load;
  assign read_query = drain_active ? QUERY_W'(drain_query) : rs_query;
  assign read_chunk = drain_active ? drain_chunk : rs_chunk;
  assign read_bank  = chunk_bank(head128_control, read_query[0], read_chunk);
  assign den_value  = den[read_query];

  always_ff @(posedge clk) begin
    if (chunk_read) begin
      chunk_bank_q    <= read_bank;
      chunk_written_q <= written[read_bank][read_query];
    end
  end

  assign chunk_value = chunk_written_q ? bank_read_data[chunk_bank_q] : '0;

  // Operand read
  always_ff @(posedge clk) begin
    if (rs_step) begin
      rs_operand_den  <= ACC_W'(den_value);
      rs_operand_mant <= rs_mant[rs_query];
      rs_operand_exp  <= rs_exp[rs_query];
    end
  end

  assign rs_operand = {rs_operand_den, chunk_value};

  for (genvar i = 0; i < RS_LANES; i++) begin : g_rescale
    bsk_vu_rescale_lane u_lane (
        .clk   (clk),
        .value (rs_operand[i]),
        .mant  (rs_operand_mant),
        .expo  (rs_operand_exp),
        .result(rs_result[i])
    );
  end

  assign rescale_busy = rs_active || (|rs_valid);

  // ==========================================================================
  // Accumulator update
  // ==========================================================================

  logic                  rs_write;
  logic [QUERY_W-1:0]    rs_write_query;
  logic [CHUNK_W-1:0]    rs_write_chunk;
  logic [ BANK_W-1:0]    rs_write_bank;
  chunk_t                rs_write_data;

  // A MAC write and a read of the same word in one cycle return the old
  // word, so the last MAC write of each bank is kept and forwarded.
  logic [  BANKS-1:0]                forward_valid;
  logic [  BANKS-1:0][QUERY_W-1:0]   forward_addr;
  chunk_t                            forward_data [BANKS];
  chunk_t                            mac_sum      [BANKS];

  assign rs_write       = rs_valid[RS_LATENCY];
  assign rs_write_query = rs_pipe_query[RS_LATENCY];
  assign rs_write_chunk = rs_pipe_chunk[RS_LATENCY];
  assign rs_write_bank  = chunk_bank(head128_control, rs_write_query[0], rs_write_chunk);

  for (genvar i = 0; i < CHUNK_ELEMS; i++) begin : g_rescale_word
    assign rs_write_data[i] = rs_result[i];
  end

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      chunk_t current;
      int     group;
      if (forward_valid[k] && forward_addr[k] == m2_addr[k]) begin
        current = forward_data[k];
      end else if (m2_written[k]) begin
        current = bank_read_data[k];
      end else begin
        current = '0;
      end
      group = head128_chunk[k] ? k : (k & 1) + (m2_serves_b[k] ? 2 : 0);
      for (int i = 0; i < CHUNK_ELEMS; i++) begin
        mac_sum[k][i] = current[i] + ACC_W'($signed(m2_term[group*CHUNK_ELEMS+i]));
      end
    end
  end

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      bank_write[k]      = m2_valid && m2_read[k];
      bank_write_addr[k] = m2_addr[k];
      bank_write_data[k] = mac_sum[k];
      bank_read[k]       = mac_read[k];
      bank_read_addr[k]  = mac_serves_b[k] ? m1_query_b : m1_query_a;
      if (rs_write && rs_write_bank == BANK_W'(k)) begin
        bank_write[k]      = 1'b1;
        bank_write_addr[k] = rs_write_query;
        bank_write_data[k] = rs_write_data;
      end
      if (chunk_read && read_bank == BANK_W'(k)) begin
        bank_read[k]      = 1'b1;
        bank_read_addr[k] = read_query;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      forward_valid <= '0;
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        forward_valid[k] <= m2_valid && m2_read[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) begin
      if (m2_valid && m2_read[k]) begin
        forward_addr[k] <= m2_addr[k];
        forward_data[k] <= mac_sum[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < GROUP; q++) begin
      if (clear) begin
        den[q] <= '0;
      end else if (m2_valid && m2_query_a == QUERY_W'(q)) begin
        den[q] <= den[q] + DEN_W'(m2_den_a);
      end else if (m2_valid && m2_second && m2_query_b == QUERY_W'(q)) begin
        den[q] <= den[q] + DEN_W'(m2_den_b);
      end else if (rs_write && rs_write_query == QUERY_W'(q) && rs_write_chunk == '0) begin
        den[q] <= DEN_W'(rs_result[CHUNK_ELEMS]);
      end
    end
  end

  // ==========================================================================
  // Drain to writeback
  // ==========================================================================

  assign drain_final = (drain_query == last_query) && (drain_chunk == last_chunk);
  assign handshake   = acc_valid && acc_ready;
  assign load        = drain_active && (!acc_valid || acc_ready);
  assign drain_done  = handshake && acc_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_active <= 1'b0;
      drain_query  <= '0;
      drain_chunk  <= '0;
      acc_valid    <= 1'b0;
    end else begin
      if (drain_start) begin
        drain_active <= 1'b1;
        drain_query  <= '0;
        drain_chunk  <= '0;
      end else if (load) begin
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
      if (load) begin
        acc_valid <= 1'b1;
      end else if (handshake) begin
        acc_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      acc_query <= drain_query;
      acc_chunk <= drain_chunk;
      acc_last  <= drain_final;
      acc_den   <= den_value;
    end
  end

  assign acc_data = chunk_value;

endmodule
