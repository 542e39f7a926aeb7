// ============================================================================
// bsk_pkg.sv : Bisoke-ATTN shared constants, formats and types
// ============================================================================

package bsk_pkg;

  // ==========================================================================
  // Builds
  // ==========================================================================

  localparam int unsigned BUILD_SMALL = 0;
  localparam int unsigned BUILD_LARGE = 1;

  function automatic int unsigned build_group(input int unsigned build);
    return (build == BUILD_LARGE) ? 16 : 8;
  endfunction

  function automatic int unsigned build_clusters(input int unsigned build);
    return (build == BUILD_LARGE) ? 4 : 1;
  endfunction

  function automatic int unsigned build_rd_ports(input int unsigned build);
    return (build == BUILD_LARGE) ? 2 : 1;
  endfunction

  function automatic int unsigned build_valid(input int unsigned build);
    return (build == BUILD_SMALL || build == BUILD_LARGE) ? 1 : 0;
  endfunction

  // ==========================================================================
  // Data path sizes
  // ==========================================================================

  localparam int unsigned KEY_BITS          = 12;
  localparam int unsigned PLANES            = KEY_BITS;
  localparam int unsigned PLANE_W           = 4;
  localparam int unsigned H_MAX             = 128;
  localparam int unsigned H_MIN             = 64;
  localparam int unsigned GROUP_MAX         = 16;
  localparam int unsigned LANES             = 32;
  localparam int unsigned PAGE_TOKENS       = 64;
  localparam int unsigned TILE_TOKENS       = 256;
  localparam int unsigned PAGES_PER_TILE    = TILE_TOKENS / PAGE_TOKENS;
  localparam int unsigned SECTOR_BYTES      = 64;
  localparam int unsigned MAX_CONTEXT       = 131072;
  localparam int unsigned CONTEXT_W         = 18;
  localparam int unsigned TOKEN_W           = 17;
  localparam int unsigned LPAGE_W           = TOKEN_W - 6;
  localparam int unsigned TILE_NUM_W        = TOKEN_W - 8;
  localparam int unsigned SECTORS_PER_PLANE_MAX = 16;

  // Scoreboard and fetch resources per cluster
  localparam int unsigned SB_SLOTS          = 256;
  localparam int unsigned SB_SLOT_W         = 8;
  localparam int unsigned SB_BANKS          = 2;
  localparam int unsigned SB_STALL_LANES    = 2;
  localparam int unsigned SB_WRITE_COPIES   = 4;
  localparam int unsigned OPEN_TILES        = 16;
  localparam int unsigned OPEN_TILE_W       = 4;
  localparam int unsigned SLOTS_PER_BEAT_MAX = 4;

  // Read port resources per port
  localparam int unsigned RD_IDS            = 64;
  localparam int unsigned ROB_BEATS         = 256;
  localparam int unsigned ROB_IDX_W         = 8;
  localparam int unsigned MAX_BURST_BEATS   = 16;

  // Value path
  localparam int unsigned V_STAGE_SECTORS   = 20;
  localparam int unsigned MACS_PER_CLUSTER  = 128;

  // ==========================================================================
  // Arithmetic widths
  // ==========================================================================

  localparam int unsigned Q_W               = 12;
  localparam int unsigned QSUM_W            = 19;
  localparam int unsigned DOT_W             = 19;
  localparam int unsigned SCORE_W           = 31;
  localparam int unsigned BOUND_W           = 32;
  localparam int unsigned THR_W             = 34;
  localparam int unsigned OFFSET_W          = 32;

  // exp2 and weights
  localparam int unsigned LS_MANT_W         = 16;
  localparam int unsigned LS_SHIFT_W        = 6;
  localparam int unsigned EXPO_FRAC_W       = 10;
  localparam int unsigned EXPO_W            = 16;
  localparam int unsigned W_MANT_W          = 16;
  localparam int unsigned W_EXP_W           = 6;
  localparam int unsigned EXP2_INDEX_W      = 6;
  localparam int unsigned EXP2_INTERP_W     = 4;
  localparam int unsigned EXP2_TABLE_W      = 17;

  // Accumulators: contributions carry ACC_FRAC_SHIFT bits below the mantissa
  localparam int unsigned ACC_FRAC_SHIFT    = 12;
  localparam int unsigned ACC_W             = 58;
  localparam int unsigned DEN_W             = 46;
  localparam int unsigned UNDERFLOW_EXP     = 28;

  localparam int unsigned BF16_W            = 16;

  // ==========================================================================
  // Bus widths
  // ==========================================================================

  localparam int unsigned ADDR_W            = 64;
  localparam int unsigned DATA_W            = 512;
  localparam int unsigned STRB_W            = DATA_W / 8;
  localparam int unsigned RD_ID_W           = 6;
  localparam int unsigned WR_ID_W           = 4;
  localparam int unsigned WR_IDS            = 16;
  localparam int unsigned AXIL_ADDR_W       = 12;
  localparam int unsigned AXIL_DATA_W       = 32;
  localparam int unsigned LEN_W             = 8;

  localparam int unsigned QUEUES            = 8;
  localparam int unsigned QUEUE_W           = 3;
  localparam int unsigned CLUSTER_W         = 2;

  // AXI response codes
  localparam logic [1:0] AXI_OKAY   = 2'b00;
  localparam logic [1:0] AXI_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  // ==========================================================================
  // Memory formats
  // ==========================================================================

  // Block-table entry (32 bits)
  typedef struct packed {
    logic       valid;
    logic [7:0] tenant;
    logic [22:0] ppn;
  } bt_entry_t;

  localparam int unsigned PPN_W = 23;

  // Descriptor, beat 0 (64 bytes), listed from the most significant bit
  typedef struct packed {
    logic [31:0] append_fence;     // byte 0x3C
    logic [31:0] bt_length;        // byte 0x38
    logic [63:0] kv_base;          // byte 0x30
    logic [63:0] bt_base;          // byte 0x28
    logic [63:0] out_base;         // byte 0x20
    logic [63:0] q_base;           // byte 0x18
    logic [9:0]  ls_reserved;      // byte 0x14 [31:22]
    logic [5:0]  ls_shift;         // byte 0x14 [21:16]
    logic [15:0] ls_mant;          // byte 0x14 [15:0]
    logic [31:0] offset;           // byte 0x10
    logic [23:0] tenant_reserved;  // byte 0x0C [31:8]
    logic [7:0]  tenant;           // byte 0x0C [7:0]
    logic [31:0] context_length;   // byte 0x08
    logic [14:0] flags_reserved;   // byte 0x04 [31:17]
    logic        append_fence_en;  // byte 0x04 [16]
    logic [7:0]  group_size;       // byte 0x04 [15:8]
    logic [7:0]  head_dim;         // byte 0x04 [7:0]
    logic [31:0] tag;              // byte 0x00
  } desc_beat0_t;

  // Descriptor, beat 1: causal position of slot i at byte 0x40 + 4 * i
  typedef logic [GROUP_MAX-1:0][31:0] desc_beat1_t;

  // Completion status codes
  typedef enum logic [7:0] {
    ST_OK          = 8'd0,
    ST_DESC_ERROR  = 8'd1,
    ST_READ_ERROR  = 8'd2,
    ST_FAULT       = 8'd3,
    ST_WRITE_ERROR = 8'd4,
    ST_ABORTED     = 8'd5
  } status_e;

  // Completion record (32 bytes)
  typedef struct packed {
    logic [31:0] reserved;         // byte 0x1C
    logic [31:0] weight_underflow; // byte 0x18
    logic [31:0] value_beats;      // byte 0x14
    logic [31:0] key_beats;        // byte 0x10
    logic [31:0] survivors;        // byte 0x0C
    logic [31:0] sq_index;         // byte 0x08
    logic [7:0]  cr_reserved;      // byte 0x04 [31:24]
    logic [7:0]  cluster;          // byte 0x04 [23:16]
    logic [7:0]  qid;            // byte 0x04 [15:8]
    status_e     status;           // byte 0x04 [7:0]
    logic [31:0] tag;              // byte 0x00
  } cpl_rec_t;

  // Fault causes
  typedef enum logic [7:0] {
    FC_NONE            = 8'd0,
    FC_DESC_READ       = 8'd1,
    FC_QUERY_READ      = 8'd2,
    FC_KEY_READ        = 8'd3,
    FC_VALUE_READ      = 8'd4,
    FC_ENTRY_INVALID   = 8'd5,
    FC_PAGE_BOUND      = 8'd6,
    FC_POOL_BOUND      = 8'd7,
    FC_TENANT          = 8'd8,
    FC_FILL_READ       = 8'd9,
    FC_APPEND_FORMAT   = 8'd10,
    FC_APPEND_XLATE    = 8'd11,
    FC_APPEND_WRITE    = 8'd12,
    FC_RECORD_WRITE    = 8'd13
  } fault_cause_e;

  // Fault sources
  typedef enum logic [3:0] {
    FS_CMD    = 4'd0,
    FS_FETCH  = 4'd1,
    FS_XLATE  = 4'd2,
    FS_APPEND = 4'd3,
    FS_WB     = 4'd4
  } fault_source_e;

  // Fault record (32 bytes)
  typedef struct packed {
    logic [63:0]   reserved;       // byte 0x18
    logic [31:0]   entry;          // byte 0x14
    logic [31:0]   lpage;          // byte 0x10
    logic [63:0]   address;        // byte 0x08
    logic [7:0]    fr_reserved;    // byte 0x04 [31:24]
    logic [7:0]    cluster;        // byte 0x04 [23:16]
    logic [3:0]    source;         // byte 0x04 [15:12]
    logic [3:0]    qid;          // byte 0x04 [11:8]
    fault_cause_e  cause;          // byte 0x04 [7:0]
    logic [31:0]   tag;            // byte 0x00
  } fault_rec_t;

  // Append stream header beat (low 256 bits used)
  typedef struct packed {
    logic [15:0] reserved1;        // byte 0x1E
    logic [7:0]  tenant;           // byte 0x1D
    logic [7:0]  head_dim;         // byte 0x1C
    logic [31:0] tag;              // byte 0x18
    logic [31:0] bt_length;        // byte 0x14
    logic [31:0] token;            // byte 0x10
    logic [63:0] kv_base;          // byte 0x08
    logic [63:0] bt_base;          // byte 0x00
  } append_hdr_t;

  // ==========================================================================
  // Stream record kinds
  // ==========================================================================

  typedef enum logic [1:0] {
    REC_TILE_START = 2'd0,
    REC_SLOT       = 2'd1,
    REC_TILE_END   = 2'd2
  } rec_kind_e;

  // Scoreboard read data returns this many cycles after the read
  localparam int unsigned SB_RD_LATENCY = 1;

  // ==========================================================================
  // Job context
  // ==========================================================================

  typedef struct packed {
    logic [QUEUE_W-1:0]    qid;
    logic [31:0]           sq_index;
    desc_beat0_t           desc;
    desc_beat1_t           positions;
  } job_t;

  // Per-job counters reported in the completion record
  typedef struct packed {
    logic [31:0] survivors;
    logic [31:0] key_beats;
    logic [31:0] value_beats;
    logic [31:0] weight_underflow;
  } job_stats_t;

  // Active global settings, copied from the shadow set in one cycle
  typedef struct packed {
    logic [6:0]            rd_id_limit;
    logic [4:0]            burst_cap;
    logic                  lookahead;
    logic                  tenant_check;
    logic [PPN_W:0]        pool_limit;
    logic [QUEUES-1:0][3:0] weights;
  } settings_t;

  localparam settings_t SETTINGS_RESET = '{
    rd_id_limit:  7'd64,
    burst_cap:    5'd16,
    lookahead:    1'b1,
    tenant_check: 1'b1,
    pool_limit:   {1'b1, {PPN_W{1'b0}}},
    weights:      {QUEUES{4'd1}}
  };

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam logic [11:0] REG_ID              = 12'h000;
  localparam logic [11:0] REG_BUILD           = 12'h004;
  localparam logic [11:0] REG_IRQ_CAUSE       = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE      = 12'h014;
  localparam logic [11:0] REG_ERROR           = 12'h018;
  localparam logic [11:0] REG_SET_RDLIMIT     = 12'h020;
  localparam logic [11:0] REG_SET_BURSTCAP    = 12'h024;
  localparam logic [11:0] REG_SET_FLAGS       = 12'h028;
  localparam logic [11:0] REG_SET_POOL        = 12'h02C;
  localparam logic [11:0] REG_SET_WEIGHTS     = 12'h030;
  localparam logic [11:0] REG_SET_COMMIT      = 12'h034;
  localparam logic [11:0] REG_ACT_RDLIMIT     = 12'h040;
  localparam logic [11:0] REG_ACT_BURSTCAP    = 12'h044;
  localparam logic [11:0] REG_ACT_FLAGS       = 12'h048;
  localparam logic [11:0] REG_ACT_POOL        = 12'h04C;
  localparam logic [11:0] REG_ACT_WEIGHTS     = 12'h050;
  localparam logic [11:0] REG_INV_BASE_LO     = 12'h060;
  localparam logic [11:0] REG_INV_BASE_HI     = 12'h064;
  localparam logic [11:0] REG_INV_COUNT       = 12'h068;
  localparam logic [11:0] REG_INV_CMD         = 12'h06C;
  localparam logic [11:0] REG_FENCE           = 12'h070;
  localparam logic [11:0] REG_FENCE_STATUS    = 12'h074;
  localparam logic [11:0] REG_FAULT_BASE_LO   = 12'h080;
  localparam logic [11:0] REG_FAULT_BASE_HI   = 12'h084;
  localparam logic [11:0] REG_FAULT_SIZE      = 12'h088;
  localparam logic [11:0] REG_FAULT_TAIL      = 12'h08C;
  localparam logic [11:0] REG_FAULT_HEAD      = 12'h090;
  localparam logic [11:0] REG_FAULT_STATUS    = 12'h094;
  localparam logic [11:0] REG_FAULT_LAST      = 12'h0A0;
  localparam logic [11:0] REG_APPEND_COUNT    = 12'h0C0;
  localparam logic [11:0] REG_PERF_CTRL       = 12'h0FC;
  localparam logic [11:0] REG_PERF_BASE       = 12'h100;
  localparam logic [11:0] REG_QUEUE_BASE      = 12'h400;
  localparam logic [11:0] REG_QUEUE_STRIDE    = 12'h040;

  // Per-queue registers, offset from REG_QUEUE_BASE + queue * REG_QUEUE_STRIDE
  localparam logic [5:0] QREG_SQ_BASE_LO      = 6'h00;
  localparam logic [5:0] QREG_SQ_BASE_HI      = 6'h04;
  localparam logic [5:0] QREG_SQ_SIZE         = 6'h08;
  localparam logic [5:0] QREG_SQ_TAIL         = 6'h0C;
  localparam logic [5:0] QREG_SQ_HEAD         = 6'h10;
  localparam logic [5:0] QREG_CQ_BASE_LO      = 6'h14;
  localparam logic [5:0] QREG_CQ_BASE_HI      = 6'h18;
  localparam logic [5:0] QREG_CQ_SIZE         = 6'h1C;
  localparam logic [5:0] QREG_CQ_HEAD         = 6'h20;
  localparam logic [5:0] QREG_CQ_TAIL         = 6'h24;
  localparam logic [5:0] QREG_CTRL            = 6'h28;
  localparam logic [5:0] QREG_STATUS          = 6'h2C;

  // Performance counters, 32 bits each, offset from REG_PERF_BASE
  localparam int unsigned PERF_KEY_CYCLES_P0  = 0;
  localparam int unsigned PERF_KEY_BEATS_P0   = 1;
  localparam int unsigned PERF_KEY_CYCLES_P1  = 2;
  localparam int unsigned PERF_KEY_BEATS_P1   = 3;
  localparam int unsigned PERF_KEY_DATA_BEATS = 4;
  localparam int unsigned PERF_VALUE_BEATS    = 5;
  localparam int unsigned PERF_JOBS           = 6;
  localparam int unsigned PERF_UNDERFLOW      = 7;
  localparam int unsigned PERF_DRAIN_CYCLES   = 8;
  localparam int unsigned PERF_VALUE_STALLS   = 9;
  localparam int unsigned PERF_DISCARD_BEATS  = 10;
  localparam int unsigned PERF_XLATE_LOOKUPS  = 11;
  localparam int unsigned PERF_XLATE_MISSES   = 12;
  localparam int unsigned PERF_KEY_IDLE_P0    = 13;
  localparam int unsigned PERF_KEY_IDLE_P1    = 19;
  localparam int unsigned PERF_COUNTERS       = 25;

  // Idle causes of a read port's key window, in charging order, each one
  // counter after PERF_KEY_IDLE_P0 and PERF_KEY_IDLE_P1
  localparam int unsigned IDLE_CAUSES         = 6;
  localparam int unsigned IDLE_AR             = 0;
  localparam int unsigned IDLE_IDS            = 1;
  localparam int unsigned IDLE_ROB            = 2;
  localparam int unsigned IDLE_XLATE          = 3;
  localparam int unsigned IDLE_NORUN          = 4;
  localparam int unsigned IDLE_OTHER          = 5;

  localparam logic [31:0] ID_VALUE            = 32'h4253_4B41;
  localparam logic [7:0]  VERSION             = 8'h01;

  // Interrupt cause bits
  localparam int unsigned IRQ_CPL_LSB         = 0;
  localparam int unsigned IRQ_FAULT           = 8;
  localparam int unsigned IRQ_QUIESCE         = 9;
  localparam int unsigned IRQ_ABORT           = 10;
  localparam int unsigned IRQ_FENCE           = 11;
  localparam int unsigned IRQ_INVALIDATE      = 12;
  localparam int unsigned IRQ_COMMIT          = 13;
  localparam int unsigned IRQ_RECORD_ERROR    = 14;
  localparam int unsigned IRQ_QUEUE_STOP      = 15;
  localparam int unsigned IRQ_FAULT_OVERFLOW  = 16;
  localparam int unsigned IRQ_IDLE            = 17;
  localparam int unsigned IRQ_BITS            = 18;

  // ==========================================================================
  // Address helpers
  // ==========================================================================

  // Key sector s of plane k of a page, relative to kv_base
  function automatic logic [ADDR_W-1:0] key_sector_offset(
      input logic [PPN_W-1:0] ppn,
      input logic             h128,
      input logic [3:0]       plane,
      input logic [3:0]       sector);
    logic [ADDR_W-1:0] page_bytes;
    logic [ADDR_W-1:0] plane_bytes;
    page_bytes  = h128 ? 64'd24576 : 64'd12288;
    plane_bytes = h128 ? 64'd1024 : 64'd512;
    return ADDR_W'(ppn) * page_bytes + ADDR_W'(plane) * plane_bytes + ADDR_W'(sector) * 64;
  endfunction

  // Value plane k of sector s of a page, relative to kv_base
  function automatic logic [ADDR_W-1:0] value_sector_offset(
      input logic [PPN_W-1:0] ppn,
      input logic             h128,
      input logic [3:0]       plane,
      input logic [3:0]       sector);
    logic [ADDR_W-1:0] page_bytes;
    page_bytes = h128 ? 64'd24576 : 64'd12288;
    return ADDR_W'(ppn) * page_bytes + (page_bytes >> 1) + ADDR_W'(sector) * 768 + ADDR_W'(plane) * 64;
  endfunction

endpackage
