// ============================================================================
// bsk_cover_top.sv : test plan cover points of the small build
// ============================================================================

module bsk_cover_top;

  import bsk_pkg::*;

  localparam int unsigned SECTOR_TOKENS = 4;
  localparam int unsigned UNDERFLOW_K   = 28;
  localparam int unsigned GROUP         = 8;
  localparam int unsigned EVALS         = 8;

  logic clk;
  logic rst_n;

  assign clk   = tb_top.clk;
  assign rst_n = tb_top.rst_n;

  // ==========================================================================
  // Job shapes
  // ==========================================================================

  logic        job_start;
  desc_beat0_t desc;

  assign job_start = tb_top.u_dut.job_ctl[0].start;
  assign desc      = tb_top.u_dut.job_ctl[0].job.desc;

  c_head_dim_64: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.head_dim == 8'd64);
  c_head_dim_128: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.head_dim == 8'd128);

  // Generate loops would fold into one point per source line, so the
  // values are listed one by one
  c_group_size_1: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.group_size == 8'd1);
  c_group_size_2: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.group_size == 8'd2);
  c_group_size_3: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.group_size == 8'd3);
  c_group_size_4: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.group_size == 8'd4);
  c_group_size_5: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.group_size == 8'd5);
  c_group_size_6: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.group_size == 8'd6);
  c_group_size_7: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.group_size == 8'd7);
  c_group_size_8: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.group_size == 8'd8);

  c_context_one: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.context_length == 32'd1);
  c_context_page_end: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.context_length % PAGE_TOKENS == 0);
  c_context_partial_sector: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.context_length % SECTOR_TOKENS != 0);
  c_context_several_tiles: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.context_length > TILE_TOKENS);
  c_offset_max: cover property (@(posedge clk) disable iff (!rst_n)
    job_start && desc.offset == '1);

  // ==========================================================================
  // Softmax weights and rescales
  // ==========================================================================

  logic                          weight_take;
  rec_kind_e                     weight_kind;
  logic [LANES-1:0]              weight_keep;
  logic [LANES-1:0][W_EXP_W-1:0] weight_exp;
  logic [GROUP-1:0]              weight_rescale;
  logic [TILE_NUM_W-1:0]         weight_tile;
  logic [LANES-1:0]              weight_underflow;

  assign weight_take    = tb_top.u_dut.g_cluster[0].u_cluster.weight.valid
                          && tb_top.u_dut.g_cluster[0].u_cluster.weight.ready;
  assign weight_kind    = tb_top.u_dut.g_cluster[0].u_cluster.weight.kind;
  assign weight_keep    = tb_top.u_dut.g_cluster[0].u_cluster.weight.keep;
  assign weight_exp     = tb_top.u_dut.g_cluster[0].u_cluster.weight.w_exp;
  assign weight_rescale = tb_top.u_dut.g_cluster[0].u_cluster.weight.f_apply;
  assign weight_tile    = tb_top.u_dut.g_cluster[0].u_cluster.weight.tile_number;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_underflow
    assign weight_underflow[lane] = weight_keep[lane] && weight_exp[lane] >= W_EXP_W'(UNDERFLOW_K);
  end

  c_rescale_later_tile: cover property (@(posedge clk) disable iff (!rst_n)
    weight_take && weight_kind == REC_TILE_START && weight_tile != '0 && weight_rescale != '0);
  c_weight_underflow: cover property (@(posedge clk) disable iff (!rst_n)
    weight_take && weight_kind == REC_SLOT && weight_underflow != '0);

  logic             surv_start;
  logic [GROUP-1:0] surv_equal;

  assign surv_start = tb_top.u_dut.g_cluster[0].u_cluster.surv.valid
                      && tb_top.u_dut.g_cluster[0].u_cluster.surv.ready
                      && tb_top.u_dut.g_cluster[0].u_cluster.surv.kind == REC_TILE_START;

  for (genvar slot = 0; slot < GROUP; slot++) begin : g_equal
    assign surv_equal[slot] = tb_top.u_dut.g_cluster[0].u_cluster.surv.m_valid[slot]
      && tb_top.u_dut.g_cluster[0].u_cluster.surv.g_old_valid[slot]
      && tb_top.u_dut.g_cluster[0].u_cluster.surv.m_tile[slot]
         == tb_top.u_dut.g_cluster[0].u_cluster.surv.g_old[slot];
  end

  c_no_rescale_equal: cover property (@(posedge clk) disable iff (!rst_n)
    surv_start && surv_equal != '0);

  logic [EVALS-1:0] exponent_clamp;

  for (genvar eval = 0; eval < EVALS; eval++) begin : g_clamp
    assign exponent_clamp[eval] = tb_top.u_dut.g_cluster[0].u_cluster.u_softmax.s3_valid
      && tb_top.u_dut.g_cluster[0].u_cluster.u_softmax.s3_eval[eval]
      && tb_top.u_dut.g_cluster[0].u_cluster.u_softmax.g_stage4[eval].exponent == '1;
  end

  c_exponent_clamp: cover property (@(posedge clk) disable iff (!rst_n) exponent_clamp != '0);

  // ==========================================================================
  // Completion and fault records
  // ==========================================================================

  logic       record_take;
  logic       record_fault;
  logic [7:0] record_code;

  assign record_take  = tb_top.u_dut.rec.req_valid && tb_top.u_dut.rec.req_ready;
  assign record_fault = tb_top.u_dut.rec.req_fault;
  assign record_code  = tb_top.u_dut.rec.req_data[39:32];

  logic completion;
  logic fault_record;

  assign completion   = record_take && !record_fault;
  assign fault_record = record_take && record_fault;

  c_status_ok: cover property (@(posedge clk) disable iff (!rst_n)
    completion && record_code == ST_OK);
  c_status_desc_error: cover property (@(posedge clk) disable iff (!rst_n)
    completion && record_code == ST_DESC_ERROR);
  c_status_read_error: cover property (@(posedge clk) disable iff (!rst_n)
    completion && record_code == ST_READ_ERROR);
  c_status_fault: cover property (@(posedge clk) disable iff (!rst_n)
    completion && record_code == ST_FAULT);
  c_status_write_error: cover property (@(posedge clk) disable iff (!rst_n)
    completion && record_code == ST_WRITE_ERROR);

  c_cause_desc_read: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_DESC_READ);
  c_cause_query_read: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_QUERY_READ);
  c_cause_key_read: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_KEY_READ);
  c_cause_value_read: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_VALUE_READ);
  c_cause_entry_invalid: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_ENTRY_INVALID);
  c_cause_pool_bound: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_POOL_BOUND);
  c_cause_tenant: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_TENANT);
  c_cause_fill_read: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_FILL_READ);
  c_cause_record_write: cover property (@(posedge clk) disable iff (!rst_n)
    fault_record && record_code == FC_RECORD_WRITE);

  // ==========================================================================
  // Rings and queues
  // ==========================================================================

  c_fault_ring_overflow: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.u_dut.u_cmd_proc.u_fault_ring.drop_full
    || tb_top.u_dut.u_cmd_proc.u_fault_ring.drop_ring);

  c_queues_eligible: cover property (@(posedge clk) disable iff (!rst_n)
    $countones(tb_top.u_dut.u_cmd_proc.eligible) > 1);

  // The previous values are kept in registers because $past inside a
  // generate loop is shared between the iterations in Verilator
  logic [QUEUES-1:0] sq_wrap;
  logic [QUEUES-1:0] cq_wrap;
  logic [QUEUES-1:0] cq_full;

  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    logic [31:0] sq_head;
    logic [31:0] sq_head_last;
    logic [31:0] sq_size;
    logic [31:0] cq_tail;
    logic [31:0] cq_tail_last;
    logic [31:0] cq_size;

    assign sq_head = tb_top.u_dut.u_cmd_proc.u_queue_ctrl.sq_head[queue];
    assign sq_size = tb_top.u_dut.u_cmd_proc.u_queue_ctrl.sq_size[queue];
    assign cq_tail = tb_top.u_dut.u_cmd_proc.u_queue_ctrl.cq_tail[queue];
    assign cq_size = tb_top.u_dut.u_cmd_proc.u_queue_ctrl.cq_size[queue];

    always_ff @(posedge clk) begin
      sq_head_last <= sq_head;
      cq_tail_last <= cq_tail;
    end

    assign sq_wrap[queue] = sq_size > 32'd1 && sq_head_last == sq_size - 32'd1
                            && sq_head == '0;
    assign cq_wrap[queue] = cq_size > 32'd1 && cq_tail_last == cq_size - 32'd1
                            && cq_tail == '0;
    assign cq_full[queue] = cq_size != '0
                            && !tb_top.u_dut.u_cmd_proc.u_queue_ctrl.cq_has_space[queue];
  end

  c_sq_wrap: cover property (@(posedge clk) disable iff (!rst_n) sq_wrap != '0);
  c_cq_wrap: cover property (@(posedge clk) disable iff (!rst_n) cq_wrap != '0);
  c_cq_full: cover property (@(posedge clk) disable iff (!rst_n) cq_full != '0);

  // ==========================================================================
  // Read port, resets and backpressure
  // ==========================================================================

  logic               read_beat;
  logic [RD_ID_W-1:0] last_id;
  logic               last_closed;
  int unsigned        bursts_open;

  assign read_beat = tb_top.m_axi_rvalid[0] && tb_top.m_axi_rready[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_closed <= 1'b1;
      bursts_open <= 0;
    end else begin
      if (read_beat) begin
        last_id     <= tb_top.m_axi_rid[0];
        last_closed <= tb_top.m_axi_rlast[0];
      end
      bursts_open <= bursts_open
                     + 32'(tb_top.m_axi_arvalid[0] && tb_top.m_axi_arready[0])
                     - 32'(read_beat && tb_top.m_axi_rlast[0]);
    end
  end

  c_read_interleave: cover property (@(posedge clk) disable iff (!rst_n)
    read_beat && !last_closed && tb_top.m_axi_rid[0] != last_id);

  c_reset_reads_open: cover property (@(posedge clk)
    $past(rst_n) && !rst_n && bursts_open != 0);

  c_register_after_reset: cover property (@(posedge clk)
    $past(!rst_n) && rst_n && (tb_top.s_axil_arvalid || tb_top.s_axil_awvalid));

  c_ar_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.m_axi_arvalid[0] && !tb_top.m_axi_arready[0]);
  c_aw_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.m_axi_awvalid && !tb_top.m_axi_awready);
  c_w_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.m_axi_wvalid && !tb_top.m_axi_wready);

endmodule

bind tb_top bsk_cover_top u_cover ();
