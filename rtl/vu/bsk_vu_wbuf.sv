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

  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] total;
  logic [COUNT_W-1:0] unread;
  logic               read;

  // The RAM output register holds the head entry, so a read is issued only
  // when the head is empty or leaves in this cycle.
  assign read  = (unread != '0) && (!head_valid || pop);
  assign space = total < COUNT_W'(DEPTH);

  bsk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_ptr),
      .wr_data(push_data),
      .rd_en  (read),
      .rd_addr(read_ptr),
      .rd_data(head_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      total      <= '0;
      unread     <= '0;
      head_valid <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + PTR_W'(1);
      end
      if (read) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + PTR_W'(1);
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
