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

  logic                   write;
  logic                   read;
  logic [     WORD_W-1:0] read_address;
  logic [     DATA_W-1:0] read_data;
  logic [STAGE_CODES-1:0] complete;

  assign write = active && beat_valid;

  bsk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RAM_WORDS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(word_address(beat_stage, beat_plane)),
      .wr_data(beat_data),
      .rd_en  (read),
      .rd_addr(read_address),
      .rd_data(read_data)
  );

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
  logic                            fill_valid;
  logic [PLANE_W-1:0]              fill_plane;
  logic                            fill_buf;
  logic [BUFFERS-1:0]              full;
  logic [BUFFERS-1:0][STAGE_W-1:0] stage_of;

  assign start         = !loading && complete[load_stage] && (buf_count < 2'(BUFFERS));
  assign read          = start || loading;
  assign read_plane    = loading ? load_plane : '0;
  assign read_address  = word_address(load_stage, read_plane);
  assign stage_release = read && (read_plane == LAST_PLANE);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      loading    <= 1'b0;
      load_plane <= '0;
      load_stage <= '0;
      complete   <= '0;
    end else begin
      if (stage_release) begin
        loading <= 1'b0;
        load_plane <= '0;
        load_stage <= (load_stage == STAGE_W'(V_STAGE_SECTORS - 1)) ? '0 : load_stage + STAGE_W'(1);
      end else if (read) begin
        loading    <= 1'b1;
        load_plane <= read_plane + PLANE_W'(1);
      end
      for (int s = 0; s < V_STAGE_SECTORS; s++) begin
        if (stage_release && load_stage == STAGE_W'(s)) begin
          complete[s] <= 1'b0;
        end else if (write && beat_plane == LAST_PLANE && beat_stage == STAGE_W'(s)) begin
          complete[s] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sector buffers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_valid <= 1'b0;
      buf_count  <= '0;
      buf_tail   <= 1'b0;
      buf_head   <= 1'b0;
      full       <= '0;
    end else begin
      fill_valid <= read;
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
        end else if (fill_valid && fill_plane == LAST_PLANE && fill_buf == 1'(b)) begin
          full[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      fill_plane <= read_plane;
      fill_buf   <= loading ? !buf_tail : buf_tail;
    end
    if (start) begin
      stage_of[buf_tail] <= load_stage;
    end
    if (fill_valid) begin
      sectors[fill_buf][fill_plane] <= read_data;
    end
  end

  assign buf_valid = full[buf_head];
  assign buf_stage = stage_of[buf_head];
  assign buf_index = buf_head;

endmodule
