// ============================================================================
// bsk_csr.sv : AXI4-Lite slave and global registers
// ============================================================================

module bsk_csr
  import bsk_pkg::*;
#(
    parameter int unsigned BUILD    = 0,
    parameter int unsigned CLUSTERS = 1,
    parameter int unsigned RD_PORTS = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Register bus to the other register owners
    output logic                   reg_wr,
    output logic [AXIL_ADDR_W-1:0] reg_waddr,
    output logic [AXIL_DATA_W-1:0] reg_wdata,
    output logic [            3:0] reg_wstrb,
    output logic [AXIL_ADDR_W-1:0] reg_raddr,
    input  logic [AXIL_DATA_W-1:0] reg_rdata,

    // Interrupt and error causes
    input  logic [IRQ_BITS-1:0] irq_set,
    input  logic [        15:0] error_set,
    output logic                irq,

    // Settings
    input  logic      commit_allowed,
    output logic      commit_pending,
    output settings_t settings,

    // Invalidate
    output logic              inv_start,
    output logic              inv_all,
    output logic [ADDR_W-1:0] inv_base,
    output logic [      31:0] inv_count,
    input  logic              inv_busy,
    input  logic              inv_done,

    // Cluster fence
    output logic [3:0] fence,
    input  logic [3:0] fence_done,

    input logic [31:0] append_count
);

  localparam int unsigned GROUP = build_group(BUILD);
  localparam logic [31:0] BUILD_WORD = {8'd0, VERSION, 4'(RD_PORTS), 4'(CLUSTERS), 8'(GROUP)};
  localparam logic [3:0] FENCE_MASK = (BUILD == BUILD_LARGE) ? 4'hF : 4'h0;

  localparam logic [31:0] RDLIMIT_RESET = 32'd64;
  localparam logic [31:0] BURSTCAP_RESET = 32'd16;
  localparam logic [31:0] FLAGS_RESET = 32'h3;
  localparam logic [31:0] POOL_RESET = 32'h0080_0000;
  localparam logic [31:0] WEIGHTS_RESET = 32'h1111_1111;

  localparam logic [31:0] RDLIMIT_MASK = 32'h0000_007F;
  localparam logic [31:0] BURSTCAP_MASK = 32'h0000_001F;
  localparam logic [31:0] FLAGS_MASK = 32'h0000_0003;
  localparam logic [31:0] POOL_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] IRQ_MASK = 32'((64'd1 << IRQ_BITS) - 1);

  // ==========================================================================
  // Address map
  // ==========================================================================

  localparam logic [AXIL_ADDR_W-1:0] QUEUE_END = 12'h600;
  localparam logic [AXIL_ADDR_W-1:0] PERF_END = REG_PERF_BASE + 12'(4 * PERF_COUNTERS);
  localparam logic [AXIL_ADDR_W-1:0] LAST_END = REG_FAULT_LAST + 12'h020;

  function automatic logic mapped(input logic [AXIL_ADDR_W-1:2] word_index);
    logic [AXIL_ADDR_W-1:0] word;
    word = {word_index, 2'b00};
    if (word >= REG_QUEUE_BASE) begin
      return (word < QUEUE_END) && (word[5:0] <= QREG_STATUS);
    end
    if (word >= REG_PERF_BASE) begin
      return word < PERF_END;
    end
    case (word)
      REG_ID, REG_BUILD, REG_IRQ_CAUSE, REG_IRQ_ENABLE, REG_ERROR,
      REG_SET_RDLIMIT, REG_SET_BURSTCAP, REG_SET_FLAGS, REG_SET_POOL, REG_SET_WEIGHTS,
      REG_SET_COMMIT, REG_ACT_RDLIMIT, REG_ACT_BURSTCAP, REG_ACT_FLAGS, REG_ACT_POOL,
      REG_ACT_WEIGHTS, REG_INV_BASE_LO, REG_INV_BASE_HI, REG_INV_COUNT, REG_INV_CMD,
      REG_FENCE, REG_FENCE_STATUS, REG_FAULT_BASE_LO, REG_FAULT_BASE_HI, REG_FAULT_SIZE,
      REG_FAULT_TAIL, REG_FAULT_HEAD, REG_FAULT_STATUS, REG_APPEND_COUNT, REG_PERF_CTRL:
      return 1'b1;
      default: return (word >= REG_FAULT_LAST) && (word < LAST_END);
    endcase
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // ==========================================================================
  // Write channel
  // ==========================================================================

  logic                   aw_held;
  logic [AXIL_ADDR_W-1:0] aw_addr;
  logic                   w_held;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [            3:0] w_strb;
  logic                   b_valid;
  logic [            1:0] b_resp;

  // No new address or data is taken while a response waits
  assign s_axil_awready = rst_n && !aw_held && !b_valid;
  assign s_axil_wready  = rst_n && !w_held && !b_valid;
  assign s_axil_bvalid  = rst_n && b_valid;
  assign s_axil_bresp   = b_resp;

  assign reg_wr    = aw_held && w_held && !b_valid;
  assign reg_waddr = {aw_addr[AXIL_ADDR_W-1:2], 2'b00};
  assign reg_wdata = w_data;
  assign reg_wstrb = w_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_addr <= '0;
      w_held  <= 1'b0;
      w_data  <= '0;
      w_strb  <= '0;
      b_valid <= 1'b0;
      b_resp  <= AXI_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      if (reg_wr) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
        b_valid <= 1'b1;
        b_resp  <= mapped(reg_waddr[AXIL_ADDR_W-1:2]) ? AXI_OKAY : AXI_SLVERR;
      end else if (s_axil_bready) begin
        b_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================

  logic                   ar_held;
  logic [AXIL_ADDR_W-1:0] ar_addr;
  logic                   r_valid;
  logic [AXIL_DATA_W-1:0] r_data;
  logic [            1:0] r_resp;
  logic [AXIL_DATA_W-1:0] local_rdata;

  assign s_axil_arready = rst_n && !ar_held && !r_valid;
  assign s_axil_rvalid  = rst_n && r_valid;
  assign s_axil_rdata   = r_data;
  assign s_axil_rresp   = r_resp;
  assign reg_raddr      = {ar_addr[AXIL_ADDR_W-1:2], 2'b00};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      ar_addr <= '0;
      r_valid <= 1'b0;
      r_data  <= '0;
      r_resp  <= AXI_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
        ar_addr <= s_axil_araddr;
      end
      if (ar_held) begin
        ar_held <= 1'b0;
        r_valid <= 1'b1;
        if (mapped(reg_raddr[AXIL_ADDR_W-1:2])) begin
          r_data <= local_rdata | reg_rdata;
          r_resp <= AXI_OKAY;
        end else begin
          r_data <= '0;
          r_resp <= AXI_SLVERR;
        end
      end else if (s_axil_rready) begin
        r_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Global registers
  // ==========================================================================

  logic [        31:0] wmask;
  logic [        31:0] irq_cause;
  logic [        31:0] irq_enable;
  logic [        31:0] error_bits;
  logic [        31:0] set_rdlimit;
  logic [        31:0] set_burstcap;
  logic [        31:0] set_flags;
  logic [        31:0] set_pool;
  logic [        31:0] set_weights;
  logic [        31:0] inv_base_lo;
  logic [        31:0] inv_base_hi;
  logic [        31:0] inv_entries;
  logic [         1:0] inv_outstanding;
  logic                inv_accept;
  logic [         3:0] fence_bits;
  logic [         3:0] fence_done_prev;
  logic                inv_pending;
  logic                commit_now;
  logic [IRQ_BITS-1:0] irq_set_all;
  logic [        31:0] irq_clear;
  logic [        31:0] error_clear;
  logic                inv_range_write;
  logic                inv_all_write;
  logic                irq_level;

  assign wmask = byte_mask(reg_wstrb);

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] mask,
                                        input logic [31:0] value, input logic [31:0] field);
    return ((old_value & ~mask) | (value & mask)) & field;
  endfunction

  function automatic logic hit(input logic [AXIL_ADDR_W-1:0] addr,
                               input logic [AXIL_ADDR_W-1:0] target);
    return addr == target;
  endfunction

  assign commit_now      = commit_pending && commit_allowed;
  assign irq_clear       = (reg_wr && hit(reg_waddr, REG_IRQ_CAUSE)) ? (reg_wdata & wmask) : '0;
  assign error_clear     = (reg_wr && hit(reg_waddr, REG_ERROR)) ? (reg_wdata & wmask) : '0;
  assign inv_range_write = reg_wr && hit(reg_waddr, REG_INV_CMD) && reg_wstrb[0] && reg_wdata[0];
  assign inv_all_write   = reg_wr && hit(reg_waddr, REG_INV_CMD) && reg_wstrb[0] && reg_wdata[1];

  // A start written while one waits is ignored. The running one's completion
  // frees its place, so a start in that cycle is taken.
  assign inv_accept  = (inv_range_write || inv_all_write)
                    && ((inv_outstanding < 2'd2) || inv_done);
  assign inv_pending = (inv_outstanding == 2'd2);

  always_comb begin
    irq_set_all                 = irq_set;
    irq_set_all[IRQ_COMMIT]     = irq_set[IRQ_COMMIT] || commit_now;
    irq_set_all[IRQ_INVALIDATE] = irq_set[IRQ_INVALIDATE] || inv_done;
    irq_set_all[IRQ_FENCE]      = irq_set[IRQ_FENCE] || |(fence_done & ~fence_done_prev);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_cause       <= '0;
      irq_enable      <= '0;
      error_bits      <= '0;
      set_rdlimit     <= RDLIMIT_RESET;
      set_burstcap    <= BURSTCAP_RESET;
      set_flags       <= FLAGS_RESET;
      set_pool        <= POOL_RESET;
      set_weights     <= WEIGHTS_RESET;
      commit_pending  <= 1'b0;
      settings        <= SETTINGS_RESET;
      inv_base_lo     <= '0;
      inv_base_hi     <= '0;
      inv_entries     <= '0;
      inv_base        <= '0;
      inv_count       <= '0;
      inv_start       <= 1'b0;
      inv_all         <= 1'b0;
      inv_outstanding <= '0;
      fence_bits      <= '0;
      fence_done_prev <= '0;
      irq_level       <= 1'b0;
    end else begin
      irq_cause       <= ((irq_cause & ~irq_clear) | 32'(irq_set_all)) & IRQ_MASK;
      error_bits      <= (error_bits & ~error_clear) | 32'(error_set);
      fence_done_prev <= fence_done;
      irq_level       <= |(irq_cause & irq_enable);

      // Shadow settings and commit
      if (reg_wr) begin
        case (reg_waddr)
          REG_IRQ_ENABLE: irq_enable <= merge(irq_enable, wmask, reg_wdata, IRQ_MASK);
          REG_SET_RDLIMIT: set_rdlimit <= merge(set_rdlimit, wmask, reg_wdata, RDLIMIT_MASK);
          REG_SET_BURSTCAP: set_burstcap <= merge(set_burstcap, wmask, reg_wdata, BURSTCAP_MASK);
          REG_SET_FLAGS: set_flags <= merge(set_flags, wmask, reg_wdata, FLAGS_MASK);
          REG_SET_POOL: set_pool <= merge(set_pool, wmask, reg_wdata, POOL_MASK);
          REG_SET_WEIGHTS: set_weights <= merge(set_weights, wmask, reg_wdata, '1);
          REG_INV_BASE_LO: inv_base_lo <= merge(inv_base_lo, wmask, reg_wdata, '1);
          REG_INV_BASE_HI: inv_base_hi <= merge(inv_base_hi, wmask, reg_wdata, '1);
          REG_INV_COUNT: inv_entries <= merge(inv_entries, wmask, reg_wdata, '1);
          REG_FENCE: fence_bits <= 4'(merge(32'(fence_bits), wmask, reg_wdata, 32'(FENCE_MASK)));
          default: ;
        endcase
      end

      if (reg_wr && hit(reg_waddr, REG_SET_COMMIT) && reg_wstrb[0] && reg_wdata[0]) begin
        commit_pending <= 1'b1;
      end else if (commit_now) begin
        commit_pending <= 1'b0;
      end
      if (commit_now) begin
        settings.rd_id_limit  <= set_rdlimit[6:0];
        settings.burst_cap    <= set_burstcap[4:0];
        settings.lookahead    <= set_flags[0];
        settings.tenant_check <= set_flags[1];
        settings.pool_limit   <= set_pool[PPN_W:0];
        settings.weights      <= set_weights;
      end

      // Invalidate commands: one running and one pending, each with the
      // range it was written with
      inv_start <= inv_accept;
      if (inv_accept) begin
        inv_all   <= inv_all_write;
        inv_base  <= {inv_base_hi, inv_base_lo};
        inv_count <= inv_entries;
      end
      inv_outstanding <= inv_outstanding + 2'(inv_accept) - 2'(inv_done && (inv_outstanding != '0));
    end
  end

  assign irq      = rst_n && irq_level;
  assign fence    = fence_bits & FENCE_MASK;

  // ==========================================================================
  // Read data of the global registers
  // ==========================================================================

  always_comb begin
    local_rdata = '0;
    case (reg_raddr)
      REG_ID:           local_rdata = ID_VALUE;
      REG_BUILD:        local_rdata = BUILD_WORD;
      REG_IRQ_CAUSE:    local_rdata = irq_cause;
      REG_IRQ_ENABLE:   local_rdata = irq_enable;
      REG_ERROR:        local_rdata = error_bits;
      REG_SET_RDLIMIT:  local_rdata = set_rdlimit;
      REG_SET_BURSTCAP: local_rdata = set_burstcap;
      REG_SET_FLAGS:    local_rdata = set_flags;
      REG_SET_POOL:     local_rdata = set_pool;
      REG_SET_WEIGHTS:  local_rdata = set_weights;
      REG_SET_COMMIT:   local_rdata = 32'(commit_pending);
      REG_ACT_RDLIMIT:  local_rdata = 32'(settings.rd_id_limit);
      REG_ACT_BURSTCAP: local_rdata = 32'(settings.burst_cap);
      REG_ACT_FLAGS:    local_rdata = {30'd0, settings.tenant_check, settings.lookahead};
      REG_ACT_POOL:     local_rdata = 32'(settings.pool_limit);
      REG_ACT_WEIGHTS:  local_rdata = settings.weights;
      REG_INV_BASE_LO:  local_rdata = inv_base_lo;
      REG_INV_BASE_HI:  local_rdata = inv_base_hi;
      REG_INV_COUNT:    local_rdata = inv_entries;
      REG_INV_CMD:      local_rdata = {30'd0, inv_pending, inv_busy};
      REG_FENCE:        local_rdata = 32'(fence);
      REG_FENCE_STATUS: local_rdata = 32'(fence_done & FENCE_MASK);
      REG_APPEND_COUNT: local_rdata = append_count;
      default:          local_rdata = '0;
    endcase
  end

  // AXI protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot, aw_addr[1:0], ar_addr[1:0]};

endmodule
