// ============================================================================
// bsk_tile_retire.sv : oldest tile's finished slots to retirement
// ============================================================================

module bsk_tile_retire
  import bsk_pkg::*;
  import bsk_fetch_pkg::*;
#(
    parameter int unsigned GROUP = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [2:0] sps,
    input logic [2:0] sector_shift,

    // Oldest open tile
    input logic                    ret_ready_tile,
    input logic [ OPEN_TILE_W-1:0] tile_head,
    input logic [TILE_SECTORS-1:0] tile_finished,
    input logic [  TILE_NUM_W-1:0] tile_number,
    input logic                    tile_last,

    // Walk slot RAM read port, shared with the slot release
    input  logic                   rel_rd_req,
    output logic                   rel_rd_grant,
    input  logic [SECTOR_ID_W-1:0] rel_rd_addr,
    output logic                   walk_rd_en,
    output logic [SECTOR_ID_W-1:0] walk_rd_addr,
    input  logic [SLOT_WORD_W-1:0] walk_rd_data,

    // Retirement
    output logic                   retire_valid,
    input  logic                   retire_ready,
    output logic [OPEN_TILE_W-1:0] retire_tile,
    output logic                   retire_slot_valid,
    output logic [  SB_SLOT_W-1:0] retire_slot,
    output logic [    TOKEN_W-1:0] retire_token_base,
    output logic                   retire_last,
    output logic                   retire_job_last,
    output logic                   retire_tile_done
);

  localparam int unsigned TPS = LANES / GROUP;
  localparam int unsigned TPS_SHIFT = $clog2(TPS);
  localparam int unsigned TILE_SEC_W = 6;

  // ==========================================================================
  // Finished slots of the oldest tile
  // ==========================================================================

  typedef enum logic [1:0] {
    RET_IDLE,
    RET_FIND,
    RET_READ,
    RET_SEND
  } retire_state_e;

  retire_state_e                    ret_state;
  logic          [TILE_SECTORS-1:0] ret_mask;
  logic          [  TILE_SEC_W-1:0] ret_lead;
  logic          [  TILE_SEC_W-1:0] ret_sector;
  logic                             ret_rd_req;
  logic                             ret_rd_grant;
  logic          [ SLOT_WORD_W-1:0] ret_word;
  logic          [             1:0] ret_part;
  logic                             ret_empty;
  logic                             ret_last_slot;
  logic                             walk_prefer_retire;
  logic          [             2:0] ret_sps;
  logic          [             2:0] ret_shift;

  // The head dimension is fixed for a job, and a tile retires long after its
  // query is loaded, so retirement takes the sector layout from registers.
  // No path then runs from the query port to the retire outputs.
  always_ff @(posedge clk) begin
    ret_sps   <= sps;
    ret_shift <= sector_shift;
  end

  always_comb begin
    ret_lead = '0;
    for (int i = TILE_SECTORS - 1; i >= 0; i--) begin
      if (ret_mask[i]) begin
        ret_lead = TILE_SEC_W'(i);
      end
    end
  end

  assign ret_rd_req = (ret_state == RET_FIND) && (ret_mask != '0);
  assign ret_rd_grant = ret_rd_req && (!rel_rd_req || walk_prefer_retire);
  assign rel_rd_grant = rel_rd_req && !ret_rd_grant;
  assign walk_rd_en = ret_rd_grant || rel_rd_grant;
  assign walk_rd_addr = ret_rd_grant ? {tile_head, ret_lead} : rel_rd_addr;

  assign ret_last_slot = (ret_part == 2'(ret_sps - 3'd1)) && (ret_mask == '0);
  assign retire_valid = (ret_state == RET_SEND) || ((ret_state == RET_FIND) && ret_empty);
  assign retire_tile = tile_head;
  assign retire_slot_valid = (ret_state == RET_SEND);
  assign retire_slot = ret_word[ret_part*SB_SLOT_W+:SB_SLOT_W];
  assign retire_token_base = TOKEN_W'({tile_number, ret_sector[5:4], 6'd0})
                           + (TOKEN_W'(ret_sector[3:0]) << ret_shift)
                           + (TOKEN_W'(ret_part) << TPS_SHIFT);
  assign retire_last = (ret_state == RET_SEND) ? ret_last_slot : 1'b1;
  assign retire_job_last = tile_last;
  assign retire_tile_done = retire_valid && retire_ready && retire_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ret_state          <= RET_IDLE;
      ret_mask           <= '0;
      ret_sector         <= '0;
      ret_word           <= '0;
      ret_part           <= '0;
      ret_empty          <= 1'b0;
      walk_prefer_retire <= 1'b0;
    end else begin
      if (ret_rd_req && rel_rd_req) begin
        walk_prefer_retire <= !walk_prefer_retire;
      end
      case (ret_state)
        RET_IDLE: begin
          if (ret_ready_tile) begin
            ret_state <= RET_FIND;
            ret_mask  <= tile_finished;
            ret_empty <= (tile_finished == '0);
          end
        end
        RET_FIND: begin
          if (ret_empty) begin
            if (retire_ready) begin
              ret_state <= RET_IDLE;
              ret_empty <= 1'b0;
            end
          end else if (ret_rd_grant) begin
            ret_state          <= RET_READ;
            ret_sector         <= ret_lead;
            ret_mask[ret_lead] <= 1'b0;
          end
        end
        RET_READ: begin
          ret_state <= RET_SEND;
          ret_word  <= walk_rd_data;
          ret_part  <= '0;
        end
        RET_SEND: begin
          if (retire_ready) begin
            ret_part <= ret_part + 2'd1;
            if (ret_part == 2'(ret_sps - 3'd1)) begin
              ret_state <= (ret_mask == '0) ? RET_IDLE : RET_FIND;
            end
          end
        end
        default: ret_state <= RET_IDLE;
      endcase
    end
  end

endmodule
