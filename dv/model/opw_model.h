/* =============================================================================
 * opw_model.h : Opuwo-DBA transaction-level reference model
 * ============================================================================= */

#ifndef OPW_MODEL_H
#define OPW_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Constants
 * ============================================================================= */

enum {
  OPW_NUM_QUEUES  = 64,
  OPW_NUM_JOBS    = 16,
  OPW_BEAT_BYTES  = 64,
  OPW_PAGE_BYTES  = 4096,
  OPW_MAX_KEYS    = 4,
  OPW_MAX_COLUMNS = 8,
  OPW_MAX_KEY     = 68,
  OPW_CONT_MAGIC  = 0x4F50574E,
  OPW_CONT_BYTES  = 512,
  OPW_MAX_LEAVES  = 32
};

enum {
  OPW_PKT_INVALID     = 0,
  OPW_PKT_SORT        = 1,
  OPW_PKT_PARTITION   = 2,
  OPW_PKT_JOIN        = 3,
  OPW_PKT_RESUME      = 4,
  OPW_PKT_BARRIER_AND = 5,
  OPW_PKT_BARRIER_OR  = 6
};

enum {
  OPW_ST_OK                 = 0,
  OPW_ST_SUSPENDED          = 1,
  OPW_ST_INVALID_DESCRIPTOR = 2,
  OPW_ST_MEMORY_ERROR       = 3,
  OPW_ST_SCRATCH_OVERFLOW   = 4,
  OPW_ST_ECC_ERROR          = 5,
  OPW_ST_ABORTED            = 6,
  OPW_ST_MALFORMED_PACKET   = 7,
  OPW_ST_BARRIER_FAILED     = 8,
  OPW_ST_QUEUE_ERROR        = 9,
  OPW_ST_BAD_DOORBELL       = 10
};

enum {
  OPW_Q_DISABLED = 0,
  OPW_Q_ACTIVE   = 1,
  OPW_Q_ERROR    = 2
};

enum {
  OPW_KEY_UINT    = 0,
  OPW_KEY_SINT    = 1,
  OPW_KEY_FLOAT32 = 2,
  OPW_KEY_FLOAT64 = 3,
  OPW_KEY_STRING  = 4
};

enum {
  OPW_JOIN_INNER = 0,
  OPW_JOIN_LEFT  = 1,
  OPW_JOIN_RIGHT = 2,
  OPW_JOIN_SEMI  = 3,
  OPW_JOIN_ANTI  = 4
};

/* =============================================================================
 * Sparse memory image
 * ============================================================================= */

typedef struct opw_page {
  uint64_t         number;
  struct opw_page *next;
  uint8_t          data[OPW_PAGE_BYTES];
} opw_page_t;

typedef struct {
  opw_page_t **bucket;
  size_t       buckets;
  size_t       pages;
} opw_image_t;

void         opw_image_init(opw_image_t *image);
void         opw_image_free(opw_image_t *image);
opw_page_t  *opw_image_page(opw_image_t *image, uint64_t number, int create);
void         opw_image_read(opw_image_t *image, uint64_t pa, void *dst, uint64_t len);
void         opw_image_write(opw_image_t *image, uint64_t pa, const void *src, uint64_t len);
void         opw_image_copy(opw_image_t *dst, opw_image_t *src);

/* =============================================================================
 * Address translation and error ranges
 * ============================================================================= */

/* Translate a PASID-tagged address; returns 0 when the page is unmapped. */
int  opw_translate(uint32_t pasid, uint64_t va, uint64_t *pa);
void opw_map(uint32_t pasid, uint64_t va, uint64_t bytes, uint64_t pa);
void opw_unmap_all(void);
void opw_error_range(uint64_t pa, uint64_t bytes);
void opw_write_error_range(uint64_t pa, uint64_t bytes);
void opw_error_clear(void);
int  opw_pa_in_error(uint64_t pa, uint64_t bytes);
int  opw_pa_write_error(uint64_t pa, uint64_t bytes);

/* 1 when every byte of the range is mapped and outside the error ranges */
int  opw_range_ok(uint32_t pasid, uint64_t va, uint64_t bytes);

/* The same for writes, which also fail in the write-only error ranges */
int  opw_range_writable(uint32_t pasid, uint64_t va, uint64_t bytes);

/* =============================================================================
 * Key normalization and sort
 * ============================================================================= */

typedef struct {
  uint8_t  column;
  uint8_t  kind;
  uint8_t  width;
  uint8_t  descending;
  uint8_t  nulls_last;
  uint8_t  nullable;
} opw_key_t;

/* Encode one key column; returns the bytes written to out. */
int opw_encode_key(const opw_key_t *key, const uint8_t *value, int is_null, uint8_t *out);

/* Stable order of n keys of key_bytes each; order receives input positions. */
void opw_sort_order(const uint8_t *keys, uint64_t n, int key_bytes, uint64_t *order);

/* Fixed partition hash of the first eight key bytes */
uint64_t opw_key_hash(const uint8_t *key, int key_bytes);

/* =============================================================================
 * Queue and job model
 * ============================================================================= */

typedef struct opw_model opw_model_t;

extern opw_image_t opw_model_image;

void     opw_model_init(void);
void     opw_model_block_reset(void);
void     opw_model_queue_config(int queue, uint64_t base, int size_log2, uint32_t pasid,
                                uint64_t rdidx_addr, uint32_t rd_index);
void     opw_model_queue_enable(int queue, int enable);
void     opw_model_doorbell(int queue, uint32_t index);
void     opw_model_abort(int queue);
void     opw_model_step(void);

int      opw_model_queue_state(int queue);
int      opw_model_queue_error(int queue);
uint32_t opw_model_queue_index(int queue, int which);
uint32_t opw_model_queue_held(int queue);
int      opw_model_pending(void);

/* Job lookup by completion address (pasid-tagged virtual address) */
int      opw_model_find_job(uint64_t cmpl_pa);
int      opw_model_job_resolved(int job);

/* Queue error raced with a completion: take the outcome the job had before it */
int      opw_model_use_unaborted(int job);

/* Two jobs of a queue with errors of their own: whichever error is seen first
   stops the queue, and the other job may then end with QUEUE_ERROR. Converts
   the job when its queue has stopped or another of its jobs still holds an
   error of its own. */
int      opw_model_take_queue_error(int job);

/* A fault outside the memory image, such as an uncorrectable scratchpad
   error, ends a launched job with the given status. Returns 0 when no job of
   that queue and packet index is pending. */
int      opw_model_fail_job(int queue, uint32_t index, int status);

/* Expected completion and output of a pending job */
typedef struct {
  int      queue;
  uint32_t index;
  int      kind;
  int      origin_queue;
  int      status;
  int64_t  signal;
  uint64_t rows;
  uint64_t bytes;
  uint64_t required;
  uint64_t cont_addr;
  uint32_t pasid;
  uint64_t out_base;
  uint64_t out_limit;
  uint64_t scratch_base;
  uint64_t scratch_size;
  uint64_t cont_area;        /* continuation address of the packet */
  uint64_t record_bytes;     /* output record size, 0 when none */
  int      unordered;        /* output order is free (join) */
  int      check_data;       /* output and counts are defined */
  uint64_t emitted_before;   /* records skipped on a RESUME */
  int      sorted_scan;      /* complete sort of a scan: output is a permutation of 0..rows-1 */
  uint64_t table_rows;
  const uint8_t *out_data;
  uint64_t out_len;
  int      pass_kind;        /* continuation pass kind of a suspended SORT */
  int      leaf_count;       /* runs of a suspended last merge pass, else 0 */
  uint64_t leaf_pos[OPW_MAX_LEAVES];
} opw_expect_t;

int      opw_model_expect(int job, opw_expect_t *expect);

/* Apply the job's writes to the model image and retire it. */
void     opw_model_commit(int job);

/* Retire a job whose completion record write got an error response. The
   record is not written, and the queue stops with the job's own error code,
   or MEMORY_ERROR when the job had none. */
void     opw_model_commit_failed(int job);

/* The completion record of a pending job lies in an error range */
int      opw_model_record_fails(int job);

/* The header release of a launched packet got an error response; 0 when the
   model expected it to land */
int      opw_model_release_failed(int queue, uint32_t index);

/* Index of the packet whose header release failed, where RD_INDEX stops */
int      opw_model_release_stop(int queue, uint32_t *index);

/* Error log entries of retired jobs and barriers, in the order they are due */
#define OPW_LOG_ANY_ADDR (~0ull)  /* AxADDR of a failing burst, or a signal address */

typedef struct {
  int      queue;
  int      code;
  uint32_t index;
  uint64_t addr;
} opw_log_t;

int      opw_model_log_count(void);
int      opw_model_log_entry(int i, opw_log_t *entry);

/* Unordered records still owed after a suspension, for the RESUME */
void     opw_model_set_remainder(int job, const uint8_t *data, uint64_t len);

/* Drop ended packets at or after the design's read index; returns the count */
int      opw_model_unlaunch(int queue, uint32_t rd_index);

/* A disable that met no job in flight: packets launched by the model at or
   after rd_index stay in the ring. Returns the count. */
int      opw_model_disable(int queue, uint32_t rd_index);
int      opw_model_queue_inflight(int queue);

/* Launch and compare log, printed on a mismatch */
extern int opw_model_verbose;

#ifdef __cplusplus
}
#endif

#endif
