// ============================================================================
// tb_writeback_env.sv : writeback stimulus, AXI memory and BF16 reference
// ============================================================================

module tb_writeback_env
  import bsk_pkg::*;
#(
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned JOBS     = 12,
    parameter int unsigned STOPS    = 40
) (
    input  logic clk,
    output logic done,
    output int   checked
);

  localparam int unsigned ELEMENTS = 32;
  localparam int unsigned RECORDS = 1000;
  localparam int NO_STOP = -100;
  localparam int FIRST_OFFER = 3;
  localparam int STOP_SETTLE = 4;

  typedef logic signed [191:0] wide_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                rst_n;
  logic                m_axi_awvalid;
  logic                m_axi_awready;
  logic [ WR_ID_W-1:0] m_axi_awid;
  logic [  ADDR_W-1:0] m_axi_awaddr;
  logic [   LEN_W-1:0] m_axi_awlen;
  logic [         2:0] m_axi_awsize;
  logic [         1:0] m_axi_awburst;
  logic [         3:0] m_axi_awcache;
  logic [         2:0] m_axi_awprot;
  logic                m_axi_wvalid;
  logic                m_axi_wready;
  logic [  DATA_W-1:0] m_axi_wdata;
  logic [  STRB_W-1:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_bvalid;
  logic                m_axi_bready;
  logic [ WR_ID_W-1:0] m_axi_bid;
  logic [         1:0] m_axi_bresp;
  logic [CLUSTERS-1:0] idle;

  bsk_job_if job[CLUSTERS] ();
  bsk_acc_if acc[CLUSTERS] ();
  bsk_rec_if rec ();
  bsk_wb_done_if wb_done ();
  bsk_fault_if fault ();

  bsk_writeback #(
      .CLUSTERS(CLUSTERS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job),
      .acc          (acc),
      .rec          (rec),
      .wb_done      (wb_done),
      .fault        (fault),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .idle         (idle)
  );

  // Packed elements are unsigned, so widen with the sign bit explicitly
  function automatic wide_t widen(input logic [ACC_W-1:0] value);
    return {{($bits(wide_t) - ACC_W) {value[ACC_W-1]}}, value};
  endfunction

  // ==========================================================================
  // Exact BF16 reference: round to nearest even of acc / den
  // ==========================================================================

  function automatic logic [15:0] bf16_quotient(input wide_t numerator, input wide_t denominator);
    logic  sign;
    wide_t magnitude;
    int    shift;
    wide_t scaled_num;
    wide_t scaled_den;
    wide_t mant;
    wide_t remainder;
    int    exponent;
    if (numerator == 0) return 16'h0000;
    sign      = numerator < 0;
    magnitude = sign ? -numerator : numerator;
    // Find the shift that puts the quotient in [128, 256)
    for (shift = -70; shift < 120; shift++) begin
      scaled_num = (shift >= 0) ? (magnitude <<< shift) : magnitude;
      scaled_den = (shift >= 0) ? denominator : (denominator <<< (-shift));
      mant       = scaled_num / scaled_den;
      if (mant >= 128 && mant < 256) break;
    end
    remainder = scaled_num - mant * scaled_den;
    if (2 * remainder > scaled_den || (2 * remainder == scaled_den && mant[0])) begin
      mant = mant + 1;
    end
    exponent = 7 - shift;
    if (mant == 256) begin
      mant     = 128;
      exponent = exponent + 1;
    end
    return {sign, 8'(exponent + 127), mant[6:0]};
  endfunction

  // Exact ties, by the way round to nearest even resolves them
  typedef enum int {
    TIE_NONE,
    TIE_EVEN,
    TIE_ODD,
    TIE_CARRY
  } tie_t;

  function automatic tie_t tie_class(input wide_t numerator, input wide_t denominator);
    wide_t magnitude;
    wide_t scaled_num;
    wide_t scaled_den;
    wide_t mant;
    if (numerator == 0) return TIE_NONE;
    magnitude = numerator < 0 ? -numerator : numerator;
    for (int shift = -70; shift < 120; shift++) begin
      scaled_num = (shift >= 0) ? (magnitude <<< shift) : magnitude;
      scaled_den = (shift >= 0) ? denominator : (denominator <<< (-shift));
      mant       = scaled_num / scaled_den;
      if (mant >= 128 && mant < 256) break;
    end
    if (2 * (scaled_num - mant * scaled_den) != scaled_den) return TIE_NONE;
    if (!mant[0]) return TIE_EVEN;
    return (mant == 255) ? TIE_CARRY : TIE_ODD;
  endfunction

  // ==========================================================================
  // Jobs per cluster
  // ==========================================================================

  typedef struct {
    logic signed [ELEMENTS-1:0][ACC_W-1:0] values;
    logic [DEN_W-1:0]                      den;
  } beat_t;

  logic  [ADDR_W-1:0] job_base       [CLUSTERS];
  int                 job_beats      [CLUSTERS];
  int                 job_chunks     [CLUSTERS];
  int                 job_head_dim   [CLUSTERS];
  int                 job_group_size [CLUSTERS];
  beat_t              job_data       [CLUSTERS] [$];
  bit                 job_error      [CLUSTERS];
  bit                 job_running    [CLUSTERS];
  bit                 job_entered    [CLUSTERS];
  int                 job_outstanding[CLUSTERS];
  int                 jobs_done      [CLUSTERS];
  int                 exact_count;
  int                 split_count;
  int                 tie_count      [4];
  int                 top_count;
  bit                 start_due      [CLUSTERS];
  logic               job_start      [CLUSTERS];
  logic               job_stop       [CLUSTERS];
  int                 stop_offset    [CLUSTERS];
  bit                 stop_trial     [CLUSTERS];
  bit                 stop_late      [CLUSTERS];
  int                 stop_percent;
  int                 stops_sent;
  int                 stops_on_offer;
  int                 entered_before_stop;

  function automatic wide_t pick_acc(input wide_t den);
    wide_t value;
    case ($urandom_range(
        0, 9
    ))
      0: value = 0;
      1: value = $urandom_range(0, 1) ? 1 : -1;
      2: value = den * (wide_t'($urandom_range(0, 4095)) - 2048);
      3: value = (den * (2 * wide_t'($urandom_range(0, 255)) + 1)) <<< $urandom_range(0, 3);
      4: value = -(wide_t'(1) <<< 57);
      5: value = (wide_t'(1) <<< 57) - 1;
      default:
      value = (den * (wide_t'($urandom_range(0, 8191)) - 4096)) / 2 +
          wide_t'($urandom_range(0, 1 << 20));
    endcase
    if (value >= (wide_t'(1) <<< 57)) value = (wide_t'(1) <<< 57) - 1;
    if (value < -(wide_t'(1) <<< 57)) value = -(wide_t'(1) <<< 57);
    return value;
  endfunction

  // Accumulator at an exact tie: a 9-bit odd significand times den, shifted
  function automatic wide_t pick_tie(input wide_t den);
    wide_t significand;
    wide_t value;
    int    room;
    case ($urandom_range(0, 3))
      0:       significand = 2 * wide_t'(2 * $urandom_range(64, 127) + 1) + 1;
      1:       significand = 2 * wide_t'(2 * $urandom_range(64, 127)) + 1;
      2:       significand = 511;
      default: significand = 257;
    endcase
    value = den * significand;
    room  = 0;
    while (room < 56 && (value <<< (room + 1)) < (wide_t'(1) <<< 57)) room++;
    value = value <<< $urandom_range(0, room);
    return $urandom_range(0, 1) ? -value : value;
  endfunction

  // Powers of two, the equal-weight sums of a top-level row, and odd values
  function automatic wide_t pick_tie_den();
    case ($urandom_range(0, 3))
      0:       return wide_t'(1) <<< $urandom_range(0, 45);
      1:       return (wide_t'(65535) <<< 12) * $urandom_range(1, 64);
      2:       return 1;
      default: return (wide_t'($urandom) <<< $urandom_range(0, 13)) | 1;
    endcase
  endfunction

  // Largest accumulators over den = 1: ties at the top binade, the extremes
  function automatic wide_t top_value(input int element);
    case (element)
      0:       return (wide_t'(1) <<< 57) - (wide_t'(1) <<< 48);
      1:       return -((wide_t'(1) <<< 57) - (wide_t'(1) <<< 48));
      2:       return (wide_t'(1) <<< 57) - 3 * (wide_t'(1) <<< 48);
      3:       return (wide_t'(1) <<< 57) - 1;
      default: return -(wide_t'(1) <<< 57);
    endcase
  endfunction

  task automatic make_job(input int c, input bit ties);
    int head_dim;
    int group_size;
    int page_offset;
    head_dim = $urandom_range(0, 1) ? 128 : 64;
    group_size = $urandom_range(1, 16);
    // Place the rows across a 4 KiB boundary in most jobs
    page_offset = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 63) : 64 - $urandom_range(1, 16);
    job_base[c] = 64'h0000_0010_0000_0000 + 64'(c) * 64'h100_0000 +
        64'($urandom_range(0, 255)) * 4096 + 64'(page_offset) * 64;
    job_beats[c] = group_size * head_dim / ELEMENTS;
    job_chunks[c] = head_dim / ELEMENTS;
    job_data[c].delete();
    for (int row = 0; row < group_size; row++) begin
      wide_t den;
      case ($urandom_range(
          0, 3
      ))
        0:       den = wide_t'($urandom_range(1, 1 << 16));
        1:       den = (wide_t'(1) <<< 45) - wide_t'($urandom_range(0, 1 << 20));
        default: den = (wide_t'($urandom) <<< $urandom_range(0, 13)) + 1;
      endcase
      if (ties) den = pick_tie_den();
      for (int chunk = 0; chunk < head_dim / ELEMENTS; chunk++) begin
        beat_t beat;
        beat.den = DEN_W'(den);
        for (int e = 0; e < ELEMENTS; e++) begin
          beat.values[e] = ACC_W'(ties ? pick_tie(den) : pick_acc(den));
          if (ties && den == 1 && chunk == 0 && e < 5) beat.values[e] = ACC_W'(top_value(e));
        end
        job_data[c].push_back(beat);
      end
    end
    job_head_dim[c]    = head_dim;
    job_group_size[c]  = group_size;
    job_error[c]       = 1'b0;
    job_entered[c]     = 1'b0;
    job_outstanding[c] = 0;
    job_running[c]     = 1'b1;
    start_due[c]       = 1'b1;
    stop_offset[c]     = ($urandom_range(0, 99) < stop_percent) ? $urandom_range(0, 4) - 1 : NO_STOP;
    stop_trial[c]      = stop_offset[c] != NO_STOP;
    stop_late[c]       = $urandom_range(0, 1);
  endtask

  // ==========================================================================
  // Accumulator sources
  // ==========================================================================

  int acc_percent;

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_source
    int   sent;
    int   age;
    int   stop_age;
    logic stop_q;

    always_comb begin
      job[c].start               = job_start[c];
      job[c].stop                = job_stop[c];
      job[c].job                 = '0;
      job[c].job.desc.out_base   = job_base[c];
      job[c].job.desc.head_dim   = 8'(job_head_dim[c]);
      job[c].job.desc.group_size = 8'(job_group_size[c]);
    end

    // The source stands for the V unit and the dispatch. The dispatch decides
    // a stop from this cycle's entry and registers it. The V unit flushes in
    // the cycle it sees the stop, which is a cycle late in the large build.
    always @(posedge clk) begin
      logic entered_here;
      logic flush;
      entered_here = wb_done.entered && wb_done.entered_cluster == CLUSTER_W'(c);
      flush        = stop_late[c] ? stop_q : job_stop[c];
      if (!rst_n) begin
        acc[c].valid <= 1'b0;
        job_start[c] <= 1'b0;
        job_stop[c]  <= 1'b0;
        stop_q       <= 1'b0;
        sent = 0;
        age = -1;
        stop_age = -1;
      end else begin
        // Job start
        job_start[c] <= start_due[c];
        if (job_start[c]) begin
          age      = 0;
          stop_age = -1;
        end else if (start_due[c]) begin
          age = -1;
        end else if (age >= 0) begin
          age++;
        end
        start_due[c] = 1'b0;

        // A stopped job never enters, and its cluster goes idle
        if (job_stop[c] && acc[c].valid && sent == 0) begin
          stops_on_offer++;
        end
        if (entered_here && (job_stop[c] || stop_age >= 0)) begin
          $error("C%0d: a stopped job entered writeback", c);
        end
        if (stop_age >= 0) begin
          stop_age++;
          if (stop_age == STOP_SETTLE && !idle[c]) begin
            $error("C%0d: not idle %0d cycles after a stop", c, STOP_SETTLE);
          end
        end

        // Accumulator handshake. A beat that meets the stop is dropped.
        if (acc[c].valid && acc[c].ready) begin
          if (sent == 0 && !entered_here && !job_stop[c]) begin
            $error("C%0d: first beat taken without entered", c);
          end
          if (entered_here) job_entered[c] = 1'b1;
          sent++;
        end else if (entered_here) begin
          $error("C%0d: entered without a first beat", c);
        end

        // Dispatch stop decision
        stop_q      <= job_stop[c];
        job_stop[c] <= 1'b0;
        if (job_running[c] && stop_offset[c] != NO_STOP && age == FIRST_OFFER + stop_offset[c]) begin
          if (job_entered[c] || entered_here) begin
            entered_before_stop++;
          end else begin
            job_stop[c] <= 1'b1;
            stop_age = 0;
            stops_sent++;
          end
          stop_offset[c] = NO_STOP;
        end

        // Next beat, or the flush of a stopped job
        if (flush) begin
          acc[c].valid <= 1'b0;
          job_running[c] = 1'b0;
        end else if (!acc[c].valid || acc[c].ready) begin
          if (job_running[c] && age >= FIRST_OFFER && sent < job_beats[c] &&
              ($urandom_range(0, 99) < acc_percent || (sent == 0 && stop_trial[c]))) begin
            acc[c].valid <= 1'b1;
            acc[c].acc   <= job_data[c][sent].values;
            acc[c].den   <= job_data[c][sent].den;
            acc[c].query <= 4'(sent / job_chunks[c]);
            acc[c].chunk <= 2'(sent % job_chunks[c]);
            acc[c].last  <= (sent == job_beats[c] - 1);
          end else begin
            acc[c].valid <= 1'b0;
          end
        end
        if (!job_running[c]) begin
          sent = 0;
        end
      end
    end
  end

  // ==========================================================================
  // AXI memory: in-order data, responses out of order, injected errors
  // ==========================================================================

  typedef struct {
    int unsigned       id;
    logic [ADDR_W-1:0] address;
    int                beats;
    int                cluster;
    bit                record;
  } burst_t;

  typedef struct {
    int unsigned id;
    logic [1:0]  resp;
    int          delay;
    int          cluster;
  } response_t;

  burst_t                 aw_queue      [     $];
  response_t              b_pending     [     $];
  logic      [DATA_W-1:0] memory        [logic    [ADDR_W-1:0]];
  bit                     id_used       [WR_IDS];
  logic      [WR_IDS-1:0] id_seen;
  int                     w_count;
  int                     error_percent;
  int                     record_error_percent;
  int                     aw_percent;
  int                     w_percent;
  logic      [ADDR_W-1:0] record_base;

  function automatic int cluster_of(input logic [ADDR_W-1:0] address);
    for (int c = 0; c < CLUSTERS; c++) begin
      if (job_running[c] && address >= job_base[c] &&
          address < job_base[c] + 64 * job_beats[c]) begin
        return c;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_pending.delete();
      id_used = '{default: 0};
      w_count = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      // Address channel
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        burst.id      = m_axi_awid;
        burst.address = m_axi_awaddr;
        burst.beats   = m_axi_awlen + 1;
        burst.cluster = cluster_of(m_axi_awaddr);
        burst.record  = burst.cluster < 0;
        if (m_axi_awsize != 3'd6 || m_axi_awburst != 2'b01) begin
          $error("burst size %0d type %0d", m_axi_awsize, m_axi_awburst);
        end
        if ((m_axi_awaddr & 64'hFC0) + 64 * burst.beats > 4096) begin
          $error("burst at %h of %0d beats crosses 4 KiB", m_axi_awaddr, burst.beats);
        end
        if (id_used[m_axi_awid]) begin
          $error("write ID %0d reused while outstanding", m_axi_awid);
        end
        if (!burst.record && (m_axi_awaddr & 64'h3F) != 0) begin
          $error("output burst at %h is not beat aligned", m_axi_awaddr);
        end
        if (!burst.record &&
            (m_axi_awaddr >> 12) != ((m_axi_awaddr + 64 * burst.beats - 1) >> 12)) begin
          $error("output burst crosses a page");
        end
        if (burst.record && burst.beats != 1) begin
          $error("record burst of %0d beats", burst.beats);
        end
        if (!burst.record && ((m_axi_awaddr & 64'hFFF) + 64 * burst.beats == 4096) &&
            (m_axi_awaddr + 64 * burst.beats <
             job_base[burst.cluster] + 64 * job_beats[burst.cluster])) begin
          split_count++;
        end
        if (!burst.record) job_outstanding[burst.cluster]++;
        id_used[m_axi_awid] = 1'b1;
        id_seen[m_axi_awid] = 1'b1;
        aw_queue.push_back(burst);
      end

      // Data channel, in address order
      if (m_axi_wvalid && m_axi_wready) begin
        burst_t              burst;
        logic   [ADDR_W-1:0] address;
        burst   = aw_queue[0];
        address = (burst.address & ~64'h3F) + 64 * w_count;
        if (burst.record) begin
          logic [STRB_W-1:0] strobe;
          strobe = burst.address[5] ? {{32{1'b1}}, {32{1'b0}}} : {{32{1'b0}}, {32{1'b1}}};
          if (m_axi_wstrb != strobe) $error("record strobes %h", m_axi_wstrb);
        end else if (m_axi_wstrb != '1) begin
          $error("output strobes %h", m_axi_wstrb);
        end
        if (!memory.exists(address)) memory[address] = '0;
        for (int b = 0; b < STRB_W; b++) begin
          if (m_axi_wstrb[b]) memory[address][b*8+:8] = m_axi_wdata[b*8+:8];
        end
        if (m_axi_wlast != (w_count == burst.beats - 1)) begin
          $error("wlast %0b on beat %0d of %0d", m_axi_wlast, w_count, burst.beats);
        end
        w_count++;
        if (w_count == burst.beats) begin
          response_t response;
          response.id      = burst.id;
          response.resp    = ($urandom_range(0, 99) <
                              (burst.record ? record_error_percent : error_percent)) ?
                              AXI_SLVERR : AXI_OKAY;
          response.delay   = $urandom_range(0, 40);
          response.cluster = burst.cluster;
          b_pending.push_back(response);
          void'(aw_queue.pop_front());
          w_count = 0;
        end
      end

      // Response channel, any order
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
      end
      foreach (b_pending[n]) begin
        if (b_pending[n].delay > 0) b_pending[n].delay--;
      end
      if ((!m_axi_bvalid || m_axi_bready) && b_pending.size() != 0) begin
        int pick;
        pick = $urandom_range(0, b_pending.size() - 1);
        if (b_pending[pick].delay == 0) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= WR_ID_W'(b_pending[pick].id);
          m_axi_bresp  <= b_pending[pick].resp;
          id_used[b_pending[pick].id] = 1'b0;
          if (b_pending[pick].cluster >= 0) begin
            job_outstanding[b_pending[pick].cluster]--;
            if (b_pending[pick].resp != AXI_OKAY) job_error[b_pending[pick].cluster] = 1'b1;
          end
          b_pending.delete(pick);
        end
      end

      m_axi_awready <= ($urandom_range(0, 99) < aw_percent);
      m_axi_wready <= (aw_queue.size() != 0 || (m_axi_awvalid && m_axi_awready)) && ($urandom_range(
          0, 99
      ) < w_percent);
    end
  end

  // ==========================================================================
  // Completion checks
  // ==========================================================================

  task automatic check_job(input int c);
    for (int n = 0; n < job_beats[c]; n++) begin
      logic [ADDR_W-1:0] address;
      address = job_base[c] + 64 * n;
      if (!memory.exists(address)) begin
        $error("C%0d: beat %0d at %h not written", c, n, address);
        continue;
      end
      for (int e = 0; e < ELEMENTS; e++) begin
        logic [15:0] expected;
        logic [15:0] got;
        tie_t        tie;
        expected = bf16_quotient(widen(job_data[c][n].values[e]), wide_t'(job_data[c][n].den));
        got = memory[address][e*16+:16];
        tie = tie_class(widen(job_data[c][n].values[e]), wide_t'(job_data[c][n].den));
        tie_count[int'(tie)]++;
        if (job_data[c][n].den == 1 && expected[14:7] == 8'(127 + 57)) top_count++;
        if (got === expected) begin
          exact_count++;
        end else begin
          $error("C%0d: beat %0d element %0d: %h / %h gave %h, expected %h", c, n, e,
                 job_data[c][n].values[e], job_data[c][n].den, got, expected);
        end
      end
      memory.delete(address);
      checked++;
    end
  endtask

  always @(posedge clk) begin
    wb_done.ready <= $urandom_range(0, 1);
    if (rst_n && wb_done.valid && wb_done.ready) begin
      int c;
      c = wb_done.cluster;
      if (!job_running[c] || !job_entered[c]) begin
        $error("C%0d: done for no job", c);
      end else begin
        if (job_outstanding[c] != 0) begin
          $error("C%0d: done with %0d writes outstanding", c, job_outstanding[c]);
        end
        if (wb_done.write_error != job_error[c]) begin
          $error("C%0d: write_error %0b, expected %0b", c, wb_done.write_error, job_error[c]);
        end
        check_job(c);
        job_running[c] = 1'b0;
        jobs_done[c]++;
      end
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef struct {
    logic [ADDR_W-1:0]  address;
    logic [255:0]       data;
    logic               fault_record;
    logic [QUEUE_W-1:0] queue;
  } record_t;

  record_t record_wait  [$];
  int      record_percent;
  int      fault_percent;
  int      fault_backlog;
  record_t fault_wait   [$];
  int      records_sent;
  int      records_done;
  int      faults_seen;

  function automatic bit record_waiting(input int queue, input logic [ADDR_W-1:0] address);
    foreach (record_wait[n]) begin
      if (record_wait[n].queue == QUEUE_W'(queue) || record_wait[n].address == address) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    fault.ready <= $urandom_range(0, 99) < fault_percent;
    if (!rst_n) begin
      rec.req_valid <= 1'b0;
      record_wait.delete();
      fault_wait.delete();
    end else begin
      if (rec.req_valid && rec.req_ready) begin
        record_t r;
        r.address      = rec.req_addr;
        r.data         = rec.req_data;
        r.fault_record = rec.req_fault;
        r.queue        = rec.req_queue;
        record_wait.push_back(r);
        records_sent++;
      end
      if (!rec.req_valid || rec.req_ready) begin
        // Up to four records are in flight, each of its own queue, so that a
        // response names its record and failed ones queue for fault records
        if (records_sent < RECORDS && record_wait.size() < 4 && !rec.req_valid &&
            $urandom_range(0, 99) < record_percent) begin
          int                queue;
          logic [ADDR_W-1:0] address;
          do begin
            queue   = $urandom_range(0, 7);
            address = record_base + 64'($urandom_range(0, 1023)) * 32;
          end while (record_waiting(queue, address));
          rec.req_valid <= 1'b1;
          rec.req_addr <= address;
          rec.req_data <= {
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          };
          rec.req_fault <= $urandom_range(0, 1);
          rec.req_queue <= QUEUE_W'(queue);
        end else begin
          rec.req_valid <= 1'b0;
        end
      end

      if (rec.rsp_valid) begin
        int      found;
        record_t r;
        found = -1;
        foreach (record_wait[n]) begin
          if (found < 0 && record_wait[n].queue == rec.rsp_queue &&
              record_wait[n].fault_record == rec.rsp_fault) begin
            found = n;
          end
        end
        if (found < 0) begin
          $error("record response for queue %0d with none waiting", rec.rsp_queue);
        end else begin
          r = record_wait[found];
          record_wait.delete(found);
          if (!rec.rsp_err) begin
            logic [DATA_W-1:0] line;
            line = memory[r.address&~64'h3F];
            if ((r.address[5] ? line[511:256] : line[255:0]) != r.data) begin
              $error("record at %h holds wrong data", r.address);
            end
          end else if (!r.fault_record) begin
            fault_wait.push_back(r);
            if (fault_wait.size() > fault_backlog) fault_backlog = fault_wait.size();
          end
          records_done++;
        end
      end

      if (fault.valid && fault.ready) begin
        faults_seen++;
        if (fault_wait.size() == 0) begin
          $error("fault record with no failed record write");
        end else begin
          record_t r;
          r = fault_wait.pop_front();
          if (fault.rec.cause != FC_RECORD_WRITE || fault.rec.source != FS_WB ||
              fault.rec.address != r.address || fault.rec.tag != r.data[31:0] ||
              fault.rec.qid != 4'(r.queue)) begin
            $error("fault record fields differ for the record at %h", r.address);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic bit any_running();
    for (int c = 0; c < CLUSTERS; c++) begin
      if (job_running[c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    done          = 1'b0;
    checked       = 0;
    exact_count   = 0;
    top_count     = 0;
    tie_count     = '{default: 0};
    split_count   = 0;
    records_sent  = 0;
    records_done  = 0;
    faults_seen   = 0;
    id_seen       = '0;
    fault_backlog = 0;
    record_percent = 1;
    stop_percent  = 0;
    stops_sent    = 0;
    stops_on_offer = 0;
    entered_before_stop = 0;
    fault_percent = 50;
    rst_n         = 1'b0;
    acc_percent   = 70;
    aw_percent    = 60;
    w_percent     = 70;
    error_percent = 0;
    record_error_percent = 0;
    record_base   = 64'h0000_0020_0000_0000;
    rec.req_valid = 1'b0;
    fault.ready   = 1'b0;
    wb_done.ready = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) begin
      job_running[c] = 1'b0;
      jobs_done[c]   = 0;
    end
    repeat (4) @(posedge clk);
    if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_bready !== 1'b0 ||
        rec.req_ready !== 1'b0 || wb_done.valid !== 1'b0) begin
      $error("handshake active in reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);

    for (int round = 0; round < JOBS; round++) begin
      int cycles;
      error_percent = (round % 4 == 3) ? 20 : 0;
      record_error_percent = (round % 4 == 3) ? 50 : 0;
      record_percent = (round % 4 == 3) ? 40 : 2;
      fault_percent = (round % 4 == 3) ? 2 : 100;
      acc_percent   = $urandom_range(30, 100);
      aw_percent    = $urandom_range(20, 100);
      w_percent     = $urandom_range(20, 100);
      for (int c = 0; c < CLUSTERS; c++) begin
        if (!job_running[c]) make_job(c, round % 3 == 1);
      end

      // Reset once in mid-traffic: every job and record in flight is abandoned
      if (round == JOBS / 2) begin
        repeat ($urandom_range(10, 60)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_bready !== 1'b0 ||
            wb_done.valid !== 1'b0 || idle !== '1) begin
          $error("handshake active in reset");
        end
        for (int c = 0; c < CLUSTERS; c++) job_running[c] = 1'b0;
        memory.delete();
        rst_n <= 1'b1;
        @(posedge clk);
        continue;
      end

      cycles = 0;
      while (any_running()) begin
        @(posedge clk);
        cycles++;
        if (cycles > 50000) begin
          $error("round %0d did not finish", round);
          break;
        end
      end
      repeat (2) @(posedge clk);
      if (idle !== '1) $error("not idle after the jobs: %b", idle);
    end

    // Stops from a cycle before a job's first offer to after its entry, with
    // the V unit flushing in the stop cycle or a cycle later
    stop_percent = 70;
    for (int round = 0; round < STOPS; round++) begin
      int cycles;
      acc_percent = $urandom_range(30, 100);
      aw_percent  = $urandom_range(20, 100);
      w_percent   = $urandom_range(20, 100);
      for (int c = 0; c < CLUSTERS; c++) begin
        if (!job_running[c]) make_job(c, 1'b0);
      end
      cycles = 0;
      while (any_running()) begin
        @(posedge clk);
        cycles++;
        if (cycles > 50000) begin
          $error("stop round %0d did not finish", round);
          break;
        end
      end
      repeat (STOP_SETTLE) @(posedge clk);
      if (idle !== '1) $error("not idle after the stop round: %b", idle);
    end
    stop_percent = 0;
    if (stops_sent == 0 || stops_on_offer == 0 || entered_before_stop == 0) begin
      $error("C%0d build: %0d stops, %0d on an offered first beat, %0d jobs entered first",
             CLUSTERS, stops_sent, stops_on_offer, entered_before_stop);
    end
    $display("CLUSTERS=%0d: %0d stops, %0d on an offered first beat, %0d jobs entered first",
             CLUSTERS, stops_sent, stops_on_offer, entered_before_stop);

    // Every record write fails while the fault port stalls, so that failed
    // records hold their write IDs and queue for fault records
    error_percent = 0;
    record_error_percent = 100;
    record_percent = 100;
    fault_percent = 0;
    repeat (400) @(posedge clk);
    record_error_percent = 0;
    record_percent = 0;
    fault_percent = 50;
    repeat (3000) @(posedge clk);
    if (record_wait.size() != 0 || fault_wait.size() != 0) begin
      $error("C%0d build: %0d records unanswered, %0d fault records missing", CLUSTERS,
             record_wait.size(), fault_wait.size());
    end
    // The failed records of the last phase hold every write ID at once
    if (id_seen != '1) begin
      $error("C%0d build: write IDs %b were never issued", CLUSTERS, ~id_seen);
    end
    if (fault_backlog < 8) begin
      $error("C%0d build: at most %0d failed records waited for a fault record", CLUSTERS,
             fault_backlog);
    end
    if (exact_count == 0 || split_count == 0) begin
      $error("C%0d build: %0d exact results, %0d split bursts", CLUSTERS, exact_count, split_count);
    end
    if (tie_count[int'(TIE_EVEN)] == 0 || tie_count[int'(TIE_ODD)] == 0 || tie_count[int'(TIE_CARRY)] == 0 ||
        top_count == 0) begin
      $error("C%0d build: ties %0d even, %0d odd, %0d carry, %0d at 2^57", CLUSTERS,
             tie_count[int'(TIE_EVEN)], tie_count[int'(TIE_ODD)], tie_count[int'(TIE_CARRY)], top_count);
    end
    $display("CLUSTERS=%0d: ties %0d even, %0d odd, %0d carry, %0d at 2^57", CLUSTERS,
             tie_count[int'(TIE_EVEN)], tie_count[int'(TIE_ODD)], tie_count[int'(TIE_CARRY)], top_count);
    $display(
        "CLUSTERS=%0d: %0d exact, %0d page splits, %0d records, %0d faults, backlog %0d",
        CLUSTERS, exact_count, split_count, records_done, faults_seen, fault_backlog);
    done = 1'b1;
  end

endmodule
