// ============================================================================
// bsk_slot_release.sv : slots of dead sectors back to the scoreboard
// ============================================================================

module bsk_slot_release
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [2:0] sps,

    // Dead sectors of completed runs: tile, page, first sector and mask
    input  logic                                             rel_push,
    input  logic [OPEN_TILE_W+2+4+SECTORS_PER_PLANE_MAX-1:0] rel_entry,
    output logic                                             release_room,

    // Shared read port of the walk slot RAM
    output logic                   rel_rd_req,
    input  logic                   rel_rd_grant,
    output logic [SECTOR_ID_W-1:0] rel_rd_addr,
    input  logic [SLOT_WORD_W-1:0] walk_rd_data,

    // Scoreboard slot release
    output logic                 slot_release_valid,
    output logic [SB_SLOT_W-1:0] slot_release_slot,

    output logic busy
);

  localparam int unsigned REL_DEPTH = 16;
  localparam int unsigned REL_PTR_W = 4;
  localparam int unsigned REL_WORDS = 2;

  // ==========================================================================
  // Dead sector queue
  // ==========================================================================

  logic [REL_DEPTH-1:0][OPEN_TILE_W+2+4+SECTORS_PER_PLANE_MAX-1:0] rel_fifo;
  logic [REL_PTR_W-1:0]                                            rel_wr_ptr;
  logic [REL_PTR_W-1:0]                                            rel_rd_ptr;
  logic [  REL_PTR_W:0]                                            rel_count;
  logic                                                            rel_pop;

  assign release_room = (rel_count < (REL_PTR_W + 1)'(REL_DEPTH));

  logic [OPEN_TILE_W+2+4+SECTORS_PER_PLANE_MAX-1:0]                  rel_head;
  logic [                SECTORS_PER_PLANE_MAX-1:0]                  rel_mask;
  logic [                          OPEN_TILE_W+1:0]                  rel_tile_page;
  logic [                                      3:0]                  rel_first;
  logic [                                      3:0]                  rel_lead;
  logic                                                              rel_word_load;
  logic [                            REL_WORDS-1:0][SLOT_WORD_W-1:0] rel_words;
  logic [                                      1:0]                  rel_word_count;
  logic                                                              rel_word_wr;
  logic                                                              rel_word_rd;
  logic [                                      1:0]                  rel_part;
  logic                                                              rel_word_done;

  assign rel_head = rel_fifo[rel_rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rel_wr_ptr <= '0;
      rel_rd_ptr <= '0;
      rel_count  <= '0;
    end else begin
      if (rel_push) begin
        rel_wr_ptr <= rel_wr_ptr + 1'b1;
      end
      if (rel_pop) begin
        rel_rd_ptr <= rel_rd_ptr + 1'b1;
      end
      rel_count <= rel_count + (REL_PTR_W + 1)'(rel_push) - (REL_PTR_W + 1)'(rel_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rel_push) begin
      rel_fifo[rel_wr_ptr] <= rel_entry;
    end
  end

  always_comb begin
    rel_lead = '0;
    for (int i = SECTORS_PER_PLANE_MAX - 1; i >= 0; i--) begin
      if (rel_mask[i]) begin
        rel_lead = 4'(i);
      end
    end
  end

  // ==========================================================================
  // Slot walk
  // ==========================================================================

  // Dead sectors are read one a cycle while the word queue has room, and
  // their slots leave one a cycle from the oldest word
  assign rel_pop = (rel_mask == '0) && (rel_count != '0);
  assign rel_rd_req    = (rel_mask != '0)
                      && ((rel_word_count + 2'(rel_word_load) - 2'(rel_word_done)) < 2'(REL_WORDS));
  assign rel_word_done = (rel_word_count != '0) && (rel_part == 2'(sps - 3'd1));

  assign slot_release_valid = (rel_word_count != '0);
  assign slot_release_slot = rel_words[rel_word_rd][rel_part*SB_SLOT_W+:SB_SLOT_W];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rel_mask       <= '0;
      rel_tile_page  <= '0;
      rel_first      <= '0;
      rel_word_load  <= 1'b0;
      rel_word_count <= '0;
      rel_word_wr    <= 1'b0;
      rel_word_rd    <= 1'b0;
      rel_part       <= '0;
    end else begin
      rel_word_load <= rel_rd_grant;
      if (rel_pop) begin
        rel_tile_page <= rel_head[OPEN_TILE_W+2+4+SECTORS_PER_PLANE_MAX-1-:OPEN_TILE_W+2];
        rel_first     <= rel_head[SECTORS_PER_PLANE_MAX+:4];
        rel_mask      <= rel_head[SECTORS_PER_PLANE_MAX-1:0];
      end
      if (rel_rd_grant) begin
        rel_mask[rel_lead] <= 1'b0;
      end
      if (rel_word_load) begin
        rel_word_wr <= !rel_word_wr;
      end
      if (rel_word_count != '0) begin
        rel_part <= rel_part + 2'd1;
      end
      if (rel_word_done) begin
        rel_part    <= '0;
        rel_word_rd <= !rel_word_rd;
      end
      rel_word_count <= rel_word_count + 2'(rel_word_load) - 2'(rel_word_done);
    end
  end

  always_ff @(posedge clk) begin
    if (rel_word_load) begin
      rel_words[rel_word_wr] <= walk_rd_data;
    end
  end

  assign rel_rd_addr = {rel_tile_page, rel_first + rel_lead};

  // Releases may still be walking after the last tile retires
  assign busy = (rel_count != '0) || (rel_mask != '0) || rel_word_load || (rel_word_count != '0);

endmodule
