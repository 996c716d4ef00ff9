/* =============================================================================
 * opw_tb.c : Memory, translation and scoreboard models for the testbench
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "opw_model.h"
#include "opw_tb.h"

/* =============================================================================
 * State
 * ============================================================================= */

typedef struct {
  int      id;
  uint32_t pasid;
  uint64_t addr;
  uint64_t pa;
  int      len;
  int      beat;
  uint64_t ready;
  int      error;
  uint64_t strb;
} burst_t;

typedef struct {
  burst_t *item;
  size_t   count;
  size_t   capacity;
} burst_list_t;

typedef struct {
  uint32_t data[16];
  uint64_t strb;
  int      last;
} wbeat_t;

typedef struct {
  uint64_t pa;
  uint64_t bytes;
} range_t;

typedef struct {
  range_t *item;
  size_t   count;
  size_t   capacity;
} range_list_t;

/* Read data or B response latency of bursts that start in a range, -1 for the default */
typedef struct {
  uint64_t pa;
  uint64_t bytes;
  int      latency[2];
} latency_range_t;

typedef struct {
  uint64_t  ring_pa;
  uint64_t  ring_bytes;
  uint64_t  rdidx_pa;
  uint32_t *owner;
  uint32_t  slots;
  uint8_t  *valid_reads;
  uint8_t  *completions;
  uint32_t  tracked;
} ring_t;

static opw_image_t   dut_image;
static uint64_t      rng_state = 1;
static int           read_latency = 300;
static int           write_latency = 300;
static int           stall_percent = 5;
static int           interleave;
static burst_list_t  reads;
static burst_list_t  writes;
static burst_list_t  responses;
static int           read_current = -1;
static int           b_current = -1;
static wbeat_t      *wfifo;
static size_t        wfifo_head;
static size_t        wfifo_count;
static size_t        wfifo_capacity;
static uint64_t      alloc_pa = 0x100000000ull;
static uint64_t      alloc_va[1u << 20];
static range_list_t  closed;
static range_list_t  excluded;
static ring_t        rings[OPW_NUM_QUEUES];
static int           sb_errors;
static int           sb_completions;
static uint64_t      beats_read;
static uint64_t      ar_count[64];
static uint64_t      ar_first[64];
static uint64_t      ar_low[64];
static uint64_t      ar_high[64];
static int           reads_in_flight[64];
static int           reads_peak[64];
static int           strict_reads;
static uint64_t      error_addr[256];
static int           error_bursts;
static uint64_t      beats_written;
static int           tb_ready_flag;
static int           trace;
static range_t       watch[8];
static latency_range_t latency_ranges[64];
static int           latency_range_count;
static int64_t       watch_first[8][2];
static int64_t       watch_last[8][2];
static int64_t       watch_beats[8][2];
static uint64_t     *completion_pa;
static size_t        completion_count;
static size_t        completion_capacity;

#define SB_ERROR(...)                  \
  do {                                 \
    sb_errors++;                       \
    if (sb_errors <= 40) {             \
      printf("SCOREBOARD ERROR: ");    \
      printf(__VA_ARGS__);             \
      printf("\n");                    \
    }                                  \
  } while (0)

/* Functional coverage hooks, defined at the end */
enum {
  COVER_COMMAND    = 1,
  COVER_LAUNCH     = 2,
  COVER_COMPLETION = 3,
  COVER_ERROR      = 4,
  COVER_ABORT      = 5
};

enum {
  CLIENT_FETCH,
  CLIENT_SIGNAL,
  CLIENT_DESCRIPTOR,
  CLIENT_SCAN,
  CLIENT_REFILL,
  CLIENT_CHAIN,
  CLIENT_WRITE,
  CLIENT_RECORD
};

enum {
  PHASE_SETUP,
  PHASE_SCAN,
  PHASE_SCRATCH_WRITE,
  PHASE_SCRATCH_READ,
  PHASE_OUTPUT,
  PHASE_BARRIER
};

enum {
  PLACE_ON_CHIP,
  PLACE_CHAIN_ON_CHIP,
  PLACE_CHAIN_MEMORY,
  PLACE_PARTITIONED
};

static void cover_reset(void);
static void cover_fetch(int q, uint32_t index, uint32_t pasid, const uint8_t *slot);
static void cover_release(int q, uint32_t index);
static void cover_traffic(int write, int id, uint32_t pasid, uint64_t va);
static void cover_error(int client);
static void cover_read_error(int id, uint32_t pasid, uint64_t va);
static void cover_completion(const opw_expect_t *e, int status, uint64_t record_pa);
static void cover_abort(int q);
static void cover_forget_queue(int q);

/* =============================================================================
 * Helpers
 * ============================================================================= */

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static void list_push(burst_list_t *list, const burst_t *burst) {
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 64;
    list->item = (burst_t *)realloc(list->item, list->capacity * sizeof(burst_t));
  }
  list->item[list->count++] = *burst;
}

static void list_remove(burst_list_t *list, size_t index) {
  memmove(&list->item[index], &list->item[index + 1], (list->count - index - 1) * sizeof(burst_t));
  list->count--;
}

static void range_push(range_list_t *list, uint64_t pa, uint64_t bytes) {
  if (!bytes) return;
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 64;
    list->item = (range_t *)realloc(list->item, list->capacity * sizeof(range_t));
  }
  list->item[list->count].pa = pa;
  list->item[list->count].bytes = bytes;
  list->count++;
}

static int overlaps(uint64_t a, uint64_t a_bytes, uint64_t b, uint64_t b_bytes) {
  return a < b + b_bytes && b < a + a_bytes;
}

static uint64_t get_le(const uint8_t *p, int bytes) {
  uint64_t value = 0;
  int i;
  for (i = bytes - 1; i >= 0; i--) value = (value << 8) | p[i];
  return value;
}

static uint64_t va_to_pa(uint32_t pasid, uint64_t va) {
  uint64_t pa = 0;
  if (!opw_translate(pasid, va, &pa)) return ~0ull;
  return pa;
}

static void beat_bytes(const uint32_t *words, uint8_t *bytes) {
  int i;
  for (i = 0; i < 64; i++) bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
}

static void beat_words(const uint8_t *bytes, uint32_t *words) {
  int i;
  for (i = 0; i < 16; i++)
    words[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 |
               (uint32_t)bytes[4 * i + 2] << 16 | (uint32_t)bytes[4 * i + 3] << 24;
}

/* =============================================================================
 * Setup and host access
 * ============================================================================= */

void tb_init(int seed, int rd_latency, int wr_latency, int stall, int interleave_reads) {
  size_t i;
  if (tb_ready_flag) opw_image_free(&dut_image);
  opw_image_init(&dut_image);
  opw_model_init();
  opw_model_verbose = getenv("OPW_MODEL_VERBOSE") != NULL;
  opw_unmap_all();
  opw_error_clear();
  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull;
  if (!rng_state) rng_state = 1;
  read_latency = rd_latency;
  write_latency = wr_latency;
  stall_percent = stall;
  interleave = interleave_reads;
  for (i = 0; i < sizeof(alloc_va) / sizeof(alloc_va[0]); i++) alloc_va[i] = 0;
  alloc_pa = 0x100000000ull;
  closed.count = 0;
  excluded.count = 0;
  completion_count = 0;
  cover_reset();
  for (i = 0; i < OPW_NUM_QUEUES; i++) {
    free(rings[i].owner);
    free(rings[i].valid_reads);
    free(rings[i].completions);
    memset(&rings[i], 0, sizeof(rings[i]));
  }
  sb_errors = 0;
  sb_completions = 0;
  memset(ar_count, 0, sizeof(ar_count));
  memset(ar_first, 0, sizeof(ar_first));
  memset(ar_low, 0, sizeof(ar_low));
  memset(ar_high, 0, sizeof(ar_high));
  memset(reads_peak, 0, sizeof(reads_peak));
  strict_reads = 0;
  error_bursts = 0;
  latency_range_count = 0;
  memset(watch, 0, sizeof(watch));
  tb_axi_reset();
  tb_ready_flag = 1;
}

void tb_trace(int on) { trace = on; }

void tb_set_latency(int rd_latency, int wr_latency, int stall) {
  read_latency = rd_latency;
  write_latency = wr_latency;
  stall_percent = stall;
}

void tb_latency_range(int pasid, int64_t va, int64_t bytes, int rd_latency, int wr_latency) {
  latency_range_t *range;
  if (latency_range_count == (int)(sizeof(latency_ranges) / sizeof(latency_ranges[0]))) return;
  range = &latency_ranges[latency_range_count++];
  range->pa = va_to_pa((uint32_t)pasid, (uint64_t)va);
  range->bytes = (uint64_t)bytes;
  range->latency[0] = rd_latency;
  range->latency[1] = wr_latency;
}

void tb_latency_clear(void) { latency_range_count = 0; }

/* Latency of a burst from its first address, the last matching range first */
static int burst_latency(uint32_t pasid, uint64_t va, int write) {
  uint64_t pa;
  int i;
  if (opw_translate(pasid, va, &pa))
    for (i = latency_range_count - 1; i >= 0; i--) {
      const latency_range_t *range = &latency_ranges[i];
      if (range->latency[write] >= 0 && pa >= range->pa && pa - range->pa < range->bytes)
        return range->latency[write];
    }
  return write ? write_latency : read_latency;
}

/* Read latency, write latency and stall percentage in force */
int tb_latency(int which) {
  return which == 0 ? read_latency : which == 1 ? write_latency : stall_percent;
}

/* Each PASID sees the same virtual layout on different physical pages */
int64_t tb_alloc(int pasid, int64_t bytes) {
  uint64_t size = ((uint64_t)bytes + 4095) & ~4095ull;
  uint64_t va;
  if (!size) size = 4096;
  if (!alloc_va[pasid]) alloc_va[pasid] = 0x1000000000ull;
  va = alloc_va[pasid];
  alloc_va[pasid] += size;
  opw_map((uint32_t)pasid, va, size, alloc_pa);
  alloc_pa += size + 4096;
  return (int64_t)va;
}

int64_t tb_pa(int pasid, int64_t va) { return (int64_t)va_to_pa((uint32_t)pasid, (uint64_t)va); }

void tb_error_range(int pasid, int64_t va, int64_t bytes) {
  uint64_t pa = va_to_pa((uint32_t)pasid, (uint64_t)va);
  if (pa != ~0ull) opw_error_range(pa, (uint64_t)bytes);
}

/* Writes into the range get an error response, reads of it do not */
void tb_write_error_range(int pasid, int64_t va, int64_t bytes) {
  uint64_t pa = va_to_pa((uint32_t)pasid, (uint64_t)va);
  if (pa != ~0ull) opw_write_error_range(pa, (uint64_t)bytes);
}

void tb_error_clear(void) { opw_error_clear(); }

static void host_write(uint32_t pasid, uint64_t va, const uint8_t *src, uint64_t len) {
  while (len) {
    uint64_t chunk = 4096 - va % 4096;
    uint64_t pa;
    if (chunk > len) chunk = len;
    if (opw_translate(pasid, va, &pa)) {
      opw_image_write(&dut_image, pa, src, chunk);
      opw_image_write(&opw_model_image, pa, src, chunk);
    }
    src += chunk;
    va += chunk;
    len -= chunk;
  }
}

void tb_host_write(int pasid, int64_t va, int64_t data, int bytes) {
  uint8_t raw[8];
  int i;
  for (i = 0; i < 8; i++) raw[i] = (uint8_t)((uint64_t)data >> (8 * i));
  host_write((uint32_t)pasid, (uint64_t)va, raw, (uint64_t)bytes);
}

void tb_host_fill(int pasid, int64_t va, int64_t bytes, int value) {
  uint8_t block[4096];
  memset(block, value, sizeof(block));
  while (bytes > 0) {
    int64_t chunk = bytes > 4096 ? 4096 : bytes;
    host_write((uint32_t)pasid, (uint64_t)va, block, (uint64_t)chunk);
    va += chunk;
    bytes -= chunk;
  }
}

int64_t tb_host_read(int pasid, int64_t va, int bytes) {
  uint8_t raw[8] = {0};
  uint64_t pa;
  if (!opw_translate((uint32_t)pasid, (uint64_t)va, &pa)) return 0;
  opw_image_read(&dut_image, pa, raw, (uint64_t)bytes);
  return (int64_t)get_le(raw, 8);
}

int64_t tb_load_file(int pasid, int64_t va, const char *path) {
  FILE *file = fopen(path, "rb");
  uint8_t block[65536];
  int64_t total = 0;
  size_t got;
  if (!file) return -1;
  while ((got = fread(block, 1, sizeof(block), file)) > 0) {
    host_write((uint32_t)pasid, (uint64_t)(va + total), block, got);
    total += (int64_t)got;
  }
  fclose(file);
  return total;
}

static int is_completion_address(uint64_t pa);

/* =============================================================================
 * Queues and packets
 * ============================================================================= */

void tb_queue_config(int q, int64_t base, int size_log2, int pasid, int64_t rdidx_addr,
                     int rd_index) {
  ring_t *ring = &rings[q];
  opw_model_queue_config(q, (uint64_t)base, size_log2, (uint32_t)pasid, (uint64_t)rdidx_addr,
                         (uint32_t)rd_index);
  ring->ring_pa = va_to_pa((uint32_t)pasid, (uint64_t)base);
  ring->ring_bytes = 64ull << size_log2;
  ring->rdidx_pa = va_to_pa((uint32_t)pasid, (uint64_t)rdidx_addr);
  ring->slots = 1u << size_log2;
  cover_forget_queue(q);
  free(ring->owner);
  ring->owner = (uint32_t *)calloc(ring->slots, sizeof(uint32_t));

  /* A reprogrammed queue starts its packet count again */
  free(ring->valid_reads);
  free(ring->completions);
  ring->valid_reads = NULL;
  ring->completions = NULL;
  ring->tracked = 0;
}

void tb_queue_enable(int q, int enable) { opw_model_queue_enable(q, enable); }

static void track_index(ring_t *ring, uint32_t index) {
  if (index < ring->tracked) return;
  {
    uint32_t size = ring->tracked ? ring->tracked : 1024;
    while (size <= index) size *= 2;
    ring->valid_reads = (uint8_t *)realloc(ring->valid_reads, size);
    ring->completions = (uint8_t *)realloc(ring->completions, size);
    memset(ring->valid_reads + ring->tracked, 0, size - ring->tracked);
    memset(ring->completions + ring->tracked, 0, size - ring->tracked);
    ring->tracked = size;
  }
}

/* Body first, header last, each a separate single-copy atomic update */
void tb_write_packet(int q, int pasid, int64_t slot_va, int index, const uint32_t *packet,
                     int write_header) {
  uint8_t bytes[64];
  ring_t *ring = &rings[q];
  uint64_t cmpl_va;
  uint64_t cmpl_pa;
  beat_bytes(packet, bytes);
  cmpl_va = get_le(bytes + (bytes[0] >= OPW_PKT_BARRIER_AND ? 48 : 40), 8);
  cmpl_pa = va_to_pa((uint32_t)pasid, cmpl_va);
  if (cmpl_pa != ~0ull && !is_completion_address(cmpl_pa)) {
    if (completion_count == completion_capacity) {
      completion_capacity = completion_capacity ? 2 * completion_capacity : 256;
      completion_pa = (uint64_t *)realloc(completion_pa, completion_capacity * sizeof(uint64_t));
    }
    completion_pa[completion_count++] = cmpl_pa;
  }
  host_write((uint32_t)pasid, (uint64_t)slot_va + 2, bytes + 2, 62);
  if (write_header) {
    host_write((uint32_t)pasid, (uint64_t)slot_va, bytes, 2);
    if (ring->slots) ring->owner[(uint32_t)index & (ring->slots - 1)] = (uint32_t)index;
    track_index(ring, (uint32_t)index);
  }
}

void tb_write_header(int q, int pasid, int64_t slot_va, int index, int header) {
  uint8_t bytes[2];
  ring_t *ring = &rings[q];
  bytes[0] = (uint8_t)header;
  bytes[1] = (uint8_t)(header >> 8);
  host_write((uint32_t)pasid, (uint64_t)slot_va, bytes, 2);
  if (ring->slots) ring->owner[(uint32_t)index & (ring->slots - 1)] = (uint32_t)index;
  track_index(ring, (uint32_t)index);
}

void tb_doorbell(int q, int index) {
  opw_model_doorbell(q, (uint32_t)index);
  opw_model_step();
}

void tb_abort(int q) {
  cover_abort(q);
  opw_model_abort(q);
  opw_model_step();
}

void tb_model_step(void) { opw_model_step(); }

/* The model takes the ring and the read index as the design left them. After
   a failed header release it keeps its own slot and read index instead,
   because the specification fixes both. */
static void take_ring(int q) {
  ring_t *ring = &rings[q];
  uint8_t block[4096];
  uint8_t kept[64];
  uint64_t done = 0;
  uint64_t stop_pa = ~0ull;
  uint32_t stop_index;
  int stopped = opw_model_release_stop(q, &stop_index);
  if (stopped && ring->slots) {
    stop_pa = ring->ring_pa + 64ull * (stop_index & (ring->slots - 1));
    opw_image_read(&opw_model_image, stop_pa, kept, 64);
  }
  while (ring->slots && done < ring->ring_bytes) {
    uint64_t chunk = ring->ring_bytes - done > 4096 ? 4096 : ring->ring_bytes - done;
    opw_image_read(&dut_image, ring->ring_pa + done, block, chunk);
    opw_image_write(&opw_model_image, ring->ring_pa + done, block, chunk);
    done += chunk;
  }
  if (stop_pa != ~0ull) opw_image_write(&opw_model_image, stop_pa, kept, 64);
  if (ring->rdidx_pa != ~0ull && !stopped) {
    opw_image_read(&dut_image, ring->rdidx_pa, block, 4);
    opw_image_write(&opw_model_image, ring->rdidx_pa, block, 4);
  }
}

/* After an abort: packets the design left in the ring are not owed */
int tb_unlaunched(int q, int rd_index) {
  int dropped = opw_model_unlaunch(q, (uint32_t)rd_index);
  take_ring(q);
  return dropped;
}

/* After a disable answered OKAY: the packets from rd_index on were discarded
   unlaunched, so their next valid fetch is their first */
int tb_disabled(int q, int rd_index) {
  ring_t *ring = &rings[q];
  int dropped = opw_model_disable(q, (uint32_t)rd_index);
  uint32_t index;
  for (index = (uint32_t)rd_index; index < ring->tracked; index++)
    if (!ring->completions[index]) ring->valid_reads[index] = 0;
  take_ring(q);
  return dropped;
}

int tb_model_queue(int q, int what) {
  switch (what) {
    case 0:  return opw_model_queue_state(q);
    case 1:  return opw_model_queue_error(q);
    case 2:  return (int)opw_model_queue_index(q, 0);
    case 3:  return (int)opw_model_queue_index(q, 1);
    case 4:  return (int)opw_model_queue_held(q);
    case 5:  return opw_model_queue_inflight(q);
    default: return 0;
  }
}

int tb_model_pending(void) { return opw_model_pending(); }

/* Field of the model's error log entry i: 0 queue, 1 code, 2 index, 3 address */
int64_t tb_model_log(int i, int what) {
  opw_log_t entry;
  if (i < 0) return opw_model_log_count();
  if (!opw_model_log_entry(i, &entry)) return -1;
  switch (what) {
    case 0:  return entry.queue;
    case 1:  return entry.code;
    case 2:  return (int64_t)entry.index;
    default: return entry.addr == OPW_LOG_ANY_ADDR ? -1 : (int64_t)entry.addr;
  }
}

/* A fault the model cannot see ends this packet's job with the given status */
int tb_fail_job(int q, int index, int status) {
  int found = opw_model_fail_job(q, (uint32_t)index, status);
  if (!found) SB_ERROR("queue %d packet %d has no job in flight to fail", q, index);
  return found;
}

/* Block reset: the model takes memory as the design left it */
void tb_block_reset(void) {
  opw_model_block_reset();
  opw_image_copy(&opw_model_image, &dut_image);
  closed.count = 0;
  tb_axi_reset();
  cover_reset();
}

/* =============================================================================
 * Scoreboard
 * ============================================================================= */

static uint64_t sort_record_bytes;

static int compare_records(const void *a, const void *b) {
  return memcmp(a, b, (size_t)sort_record_bytes);
}

static void check_sort_invariant(const opw_expect_t *e, const uint8_t *out) {
  uint64_t record = e->record_bytes;
  uint64_t key_bytes = record - 8;
  uint8_t *seen;
  uint64_t i;
  if (!e->sorted_scan || e->rows != e->table_rows) return;
  seen = (uint8_t *)calloc((size_t)(e->rows ? e->rows : 1), 1);
  for (i = 0; i < e->rows; i++) {
    uint64_t row = get_le(out + i * record + key_bytes, 8);
    if (row >= e->rows || seen[row]) {
      SB_ERROR("queue %d packet %u: output row %llu holds row ID %llu, not a permutation", e->queue,
               e->index, (unsigned long long)i, (unsigned long long)row);
      break;
    }
    seen[row] = 1;
    if (i) {
      int c = memcmp(out + (i - 1) * record, out + i * record, (size_t)key_bytes);
      uint64_t prev = get_le(out + (i - 1) * record + key_bytes, 8);
      if (c > 0 || (c == 0 && prev > row)) {
        SB_ERROR("queue %d packet %u: output rows %llu and %llu out of order (%s)", e->queue,
                 e->index, (unsigned long long)(i - 1), (unsigned long long)i,
                 c > 0 ? "keys decrease" : "equal keys not stable");
        break;
      }
    }
  }
  free(seen);
}

static void job_ranges(const opw_expect_t *e, range_t *r) {
  r[0].pa = va_to_pa(e->pasid, e->out_base);
  r[0].bytes = e->out_limit;
  r[1].pa = va_to_pa(e->pasid, e->scratch_base);
  r[1].bytes = e->scratch_size;
  r[2].pa = e->cont_area ? va_to_pa(e->pasid, e->cont_area) : 0;
  r[2].bytes = e->cont_area ? 512 : 0;
}

/* Returns the owed records left after an unordered partial output, or NULL */
static uint8_t *compare_region(int job, const opw_expect_t *e, uint64_t *left_len) {
  uint64_t len = e->bytes;
  uint8_t *seen = (uint8_t *)malloc((size_t)(len ? len : 1));
  uint64_t pa = va_to_pa(e->pasid, e->out_base);
  uint64_t i;
  (void)job;
  *left_len = 0;
  opw_image_read(&dut_image, pa, seen, len);
  if (e->unordered && e->record_bytes) {
    uint64_t rb = e->record_bytes;
    uint64_t want_count = e->out_len / rb;
    uint64_t got_count = len / rb;
    uint8_t *want = (uint8_t *)malloc((size_t)(e->out_len ? e->out_len : 1));
    uint8_t *left = (uint8_t *)malloc((size_t)(e->out_len ? e->out_len : 1));
    uint64_t w = 0;
    uint64_t g = 0;
    int unexpected = 0;
    memcpy(want, e->out_data, (size_t)e->out_len);
    sort_record_bytes = rb;
    qsort(want, (size_t)want_count, (size_t)rb, compare_records);
    qsort(seen, (size_t)got_count, (size_t)rb, compare_records);
    /* every seen record must be owed, and what is not seen stays owed */
    while (w < want_count || g < got_count) {
      int c = w == want_count ? 1 : g == got_count ? -1 : memcmp(want + w * rb, seen + g * rb, (size_t)rb);
      if (c == 0) {
        w++;
        g++;
      } else if (c < 0) {
        memcpy(left + *left_len, want + w * rb, (size_t)rb);
        *left_len += rb;
        w++;
      } else {
        /* Keep going, so the records owed to a RESUME stay exact */
        if (unexpected++ < 4)
          SB_ERROR("queue %d packet %u: output record with row IDs %llx %llx is not expected",
                   e->queue, e->index, (unsigned long long)get_le(seen + g * rb, 8),
                   (unsigned long long)(rb > 8 ? get_le(seen + g * rb + 8, 8) : 0));
        g++;
      }
    }
    if (unexpected > 4)
      SB_ERROR("queue %d packet %u: %d output records not expected in all", e->queue, e->index,
               unexpected);
    free(want);
    free(seen);
    return left;
  }
  for (i = 0; i < len && i < e->out_len; i++)
    if (e->out_data[i] != seen[i]) {
      uint64_t rec = e->record_bytes ? i / e->record_bytes : 0;
      SB_ERROR("queue %d packet %u: output byte %llu (record %llu) expected %02x seen %02x",
               e->queue, e->index, (unsigned long long)i, (unsigned long long)rec, e->out_data[i],
               seen[i]);
      break;
    }
  check_sort_invariant(e, seen);
  free(seen);
  return NULL;
}

static void copy_to_model(uint32_t pasid, uint64_t va, uint64_t bytes) {
  uint8_t block[4096];
  while (bytes) {
    uint64_t chunk = 4096 - va % 4096;
    uint64_t pa;
    if (chunk > bytes) chunk = bytes;
    if (opw_translate(pasid, va, &pa)) {
      opw_image_read(&dut_image, pa, block, chunk);
      opw_image_write(&opw_model_image, pa, block, chunk);
    }
    va += chunk;
    bytes -= chunk;
  }
}

/* A record write that got an error response leaves memory unchanged, so the
   model retires the job without it when it expects the same failure */
/* Leaf positions of a suspended SORT against the model */
static void check_leaf_positions(const opw_expect_t *e, uint64_t cont_pa) {
  uint8_t leaves[OPW_CONT_BYTES];
  int i;
  opw_image_read(&dut_image, cont_pa, leaves, sizeof(leaves));
  if ((int)get_le(leaves + 48, 4) != e->leaf_count)
    SB_ERROR("queue %d packet %u: continuation leaf_count %d expected %d", e->queue, e->index,
             (int)get_le(leaves + 48, 4), e->leaf_count);
  if (e->leaf_count && (int)get_le(leaves + 8, 4) != e->pass_kind)
    SB_ERROR("queue %d packet %u: continuation pass_kind %d expected %d", e->queue, e->index,
             (int)get_le(leaves + 8, 4), e->pass_kind);
  for (i = 0; i < OPW_MAX_LEAVES; i++) {
    uint64_t got = get_le(leaves + 64 + 8 * i, 8);
    if (got != e->leaf_pos[i])
      SB_ERROR("queue %d packet %u: continuation leaf_position[%d] %llu expected %llu", e->queue,
               e->index, i, (unsigned long long)got, (unsigned long long)e->leaf_pos[i]);
  }
}

static void check_completion(int job, uint64_t pa, const burst_t *own, int failed) {
  opw_expect_t e;
  uint8_t record[64];
  range_t ranges[3];
  ring_t *ring;
  size_t w;
  int r;
  int64_t signal;
  int status;
  uint8_t *left = NULL;
  uint64_t left_len = 0;

  opw_model_expect(job, &e);
  sb_completions++;
  if (failed != opw_model_record_fails(job))
    SB_ERROR("queue %d packet %u: completion record write %s where the model expects %s", e.queue,
             e.index, failed ? "failed" : "landed", failed ? "it to land" : "an error response");
  opw_image_read(&dut_image, pa, record, 64);
  signal = failed ? e.signal : (int64_t)get_le(record, 8);
  status = failed ? e.status : (int)get_le(record + 8, 2);
  if ((e.status == OPW_ST_ABORTED || e.status == OPW_ST_QUEUE_ERROR) && status != e.status &&
      opw_model_use_unaborted(job))
    opw_model_expect(job, &e);
  if (status == OPW_ST_QUEUE_ERROR && status != e.status && opw_model_take_queue_error(job))
    opw_model_expect(job, &e);
  cover_completion(&e, status, pa);

  /* Writes of the job still in flight */
  job_ranges(&e, ranges);
  for (w = 0; w < writes.count; w++) {
    const burst_t *b = &writes.item[w];
    if (b == own) continue;
    for (r = 0; r < 3; r++)
      if (ranges[r].bytes && overlaps(b->pa, 64ull * (b->len + 1), ranges[r].pa, ranges[r].bytes))
        SB_ERROR("queue %d packet %u: completion record (status %d) written while a write to %llx "
                 "awaits B",
                 e.queue, e.index, status, (unsigned long long)b->addr);
  }
  for (w = 0; w < responses.count; w++) {
    const burst_t *b = &responses.item[w];
    for (r = 0; r < 3; r++)
      if (ranges[r].bytes && overlaps(b->pa, 64ull * (b->len + 1), ranges[r].pa, ranges[r].bytes))
        SB_ERROR("queue %d packet %u: completion record (status %d) written while a write to %llx "
                 "awaits B",
                 e.queue, e.index, status, (unsigned long long)b->addr);
  }

  /* Reads of the job's scratch region still in flight, chain bursts included */
  if (strict_reads && ranges[1].bytes) {
    for (w = 0; w < reads.count; w++) {
      const burst_t *b = &reads.item[w];
      uint64_t read_pa = va_to_pa(b->pasid, b->addr);
      if (read_pa != ~0ull && overlaps(read_pa, 64ull * (b->len + 1), ranges[1].pa, ranges[1].bytes))
        SB_ERROR("queue %d packet %u: completion record (status %d) written while the read of %llx "
                 "(ID %d, beat %d of %d) is in flight",
                 e.queue, e.index, status, (unsigned long long)b->addr, b->id, b->beat, b->len + 1);
    }
  }

  /* Fetch ownership and single execution */
  ring = &rings[e.queue];
  if (e.index < ring->tracked) {
    if (ring->valid_reads[e.index] != 1)
      SB_ERROR("queue %d packet %u: slot read with a valid header %d times before completion",
               e.queue, e.index, ring->valid_reads[e.index]);
    if (ring->completions[e.index]++)
      SB_ERROR("queue %d packet %u: completed twice", e.queue, e.index);
  }

  if (!opw_model_job_resolved(job)) {
    SB_ERROR("queue %d packet %u: completion record written while the model still waits",
             e.queue, e.index);
  } else if (!failed) {
    uint64_t want[5];
    const char *names[5] = {"rows_written", "bytes_written", "required_bytes", "continuation_addr",
                            "bytes 48-63"};
    int f;
    want[0] = e.rows;
    want[1] = e.bytes;
    want[2] = e.required;
    want[3] = e.cont_addr;
    want[4] = 0;
    if (signal != e.signal || status != e.status)
      SB_ERROR("queue %d packet %u: signal %lld status %d expected signal %lld status %d", e.queue,
               e.index, (long long)signal, status, (long long)e.signal, e.status);
    if ((int)get_le(record + 10, 2) != e.queue || (uint32_t)get_le(record + 12, 4) != e.index)
      SB_ERROR("queue %d packet %u: record names queue %d packet %u", e.queue, e.index,
               (int)get_le(record + 10, 2), (uint32_t)get_le(record + 12, 4));
    for (f = 0; f < 5; f++) {
      uint64_t got = f < 4 ? get_le(record + 16 + 8 * f, 8) : get_le(record + 48, 8) | get_le(record + 56, 8);
      if (got != want[f])
        SB_ERROR("queue %d packet %u: %s %llu (0x%llx) expected %llu (0x%llx)", e.queue, e.index,
                 names[f], (unsigned long long)got, (unsigned long long)got,
                 (unsigned long long)want[f], (unsigned long long)want[f]);
    }
    if (e.check_data && e.kind < OPW_PKT_BARRIER_AND && status == e.status) {
      left = compare_region(job, &e, &left_len);
      if (e.cont_addr) {
        uint8_t cont[64];
        uint64_t cont_pa = va_to_pa(e.pasid, e.cont_addr);
        opw_image_read(&dut_image, cont_pa, cont, 64);
        if (get_le(cont, 4) != OPW_CONT_MAGIC || (int)get_le(cont + 4, 4) != e.origin_queue ||
            get_le(cont + 16, 8) != e.emitted_before + e.rows)
          SB_ERROR("queue %d packet %u: continuation magic %llx queue %d emitted %llu expected "
                   "queue %d emitted %llu",
                   e.queue, e.index, (unsigned long long)get_le(cont, 4), (int)get_le(cont + 4, 4),
                   (unsigned long long)get_le(cont + 16, 8), e.origin_queue,
                   (unsigned long long)(e.emitted_before + e.rows));
        check_leaf_positions(&e, cont_pa);
        if (left) opw_model_set_remainder(job, left, left_len);
      }
    }
  }

  /* Retire in the model, then take over the bytes that the model leaves free */
  if (failed) {
    opw_model_commit_failed(job);
  } else {
    opw_model_commit(job);
    opw_image_write(&opw_model_image, pa, record, 64);
  }
  for (r = 0; r < 3; r++) range_push(&closed, ranges[r].pa, ranges[r].bytes);
  if (e.scratch_size) range_push(&excluded, ranges[1].pa, ranges[1].bytes);
  if (e.kind < OPW_PKT_BARRIER_AND) {
    /* An ended job leaves its regions undefined, a refused one writes nothing */
    int ended = e.status == OPW_ST_MEMORY_ERROR || e.status == OPW_ST_ECC_ERROR ||
                e.status == OPW_ST_ABORTED || e.status == OPW_ST_QUEUE_ERROR;
    if (ended) copy_to_model(e.pasid, e.out_base, e.out_limit);
    if (ended && e.cont_area) copy_to_model(e.pasid, e.cont_area, 512);
    if (e.unordered) copy_to_model(e.pasid, e.out_base, e.bytes);
    if (e.cont_addr) copy_to_model(e.pasid, e.cont_addr, 512);
  }
  free(left);
}

/* A write into a retired job's ranges is an error unless a pending job owns them again */
static void check_write_pa(uint64_t pa, int len) {
  uint64_t bytes = 64ull * (uint64_t)(len + 1);
  size_t i;
  int j;
  for (i = 0; i < closed.count; i++) {
    int owned = 0;
    if (!overlaps(pa, bytes, closed.item[i].pa, closed.item[i].bytes)) continue;
    for (j = 0; j < 256 && !owned; j++) {
      opw_expect_t e;
      range_t ranges[3];
      int r;
      if (!opw_model_expect(j, &e)) continue;
      job_ranges(&e, ranges);
      for (r = 0; r < 3; r++)
        if (ranges[r].bytes && overlaps(pa, bytes, ranges[r].pa, ranges[r].bytes)) owned = 1;
    }
    if (!owned)
      SB_ERROR("write burst at pa %llx after the completion of the job that owns %llx",
               (unsigned long long)pa, (unsigned long long)closed.item[i].pa);
    break;
  }
}

static int is_completion_address(uint64_t pa) {
  size_t i;
  for (i = 0; i < completion_count; i++)
    if (completion_pa[i] == pa) return 1;
  return 0;
}

static void on_write_beat(uint64_t pa, const burst_t *burst, int failed) {
  int job;
  if (pa % 64 || !is_completion_address(pa)) return;
  job = opw_model_find_job(pa);
  if (job >= 0)
    check_completion(job, pa, burst, failed);
  else if (is_completion_address(pa))
    SB_ERROR("completion record at pa %llx written with no packet in flight there",
             (unsigned long long)pa);
}

/* First and last cycle of read and write beats into an address range */
void tb_watch(int slot, int pasid, int64_t va, int64_t bytes) {
  watch[slot].pa = va_to_pa((uint32_t)pasid, (uint64_t)va);
  watch[slot].bytes = (uint64_t)bytes;
  watch_first[slot][0] = watch_first[slot][1] = -1;
  watch_last[slot][0] = watch_last[slot][1] = -1;
  watch_beats[slot][0] = watch_beats[slot][1] = 0;
}

int64_t tb_watch_cycle(int slot, int write, int last) {
  return last ? watch_last[slot][write] : watch_first[slot][write];
}

int64_t tb_watch_beats(int slot, int write) { return watch_beats[slot][write]; }

static void note_beat(uint64_t pa, int write, int64_t cycle) {
  int i;
  for (i = 0; i < 8; i++) {
    if (!watch[i].bytes || pa < watch[i].pa || pa - watch[i].pa >= watch[i].bytes) continue;
    if (watch_first[i][write] < 0) watch_first[i][write] = cycle;
    watch_last[i][write] = cycle;
    watch_beats[i][write]++;
  }
}

int tb_errors(void) { return sb_errors; }
int tb_completions(void) { return sb_completions; }
int64_t tb_beats(int write) { return (int64_t)(write ? beats_written : beats_read); }

void tb_exclude(int pasid, int64_t va, int64_t bytes) {
  range_push(&excluded, va_to_pa((uint32_t)pasid, (uint64_t)va), (uint64_t)bytes);
}

static int is_excluded(uint64_t pa) {
  size_t i;
  for (i = 0; i < excluded.count; i++)
    if (pa >= excluded.item[i].pa && pa - excluded.item[i].pa < excluded.item[i].bytes) return 1;
  return 0;
}

/* End of test: no job left, and memory equal to the model outside free ranges */
int tb_final(void) {
  size_t b;
  int diffs = 0;
  int pending = opw_model_pending();
  if (pending) SB_ERROR("%d packets launched by the model never completed", pending);
  for (b = 0; b < dut_image.buckets; b++) {
    opw_page_t *page;
    for (page = dut_image.bucket[b]; page; page = page->next) {
      opw_page_t *other = opw_image_page(&opw_model_image, page->number, 0);
      int i;
      for (i = 0; i < OPW_PAGE_BYTES; i++) {
        uint8_t want = other ? other->data[i] : 0;
        uint64_t pa = page->number * OPW_PAGE_BYTES + (uint64_t)i;
        if (want == page->data[i] || is_excluded(pa)) continue;
        if (diffs++ < 4)
          SB_ERROR("memory at pa %llx: expected %02x seen %02x", (unsigned long long)pa, want,
                   page->data[i]);
        break;
      }
    }
  }
  for (b = 0; b < opw_model_image.buckets; b++) {
    opw_page_t *page;
    for (page = opw_model_image.bucket[b]; page; page = page->next) {
      int i;
      if (opw_image_page(&dut_image, page->number, 0)) continue;
      for (i = 0; i < OPW_PAGE_BYTES; i++)
        if (page->data[i] && !is_excluded(page->number * OPW_PAGE_BYTES + (uint64_t)i)) {
          SB_ERROR("memory page %llx never written by the design",
                   (unsigned long long)page->number);
          break;
        }
    }
  }
  return sb_errors;
}

/* =============================================================================
 * AXI4 memory
 * ============================================================================= */

void tb_axi_reset(void) {
  memset(reads_in_flight, 0, sizeof(reads_in_flight));
  reads.count = 0;
  writes.count = 0;
  responses.count = 0;
  read_current = -1;
  b_current = -1;
  wfifo_head = 0;
  wfifo_count = 0;
}

int tb_ready(void) { return (int)(next_random() % 100) >= stall_percent; }

/* AxADDR of every burst that got an error response, for the error log */
static void note_error_burst(uint64_t addr) {
  if (error_bursts < 256) error_addr[error_bursts] = addr;
  error_bursts++;
}

int tb_error_burst_count(void) { return error_bursts; }

int64_t tb_error_burst_addr(int i) {
  return i >= 0 && i < error_bursts && i < 256 ? (int64_t)error_addr[i] : -1;
}

int64_t tb_ar_count(int id) { return (int64_t)ar_count[id & 63]; }

/* Read bursts of one ID between AR and last beat, now and at most so far */
int tb_reads_in_flight(int id) { return reads_in_flight[id & 63]; }
int tb_reads_peak(int id) { return reads_peak[id & 63]; }

/* Completion records wait for the job's scratch reads, and chain reads stay in scratch */
void tb_strict_reads(int on) { strict_reads = on; }

/* Bursts of one read ID: 0 the first address, 1 the lowest, 2 the end of the highest */
int64_t tb_ar_span(int id, int which) {
  if (which == 0) return (int64_t)ar_first[id & 63];
  return (int64_t)(which == 1 ? ar_low[id & 63] : ar_high[id & 63]);
}

static int burst_legal(int64_t addr, int len, int size, int burst, const char *channel) {
  if (size != 6 || burst != 1 || len > 15 || addr % 64 ||
      ((uint64_t)addr % 4096) + 64ull * (uint64_t)(len + 1) > 4096) {
    SB_ERROR("%s burst addr %llx len %d size %d burst %d breaks the port rules", channel,
             (unsigned long long)addr, len, size, burst);
    return 0;
  }
  return 1;
}

static int beat_error(uint32_t pasid, uint64_t va, uint64_t *pa) {
  if (!opw_translate(pasid, va, pa)) return 1;
  return opw_pa_in_error(*pa, 64);
}

static int write_beat_error(uint32_t pasid, uint64_t va, uint64_t *pa) {
  if (!opw_translate(pasid, va, pa)) return 1;
  return opw_pa_write_error(*pa, 64);
}

/* A chain burst reads only the scratch region of a job in flight */
static void check_chain_burst(int pasid, int64_t addr, int len) {
  uint64_t pa = va_to_pa((uint32_t)pasid, (uint64_t)addr);
  uint64_t bytes = 64ull * (uint64_t)(len + 1);
  int j;
  for (j = 0; j < 256; j++) {
    opw_expect_t e;
    range_t ranges[3];
    if (!opw_model_expect(j, &e) || e.pasid != (uint32_t)pasid) continue;
    job_ranges(&e, ranges);
    if (ranges[1].bytes && pa >= ranges[1].pa && pa + bytes <= ranges[1].pa + ranges[1].bytes) return;
  }
  SB_ERROR("chain burst at %llx (%d beats) is outside the scratch region of every job in flight",
           (unsigned long long)addr, len + 1);
}

void tb_ar(int id, int64_t addr, int len, int size, int burst, int user, int64_t cycle) {
  burst_t b;
  burst_legal(addr, len, size, burst, "AR");
  if (trace)
    printf("[%lld] AR id %d addr %llx len %d pasid %d\n", (long long)cycle, id,
           (unsigned long long)addr, len, user);
  if (!ar_count[id & 63]) {
    ar_first[id & 63] = (uint64_t)addr;
    ar_low[id & 63] = (uint64_t)addr;
  }
  if ((uint64_t)addr < ar_low[id & 63]) ar_low[id & 63] = (uint64_t)addr;
  if ((uint64_t)addr + 64ull * (uint64_t)(len + 1) > ar_high[id & 63])
    ar_high[id & 63] = (uint64_t)addr + 64ull * (uint64_t)(len + 1);
  ar_count[id & 63]++;
  if (++reads_in_flight[id & 63] > reads_peak[id & 63]) reads_peak[id & 63] = reads_in_flight[id & 63];
  if (strict_reads && id == 3) check_chain_burst(user, addr, len);
  cover_traffic(0, id, (uint32_t)user, (uint64_t)addr);
  memset(&b, 0, sizeof(b));
  b.id = id;
  b.pasid = (uint32_t)user;
  b.addr = (uint64_t)addr;
  b.len = len;
  b.ready = (uint64_t)cycle + (uint64_t)burst_latency(b.pasid, b.addr, 0);
  list_push(&reads, &b);
}

/* Oldest ready burst of a randomly chosen ID */
static int pick_burst(burst_list_t *list, uint64_t cycle) {
  int candidates[64];
  uint64_t seen = 0;
  int count = 0;
  size_t i;
  for (i = 0; i < list->count; i++) {
    uint64_t bit = 1ull << (list->item[i].id & 63);
    int older = (seen & bit) != 0;
    seen |= bit;
    if (!older && list->item[i].ready <= (uint64_t)cycle) candidates[count++] = (int)i;
  }
  if (!count) return -1;
  return candidates[next_random() % (uint64_t)count];
}

int tb_r_next(int64_t cycle, int *id, uint32_t *data, int *resp, int *last) {
  burst_t *b;
  uint64_t pa;
  uint8_t bytes[64];
  int error;
  size_t q;

  if ((int)(next_random() % 100) < stall_percent) return 0;
  if (read_current < 0 || interleave) {
    read_current = pick_burst(&reads, (uint64_t)cycle);
    if (read_current < 0) return 0;
  }
  b = &reads.item[read_current];
  error = beat_error(b->pasid, b->addr + 64ull * (uint64_t)b->beat, &pa);
  if (error)
    memset(bytes, 0, sizeof(bytes));
  else
    opw_image_read(&dut_image, pa, bytes, 64);
  beat_words(bytes, data);
  if (!error) note_beat(pa, 0, cycle);
  if (error && !b->error) {
    b->error = 1;
    note_error_burst(b->addr);
    cover_read_error(b->id, b->pasid, b->addr);
  }
  *id = b->id;
  *resp = error ? 2 : 0;
  *last = b->beat == b->len;
  beats_read++;

  /* Ownership tracking of ring slots */
  for (q = 0; q < OPW_NUM_QUEUES && !error; q++) {
    ring_t *ring = &rings[q];
    if (ring->slots && pa >= ring->ring_pa && pa - ring->ring_pa < ring->ring_bytes && bytes[0]) {
      uint32_t index = ring->owner[(pa - ring->ring_pa) / 64];
      track_index(ring, index);
      if (ring->valid_reads[index] < 255) ring->valid_reads[index]++;
      if (ring->valid_reads[index] == 1) cover_fetch((int)q, index, b->pasid, bytes);
    }
  }

  if (b->beat++ == b->len) {
    reads_in_flight[b->id & 63]--;
    list_remove(&reads, (size_t)read_current);
    read_current = -1;
  }
  return 1;
}

static void apply_writes(int64_t cycle);

void tb_aw(int id, int64_t addr, int len, int size, int burst, int user, int64_t cycle) {
  burst_t b;
  uint64_t pa = 0;
  burst_legal(addr, len, size, burst, "AW");
  if (trace)
    printf("[%lld] AW id %d addr %llx len %d pasid %d\n", (long long)cycle, id,
           (unsigned long long)addr, len, user);
  memset(&b, 0, sizeof(b));
  b.id = id;
  b.pasid = (uint32_t)user;
  b.addr = (uint64_t)addr;
  b.len = len;
  b.pa = ~0ull;
  if (opw_translate(b.pasid, b.addr, &pa)) {
    b.pa = pa;
    check_write_pa(pa, len);
  }
  cover_traffic(1, id, (uint32_t)user, (uint64_t)addr);
  list_push(&writes, &b);
  apply_writes(cycle);
}

static void apply_writes(int64_t cycle) {
  while (writes.count && wfifo_count) {
    burst_t *b = NULL;
    wbeat_t *w = &wfifo[wfifo_head];
    uint64_t pa = 0;
    size_t i;
    for (i = 0; i < writes.count; i++)
      if (writes.item[i].beat <= writes.item[i].len) {
        b = &writes.item[i];
        break;
      }
    if (!b) return;
    b->strb = w->strb;
    if (write_beat_error(b->pasid, b->addr + 64ull * (uint64_t)b->beat, &pa)) {
      if (!b->error) {
        note_error_burst(b->addr);
        cover_error(is_completion_address(b->pa) ? CLIENT_RECORD : CLIENT_WRITE);
      }
      b->error = 1;
      if (opw_translate(b->pasid, b->addr + 64ull * (uint64_t)b->beat, &pa))
        on_write_beat(pa, b, 1);
    } else {
      uint8_t bytes[64];
      uint8_t old[64];
      int k;
      beat_bytes(w->data, bytes);
      opw_image_read(&dut_image, pa, old, 64);
      for (k = 0; k < 64; k++)
        if ((w->strb >> k) & 1) old[k] = bytes[k];
      opw_image_write(&dut_image, pa, old, 64);
      note_beat(pa, 1, cycle);

      /* A two-byte write into a ring slot is a header release */
      if (w->strb == 3) {
        for (k = 0; k < OPW_NUM_QUEUES; k++) {
          ring_t *ring = &rings[k];
          if (ring->slots && pa >= ring->ring_pa && pa - ring->ring_pa < ring->ring_bytes)
            cover_release(k, ring->owner[(pa - ring->ring_pa) / 64]);
        }
      }
    }
    beats_written++;
    if (trace)
      printf("[%lld] W  addr %llx strb %016llx last %d%s\n", (long long)cycle,
             (unsigned long long)(b->addr + 64ull * (uint64_t)b->beat), (unsigned long long)w->strb,
             w->last, b->error ? " error" : "");
    if ((b->beat == b->len) != (w->last != 0))
      SB_ERROR("W beat %d of the burst at %llx has WLAST %d", b->beat, (unsigned long long)b->addr,
               w->last);
    wfifo_head = (wfifo_head + 1) % wfifo_capacity;
    wfifo_count--;
    if (!b->error) on_write_beat(pa, b, 0);
    if (b->beat++ == b->len) {
      burst_t done = *b;
      done.ready = (uint64_t)cycle + (uint64_t)burst_latency(b->pasid, b->addr, 1);
      list_push(&responses, &done);
      list_remove(&writes, (size_t)(b - writes.item));
    }
  }
}

void tb_w(const uint32_t *data, int64_t strb, int last, int64_t cycle) {
  if (wfifo_count == wfifo_capacity) {
    size_t capacity = wfifo_capacity ? 2 * wfifo_capacity : 256;
    wbeat_t *grown = (wbeat_t *)malloc(capacity * sizeof(wbeat_t));
    size_t i;
    for (i = 0; i < wfifo_count; i++) grown[i] = wfifo[(wfifo_head + i) % wfifo_capacity];
    free(wfifo);
    wfifo = grown;
    wfifo_capacity = capacity;
    wfifo_head = 0;
  }
  {
    wbeat_t *w = &wfifo[(wfifo_head + wfifo_count) % wfifo_capacity];
    memcpy(w->data, data, sizeof(w->data));
    w->strb = (uint64_t)strb;
    w->last = last;
    wfifo_count++;
  }
  apply_writes(cycle);
}

void tb_w_flush(int64_t cycle) { apply_writes(cycle); }

/* The presented response stays on the list until its handshake */
int tb_b_next(int64_t cycle, int *id, int *resp) {
  if ((int)(next_random() % 100) < stall_percent) return 0;
  b_current = pick_burst(&responses, (uint64_t)cycle);
  if (b_current < 0) return 0;
  *id = responses.item[b_current].id;
  *resp = responses.item[b_current].error ? 2 : 0;
  return 1;
}

/* A failed two-byte write into a ring slot is a failed header release */
static void check_release_error(const burst_t *b) {
  int q;
  if (!b->error || b->len != 0 || b->strb != 3 || b->pa == ~0ull) return;
  for (q = 0; q < OPW_NUM_QUEUES; q++) {
    ring_t *ring = &rings[q];
    uint32_t index;
    if (!ring->slots || b->pa < ring->ring_pa || b->pa - ring->ring_pa >= ring->ring_bytes) continue;
    index = ring->owner[(b->pa - ring->ring_pa) / 64];
    if (!opw_model_release_failed(q, index))
      SB_ERROR("queue %d packet %u: header release failed where the model expects it to land", q,
               index);
  }
}

void tb_b_accept(void) {
  if (b_current >= 0) {
    check_release_error(&responses.item[b_current]);
    list_remove(&responses, (size_t)b_current);
  }
  b_current = -1;
}

int tb_outstanding(void) { return (int)(reads.count + writes.count + responses.count); }

/* =============================================================================
 * Filter constants
 * ============================================================================= */

/* Ascending value bytes of one column value, without a null byte */
static void normalize_value(int kind, int width, const uint8_t *raw, uint8_t *out) {
  int i;
  if (kind == 4) {
    memcpy(out, raw, (size_t)width);
    return;
  }
  for (i = 0; i < width; i++) out[i] = raw[width - 1 - i];
  if (kind == 1) {
    out[0] ^= 0x80;
  } else if (kind == 2 || kind == 3) {
    int exponent_ones = 1;
    int mantissa_zero = 1;
    int negative_zero = out[0] == 0x80;
    for (i = 1; i < width; i++) negative_zero &= out[i] == 0;
    if (kind == 2) {
      exponent_ones = (out[0] & 0x7F) == 0x7F && (out[1] & 0x80);
      mantissa_zero = !(out[1] & 0x7F) && !out[2] && !out[3];
    } else {
      exponent_ones = (out[0] & 0x7F) == 0x7F && (out[1] & 0xF0) == 0xF0;
      mantissa_zero = !(out[1] & 0x0F);
      for (i = 2; i < 8; i++) mantissa_zero &= !out[i];
    }
    if (negative_zero) memset(out, 0, (size_t)width);
    if (exponent_ones && !mantissa_zero) {
      memset(out, 0, (size_t)width);
      out[0] = 0x7F;
      out[1] = kind == 2 ? 0xC0 : 0xF8;
    }
    if (out[0] & 0x80)
      for (i = 0; i < width; i++) out[i] = (uint8_t)~out[i];
    else
      out[0] ^= 0x80;
  }
}

static int constant_width;

static int compare_constants(const void *a, const void *b) {
  return memcmp(a, b, (size_t)constant_width);
}

/* Normalizes count values read at src (stride apart) into 8-byte aligned constants at dst */
void tb_filter_constants(int pasid, int64_t dst, int64_t src, int stride, int count, int kind,
                         int width, int sorted) {
  uint8_t values[16][64];
  uint8_t slot[64];
  int step = (width + 7) & ~7;
  int i;
  for (i = 0; i < count && i < 16; i++) {
    uint8_t raw[64];
    uint64_t pa;
    memset(raw, 0, sizeof(raw));
    if (opw_translate((uint32_t)pasid, (uint64_t)(src + (int64_t)i * stride), &pa))
      opw_image_read(&dut_image, pa, raw, (uint64_t)width);
    normalize_value(kind, width, raw, values[i]);
  }
  constant_width = width;
  if (sorted) qsort(values, (size_t)(count < 16 ? count : 16), sizeof(values[0]), compare_constants);
  for (i = 0; i < count && i < 16; i++) {
    memset(slot, 0, sizeof(slot));
    memcpy(slot, values[i], (size_t)width);
    host_write((uint32_t)pasid, (uint64_t)(dst + (int64_t)i * step), slot, (uint64_t)step);
  }
}

/* =============================================================================
 * Functional coverage events
 * ============================================================================= */

#define COVER_PACKETS 128
#define COVER_EVENTS  4096
#define COVER_RANGES  20

typedef struct {
  uint64_t va;
  uint64_t bytes;
} va_range_t;

/* A packet from its valid fetch to its completion record */
typedef struct {
  int        used;
  int        launched;
  int        queue;
  uint32_t   index;
  uint32_t   pasid;
  int        kind;
  int        op;
  int        join_type;
  int        placement;
  int        key_bytes;
  int        signals;
  int        resume_pass;
  int        chain_reads;
  int        scanned;
  int        scratch_written;
  int        scratch_read;
  int        output_written;
  va_range_t out;
  va_range_t scratch;
  va_range_t input[COVER_RANGES];
  int        inputs;
} cover_packet_t;

static int            cover_on;
static cover_packet_t cover_packets[COVER_PACKETS];
static uint32_t       cover_events[COVER_EVENTS][32];
static int            cover_head;
static int            cover_count;

void tb_cover_enable(int on) { cover_on = on; }

static uint32_t *cover_push(int type) {
  uint32_t *slot;
  if (cover_count == COVER_EVENTS) return NULL;
  slot = cover_events[(cover_head + cover_count++) % COVER_EVENTS];
  memset(slot, 0, 32 * sizeof(uint32_t));
  slot[0] = (uint32_t)type;
  return slot;
}

/* Oldest event as 32 words, word 0 its type; 0 when none is left */
int tb_cover_next(uint32_t *words) {
  if (!cover_count) return 0;
  memcpy(words, cover_events[cover_head], 32 * sizeof(uint32_t));
  cover_head = (cover_head + 1) % COVER_EVENTS;
  cover_count--;
  return 1;
}

static void cover_reset(void) {
  memset(cover_packets, 0, sizeof(cover_packets));
  cover_head = 0;
  cover_count = 0;
}

static int va_read(uint32_t pasid, uint64_t va, uint8_t *dst, uint64_t len) {
  uint64_t pa;
  if (!opw_translate(pasid, va, &pa) || !opw_translate(pasid, va + len - 1, &pa)) {
    memset(dst, 0, (size_t)len);
    return 0;
  }
  while (len) {
    uint64_t chunk = 4096 - va % 4096;
    if (chunk > len) chunk = len;
    opw_translate(pasid, va, &pa);
    opw_image_read(&dut_image, pa, dst, chunk);
    va += chunk;
    dst += chunk;
    len -= chunk;
  }
  return 1;
}

static int in_range(const va_range_t *r, uint64_t va) {
  return r->bytes && va >= r->va && va - r->va < r->bytes;
}

static cover_packet_t *cover_find(int q, uint32_t index) {
  int i;
  for (i = 0; i < COVER_PACKETS; i++)
    if (cover_packets[i].used && cover_packets[i].queue == q && cover_packets[i].index == index)
      return &cover_packets[i];
  return NULL;
}

/* Largest number of build rows that share one normalized, non-null key */
static uint64_t build_duplicates(uint32_t pasid, const uint8_t *desc, const opw_key_t *keys,
                                 int num_keys, int key_bytes) {
  const uint8_t *table = desc + 64;
  uint64_t rows = get_le(table, 8);
  uint64_t rowids = get_le(table + 8, 8);
  uint8_t *all;
  uint64_t kept = 0;
  uint64_t best = 0;
  uint64_t run = 0;
  uint64_t r;
  if (!rows || rows > 200000 || key_bytes <= 0) return 0;
  all = (uint8_t *)malloc((size_t)(rows * (uint64_t)key_bytes));
  for (r = 0; r < rows; r++) {
    uint8_t *out = all + kept * (uint64_t)key_bytes;
    uint64_t x = r;
    int length = 0;
    int has_null = 0;
    int k;
    if (rowids) {
      uint8_t entry[8];
      va_read(pasid, rowids + 8 * r, entry, 8);
      x = get_le(entry, 8);
    }
    for (k = 0; k < num_keys; k++) {
      int c = keys[k].column;
      const uint8_t *column = desc + 128 + 16 * c;
      uint64_t stride = get_le(table + 32 + 4 * c, 2);
      uint8_t value[64];
      int is_null = 0;
      va_read(pasid, get_le(column, 8) + x * stride, value, keys[k].width);
      if (table[35 + 4 * c] & 1) {
        uint8_t bits;
        va_read(pasid, get_le(column + 8, 8) + x / 8, &bits, 1);
        is_null = (bits >> (x % 8)) & 1;
      }
      has_null |= is_null;
      length += opw_encode_key(&keys[k], value, is_null, out + length);
    }
    if (!has_null && length == key_bytes) kept++;
  }
  sort_record_bytes = (uint64_t)key_bytes;
  qsort(all, (size_t)kept, (size_t)key_bytes, compare_records);
  for (r = 0; r < kept; r++) {
    run = r && !memcmp(all + (r - 1) * key_bytes, all + r * key_bytes, (size_t)key_bytes) ? run + 1 : 1;
    if (run > best) best = run;
  }
  free(all);
  return best;
}

/* Input columns and row-ID lists of one table header and its addresses */
static void cover_inputs(cover_packet_t *p, const uint8_t *header, const uint8_t *addresses) {
  uint64_t rows = get_le(header, 8);
  uint64_t rowids = get_le(header + 8, 8);
  int columns = header[16] > 8 ? 8 : header[16];
  int c;
  if (rowids && p->inputs < COVER_RANGES) {
    p->input[p->inputs].va = rowids;
    p->input[p->inputs++].bytes = 8 * rows;
  }
  for (c = 0; c < columns && p->inputs < COVER_RANGES; c++) {
    uint64_t stride = get_le(header + 32 + 4 * c, 2);
    p->input[p->inputs].va = get_le(addresses + 16 * c, 8);
    /* a gather may reach any row, so its columns are taken as open-ended */
    p->input[p->inputs++].bytes = rowids ? (1ull << 40) : rows * stride;
  }
}

static void cover_fetch(int q, uint32_t index, uint32_t pasid, const uint8_t *slot) {
  cover_packet_t *p = NULL;
  uint32_t *event;
  uint8_t desc[512];
  int kind = slot[0];
  int i;
  if (!cover_on || cover_find(q, index)) return;
  for (i = 0; i < COVER_PACKETS && !p; i++)
    if (!cover_packets[i].used) p = &cover_packets[i];
  if (!p) return;
  memset(p, 0, sizeof(*p));
  p->used = 1;
  p->queue = q;
  p->index = index;
  p->pasid = pasid;
  p->kind = kind;
  event = cover_push(COVER_COMMAND);
  if (!event) return;
  event[1] = (uint32_t)q;
  event[2] = (uint32_t)kind;
  event[3] = slot[1] & 1;
  event[4] = (slot[1] >> 1) & 3;
  event[5] = (slot[1] >> 3) & 3;

  if (kind == OPW_PKT_BARRIER_AND || kind == OPW_PKT_BARRIER_OR) {
    for (i = 0; i < 5; i++) p->signals += get_le(slot + 8 + 8 * i, 8) != 0;
    event[12] = (uint32_t)p->signals;
    return;
  }
  if (kind < OPW_PKT_SORT || kind > OPW_PKT_RESUME) return;

  /* Descriptor, keys and filter program */
  va_read(pasid, get_le(slot + 8, 8), desc, 512);
  p->out.va = get_le(slot + 16, 8);
  p->out.bytes = get_le(slot + 24, 8);
  p->scratch.va = get_le(desc + 8, 8);
  p->scratch.bytes = get_le(desc + 16, 8);
  p->op = desc[0];
  p->join_type = desc[1];
  cover_inputs(p, desc + 64, desc + 128);
  if (p->op == OPW_PKT_JOIN) cover_inputs(p, desc + 256, desc + 320);
  if (kind == OPW_PKT_RESUME) {
    uint8_t cont[16];
    va_read(pasid, get_le(slot + 32, 8), cont, 16);
    p->resume_pass = (int)get_le(cont + 8, 4);
  }
  event[6] = (uint32_t)p->op;
  event[7] = desc[4];
  event[9] = desc[1];
  event[11] = desc[5];
  event[13] = (uint32_t)p->resume_pass;
  {
    opw_key_t keys[OPW_MAX_KEYS];
    int num_keys = desc[4] >= 1 && desc[4] <= 4 ? desc[4] : 0;
    int k;
    for (k = 0; k < num_keys; k++) {
      const uint8_t *key = desc + 32 + 8 * k;
      int c = key[0] & 7;
      int nullable = desc[64 + 35 + 4 * c] & 1;
      if (p->op == OPW_PKT_JOIN) nullable |= desc[256 + 35 + 4 * (key[4] & 7)] & 1;
      keys[k].column = (uint8_t)c;
      keys[k].kind = key[1];
      keys[k].width = key[2] > 64 ? 64 : key[2];
      keys[k].descending = key[3] & 1;
      keys[k].nulls_last = (key[3] >> 1) & 1;
      keys[k].nullable = (uint8_t)nullable;
      p->key_bytes += key[2] + nullable;
      event[14 + k] = (uint32_t)(key[1] | (key[3] & 1) << 4 | ((key[3] >> 1) & 1) << 5 | nullable << 6 | 1u << 7);
    }
    event[8] = (uint32_t)p->key_bytes;

    /* Build side on chip, chained on chip or partitioned (section 12.3) */
    if (p->op == OPW_PKT_JOIN && num_keys) {
      int slot_bytes = ((((p->key_bytes + 7) / 8 * 8) + 8) + 15) / 16 * 16;
      uint64_t limit = 2097152ull * 5 / 8 / (uint64_t)(20 + (p->key_bytes <= 8 ? 0 : slot_bytes));
      if (get_le(desc + 64, 8) > limit)
        p->placement = PLACE_PARTITIONED;
      else if (build_duplicates(pasid, desc, keys, num_keys, p->key_bytes) >= 8)
        p->placement = PLACE_CHAIN_ON_CHIP;
      else
        p->placement = PLACE_ON_CHIP;
      event[10] = (uint32_t)p->placement;
    }
  }
  if (desc[5] && desc[5] <= 8) {
    uint8_t program[64];
    va_read(pasid, get_le(desc + 24, 8), program, 64);
    for (i = 0; i < desc[5]; i++) {
      const uint8_t *entry = program + 8 * i;
      event[18 + i] = (uint32_t)(entry[2] | entry[1] << 4 | entry[4] << 8 | 1u << 16);
    }
  }
}

/* Header release: the packet has launched */
static void cover_release(int q, uint32_t index) {
  cover_packet_t *p;
  uint32_t *event;
  int queues = 0;
  int jobs = 0;
  int i;
  if (!cover_on) return;
  p = cover_find(q, index);
  if (!p || p->launched) return;
  p->launched = 1;
  for (i = 0; i < OPW_NUM_QUEUES; i++) {
    int j;
    for (j = 0; j < COVER_PACKETS; j++)
      if (cover_packets[j].used && cover_packets[j].launched && cover_packets[j].queue == i) break;
    queues += j < COVER_PACKETS;
  }
  for (i = 0; i < COVER_PACKETS; i++)
    jobs += cover_packets[i].used && cover_packets[i].launched && cover_packets[i].kind <= OPW_PKT_RESUME;
  event = cover_push(COVER_LAUNCH);
  if (!event) return;
  event[1] = (uint32_t)queues;
  event[2] = (uint32_t)jobs;
}

static void cover_traffic(int write, int id, uint32_t pasid, uint64_t va) {
  int i;
  if (!cover_on) return;
  for (i = 0; i < COVER_PACKETS; i++) {
    cover_packet_t *p = &cover_packets[i];
    int r;
    if (!p->used || p->pasid != pasid) continue;
    if (in_range(&p->scratch, va)) {
      if (write) p->scratch_written = 1;
      else p->scratch_read = 1;
      if (!write && id == 3) p->chain_reads = 1;
    } else if (write && in_range(&p->out, va)) {
      p->output_written = 1;
    } else if (!write && id >= 4) {
      for (r = 0; r < p->inputs; r++)
        if (in_range(&p->input[r], va)) p->scanned = 1;
    }
  }
}

static void cover_error(int client) {
  uint32_t *event;
  if (!cover_on) return;
  event = cover_push(COVER_ERROR);
  if (event) event[1] = (uint32_t)client;
}

static void cover_read_error(int id, uint32_t pasid, uint64_t va) {
  int client = id == 0 ? CLIENT_FETCH : id == 1 ? CLIENT_SIGNAL : id == 2 ? CLIENT_DESCRIPTOR :
               id == 3 ? CLIENT_CHAIN : CLIENT_SCAN;
  int i;
  for (i = 0; i < COVER_PACKETS && client == CLIENT_SCAN; i++)
    if (cover_packets[i].used && cover_packets[i].pasid == pasid &&
        in_range(&cover_packets[i].scratch, va))
      client = CLIENT_REFILL;
  cover_error(client);
}

static void cover_completion(const opw_expect_t *e, int status, uint64_t record_pa) {
  cover_packet_t *p;
  uint32_t *event;
  (void)record_pa;
  if (!cover_on) return;
  p = cover_find(e->queue, e->index);
  event = cover_push(COVER_COMPLETION);
  if (event) {
    event[1] = (uint32_t)e->kind;
    event[2] = (uint32_t)status;
    if (p) {
      event[3] = (uint32_t)p->op;
      event[4] = (uint32_t)p->join_type;
      event[5] = (uint32_t)(p->chain_reads ? PLACE_CHAIN_MEMORY : p->placement);
      event[6] = (uint32_t)p->key_bytes;
      event[8] = (uint32_t)p->resume_pass;
      event[9] = (uint32_t)p->signals;
      event[10] = 1;
    }
    if (status == OPW_ST_SUSPENDED && e->cont_area) {
      uint8_t cont[16];
      va_read(e->pasid, e->cont_area, cont, 16);
      event[7] = (uint32_t)get_le(cont + 8, 4);
    }
  }
  if (p) p->used = 0;
}

/* Every launched packet of an aborted queue, with the phase its traffic shows */
static void cover_abort(int q) {
  int i;
  if (!cover_on) return;
  for (i = 0; i < COVER_PACKETS; i++) {
    cover_packet_t *p = &cover_packets[i];
    uint32_t *event;
    if (!p->used || !p->launched || p->queue != q) continue;
    event = cover_push(COVER_ABORT);
    if (!event) return;
    event[1] = (uint32_t)p->kind;
    event[2] = p->kind >= OPW_PKT_BARRIER_AND ? PHASE_BARRIER :
               p->output_written ? PHASE_OUTPUT : p->scratch_read ? PHASE_SCRATCH_READ :
               p->scratch_written ? PHASE_SCRATCH_WRITE : p->scanned ? PHASE_SCAN : PHASE_SETUP;
  }
}

/* Packets that a reprogrammed queue left fetched or in flight are forgotten */
static void cover_forget_queue(int q) {
  int i;
  for (i = 0; i < COVER_PACKETS; i++)
    if (cover_packets[i].queue == q) cover_packets[i].used = 0;
}
