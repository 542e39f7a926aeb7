// ============================================================================
// bsk_append_writer.sv : row-to-plane transpose and strobed sector writes
// ============================================================================

module bsk_append_writer
  import bsk_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ENTRY_W = $clog2(ENTRIES),
    parameter int unsigned BEAT_W = 3,
    parameter logic [WR_ID_W-1:0] WRITE_ID = WR_ID_W'(WR_IDS - 1)
) (
    input logic clk,
    input logic rst_n,

    // Packet ready for its writes
    input  logic               packet_valid,
    output logic               packet_ready,
    input  logic [ENTRY_W-1:0] packet_slot,
    input  logic               packet_h128,
    input  logic [        2:0] packet_position,
    input  logic [ ADDR_W-1:0] packet_key_addr,
    input  logic [ ADDR_W-1:0] packet_value_addr,
    input  logic [        3:0] packet_first_beats,

    // Packet buffer read port, data one cycle after the read
    output logic                      buffer_read,
    output logic [ENTRY_W+BEAT_W-1:0] buffer_addr,
    input  logic [        DATA_W-1:0] buffer_data,

    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output logic [WR_ID_W-1:0] m_axi_awid,
    output logic [ ADDR_W-1:0] m_axi_awaddr,
    output logic [  LEN_W-1:0] m_axi_awlen,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    output logic [ DATA_W-1:0] m_axi_wdata,
    output logic [ STRB_W-1:0] m_axi_wstrb,
    output logic               m_axi_wlast
);

  localparam int unsigned ELEMENT_BITS = 16;
  localparam int unsigned BEAT_ELEMENTS = DATA_W / ELEMENT_BITS;
  localparam int unsigned PLANE_LAST = PLANES - 1;
  localparam int unsigned PADDED_BITS = 16;

  typedef struct packed {
    logic              key;
    logic              h128;
    logic [2:0]        position;
    logic [ADDR_W-1:0] address;
    logic [3:0]        first_beats;
  } row_t;

  // ==========================================================================
  // Row buffers
  // ==========================================================================

  // Two rows alternate: one is loaded from the packet buffer while the other
  // is written out plane by plane.
  logic [        1:0]                          row_full;
  logic [        1:0]                          row_aw_done;
  logic [        1:0]                          row_w_done;
  row_t                                        row           [2];
  logic [        1:0][H_MAX-1:0][KEY_BITS-1:0] row_elements;

  // ==========================================================================
  // Loader
  // ==========================================================================

  logic                                        load_active;
  logic                                        load_key;
  logic                                        load_sel;
  logic [        1:0]                          load_beat;
  logic [        1:0]                          load_last;
  logic                                        load_issue;
  logic [ENTRY_W-1:0]                          load_slot;
  row_t                                        load_row;
  logic [ ADDR_W-1:0]                          load_key_addr;
  logic                                        fill_valid;
  logic                                        fill_sel;
  logic [        1:0]                          fill_beat;
  logic                                        fill_end;
  logic                                        load_accept;
  logic                                        load_row_end;
  logic [        1:0]                          row_capture;

  assign packet_ready = rst_n && !load_active;
  // A row still arriving from the buffer is not yet marked full, so the
  // loader does not start another row into the same buffer behind it.
  assign load_issue   = load_active && !row_full[load_sel]
                     && !(fill_valid && fill_end && (fill_sel == load_sel));
  assign buffer_read = load_issue;
  assign buffer_addr = {
    load_slot, load_key ? BEAT_W'(load_beat) : BEAT_W'(load_beat) + BEAT_W'(load_last) + BEAT_W'(1)
  };

  // Each loader register takes one select under its own enable, so that no
  // select of exclusive branches leaves an x default in the equivalence
  // reference. A packet is accepted only while the loader is idle, so it
  // never meets a buffer read.
  assign load_accept  = packet_valid && packet_ready;
  assign load_row_end = load_issue && (load_beat == load_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_active <= 1'b0;
      load_key    <= 1'b0;
      load_sel    <= 1'b0;
      load_beat   <= '0;
      load_last   <= '0;
      fill_valid  <= 1'b0;
      fill_sel    <= 1'b0;
      fill_beat   <= '0;
      fill_end    <= 1'b0;
      row_capture <= '0;
    end else begin
      fill_valid  <= load_issue;
      fill_sel    <= load_sel;
      fill_beat   <= load_beat;
      fill_end    <= load_row_end;
      row_capture <= {2{load_issue && (load_beat == '0)}} & {load_sel, !load_sel};
      if (load_accept || (load_row_end && load_key)) begin
        load_active <= load_accept;
      end
      if (load_accept || load_row_end) begin
        load_key <= !load_accept;
      end
      if (load_row_end) begin
        load_sel <= !load_sel;
      end
      if (load_accept || load_issue) begin
        load_beat <= (load_accept || load_row_end) ? 2'd0 : load_beat + 2'd1;
      end
      if (load_accept) begin
        load_last <= packet_h128 ? 2'd3 : 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_accept) begin
      load_slot            <= packet_slot;
      load_key_addr        <= packet_key_addr;
      load_row.h128        <= packet_h128;
      load_row.position    <= packet_position;
      load_row.first_beats <= packet_first_beats;
    end
    if (load_accept || load_row_end) begin
      load_row.key     <= !load_accept;
      load_row.address <= load_accept ? packet_value_addr : load_key_addr;
    end
  end

  // Row attributes are captured a cycle after the read of the row's first
  // beat, from a registered one-hot enable, which keeps the loader's row
  // select off the enables of the row registers. The loader's row cannot
  // change in between, because a first beat never ends a row.
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (row_capture[b]) begin
        row[b] <= load_row;
      end
    end
    if (fill_valid) begin
      for (int e = 0; e < BEAT_ELEMENTS; e++) begin
        row_elements[fill_sel][int'(fill_beat) * BEAT_ELEMENTS + e]
            <= buffer_data[e * ELEMENT_BITS +: KEY_BITS];
      end
    end
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================

  logic              aw_sel;
  logic [       3:0] aw_index;
  logic              aw_load;
  logic              aw_row_end;
  logic [ADDR_W-1:0] aw_next_addr;
  logic [ LEN_W-1:0] aw_next_len;

  always_comb begin
    aw_next_addr = row[aw_sel].address;
    aw_next_len  = '0;
    aw_row_end   = 1'b0;
    if (row[aw_sel].key) begin
      aw_next_addr = row[aw_sel].address + (ADDR_W'(aw_index) << (row[aw_sel].h128 ? 10 : 9));
      aw_row_end   = aw_index == 4'(PLANE_LAST);
    end else if (aw_index == '0) begin
      aw_next_len = LEN_W'(row[aw_sel].first_beats) - LEN_W'(1);
      aw_row_end  = row[aw_sel].first_beats == 4'(PLANES);
    end else begin
      aw_next_addr = row[aw_sel].address + (ADDR_W'(row[aw_sel].first_beats) << 6);
      aw_next_len  = LEN_W'(PLANES) - LEN_W'(row[aw_sel].first_beats) - LEN_W'(1);
      aw_row_end   = 1'b1;
    end
  end

  assign aw_load = row_full[aw_sel] && !row_aw_done[aw_sel] && (!m_axi_awvalid || m_axi_awready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      aw_sel        <= 1'b0;
      aw_index      <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
      if (aw_load) begin
        m_axi_awvalid <= 1'b1;
        aw_index      <= aw_index + 4'd1;
        if (aw_row_end) begin
          aw_index <= '0;
          aw_sel   <= !aw_sel;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi_awaddr <= aw_next_addr;
      m_axi_awlen  <= aw_next_len;
    end
  end

  assign m_axi_awid = WRITE_ID;

  // ==========================================================================
  // Data channel
  // ==========================================================================

  logic              w_sel;
  logic [       3:0] w_plane;
  logic              w_load;
  logic [ H_MAX-1:0] plane_bits;
  logic [DATA_W-1:0] next_data;
  logic [STRB_W-1:0] next_strb;
  logic              next_last;

  // Plane k holds bit 11 - k of every element. The element is padded to 16
  // bits so that the select covers every value of the 4-bit plane count.
  always_comb begin
    for (int h = 0; h < H_MAX; h++) begin
      logic [PADDED_BITS-1:0] element;
      element       = PADDED_BITS'(row_elements[w_sel][h]);
      plane_bits[h] = element[4'(PLANE_LAST)-w_plane];
    end
  end

  // The plane is repeated in every token position and only the token's own
  // bytes are strobed, which avoids a shifter on the data path.
  always_comb begin
    if (row[w_sel].h128) begin
      next_data = {(DATA_W / H_MAX) {plane_bits}};
      next_strb = STRB_W'({(H_MAX / 8) {1'b1}}) << (row[w_sel].position[1:0] * (H_MAX / 8));
    end else begin
      next_data = {(DATA_W / H_MIN) {plane_bits[H_MIN-1:0]}};
      next_strb = STRB_W'({(H_MIN / 8) {1'b1}}) << (row[w_sel].position * (H_MIN / 8));
    end
    next_last = row[w_sel].key || (w_plane == row[w_sel].first_beats - 4'd1)
             || (w_plane == 4'(PLANE_LAST));
  end

  assign w_load = row_full[w_sel] && !row_w_done[w_sel] && (!m_axi_wvalid || m_axi_wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      w_sel        <= 1'b0;
      w_plane      <= '0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
      end
      if (w_load) begin
        m_axi_wvalid <= 1'b1;
        w_plane      <= w_plane + 4'd1;
        if (w_plane == 4'(PLANE_LAST)) begin
          w_plane <= '0;
          w_sel   <= !w_sel;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      m_axi_wdata <= next_data;
      m_axi_wstrb <= next_strb;
      m_axi_wlast <= next_last;
    end
  end

  // ==========================================================================
  // Row state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_full    <= '0;
      row_aw_done <= '0;
      row_w_done  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        logic aw_finish;
        logic w_finish;
        aw_finish = aw_load && aw_row_end && (aw_sel == b[0]);
        w_finish  = w_load && (w_plane == 4'(PLANE_LAST)) && (w_sel == b[0]);
        if (fill_valid && fill_end && (fill_sel == b[0])) begin
          row_full[b] <= 1'b1;
        end
        if (aw_finish) begin
          row_aw_done[b] <= 1'b1;
        end
        if (w_finish) begin
          row_w_done[b] <= 1'b1;
        end
        if ((row_aw_done[b] || aw_finish) && (row_w_done[b] || w_finish)) begin
          row_full[b]    <= 1'b0;
          row_aw_done[b] <= 1'b0;
          row_w_done[b]  <= 1'b0;
        end
      end
    end
  end

endmodule
