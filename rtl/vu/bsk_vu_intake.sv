// ============================================================================
// bsk_vu_intake.sv : weight intake, staging allocation and value runs
// ============================================================================

module bsk_vu_intake
  import bsk_pkg::*;
  import bsk_vu_pkg::*;
#(
    parameter int unsigned GROUP = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           active,
    input  logic                           head128,
           bsk_weight_if.vu                weight,
    output logic                           wbuf_push,
    output vu_record_t                     wbuf_data,
    input  logic                           wbuf_space,
    input  logic                           stage_release,
    input  logic                           wait_valid,
    input  logic            [ STAGE_W-1:0] wait_stage,
    output logic                           req_valid,
    input  logic                           req_ready,
    output logic            [ LPAGE_W-1:0] req_lpage,
    output logic            [SECTOR_W-1:0] req_first_sector,
    output logic            [         4:0] req_sectors,
    output logic            [ STAGE_W-1:0] req_stage
);

  localparam int unsigned FREE_W = $clog2(V_STAGE_SECTORS + 1);
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned RUN_LEN_W = 5;

  typedef struct packed {
    logic [LPAGE_W-1:0]   lpage;
    logic [SECTOR_W-1:0]  first_sector;
    logic [RUN_LEN_W-1:0] sectors;
    logic [STAGE_W-1:0]   stage;
  } run_t;

  // ==========================================================================
  // Record decode
  // ==========================================================================

  logic                take;
  logic [         1:0] req_count;
  logic                req_space;
  logic [  FREE_W-1:0] stage_free;
  logic [ LPAGE_W-1:0] page;
  logic [SECTOR_W-1:0] sector;
  logic                slot_take;

  assign req_space    = req_count < 2'(REQ_DEPTH);
  assign weight.ready = rst_n && active && wbuf_space && (stage_free != '0) && req_space;
  assign take         = weight.valid && weight.ready;
  assign page         = weight.token_base[TOKEN_W-1:6];
  assign sector       = head128 ? weight.token_base[5:2] : {1'b0, weight.token_base[5:3]};
  assign slot_take    = take && (weight.kind == REC_SLOT) && (|weight.keep);

  // ==========================================================================
  // Run forming
  // ==========================================================================

  logic                   run_open;
  run_t                   run;
  logic [   SECTOR_W-1:0] run_last;
  logic [STAGE_CODES-1:0] run_member;
  logic                   last_valid;
  logic [    LPAGE_W-1:0] last_page;
  logic [   SECTOR_W-1:0] last_sector;
  logic [    STAGE_W-1:0] last_stage;
  logic [    STAGE_W-1:0] alloc_stage;
  logic                   same_sector;
  logic                   adjacent;
  logic                   force_close;
  logic                   allocate;
  logic                   extend;
  logic                   open_new;
  logic                   close;

  assign same_sector = last_valid && (page == last_page) && (sector == last_sector);
  assign adjacent = run_open && (page == run.lpage) && ({1'b0, sector} == {1'b0, run_last} + 5'd1);

  // Close the open run when the issue side waits on one of its sectors or
  // staging is full, so that no sector waits on a run that is never sent.
  assign force_close = run_open && req_space &&
                       ((wait_valid && run_member[wait_stage]) || (stage_free == '0));
  assign allocate = slot_take && !same_sector;
  assign extend = allocate && adjacent && !force_close;
  assign open_new = allocate && !extend;
  assign close = run_open && (force_close || open_new || (take && weight.kind == REC_TILE_END));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      run_open    <= 1'b0;
      run_member  <= '0;
      last_valid  <= 1'b0;
      alloc_stage <= '0;
      stage_free  <= FREE_W'(V_STAGE_SECTORS);
    end else begin
      if (open_new) begin
        run_open   <= 1'b1;
        run_member <= STAGE_CODES'(1) << alloc_stage;
      end else if (extend) begin
        run_member[alloc_stage] <= 1'b1;
      end else if (close) begin
        run_open   <= 1'b0;
        run_member <= '0;
      end

      // Written as one expression, because the two terms never meet and an
      // if-else chain over them leaves an x default in the equivalence reference
      last_valid <= !(take && weight.kind == REC_TILE_END) && (allocate || last_valid);

      if (allocate) begin
        alloc_stage <= (alloc_stage == STAGE_W'(V_STAGE_SECTORS - 1)) ? '0 :
                       alloc_stage + STAGE_W'(1);
      end
      stage_free <= stage_free - FREE_W'(allocate) + FREE_W'(stage_release);
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      last_page   <= page;
      last_sector <= sector;
      last_stage  <= alloc_stage;
    end
    if (open_new) begin
      run.lpage        <= page;
      run.first_sector <= sector;
      run.sectors      <= RUN_LEN_W'(1);
      run.stage        <= alloc_stage;
      run_last         <= sector;
    end else if (extend) begin
      run.sectors <= run.sectors + RUN_LEN_W'(1);
      run_last    <= sector;
    end
  end

  // ==========================================================================
  // Weight buffer write
  // ==========================================================================

  always_comb begin
    wbuf_push            = take && (weight.kind != REC_SLOT || (|weight.keep));
    wbuf_data            = '0;
    wbuf_data.kind       = weight.kind;
    wbuf_data.job_last   = weight.job_last;
    wbuf_data.token_base = weight.token_base;
    wbuf_data.stage      = allocate ? alloc_stage : last_stage;
    if (weight.kind == REC_SLOT) begin
      wbuf_data.mant = weight.w_mant;
      wbuf_data.expo = weight.w_exp;
      wbuf_data.flag = weight.keep;
    end else if (weight.kind == REC_TILE_START) begin
      for (int q = 0; q < GROUP; q++) begin
        wbuf_data.mant[q] = weight.f_mant[q];
        wbuf_data.expo[q] = weight.f_exp[q];
        wbuf_data.flag[q] = weight.f_apply[q];
      end
    end
  end

  // ==========================================================================
  // Run request queue
  // ==========================================================================

  run_t runs[REQ_DEPTH];
  logic req_head;
  logic req_tail;
  logic req_pop;

  assign req_pop = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_head  <= 1'b0;
      req_tail  <= 1'b0;
      req_count <= '0;
    end else begin
      if (close) begin
        req_tail <= !req_tail;
      end
      if (req_pop) begin
        req_head <= !req_head;
      end
      req_count <= req_count + 2'(close) - 2'(req_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      runs[req_tail] <= run;
    end
  end

  assign req_valid        = rst_n && (req_count != '0);
  assign req_lpage        = runs[req_head].lpage;
  assign req_first_sector = runs[req_head].first_sector;
  assign req_sectors      = runs[req_head].sectors;
  assign req_stage        = runs[req_head].stage;

endmodule
