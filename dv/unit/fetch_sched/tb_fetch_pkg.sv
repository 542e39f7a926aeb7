// ============================================================================
// tb_fetch_pkg.sv : fetch scheduler testbench memory map and data
// ============================================================================

package tb_fetch_pkg;

  import bsk_pkg::*;

  // ==========================================================================
  // Memory map of the testbench
  // ==========================================================================

  // Each cluster has its own block tables, query rows and cache base. The
  // clusters share page numbers, so only the cache base tells them apart.
  // Each job of a cluster reads a fresh table, so no invalidate is needed.
  localparam longint BT_BASE = 64'h0000_0000_0100_0000;
  localparam longint BT_CLUSTER = 64'h0000_0000_0010_0000;
  localparam longint BT_TABLE = 64'h0000_0000_0000_1000;
  localparam int BT_TABLES = 200;
  localparam longint KV_BASE = 64'h0000_0001_0000_0000;
  localparam longint KV_CLUSTER = 64'h0000_0001_0000_0000;
  localparam longint Q_BASE = 64'h0000_0000_2000_0000;
  localparam longint Q_CLUSTER = 64'h0000_0000_0001_0000;
  localparam longint DESC_BASE = 64'h0000_0000_3000_0000;
  localparam logic [7:0] TENANT = 8'h5C;

  typedef enum int {
    MODE_NORMAL,
    MODE_KEY_ERROR,
    MODE_QUERY_ERROR,
    MODE_VALUE_ERROR,
    MODE_ENTRY_FAULT,
    MODE_TENANT_FAULT,
    MODE_PAGE_FAULT,
    MODE_FILL_ERROR,
    MODE_POOL_FAULT,
    MODE_STOP,
    MODE_RESET,
    MODE_PERF,
    MODE_LANE_HOLD,
    MODE_DEEP_SCARCE,
    MODE_DIE_AHEAD,
    MODE_STOP_ERROR,
    MODE_EARLY_STOP,
    MODE_FILL_HOLD
  } mode_e;

  // ==========================================================================
  // Contents
  // ==========================================================================

  function automatic logic [511:0] pattern(longint addr);
    logic [511:0] data;
    for (int i = 0; i < 8; i++) begin
      data[64*i+:64] = addr ^ (64'h0123_4567_89AB_CDEF * (i + 1));
    end
    return data;
  endfunction

  function automatic longint bt_base(int cluster, int table_index);
    return BT_BASE + BT_CLUSTER * cluster + BT_TABLE * table_index;
  endfunction

  // Faults planted in one block-table entry
  typedef enum int {
    BAD_INVALID,
    BAD_TENANT,
    BAD_POOL
  } bad_kind_e;

  // The page pool of the testbench ends above every page it maps, except
  // the one entry that is planted beyond it
  localparam int POOL_LIMIT = 100000;
  localparam int POOL_BEYOND = 150000;

  function automatic longint kv_base(int cluster);
    return KV_BASE + KV_CLUSTER * cluster;
  endfunction

  // Physical page of a logical page, distinct per job of a cluster
  function automatic int ppn_of(int cluster, int table_index, int lpage);
    return 3 + 5 * lpage + ((7 * table_index + 3 * cluster + lpage) % 5) * 1000;
  endfunction

  function automatic logic [31:0] entry_value(int cluster, int table_index, int lpage, bit bad,
                                              bad_kind_e kind);
    bt_entry_t entry;
    entry.valid  = 1'b1;
    entry.tenant = TENANT;
    entry.ppn    = PPN_W'(ppn_of(cluster, table_index, lpage));
    if (bad) begin
      case (kind)
        BAD_INVALID: entry.valid = 1'b0;
        BAD_TENANT:  entry.tenant = TENANT ^ 8'h01;
        default:     entry.ppn = PPN_W'(POOL_BEYOND);
      endcase
    end
    return entry;
  endfunction

endpackage
