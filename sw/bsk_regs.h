// ============================================================================
// bsk_regs.h : Bisoke-ATTN registers, fields and memory records
// ============================================================================

#ifndef BSK_REGS_H
#define BSK_REGS_H

#include <stddef.h>
#include <stdint.h>

// C99 has no _Static_assert, so a failed check declares a negative array
#define BSK_STATIC_ASSERT(cond, name) typedef char bsk_static_assert_##name[(cond) ? 1 : -1]

// ============================================================================
// Global registers
// ============================================================================

#define BSK_REG_ID             0x000u
#define BSK_REG_BUILD          0x004u
#define BSK_REG_IRQ_CAUSE      0x010u
#define BSK_REG_IRQ_ENABLE     0x014u
#define BSK_REG_ERROR          0x018u
#define BSK_REG_SET_RDLIMIT    0x020u
#define BSK_REG_SET_BURSTCAP   0x024u
#define BSK_REG_SET_FLAGS      0x028u
#define BSK_REG_SET_POOL       0x02Cu
#define BSK_REG_SET_WEIGHTS    0x030u
#define BSK_REG_SET_COMMIT     0x034u
#define BSK_REG_ACT_RDLIMIT    0x040u
#define BSK_REG_ACT_BURSTCAP   0x044u
#define BSK_REG_ACT_FLAGS      0x048u
#define BSK_REG_ACT_POOL       0x04Cu
#define BSK_REG_ACT_WEIGHTS    0x050u
#define BSK_REG_INV_BASE_LO    0x060u
#define BSK_REG_INV_BASE_HI    0x064u
#define BSK_REG_INV_COUNT      0x068u
#define BSK_REG_INV_CMD        0x06Cu
#define BSK_REG_FENCE          0x070u
#define BSK_REG_FENCE_STATUS   0x074u
#define BSK_REG_FAULT_BASE_LO  0x080u
#define BSK_REG_FAULT_BASE_HI  0x084u
#define BSK_REG_FAULT_SIZE     0x088u
#define BSK_REG_FAULT_TAIL     0x08Cu
#define BSK_REG_FAULT_HEAD     0x090u
#define BSK_REG_FAULT_STATUS   0x094u
#define BSK_REG_FAULT_LAST0    0x0A0u
#define BSK_REG_APPEND_COUNT   0x0C0u
#define BSK_REG_PERF_CTRL      0x0FCu
#define BSK_REG_PERF_BASE      0x100u

#define BSK_REG_FAULT_LAST(w)  (BSK_REG_FAULT_LAST0 + 4u * (uint32_t)(w))
#define BSK_REG_PERF(n)        (BSK_REG_PERF_BASE + 4u * (uint32_t)(n))

// ============================================================================
// Queue registers
// ============================================================================

#define BSK_QUEUES             8u
#define BSK_QUEUE_BASE         0x400u
#define BSK_QUEUE_STRIDE       0x040u

#define BSK_QREG_SQ_BASE_LO    0x00u
#define BSK_QREG_SQ_BASE_HI    0x04u
#define BSK_QREG_SQ_SIZE       0x08u
#define BSK_QREG_SQ_TAIL       0x0Cu
#define BSK_QREG_SQ_HEAD       0x10u
#define BSK_QREG_CQ_BASE_LO    0x14u
#define BSK_QREG_CQ_BASE_HI    0x18u
#define BSK_QREG_CQ_SIZE       0x1Cu
#define BSK_QREG_CQ_HEAD       0x20u
#define BSK_QREG_CQ_TAIL       0x24u
#define BSK_QREG_QCTRL         0x28u
#define BSK_QREG_QSTATUS       0x2Cu

#define BSK_QREG(q, reg)       (BSK_QUEUE_BASE + BSK_QUEUE_STRIDE * (uint32_t)(q) + (reg))

#define BSK_RING_SIZE_MAX      65536u

// ============================================================================
// Register fields
// ============================================================================

// Identification
#define BSK_ID_VALUE                 0x42534B41u

#define BSK_BUILD_GROUP_SHIFT        0u
#define BSK_BUILD_GROUP_MASK         0x000000FFu
#define BSK_BUILD_CLUSTERS_SHIFT     8u
#define BSK_BUILD_CLUSTERS_MASK      0x00000F00u
#define BSK_BUILD_RD_PORTS_SHIFT     12u
#define BSK_BUILD_RD_PORTS_MASK      0x0000F000u
#define BSK_BUILD_VERSION_SHIFT      16u
#define BSK_BUILD_VERSION_MASK       0x00FF0000u
#define BSK_BUILD_VALUE_SMALL        0x00011108u
#define BSK_BUILD_VALUE_LARGE        0x00012410u

// Interrupt causes and enables
#define BSK_IRQ_COMPLETION(q)        (1u << (uint32_t)(q))
#define BSK_IRQ_COMPLETION_MASK      0x000000FFu
#define BSK_IRQ_FAULT                (1u << 8)
#define BSK_IRQ_QUIESCE_DONE         (1u << 9)
#define BSK_IRQ_ABORT_DONE           (1u << 10)
#define BSK_IRQ_FENCE_DONE           (1u << 11)
#define BSK_IRQ_INVALIDATE_DONE      (1u << 12)
#define BSK_IRQ_COMMIT_DONE          (1u << 13)
#define BSK_IRQ_RECORD_ERROR         (1u << 14)
#define BSK_IRQ_QUEUE_STOP           (1u << 15)
#define BSK_IRQ_FAULT_OVERFLOW       (1u << 16)
#define BSK_IRQ_QUEUE_IDLE           (1u << 17)
#define BSK_IRQ_ALL                  0x0003FFFFu

// Queues stopped by errors
#define BSK_ERROR_RECORD_WRITE(q)    (1u << (uint32_t)(q))
#define BSK_ERROR_DESC_READ(q)       (1u << (8u + (uint32_t)(q)))

// Shadow and active settings
#define BSK_RDLIMIT_MASK             0x0000007Fu
#define BSK_RDLIMIT_MAX              64u
#define BSK_RDLIMIT_RESET            64u
#define BSK_BURSTCAP_MASK            0x0000001Fu
#define BSK_BURSTCAP_MAX             16u
#define BSK_BURSTCAP_RESET           16u
#define BSK_FLAGS_LOOKAHEAD          (1u << 0)
#define BSK_FLAGS_TENANT_CHECK       (1u << 1)
#define BSK_FLAGS_RESET              0x00000003u
#define BSK_POOL_MASK                0x00FFFFFFu
#define BSK_POOL_RESET               0x00800000u
#define BSK_WEIGHT_SHIFT(q)          (4u * (uint32_t)(q))
#define BSK_WEIGHT_MASK(q)           (0xFu << BSK_WEIGHT_SHIFT(q))
#define BSK_WEIGHTS_RESET            0x11111111u
#define BSK_COMMIT_REQUEST           (1u << 0)
#define BSK_COMMIT_PENDING           (1u << 0)

// Invalidate command and status
#define BSK_INV_START_RANGE          (1u << 0)
#define BSK_INV_START_ALL            (1u << 1)
#define BSK_INV_BUSY                 (1u << 0)
#define BSK_INV_PENDING              (1u << 1)

// Cluster fence, large build
#define BSK_FENCE_CLUSTER(c)         (1u << (uint32_t)(c))
#define BSK_FENCE_MASK               0x0000000Fu

// Fault ring
#define BSK_FAULT_STATUS_OVERFLOW    (1u << 0)

// Performance counters
#define BSK_PERF_CTRL_CLEAR          (1u << 0)

#define BSK_PERF_KEY_CYCLES_P0       0u
#define BSK_PERF_KEY_BEATS_P0        1u
#define BSK_PERF_KEY_CYCLES_P1       2u
#define BSK_PERF_KEY_BEATS_P1        3u
#define BSK_PERF_KEY_DATA_BEATS      4u
#define BSK_PERF_VALUE_BEATS         5u
#define BSK_PERF_JOBS                6u
#define BSK_PERF_UNDERFLOW           7u
#define BSK_PERF_DRAIN_CYCLES        8u
#define BSK_PERF_VALUE_STALLS        9u
#define BSK_PERF_DISCARD_BEATS       10u
#define BSK_PERF_XLATE_LOOKUPS       11u
#define BSK_PERF_XLATE_MISSES        12u
#define BSK_PERF_KEY_IDLE_AR_P0      13u
#define BSK_PERF_KEY_IDLE_IDS_P0     14u
#define BSK_PERF_KEY_IDLE_ROB_P0     15u
#define BSK_PERF_KEY_IDLE_XLATE_P0   16u
#define BSK_PERF_KEY_IDLE_NORUN_P0   17u
#define BSK_PERF_KEY_IDLE_OTHER_P0   18u
#define BSK_PERF_KEY_IDLE_AR_P1      19u
#define BSK_PERF_KEY_IDLE_IDS_P1     20u
#define BSK_PERF_KEY_IDLE_ROB_P1     21u
#define BSK_PERF_KEY_IDLE_XLATE_P1   22u
#define BSK_PERF_KEY_IDLE_NORUN_P1   23u
#define BSK_PERF_KEY_IDLE_OTHER_P1   24u
#define BSK_PERF_COUNTERS            25u

// Queue control and status
#define BSK_QCTRL_ENABLE             (1u << 0)
#define BSK_QCTRL_QUIESCE            (1u << 1)
#define BSK_QCTRL_ABORT              (1u << 2)

#define BSK_QSTATUS_ENABLED          (1u << 0)
#define BSK_QSTATUS_BUSY             (1u << 1)
#define BSK_QSTATUS_QUIESCE_DONE     (1u << 2)
#define BSK_QSTATUS_ABORT_DONE       (1u << 3)
#define BSK_QSTATUS_STOPPED          (1u << 4)
#define BSK_QSTATUS_FENCE_WAIT       (1u << 5)

// Ring base alignment
#define BSK_SQ_BASE_ALIGN            128u
#define BSK_CQ_BASE_ALIGN            32u
#define BSK_FAULT_BASE_ALIGN         32u

// ============================================================================
// Codes
// ============================================================================

// Completion status
#define BSK_STATUS_OK                0u
#define BSK_STATUS_DESC_ERROR        1u
#define BSK_STATUS_READ_ERROR        2u
#define BSK_STATUS_FAULT             3u
#define BSK_STATUS_WRITE_ERROR       4u
#define BSK_STATUS_ABORTED           5u

// Fault causes
#define BSK_CAUSE_DESC_READ          1u
#define BSK_CAUSE_QUERY_READ         2u
#define BSK_CAUSE_KEY_READ           3u
#define BSK_CAUSE_VALUE_READ         4u
#define BSK_CAUSE_ENTRY_INVALID      5u
#define BSK_CAUSE_PAGE_BOUND         6u
#define BSK_CAUSE_POOL_BOUND         7u
#define BSK_CAUSE_TENANT             8u
#define BSK_CAUSE_FILL_READ          9u
#define BSK_CAUSE_APPEND_FORMAT      10u
#define BSK_CAUSE_APPEND_XLATE       11u
#define BSK_CAUSE_APPEND_WRITE       12u
#define BSK_CAUSE_RECORD_WRITE       13u

// Fault sources
#define BSK_SOURCE_CMD               0u
#define BSK_SOURCE_FETCH             1u
#define BSK_SOURCE_XLATE             2u
#define BSK_SOURCE_APPEND            3u
#define BSK_SOURCE_WRITEBACK         4u

// Record fields with no queue or cluster
#define BSK_NO_CLUSTER               0xFFu
#define BSK_NO_QUEUE                 0xFu

// ============================================================================
// Memory formats
// ============================================================================

#define BSK_PAGE_TOKENS              64u
#define BSK_TILE_TOKENS              256u
#define BSK_SECTOR_BYTES             64u
#define BSK_PLANES                   12u
#define BSK_MAX_CONTEXT              131072u
#define BSK_GROUP_MAX                16u
#define BSK_OFFSET_NO_PRUNING        0xFFFFFFFFu

#define BSK_KV_BASE_ALIGN            4096u
#define BSK_ROW_BASE_ALIGN           64u

// Block-table entry
#define BSK_BT_PPN_MASK              0x007FFFFFu
#define BSK_BT_TENANT_SHIFT          23u
#define BSK_BT_TENANT_MASK           0x7F800000u
#define BSK_BT_VALID                 (1u << 31)

#define BSK_BT_ENTRY(ppn, tenant)                                   \
  (BSK_BT_VALID | (((uint32_t)(tenant) & 0xFFu) << BSK_BT_TENANT_SHIFT) | \
   ((uint32_t)(ppn) & BSK_BT_PPN_MASK))

// Page layout
static inline uint64_t bsk_page_bytes(uint32_t head_dim)
{
  return 192u * (uint64_t)head_dim;
}

static inline uint32_t bsk_tokens_per_sector(uint32_t head_dim)
{
  return 512u / head_dim;
}

static inline uint64_t bsk_key_sector_addr(uint64_t kv_base, uint32_t ppn, uint32_t head_dim,
                                           uint32_t plane, uint32_t sector)
{
  return kv_base + (uint64_t)ppn * bsk_page_bytes(head_dim) +
         (uint64_t)plane * 8u * head_dim + (uint64_t)sector * BSK_SECTOR_BYTES;
}

static inline uint64_t bsk_value_sector_addr(uint64_t kv_base, uint32_t ppn, uint32_t head_dim,
                                             uint32_t plane, uint32_t sector)
{
  return kv_base + (uint64_t)ppn * bsk_page_bytes(head_dim) + 96u * (uint64_t)head_dim +
         (uint64_t)sector * 768u + (uint64_t)plane * BSK_SECTOR_BYTES;
}

// ============================================================================
// Records
// ============================================================================

// The structures match memory on a little-endian host only.

// Descriptor, 128 bytes
#define BSK_DESC_APPEND_FENCE_EN     (1u << 0)

typedef struct {
  uint32_t tag;
  uint8_t  head_dim;
  uint8_t  group_size;
  uint16_t flags;
  uint32_t context_length;
  uint8_t  tenant;
  uint8_t  reserved0[3];
  uint32_t offset;
  uint16_t ls_mant;
  uint8_t  ls_shift;
  uint8_t  reserved1;
  uint64_t q_base;
  uint64_t out_base;
  uint64_t bt_base;
  uint64_t kv_base;
  uint32_t bt_length;
  uint32_t append_fence;
  uint32_t position[BSK_GROUP_MAX];
} bsk_desc_t;

BSK_STATIC_ASSERT(sizeof(bsk_desc_t) == 128, desc_size);
BSK_STATIC_ASSERT(offsetof(bsk_desc_t, flags) == 0x06, desc_flags);
BSK_STATIC_ASSERT(offsetof(bsk_desc_t, tenant) == 0x0C, desc_tenant);
BSK_STATIC_ASSERT(offsetof(bsk_desc_t, ls_mant) == 0x14, desc_ls_mant);
BSK_STATIC_ASSERT(offsetof(bsk_desc_t, ls_shift) == 0x16, desc_ls_shift);
BSK_STATIC_ASSERT(offsetof(bsk_desc_t, q_base) == 0x18, desc_q_base);
BSK_STATIC_ASSERT(offsetof(bsk_desc_t, kv_base) == 0x30, desc_kv_base);
BSK_STATIC_ASSERT(offsetof(bsk_desc_t, append_fence) == 0x3C, desc_append_fence);
BSK_STATIC_ASSERT(offsetof(bsk_desc_t, position) == 0x40, desc_position);

// Completion record, 32 bytes
typedef struct {
  uint32_t tag;
  uint8_t  status;
  uint8_t  queue;
  uint8_t  cluster;
  uint8_t  reserved0;
  uint32_t sq_index;
  uint32_t survivors;
  uint32_t key_beats;
  uint32_t value_beats;
  uint32_t weight_underflow;
  uint32_t reserved1;
} bsk_cpl_rec_t;

BSK_STATIC_ASSERT(sizeof(bsk_cpl_rec_t) == 32, cpl_rec_size);
BSK_STATIC_ASSERT(offsetof(bsk_cpl_rec_t, sq_index) == 0x08, cpl_rec_sq_index);
BSK_STATIC_ASSERT(offsetof(bsk_cpl_rec_t, weight_underflow) == 0x18, cpl_rec_underflow);

// Fault record, 32 bytes; queue and source share byte 0x05
#define BSK_FAULT_QUEUE_MASK         0x0Fu
#define BSK_FAULT_SOURCE_SHIFT       4u
#define BSK_FAULT_SOURCE_MASK        0xF0u

typedef struct {
  uint32_t tag;
  uint8_t  cause;
  uint8_t  queue_source;
  uint8_t  cluster;
  uint8_t  reserved0;
  uint64_t address;
  uint32_t lpage;
  uint32_t entry;
  uint64_t reserved1;
} bsk_fault_rec_t;

BSK_STATIC_ASSERT(sizeof(bsk_fault_rec_t) == 32, fault_rec_size);
BSK_STATIC_ASSERT(offsetof(bsk_fault_rec_t, address) == 0x08, fault_rec_address);
BSK_STATIC_ASSERT(offsetof(bsk_fault_rec_t, lpage) == 0x10, fault_rec_lpage);
BSK_STATIC_ASSERT(offsetof(bsk_fault_rec_t, entry) == 0x14, fault_rec_entry);

// Append stream header beat, 64 bytes
typedef struct {
  uint64_t bt_base;
  uint64_t kv_base;
  uint32_t token;
  uint32_t bt_length;
  uint32_t tag;
  uint8_t  head_dim;
  uint8_t  tenant;
  uint8_t  reserved[34];
} bsk_append_hdr_t;

BSK_STATIC_ASSERT(sizeof(bsk_append_hdr_t) == 64, append_hdr_size);
BSK_STATIC_ASSERT(offsetof(bsk_append_hdr_t, token) == 0x10, append_hdr_token);
BSK_STATIC_ASSERT(offsetof(bsk_append_hdr_t, tag) == 0x18, append_hdr_tag);
BSK_STATIC_ASSERT(offsetof(bsk_append_hdr_t, head_dim) == 0x1C, append_hdr_head_dim);
BSK_STATIC_ASSERT(offsetof(bsk_append_hdr_t, tenant) == 0x1D, append_hdr_tenant);

#endif  // BSK_REGS_H
