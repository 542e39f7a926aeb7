// ============================================================================
// bsk_vu_acc.sv : accumulator banks with registered ports
// ============================================================================

module bsk_vu_acc
  import bsk_pkg::*;
  import bsk_vu_pkg::*;
#(
    parameter int unsigned GROUP   = 8,
    parameter int unsigned QUERY_W = $clog2(GROUP),
    parameter int unsigned BANKS   = 4,
    parameter int unsigned BANK_W  = $clog2(BANKS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,

    // MAC reads, one cycle ahead of the RAM pins, and the terms that are
    // added two cycles after the read
    input logic        [BANKS-1:0]                                 mac_read,
    input logic        [BANKS-1:0][    QUERY_W-1:0]                mac_addr,
    input logic signed [BANKS-1:0][CHUNK_ELEMS-1:0][CONTRIB_W-1:0] mac_term,

    // Chunk reads of the rescale and the drain
    input  logic                     chunk_read,
    input  logic       [ BANK_W-1:0] chunk_bank,
    input  logic       [QUERY_W-1:0] chunk_query,
    output acc_chunk_t               chunk_value,

    // Rescale writes, announced one cycle ahead of their data
    input logic                     rescale_next,
    input logic       [ BANK_W-1:0] rescale_bank,
    input logic       [QUERY_W-1:0] rescale_query,
    input acc_chunk_t               rescale_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Each bank is split into three RAMs of at most 11 elements, and each RAM
  // gets its own registered address, enable and write data. Narrower RAMs
  // would fall under the wrapper's macro threshold at 8 words and become
  // flip-flops. Three slices keep the 41 tiles of a bank.
  localparam int unsigned SLICES = 3;
  localparam int unsigned SLICE_ELEMS = (CHUNK_ELEMS + SLICES - 1) / SLICES;

  function automatic int unsigned slice_first(input int unsigned slice);
    return slice * SLICE_ELEMS;
  endfunction

  function automatic int unsigned slice_count(input int unsigned slice);
    return (slice == SLICES - 1) ? CHUNK_ELEMS - slice_first(slice) : SLICE_ELEMS;
  endfunction

  // ==========================================================================
  // Request registers
  // ==========================================================================

  // Copies per slice drive the RAM pins. dont_touch keeps synthesis from
  // merging them.
  (* dont_touch = "true" *) logic [BANKS-1:0][SLICES-1:0]              read_enable_q;
  (* dont_touch = "true" *) logic [BANKS-1:0][SLICES-1:0][QUERY_W-1:0] read_addr_q;
  (* dont_touch = "true" *) logic [BANKS-1:0][SLICES-1:0]              write_enable_q;
  (* dont_touch = "true" *) logic [BANKS-1:0][SLICES-1:0][QUERY_W-1:0] write_addr_q;

  // The compare keeps its own copy of the MAC read, apart from the pin copies
  (* dont_touch = "true" *) logic [BANKS-1:0]              pin_mac;
  (* dont_touch = "true" *) logic [BANKS-1:0][QUERY_W-1:0] pin_addr;

  logic [  BANKS-1:0]              bank_read;
  logic [  BANKS-1:0][QUERY_W-1:0] bank_read_addr;
  logic                            pin_chunk_read;
  logic [ BANK_W-1:0]              pin_chunk_bank;
  logic [QUERY_W-1:0]              pin_chunk_query;

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      bank_read[k]      = mac_read[k] || (chunk_read && chunk_bank == BANK_W'(k));
      bank_read_addr[k] = chunk_read ? chunk_query : mac_addr[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_enable_q  <= '0;
      pin_mac        <= '0;
      pin_chunk_read <= 1'b0;
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        read_enable_q[k] <= {SLICES{bank_read[k]}};
      end
      pin_mac <= mac_read;
      pin_chunk_read <= chunk_read;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) begin
      read_addr_q[k] <= {SLICES{bank_read_addr[k]}};
    end
    pin_addr        <= bank_read_addr;
    pin_chunk_bank  <= chunk_bank;
    pin_chunk_query <= chunk_query;
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  acc_chunk_t                        bank_data [BANKS];
  acc_chunk_t                        write_data[BANKS];
  logic       [BANKS-1:0][GROUP-1:0] written;

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      localparam int unsigned FIRST = slice_first(s);
      localparam int unsigned COUNT = slice_count(s);

      logic [COUNT*ACC_W-1:0] read_word;

      bsk_ram_1r1w #(
          .WIDTH(COUNT * ACC_W),
          .DEPTH(GROUP)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_enable_q[k][s]),
          .wr_addr(write_addr_q[k][s]),
          .wr_data(write_data[k][FIRST+:COUNT]),
          .rd_en  (read_enable_q[k][s]),
          .rd_addr(read_addr_q[k][s]),
          .rd_data(read_word)
      );

      assign bank_data[k][FIRST+:COUNT] = read_word;
    end
  end

  // ==========================================================================
  // Forwarding compare
  // ==========================================================================

  // A word is written two cycles after its read, so the two pairs before a
  // read can still hold newer sums than the RAM. The nearer of the two takes
  // precedence, and the compare is made in the pin cycle so that only
  // registered selects reach the sums.
  logic [BANKS-1:0]              sum_valid;
  logic [BANKS-1:0][QUERY_W-1:0] sum_addr;
  logic [BANKS-1:0]              near_valid;
  logic [BANKS-1:0][QUERY_W-1:0] near_addr;
  logic [BANKS-1:0]              take_near;
  logic [BANKS-1:0]              take_far;
  logic [BANKS-1:0]              take_ram;

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      take_near[k] = pin_mac[k] && sum_valid[k] && sum_addr[k] == pin_addr[k];
      take_far[k] = pin_mac[k] && !take_near[k] && near_valid[k]
          && near_addr[k] == pin_addr[k];
      take_ram[k] = pin_mac[k] && !take_near[k] && !take_far[k] && written[k][pin_addr[k]];
    end
  end

  // One copy of each select per part of an element, at most 15 bits
  localparam int unsigned PART_W = 15;
  localparam int unsigned PARTS = (ACC_W + PART_W - 1) / PART_W;

  (* dont_touch = "true" *) logic [BANKS-1:0][CHUNK_ELEMS-1:0][PARTS-1:0] select_near;
  (* dont_touch = "true" *) logic [BANKS-1:0][CHUNK_ELEMS-1:0][PARTS-1:0] select_far;
  (* dont_touch = "true" *) logic [BANKS-1:0][CHUNK_ELEMS-1:0][PARTS-1:0] select_ram;
  (* dont_touch = "true" *) logic [BANKS-1:0][CHUNK_ELEMS-1:0][PARTS-1:0] select_rescale;

  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) begin
      select_near[k]    <= {(CHUNK_ELEMS * PARTS) {take_near[k]}};
      select_far[k]     <= {(CHUNK_ELEMS * PARTS) {take_far[k]}};
      select_ram[k]     <= {(CHUNK_ELEMS * PARTS) {take_ram[k]}};
      select_rescale[k] <= {(CHUNK_ELEMS * PARTS) {rescale_next && rescale_bank == BANK_W'(k)}};
    end
  end

  // ==========================================================================
  // Accumulate and write
  // ==========================================================================

  logic       [  BANKS-1:0] rescale_here;
  logic       [QUERY_W-1:0] rescale_addr;
  acc_chunk_t               near_data    [BANKS];
  acc_chunk_t               far_data     [BANKS];
  acc_chunk_t               sum          [BANKS];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid    <= '0;
      near_valid   <= '0;
      rescale_here <= '0;
    end else begin
      sum_valid  <= pin_mac;
      near_valid <= sum_valid;
      for (int k = 0; k < BANKS; k++) begin
        rescale_here[k] <= rescale_next && rescale_bank == BANK_W'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_addr     <= pin_addr;
    near_addr    <= sum_addr;
    rescale_addr <= rescale_query;
  end

  // A rescaled chunk enters the sum beside the stored word, with the term
  // held at zero, so that no multiplexer follows the adder
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      for (int e = 0; e < CHUNK_ELEMS; e++) begin
        logic signed [ACC_W-1:0] current;
        logic signed [ACC_W-1:0] term;
        term = ACC_W'($signed(mac_term[k][e]));
        for (int b = 0; b < ACC_W; b++) begin
          current[b] = (near_data[k][e][b] && select_near[k][e][b/PART_W])
                    || (far_data[k][e][b] && select_far[k][e][b/PART_W])
                    || (bank_data[k][e][b] && select_ram[k][e][b/PART_W])
                    || (rescale_data[e][b] && select_rescale[k][e][b/PART_W]);
          term[b] = term[b] && !select_rescale[k][e][b/PART_W];
        end
        sum[k][e] = current + term;
      end
    end
  end

  // The write data register is also the nearer forwarding register, and the
  // farther one is its copy a cycle later. Both load every cycle, and the
  // valid bits tell which cycles count.
  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) begin
      near_data[k] <= sum[k];
      far_data[k]  <= near_data[k];
    end
  end

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      write_data[k] = near_data[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_enable_q <= '0;
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        write_enable_q[k] <= {SLICES{sum_valid[k] || rescale_here[k]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) begin
      write_addr_q[k] <= {SLICES{rescale_here[k] ? rescale_addr : sum_addr[k]}};
    end
  end

  // A word reads as zero until it is written in the job, which stands in for
  // clearing the RAM. The bit is set when the write is decided, a cycle
  // before it reaches the pins, and the farther forwarding register covers
  // that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      written <= '0;
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        if (sum_valid[k]) begin
          written[k][sum_addr[k]] <= 1'b1;
        end
        if (rescale_here[k]) begin
          written[k][rescale_addr] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Chunk read
  // ==========================================================================

  // The bank's read register holds the chunk until the next read. A one-hot
  // bank select per element, cleared for a word not yet written, picks it.
  (* dont_touch = "true" *) logic [CHUNK_ELEMS-1:0][BANKS-1:0] select_chunk;

  always_ff @(posedge clk) begin
    if (pin_chunk_read) begin
      for (int e = 0; e < CHUNK_ELEMS; e++) begin
        for (int k = 0; k < BANKS; k++) begin
          select_chunk[e][k] <= pin_chunk_bank == BANK_W'(k) && written[k][pin_chunk_query];
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < CHUNK_ELEMS; e++) begin
      chunk_value[e] = '0;
      for (int k = 0; k < BANKS; k++) begin
        chunk_value[e] = chunk_value[e] | (bank_data[k][e] & {ACC_W{select_chunk[e][k]}});
      end
    end
  end

endmodule
