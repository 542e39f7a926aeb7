// ============================================================================
// bsk_vu_stage.sv : value staging RAM, loader and sector buffers
// ============================================================================

module bsk_vu_stage
  import bsk_pkg::*;
  import bsk_vu_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       flush,
    input  logic                                       active,
    input  logic                                       beat_valid,
    input  logic [ DATA_W-1:0]                         beat_data,
    input  logic [STAGE_W-1:0]                         beat_stage,
    input  logic [PLANE_W-1:0]                         beat_plane,
    output logic                                       stage_release,
    output logic                                       buf_valid,
    output logic [STAGE_W-1:0]                         buf_stage,
    output logic                                       buf_index,
    input  logic                                       buf_pop,
    output logic [        1:0][PLANES-1:0][DATA_W-1:0] sectors
);

  localparam int unsigned WORD_W = $clog2(STAGE_WORDS);
  localparam int unsigned RAM_WORDS = 1 << WORD_W;
  localparam int unsigned BUFFERS = 2;
  localparam logic [PLANE_W-1:0] LAST_PLANE = PLANE_W'(PLANES - 1);

  function automatic logic [WORD_W-1:0] word_address(input logic [STAGE_W-1:0] stage,
                                                     input logic [PLANE_W-1:0] plane);
    return (WORD_W'(stage) << 3) + (WORD_W'(stage) << 2) + WORD_W'(plane);
  endfunction

  // ==========================================================================
  // Staging RAM and arrival
  // ==========================================================================

  // Both RAM ports are driven from registers. A beat is written a cycle after
  // it arrives, and a read leaves a cycle after the loader decides it.
  //
  // The RAM is built as rows of 64 words, each row as banks of two 64-bit
  // tiles. Every bank has its own address and enable registers, so that no
  // register drives the pins of more than two tiles. A read returns from the
  // row named by a one-hot select per 32 bits, taken from the pin row.
  localparam int unsigned TILE_WORDS = 64;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam int unsigned ROWS = RAM_WORDS / TILE_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned BANK_BITS = 128;
  localparam int unsigned BANKS = DATA_W / BANK_BITS;
  localparam int unsigned SLICE_BITS = 32;
  localparam int unsigned SLICES = DATA_W / SLICE_BITS;

  if (RAM_WORDS % TILE_WORDS != 0 || DATA_W % BANK_BITS != 0) begin : g_bad_ram
    $error("bsk_vu_stage: the staging RAM needs whole rows of 64 words and banks of 128 bits");
  end

  function automatic logic [ROW_W-1:0] word_row(input logic [WORD_W-1:0] address);
    return (ROWS > 1) ? ROW_W'(address >> TILE_ADDR_W) : '0;
  endfunction

  logic                   write;
  logic                   write_q;
  logic [     DATA_W-1:0] write_data_q;
  logic [    STAGE_W-1:0] write_stage_q;
  logic                   write_last_q;
  logic                   read;
  logic                   read_q;
  logic [     WORD_W-1:0] read_address;
  logic [     WORD_W-1:0] write_address;
  logic [      ROW_W-1:0] pin_row;
  logic [     DATA_W-1:0] read_data;
  logic [STAGE_CODES-1:0] complete;

  // dont_touch keeps the pin copies apart, and apart from the loader's own
  // registers of equal bits, which would load them
  (* dont_touch = "true" *) logic [ROWS-1:0][BANKS-1:0]                  write_enable_q;
  (* dont_touch = "true" *) logic [ROWS-1:0][BANKS-1:0][TILE_ADDR_W-1:0] write_address_q;
  (* dont_touch = "true" *) logic [ROWS-1:0][BANKS-1:0]                  read_enable_q;
  (* dont_touch = "true" *) logic [ROWS-1:0][BANKS-1:0][TILE_ADDR_W-1:0] read_address_q;
  (* dont_touch = "true" *) logic [SLICES-1:0][ROWS-1:0]                 data_select;
  (* dont_touch = "true" *) logic [PLANE_W-1:0]                          pin_plane;

  assign write         = active && beat_valid;
  assign write_address = word_address(beat_stage, beat_plane);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_q        <= 1'b0;
      read_q         <= 1'b0;
      write_enable_q <= '0;
      read_enable_q  <= '0;
    end else begin
      write_q <= write;
      read_q  <= read;
      for (int row = 0; row < ROWS; row++) begin
        write_enable_q[row] <= {BANKS{write && word_row(write_address) == ROW_W'(row)}};
        read_enable_q[row]  <= {BANKS{read && word_row(read_address) == ROW_W'(row)}};
      end
    end
  end

  always_ff @(posedge clk) begin
    write_address_q <= {(ROWS * BANKS) {TILE_ADDR_W'(write_address)}};
    read_address_q  <= {(ROWS * BANKS) {TILE_ADDR_W'(read_address)}};
    pin_row         <= word_row(read_address);
    write_data_q    <= beat_data;
    write_stage_q   <= beat_stage;
    write_last_q    <= beat_plane == LAST_PLANE;
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int row = 0; row < ROWS; row++) begin
          data_select[slice][row] <= pin_row == ROW_W'(row);
        end
      end
    end
  end

  logic [ROWS-1:0][DATA_W-1:0] row_data;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      bsk_ram_1r1w #(
          .WIDTH(BANK_BITS),
          .DEPTH(TILE_WORDS)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_enable_q[row][bank]),
          .wr_addr(write_address_q[row][bank]),
          .wr_data(write_data_q[bank*BANK_BITS+:BANK_BITS]),
          .rd_en  (read_enable_q[row][bank]),
          .rd_addr(read_address_q[row][bank]),
          .rd_data(row_data[row][bank*BANK_BITS+:BANK_BITS])
      );
    end
  end

  always_comb begin
    read_data = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int row = 0; row < ROWS; row++) begin
        read_data[slice*SLICE_BITS+:SLICE_BITS] = read_data[slice*SLICE_BITS+:SLICE_BITS]
            | (row_data[row][slice*SLICE_BITS+:SLICE_BITS] & {SLICE_BITS{data_select[slice][row]}});
      end
    end
  end

  // ==========================================================================
  // Loader
  // ==========================================================================

  logic                            loading;
  logic [PLANE_W-1:0]              load_plane;
  logic [STAGE_W-1:0]              load_stage;
  logic [        1:0]              buf_count;
  logic                            buf_tail;
  logic                            buf_head;
  logic                            start;
  logic [PLANE_W-1:0]              read_plane;
  logic                            read_last;
  logic                            read_buf;
  logic [STAGE_W-1:0]              pin_stage;
  logic                            pin_last;
  logic                            pin_buf;
  logic                            fill_valid;
  logic                            fill_last;
  logic                            fill_buf;
  logic [BUFFERS-1:0]              full;
  logic [BUFFERS-1:0][STAGE_W-1:0] stage_of;

  assign start         = !loading && complete[load_stage] && (buf_count < 2'(BUFFERS));
  assign read          = start || loading;
  assign read_plane    = loading ? load_plane : '0;
  assign read_address  = word_address(load_stage, read_plane);
  assign read_last     = read && (read_plane == LAST_PLANE);
  assign read_buf      = loading ? !buf_tail : buf_tail;

  // The sector returns to the intake when its last plane leaves the pins
  assign stage_release = read_q && pin_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      loading    <= 1'b0;
      load_plane <= '0;
      load_stage <= '0;
      complete   <= '0;
    end else begin
      if (read_last) begin
        loading <= 1'b0;
        load_plane <= '0;
        load_stage <= (load_stage == STAGE_W'(V_STAGE_SECTORS - 1)) ? '0 : load_stage + STAGE_W'(1);
      end else if (read) begin
        loading    <= 1'b1;
        load_plane <= read_plane + PLANE_W'(1);
      end
      for (int s = 0; s < V_STAGE_SECTORS; s++) begin
        if (stage_release && pin_stage == STAGE_W'(s)) begin
          complete[s] <= 1'b0;
        end else if (write_q && write_last_q && write_stage_q == STAGE_W'(s)) begin
          complete[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pin_stage <= load_stage;
    pin_last  <= read_last;
    pin_buf   <= read_buf;
    pin_plane <= read_plane;
  end

  // ==========================================================================
  // Sector buffers
  // ==========================================================================

  // One registered enable per buffer, plane and quarter of a plane, so that no
  // enable drives more than 128 flops
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_W = DATA_W / QUARTERS;

  (* dont_touch = "true" *) logic [BUFFERS-1:0][PLANES-1:0][QUARTERS-1:0] fill_enable;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_valid  <= 1'b0;
      fill_enable <= '0;
      buf_count   <= '0;
      buf_tail    <= 1'b0;
      buf_head    <= 1'b0;
      full        <= '0;
    end else begin
      fill_valid <= read_q;
      for (int b = 0; b < BUFFERS; b++) begin
        for (int k = 0; k < PLANES; k++) begin
          fill_enable[b][k] <= {QUARTERS{read_q && pin_buf == 1'(b) && pin_plane == PLANE_W'(k)}};
        end
      end
      if (start) begin
        buf_tail <= !buf_tail;
      end
      if (buf_pop) begin
        buf_head <= !buf_head;
      end
      buf_count <= buf_count + 2'(start) - 2'(buf_pop);
      for (int b = 0; b < BUFFERS; b++) begin
        if (buf_pop && buf_head == 1'(b)) begin
          full[b] <= 1'b0;
        end else if (fill_valid && fill_last && fill_buf == 1'(b)) begin
          full[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    fill_last <= pin_last;
    fill_buf  <= pin_buf;
    if (start) begin
      stage_of[buf_tail] <= load_stage;
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    for (genvar k = 0; k < PLANES; k++) begin : g_plane
      for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
        always_ff @(posedge clk) begin
          if (fill_enable[b][k][q]) begin
            sectors[b][k][q*QUARTER_W+:QUARTER_W] <= read_data[q*QUARTER_W+:QUARTER_W];
          end
        end
      end
    end
  end

  assign buf_valid = full[buf_head];
  assign buf_stage = stage_of[buf_head];
  assign buf_index = buf_head;

endmodule
