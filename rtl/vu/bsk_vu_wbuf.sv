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

  // The RAM is split by width into slices of whole 64-bit tiles, each with its
  // own read and write pointer, so that no pointer drives more than one
  // slice's address pins.
  localparam int unsigned TILE_W = 64;
  localparam int unsigned SLICE_W = ((WIDTH + 3) / 4 + TILE_W - 1) / TILE_W * TILE_W;
  localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  (* dont_touch = "true" *) logic [SLICES-1:0][PTR_W-1:0] write_ptr;
  (* dont_touch = "true" *) logic [SLICES-1:0][PTR_W-1:0] read_ptr;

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

    bsk_ram_1r1w #(
        .WIDTH(COUNT),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push),
        .wr_addr(write_ptr[slice]),
        .wr_data(push_data[FIRST+:COUNT]),
        .rd_en  (read),
        .rd_addr(read_ptr[slice]),
        .rd_data(head_data[FIRST+:COUNT])
    );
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
        if (push) begin
          write_ptr[slice] <= (write_ptr[slice] == PTR_W'(DEPTH - 1)) ? '0 :
              write_ptr[slice] + PTR_W'(1);
        end
        if (read) begin
          read_ptr[slice] <= (read_ptr[slice] == PTR_W'(DEPTH - 1)) ? '0 :
              read_ptr[slice] + PTR_W'(1);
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

endmodule
