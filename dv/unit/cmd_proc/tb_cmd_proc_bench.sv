// ============================================================================
// tb_cmd_proc_bench.sv : command processor stimulus, models and checks
// ============================================================================

module tb_cmd_proc_bench
  import bsk_pkg::*;
#(
    parameter int unsigned BUILD = 0
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned CLUSTERS = build_clusters(BUILD);
  localparam int unsigned RD_PORTS = build_rd_ports(BUILD);
  localparam int unsigned GROUP = build_group(BUILD);
  localparam string NAME = (BUILD == BUILD_LARGE) ? "large" : "small";

  localparam logic [63:0] SQ_REGION = 64'h0000_0010_0000_0000;
  localparam logic [63:0] CQ_REGION = 64'h0000_0020_0000_0000;
  localparam logic [63:0] FAULT_REGION = 64'h0000_0030_0000_0000;
  localparam int unsigned QUEUE_SPAN = 32'h0010_0000;
  localparam int unsigned WAIT_LIMIT = 200_000;

  // Specification values, written independently of the design
  localparam logic [31:0] SPEC_ID = 32'h4253_4B41;
  localparam logic [31:0] SPEC_BUILD = (BUILD == BUILD_LARGE) ? 32'h0001_2410 : 32'h0001_1108;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                            rst_n;
  logic                            awvalid;
  logic                            awready;
  logic       [        11:0]       awaddr;
  logic                            wvalid;
  logic                            wready;
  logic       [        31:0]       wdata;
  logic       [         3:0]       wstrb;
  logic                            bvalid;
  logic                            bready;
  logic       [         1:0]       bresp;
  logic                            arvalid;
  logic                            arready;
  logic       [        11:0]       araddr;
  logic                            rvalid;
  logic                            rready;
  logic       [        31:0]       rdata;
  logic       [         1:0]       rresp;
  logic                            irq;
  settings_t                       settings;
  logic       [CLUSTERS-1:0]       cluster_idle;
  job_stats_t                      stats              [CLUSTERS];
  logic       [        31:0]       append_count;
  logic                            perf_clear;
  logic       [RD_PORTS-1:0][31:0] perf_key_cycles;
  logic       [RD_PORTS-1:0][31:0] perf_key_beats;
  logic       [   CLUSTER_W:0]   perf_key_beat;
  logic       [   CLUSTER_W:0]   perf_value_beat;
  logic       [             6:0]   perf_discard_beats;
  logic       [  CLUSTERS-1:0]     perf_read_beats;
  logic       [  CLUSTERS-1:0]     perf_stopping;
  logic                            perf_xlate_lookup;
  logic                            perf_xlate_miss;
  logic                            perf_value_stall;
  logic       [        31:0]       perf_underflow_add;
  logic                            inv_start;
  logic                            inv_all;
  logic       [        63:0]       inv_base;
  logic       [        31:0]       inv_count;
  logic                            inv_busy;
  logic                            inv_done;
  logic       [         3:0]       fence;

  bsk_rd_if desc_rd ();
  bsk_job_if job[CLUSTERS] ();
  bsk_job_err_if job_err ();
  bsk_fault_if fault ();
  bsk_rec_if rec ();
  bsk_wb_done_if wb_done ();

  bsk_cmd_proc #(
      .CLUSTERS(CLUSTERS),
      .RD_PORTS(RD_PORTS),
      .BUILD   (BUILD)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .irq               (irq),
      .settings          (settings),
      .desc_rd           (desc_rd),
      .job               (job),
      .cluster_idle      (cluster_idle),
      .stats             (stats),
      .job_err           (job_err),
      .fault             (fault),
      .rec               (rec),
      .wb_done           (wb_done),
      .append_count      (append_count),
      .perf_clear        (perf_clear),
      .perf_key_cycles   (perf_key_cycles),
      .perf_key_beats    (perf_key_beats),
      .perf_key_idle     ('0),
      .perf_key_beat     (perf_key_beat),
      .perf_value_beat   (perf_value_beat),
      .perf_discard_beats(perf_discard_beats),
      .perf_read_beats   (perf_read_beats),
      .perf_stopping     (perf_stopping),
      .perf_xlate_lookup (perf_xlate_lookup),
      .perf_xlate_miss   (perf_xlate_miss),
      .perf_value_stall  (perf_value_stall),
      .perf_underflow_add(perf_underflow_add),
      .inv_start         (inv_start),
      .inv_all           (inv_all),
      .inv_base          (inv_base),
      .inv_count         (inv_count),
      .inv_busy          (inv_busy),
      .inv_done          (inv_done),
      .fence             (fence)
  );

  // ==========================================================================
  // Reporting
  // ==========================================================================

  int unsigned now;

  always @(posedge clk) now <= now + 1;

  function automatic void fail(input string text);
    errors++;
    $error("[%s %0d] %s", NAME, now, text);
  endfunction

  function automatic void expect_eq(input string what, input longint unsigned got,
                                    input longint unsigned want);
    if (got !== want) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
    end
  endfunction

  // ==========================================================================
  // Memory model: 64-byte lines
  // ==========================================================================

  logic [511:0] memory    [longint unsigned];
  bit           read_error[longint unsigned];

  function automatic logic [511:0] line_read(input logic [63:0] addr);
    longint unsigned key = addr >> 6;
    return memory.exists(key) ? memory[key] : '0;
  endfunction

  function automatic void line_write(input logic [63:0] addr, input logic [511:0] data);
    memory[addr>>6] = data;
  endfunction

  function automatic void write_bytes(input logic [63:0] addr, input logic [255:0] data,
                                      input int unsigned count);
    for (int unsigned b = 0; b < count; b++) begin
      logic [ 63:0] byte_addr = addr + 64'(b);
      logic [511:0] line = line_read(byte_addr);
      line[8*byte_addr[5:0]+:8] = data[8*b+:8];
      line_write(byte_addr, line);
    end
  endfunction

  function automatic logic [255:0] read_record(input logic [63:0] addr);
    logic [511:0] line = line_read(addr);
    return addr[5] ? line[511:256] : line[255:0];
  endfunction

  // ==========================================================================
  // Descriptor read server
  // ==========================================================================

  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
    int unsigned due;
  } read_req_t;

  read_req_t read_queue[$];
  int unsigned read_beat;
  int unsigned read_ready_pct;
  int unsigned read_requests;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      read_beat <= 0;
      desc_rd.req_ready <= 1'b0;
      desc_rd.rsp_valid <= 1'b0;
    end else begin
      if (desc_rd.req_valid && desc_rd.req_ready) begin
        read_req_t request;
        request.addr  = desc_rd.req_addr;
        request.beats = desc_rd.req_beats;
        request.due   = now + $urandom_range(4, 40);
        if (desc_rd.req_beats != 9'd2) fail("descriptor read is not two beats");
        if (desc_rd.req_addr[6:0] != 7'd0) fail("descriptor read not 128-byte aligned");
        read_queue.push_back(request);
        read_requests++;
      end
      desc_rd.req_ready <= ($urandom_range(1, 100) <= read_ready_pct);

      desc_rd.rsp_valid <= 1'b0;
      desc_rd.rsp_last  <= 1'b0;
      desc_rd.rsp_err   <= 1'b0;
      if (read_queue.size() != 0 && read_queue[0].due <= now && $urandom_range(0, 3) != 0) begin
        automatic logic [63:0] beat_addr = read_queue[0].addr + 64'(64 * read_beat);
        desc_rd.rsp_valid <= 1'b1;
        desc_rd.rsp_data  <= line_read(beat_addr);
        desc_rd.rsp_err   <= read_error.exists(beat_addr >> 6);
        desc_rd.rsp_tag   <= '0;
        if (read_beat + 1 == read_queue[0].beats) begin
          desc_rd.rsp_last <= 1'b1;
          read_beat = 0;
          void'(read_queue.pop_front());
        end else begin
          read_beat = read_beat + 1;
        end
      end
    end
  end

  // ==========================================================================
  // Job plans, keyed by tag
  // ==========================================================================

  typedef enum int {
    PLAN_OK,
    PLAN_WRITE_ERROR,
    PLAN_READ_ERROR,
    PLAN_FAULT,
    PLAN_DESC_ERROR,
    PLAN_LONG
  } plan_e;

  typedef struct {
    plan_e       plan;
    int unsigned queue;
    int unsigned sq_index;
    int unsigned run_cycles;
    int unsigned write_cycles;
    bit          enter_on_write;
    bit          retired;
    bit          stop_seen;
    bit          idle_after_stop;
    bit          allow_aborted;
    bit          allow_requeue;
    bit          landed;
    int unsigned starts;
    int unsigned cluster;
    job_stats_t  stats;
    status_e     status;
  } job_entry_t;

  job_entry_t  jobs   [int unsigned];
  int unsigned serial;

  // ==========================================================================
  // Behavioral clusters
  // ==========================================================================

  typedef enum int {
    CL_IDLE,
    CL_RUN,
    CL_ENTER,
    CL_WRITE,
    CL_DONE,
    CL_ERROR,
    CL_STOPPING,
    CL_SETTLE
  } cluster_mode_e;

  cluster_mode_e cl_mode      [CLUSTERS];
  int unsigned   cl_timer     [CLUSTERS];
  int unsigned   cl_tag       [CLUSTERS];
  bit            cl_entered   [CLUSTERS];
  bit            cl_hold      [CLUSTERS];
  int unsigned   starts_total;
  int unsigned   start_log    [       $];

  function automatic void check_job(input int c, input job_t given);
    logic [ 63:0] desc_addr;
    logic [511:0] beat0;
    logic [511:0] beat1;
    desc_addr = sq_base_of(given.qid) + 64'(128 * given.sq_index);
    beat0     = line_read(desc_addr);
    beat1     = line_read(desc_addr + 64);
    if (given.desc !== desc_beat0_t'(beat0))
      fail($sformatf("cluster %0d job descriptor differs", c));
    if (given.positions !== desc_beat1_t'(beat1))
      fail($sformatf("cluster %0d positions differ", c));
    if (!jobs.exists(given.desc.tag)) begin
      fail($sformatf("cluster %0d started unknown tag 0x%0h", c, given.desc.tag));
    end else begin
      expect_eq("started job queue", given.qid, jobs[given.desc.tag].queue);
      expect_eq("started job index", given.sq_index, jobs[given.desc.tag].sq_index);
      if (jobs[given.desc.tag].plan == PLAN_DESC_ERROR) fail("job with a bad descriptor started");
      if (jobs[given.desc.tag].retired) fail("retired job started again");
    end
  endfunction

  function automatic logic [63:0] sq_base_of(input int unsigned q);
    return SQ_REGION + 64'(QUEUE_SPAN * q);
  endfunction

  function automatic logic [63:0] cq_base_of(input int unsigned q);
    return CQ_REGION + 64'(QUEUE_SPAN * q);
  endfunction

  logic                entered_busy;
  logic                error_busy;
  logic                done_busy;

  // Interface arrays take constant indices only
  logic [CLUSTERS-1:0] job_start;
  logic [CLUSTERS-1:0] job_stop;
  job_t                job_given    [CLUSTERS];

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_job
    assign job_start[c] = job[c].start;
    assign job_stop[c]  = job[c].stop;
    assign job_given[c] = job[c].job;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        cl_mode[c]    = CL_IDLE;
        cl_timer[c]   = 0;
        cl_entered[c] = 1'b0;
        cluster_idle[c] <= 1'b1;
        stats[c]        <= '0;
      end
      wb_done.entered <= 1'b0;
      wb_done.valid   <= 1'b0;
      job_err.valid   <= 1'b0;
    end else begin
      wb_done.entered <= 1'b0;
      job_err.valid   <= 1'b0;
      entered_busy = 1'b0;
      error_busy   = 1'b0;
      done_busy    = wb_done.valid && !wb_done.ready;
      if (wb_done.valid && wb_done.ready) begin
        wb_done.valid <= 1'b0;
      end

      for (int c = 0; c < CLUSTERS; c++) begin
        if (job_start[c]) begin
          if (cl_mode[c] != CL_IDLE || !cluster_idle[c])
            fail($sformatf("start to busy cluster %0d", c));
          check_job(c, job_given[c]);
          cl_tag[c]     = job_given[c].desc.tag;
          cl_entered[c] = 1'b0;
          cl_mode[c]    = CL_RUN;
          cluster_idle[c] <= 1'b0;
          starts_total++;
          start_log.push_back(job_given[c].qid);
          if (jobs.exists(cl_tag[c])) begin
            job_stats_t drawn;
            drawn = {$urandom(), $urandom(), $urandom(), $urandom()};
            jobs[cl_tag[c]].starts++;
            jobs[cl_tag[c]].cluster = c;
            jobs[cl_tag[c]].stats   = drawn;
            stats[c] <= drawn;
            cl_timer[c] = jobs[cl_tag[c]].run_cycles;
          end
        end

        if (job_stop[c]) begin
          if (cl_entered[c]) fail($sformatf("stop after writeback entry on cluster %0d", c));
          if (jobs.exists(cl_tag[c])) jobs[cl_tag[c]].stop_seen = 1'b1;
          if (cl_mode[c] == CL_RUN || cl_mode[c] == CL_ERROR) begin
            cl_mode[c]  = CL_STOPPING;
            cl_timer[c] = $urandom_range(1, 30);
          end else if (cl_mode[c] != CL_STOPPING) begin
            fail($sformatf("stop to cluster %0d without a running job", c));
          end
        end

        case (cl_mode[c])
          CL_RUN: begin
            if (cl_timer[c] != 0) begin
              cl_timer[c]--;
            end else if (!cl_hold[c] && !(jobs.exists(
                    cl_tag[c]
                ) && jobs[cl_tag[c]].enter_on_write &&
                    !(u_dut.reg_wr && u_dut.reg_waddr[5:0] == 6'h28))) begin
              automatic plan_e plan = jobs.exists(cl_tag[c]) ? jobs[cl_tag[c]].plan : PLAN_OK;
              if (plan == PLAN_READ_ERROR || plan == PLAN_FAULT) begin
                if (!error_busy) begin
                  error_busy = 1'b1;
                  job_err.valid   <= 1'b1;
                  job_err.cluster <= CLUSTER_W'(c);
                  job_err.status  <= (plan == PLAN_FAULT) ? ST_FAULT : ST_READ_ERROR;
                  cl_mode[c] = CL_ERROR;
                end
              end else if (!entered_busy) begin
                entered_busy = 1'b1;
                wb_done.entered         <= 1'b1;
                wb_done.entered_cluster <= CLUSTER_W'(c);
                cl_entered[c] = 1'b1;
                cl_mode[c]    = CL_WRITE;
                cl_timer[c]   = $urandom_range(1, 30);
                if (jobs.exists(cl_tag[c]) && jobs[cl_tag[c]].write_cycles != 0) begin
                  cl_timer[c] = jobs[cl_tag[c]].write_cycles;
                end
              end
            end
          end
          CL_WRITE: begin
            if (cl_timer[c] != 0) begin
              cl_timer[c]--;
            end else if (!done_busy && !(wb_done.valid && !wb_done.ready)) begin
              done_busy = 1'b1;
              wb_done.valid <= 1'b1;
              wb_done.cluster <= CLUSTER_W'(c);
              wb_done.write_error <= jobs.exists(
                  cl_tag[c]
              ) && jobs[cl_tag[c]].plan == PLAN_WRITE_ERROR;
              cl_mode[c] = CL_DONE;
            end
          end
          CL_DONE: begin
            if (wb_done.valid && wb_done.ready && wb_done.cluster == CLUSTER_W'(c)) begin
              cl_mode[c]  = CL_SETTLE;
              cl_timer[c] = $urandom_range(0, 3);
            end
          end
          CL_STOPPING, CL_SETTLE: begin
            if (cl_timer[c] != 0) begin
              cl_timer[c]--;
            end else begin
              if (cl_mode[c] == CL_STOPPING && jobs.exists(cl_tag[c])) begin
                jobs[cl_tag[c]].idle_after_stop = 1'b1;
              end
              cl_mode[c]    = CL_IDLE;
              cl_entered[c] = 1'b0;
              cluster_idle[c] <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Writeback model for records
  // ==========================================================================

  typedef struct {
    logic [63:0]  addr;
    logic [255:0] data;
    bit           is_fault;
    int unsigned  queue;
    bit           error;
    int unsigned  due;
  } record_req_t;

  record_req_t record_queue[$];
  int unsigned rec_ready_pct;
  int unsigned rec_latency;
  int unsigned cpl_error_next;
  int unsigned fault_error_next;
  int unsigned cq_expect_tail[QUEUES];
  int unsigned cq_size_shadow[QUEUES];
  fault_rec_t fault_written[$];
  int unsigned fault_landed;
  int unsigned records_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_queue.delete();
      rec.req_ready <= 1'b0;
      rec.rsp_valid <= 1'b0;
    end else begin
      if (rec.req_valid && rec.req_ready) begin
        record_req_t request;
        request.addr     = rec.req_addr;
        request.data     = rec.req_data;
        request.is_fault = rec.req_fault;
        request.queue    = rec.req_queue;
        request.due      = now + rec_latency + $urandom_range(2, 40);
        request.error    = 1'b0;
        if (rec.req_fault && fault_error_next != 0) begin
          request.error = 1'b1;
          fault_error_next--;
        end
        if (!rec.req_fault && cpl_error_next != 0) begin
          request.error = 1'b1;
          cpl_error_next--;
        end
        if (!rec.req_fault) begin
          check_completion(request.queue, request.addr, cpl_rec_t'(request.data));
        end else begin
          fault_written.push_back(fault_rec_t'(request.data));
        end
        record_queue.push_back(request);
      end
      rec.req_ready <= ($urandom_range(1, 100) <= rec_ready_pct);

      rec.rsp_valid <= 1'b0;
      if (record_queue.size() != 0 && record_queue[0].due <= now) begin
        automatic record_req_t answer = record_queue.pop_front();
        rec.rsp_valid <= 1'b1;
        rec.rsp_fault <= answer.is_fault;
        rec.rsp_queue <= QUEUE_W'(answer.queue);
        rec.rsp_err   <= answer.error;
        if (!answer.error) write_bytes(answer.addr, answer.data, 32);
        if (answer.is_fault && !answer.error) fault_landed++;
        if (!answer.is_fault) record_landed(answer.queue, cpl_rec_t'(answer.data), answer.error);
      end
    end
  end

  // The ring tail moves only for a record that has landed
  function automatic void record_landed(input int unsigned q, input cpl_rec_t record,
                                        input bit error);
    if (error) return;
    cq_expect_tail[q] = (cq_expect_tail[q] + 1 == cq_size_shadow[q]) ? 0 : cq_expect_tail[q] + 1;
    if (jobs.exists(record.tag)) jobs[record.tag].landed = 1'b1;
  endfunction

  // Record checks against the job table and the bench's own ring pointers
  function automatic void check_completion(input int unsigned q, input logic [63:0] addr,
                                           input cpl_rec_t record);
    logic [63:0] want_addr;
    records_total++;
    want_addr = cq_base_of(q) + 64'(32 * cq_expect_tail[q]);
    expect_eq("completion record address", addr, want_addr);
    expect_eq("record queue field", record.qid, q);
    expect_eq("record reserved word", record.reserved, 0);
    if (!jobs.exists(record.tag)) begin
      fail($sformatf("record for unknown tag 0x%0h", record.tag));
      return;
    end
    if (jobs[record.tag].retired) fail($sformatf("second record for tag 0x%0h", record.tag));
    jobs[record.tag].retired = 1'b1;
    jobs[record.tag].status  = record.status;
    expect_eq("record sq_index", record.sq_index, jobs[record.tag].sq_index);
    expect_eq("record queue", q, jobs[record.tag].queue);
    if ((record.status == ST_READ_ERROR || record.status == ST_FAULT ||
         (record.status == ST_ABORTED && jobs[record.tag].starts != 0)) &&
        !jobs[record.tag].idle_after_stop) begin
      fail($sformatf("record for tag 0x%0h before its cluster was stopped and idle", record.tag));
    end
    if (record.status == ST_DESC_ERROR || (record.status == ST_ABORTED &&
                                           jobs[record.tag].starts == 0)) begin
      expect_eq("record cluster of a job without one", record.cluster, 8'hFF);
    end else begin
      expect_eq("record cluster", record.cluster, jobs[record.tag].cluster);
    end
    if (record.status == ST_ABORTED && jobs[record.tag].allow_aborted) begin
      return;
    end
    case (jobs[record.tag].plan)
      PLAN_OK, PLAN_LONG: begin
        expect_eq("record status", record.status, ST_OK);
      end
      PLAN_WRITE_ERROR: expect_eq("record status", record.status, ST_WRITE_ERROR);
      PLAN_READ_ERROR:  expect_eq("record status", record.status, ST_READ_ERROR);
      PLAN_FAULT:       expect_eq("record status", record.status, ST_FAULT);
      PLAN_DESC_ERROR: begin
        expect_eq("record status", record.status, ST_DESC_ERROR);
        expect_eq(
            "DESC_ERROR counters",
            {record.survivors, record.key_beats, record.value_beats, record.weight_underflow} == '0,
            1);
      end
      default:          fail("record for a job without a plan");
    endcase
    if (record.status == ST_OK || record.status == ST_WRITE_ERROR) begin
      expect_eq("record survivors", record.survivors, jobs[record.tag].stats.survivors);
      expect_eq("record key_beats", record.key_beats, jobs[record.tag].stats.key_beats);
      expect_eq("record value_beats", record.value_beats, jobs[record.tag].stats.value_beats);
      expect_eq("record underflow", record.weight_underflow,
                jobs[record.tag].stats.weight_underflow);
    end
  endfunction

  // ==========================================================================
  // Fault sources
  // ==========================================================================

  fault_rec_t fault_send[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_send.delete();
      fault.valid <= 1'b0;
    end else begin
      if (fault.valid && fault.ready) begin
        void'(fault_send.pop_front());
      end
      if (fault_send.size() != 0) begin
        fault.valid <= 1'b1;
        fault.rec   <= fault_send[0];
      end else begin
        fault.valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // AXI4-Lite host
  // ==========================================================================

  int unsigned host_delay_max;

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int unsigned timeout;
    fork
      begin
        repeat ($urandom_range(0, host_delay_max)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!(awvalid && awready));
        awvalid <= 1'b0;
        awaddr  <= $urandom();
      end
      begin
        repeat ($urandom_range(0, host_delay_max)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!(wvalid && wready));
        wvalid <= 1'b0;
        wdata  <= $urandom();
      end
    join
    repeat ($urandom_range(0, host_delay_max)) @(posedge clk);
    bready <= 1'b1;
    timeout = 0;
    do begin
      @(posedge clk);
      timeout++;
    end while (!(bvalid && bready) && timeout < 1000);
    if (timeout >= 1000) fail("write response timeout");
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned timeout;
    repeat ($urandom_range(0, host_delay_max)) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    araddr  <= $urandom();
    repeat ($urandom_range(0, host_delay_max)) @(posedge clk);
    rready <= 1'b1;
    timeout = 0;
    do begin
      @(posedge clk);
      timeout++;
    end while (!(rvalid && rready) && timeout < 1000);
    if (timeout >= 1000) fail("read response timeout");
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    if (resp != AXI_OKAY) fail($sformatf("write 0x%03h answered 0x%0h", addr, resp));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp != AXI_OKAY) fail($sformatf("read 0x%03h answered 0x%0h", addr, resp));
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    expect_eq($sformatf("%s (0x%03h)", what, addr), data, want);
  endtask

  function automatic logic [11:0] qreg(input int unsigned q, input logic [5:0] offset);
    return 12'h400 + 12'(q * 12'h40) + 12'(offset);
  endfunction

  // ==========================================================================
  // Host queue handling
  // ==========================================================================

  int unsigned sq_tail_shadow[QUEUES];
  int unsigned sq_size_shadow[QUEUES];
  int unsigned cq_head_shadow[QUEUES];
  int unsigned pending_tags  [QUEUES] [$];

  task automatic setup_queue(input int unsigned q, input int unsigned sq_size,
                             input int unsigned cq_size);
    write_reg(qreg(q, 6'h28), 32'h0);
    write_reg(qreg(q, 6'h00), sq_base_of(q) [31:0]);
    write_reg(qreg(q, 6'h04), sq_base_of(q) [63:32]);
    write_reg(qreg(q, 6'h08), sq_size);
    write_reg(qreg(q, 6'h14), cq_base_of(q) [31:0]);
    write_reg(qreg(q, 6'h18), cq_base_of(q) [63:32]);
    write_reg(qreg(q, 6'h1C), cq_size);
    sq_size_shadow[q] = sq_size;
    cq_size_shadow[q] = cq_size;
    sq_tail_shadow[q] = 0;
    cq_head_shadow[q] = 0;
    cq_expect_tail[q] = 0;
    check_reg(qreg(q, 6'h10), 0, "SQ_HEAD after a size write");
    check_reg(qreg(q, 6'h0C), 0, "SQ_TAIL after a size write");
    check_reg(qreg(q, 6'h20), 0, "CQ_HEAD after a size write");
    check_reg(qreg(q, 6'h24), 0, "CQ_TAIL after a size write");
    write_reg(qreg(q, 6'h28), 32'h1);
  endtask

  function automatic desc_beat0_t good_desc(input int unsigned tag);
    desc_beat0_t desc;
    desc                 = '0;
    desc.tag             = tag;
    desc.head_dim        = ($urandom_range(0, 1) != 0) ? 8'd128 : 8'd64;
    desc.group_size      = 8'($urandom_range(1, GROUP));
    desc.context_length  = $urandom_range(1, 131072);
    desc.tenant          = 8'($urandom());
    desc.offset          = $urandom();
    desc.ls_mant         = 16'($urandom());
    desc.ls_shift        = 6'($urandom());
    desc.q_base          = {32'h0000_0005, $urandom()} & ~64'h3F;
    desc.out_base        = {32'h0000_0006, $urandom()} & ~64'h3F;
    desc.bt_base         = {32'h0000_0007, $urandom()} & ~64'h3F;
    desc.kv_base         = {32'h0000_0008, $urandom()} & ~64'hFFF;
    desc.bt_length       = (desc.context_length + 63) / 64 + $urandom_range(0, 3);
    desc.append_fence_en = 1'b0;
    desc.append_fence    = $urandom();
    desc.flags_reserved  = 15'($urandom());
    return desc;
  endfunction

  function automatic desc_beat1_t good_positions(input desc_beat0_t desc);
    desc_beat1_t positions;
    for (int slot = 0; slot < GROUP_MAX; slot++) begin
      positions[slot] = (slot < desc.group_size) ? $urandom_range(0, desc.context_length - 1) :
          $urandom();
    end
    return positions;
  endfunction

  function automatic int unsigned new_tag(input int unsigned q, input plan_e plan,
                                          input int unsigned run_cycles);
    job_entry_t  entry;
    int unsigned tag;
    serial++;
    tag              = {8'(BUILD), 4'(q), 20'(serial)};
    entry            = '{plan: PLAN_OK, status: ST_OK, stats: '0, default: 0};
    entry.plan       = plan;
    entry.queue      = q;
    entry.run_cycles = run_cycles;
    jobs[tag]        = entry;
    return tag;
  endfunction

  // Writes one descriptor at the host's tail; the doorbell is separate
  function automatic int unsigned place_desc(input int unsigned q, input desc_beat0_t desc,
                                             input desc_beat1_t positions);
    logic [63:0] addr = sq_base_of(q) + 64'(128 * sq_tail_shadow[q]);
    int unsigned index = sq_tail_shadow[q];
    line_write(addr, desc);
    line_write(addr + 64, positions);
    jobs[desc.tag].sq_index = index;
    pending_tags[q].push_back(desc.tag);
    sq_tail_shadow[q] = (sq_tail_shadow[q] + 1 == sq_size_shadow[q]) ? 0 : sq_tail_shadow[q] + 1;
    return index;
  endfunction

  task automatic ring_doorbell(input int unsigned q);
    write_reg(qreg(q, 6'h0C), sq_tail_shadow[q]);
  endtask

  task automatic submit(input int unsigned q, input plan_e plan, input int unsigned run_cycles,
                        output int unsigned tag);
    desc_beat0_t desc;
    tag  = new_tag(q, plan, run_cycles);
    desc = good_desc(tag);
    void'(place_desc(q, desc, good_positions(desc)));
    ring_doorbell(q);
  endtask

  // Host reads the completion ring through CQ_TAIL and frees it
  task automatic drain_completions(input int unsigned q);
    logic [31:0] tail;
    read_reg(qreg(q, 6'h24), tail);
    while (cq_head_shadow[q] != tail) begin
      cpl_rec_t record = cpl_rec_t'(read_record(cq_base_of(q) + 64'(32 * cq_head_shadow[q])));
      if (!jobs.exists(record.tag) || !jobs[record.tag].landed) begin
        fail($sformatf("queue %0d ring entry %0d holds no landed record", q, cq_head_shadow[q]));
      end
      cq_head_shadow[q] = (cq_head_shadow[q] + 1 == cq_size_shadow[q]) ? 0 : cq_head_shadow[q] + 1;
    end
    write_reg(qreg(q, 6'h20), cq_head_shadow[q]);
  endtask

  task automatic wait_retired(input int unsigned tag, input string what);
    int unsigned waited = 0;
    while (!jobs[tag].retired && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!jobs[tag].retired) fail($sformatf("%s: tag 0x%0h never retired", what, tag));
  endtask

  task automatic wait_started(input int unsigned tag, input string what);
    int unsigned waited = 0;
    while (jobs[tag].starts == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (jobs[tag].starts == 0) begin
      logic [31:0] status;
      logic [31:0] head;
      logic [31:0] tail;
      read_reg(qreg(jobs[tag].queue, 6'h2C), status);
      read_reg(qreg(jobs[tag].queue, 6'h10), head);
      read_reg(qreg(jobs[tag].queue, 6'h0C), tail);
      fail($sformatf(
           "%s: tag 0x%0h never started (QSTATUS 0x%0h, SQ_HEAD %0d, SQ_TAIL %0d)",
           what,
           tag,
           status,
           head,
           tail
           ));
    end
  endtask

  task automatic wait_not_busy(input int unsigned q, input string what);
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      repeat (20) @(posedge clk);
      read_reg(qreg(q, 6'h2C), status);
      polls++;
    end while (status[1] && polls < WAIT_LIMIT / 20);
    if (status[1]) fail($sformatf("%s: queue %0d stays busy", what, q));
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_all_retired(input string what);
    foreach (jobs[tag]) begin
      if (!jobs[tag].allow_requeue) wait_retired(tag, what);
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    jobs.delete();
    start_log.delete();
    fault_written.delete();
    for (int q = 0; q < QUEUES; q++) begin
      sq_tail_shadow[q] = 0;
      sq_size_shadow[q] = 0;
      cq_head_shadow[q] = 0;
      cq_expect_tail[q] = 0;
      cq_size_shadow[q] = 0;
      pending_tags[q].delete();
    end
    memory.delete();
    read_error.delete();
    cpl_error_next   = 0;
    fault_error_next = 0;
    fault_landed     = 0;
    rec_latency      = 0;
    append_count <= '0;
  endtask

  // ==========================================================================
  // Register table, from the register map
  // ==========================================================================

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO,
    ACC_CMD,
    ACC_SIZE,
    ACC_INDEX
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_entry_t;

  reg_entry_t register_table[$];

  function automatic void add_reg(input logic [11:0] addr, input access_e access,
                                  input logic [31:0] reset, input logic [31:0] mask);
    reg_entry_t entry;
    entry.addr   = addr;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    register_table.push_back(entry);
  endfunction

  function automatic void build_register_table();
    register_table.delete();
    add_reg(12'h000, ACC_RO, SPEC_ID, 0);
    add_reg(12'h004, ACC_RO, SPEC_BUILD, 0);
    add_reg(12'h010, ACC_W1C, 0, 0);
    add_reg(12'h014, ACC_RW, 0, 32'h0003_FFFF);
    add_reg(12'h018, ACC_W1C, 0, 0);
    add_reg(12'h020, ACC_RW, 64, 32'h7F);
    add_reg(12'h024, ACC_RW, 16, 32'h1F);
    add_reg(12'h028, ACC_RW, 3, 32'h3);
    add_reg(12'h02C, ACC_RW, 32'h0080_0000, 32'h00FF_FFFF);
    add_reg(12'h030, ACC_RW, 32'h1111_1111, 32'hFFFF_FFFF);
    add_reg(12'h034, ACC_CMD, 0, 0);
    add_reg(12'h040, ACC_RO, 64, 0);
    add_reg(12'h044, ACC_RO, 16, 0);
    add_reg(12'h048, ACC_RO, 3, 0);
    add_reg(12'h04C, ACC_RO, 32'h0080_0000, 0);
    add_reg(12'h050, ACC_RO, 32'h1111_1111, 0);
    add_reg(12'h060, ACC_RW, 0, 32'hFFFF_FFFF);
    add_reg(12'h064, ACC_RW, 0, 32'hFFFF_FFFF);
    add_reg(12'h068, ACC_RW, 0, 32'hFFFF_FFFF);
    add_reg(12'h06C, ACC_CMD, 0, 0);
    add_reg(12'h070, ACC_RW, 0, (BUILD == BUILD_LARGE) ? 32'hF : 32'h0);
    add_reg(12'h074, ACC_RO, 0, 0);
    add_reg(12'h080, ACC_RW, 0, 32'hFFFF_FFFF);
    add_reg(12'h084, ACC_RW, 0, 32'hFFFF_FFFF);
    add_reg(12'h088, ACC_SIZE, 0, 32'hFFFF_FFFF);
    add_reg(12'h08C, ACC_RO, 0, 0);
    add_reg(12'h090, ACC_INDEX, 0, 32'hFFFF_FFFF);
    add_reg(12'h094, ACC_W1C, 0, 0);
    for (int word = 0; word < 8; word++) add_reg(12'h0A0 + 12'(4 * word), ACC_RO, 0, 0);
    add_reg(12'h0C0, ACC_RO, 0, 0);
    add_reg(12'h0FC, ACC_WO, 0, 0);
    for (int n = 0; n < 10; n++) add_reg(12'h100 + 12'(4 * n), ACC_RO, 0, 0);
    for (int q = 0; q < QUEUES; q++) begin
      add_reg(qreg(q, 6'h00), ACC_RW, 0, 32'hFFFF_FFFF);
      add_reg(qreg(q, 6'h04), ACC_RW, 0, 32'hFFFF_FFFF);
      add_reg(qreg(q, 6'h08), ACC_SIZE, 0, 32'hFFFF_FFFF);
      add_reg(qreg(q, 6'h0C), ACC_INDEX, 0, 32'hFFFF_FFFF);
      add_reg(qreg(q, 6'h10), ACC_RO, 0, 0);
      add_reg(qreg(q, 6'h14), ACC_RW, 0, 32'hFFFF_FFFF);
      add_reg(qreg(q, 6'h18), ACC_RW, 0, 32'hFFFF_FFFF);
      add_reg(qreg(q, 6'h1C), ACC_SIZE, 0, 32'hFFFF_FFFF);
      add_reg(qreg(q, 6'h20), ACC_INDEX, 0, 32'hFFFF_FFFF);
      add_reg(qreg(q, 6'h24), ACC_RO, 0, 0);
      add_reg(qreg(q, 6'h28), ACC_RW, 0, 32'h7);
      add_reg(qreg(q, 6'h2C), ACC_W1C, 0, 0);
    end
  endfunction

  // ==========================================================================
  // Register tests
  // ==========================================================================

  task automatic test_reset_values();
    $display("[%s %0d] %s", NAME, now, "test_reset_values");
    apply_reset(5);
    build_register_table();
    foreach (register_table[i]) begin
      check_reg(register_table[i].addr, register_table[i].reset, "reset value");
    end
    expect_eq("settings port at reset", settings, SETTINGS_RESET);
    expect_eq("irq at reset", irq, 0);
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] want;
    $display("[%s %0d] %s", NAME, now, "test_access_types");
    apply_reset(3);
    build_register_table();
    foreach (register_table[i]) begin
      reg_entry_t entry = register_table[i];
      case (entry.access)
        ACC_RW: begin
          write_reg(entry.addr, 32'hFFFF_FFFF);
          check_reg(entry.addr, entry.mask, "all ones written");
          write_reg(entry.addr, 32'h0);
          check_reg(entry.addr, 32'h0, "zero written");
          if (entry.addr[5:0] != 6'h28 || entry.addr < 12'h400) begin
            write_reg(entry.addr, 32'hA5A5_A5A5);
            axil_write(entry.addr, 32'h5A5A_5A5A, 4'b0110, resp);
            expect_eq("strobed write response", resp, AXI_OKAY);
            check_reg(entry.addr, 32'hA55A_5AA5 & entry.mask, "strobed write");
            axil_write(entry.addr, 32'h0000_0000, 4'b0000, resp);
            check_reg(entry.addr, 32'hA55A_5AA5 & entry.mask, "write without strobes");
          end
          write_reg(entry.addr, entry.reset);
        end
        ACC_RO, ACC_W1C: begin
          write_reg(entry.addr, 32'hFFFF_FFFF);
          read_reg(entry.addr, data);
          want = entry.reset;
          // A queue's QCTRL test above has set its quiesce and abort done bits
          if (entry.addr >= 12'h400 && entry.addr[5:0] == 6'h2C) want = 0;
          expect_eq($sformatf("read-only or W1C 0x%03h", entry.addr), data, want);
        end
        ACC_WO: begin
          write_reg(entry.addr, 32'hFFFF_FFFF);
          check_reg(entry.addr, 0, "write-only reads zero");
        end
        ACC_SIZE: begin
          write_reg(entry.addr, 32'd65536);
          check_reg(entry.addr, 32'd65536, "largest ring size");
          write_reg(entry.addr, 32'd65537);
          check_reg(entry.addr, 32'd65536, "ring size above the limit");
          write_reg(entry.addr, 32'hFFFF_FFFF);
          check_reg(entry.addr, 32'd65536, "ring size of all ones");
          axil_write(entry.addr, 32'h0000_0300, 4'b0010, resp);
          check_reg(entry.addr, 32'd65536, "strobed ring size above the limit");
          axil_write(entry.addr, 32'h0000_0000, 4'b0100, resp);
          check_reg(entry.addr, 32'd0, "strobed ring size");
          write_reg(entry.addr, entry.reset);
        end
        ACC_INDEX: begin
          // The ring size sits one word below SQ_TAIL and CQ_HEAD, two below FAULT_HEAD
          logic [11:0] size_addr = (entry.addr == 12'h090) ? 12'h088 : entry.addr - 12'h4;
          write_reg(entry.addr, 32'd3);
          check_reg(entry.addr, 32'd0, "ring index with no ring");
          write_reg(size_addr, 32'd8);
          write_reg(entry.addr, 32'd7);
          check_reg(entry.addr, 32'd7, "last ring index");
          write_reg(entry.addr, 32'd8);
          check_reg(entry.addr, 32'd7, "ring index at the size");
          write_reg(entry.addr, 32'hFFFF_FFFF);
          check_reg(entry.addr, 32'd7, "ring index of all ones");
          axil_write(entry.addr, 32'h0000_0005, 4'b0001, resp);
          check_reg(entry.addr, 32'd5, "strobed ring index");
          write_reg(size_addr, 32'd8);
          check_reg(entry.addr, 32'd0, "ring index after a size write");
          write_reg(size_addr, 32'd0);
        end
        default: ;
      endcase
    end
    // QCTRL set both done bits on every queue with an empty ring
    for (int q = 0; q < QUEUES; q++) begin
      read_reg(qreg(q, 6'h2C), data);
      expect_eq("QSTATUS after W1C", data, 0);
    end
    check_reg(12'h010, (BUILD == BUILD_LARGE) ? 32'h0000_0E00 : 32'h0000_0600,
              "causes of quiesce, abort and fence");
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[$] = '{
        12'h008,
        12'h00C,
        12'h01C,
        12'h038,
        12'h03C,
        12'h054,
        12'h05C,
        12'h078,
        12'h07C,
        12'h098,
        12'h09C,
        12'h0C4,
        12'h0F8,
        12'h164,
        12'h200,
        12'h3FC,
        12'h430,
        12'h43C,
        12'h5F0,
        12'h600,
        12'h800,
        12'hFFC
    };
    logic [31:0] data;
    logic [1:0] resp;
    apply_reset(2);
    foreach (holes[i]) begin
      axil_read(holes[i], data, resp);
      expect_eq($sformatf("unmapped read 0x%03h response", holes[i]), resp, AXI_SLVERR);
      expect_eq($sformatf("unmapped read 0x%03h data", holes[i]), data, 0);
      axil_write(holes[i], 32'hFFFF_FFFF, 4'hF, resp);
      expect_eq($sformatf("unmapped write 0x%03h response", holes[i]), resp, AXI_SLVERR);
    end
    check_reg(12'h014, 0, "IRQ_ENABLE after unmapped writes");
    check_reg(qreg(0, 6'h00), 0, "SQ_BASE_LO after unmapped writes");
  endtask

  // An access in the first cycle after reset, on both channels
  task automatic test_first_cycle();
    logic [31:0] data;
    logic        took_read;
    logic        took_address;
    logic        took_data;
    rst_n   <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    repeat (4) @(posedge clk);
    if (awready || wready || arready || bvalid || rvalid) fail("AXI4-Lite ready or valid in reset");
    $display("[%s %0d] %s", NAME, now, "test_first_cycle");
    apply_reset(0);
    arvalid <= 1'b1;
    araddr  <= 12'h000;
    awvalid <= 1'b1;
    awaddr  <= 12'h014;
    wvalid  <= 1'b1;
    wdata   <= 32'h0000_0123;
    wstrb   <= 4'hF;
    @(posedge clk);
    took_read    = arvalid && arready;
    took_address = awvalid && awready;
    took_data    = wvalid && wready;
    if (!(took_read && took_address && took_data)) begin
      fail("access in the first cycle after reset not accepted at once");
    end
    while (!(arvalid && arready)) @(posedge clk);
    arvalid <= 1'b0;
    fork
      begin
        while (!(awvalid && awready)) @(posedge clk);
        awvalid <= 1'b0;
      end
      begin
        while (!(wvalid && wready)) @(posedge clk);
        wvalid <= 1'b0;
      end
    join
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    expect_eq("first-cycle read data", rdata, SPEC_ID);
    expect_eq("first-cycle read response", rresp, AXI_OKAY);
    rready <= 1'b0;
    bready <= 1'b1;
    while (!bvalid) @(posedge clk);
    @(posedge clk);
    bready <= 1'b0;
    read_reg(12'h014, data);
    expect_eq("first-cycle write", data, 32'h123);
  endtask

  // ==========================================================================
  // Ring tests
  // ==========================================================================

  task automatic run_batches(input int unsigned q, input int unsigned total,
                             input int unsigned batch);
    int unsigned tag;
    int unsigned submitted = 0;
    while (submitted < total) begin
      int unsigned count = (total - submitted < batch) ? total - submitted : batch;
      int unsigned last;
      for (int n = 0; n < count; n++) begin
        tag = new_tag(q, PLAN_OK, $urandom_range(5, 60));
        begin
          desc_beat0_t desc = good_desc(tag);
          void'(place_desc(q, desc, good_positions(desc)));
        end
        last = tag;
      end
      ring_doorbell(q);
      submitted += count;
      wait_retired(last, "ring batch");
      wait_not_busy(q, "ring batch");
      drain_completions(q);
    end
  endtask

  task automatic test_ring_wrap();
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_ring_wrap");
    apply_reset(2);
    setup_queue(0, 4, 4);
    run_batches(0, 11, 3);
    check_reg(qreg(0, 6'h10), sq_tail_shadow[0], "SQ_HEAD after wrap");
    check_reg(qreg(0, 6'h24), cq_expect_tail[0], "CQ_TAIL after wrap");
    expect_eq("SQ_HEAD value", sq_tail_shadow[0], 11 % 4);
    read_reg(12'h010, data);
    expect_eq("completion cause of queue 0", data[0], 1);

    // Ring base writes while enabled are ignored
    write_reg(qreg(0, 6'h00), 32'h0000_1000);
    check_reg(qreg(0, 6'h00), sq_base_of(0) [31:0], "SQ_BASE_LO written while enabled");
    write_reg(qreg(0, 6'h08), 32'd9);
    check_reg(qreg(0, 6'h08), 32'd4, "SQ_SIZE written while enabled");
    write_reg(12'h010, 32'h1);
    read_reg(12'h010, data);
    expect_eq("completion cause cleared", data[0], 0);
    wait_all_retired("ring wrap");
  endtask

  // A full completion ring holds the queue back, counting every landed record
  task automatic test_cq_full();
    int unsigned tags[5];
    $display("[%s %0d] %s", NAME, now, "test_cq_full");
    apply_reset(2);
    setup_queue(0, 8, 4);
    for (int n = 0; n < 5; n++) begin
      desc_beat0_t desc;
      tags[n] = new_tag(0, PLAN_OK, $urandom_range(1, 20));
      desc    = good_desc(tags[n]);
      void'(place_desc(0, desc, good_positions(desc)));
    end
    ring_doorbell(0);
    wait_retired(tags[2], "full completion ring");
    repeat (500) @(posedge clk);
    check_reg(qreg(0, 6'h24), 32'd3, "CQ_TAIL of a full ring");
    check_reg(qreg(0, 6'h10), 32'd3, "SQ_HEAD held by a full ring");
    if (jobs[tags[3]].starts != 0) fail("job started with the completion ring full");
    drain_completions(0);
    wait_retired(tags[4], "ring freed by the host");
    wait_not_busy(0, "ring freed by the host");
    check_reg(qreg(0, 6'h24), 32'd1, "CQ_TAIL after the wrap");
  endtask

  task automatic test_desc_errors();
    int unsigned starts_before;
    desc_beat0_t desc;
    desc_beat1_t positions;
    int unsigned tag;
    int unsigned last;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_desc_errors");
    apply_reset(2);
    starts_before = starts_total;
    setup_queue(1, 32, 32);
    for (int check = 0; check < 16; check++) begin
      plan_e plan = (check < 12) ? PLAN_DESC_ERROR : PLAN_OK;
      tag       = new_tag(1, plan, 10);
      desc      = good_desc(tag);
      positions = good_positions(desc);
      case (check)
        0:       desc.head_dim = 8'd32;
        1:       desc.head_dim = 8'd0;
        2:       desc.group_size = 8'd0;
        3:       desc.group_size = 8'(GROUP + 1);
        4:       desc.context_length = 32'd0;
        5:       desc.context_length = 32'd131073;
        6:       positions[desc.group_size-1] = desc.context_length;
        7:       desc.kv_base[11] = 1'b1;
        8:       desc.q_base[5] = 1'b1;
        9:       desc.out_base[3] = 1'b1;
        10:      desc.bt_base[2] = 1'b1;
        11:      desc.bt_length = (desc.context_length + 63) / 64 - 1;
        12:      desc.bt_length = (desc.context_length + 63) / 64;
        13: begin
          desc.group_size     = 8'(GROUP);
          desc.context_length = 32'd131072;
          desc.bt_length      = 32'd2048;
          positions           = good_positions(desc);
        end
        14: begin
          desc.group_size = 8'd1;
          positions       = good_positions(desc);
          positions[1]    = 32'hFFFF_FFFF;
        end
        default: desc.context_length = 32'd1;
      endcase
      if (check == 15) positions = good_positions(desc);
      void'(place_desc(1, desc, positions));
      ring_doorbell(1);
      last = tag;
    end
    wait_retired(last, "descriptor checks");
    wait_all_retired("descriptor checks");
    wait_not_busy(1, "descriptor checks");
    check_reg(qreg(1, 6'h10), 32'd16, "SQ_HEAD after descriptor errors");
    expect_eq("jobs started", starts_total - starts_before, 4);
    read_reg(qreg(1, 6'h2C), data);
    expect_eq("queue not stopped by DESC_ERROR", data[4], 0);
  endtask

  // ==========================================================================
  // Weighted round robin
  // ==========================================================================

  task automatic test_wrr();
    int unsigned weight [4] = '{3, 1, 2, 0};
    int unsigned counted[4];
    int unsigned per_round = 0;
    int unsigned rounds    = 4;
    int unsigned tag;
    $display("[%s %0d] %s", NAME, now, "test_wrr");
    apply_reset(2);
    if (BUILD == BUILD_LARGE) begin
      // One cluster in service, so queues compete
      write_reg(12'h070, 32'hE);
    end
    write_reg(12'h030, {16'h1111, 4'(weight[3]), 4'(weight[2]), 4'(weight[1]), 4'(weight[0])});
    write_reg(12'h034, 32'h1);
    repeat (20) @(posedge clk);
    check_reg(12'h050, {16'h1111, 4'(weight[3]), 4'(weight[2]), 4'(weight[1]), 4'(weight[0])},
              "active weights");
    for (int q = 0; q < 4; q++) begin
      per_round += (weight[q] == 0) ? 1 : weight[q];
      counted[q] = 0;
    end
    // Descriptors first, doorbells together, so every queue has work from the start
    for (int q = 0; q < 4; q++) begin
      setup_queue(q, 32, 32);
      write_reg(qreg(q, 6'h28), 32'h0);
      for (int n = 0; n < 20; n++) begin
        desc_beat0_t desc;
        tag  = new_tag(q, PLAN_OK, 30);
        desc = good_desc(tag);
        void'(place_desc(q, desc, good_positions(desc)));
      end
    end
    start_log.delete();
    for (int q = 0; q < 4; q++) ring_doorbell(q);
    for (int q = 0; q < 4; q++) write_reg(qreg(q, 6'h28), 32'h1);
    for (
        int waited = 0; waited < WAIT_LIMIT && start_log.size() < per_round * rounds; waited++
    ) begin
      @(posedge clk);
    end
    for (int n = 0; n < per_round * rounds; n++) counted[start_log[n]]++;
    for (int q = 0; q < 4; q++) begin
      int unsigned want = rounds * ((weight[q] == 0) ? 1 : weight[q]);
      if (counted[q] + 1 < want || counted[q] > want + 1) begin
        fail($sformatf(
             "WRR: queue %0d started %0d of %0d jobs, expected %0d",
             q,
             counted[q],
             per_round * rounds,
             want
             ));
      end
    end
    wait_all_retired("WRR");
  endtask

  // A long job of a heavily weighted queue must not leave clusters idle
  task automatic test_wrr_long_job();
    int unsigned long_tag;
    int unsigned tag;
    int unsigned short_tags[$];
    $display("[%s %0d] %s", NAME, now, "test_wrr_long_job");
    apply_reset(2);
    write_reg(12'h030, 32'h1111_111F);
    write_reg(12'h034, 32'h1);
    setup_queue(0, 16, 16);
    setup_queue(1, 16, 16);
    submit(0, PLAN_LONG, 4000, long_tag);
    for (int n = 0; n < 3; n++) submit(0, PLAN_OK, 30, tag);
    for (int n = 0; n < 6; n++) begin
      submit(1, PLAN_OK, 30, tag);
      short_tags.push_back(tag);
    end
    foreach (short_tags[n]) wait_retired(short_tags[n], "short jobs beside a long one");
    if (jobs[long_tag].retired) fail("short jobs waited for the long job of a weighted queue");
    wait_all_retired("long job of a weighted queue");
  endtask

  // ==========================================================================
  // Descriptor read error
  // ==========================================================================

  task automatic test_read_error();
    int unsigned tags[3];
    int unsigned other;
    logic [31:0] data;
    logic [63:0] bad_line;
    $display("[%s %0d] %s", NAME, now, "test_read_error");
    apply_reset(2);
    write_reg(12'h080, FAULT_REGION[31:0]);
    write_reg(12'h084, FAULT_REGION[63:32]);
    write_reg(12'h088, 32'd8);
    setup_queue(0, 8, 8);
    setup_queue(1, 8, 8);
    bad_line = sq_base_of(0) + 64'(128 * 1) + 64;
    read_error[bad_line>>6] = 1'b1;
    for (int n = 0; n < 3; n++) begin
      desc_beat0_t desc;
      tags[n] = new_tag(0, PLAN_OK, 20);
      desc    = good_desc(tags[n]);
      void'(place_desc(0, desc, good_positions(desc)));
    end
    ring_doorbell(0);
    for (int n = 0; n < 3; n++) submit(1, PLAN_OK, 20, other);
    wait_retired(tags[0], "before the read error");
    wait_retired(other, "other queue during a read error");
    repeat (200) @(posedge clk);
    read_reg(qreg(0, 6'h2C), data);
    expect_eq("QSTATUS.stopped after read error", data[4], 1);
    expect_eq("QSTATUS.busy after read error", data[1], 0);
    check_reg(qreg(0, 6'h10), 32'd1, "SQ_HEAD held at the failing descriptor");
    check_reg(12'h018, 32'h0000_0100, "ERROR bit of queue 0");
    read_reg(12'h010, data);
    expect_eq("IRQ queue stop cause", data[15], 1);
    expect_eq("IRQ fault cause", data[8], 1);
    check_reg(12'h0A0, 32'd0, "FAULT_LAST tag of a descriptor read");
    read_reg(12'h0A4, data);
    expect_eq("FAULT_LAST cause", data[7:0], FC_DESC_READ);
    expect_eq("FAULT_LAST queue", data[11:8], 0);
    expect_eq("FAULT_LAST source", data[15:12], FS_CMD);
    expect_eq("FAULT_LAST cluster", data[23:16], 8'hFF);
    check_reg(12'h0A8, bad_line[31:0], "FAULT_LAST address low");
    check_reg(12'h0AC, bad_line[63:32], "FAULT_LAST address high");
    check_reg(12'h08C, 32'd1, "FAULT_TAIL after descriptor fault");
    if (jobs[tags[1]].retired) fail("job with a failed descriptor read retired");

    // Clear, re-enable and finish
    read_error.delete();
    write_reg(12'h018, 32'h0000_0100);
    check_reg(12'h018, 32'h0, "ERROR cleared");
    write_reg(qreg(0, 6'h28), 32'h1);
    read_reg(qreg(0, 6'h2C), data);
    expect_eq("still stopped without a disable", data[4], 1);
    write_reg(qreg(0, 6'h28), 32'h0);
    write_reg(qreg(0, 6'h28), 32'h1);
    read_reg(qreg(0, 6'h2C), data);
    expect_eq("stopped cleared by enable", data[4], 0);
    wait_all_retired("after read error");
    expect_eq("fault records written", fault_written.size(), 1);
  endtask

  // ==========================================================================
  // Append fence
  // ==========================================================================

  task automatic park_job(input int unsigned q, input int unsigned fence_count,
                          output int unsigned tag);
    desc_beat0_t desc;
    tag                  = new_tag(q, PLAN_OK, 20);
    desc                 = good_desc(tag);
    desc.append_fence_en = 1'b1;
    desc.append_fence    = fence_count;
    void'(place_desc(q, desc, good_positions(desc)));
    ring_doorbell(q);
  endtask

  task automatic wait_status_bit(input int unsigned q, input int unsigned bit_index,
                                 input logic value, input string what);
    logic [31:0] data;
    int unsigned polls = 0;
    do begin
      repeat (10) @(posedge clk);
      read_reg(qreg(q, 6'h2C), data);
      polls++;
    end while (data[bit_index] != value && polls < 2000);
    if (data[bit_index] != value)
      fail($sformatf("%s: QSTATUS[%0d] of queue %0d never %0b", what, bit_index, q, value));
  endtask

  task automatic test_fence_park();
    int unsigned parked;
    int unsigned other;
    int unsigned starts_before;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_fence_park");
    apply_reset(2);
    append_count <= 32'd2;
    setup_queue(0, 8, 8);
    setup_queue(1, 8, 8);
    park_job(0, 5, parked);
    wait_status_bit(0, 5, 1'b1, "fence wait");
    for (int n = 0; n < 3; n++) submit(1, PLAN_OK, 20, other);
    wait_retired(other, "other queue while a job is parked");
    if (jobs[parked].starts != 0) fail("parked job started before its fence");

    // A commit does not wait for the parked job
    write_reg(12'h024, 32'd9);
    write_reg(12'h034, 32'd1);
    repeat (30) @(posedge clk);
    check_reg(12'h044, 32'd9, "commit with a parked job");
    check_reg(12'h034, 32'd0, "commit not pending");
    read_reg(qreg(0, 6'h2C), data);
    expect_eq("still parked", data[5], 1);
    append_count <= 32'd4;
    repeat (40) @(posedge clk);
    if (jobs[parked].starts != 0) fail("parked job started below its fence");
    append_count <= 32'd5;
    wait_retired(parked, "fence met");

    // Abort removes a parked job with ABORTED
    park_job(0, 100, parked);
    jobs[parked].allow_aborted = 1'b1;
    wait_status_bit(0, 5, 1'b1, "second park");
    write_reg(qreg(0, 6'h28), 32'h5);
    wait_retired(parked, "abort of a parked job");
    expect_eq("parked abort status", jobs[parked].status, ST_ABORTED);
    wait_status_bit(0, 3, 1'b1, "abort done");
    write_reg(qreg(0, 6'h28), 32'h1);

    // Quiesce leaves it in its ring
    park_job(0, 100, parked);
    jobs[parked].allow_requeue = 1'b1;
    wait_status_bit(0, 5, 1'b1, "third park");
    starts_before = starts_total;
    write_reg(qreg(0, 6'h28), 32'h3);
    wait_status_bit(0, 2, 1'b1, "quiesce done");
    read_reg(qreg(0, 6'h2C), data);
    expect_eq("busy after quiesce of a parked job", data[1], 0);
    check_reg(qreg(0, 6'h10), jobs[parked].sq_index, "SQ_HEAD after quiesce");
    if (jobs[parked].retired) fail("quiesced parked job got a record");
    write_reg(qreg(0, 6'h28), 32'h1);
    wait_status_bit(0, 5, 1'b1, "parked again");
    append_count <= 32'd100;
    wait_retired(parked, "requeued parked job");
    expect_eq("no other start", starts_total, starts_before + 1);
    jobs[parked].allow_requeue = 1'b0;
    wait_all_retired("fence");
  endtask

  // ==========================================================================
  // Settings commit
  // ==========================================================================

  task automatic test_commit();
    int unsigned long_tag;
    int unsigned next_tag;
    int unsigned starts_before;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_commit");
    apply_reset(2);
    setup_queue(0, 8, 8);
    setup_queue(1, 8, 8);
    submit(0, PLAN_LONG, 3000, long_tag);
    wait_started(long_tag, "long job start");
    write_reg(12'h030, 32'h1234_5678);
    write_reg(12'h020, 32'd17);
    write_reg(12'h028, 32'd1);
    write_reg(12'h02C, 32'h0012_3456);
    write_reg(12'h034, 32'd1);
    starts_before = starts_total;
    submit(1, PLAN_OK, 10, next_tag);
    repeat (300) @(posedge clk);
    check_reg(12'h034, 32'd1, "commit pending while a job runs");
    check_reg(12'h050, 32'h1111_1111, "active weights held");
    expect_eq("settings port held", settings, SETTINGS_RESET);
    expect_eq("no dispatch while a commit is pending", starts_total, starts_before);
    wait_retired(long_tag, "long job");
    wait_retired(next_tag, "job after the commit");
    check_reg(12'h034, 32'd0, "commit done");
    check_reg(12'h050, 32'h1234_5678, "active weights");
    check_reg(12'h040, 32'd17, "active read limit");
    check_reg(12'h048, 32'd1, "active flags");
    check_reg(12'h04C, 32'h0012_3456, "active pool");
    expect_eq("settings port weights", settings.weights, 32'h1234_5678);
    expect_eq("settings port read limit", settings.rd_id_limit, 17);
    expect_eq("settings port tenant check", settings.tenant_check, 0);
    read_reg(12'h010, data);
    expect_eq("commit cause", data[13], 1);
  endtask

  // ==========================================================================
  // Quiesce, abort and job errors
  // ==========================================================================

  task automatic test_abort_quiesce();
    int unsigned tag;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_abort_quiesce");
    apply_reset(2);
    setup_queue(0, 32, 32);

    // Quiesce a running job: no record, back in its ring, runs again
    submit(0, PLAN_LONG, 5000, tag);
    jobs[tag].allow_requeue = 1'b1;
    wait_started(tag, "job start");
    repeat (50) @(posedge clk);
    write_reg(qreg(0, 6'h28), 32'h3);
    wait_status_bit(0, 2, 1'b1, "quiesce of a running job");
    if (!jobs[tag].stop_seen) fail("quiesce did not stop the job");
    if (!jobs[tag].idle_after_stop) fail("quiesce done before the cluster was idle");
    if (jobs[tag].retired) fail("quiesced job got a record");
    read_reg(qreg(0, 6'h2C), data);
    expect_eq("busy after quiesce", data[1], 0);
    check_reg(qreg(0, 6'h10), jobs[tag].sq_index, "SQ_HEAD moved back");
    read_reg(12'h010, data);
    expect_eq("quiesce cause", data[9], 1);
    jobs[tag].run_cycles = 40;
    write_reg(qreg(0, 6'h2C), 32'h4);
    read_reg(qreg(0, 6'h2C), data);
    expect_eq("quiesce done cleared", data[2], 0);
    write_reg(qreg(0, 6'h28), 32'h1);
    wait_retired(tag, "quiesced job after re-enable");
    expect_eq("quiesced job starts", jobs[tag].starts, 2);
    jobs[tag].allow_requeue = 1'b0;

    // Abort a running job
    submit(0, PLAN_LONG, 5000, tag);
    jobs[tag].allow_aborted = 1'b1;
    wait_started(tag, "job start");
    repeat (30) @(posedge clk);
    write_reg(qreg(0, 6'h28), 32'h5);
    wait_retired(tag, "abort of a running job");
    expect_eq("aborted status", jobs[tag].status, ST_ABORTED);
    wait_status_bit(0, 3, 1'b1, "abort done");
    wait_status_bit(0, 1, 1'b0, "abort busy");
    read_reg(12'h010, data);
    expect_eq("abort cause", data[10], 1);
    write_reg(qreg(0, 6'h28), 32'h1);

    // Abort after writeback entry does not stop the job
    submit(0, PLAN_OK, 20, tag);
    jobs[tag].write_cycles = 400;
    wait_started(tag, "writeback job start");
    for (int waited = 0; waited < WAIT_LIMIT && !cl_entered[jobs[tag].cluster]; waited++) begin
      @(posedge clk);
    end
    if (!cl_entered[jobs[tag].cluster]) fail("job never entered writeback");
    write_reg(qreg(0, 6'h28), 32'h5);
    wait_retired(tag, "abort in writeback");
    expect_eq("writeback job keeps its status", jobs[tag].status, ST_OK);
    wait_status_bit(0, 3, 1'b1, "abort done after writeback");
    write_reg(qreg(0, 6'h28), 32'h1);

    // Abort written in the very cycle writeback takes the job. The model
    // watches the register write only to line up the two events.
    for (int n = 0; n < 2; n++) begin
      submit(0, PLAN_OK, 5, tag);
      jobs[tag].enter_on_write = 1'b1;
      wait_started(tag, "same-cycle job start");
      repeat (20) @(posedge clk);
      write_reg(qreg(0, 6'h28), (n == 0) ? 32'h5 : 32'h3);
      wait_retired(tag, "abort or quiesce at writeback entry");
      expect_eq("same-cycle entry keeps its status", jobs[tag].status, ST_OK);
      if (jobs[tag].stop_seen) fail("job stopped in the cycle it entered writeback");
      wait_status_bit(0, (n == 0) ? 3 : 2, 1'b1, "done after same-cycle entry");
      write_reg(qreg(0, 6'h28), 32'h1);
    end

    // Quiesce with nothing in flight ends at once
    write_reg(qreg(0, 6'h28), 32'h3);
    wait_status_bit(0, 2, 1'b1, "quiesce of an idle queue");
    write_reg(qreg(0, 6'h28), 32'h1);

    // Read error meets an abort: exactly one record, either status
    for (int n = 0; n < 6; n++) begin
      submit(0, PLAN_READ_ERROR, 40 + n, tag);
      jobs[tag].allow_aborted = 1'b1;
      wait_started(tag, "job start");
      repeat (30 + $urandom_range(0, 15)) @(posedge clk);
      write_reg(qreg(0, 6'h28), 32'h5);
      wait_retired(tag, "read error against abort");
      if (jobs[tag].status != ST_READ_ERROR && jobs[tag].status != ST_ABORTED) begin
        fail("read error against abort: wrong status");
      end
      wait_status_bit(0, 3, 1'b1, "abort done against read error");
      write_reg(qreg(0, 6'h2C), 32'h8);
      write_reg(qreg(0, 6'h28), 32'h1);
    end
    wait_all_retired("abort and quiesce");
  endtask

  task automatic test_job_errors();
    int unsigned tag;
    $display("[%s %0d] %s", NAME, now, "test_job_errors");
    apply_reset(2);
    setup_queue(2, 16, 16);
    for (int n = 0; n < 8; n++) begin
      plan_e plan = (n % 3 == 0) ? PLAN_READ_ERROR : (n % 3 == 1) ? PLAN_FAULT : PLAN_WRITE_ERROR;
      submit(2, plan, $urandom_range(5, 50), tag);
    end
    wait_retired(tag, "job errors");
    wait_all_retired("job errors");
  endtask

  task automatic test_record_error();
    int unsigned tag;
    int unsigned other;
    logic [31:0] data;
    fault_rec_t record;
    $display("[%s %0d] %s", NAME, now, "test_record_error");
    apply_reset(2);
    setup_queue(3, 8, 8);
    cpl_error_next = 1;
    submit(3, PLAN_OK, 10, tag);
    wait_retired(tag, "record write error");
    wait_status_bit(3, 4, 1'b1, "stopped by record write error");
    check_reg(12'h018, 32'h0000_0008, "ERROR bit of queue 3");
    read_reg(12'h010, data);
    expect_eq("record error cause", data[14], 1);
    expect_eq("no completion cause", data[3], 0);
    expect_eq("queue idle cause of a stopped queue", data[17], 1);
    check_reg(qreg(3, 6'h24), 32'd0, "CQ_TAIL after failed record");
    read_reg(qreg(3, 6'h2C), data);
    expect_eq("busy after failed record", data[1], 0);
    if (jobs[tag].landed) fail("failed record counted as landed");
    write_reg(qreg(3, 6'h28), 32'h0);
    write_reg(qreg(3, 6'h28), 32'h1);
    submit(3, PLAN_OK, 10, tag);
    wait_retired(tag, "after record write error");
    wait_not_busy(3, "after record write error");
    check_reg(qreg(3, 6'h24), 32'd1, "CQ_TAIL after a good record");

    // Fault record write error stops the record's queue and moves no tail
    write_reg(12'h080, FAULT_REGION[31:0]);
    write_reg(12'h084, FAULT_REGION[63:32]);
    write_reg(12'h088, 32'd8);
    fault_error_next = 1;
    record           = '0;
    record.tag       = 32'hFEED_0001;
    record.qid       = 4'd5;
    record.cause     = FC_KEY_READ;
    record.source    = FS_FETCH;
    record.cluster   = 8'd0;
    fault_send.push_back(record);
    wait_status_bit(5, 4, 1'b1, "stopped by fault record write error");
    read_reg(12'h018, data);
    expect_eq("ERROR bit of queue 5", data[5], 1);
    check_reg(12'h08C, 32'd0, "FAULT_TAIL after a failed fault record");
    check_reg(12'h0A0, 32'hFEED_0001, "FAULT_LAST tag of RECORD_WRITE");
    check_reg(12'h0A4, {8'd0, 8'd0, 4'(FS_WB), 4'd5, 8'(FC_RECORD_WRITE)},
              "FAULT_LAST RECORD_WRITE");
    check_reg(12'h0A8, FAULT_REGION[31:0], "FAULT_LAST address of the failed entry");
    check_reg(12'h0AC, FAULT_REGION[63:32], "FAULT_LAST address high");

    // An append fault names no queue, so its failed record stops none
    write_reg(12'h018, 32'hFFFF_FFFF);
    write_reg(12'h010, 32'hFFFF_FFFF);
    setup_queue(7, 8, 8);
    submit(7, PLAN_LONG, 600, other);
    fault_error_next = 1;
    record           = '0;
    record.tag       = 32'hFEED_0002;
    record.qid       = 4'hF;
    record.cause     = FC_APPEND_XLATE;
    record.source    = FS_APPEND;
    record.cluster   = 8'hFF;
    fault_send.push_back(record);
    for (int polls = 0; polls < 200; polls++) begin
      read_reg(12'h010, data);
      if (data[14]) break;
    end
    expect_eq("record error cause of an append fault", data[14], 1);
    check_reg(12'h018, 32'd0, "ERROR after an append fault record failed");
    read_reg(qreg(7, 6'h2C), data);
    expect_eq("queue 7 not stopped by an append fault", data[4], 0);
    check_reg(12'h0A4, {8'd0, 8'hFF, 4'(FS_WB), 4'hF, 8'(FC_RECORD_WRITE)},
              "FAULT_LAST of an append RECORD_WRITE");
    check_reg(12'h08C, 32'd0, "FAULT_TAIL after two failed fault records");

    // The next record takes the entry the failed ones left
    record.tag = 32'hFEED_0003;
    fault_send.push_back(record);
    for (int waited = 0; waited < 2000 && fault_landed == 0; waited++) @(posedge clk);
    check_reg(12'h08C, 32'd1, "FAULT_TAIL after a good fault record");
    expect_eq("fault ring entry 0", read_record(FAULT_REGION) == record, 1);
    wait_retired(other, "queue 7 beside append faults");
    expect_eq("queue 7 job status", jobs[other].status, ST_OK);
  endtask

  // ==========================================================================
  // Slow writes: done bits, busy, CQ_TAIL and the queue-idle cause
  // ==========================================================================

  // Polls QSTATUS until a done bit is set, and returns the cycles it took
  task automatic time_done(input int unsigned q, input int unsigned bit_index,
                           output int unsigned cycles, output logic [31:0] status);
    int unsigned start = now;
    do begin
      read_reg(qreg(q, 6'h2C), status);
    end while (!status[bit_index] && now - start < 5000);
    cycles = now - start;
  endtask

  task automatic test_slow_writes();
    int unsigned tag;
    int unsigned long_tag;
    int unsigned cycles;
    logic [31:0] data;
    logic [31:0] status;
    $display("[%s %0d] %s", NAME, now, "test_slow_writes");
    apply_reset(2);
    setup_queue(2, 8, 8);
    rec_latency = 600;

    // Quiesce and abort of a job in writeback end without waiting for its
    // record, and busy holds until the record has landed
    for (int n = 0; n < 2; n++) begin
      submit(2, PLAN_OK, 10, tag);
      jobs[tag].write_cycles = 600;
      wait_started(tag, "slow writeback start");
      for (int waited = 0; waited < WAIT_LIMIT && !cl_entered[jobs[tag].cluster]; waited++) begin
        @(posedge clk);
      end
      write_reg(12'h010, 32'hFFFF_FFFF);
      write_reg(qreg(2, 6'h28), (n == 0) ? 32'h3 : 32'h5);
      time_done(2, (n == 0) ? 2 : 3, cycles, status);
      if (!status[(n==0)?2 : 3]) fail("done never set for a job in writeback");
      if (cycles > 100) fail($sformatf("done took %0d cycles for a job in writeback", cycles));
      expect_eq("busy at done with the record outstanding", status[1], 1);
      if (jobs[tag].landed) fail("record landed before the done check");
      read_reg(12'h010, data);
      expect_eq("no queue idle cause while busy", data[17], 0);
      while (status[1]) read_reg(qreg(2, 6'h2C), status);
      if (!jobs[tag].landed) fail("busy cleared before the record landed");
      expect_eq("writeback job status", jobs[tag].status, ST_OK);
      read_reg(12'h010, data);
      expect_eq("completion cause after the record", data[2], 1);
      expect_eq("queue idle cause with a stop requested", data[17], 1);
      expect_eq("quiesce or abort cause", data[(n==0)?9 : 10], 1);
      write_reg(qreg(2, 6'h28), 32'h1);
    end

    // CQ_TAIL and the completion cause wait for the record's response
    write_reg(12'h010, 32'hFFFF_FFFF);
    submit(2, PLAN_OK, 10, tag);
    wait_retired(tag, "slow record");
    read_reg(qreg(2, 6'h24), data);
    if (!jobs[tag].landed) begin
      expect_eq("CQ_TAIL before the record landed", data, cq_expect_tail[2]);
      read_reg(12'h010, data);
      expect_eq("no completion cause before the record landed", data[2], 0);
      read_reg(qreg(2, 6'h2C), status);
      expect_eq("busy before the record landed", status[1], 1);
    end else begin
      fail("record landed before CQ_TAIL was read");
    end
    wait_not_busy(2, "slow record");
    if (!jobs[tag].landed) fail("slow record never landed");
    check_reg(qreg(2, 6'h24), cq_expect_tail[2], "CQ_TAIL after the record landed");
    drain_completions(2);

    // No queue-idle cause while the ring still holds work
    rec_latency = 0;
    write_reg(12'h010, 32'hFFFF_FFFF);
    tag = new_tag(2, PLAN_OK, 10);
    begin
      desc_beat0_t desc = good_desc(tag);
      void'(place_desc(2, desc, good_positions(desc)));
    end
    long_tag = new_tag(2, PLAN_LONG, 1500);
    begin
      desc_beat0_t desc = good_desc(long_tag);
      void'(place_desc(2, desc, good_positions(desc)));
    end
    ring_doorbell(2);
    wait_started(long_tag, "second job of a pair");
    read_reg(12'h010, data);
    expect_eq("no queue idle cause between two jobs", data[17], 0);
    expect_eq("completion cause of the first", data[2], 1);
    wait_retired(long_tag, "second job of a pair");
    wait_not_busy(2, "second job of a pair");
    read_reg(12'h010, data);
    expect_eq("queue idle cause with an empty ring", data[17], 1);

    // Disabling a queue lets its job finish and then reports it idle
    write_reg(12'h010, 32'hFFFF_FFFF);
    tag = new_tag(2, PLAN_LONG, 800);
    begin
      desc_beat0_t desc = good_desc(tag);
      void'(place_desc(2, desc, good_positions(desc)));
    end
    submit(2, PLAN_OK, 10, long_tag);
    write_reg(qreg(2, 6'h0C), sq_tail_shadow[2]);
    wait_started(tag, "job of a queue being disabled");
    write_reg(qreg(2, 6'h28), 32'h0);

    // Ring registers of a busy queue keep their values
    write_reg(qreg(2, 6'h08), 32'd4);
    write_reg(qreg(2, 6'h1C), 32'd4);
    check_reg(qreg(2, 6'h08), 32'd8, "SQ_SIZE written while busy");
    check_reg(qreg(2, 6'h1C), 32'd8, "CQ_SIZE written while busy");
    wait_retired(tag, "job of a disabled queue");
    wait_not_busy(2, "disabled queue");
    read_reg(12'h010, data);
    expect_eq("queue idle cause of a disabled queue", data[17], 1);
    if (jobs[long_tag].starts != 0) fail("disabled queue took a descriptor");
    jobs[long_tag].allow_requeue = 1'b1;
  endtask

  // ==========================================================================
  // Quiesce and abort with the record write held off
  // ==========================================================================

  // Waits for the completion record of a queue to be offered on the write
  // channel, which the bench holds off
  task automatic wait_record_offered(input int unsigned q, input string what);
    int unsigned waited = 0;
    while (!(rec.req_valid && !rec.req_fault && rec.req_queue == QUEUE_W'(q)) &&
           waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!rec.req_valid) fail($sformatf("%s: no record offered for queue %0d", what, q));
  endtask

  task automatic test_record_held();
    int unsigned tag;
    int unsigned next_tag;
    int unsigned cycles;
    int unsigned done_bit;
    logic [31:0] status;
    $display("[%s %0d] %s", NAME, now, "test_record_held");
    apply_reset(2);
    setup_queue(1, 8, 8);

    // Writeback done, writeback error, read error, then an abort after
    // writeback. The second job of each pair waits in the ring.
    for (int n = 0; n < 4; n++) begin
      plan_e plan = (n == 1) ? PLAN_WRITE_ERROR : (n == 2) ? PLAN_READ_ERROR : PLAN_OK;
      done_bit = (n == 3) ? 3 : 2;
      rec_ready_pct = 0;
      submit(1, plan, 10 + 7 * n, tag);
      submit(1, PLAN_OK, 10, next_tag);
      wait_record_offered(1, "record held off");
      repeat ($urandom_range(0, 6)) @(posedge clk);
      if (jobs[tag].retired) fail("held record was taken");

      write_reg(qreg(1, 6'h28), (n == 3) ? 32'h5 : 32'h3);
      time_done(1, done_bit, cycles, status);
      if (!status[done_bit]) fail("done never set with the record write held off");
      else if (cycles > 20)
        fail($sformatf("done took %0d cycles with the record write held off", cycles));
      expect_eq("busy while the record is held", status[1], 1);
      if (jobs[tag].retired) fail("record taken before the done check");

      // Nothing more leaves the ring while the record waits
      repeat (50) @(posedge clk);
      if (jobs[next_tag].starts != 0) fail("job left the ring of a quiesced queue");
      read_reg(qreg(1, 6'h2C), status);
      expect_eq("busy still set", status[1], 1);

      rec_ready_pct = 70;
      wait_retired(tag, "held record");
      wait_not_busy(1, "held record");
      if (!jobs[tag].landed) fail("busy cleared before the held record landed");
      if (n == 3) expect_eq("writeback job status under abort", jobs[tag].status, ST_OK);
      if (jobs[next_tag].starts != 0) fail("job started before the queue was enabled again");

      write_reg(qreg(1, 6'h2C), 32'h1 << done_bit);
      write_reg(qreg(1, 6'h28), 32'h1);
      wait_retired(next_tag, "job after the held record");
      expect_eq("one start for the job after the held record", jobs[next_tag].starts, 1);
      wait_not_busy(1, "job after the held record");
      drain_completions(1);
    end
    wait_all_retired("record held off");
  endtask

  // ==========================================================================
  // Quiesce and abort of a job staged for a cluster
  // ==========================================================================

  task automatic test_staged_stop();
    int unsigned tag;
    int unsigned long_tags[CLUSTERS];
    int unsigned waited;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_staged_stop");
    apply_reset(2);
    setup_queue(1, 8, 8);
    for (int c = 0; c < CLUSTERS; c++) setup_queue(2 + c, 8, 8);

    for (int n = 0; n < 2; n++) begin
      // Every cluster busy, so the next job is fetched and staged
      for (int c = 0; c < CLUSTERS; c++) begin
        submit(2 + c, PLAN_LONG, 2500, long_tags[c]);
        wait_started(long_tags[c], "long job");
      end
      submit(1, PLAN_OK, 20, tag);
      waited = 0;
      while (!u_dut.dispatch_ready[1] && waited < WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (!u_dut.dispatch_ready[1]) fail("job never staged");
      repeat ($urandom_range(0, 5)) @(posedge clk);

      if (n == 0) begin
        jobs[tag].allow_requeue = 1'b1;
        write_reg(qreg(1, 6'h28), 32'h3);
        wait_status_bit(1, 2, 1'b1, "quiesce of a staged job");
        read_reg(qreg(1, 6'h2C), data);
        expect_eq("busy after quiesce of a staged job", data[1], 0);
        check_reg(qreg(1, 6'h10), jobs[tag].sq_index, "SQ_HEAD after quiesce of a staged job");
        if (jobs[tag].starts != 0) fail("quiesced staged job started");
        write_reg(qreg(1, 6'h2C), 32'h4);
        write_reg(qreg(1, 6'h28), 32'h1);
        wait_retired(tag, "staged job after quiesce");
        expect_eq("starts of a requeued staged job", jobs[tag].starts, 1);
        jobs[tag].allow_requeue = 1'b0;
      end else begin
        jobs[tag].allow_aborted = 1'b1;
        write_reg(qreg(1, 6'h28), 32'h5);
        wait_retired(tag, "abort of a staged job");
        expect_eq("staged abort status", jobs[tag].status, ST_ABORTED);
        expect_eq("aborted staged job starts", jobs[tag].starts, 0);
        wait_status_bit(1, 3, 1'b1, "abort done of a staged job");
        write_reg(qreg(1, 6'h2C), 32'h8);
        write_reg(qreg(1, 6'h28), 32'h1);
      end
      for (int c = 0; c < CLUSTERS; c++) wait_retired(long_tags[c], "long job");
    end
    wait_all_retired("staged stop");
  endtask

  // ==========================================================================
  // Fault ring: records in flight
  // ==========================================================================

  task automatic test_fault_in_flight();
    fault_rec_t first;
    fault_rec_t second;
    fault_rec_t third;
    $display("[%s %0d] %s", NAME, now, "test_fault_in_flight");
    apply_reset(2);
    write_reg(12'h080, FAULT_REGION[31:0]);
    write_reg(12'h084, FAULT_REGION[63:32]);
    write_reg(12'h088, 32'd2);
    rec_latency = 400;
    first = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    second = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    third = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    fault_send.push_back(first);
    for (int waited = 0; waited < 2000 && fault_written.size() == 0; waited++) @(posedge clk);
    check_reg(12'h08C, 32'd0, "FAULT_TAIL while the record is in flight");

    // A two-entry ring is full while its one record is in flight
    fault_send.push_back(second);
    repeat (20) @(posedge clk);
    check_reg(12'h094, 32'd1, "overflow with the record in flight");
    for (int waited = 0; waited < 2000 && fault_landed == 0; waited++) @(posedge clk);
    check_reg(12'h08C, 32'd1, "FAULT_TAIL after the response");
    expect_eq("fault records written", fault_written.size(), 1);
    expect_eq("fault ring entry 0", read_record(FAULT_REGION) == first, 1);
    for (int word = 0; word < 8; word++) begin
      check_reg(12'h0A0 + 12'(4 * word), second[32*word+:32], "FAULT_LAST of the dropped record");
    end

    // Freed by the host, the ring takes the next record and wraps
    write_reg(12'h090, 32'd1);
    write_reg(12'h094, 32'd1);
    fault_send.push_back(third);
    for (int waited = 0; waited < 2000 && fault_landed < 2; waited++) @(posedge clk);
    check_reg(12'h08C, 32'd0, "FAULT_TAIL after the wrap");
    expect_eq("fault ring entry 1", read_record(FAULT_REGION + 64'd32) == third, 1);
    check_reg(12'h094, 32'd0, "no overflow with room");

    // A size write empties the ring
    write_reg(12'h088, 32'd4);
    check_reg(12'h08C, 32'd0, "FAULT_TAIL after a size write");
    check_reg(12'h090, 32'd0, "FAULT_HEAD after a size write");
    rec_latency = 0;
  endtask

  // ==========================================================================
  // Fault ring
  // ==========================================================================

  task automatic test_fault_ring();
    fault_rec_t sent[$];
    int unsigned tag;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_fault_ring");
    apply_reset(2);
    write_reg(12'h080, FAULT_REGION[31:0]);
    write_reg(12'h084, FAULT_REGION[63:32]);
    write_reg(12'h088, 32'd4);
    setup_queue(0, 8, 8);
    for (int n = 0; n < 5; n++) submit(0, PLAN_OK, 30, tag);
    for (int n = 0; n < 6; n++) begin
      fault_rec_t record = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      record.cause = fault_cause_e'(8'($urandom_range(1, 13)));
      sent.push_back(record);
      fault_send.push_back(record);
    end
    wait_retired(tag, "jobs beside a full fault ring");
    repeat (200) @(posedge clk);
    expect_eq("fault records written", fault_written.size(), 3);
    for (int n = 0; n < fault_written.size() && n < 3; n++) begin
      expect_eq($sformatf("fault record %0d", n), fault_written[n] == sent[n], 1);
      expect_eq($sformatf("fault ring entry %0d", n), read_record(FAULT_REGION + 64'(32 * n)
                ) == sent[n], 1);
    end
    check_reg(12'h08C, 32'd3, "FAULT_TAIL");
    check_reg(12'h094, 32'd1, "FAULT_STATUS overflow");
    read_reg(12'h010, data);
    expect_eq("overflow cause", data[16], 1);
    expect_eq("fault cause", data[8], 1);
    for (int word = 0; word < 8; word++) begin
      check_reg(12'h0A0 + 12'(4 * word), sent[5][32*word+:32], "FAULT_LAST");
    end

    // Host frees the ring, the next records wrap
    write_reg(12'h090, 32'd3);
    write_reg(12'h094, 32'd1);
    check_reg(12'h094, 32'd0, "overflow cleared");
    for (int n = 0; n < 2; n++) begin
      fault_rec_t record = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      sent.push_back(record);
      fault_send.push_back(record);
    end
    repeat (200) @(posedge clk);
    expect_eq("fault records after wrap", fault_written.size(), 5);
    if (fault_written.size() == 5) begin
      expect_eq("wrapped record 3", read_record(FAULT_REGION + 64'(32 * 3)) == sent[6], 1);
      expect_eq("wrapped record 0", read_record(FAULT_REGION) == sent[7], 1);
    end
    check_reg(12'h08C, 32'd1, "FAULT_TAIL after wrap");
    check_reg(12'h094, 32'd0, "no overflow after wrap");
    wait_all_retired("fault ring");
  endtask

  // ==========================================================================
  // Interrupt line
  // ==========================================================================

  task automatic test_irq();
    int unsigned tag;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_irq");
    apply_reset(2);
    setup_queue(4, 8, 8);
    write_reg(12'h014, 32'h0000_0010);
    submit(4, PLAN_OK, 10, tag);
    wait_retired(tag, "irq");
    repeat (60) @(posedge clk);
    expect_eq("irq with completion enabled", irq, 1);
    write_reg(12'h014, 32'h0000_0001);
    repeat (3) @(posedge clk);
    expect_eq("irq with another cause enabled", irq, 0);
    write_reg(12'h014, 32'h0000_0010);
    repeat (3) @(posedge clk);
    expect_eq("irq enabled again", irq, 1);
    write_reg(12'h010, 32'h0000_0010);
    repeat (3) @(posedge clk);
    expect_eq("irq after W1C", irq, 0);
    read_reg(12'h010, data);
    expect_eq("cause after W1C", data[4], 0);
    expect_eq("queue idle cause", data[17], 1);
  endtask

  // ==========================================================================
  // Cluster fence (large build)
  // ==========================================================================

  task automatic test_cluster_fence();
    int unsigned tags[4];
    int unsigned victim;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_cluster_fence");
    apply_reset(2);
    for (int q = 0; q < 4; q++) begin
      setup_queue(q, 8, 8);
      submit(q, PLAN_LONG, 2000 + 500 * q, tags[q]);
    end
    foreach (tags[i]) wait_started(tags[i], "fence job start");
    victim = 4;
    foreach (tags[i]) if (jobs[tags[i]].cluster == 2) victim = i;
    if (victim == 4) begin
      fail("no job on cluster 2");
      return;
    end
    jobs[tags[victim]].allow_requeue = 1'b1;
    write_reg(12'h070, 32'h4);
    for (int waited = 0; waited < WAIT_LIMIT && !jobs[tags[victim]].idle_after_stop; waited++) begin
      @(posedge clk);
    end
    if (!jobs[tags[victim]].idle_after_stop) fail("fenced job never stopped");
    repeat (20) @(posedge clk);
    check_reg(12'h074, 32'h4, "FENCE_STATUS");
    read_reg(12'h010, data);
    expect_eq("fence cause", data[11], 1);
    expect_eq("fence port", fence, 4'h4);
    wait_all_retired("fence");
    expect_eq("fenced job started twice", jobs[tags[victim]].starts, 2);
    if (jobs[tags[victim]].cluster == 2) fail("fenced job ran again on the fenced cluster");
    expect_eq("fenced job status", jobs[tags[victim]].status, ST_OK);
    write_reg(12'h070, 32'h0);
    check_reg(12'h074, 32'h0, "FENCE_STATUS after unfence");
  endtask

  // ==========================================================================
  // Random traffic and reset in mid-traffic
  // ==========================================================================

  task automatic random_batch(input int unsigned jobs_per_queue, input int unsigned queues);
    int unsigned tag;
    for (int q = 0; q < queues; q++) setup_queue(q, 16, 16);
    for (int n = 0; n < jobs_per_queue; n++) begin
      for (int q = 0; q < queues; q++) begin
        int unsigned pick = $urandom_range(0, 99);
        plan_e plan = (pick < 60) ? PLAN_OK : (pick < 70) ? PLAN_WRITE_ERROR :
                      (pick < 80) ? PLAN_READ_ERROR : (pick < 90) ? PLAN_FAULT : PLAN_DESC_ERROR;
        desc_beat0_t desc;
        desc_beat1_t positions;
        tag       = new_tag(q, plan, $urandom_range(1, 80));
        desc      = good_desc(tag);
        positions = good_positions(desc);
        if (plan == PLAN_DESC_ERROR) desc.head_dim = 8'd96;
        void'(place_desc(q, desc, positions));
      end
    end
    for (int q = 0; q < queues; q++) ring_doorbell(q);
  endtask

  task automatic test_random();
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_random");
    apply_reset(2);
    read_ready_pct = 40;
    rec_ready_pct  = 30;
    random_batch(12, QUEUES);
    wait_all_retired("random traffic");
    expect_eq("records written", records_total >= 12 * QUEUES, 1);
    read_ready_pct = 70;
    rec_ready_pct  = 70;

    // Reset in mid-traffic, then an access at once
    random_batch(6, QUEUES);
    repeat ($urandom_range(50, 400)) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    test_first_cycle();
    for (int q = 0; q < QUEUES; q++) begin
      check_reg(qreg(q, 6'h10), 0, "SQ_HEAD after reset in traffic");
      check_reg(qreg(q, 6'h2C), 0, "QSTATUS after reset in traffic");
    end
    check_reg(12'h010, 0, "IRQ_CAUSE after reset in traffic");
    if (cluster_idle !== '1) fail("behavioral clusters not idle after reset");
    random_batch(4, 4);
    wait_all_retired("traffic after reset");
  endtask


  // ==========================================================================
  // Performance counters
  // ==========================================================================

  bit                 perf_drive;
  int unsigned        perf_expect    [13];
  int unsigned        inv_starts;
  logic               inv_last_all;
  logic        [63:0] inv_last_base;
  logic        [31:0] inv_last_count;

  always @(posedge clk) begin
    if (inv_start) begin
      inv_starts++;
      inv_last_all   = inv_all;
      inv_last_base  = inv_base;
      inv_last_count = inv_count;
    end
    // The port counters stand in for the fetch scheduler's, which the
    // clear must reach
    if (perf_clear) begin
      perf_key_cycles <= '0;
      perf_key_beats  <= '0;
      for (int n = 0; n < 4; n++) perf_expect[n] = 0;
    end
    if (perf_drive) begin
      automatic logic [RD_PORTS-1:0] phase = RD_PORTS'($urandom());
      automatic logic [RD_PORTS-1:0] beat = RD_PORTS'($urandom());
      automatic int key_beat = $urandom_range(CLUSTERS, 0);
      automatic int value_beat = $urandom_range(CLUSTERS, 0);
      automatic int discard = ($urandom_range(3, 0) == 0) ? $urandom_range(16 * CLUSTERS, 1) : 0;
      automatic logic lookup = 1'($urandom());
      automatic logic miss = lookup && ($urandom_range(3, 0) == 0);
      automatic logic value_stall = 1'($urandom());
      for (int p = 0; p < RD_PORTS; p++) begin
        perf_key_cycles[p] <= perf_key_cycles[p] + 32'(phase[p]);
        perf_key_beats[p]  <= perf_key_beats[p] + 32'(phase[p] && beat[p]);
      end
      perf_key_beat      <= (CLUSTER_W + 1)'(key_beat);
      perf_value_beat    <= (CLUSTER_W + 1)'(value_beat);
      perf_discard_beats <= 7'(discard);
      perf_xlate_lookup  <= lookup;
      perf_xlate_miss    <= miss;
      perf_value_stall   <= value_stall;
      perf_expect[0] += phase[0];
      perf_expect[1] += phase[0] && beat[0];
      perf_expect[2] += phase[RD_PORTS-1] && RD_PORTS > 1;
      perf_expect[3] += phase[RD_PORTS-1] && beat[RD_PORTS-1] && RD_PORTS > 1;
      perf_expect[4] += key_beat;
      perf_expect[5] += value_beat;
      perf_expect[9] += value_stall;
      perf_expect[10] += discard;
      perf_expect[11] += lookup;
      perf_expect[12] += miss;
    end else begin
      perf_key_beat      <= '0;
      perf_value_beat    <= '0;
      perf_discard_beats <= '0;
      perf_xlate_lookup  <= 1'b0;
      perf_xlate_miss    <= 1'b0;
      perf_value_stall   <= 1'b0;
    end
  end

  // A stopped cluster keeps returning read beats until it is idle. The drain
  // time runs from the request or from the last such beat to the done.
  bit          [CLUSTERS-1:0] stop_drain;
  int unsigned                drain_mark;
  int unsigned                drain_expect;
  int unsigned                drain_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_drain      = '0;
      perf_read_beats <= '0;
      perf_stopping   <= '0;
      drain_beats     = 0;
    end else begin
      if (u_dut.drain_request || |(perf_read_beats & (perf_stopping | CLUSTERS'(fence)))) begin
        drain_mark = now;
        if (|(perf_read_beats & perf_stopping)) drain_beats++;
      end
      if (u_dut.drain_end) drain_expect = now - drain_mark;
      for (int c = 0; c < CLUSTERS; c++) begin
        if (job_stop[c]) stop_drain[c] = 1'b1;
        else if (cluster_idle[c]) stop_drain[c] = 1'b0;
        perf_read_beats[c] <= stop_drain[c] && !cluster_idle[c]
                           && (job_stop[c] || ($urandom_range(3, 0) == 0));
        perf_stopping[c]   <= stop_drain[c];
      end
    end
  end

  task automatic test_perf();
    int unsigned tag;
    logic [31:0] underflow_sum;
    logic [31:0] data;
    $display("[%s %0d] %s", NAME, now, "test_perf");
    apply_reset(2);
    foreach (perf_expect[n]) perf_expect[n] = 0;
    perf_key_cycles <= '0;
    perf_key_beats  <= '0;
    @(posedge clk);
    perf_drive = 1'b1;
    repeat (500) @(posedge clk);
    perf_drive = 1'b0;
    repeat (3) @(posedge clk);
    foreach (perf_expect[n]) begin
      if (n < 6 || n >= 9)
        check_reg(12'h100 + 12'(4 * n), perf_expect[n], $sformatf("PERF[%0d]", n));
    end

    // Jobs and underflow, then drain time of a quiesce
    perf_underflow_add <= 32'd7;
    setup_queue(0, 8, 8);
    for (int n = 0; n < 3; n++) submit(0, PLAN_OK, 10, tag);
    wait_retired(tag, "perf jobs");
    wait_not_busy(0, "perf jobs");
    underflow_sum = 0;
    foreach (jobs[job_tag]) underflow_sum += 7 + jobs[job_tag].stats.weight_underflow;
    check_reg(12'h118, 32'd3, "PERF JOBS");
    check_reg(12'h11C, underflow_sum, "PERF UNDERFLOW");
    check_reg(12'h120, 32'd0, "PERF DRAIN_CYCLES before a quiesce");
    submit(0, PLAN_LONG, 3000, tag);
    jobs[tag].allow_requeue = 1'b1;
    wait_started(tag, "perf quiesce");
    write_reg(qreg(0, 6'h28), 32'h3);
    wait_status_bit(0, 2, 1'b1, "perf quiesce");
    read_reg(12'h120, data);
    if (data == 0 || data > 1000) fail($sformatf("DRAIN_CYCLES %0d after a quiesce", data));
    if (data != drain_expect) begin
      fail($sformatf("DRAIN_CYCLES %0d after a quiesce, %0d from the last read beat", data,
                     drain_expect));
    end

    // A quiesce that stops no job overwrites it with zero
    write_reg(qreg(0, 6'h28), 32'h0);
    write_reg(qreg(0, 6'h2C), 32'h4);
    write_reg(qreg(0, 6'h28), 32'h2);
    wait_status_bit(0, 2, 1'b1, "perf quiesce of an idle queue");
    check_reg(12'h120, 32'd0, "DRAIN_CYCLES after a quiesce that stopped nothing");

    // Clear
    write_reg(12'h0FC, 32'h1);
    for (int n = 0; n < 13; n++) check_reg(12'h100 + 12'(4 * n), 0, "PERF after clear");
    if (drain_beats == 0) fail("no read beat returned to a stopped job in the drain test");
    perf_underflow_add <= '0;
    jobs.delete();
  endtask

  // ==========================================================================
  // Invalidate hook
  // ==========================================================================

  task automatic test_invalidate();
    logic [31:0] data;
    int unsigned starts_before;
    $display("[%s %0d] %s", NAME, now, "test_invalidate");
    apply_reset(2);
    write_reg(12'h060, 32'hABCD_0040);
    write_reg(12'h064, 32'h0000_0012);
    write_reg(12'h068, 32'd77);
    starts_before = inv_starts;
    write_reg(12'h06C, 32'h1);
    repeat (3) @(posedge clk);
    expect_eq("invalidate starts", inv_starts, starts_before + 1);
    expect_eq("range invalidate", inv_last_all, 0);
    expect_eq("invalidate base", inv_last_base, 64'h0000_0012_ABCD_0040);
    expect_eq("invalidate count", inv_last_count, 77);
    write_reg(12'h060, 32'h0000_1000);
    write_reg(12'h068, 32'd5);
    expect_eq("range held after a register write", inv_base, 64'h0000_0012_ABCD_0040);
    expect_eq("count held after a register write", inv_count, 77);
    inv_busy <= 1'b1;
    repeat (2) @(posedge clk);
    check_reg(12'h06C, 32'h1, "INV_CMD busy");
    write_reg(12'h06C, 32'h2);
    repeat (3) @(posedge clk);
    expect_eq("invalidate starts while busy", inv_starts, starts_before + 2);
    expect_eq("invalidate all", inv_last_all, 1);
    check_reg(12'h06C, 32'h3, "INV_CMD busy and pending");
    write_reg(12'h06C, 32'h1);
    repeat (3) @(posedge clk);
    expect_eq("start while one is pending", inv_starts, starts_before + 2);
    expect_eq("pending range kept", inv_last_all, 1);
    inv_done <= 1'b1;
    @(posedge clk);
    inv_done <= 1'b0;
    inv_busy <= 1'b0;
    repeat (3) @(posedge clk);
    check_reg(12'h06C, 32'h0, "INV_CMD after done");
    read_reg(12'h010, data);
    expect_eq("invalidate cause", data[12], 1);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic run_tests();
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_first_cycle();
    test_ring_wrap();
    test_cq_full();
    test_desc_errors();
    test_wrr();
    if (BUILD == BUILD_LARGE) test_wrr_long_job();
    test_read_error();
    test_fence_park();
    test_commit();
    test_abort_quiesce();
    test_job_errors();
    test_record_error();
    test_fault_ring();
    test_fault_in_flight();
    test_slow_writes();
    test_record_held();
    test_staged_stop();
    test_irq();
    if (BUILD == BUILD_LARGE) test_cluster_fence();
    test_perf();
    test_invalidate();
    test_random();
  endtask

  initial begin
    done               = 1'b0;
    errors             = 0;
    now                = 0;
    serial             = 0;
    rst_n              = 1'b0;
    awvalid            = 1'b0;
    awaddr             = '0;
    wvalid             = 1'b0;
    wdata              = '0;
    wstrb              = '0;
    bready             = 1'b0;
    arvalid            = 1'b0;
    araddr             = '0;
    rready             = 1'b0;
    append_count       = '0;
    perf_key_cycles    = '0;
    perf_key_beats     = '0;
    perf_key_beat      = '0;
    perf_value_beat    = '0;
    perf_discard_beats = '0;
    perf_xlate_lookup  = 1'b0;
    perf_xlate_miss    = 1'b0;
    perf_value_stall   = 1'b0;
    perf_underflow_add = '0;
    inv_busy           = 1'b0;
    inv_done           = 1'b0;
    read_ready_pct     = 70;
    rec_ready_pct      = 70;
    rec_latency        = 0;
    host_delay_max     = 3;
    perf_drive         = 1'b0;
    inv_starts         = 0;
    for (int c = 0; c < CLUSTERS; c++) cl_hold[c] = 1'b0;

    run_tests();

    $display("[%s] finished with %0d errors", NAME, errors);
    done = 1'b1;
  end

endmodule
