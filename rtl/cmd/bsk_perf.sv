// ============================================================================
// bsk_perf.sv : performance counters
// ============================================================================

module bsk_perf
  import bsk_pkg::*;
#(
    parameter int unsigned RD_PORTS = 1
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic                   reg_wr,
    input  logic [AXIL_ADDR_W-1:0] reg_waddr,
    input  logic [AXIL_DATA_W-1:0] reg_wdata,
    input  logic [            3:0] reg_wstrb,
    input  logic [AXIL_ADDR_W-1:0] reg_raddr,
    output logic [AXIL_DATA_W-1:0] reg_rdata,
    output logic                   clear,

    // Key phase counters of the read ports
    input logic [RD_PORTS-1:0][31:0] key_cycles,
    input logic [RD_PORTS-1:0][31:0] key_beats,
    input logic [RD_PORTS-1:0][IDLE_CAUSES-1:0][31:0] key_idle,

    // Events
    input logic [CLUSTER_W:0] key_beat,
    input logic [CLUSTER_W:0] value_beat,
    input logic [        6:0] discard_beats,
    input logic               xlate_lookup,
    input logic               xlate_miss,
    input logic               value_stall,
    input logic               job_record,
    input logic [       31:0] underflow_add,
    input logic               drain_request,
    input logic               drain_read,
    input logic               drain_end
);

  logic [PERF_COUNTERS-1:0][31:0] counter;
  logic [PERF_COUNTERS-1:0][31:0] increment;
  logic [PERF_COUNTERS-1:0][31:0] value;
  logic [             31:0]       drain_count;

  logic [CLUSTER_W:0]             key_beat_reg;
  logic [CLUSTER_W:0]             value_beat_reg;
  logic [        6:0]             discard_beats_reg;
  logic                           xlate_lookup_reg;
  logic                           xlate_miss_reg;
  logic                           value_stall_reg;
  logic                           drain_request_reg;
  logic                           drain_read_reg;
  logic                           drain_end_reg;

  assign clear = reg_wr && reg_waddr == REG_PERF_CTRL && reg_wstrb[0] && reg_wdata[0];

  // ==========================================================================
  // Event registers
  // ==========================================================================

  // The beat events are decoded from the read ports' reorder buffers in the
  // same cycle, so every event is registered before its counter. A clear
  // also drops the events of its own cycle, as it did before the register.
  // The drain events share the register, so drain times are unchanged and
  // each counter only lags its events by one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      key_beat_reg      <= '0;
      value_beat_reg    <= '0;
      discard_beats_reg <= '0;
      xlate_lookup_reg  <= 1'b0;
      xlate_miss_reg    <= 1'b0;
      value_stall_reg   <= 1'b0;
    end else begin
      key_beat_reg      <= key_beat;
      value_beat_reg    <= value_beat;
      discard_beats_reg <= discard_beats;
      xlate_lookup_reg  <= xlate_lookup;
      xlate_miss_reg    <= xlate_miss;
      value_stall_reg   <= value_stall;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_request_reg <= 1'b0;
      drain_read_reg    <= 1'b0;
      drain_end_reg     <= 1'b0;
    end else begin
      drain_request_reg <= drain_request;
      drain_read_reg    <= drain_read;
      drain_end_reg     <= drain_end;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  always_comb begin
    increment                      = '0;
    increment[PERF_KEY_DATA_BEATS] = 32'(key_beat_reg);
    increment[PERF_VALUE_BEATS]    = 32'(value_beat_reg);
    increment[PERF_DISCARD_BEATS]  = 32'(discard_beats_reg);
    increment[PERF_XLATE_LOOKUPS]  = 32'(xlate_lookup_reg);
    increment[PERF_XLATE_MISSES]   = 32'(xlate_miss_reg);
    increment[PERF_JOBS]           = 32'(job_record);
    increment[PERF_UNDERFLOW]      = job_record ? underflow_add : '0;
    increment[PERF_VALUE_STALLS]   = 32'(value_stall_reg);
  end

  // Drain time restarts at each request and at every read beat that returns
  // to an affected job, and the latest operation to finish overwrites it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter     <= '0;
      drain_count <= '0;
    end else begin
      drain_count <= (drain_request_reg || drain_read_reg) ? 32'd1 : drain_count + 32'd1;
      for (int n = 0; n < PERF_COUNTERS; n++) begin
        counter[n] <= clear ? '0 : counter[n] + increment[n];
      end
      if (drain_end_reg && !clear) begin
        counter[PERF_DRAIN_CYCLES] <= (drain_request_reg || drain_read_reg) ? '0 : drain_count;
      end
    end
  end

  logic unused_write;
  assign unused_write = ^{reg_wdata[31:1], reg_wstrb[3:1]};

  // The key phase counters are kept at the read ports
  always_comb begin
    value                     = counter;
    value[PERF_KEY_CYCLES_P0] = key_cycles[0];
    value[PERF_KEY_BEATS_P0]  = key_beats[0];
    value[PERF_KEY_CYCLES_P1] = (RD_PORTS > 1) ? key_cycles[RD_PORTS-1] : '0;
    value[PERF_KEY_BEATS_P1]  = (RD_PORTS > 1) ? key_beats[RD_PORTS-1] : '0;
    for (int cause = 0; cause < IDLE_CAUSES; cause++) begin
      value[PERF_KEY_IDLE_P0+cause] = key_idle[0][cause];
      value[PERF_KEY_IDLE_P1+cause] = (RD_PORTS > 1) ? key_idle[RD_PORTS-1][cause] : '0;
    end
  end

  always_comb begin
    reg_rdata = '0;
    for (int n = 0; n < PERF_COUNTERS; n++) begin
      if (reg_raddr == REG_PERF_BASE + 12'(4 * n)) begin
        reg_rdata = value[n];
      end
    end
  end

endmodule
