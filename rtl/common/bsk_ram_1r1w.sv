// ============================================================================
// bsk_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module bsk_ram_1r1w #(
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned DEPTH  = 128,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0]  wr_data,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data
);

  // Read data is registered, one cycle after rd_en. A read of the word written
  // in the same cycle returns the old word.

`ifdef BSK_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Arrays of at most 32 words take fakeregfile_32x46 tiles where that costs
  // less macro area than fakeregfile_64x64 tiles. Deeper arrays keep the
  // wide tiles, whose fewer address pins load the address less. Areas are the
  // Liberty figures in thousandths of a square micron.
  //
  // The platform's fakeregfile_128x64 is not used. Its abstract starts the M4
  // supply straps 24 nm from the pin column, where wide metal needs 72 nm, so
  // no wire can reach a third of its pins without a spacing violation. The
  // 64-word tile keeps 72 nm, and a 128-word array takes two rows of it.
  localparam int unsigned WIDE_AREA = 229324;
  localparam int unsigned SHALLOW_AREA = 82413;
  localparam int unsigned WIDE_TILES = ((DEPTH + 63) / 64) * ((WIDTH + 63) / 64);
  localparam int unsigned SHALLOW_TILES = ((DEPTH + 31) / 32) * ((WIDTH + 45) / 46);
  localparam bit SHALLOW = (DEPTH <= 32) && (SHALLOW_TILES * SHALLOW_AREA < WIDE_TILES * WIDE_AREA);

  if (USE_MACRO) begin : g_macro

    // ========================================================================
    // ASAP7 register-file tiles
    // ========================================================================

    localparam int unsigned MACRO_DEPTH  = SHALLOW ? 32 : 64;
    localparam int unsigned MACRO_WIDTH  = SHALLOW ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS         = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS      = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W     = COLUMNS * MACRO_WIDTH;

    logic [PADDED_W-1:0]               write_word;
    logic [ROWS-1:0][PADDED_W-1:0]     read_words;
    logic [ROW_W-1:0]                  write_row;
    logic [ROW_W-1:0]                  read_row;
    logic [ROW_W-1:0]                  read_row_q;

    assign write_word = PADDED_W'(wr_data);

    if (ROWS > 1) begin : g_rows
      assign write_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_ADDR_W-1:0] macro_write_addr;
        logic [MACRO_ADDR_W-1:0] macro_read_addr;
        logic                    macro_read;
        logic                    macro_write;

        assign macro_write_addr = MACRO_ADDR_W'(wr_addr);
        assign macro_read_addr  = MACRO_ADDR_W'(rd_addr);
        assign macro_read       = rd_en && (read_row == ROW_W'(row));
        assign macro_write      = wr_en && (write_row == ROW_W'(row));

        if (SHALLOW) begin : g_shallow
          fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (macro_read),
            .raddr_in (macro_read_addr),
            .rdata_out(read_words[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (macro_write),
            .waddr_in (macro_write_addr),
            .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_wide
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (macro_read),
            .raddr_in (macro_read_addr),
            .rdata_out(read_words[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (macro_write),
            .waddr_in (macro_write_addr),
            .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    if (ROWS > 1) begin : g_read_mux
      assign rd_data = WIDTH'(read_words[read_row_q]);
    end else begin : g_read_direct
      assign rd_data = WIDTH'(read_words[0]);
    end

  end else begin : g_array

    // ========================================================================
    // Behavioral array
    // ========================================================================

    logic [WIDTH-1:0] mem [DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end

endmodule
