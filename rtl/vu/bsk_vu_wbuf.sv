// ============================================================================
// bsk_vu_wbuf.sv : weight record buffer in RAM, in order
// ============================================================================

module bsk_vu_wbuf #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 132
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             space,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // The RAM is split by width into slices of whole 64-bit tiles and by depth
  // into rows of 64 words. Every slice and row has its own read and write
  // pointer, so that no pointer drives the address pins of more than one
  // row of one slice. The head entry is picked from its row by a one-hot
  // select per tile column.
  localparam int unsigned TILE_W = 64;
  localparam int unsigned ROW_WORDS = 64;
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_WORDS);
  localparam int unsigned ROWS = DEPTH / ROW_WORDS;
  localparam int unsigned SLICE_W = ((WIDTH + 3) / 4 + TILE_W - 1) / TILE_W * TILE_W;
  localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam int unsigned COLUMNS = SLICE_W / TILE_W;

  if (DEPTH % ROW_WORDS != 0) begin : g_bad_depth
    $error("bsk_vu_wbuf: DEPTH must be whole rows of 64 words");
  end

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  function automatic logic in_row(input logic [PTR_W-1:0] ptr, input logic [PTR_W-1:0] row);
    return (ROWS == 1) || ((ptr >> ROW_ADDR_W) == row);
  endfunction

  (* dont_touch = "true" *) logic [SLICES-1:0][ROWS-1:0][PTR_W-1:0]   write_ptr;
  (* dont_touch = "true" *) logic [SLICES-1:0][ROWS-1:0][PTR_W-1:0]   read_ptr;
  (* dont_touch = "true" *) logic [SLICES-1:0][ROWS-1:0][COLUMNS-1:0] head_row;

  logic [COUNT_W-1:0] total;
  logic [COUNT_W-1:0] unread;
  logic               read;

  // The RAM output register holds the head entry, so a read is issued only
  // when the head is empty or leaves in this cycle.
  assign read  = (unread != '0) && (!head_valid || pop);
  assign space = total < COUNT_W'(DEPTH);

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    localparam int unsigned FIRST = slice * SLICE_W;
    localparam int unsigned COUNT = (slice == SLICES - 1) ? WIDTH - FIRST : SLICE_W;

    logic [ROWS-1:0][COUNT-1:0] row_data;
    logic [     COUNT-1:0]      picked;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      bsk_ram_1r1w #(
          .WIDTH(COUNT),
          .DEPTH(ROW_WORDS)
      ) u_ram (
          .clk    (clk),
          .wr_en  (push && in_row(write_ptr[slice][row], PTR_W'(row))),
          .wr_addr(ROW_ADDR_W'(write_ptr[slice][row])),
          .wr_data(push_data[FIRST+:COUNT]),
          .rd_en  (read && in_row(read_ptr[slice][row], PTR_W'(row))),
          .rd_addr(ROW_ADDR_W'(read_ptr[slice][row])),
          .rd_data(row_data[row])
      );
    end

    always_comb begin
      picked = '0;
      for (int row = 0; row < ROWS; row++) begin
        for (int bit_index = 0; bit_index < COUNT; bit_index++) begin
          picked[bit_index] = picked[bit_index]
              || (row_data[row][bit_index] && head_row[slice][row][bit_index/TILE_W]);
        end
      end
    end

    assign head_data[FIRST+:COUNT] = picked;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      total      <= '0;
      unread     <= '0;
      head_valid <= 1'b0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int row = 0; row < ROWS; row++) begin
          if (push) begin
            write_ptr[slice][row] <= next_ptr(write_ptr[slice][row]);
          end
          if (read) begin
            read_ptr[slice][row] <= next_ptr(read_ptr[slice][row]);
          end
        end
      end
      if (read) begin
        head_valid <= 1'b1;
      end else if (pop) begin
        head_valid <= 1'b0;
      end
      total  <= total + COUNT_W'(push) - COUNT_W'(pop);
      unread <= unread + COUNT_W'(push) - COUNT_W'(read);
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int row = 0; row < ROWS; row++) begin
          head_row[slice][row] <= {COLUMNS{in_row(read_ptr[slice][row], PTR_W'(row))}};
        end
      end
    end
  end

endmodule
