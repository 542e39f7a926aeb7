// ============================================================================
// bsk_fault_ring.sv : fault record buffer, ring and registers
// ============================================================================

module bsk_fault_ring
  import bsk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic                   reg_wr,
    input  logic [AXIL_ADDR_W-1:0] reg_waddr,
    input  logic [AXIL_DATA_W-1:0] reg_wdata,
    input  logic [            3:0] reg_wstrb,
    input  logic [AXIL_ADDR_W-1:0] reg_raddr,
    output logic [AXIL_DATA_W-1:0] reg_rdata,

    // Fault records from the units and from descriptor fetch
           bsk_fault_if.sink fault,
    input  logic             local_valid,
    input  fault_rec_t       local_rec,
    output logic             local_ready,

    // Record write request
    output logic                    frec_valid,
    output logic       [ADDR_W-1:0] frec_addr,
    output fault_rec_t              frec,
    input  logic                    frec_accept,

    // Record write response
    input logic rsp_valid,
    input logic rsp_fault,
    input logic rsp_err,

    // Queue named by a fault record that failed to write
    output logic               fault_stop,
    output logic [QUEUE_W-1:0] fault_stop_queue,

    output logic irq_fault,
    output logic irq_overflow,
    output logic irq_record_error
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WORDS = 8;
  localparam logic [31:0] RING_MAX = 32'd65536;

  function automatic logic [31:0] ring_next(input logic [31:0] index, input logic [31:0] size);
    return (index + 32'd1 >= size) ? 32'd0 : index + 32'd1;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value,
                                        input logic [3:0] strb);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old_value & ~mask) | (value & mask);
  endfunction

  logic       [31:0] base_lo;
  logic       [31:0] base_hi;
  logic       [31:0] size;
  logic       [31:0] tail;
  logic       [31:0] head;
  logic       [31:0] write_index;
  logic              in_flight;
  logic              lost;
  fault_rec_t        lost_rec;
  logic              overflow;
  fault_rec_t        last;

  // ==========================================================================
  // Input: the local record wins, the unit records wait a cycle
  // ==========================================================================

  logic              in_valid;
  fault_rec_t        in_rec;
  logic              accepting;
  logic              taking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepting <= 1'b0;
    end else begin
      accepting <= 1'b1;
    end
  end

  // A failed ring write puts its RECORD_WRITE record into FAULT_LAST, so the
  // inputs pause for that cycle.
  assign lost        = rsp_valid && rsp_fault && rsp_err;
  assign taking      = accepting && !lost;
  assign local_ready = taking;
  assign fault.ready = taking && !local_valid;
  assign in_valid    = taking && (local_valid || fault.valid);
  assign in_rec      = local_valid ? local_rec : fault.rec;

  always_comb begin
    lost_rec         = '0;
    lost_rec.tag     = frec.tag;
    lost_rec.cause   = FC_RECORD_WRITE;
    lost_rec.qid     = frec.qid;
    lost_rec.source  = FS_WB;
    lost_rec.cluster = frec.cluster;
    lost_rec.address = frec_addr;
  end

  assign fault_stop       = lost && (32'(frec.qid) < QUEUES);
  assign fault_stop_queue = QUEUE_W'(frec.qid);
  assign irq_record_error = lost;

  // ==========================================================================
  // Buffer
  // ==========================================================================

  fault_rec_t             entry      [DEPTH];
  logic       [PTR_W-1:0] write_ptr;
  logic       [PTR_W-1:0] read_ptr;
  logic       [  PTR_W:0] count;
  logic                   full;
  logic                   empty;
  logic                   push;
  logic                   pop;
  logic                   ring_space;
  logic                   drop_full;
  logic                   drop_ring;
  logic                   send;

  assign full       = count == (PTR_W + 1)'(DEPTH);
  assign empty      = count == '0;
  assign push       = in_valid && !full;
  assign drop_full  = in_valid && full;
  assign ring_space = (size != 32'd0) && (ring_next(write_index, size) != head);
  assign send       = !empty && ring_space && !in_flight;
  assign drop_ring  = !empty && !ring_space;
  assign pop        = send || drop_ring;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + PTR_W'(1);
      end
      if (pop) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
      count <= count + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_ptr] <= in_rec;
    end
  end

  // ==========================================================================
  // Ring write and registers
  // ==========================================================================

  logic        register_write;
  logic [31:0] write_value;
  logic        size_write;
  logic        head_write;

  assign register_write = reg_wr && (reg_waddr[11:5] == REG_FAULT_BASE_LO[11:5]);
  assign size_write     = register_write && reg_waddr == REG_FAULT_SIZE && write_value <= RING_MAX;
  assign head_write     = register_write && reg_waddr == REG_FAULT_HEAD && write_value < size;

  always_comb begin
    write_value = '0;
    case (reg_waddr)
      REG_FAULT_SIZE: write_value = merge(size, reg_wdata, reg_wstrb);
      REG_FAULT_HEAD: write_value = merge(head, reg_wdata, reg_wstrb);
      default:        write_value = '0;
    endcase
  end

  // One record is written at a time, so that FAULT_TAIL moves in ring order
  // although write responses may return in any order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_lo     <= '0;
      base_hi     <= '0;
      size        <= '0;
      tail        <= '0;
      head        <= '0;
      write_index <= '0;
      in_flight   <= 1'b0;
      overflow    <= 1'b0;
      last        <= '0;
      frec_valid  <= 1'b0;
      frec_addr   <= '0;
      frec        <= '0;
    end else begin
      // A select rather than an if-else chain over the two exclusive
      // sources, which would leave an x default in the equivalence reference
      if (in_valid || lost) begin
        last <= in_valid ? in_rec : lost_rec;
      end
      // Ring write and its response
      if (send) begin
        frec_valid  <= 1'b1;
        frec_addr   <= {base_hi, base_lo[31:5], 5'd0} + {27'd0, write_index, 5'd0};
        frec        <= entry[read_ptr];
        write_index <= ring_next(write_index, size);
        in_flight   <= 1'b1;
      end else if (frec_accept) begin
        frec_valid <= 1'b0;
      end
      if (rsp_valid && rsp_fault) begin
        in_flight <= 1'b0;
        if (rsp_err) begin
          write_index <= tail;
        end else begin
          tail <= write_index;
        end
      end

      // Host writes come last, so that a new size wins over a response
      if (register_write) begin
        case (reg_waddr)
          REG_FAULT_BASE_LO: base_lo <= merge(base_lo, reg_wdata, reg_wstrb);
          REG_FAULT_BASE_HI: base_hi <= merge(base_hi, reg_wdata, reg_wstrb);
          REG_FAULT_SIZE: begin
            if (write_value <= RING_MAX) begin
              size        <= write_value;
              tail        <= '0;
              write_index <= '0;
            end
          end
          REG_FAULT_STATUS: begin
            if (reg_wstrb[0] && reg_wdata[0]) begin
              overflow <= 1'b0;
            end
          end
          default:           ;
        endcase
      end
      if (drop_full || (drop_ring && size != 32'd0)) begin
        overflow <= 1'b1;
      end

      // FAULT_HEAD is written outside the address case for the same reason
      // as the last record
      if (size_write || head_write) begin
        head <= size_write ? '0 : write_value;
      end
    end
  end

  assign irq_fault    = in_valid || lost;
  assign irq_overflow = drop_full || (drop_ring && size != 32'd0);

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [WORDS-1:0][31:0] last_words;
  assign last_words = last;

  always_comb begin
    reg_rdata = '0;
    case (reg_raddr)
      REG_FAULT_BASE_LO: reg_rdata = base_lo;
      REG_FAULT_BASE_HI: reg_rdata = base_hi;
      REG_FAULT_SIZE:    reg_rdata = size;
      REG_FAULT_TAIL:    reg_rdata = tail;
      REG_FAULT_HEAD:    reg_rdata = head;
      REG_FAULT_STATUS:  reg_rdata = 32'(overflow);
      default: begin
        if (reg_raddr[11:5] == REG_FAULT_LAST[11:5]) begin
          reg_rdata = last_words[reg_raddr[4:2]];
        end
      end
    endcase
  end

endmodule
