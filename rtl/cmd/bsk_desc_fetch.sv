// ============================================================================
// bsk_desc_fetch.sv : descriptor fetch, field checks and buffer
// ============================================================================

module bsk_desc_fetch
  import bsk_pkg::*;
#(
    parameter int unsigned BUILD = 0
) (
    input logic clk,
    input logic rst_n,

    // Fetch start
    input  logic               start_valid,
    input  logic [QUEUE_W-1:0] start_queue,
    input  logic [ ADDR_W-1:0] sq_base    [QUEUES],
    input  logic [       31:0] sq_head    [QUEUES],
    output logic               idle,

    bsk_rd_if.client desc_rd,

    input logic [QUEUES-1:0] abort_pend,
    input logic [QUEUES-1:0] quiesce_pend,
    input logic              qrec_free,

    // Outcome, one cycle
    output logic                  end_valid,
    output logic    [QUEUE_W-1:0] end_queue,
    output logic                  end_error,
    output logic                  end_drop,
    output logic                  end_record,
    output logic                  end_park,
    output status_e               end_status,
    output logic    [       31:0] end_tag,
    output logic                  end_fence_en,
    output logic    [       31:0] end_fence,

    // Descriptor read fault
    output logic       fault_valid,
    output fault_rec_t fault_rec,
    input  logic       fault_ready,

    // Buffer read port, word {queue, beat}
    input  logic              buf_rd_en,
    input  logic [ QUEUE_W:0] buf_rd_addr,
    output logic [DATA_W-1:0] buf_rd_data
);

  localparam int unsigned GROUP = build_group(BUILD);
  localparam int unsigned DESC_BEATS = 2;
  localparam logic [31:0] CONTEXT_MAX = 32'(MAX_CONTEXT);
  localparam logic [7:0] CLUSTER_NONE = 8'hFF;

  // Ring indices stay below the largest ring of 65,536 entries
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned SLOT_LSB = 7;
  localparam int unsigned BASE_W = ADDR_W - SLOT_LSB;

  typedef enum logic [2:0] {
    F_IDLE,
    F_ADDR,
    F_REQ,
    F_DATA,
    F_CHECK,
    F_END
  } fetch_state_e;

  fetch_state_e                 state;
  logic         [  QUEUE_W-1:0] queue;
  logic         [   ADDR_W-1:0] addr;
  logic                         beat;
  logic                         read_error;
  logic         [   ADDR_W-1:0] error_addr;

  // One-hot copy of the granted queue
  logic         [   QUEUES-1:0] queue_select;
  logic         [   BASE_W-1:0] base_chosen;
  logic         [  INDEX_W-1:0] head_chosen;

  // Beat 0 fields and checks
  logic         [         31:0] tag;
  logic         [         31:0] context_length;
  logic         [         31:0] bt_length;
  logic                         fence_en;
  logic         [         31:0] fence_count;
  logic                         head_dim_ok;
  logic                         group_ok;
  logic                         context_ok;
  logic                         align_ok;
  logic         [GROUP_MAX-1:0] slot_used;

  // Beat 1 checks
  logic         [GROUP_MAX-1:0] position_ok;
  logic                         bt_ok;
  logic                         check_ok;

  desc_beat0_t                  beat0;
  desc_beat1_t                  beat1;
  logic         [         32:0] pages_needed;

  // Registered response
  logic                         rsp_valid;
  logic                         rsp_last;
  logic                         rsp_err;
  logic         [   DATA_W-1:0] rsp_data;

  assign beat0             = desc_beat0_t'(rsp_data);
  assign beat1             = desc_beat1_t'(rsp_data);

  assign idle              = (state == F_IDLE);
  assign desc_rd.req_valid = state == F_REQ;
  assign desc_rd.req_addr  = addr;
  assign desc_rd.req_beats = 9'(DESC_BEATS);
  assign desc_rd.req_tag   = '0;

  assign pages_needed      = ({1'b0, context_length} + 33'd63) >> 6;

  // ==========================================================================
  // Descriptor address
  // ==========================================================================

  // The select is loaded in every idle cycle and not only at the start, so
  // that synthesis keeps it apart from the queue register and its loads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_select <= '0;
    end else if (state == F_IDLE) begin
      for (int q = 0; q < QUEUES; q++) begin
        queue_select[q] <= start_queue == QUEUE_W'(q);
      end
    end
  end

  always_comb begin
    base_chosen = '0;
    head_chosen = '0;
    for (int q = 0; q < QUEUES; q++) begin
      base_chosen |= sq_base[q][ADDR_W-1:SLOT_LSB] & {BASE_W{queue_select[q]}};
      head_chosen |= sq_head[q][INDEX_W-1:0] & {INDEX_W{queue_select[q]}};
    end
  end

  // ==========================================================================
  // Response register
  // ==========================================================================

  // The read port's response is decoded from its reorder buffer in the same
  // cycle, so it is registered before it reaches the wide loads below. Data,
  // last and error are copied every cycle and only the valid is reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= desc_rd.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp_last <= desc_rd.rsp_last;
    rsp_err  <= desc_rd.rsp_err;
    rsp_data <= desc_rd.rsp_data;
  end

  // ==========================================================================
  // Fetch sequence
  // ==========================================================================

  logic next_data;
  logic next_beat;
  logic next_read_error;

  assign next_data       = (state == F_REQ && desc_rd.req_ready)
                        || (state == F_DATA && !(rsp_valid && rsp_last));
  assign next_beat       = !(state == F_IDLE && start_valid)
                        && (beat || (state == F_DATA && rsp_valid));
  assign next_read_error = !(state == F_IDLE && start_valid)
                        && (read_error || (state == F_DATA && rsp_valid && rsp_err));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= F_IDLE;
      queue      <= '0;
      addr       <= '0;
      beat       <= 1'b0;
      read_error <= 1'b0;
    end else begin
      case (state)
        F_IDLE: begin
          if (start_valid) begin
            state <= F_ADDR;
            queue <= start_queue;
          end
        end

        F_ADDR: begin
          state <= F_REQ;
          addr  <= {base_chosen + BASE_W'(head_chosen), SLOT_LSB'(0)};
        end

        F_REQ: begin
          if (desc_rd.req_ready) begin
            state <= F_DATA;
          end
        end

        F_DATA: begin
          if (rsp_valid && rsp_last) begin
            state <= F_CHECK;
          end
        end

        F_CHECK: begin
          state <= F_END;
        end

        F_END: begin
          if (end_valid) begin
            state <= F_IDLE;
          end
        end

        default: state <= F_IDLE;
      endcase

      // The beat and error flags are kept out of the state case, whose
      // exclusive branches would make a select with an x default in the
      // equivalence reference
      beat       <= next_beat;
      read_error <= next_read_error;
    end
  end

  // ==========================================================================
  // Beat captures
  // ==========================================================================

  // The load enables of the beat fields are decoded a cycle ahead, from the
  // response as it enters its register and from the next state, and each
  // field group has its own copy. This keeps the state decode and the
  // response valid off the wide enables.
  localparam int unsigned CAPTURE_COPIES = 4;

  (* dont_touch = "true" *) logic [CAPTURE_COPIES-1:0] capture_beat0;
  (* dont_touch = "true" *) logic                      capture_beat1;
  (* dont_touch = "true" *) logic                      capture_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_beat0 <= '0;
      capture_beat1 <= 1'b0;
      capture_error <= 1'b0;
    end else begin
      capture_beat0 <= {CAPTURE_COPIES{desc_rd.rsp_valid && next_data && !next_beat}};
      capture_beat1 <= desc_rd.rsp_valid && next_data && next_beat;
      capture_error <= desc_rd.rsp_valid && desc_rd.rsp_err && next_data && !next_read_error;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_addr     <= '0;
      tag            <= '0;
      context_length <= '0;
      bt_length      <= '0;
      fence_en       <= 1'b0;
      fence_count    <= '0;
      head_dim_ok    <= 1'b0;
      group_ok       <= 1'b0;
      context_ok     <= 1'b0;
      align_ok       <= 1'b0;
      slot_used      <= '0;
      position_ok    <= '0;
      bt_ok          <= 1'b0;
    end else begin
      if (capture_error) begin
        error_addr <= addr + (beat ? ADDR_W'(SECTOR_BYTES) : '0);
      end

      if (capture_beat0[0]) begin
        tag <= beat0.tag;
      end
      if (capture_beat0[1]) begin
        context_length <= beat0.context_length;
        head_dim_ok    <= (beat0.head_dim == 8'(H_MIN)) || (beat0.head_dim == 8'(H_MAX));
        context_ok     <= (beat0.context_length != 32'd0) &&
                          (beat0.context_length <= CONTEXT_MAX);
      end
      if (capture_beat0[2]) begin
        bt_length <= beat0.bt_length;
        group_ok  <= (beat0.group_size != 8'd0) && (beat0.group_size <= 8'(GROUP));
        align_ok  <= (beat0.kv_base[11:0] == 12'd0) && (beat0.q_base[5:0] == 6'd0) &&
                     (beat0.out_base[5:0] == 6'd0) && (beat0.bt_base[5:0] == 6'd0);
        for (int slot = 0; slot < GROUP_MAX; slot++) begin
          slot_used[slot] <= 8'(slot) < beat0.group_size;
        end
      end
      if (capture_beat0[3]) begin
        fence_en    <= beat0.append_fence_en;
        fence_count <= beat0.append_fence;
      end

      if (capture_beat1) begin
        for (int slot = 0; slot < GROUP_MAX; slot++) begin
          position_ok[slot] <= beat1[slot] < context_length;
        end
        bt_ok <= {1'b0, bt_length} >= pages_needed;
      end
    end
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_ok <= 1'b0;
    end else if (state == F_CHECK) begin
      check_ok <= head_dim_ok && group_ok && context_ok && align_ok && bt_ok &&
                  &(position_ok | ~slot_used);
    end
  end

  always_comb begin
    end_valid   = 1'b0;
    end_error   = 1'b0;
    end_drop    = 1'b0;
    end_record  = 1'b0;
    end_park    = 1'b0;
    end_status  = ST_DESC_ERROR;
    fault_valid = 1'b0;
    if (state == F_END) begin
      if (read_error) begin
        fault_valid = 1'b1;
        end_error   = 1'b1;
        end_valid   = fault_ready;
      end else if (|(abort_pend & queue_select)) begin
        end_record = 1'b1;
        end_status = ST_ABORTED;
        end_valid  = qrec_free;
      end else if (|(quiesce_pend & queue_select)) begin
        end_drop  = 1'b1;
        end_valid = 1'b1;
      end else if (!check_ok) begin
        end_record = 1'b1;
        end_valid  = qrec_free;
      end else begin
        end_park  = 1'b1;
        end_valid = 1'b1;
      end
    end
  end

  assign end_queue    = queue;
  assign end_tag      = tag;
  assign end_fence_en = fence_en;
  assign end_fence    = fence_count;

  always_comb begin
    fault_rec         = '0;
    fault_rec.cause   = FC_DESC_READ;
    fault_rec.qid     = 4'(queue);
    fault_rec.source  = FS_CMD;
    fault_rec.cluster = CLUSTER_NONE;
    fault_rec.address = error_addr;
  end

  // ==========================================================================
  // Descriptor buffer, one 2-beat entry per queue
  // ==========================================================================

  bsk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2 * QUEUES)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (state == F_DATA && rsp_valid),
      .wr_addr({queue, beat}),
      .wr_data(rsp_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  logic unused_rsp;
  assign unused_rsp = ^{desc_rd.rsp_tag, beat0.flags_reserved, beat0.tenant_reserved, beat0.tenant,
                       beat0.ls_reserved, beat0.ls_shift, beat0.ls_mant, beat0.offset,
                       beat0.kv_base[63:12], beat0.q_base[63:6], beat0.out_base[63:6],
                       beat0.bt_base[63:6]};

endmodule
