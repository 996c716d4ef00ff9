/* =============================================================================
 * opw_regs.h : Opuwo-DBA registers and memory formats
 * ============================================================================= */

#ifndef OPW_REGS_H
#define OPW_REGS_H

#include <stddef.h>
#include <stdint.h>

/* =============================================================================
 * Global registers
 * ============================================================================= */

#define OPW_REG_ID                  0x0000u
#define OPW_REG_CTRL                0x0004u
#define OPW_REG_STATUS              0x0008u
#define OPW_REG_CONFIG              0x000Cu
#define OPW_REG_IRQ_STATUS          0x0010u
#define OPW_REG_IRQ_ENABLE          0x0014u
#define OPW_REG_FETCH_BACKOFF       0x0018u
#define OPW_REG_SIGNAL_POLL         0x001Cu
#define OPW_REG_ERRLOG_COUNT        0x0020u
#define OPW_REG_ERRLOG_INFO         0x0024u
#define OPW_REG_ERRLOG_INDEX        0x0028u
#define OPW_REG_ERRLOG_ADDR_LO      0x002Cu
#define OPW_REG_ERRLOG_ADDR_HI      0x0030u
#define OPW_REG_ERRLOG_POP          0x0034u
#define OPW_REG_ECC_CORRECTED       0x0040u
#define OPW_REG_ECC_UNCORRECTABLE   0x0044u
#define OPW_REG_PERF_DOORBELLS      0x0080u
#define OPW_REG_PERF_LAUNCHED       0x0084u
#define OPW_REG_PERF_RETIRED        0x0088u
#define OPW_REG_PERF_RD_BEATS       0x008Cu
#define OPW_REG_PERF_WR_BEATS       0x0090u
#define OPW_REG_PERF_CYCLES_LO      0x0094u
#define OPW_REG_PERF_CYCLES_HI      0x0098u

/* Reset values */
#define OPW_ID_VALUE                0x4F505701u
#define OPW_FETCH_BACKOFF_RESET     64u
#define OPW_SIGNAL_POLL_RESET       256u

/* CTRL and STATUS */
#define OPW_CTRL_ENABLE             (1u << 0)
#define OPW_STATUS_BUSY             (1u << 0)

/* CONFIG fields */
#define OPW_CONFIG_QUEUES(v)        ((v) & 0xFFu)
#define OPW_CONFIG_JOBS(v)          (((v) >> 8) & 0xFFu)
#define OPW_CONFIG_SPM_KIB(v)       ((((v) >> 16) & 0xFFFFu) * 16u)

/* Interrupt causes */
#define OPW_IRQ_ERRLOG              (1u << 0)
#define OPW_IRQ_ERRLOG_OVERFLOW     (1u << 1)
#define OPW_IRQ_ECC_CORRECTED       (1u << 2)
#define OPW_IRQ_ECC_UNCORRECTABLE   (1u << 3)

/* Error log head */
#define OPW_ERRLOG_COUNT_ENTRIES(v) ((v) & 0xFFu)
#define OPW_ERRLOG_COUNT_OVERFLOW   (1u << 31)
#define OPW_ERRLOG_INFO_QUEUE(v)    ((v) & 0x3Fu)
#define OPW_ERRLOG_INFO_CODE(v)     (((v) >> 16) & 0xFFFFu)

/* =============================================================================
 * Queue contexts and doorbells
 * ============================================================================= */

#define OPW_NUM_QUEUES              64u
#define OPW_NUM_JOBS                16u
#define OPW_ERRLOG_DEPTH            16u

#define OPW_QUEUE_BLOCK             0x1000u
#define OPW_QUEUE_STRIDE            0x0040u
#define OPW_DOORBELL_BLOCK          0x8000u
#define OPW_DOORBELL_STRIDE         0x0100u

#define OPW_QREG(q, word)           (OPW_QUEUE_BLOCK + OPW_QUEUE_STRIDE * (uint32_t)(q) + (word))
#define OPW_DOORBELL(q)             (OPW_DOORBELL_BLOCK + OPW_DOORBELL_STRIDE * (uint32_t)(q))

/* Byte offsets inside one queue context */
#define OPW_Q_BASE_LO               0x00u
#define OPW_Q_BASE_HI               0x04u
#define OPW_Q_SIZE_LOG2             0x08u
#define OPW_Q_PASID                 0x0Cu
#define OPW_Q_RDIDX_ADDR_LO         0x10u
#define OPW_Q_RDIDX_ADDR_HI         0x14u
#define OPW_Q_CTRL                  0x18u
#define OPW_Q_STATUS                0x1Cu
#define OPW_Q_WR_INDEX              0x20u
#define OPW_Q_RD_INDEX              0x24u
#define OPW_Q_FETCH_INDEX           0x28u
#define OPW_Q_HELD                  0x2Cu

#define OPW_Q_SIZE_LOG2_MIN         1u
#define OPW_Q_SIZE_LOG2_MAX         16u
#define OPW_Q_PASID_MASK            0x000FFFFFu

#define OPW_QCTRL_ENABLE            (1u << 0)
#define OPW_QCTRL_ABORT             (1u << 1)

#define OPW_QSTATUS_STATE(v)        ((v) & 0x3u)
#define OPW_QSTATUS_JOBS(v)         (((v) >> 8) & 0xFFu)
#define OPW_QSTATUS_CODE(v)         (((v) >> 16) & 0xFFFFu)

enum opw_queue_state {
    OPW_QUEUE_DISABLED = 0,
    OPW_QUEUE_ACTIVE   = 1,
    OPW_QUEUE_ERROR    = 2
};

/* =============================================================================
 * Codes
 * ============================================================================= */

enum opw_status {
    OPW_STATUS_OK                 = 0,
    OPW_STATUS_SUSPENDED          = 1,
    OPW_STATUS_INVALID_DESCRIPTOR = 2,
    OPW_STATUS_MEMORY_ERROR       = 3,
    OPW_STATUS_SCRATCH_OVERFLOW   = 4,
    OPW_STATUS_ECC_ERROR          = 5,
    OPW_STATUS_ABORTED            = 6,
    OPW_STATUS_MALFORMED_PACKET   = 7,
    OPW_STATUS_BARRIER_FAILED     = 8,
    OPW_STATUS_QUEUE_ERROR        = 9,
    OPW_STATUS_BAD_DOORBELL       = 10
};

/* Completion signal values; an error is minus the status code */
#define OPW_SIGNAL_PENDING          1
#define OPW_SIGNAL_OK               0
#define OPW_SIGNAL_SUSPENDED        2

enum opw_packet_type {
    OPW_PKT_INVALID     = 0,
    OPW_PKT_SORT        = 1,
    OPW_PKT_PARTITION   = 2,
    OPW_PKT_JOIN        = 3,
    OPW_PKT_RESUME      = 4,
    OPW_PKT_BARRIER_AND = 5,
    OPW_PKT_BARRIER_OR  = 6
};

enum opw_join_type {
    OPW_JOIN_INNER = 0,
    OPW_JOIN_LEFT  = 1,
    OPW_JOIN_RIGHT = 2,
    OPW_JOIN_SEMI  = 3,
    OPW_JOIN_ANTI  = 4
};

enum opw_key_kind {
    OPW_KEY_UINT    = 0,
    OPW_KEY_SINT    = 1,
    OPW_KEY_FLOAT32 = 2,
    OPW_KEY_FLOAT64 = 3,
    OPW_KEY_STRING  = 4
};

enum opw_partition_mode {
    OPW_PARTITION_RADIX = 0,
    OPW_PARTITION_HASH  = 1
};

enum opw_filter_op {
    OPW_FILTER_EQ    = 0,
    OPW_FILTER_LT    = 1,
    OPW_FILTER_LE    = 2,
    OPW_FILTER_GT    = 3,
    OPW_FILTER_GE    = 4,
    OPW_FILTER_RANGE = 5,
    OPW_FILTER_IN    = 6
};

/* =============================================================================
 * Packets
 * ============================================================================= */

/* Header fields */
#define OPW_HDR_TYPE_MASK           0x00FFu
#define OPW_HDR_BARRIER             (1u << 8)
#define OPW_HDR_ACQUIRE_SHIFT       9
#define OPW_HDR_RELEASE_SHIFT       11
#define OPW_HDR_SCOPE_MASK          0x3u

#define OPW_HDR(type, barrier, acquire, release)                         \
    ((uint16_t)(((uint32_t)(type) & OPW_HDR_TYPE_MASK) |                 \
                ((barrier) ? OPW_HDR_BARRIER : 0u) |                     \
                (((uint32_t)(acquire) & OPW_HDR_SCOPE_MASK) << OPW_HDR_ACQUIRE_SHIFT) | \
                (((uint32_t)(release) & OPW_HDR_SCOPE_MASK) << OPW_HDR_RELEASE_SHIFT)))

#define OPW_PACKET_BYTES            64u
#define OPW_BARRIER_SIGNALS         5u

struct opw_cmd_packet {
    uint16_t header;
    uint8_t  reserved_2[6];
    uint64_t descriptor_addr;
    uint64_t output_base;
    uint64_t output_size;
    uint64_t continuation_addr;
    uint64_t completion_addr;
    uint8_t  reserved_48[16];
} __attribute__((packed));

struct opw_barrier_packet {
    uint16_t header;
    uint8_t  reserved_2[6];
    uint64_t signal_addr[OPW_BARRIER_SIGNALS];
    uint64_t completion_addr;
    uint8_t  reserved_56[8];
} __attribute__((packed));

struct opw_completion {
    int64_t  signal;
    uint16_t status;
    uint16_t queue_id;
    uint32_t packet_index;
    uint64_t rows_written;
    uint64_t bytes_written;
    uint64_t required_bytes;
    uint64_t continuation_addr;
    uint8_t  reserved_48[16];
} __attribute__((packed));

/* Only magic, origin_queue and emitted are defined for software */
#define OPW_CONTINUATION_MAGIC      0x4F50574Eu
#define OPW_CONTINUATION_BYTES      512u

struct opw_continuation {
    uint32_t magic;
    uint32_t origin_queue;
    uint32_t pass_kind;
    uint32_t merge_level;
    uint64_t emitted;
    uint64_t cursor;
    uint8_t  private_32[480];
} __attribute__((packed));

/* =============================================================================
 * Job descriptor
 * ============================================================================= */

#define OPW_MAX_KEYS                4u
#define OPW_MAX_COLUMNS             8u
#define OPW_MAX_KEY_BYTES           68u
#define OPW_MAX_PARTITION_BITS      10u
#define OPW_DESCRIPTOR_BYTES        512u

#define OPW_KEY_DESCENDING          (1u << 0)
#define OPW_KEY_NULLS_LAST          (1u << 1)
#define OPW_COL_HAS_NULLS           (1u << 0)

struct opw_key_def {
    uint8_t column;
    uint8_t kind;
    uint8_t width;
    uint8_t flags;
    uint8_t probe_column;
    uint8_t reserved_5[3];
} __attribute__((packed));

struct opw_desc_job {
    uint8_t            op;
    uint8_t            join_type;
    uint8_t            partition_bits;
    uint8_t            partition_mode;
    uint8_t            num_keys;
    uint8_t            num_predicates;
    uint8_t            filter_tree;
    uint8_t            reserved_7;
    uint64_t           scratch_base;
    uint64_t           scratch_size;
    uint64_t           filter_addr;
    struct opw_key_def key[OPW_MAX_KEYS];
} __attribute__((packed));

struct opw_col_shape {
    uint16_t stride;
    uint8_t  width;
    uint8_t  flags;
} __attribute__((packed));

struct opw_desc_table {
    uint64_t             row_count;
    uint64_t             rowid_list;
    uint8_t              num_columns;
    uint8_t              reserved_17[15];
    struct opw_col_shape shape[OPW_MAX_COLUMNS];
} __attribute__((packed));

struct opw_col_addr {
    uint64_t base;
    uint64_t null_bitmap;
} __attribute__((packed));

struct opw_descriptor {
    struct opw_desc_job   job;
    struct opw_desc_table table0;
    struct opw_col_addr   table0_col[OPW_MAX_COLUMNS];
    struct opw_desc_table table1;
    struct opw_col_addr   table1_col[OPW_MAX_COLUMNS];
    uint8_t               reserved_448[64];
} __attribute__((packed));

/* =============================================================================
 * Filter program
 * ============================================================================= */

#define OPW_MAX_PREDICATES          8u
#define OPW_MAX_IN_CONSTANTS        16u
#define OPW_FILTER_NEGATE           (1u << 0)
#define OPW_FILTER_TABLE1           (1u << 1)

/* filter_tree bit k selects OR for node k, AND when clear */
#define OPW_TREE_OR(node)           (1u << (node))

struct opw_predicate {
    uint8_t  column;
    uint8_t  kind;
    uint8_t  op;
    uint8_t  flags;
    uint8_t  count;
    uint8_t  reserved_5;
    uint16_t const_offset;
} __attribute__((packed));

struct opw_filter_head {
    struct opw_predicate predicate[OPW_MAX_PREDICATES];
} __attribute__((packed));

/* =============================================================================
 * Records
 * ============================================================================= */

#define OPW_ROUNDUP(x, n)           ((((x) + (n) - 1u) / (n)) * (n))
#define OPW_SLOT_BYTES(key_bytes)   OPW_ROUNDUP(OPW_ROUNDUP((key_bytes), 8u) + 8u, 16u)
#define OPW_SORT_RECORD_BYTES(kb)   ((kb) + 8u)
#define OPW_JOIN_PAIR_BYTES         16u
#define OPW_JOIN_SINGLE_BYTES       8u
#define OPW_ROWID_NONE              UINT64_C(0xFFFFFFFFFFFFFFFF)

/* Partition output header: histogram, offset table, then data at this offset */
#define OPW_PARTITION_DATA_OFFSET(bits) OPW_ROUNDUP(16u << (bits), 64u)

/* =============================================================================
 * Layout checks
 * ============================================================================= */

_Static_assert(sizeof(struct opw_cmd_packet) == 64, "command packet size");
_Static_assert(sizeof(struct opw_barrier_packet) == 64, "barrier packet size");
_Static_assert(sizeof(struct opw_completion) == 64, "completion record size");
_Static_assert(sizeof(struct opw_continuation) == 512, "continuation size");
_Static_assert(sizeof(struct opw_key_def) == 8, "key definition size");
_Static_assert(sizeof(struct opw_desc_job) == 64, "job beat size");
_Static_assert(sizeof(struct opw_col_shape) == 4, "column shape size");
_Static_assert(sizeof(struct opw_desc_table) == 64, "table header size");
_Static_assert(sizeof(struct opw_descriptor) == 512, "descriptor size");
_Static_assert(sizeof(struct opw_predicate) == 8, "predicate size");
_Static_assert(sizeof(struct opw_filter_head) == 64, "filter head size");

_Static_assert(offsetof(struct opw_cmd_packet, descriptor_addr) == 8, "descriptor_addr");
_Static_assert(offsetof(struct opw_cmd_packet, output_base) == 16, "output_base");
_Static_assert(offsetof(struct opw_cmd_packet, output_size) == 24, "output_size");
_Static_assert(offsetof(struct opw_cmd_packet, continuation_addr) == 32, "continuation_addr");
_Static_assert(offsetof(struct opw_cmd_packet, completion_addr) == 40, "completion_addr");
_Static_assert(offsetof(struct opw_barrier_packet, signal_addr) == 8, "signal_addr");
_Static_assert(offsetof(struct opw_barrier_packet, completion_addr) == 48, "barrier completion");
_Static_assert(offsetof(struct opw_completion, status) == 8, "status");
_Static_assert(offsetof(struct opw_completion, queue_id) == 10, "queue_id");
_Static_assert(offsetof(struct opw_completion, packet_index) == 12, "packet_index");
_Static_assert(offsetof(struct opw_completion, rows_written) == 16, "rows_written");
_Static_assert(offsetof(struct opw_completion, bytes_written) == 24, "bytes_written");
_Static_assert(offsetof(struct opw_completion, required_bytes) == 32, "required_bytes");
_Static_assert(offsetof(struct opw_completion, continuation_addr) == 40, "record continuation");
_Static_assert(offsetof(struct opw_continuation, emitted) == 16, "emitted");
_Static_assert(offsetof(struct opw_desc_job, scratch_base) == 8, "scratch_base");
_Static_assert(offsetof(struct opw_desc_job, filter_addr) == 24, "filter_addr");
_Static_assert(offsetof(struct opw_desc_job, key) == 32, "key");
_Static_assert(offsetof(struct opw_desc_table, num_columns) == 16, "num_columns");
_Static_assert(offsetof(struct opw_desc_table, shape) == 32, "shape");
_Static_assert(offsetof(struct opw_descriptor, table0) == 64, "table 0 header");
_Static_assert(offsetof(struct opw_descriptor, table0_col) == 128, "table 0 columns");
_Static_assert(offsetof(struct opw_descriptor, table1) == 256, "table 1 header");
_Static_assert(offsetof(struct opw_descriptor, table1_col) == 320, "table 1 columns");
_Static_assert(offsetof(struct opw_predicate, const_offset) == 6, "const_offset");

#endif /* OPW_REGS_H */
