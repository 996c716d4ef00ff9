/* =============================================================================
 * opw_model.c : Opuwo-DBA transaction-level reference model
 * ============================================================================= */

#include "opw_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* =============================================================================
 * Sparse memory image
 * ============================================================================= */

void opw_image_init(opw_image_t *image) {
  image->buckets = 1u << 16;
  image->bucket = (opw_page_t **)calloc(image->buckets, sizeof(opw_page_t *));
  image->pages = 0;
}

void opw_image_free(opw_image_t *image) {
  size_t b;
  if (!image->bucket) return;
  for (b = 0; b < image->buckets; b++) {
    opw_page_t *page = image->bucket[b];
    while (page) {
      opw_page_t *next = page->next;
      free(page);
      page = next;
    }
  }
  free(image->bucket);
  image->bucket = NULL;
  image->pages = 0;
}

opw_page_t *opw_image_page(opw_image_t *image, uint64_t number, int create) {
  size_t slot = (size_t)((number * 0x9E3779B97F4A7C15ull) >> 48) & (image->buckets - 1);
  opw_page_t *page;
  for (page = image->bucket[slot]; page; page = page->next)
    if (page->number == number) return page;
  if (!create) return NULL;
  page = (opw_page_t *)calloc(1, sizeof(opw_page_t));
  page->number = number;
  page->next = image->bucket[slot];
  image->bucket[slot] = page;
  image->pages++;
  return page;
}

void opw_image_read(opw_image_t *image, uint64_t pa, void *dst, uint64_t len) {
  uint8_t *out = (uint8_t *)dst;
  while (len) {
    uint64_t offset = pa % OPW_PAGE_BYTES;
    uint64_t chunk = OPW_PAGE_BYTES - offset;
    opw_page_t *page = opw_image_page(image, pa / OPW_PAGE_BYTES, 0);
    if (chunk > len) chunk = len;
    if (page)
      memcpy(out, page->data + offset, chunk);
    else
      memset(out, 0, chunk);
    out += chunk;
    pa += chunk;
    len -= chunk;
  }
}

void opw_image_write(opw_image_t *image, uint64_t pa, const void *src, uint64_t len) {
  const uint8_t *in = (const uint8_t *)src;
  while (len) {
    uint64_t offset = pa % OPW_PAGE_BYTES;
    uint64_t chunk = OPW_PAGE_BYTES - offset;
    opw_page_t *page = opw_image_page(image, pa / OPW_PAGE_BYTES, 1);
    if (chunk > len) chunk = len;
    memcpy(page->data + offset, in, chunk);
    in += chunk;
    pa += chunk;
    len -= chunk;
  }
}

void opw_image_copy(opw_image_t *dst, opw_image_t *src) {
  size_t b;
  opw_image_free(dst);
  opw_image_init(dst);
  for (b = 0; b < src->buckets; b++) {
    opw_page_t *page;
    for (page = src->bucket[b]; page; page = page->next)
      memcpy(opw_image_page(dst, page->number, 1)->data, page->data, OPW_PAGE_BYTES);
  }
}

/* =============================================================================
 * Address translation and error ranges
 * ============================================================================= */

typedef struct {
  uint32_t pasid;
  uint64_t va;
  uint64_t bytes;
  uint64_t pa;
} map_entry_t;

typedef struct {
  uint64_t pa;
  uint64_t bytes;
} error_entry_t;

static map_entry_t   *map_table;
static size_t         map_count;
static size_t         map_capacity;
static size_t         map_last;
static error_entry_t  error_table[64];
static size_t         error_count;
static error_entry_t  write_error_table[64];
static size_t         write_error_count;

void opw_map(uint32_t pasid, uint64_t va, uint64_t bytes, uint64_t pa) {
  if (map_count == map_capacity) {
    map_capacity = map_capacity ? 2 * map_capacity : 256;
    map_table = (map_entry_t *)realloc(map_table, map_capacity * sizeof(map_entry_t));
  }
  map_table[map_count].pasid = pasid;
  map_table[map_count].va = va;
  map_table[map_count].bytes = bytes;
  map_table[map_count].pa = pa;
  map_count++;
}

void opw_unmap_all(void) {
  map_count = 0;
  map_last = 0;
}

int opw_translate(uint32_t pasid, uint64_t va, uint64_t *pa) {
  size_t i;
  if (map_last < map_count) {
    map_entry_t *entry = &map_table[map_last];
    if (entry->pasid == pasid && va >= entry->va && va - entry->va < entry->bytes) {
      *pa = entry->pa + (va - entry->va);
      return 1;
    }
  }
  for (i = 0; i < map_count; i++) {
    map_entry_t *entry = &map_table[i];
    if (entry->pasid == pasid && va >= entry->va && va - entry->va < entry->bytes) {
      map_last = i;
      *pa = entry->pa + (va - entry->va);
      return 1;
    }
  }
  return 0;
}

void opw_error_range(uint64_t pa, uint64_t bytes) {
  if (error_count < sizeof(error_table) / sizeof(error_table[0])) {
    error_table[error_count].pa = pa;
    error_table[error_count].bytes = bytes;
    error_count++;
  }
}

void opw_write_error_range(uint64_t pa, uint64_t bytes) {
  if (write_error_count < sizeof(write_error_table) / sizeof(write_error_table[0])) {
    write_error_table[write_error_count].pa = pa;
    write_error_table[write_error_count].bytes = bytes;
    write_error_count++;
  }
}

void opw_error_clear(void) {
  error_count = 0;
  write_error_count = 0;
}

int opw_pa_in_error(uint64_t pa, uint64_t bytes) {
  size_t i;
  for (i = 0; i < error_count; i++)
    if (pa < error_table[i].pa + error_table[i].bytes && error_table[i].pa < pa + bytes) return 1;
  return 0;
}

int opw_pa_write_error(uint64_t pa, uint64_t bytes) {
  size_t i;
  if (opw_pa_in_error(pa, bytes)) return 1;
  for (i = 0; i < write_error_count; i++)
    if (pa < write_error_table[i].pa + write_error_table[i].bytes &&
        write_error_table[i].pa < pa + bytes)
      return 1;
  return 0;
}

/* Every page of the range translates and no byte of it gives an error
 * response, on any access or, with writes set, on writes only */
static int opw_range_clean(uint32_t pasid, uint64_t va, uint64_t bytes, int writes) {
  uint64_t page;
  uint64_t first;
  uint64_t last;
  if (bytes == 0) return 1;
  first = va / OPW_PAGE_BYTES;
  last = (va + bytes - 1) / OPW_PAGE_BYTES;
  for (page = first; page <= last; page++) {
    uint64_t pa;
    uint64_t lo = page == first ? va : page * OPW_PAGE_BYTES;
    uint64_t hi = page == last ? va + bytes : (page + 1) * OPW_PAGE_BYTES;
    if (!opw_translate(pasid, lo, &pa)) return 0;
    if (writes ? opw_pa_write_error(pa, hi - lo) : opw_pa_in_error(pa, hi - lo)) return 0;
  }
  return 1;
}

int opw_range_ok(uint32_t pasid, uint64_t va, uint64_t bytes) {
  return opw_range_clean(pasid, va, bytes, 0);
}

int opw_range_writable(uint32_t pasid, uint64_t va, uint64_t bytes) {
  return opw_range_clean(pasid, va, bytes, 1);
}

/* =============================================================================
 * Virtual access to the model image
 * ============================================================================= */

opw_image_t opw_model_image;

static void vread(uint32_t pasid, uint64_t va, void *dst, uint64_t len) {
  uint8_t *out = (uint8_t *)dst;
  while (len) {
    uint64_t chunk = OPW_PAGE_BYTES - va % OPW_PAGE_BYTES;
    uint64_t pa;
    if (chunk > len) chunk = len;
    if (opw_translate(pasid, va, &pa))
      opw_image_read(&opw_model_image, pa, out, chunk);
    else
      memset(out, 0, chunk);
    out += chunk;
    va += chunk;
    len -= chunk;
  }
}

static void vwrite(uint32_t pasid, uint64_t va, const void *src, uint64_t len) {
  const uint8_t *in = (const uint8_t *)src;
  while (len) {
    uint64_t chunk = OPW_PAGE_BYTES - va % OPW_PAGE_BYTES;
    uint64_t pa;
    if (chunk > len) chunk = len;
    if (opw_translate(pasid, va, &pa)) opw_image_write(&opw_model_image, pa, in, chunk);
    in += chunk;
    va += chunk;
    len -= chunk;
  }
}

static uint64_t get_le(const uint8_t *p, int bytes) {
  uint64_t value = 0;
  int i;
  for (i = bytes - 1; i >= 0; i--) value = (value << 8) | p[i];
  return value;
}

static void put_le(uint8_t *p, uint64_t value, int bytes) {
  int i;
  for (i = 0; i < bytes; i++) {
    p[i] = (uint8_t)value;
    value >>= 8;
  }
}

/* =============================================================================
 * Key normalization
 * ============================================================================= */

int opw_encode_key(const opw_key_t *key, const uint8_t *value, int is_null, uint8_t *out) {
  uint8_t bytes[64];
  int width = key->width;
  int pos = 0;
  int i;

  if (key->nullable) {
    if (key->nulls_last)
      out[pos++] = is_null ? 0x01 : 0x00;
    else
      out[pos++] = is_null ? 0x00 : 0x01;
  }
  if (is_null) {
    memset(out + pos, 0, (size_t)width);
    return pos + width;
  }

  if (key->kind == OPW_KEY_STRING) {
    memcpy(bytes, value, (size_t)width);
  } else {
    uint64_t raw = get_le(value, width);
    if (key->kind == OPW_KEY_SINT) {
      raw ^= 1ull << (8 * width - 1);
    } else if (key->kind == OPW_KEY_FLOAT32) {
      uint32_t f = (uint32_t)raw;
      if ((f & 0x7F800000u) == 0x7F800000u && (f & 0x007FFFFFu)) f = 0x7FC00000u;
      if (f == 0x80000000u) f = 0;
      f = (f & 0x80000000u) ? ~f : (f ^ 0x80000000u);
      raw = f;
    } else if (key->kind == OPW_KEY_FLOAT64) {
      uint64_t d = raw;
      if ((d & 0x7FF0000000000000ull) == 0x7FF0000000000000ull && (d & 0x000FFFFFFFFFFFFFull))
        d = 0x7FF8000000000000ull;
      if (d == 0x8000000000000000ull) d = 0;
      d = (d & 0x8000000000000000ull) ? ~d : (d ^ 0x8000000000000000ull);
      raw = d;
    }
    for (i = 0; i < width; i++) bytes[i] = (uint8_t)(raw >> (8 * (width - 1 - i)));
  }

  if (key->descending)
    for (i = 0; i < width; i++) bytes[i] = (uint8_t)~bytes[i];
  memcpy(out + pos, bytes, (size_t)width);
  return pos + width;
}

/* =============================================================================
 * Stable sort
 * ============================================================================= */

static const uint8_t *sort_keys;
static int            sort_key_bytes;

static int compare_rows(const void *a, const void *b) {
  uint64_t ra = *(const uint64_t *)a;
  uint64_t rb = *(const uint64_t *)b;
  int c = memcmp(sort_keys + ra * (uint64_t)sort_key_bytes, sort_keys + rb * (uint64_t)sort_key_bytes,
                 (size_t)sort_key_bytes);
  if (c) return c;
  return ra < rb ? -1 : ra > rb;
}

void opw_sort_order(const uint8_t *keys, uint64_t n, int key_bytes, uint64_t *order) {
  uint64_t i;
  for (i = 0; i < n; i++) order[i] = i;
  sort_keys = keys;
  sort_key_bytes = key_bytes;
  qsort(order, (size_t)n, sizeof(uint64_t), compare_rows);
}

/* Fold of big-endian key words, then a multiply-xorshift mix */
uint64_t opw_key_hash(const uint8_t *key, int key_bytes) {
  uint64_t x = 0;
  int words = (key_bytes + 7) / 8;
  int j;
  int i;
  for (j = 0; j < words; j++) {
    uint64_t word = 0;
    for (i = 0; i < 8; i++) {
      int b = 8 * j + i;
      word = (word << 8) | (b < key_bytes ? key[b] : 0);
    }
    x = ((x << 5) | (x >> 59)) ^ word;
  }
  x ^= x >> 31;
  x *= 0x9E3779B97F4A7C15ull;
  return x ^ (x >> 29);
}

/* =============================================================================
 * Descriptor decode
 * ============================================================================= */

typedef struct {
  uint64_t rows;
  uint64_t rowid_list;
  int      columns;
  uint16_t stride[OPW_MAX_COLUMNS];
  uint8_t  width[OPW_MAX_COLUMNS];
  uint8_t  has_nulls[OPW_MAX_COLUMNS];
  uint64_t base[OPW_MAX_COLUMNS];
  uint64_t nulls[OPW_MAX_COLUMNS];
  uint8_t  used[OPW_MAX_COLUMNS];
} table_t;

typedef struct {
  int      column;
  int      kind;
  int      op;
  int      negate;
  int      table;
  int      count;
  int      width;
  uint8_t  constant[16][64];
} pred_t;

typedef struct {
  int      op;
  int      join_type;
  int      partition_bits;
  int      partition_mode;
  int      num_keys;
  int      num_predicates;
  int      filter_tree;
  uint64_t scratch_base;
  uint64_t scratch_size;
  uint64_t filter_addr;
  uint8_t  key_column[OPW_MAX_KEYS];
  uint8_t  key_kind[OPW_MAX_KEYS];
  uint8_t  key_width[OPW_MAX_KEYS];
  uint8_t  key_desc[OPW_MAX_KEYS];
  uint8_t  key_nulls_last[OPW_MAX_KEYS];
  uint8_t  key_probe_column[OPW_MAX_KEYS];
  table_t  table[2];
  pred_t   pred[8];
} desc_t;

static void decode_table(const uint8_t *head, const uint8_t *cols, table_t *t) {
  int c;
  memset(t, 0, sizeof(*t));
  t->rows = get_le(head + 0, 8);
  t->rowid_list = get_le(head + 8, 8);
  t->columns = head[16];
  for (c = 0; c < OPW_MAX_COLUMNS; c++) {
    const uint8_t *shape = head + 32 + 4 * c;
    t->stride[c] = (uint16_t)get_le(shape, 2);
    t->width[c] = shape[2];
    t->has_nulls[c] = shape[3] & 1;
    t->base[c] = get_le(cols + 16 * c, 8);
    t->nulls[c] = get_le(cols + 16 * c + 8, 8);
  }
}

static void decode_desc(const uint8_t *raw, desc_t *d) {
  int k;
  memset(d, 0, sizeof(*d));
  d->op = raw[0];
  d->join_type = raw[1];
  d->partition_bits = raw[2];
  d->partition_mode = raw[3];
  d->num_keys = raw[4];
  d->num_predicates = raw[5];
  d->filter_tree = raw[6];
  d->scratch_base = get_le(raw + 8, 8);
  d->scratch_size = get_le(raw + 16, 8);
  d->filter_addr = get_le(raw + 24, 8);
  for (k = 0; k < OPW_MAX_KEYS; k++) {
    const uint8_t *key = raw + 32 + 8 * k;
    d->key_column[k] = key[0];
    d->key_kind[k] = key[1];
    d->key_width[k] = key[2];
    d->key_desc[k] = key[3] & 1;
    d->key_nulls_last[k] = (key[3] >> 1) & 1;
    d->key_probe_column[k] = key[4];
  }
  decode_table(raw + 64, raw + 128, &d->table[0]);
  decode_table(raw + 256, raw + 320, &d->table[1]);
}

static int width_valid(int kind, int width) {
  switch (kind) {
    case OPW_KEY_UINT:
    case OPW_KEY_SINT:    return width == 1 || width == 2 || width == 4 || width == 8;
    case OPW_KEY_FLOAT32: return width == 4;
    case OPW_KEY_FLOAT64: return width == 8;
    case OPW_KEY_STRING:  return width >= 1 && width <= 64;
    default:              return 0;
  }
}

/* Width, stride, alignment and null bitmap of a used column */
static int column_valid(table_t *t, int column, int kind, int width) {
  int align = kind == OPW_KEY_STRING ? 1 : width;
  if (column >= t->columns) return 0;
  if (!width_valid(kind, width)) return 0;
  if (t->width[column] != width) return 0;
  if (t->stride[column] < width) return 0;
  if (t->base[column] % (uint64_t)align) return 0;
  if (t->stride[column] % align) return 0;
  if (t->has_nulls[column] && !t->nulls[column]) return 0;
  t->used[column] = 1;
  return 1;
}

/* Key columns of one side; returns key_bytes, 0 when a key column is invalid */
static int key_layout(desc_t *d, int side, opw_key_t *keys) {
  int total = 0;
  int k;
  for (k = 0; k < d->num_keys && k < OPW_MAX_KEYS; k++) {
    table_t *t = &d->table[side];
    int column = side ? d->key_probe_column[k] : d->key_column[k];
    keys[k].column = (uint8_t)column;
    keys[k].kind = d->key_kind[k];
    keys[k].width = d->key_width[k];
    keys[k].descending = d->key_desc[k];
    keys[k].nulls_last = d->key_nulls_last[k];
    if (!column_valid(t, column, d->key_kind[k], d->key_width[k])) return 0;
    keys[k].nullable = t->has_nulls[column];
    if (d->op == OPW_PKT_JOIN) {
      int other = side ? d->key_column[k] : d->key_probe_column[k];
      if (other < OPW_MAX_COLUMNS && d->table[!side].has_nulls[other]) keys[k].nullable = 1;
    }
    total += keys[k].width + keys[k].nullable;
  }
  return total;
}

static int slot_bytes(int key_bytes) { return (((key_bytes + 7) & ~7) + 8 + 15) & ~15; }

/* Filter program; returns 0 when a check fails, -1 on a memory error */
static int load_filter(uint32_t pasid, desc_t *d) {
  uint8_t entry[64];
  int i;
  if (!d->num_predicates) return 1;
  if (!d->filter_addr || d->filter_addr % 64) return 0;
  if (!opw_range_ok(pasid, d->filter_addr, 64)) return -1;
  vread(pasid, d->filter_addr, entry, 64);
  for (i = 0; i < d->num_predicates; i++) {
    pred_t *p = &d->pred[i];
    const uint8_t *e = entry + 8 * i;
    uint64_t offset = get_le(e + 6, 2);
    int constants;
    int stride;
    int c;
    p->column = e[0];
    p->kind = e[1];
    p->op = e[2];
    p->negate = e[3] & 1;
    p->table = (e[3] >> 1) & 1;
    p->count = e[4];
    if (p->op > 6 || (p->op == 6 && (p->count < 1 || p->count > 16))) return 0;
    if (p->table && d->op != OPW_PKT_JOIN) return 0;
    if (p->column >= d->table[p->table].columns) return 0;
    p->width = d->table[p->table].width[p->column];
    if (!column_valid(&d->table[p->table], p->column, p->kind, p->width)) return 0;
    if (offset % 8 || offset < 64) return 0;
    constants = p->op == 6 ? p->count : p->op == 5 ? 2 : 1;
    stride = (p->width + 7) & ~7;
    if (!opw_range_ok(pasid, d->filter_addr + offset, (uint64_t)(constants * stride))) return -1;
    for (c = 0; c < constants; c++)
      vread(pasid, d->filter_addr + offset + (uint64_t)(c * stride), p->constant[c], (uint64_t)p->width);
    if (p->op == 6)
      for (c = 1; c < constants; c++)
        if (memcmp(p->constant[c - 1], p->constant[c], (size_t)p->width) > 0) return 0;
  }
  return 1;
}

/* Descriptor checks in order; 1 when valid */
static int desc_valid(desc_t *d, int packet_kind, opw_key_t *keys0, int *kb0, opw_key_t *keys1,
                      int *kb1) {
  int k;
  if (d->op != OPW_PKT_SORT && d->op != OPW_PKT_PARTITION && d->op != OPW_PKT_JOIN) return 0;
  if (packet_kind != OPW_PKT_RESUME && d->op != packet_kind) return 0;
  if (d->num_keys < 1 || d->num_keys > OPW_MAX_KEYS) return 0;
  if (d->table[0].columns < 1 || d->table[0].columns > OPW_MAX_COLUMNS) return 0;
  if (d->op == OPW_PKT_JOIN && (d->table[1].columns < 1 || d->table[1].columns > OPW_MAX_COLUMNS))
    return 0;
  for (k = 0; k < d->num_keys; k++)
    if (d->key_kind[k] > OPW_KEY_STRING) return 0;
  *kb0 = key_layout(d, 0, keys0);
  if (!*kb0) return 0;
  if (d->op == OPW_PKT_JOIN) {
    *kb1 = key_layout(d, 1, keys1);
    if (!*kb1) return 0;
    /* the nullable rule is symmetric, so recompute the build side with it */
    *kb0 = key_layout(d, 0, keys0);
  }
  if (d->table[0].rowid_list % 8) return 0;
  if (d->op == OPW_PKT_JOIN && d->table[1].rowid_list % 8) return 0;
  if (*kb0 < 4 || *kb0 > OPW_MAX_KEY) return 0;
  if (d->partition_bits > 10 || d->partition_mode > 1) return 0;
  if (d->join_type > OPW_JOIN_ANTI) return 0;
  if (d->scratch_base % 64) return 0;
  if (d->num_predicates > 8) return 0;
  return 1;
}

/* =============================================================================
 * Table scan and filter
 * ============================================================================= */

typedef struct {
  uint64_t  rows;
  int       key_bytes;
  uint8_t  *keys;     /* surviving rows x key_bytes */
  uint64_t *row_id;
  uint8_t  *has_null; /* a key column of the row is null */
} scan_t;

static int null_bit(uint32_t pasid, const table_t *t, int column, uint64_t row) {
  uint8_t byte;
  if (!t->has_nulls[column]) return 0;
  vread(pasid, t->nulls[column] + row / 8, &byte, 1);
  return (byte >> (row % 8)) & 1;
}

static uint64_t row_index(uint32_t pasid, const table_t *t, uint64_t r) {
  uint8_t raw[8];
  if (!t->rowid_list) return r;
  vread(pasid, t->rowid_list + 8 * r, raw, 8);
  return get_le(raw, 8);
}

/* Every byte the scan reads must be mapped and free of injected errors */
static int scan_ranges_ok(uint32_t pasid, const table_t *t) {
  int c;
  uint64_t r;
  if (t->rows == 0) return 1;
  if (t->rowid_list && !opw_range_ok(pasid, t->rowid_list, 8 * t->rows)) return 0;
  for (c = 0; c < t->columns; c++) {
    if (!t->used[c]) continue;
    if (!t->rowid_list) {
      if (!opw_range_ok(pasid, t->base[c], (t->rows - 1) * t->stride[c] + t->width[c])) return 0;
      if (t->has_nulls[c] && !opw_range_ok(pasid, t->nulls[c], (t->rows + 7) / 8)) return 0;
    } else {
      for (r = 0; r < t->rows; r++) {
        uint64_t id = row_index(pasid, t, r);
        if (!opw_range_ok(pasid, t->base[c] + id * t->stride[c], t->width[c])) return 0;
        if (t->has_nulls[c] && !opw_range_ok(pasid, t->nulls[c] + id / 8, 1)) return 0;
      }
    }
  }
  return 1;
}

static int predicate(uint32_t pasid, const table_t *t, const pred_t *p, uint64_t x) {
  opw_key_t plain;
  uint8_t raw[64];
  uint8_t value[64];
  int result = 0;
  int c;
  if (null_bit(pasid, t, p->column, x)) return 0;
  memset(&plain, 0, sizeof(plain));
  plain.kind = (uint8_t)p->kind;
  plain.width = (uint8_t)p->width;
  vread(pasid, t->base[p->column] + x * t->stride[p->column], raw, (uint64_t)p->width);
  opw_encode_key(&plain, raw, 0, value);
  {
    int c0 = memcmp(value, p->constant[0], (size_t)p->width);
    switch (p->op) {
      case 0: result = c0 == 0; break;
      case 1: result = c0 < 0; break;
      case 2: result = c0 <= 0; break;
      case 3: result = c0 > 0; break;
      case 4: result = c0 >= 0; break;
      case 5: result = c0 >= 0 && memcmp(value, p->constant[1], (size_t)p->width) <= 0; break;
      default:
        for (c = 0; c < p->count; c++)
          if (!memcmp(value, p->constant[c], (size_t)p->width)) result = 1;
        break;
    }
  }
  return result ^ p->negate;
}

/* Tree node value: 0 false, 1 true, 2 absent */
static int combine(int a, int b, int is_or) {
  if (a == 2) return b;
  if (b == 2) return a;
  return is_or ? (a | b) : (a & b);
}

static int row_passes(uint32_t pasid, const desc_t *d, int side, uint64_t x) {
  int leaf[8];
  int node[7];
  int i;
  if (!d->num_predicates) return 1;
  for (i = 0; i < 8; i++)
    leaf[i] = (i < d->num_predicates && d->pred[i].table == side)
                  ? predicate(pasid, &d->table[side], &d->pred[i], x)
                  : 2;
  for (i = 0; i < 4; i++) node[i] = combine(leaf[2 * i], leaf[2 * i + 1], (d->filter_tree >> i) & 1);
  node[4] = combine(node[0], node[1], (d->filter_tree >> 4) & 1);
  node[5] = combine(node[2], node[3], (d->filter_tree >> 5) & 1);
  node[6] = combine(node[4], node[5], (d->filter_tree >> 6) & 1);
  return node[6] != 0;
}

static void scan_table(uint32_t pasid, const desc_t *d, int side, const opw_key_t *keys,
                       int key_bytes, scan_t *s) {
  const table_t *t = &d->table[side];
  uint64_t r;
  uint64_t count = 0;
  s->key_bytes = key_bytes;
  s->keys = (uint8_t *)calloc((size_t)(t->rows ? t->rows : 1), (size_t)key_bytes);
  s->row_id = (uint64_t *)calloc((size_t)(t->rows ? t->rows : 1), sizeof(uint64_t));
  s->has_null = (uint8_t *)calloc((size_t)(t->rows ? t->rows : 1), 1);
  for (r = 0; r < t->rows; r++) {
    uint64_t x = row_index(pasid, t, r);
    uint8_t *out = s->keys + count * (uint64_t)key_bytes;
    int k;
    if (!row_passes(pasid, d, side, x)) continue;
    s->row_id[count] = x;
    for (k = 0; k < d->num_keys; k++) {
      uint8_t value[64];
      int column = keys[k].column;
      int is_null = null_bit(pasid, t, column, x);
      vread(pasid, t->base[column] + x * t->stride[column], value, keys[k].width);
      out += opw_encode_key(&keys[k], value, is_null, out);
      if (is_null) s->has_null[count] = 1;
    }
    count++;
  }
  s->rows = count;
}

static void scan_free(scan_t *s) {
  free(s->keys);
  free(s->row_id);
  free(s->has_null);
}

/* =============================================================================
 * Jobs
 * ============================================================================= */

#define MAX_MODEL_JOBS 256
#define MAX_REMAINDERS 64

typedef struct {
  int          used;
  int          resolved;
  int          barrier_bit;
  int          has_unaborted;
  opw_expect_t unaborted;
  uint64_t     cmpl_addr;
  uint64_t     desc_addr;
  uint64_t     signal_addr[5];
  opw_expect_t e;
  uint8_t     *out;
  uint64_t     out_len;
  uint8_t      cont[OPW_CONT_BYTES];
  int          has_cont;
  int          release_failed;
} mjob_t;

typedef struct {
  int      state;
  int      error;
  uint64_t base;
  int      size_log2;
  uint32_t pasid;
  uint64_t rdidx_addr;
  uint32_t wr;
  uint32_t rd;
  uint32_t held;
  int      inflight;
  int      barrier_job;
  int      release_failed;
  uint32_t release_index;
} mqueue_t;

/* Unordered records still owed by a suspended job, by continuation address */
typedef struct {
  int      used;
  uint32_t pasid;
  uint64_t cont_addr;
  uint8_t *data;
  uint64_t len;
} remainder_t;

#define MAX_LOG_ENTRIES 64

static mqueue_t    queues[OPW_NUM_QUEUES];
static mjob_t      jobs[MAX_MODEL_JOBS];
static remainder_t remainders[MAX_REMAINDERS];
static opw_log_t   log_entries[MAX_LOG_ENTRIES];
static int         log_count;
static int         model_ready;
int                opw_model_verbose;

static void queue_error(int q, int code);
static int  own_error(int status);
static int  barrier_outcome(const mjob_t *job);

static void clear_remainders(void) {
  int i;
  for (i = 0; i < MAX_REMAINDERS; i++) {
    free(remainders[i].data);
    memset(&remainders[i], 0, sizeof(remainders[i]));
  }
}

void opw_model_init(void) {
  int q;
  if (model_ready) {
    opw_model_block_reset();
    opw_image_free(&opw_model_image);
  }
  opw_image_init(&opw_model_image);
  for (q = 0; q < OPW_NUM_QUEUES; q++) {
    memset(&queues[q], 0, sizeof(queues[q]));
    queues[q].barrier_job = -1;
  }
  memset(jobs, 0, sizeof(jobs));
  clear_remainders();
  log_count = 0;
  model_ready = 1;
}

void opw_model_block_reset(void) {
  int q;
  int j;
  for (j = 0; j < MAX_MODEL_JOBS; j++) {
    free(jobs[j].out);
    memset(&jobs[j], 0, sizeof(jobs[j]));
  }
  for (q = 0; q < OPW_NUM_QUEUES; q++) {
    memset(&queues[q], 0, sizeof(queues[q]));
    queues[q].barrier_job = -1;
  }
  log_count = 0;
}

void opw_model_queue_config(int q, uint64_t base, int size_log2, uint32_t pasid,
                            uint64_t rdidx_addr, uint32_t rd_index) {
  queues[q].base = base & ~63ull;
  queues[q].size_log2 = size_log2;
  queues[q].pasid = pasid;
  queues[q].rdidx_addr = rdidx_addr & ~3ull;
  queues[q].rd = rd_index;
}

void opw_model_queue_enable(int q, int enable) {
  if (enable) {
    if (queues[q].state != OPW_Q_DISABLED) return;
    queues[q].state = OPW_Q_ACTIVE;
    queues[q].error = 0;
    queues[q].held = 0;
    queues[q].release_failed = 0;
    queues[q].wr = queues[q].rd;
  } else if (!queues[q].inflight) {
    queues[q].state = OPW_Q_DISABLED;
    queues[q].error = 0;
    queues[q].release_failed = 0;
  }
}

/* RD_INDEX, which stops at a packet whose header release failed */
static uint32_t read_index(const mqueue_t *mq) {
  return mq->release_failed ? mq->release_index : mq->rd;
}

void opw_model_doorbell(int q, uint32_t index) {
  mqueue_t *mq = &queues[q];
  uint32_t n = 1u << mq->size_log2;
  if (mq->state != OPW_Q_ACTIVE) return;
  if ((int32_t)(index - mq->wr) <= 0) return;
  if ((uint32_t)(index - read_index(mq)) > n) {
    queue_error(q, OPW_ST_BAD_DOORBELL);
    return;
  }
  mq->wr = index;
}

static int alloc_job(void) {
  int j;
  for (j = 0; j < MAX_MODEL_JOBS; j++)
    if (!jobs[j].used) {
      memset(&jobs[j], 0, sizeof(jobs[j]));
      jobs[j].used = 1;
      return j;
    }
  fprintf(stderr, "opw_model: job table overflow\n");
  abort();
  return -1;
}

static void set_error(mjob_t *job, int status) {
  job->e.status = status;
  job->e.signal = -(int64_t)status;
  job->e.check_data = 0;
  job->e.rows = 0;
  job->e.bytes = 0;
  job->e.required = 0;
  job->e.cont_addr = 0;
  job->has_cont = 0;
}

/* End every job and barrier of a queue that has not completed */
static void end_queue_jobs(int q, int status) {
  int j;
  for (j = 0; j < MAX_MODEL_JOBS; j++) {
    mjob_t *job = &jobs[j];
    if (!job->used || job->e.queue != q) continue;
    if (job->resolved && job->e.status != OPW_ST_OK && job->e.status != OPW_ST_SUSPENDED) continue;

    /* A job whose record the design had already issued keeps its outcome */
    if (job->resolved) {
      job->unaborted = job->e;
      job->has_unaborted = 1;
    }

    /* A barrier that failed on signals already in memory may have put its
       queue into the error state before the abort took effect */
    if (!job->resolved && status == OPW_ST_ABORTED && job->e.kind >= OPW_PKT_BARRIER_AND) {
      int outcome = barrier_outcome(job);
      if (outcome > OPW_ST_OK) {
        job->unaborted = job->e;
        job->has_unaborted = 1;
        job->unaborted.status = outcome;
        job->unaborted.signal = -(int64_t)outcome;
      }
    }
    job->resolved = 1;
    set_error(job, status);
  }
}

static void queue_error(int q, int code) {
  mqueue_t *mq = &queues[q];
  if (mq->state == OPW_Q_ERROR) return;
  mq->state = OPW_Q_ERROR;
  mq->error = code;
  end_queue_jobs(q, code == OPW_ST_ABORTED ? OPW_ST_ABORTED : OPW_ST_QUEUE_ERROR);
  if (opw_model_verbose) printf("opw_model: queue %d error %d\n", q, code);
}

void opw_model_abort(int q) {
  if (queues[q].state != OPW_Q_ACTIVE) return;
  queue_error(q, OPW_ST_ABORTED);
}

/* =============================================================================
 * Command execution
 * ============================================================================= */

static void write_continuation(mjob_t *job, uint64_t emitted, int pass) {
  job->has_cont = 1;
  memset(job->cont, 0, sizeof(job->cont));
  put_le(job->cont + 0, OPW_CONT_MAGIC, 4);
  put_le(job->cont + 4, (uint64_t)job->e.origin_queue, 4);
  put_le(job->cont + 8, (uint64_t)pass, 4);
  put_le(job->cont + 16, emitted, 8);
}

/*
 * Emit records [skip, total) into the output region and suspend when it fills.
 * For unordered output the expected data keeps every owed record, because any
 * subset of them may land in a region that fills.
 */
static void emit_records(mjob_t *job, const uint8_t *records, uint64_t total, uint64_t record_bytes,
                         uint64_t skip, int pass) {
  uint64_t fits = record_bytes ? job->e.out_limit / record_bytes : 0;
  uint64_t remaining = total > skip ? total - skip : 0;
  uint64_t count = remaining < fits ? remaining : fits;
  uint64_t keep = job->e.unordered ? remaining : count;
  job->e.record_bytes = record_bytes;
  job->e.emitted_before = skip;
  job->out_len = keep * record_bytes;
  job->out = (uint8_t *)malloc((size_t)(job->out_len ? job->out_len : 1));
  if (keep) memcpy(job->out, records + skip * record_bytes, (size_t)job->out_len);
  job->e.rows = count;
  job->e.bytes = count * record_bytes;
  if (count < remaining) {
    job->e.status = OPW_ST_SUSPENDED;
    job->e.signal = 2;
    write_continuation(job, skip + count, pass);
  }
}

/*
 * Run length of the last merge pass, 0 when the sort has none. A table of more
 * than one run before filtering is merged even when one run survives.
 */
static uint64_t last_pass_run(uint64_t table_rows, uint64_t rows, uint64_t run_records) {
  uint64_t length = run_records;
  if (table_rows <= run_records) return 0;
  while ((rows + length - 1) / length > OPW_MAX_LEAVES) length *= OPW_MAX_LEAVES;
  return length;
}

/*
 * Records of a SORT still to be emitted, in output order, for a last merge
 * pass that starts run i at record start[i]
 */
static void merge_remainder(const uint8_t *records, const uint64_t *order, uint64_t rows,
                           uint64_t record_bytes, uint64_t run_length, const uint64_t *start,
                           uint64_t *run_of, uint8_t *out) {
  uint64_t seen[OPW_MAX_LEAVES] = {0};
  uint64_t kept = 0;
  uint64_t i;
  for (i = 0; i < rows; i++) {
    uint64_t run = order[i] / run_length;
    if (seen[run]++ < start[run]) continue;
    memcpy(out + kept * record_bytes, records + i * record_bytes, (size_t)record_bytes);
    run_of[kept++] = run;
  }
}

static void run_sort(mjob_t *job, desc_t *d, const opw_key_t *keys, int kb, uint64_t skip,
                     const uint8_t *cont) {
  uint32_t pasid = job->e.pasid;
  scan_t s;
  uint64_t *order;
  uint8_t *records;
  uint64_t n_rows = d->table[0].rows;
  int slot = slot_bytes(kb);
  uint64_t blocks = 524288u / (1024u * (unsigned)slot);
  uint64_t run_records;
  uint64_t runs;
  uint64_t required;
  uint64_t record_bytes = (uint64_t)kb + 8;
  uint64_t run_length;
  uint64_t leaves;
  uint64_t leaf_count;
  int positional;
  uint64_t start[OPW_MAX_LEAVES] = {0};
  uint64_t *run_of = NULL;
  uint64_t i;

  if (blocks > 32) blocks = 32;
  run_records = 1024 * blocks;
  runs = (n_rows + run_records - 1) / run_records;
  required = runs <= 1 ? 0 : runs <= 32 ? n_rows * slot : 2 * n_rows * slot;
  if (d->scratch_size < required) {
    set_error(job, OPW_ST_SCRATCH_OVERFLOW);
    return;
  }
  if (!scan_ranges_ok(pasid, &d->table[0]) ||
      (required && !opw_range_ok(pasid, d->scratch_base, required))) {
    set_error(job, OPW_ST_MEMORY_ERROR);
    return;
  }

  scan_table(pasid, d, 0, keys, kb, &s);
  order = (uint64_t *)malloc((size_t)(s.rows ? s.rows : 1) * sizeof(uint64_t));
  opw_sort_order(s.keys, s.rows, kb, order);
  records = (uint8_t *)malloc((size_t)((s.rows ? s.rows : 1) * record_bytes));
  for (i = 0; i < s.rows; i++) {
    memcpy(records + i * record_bytes, s.keys + order[i] * (uint64_t)kb, (size_t)kb);
    put_le(records + i * record_bytes + kb, s.row_id[order[i]], 8);
  }
  run_length = last_pass_run(n_rows, s.rows, run_records);
  leaves = run_length ? (s.rows + run_length - 1) / run_length : 0;
  positional = cont && get_le(cont + 8, 4) == 1;
  leaf_count = positional ? get_le(cont + 48, 4) : 0;

  /* Continuation check of a resumed last merge pass */
  if (positional) {
    uint64_t sum = 0;
    int ok = leaves && leaf_count == leaves;
    for (i = 0; ok && i < leaf_count; i++) {
      uint64_t length = i + 1 < leaves ? run_length : s.rows - i * run_length;
      start[i] = get_le(cont + 64 + 8 * i, 8);
      if (start[i] > length) ok = 0;
      sum += start[i];
    }
    if (!ok || sum != skip) {
      set_error(job, OPW_ST_INVALID_DESCRIPTOR);
      job->e.origin_queue = -1;
      free(records);
      free(order);
      scan_free(&s);
      return;
    }
  } else if (leaves) {
    for (i = 0; i < skip && i < s.rows; i++) start[order[i] / run_length]++;
  }

  /* Records still owed, placed after the emitted ones */
  if (leaves) {
    uint8_t *owed = (uint8_t *)malloc((size_t)((s.rows ? s.rows : 1) * record_bytes));
    run_of = (uint64_t *)malloc((size_t)(s.rows ? s.rows : 1) * sizeof(uint64_t));
    merge_remainder(records, order, s.rows, record_bytes, run_length, start, run_of,
                    owed + skip * record_bytes);
    free(records);
    records = owed;
  }
  emit_records(job, records, s.rows, record_bytes, skip, leaves ? 1 : 0);

  /* Leaf positions of a suspended merge pass */
  job->e.pass_kind = leaves ? 1 : 0;
  if (job->has_cont && leaves) {
    job->e.leaf_count = (int)leaves;
    for (i = 0; i < job->e.rows; i++) start[run_of[i]]++;
    put_le(job->cont + 48, leaves, 4);
    for (i = 0; i < leaves; i++) {
      job->e.leaf_pos[i] = start[i];
      put_le(job->cont + 64 + 8 * i, start[i], 8);
    }
  }
  free(run_of);
  job->e.table_rows = s.rows;
  job->e.sorted_scan = !d->table[0].rowid_list && !d->num_predicates && skip == 0 &&
                       job->e.status == OPW_ST_OK;
  free(records);
  free(order);
  scan_free(&s);
}

static void run_partition(mjob_t *job, desc_t *d, const opw_key_t *keys, int kb) {
  uint32_t pasid = job->e.pasid;
  scan_t s;
  int slot = slot_bytes(kb);
  uint64_t parts = 1ull << d->partition_bits;
  uint64_t header = (16 * parts + 63) & ~63ull;
  uint64_t *count;
  uint64_t *offset;
  uint64_t *cursor;
  uint64_t *part_of;
  uint64_t total;
  uint64_t i;
  uint64_t p;

  if (!scan_ranges_ok(pasid, &d->table[0])) {
    set_error(job, OPW_ST_MEMORY_ERROR);
    return;
  }
  scan_table(pasid, d, 0, keys, kb, &s);
  count = (uint64_t *)calloc((size_t)parts, sizeof(uint64_t));
  offset = (uint64_t *)calloc((size_t)parts, sizeof(uint64_t));
  cursor = (uint64_t *)calloc((size_t)parts, sizeof(uint64_t));
  part_of = (uint64_t *)calloc((size_t)(s.rows ? s.rows : 1), sizeof(uint64_t));
  for (i = 0; i < s.rows; i++) {
    const uint8_t *key = s.keys + i * (uint64_t)kb;
    uint64_t bits = 0;
    if (d->partition_bits && d->partition_mode == 0)
      bits = (((uint64_t)key[0] << 8) | key[1]) >> (16 - d->partition_bits);
    else if (d->partition_bits)
      bits = opw_key_hash(key, kb) >> (64 - d->partition_bits);
    part_of[i] = bits;
    count[bits]++;
  }
  total = header;
  for (p = 0; p < parts; p++) {
    offset[p] = total;
    total += (count[p] * (uint64_t)slot + 63) & ~63ull;
  }
  job->e.record_bytes = (uint64_t)slot;

  if (total > job->e.out_limit) {
    job->e.status = OPW_ST_SUSPENDED;
    job->e.signal = 2;
    job->e.required = total;
    write_continuation(job, 0, 2);
    job->out = (uint8_t *)malloc(1);
    job->out_len = 0;
  } else {
    /* Gaps between partitions are not written, so start from the memory as it is */
    uint8_t *image = (uint8_t *)malloc((size_t)total);
    vread(pasid, job->e.out_base, image, total);
    memset(image, 0, (size_t)(16 * parts));
    for (p = 0; p < parts; p++) {
      put_le(image + 8 * p, count[p], 8);
      put_le(image + 8 * parts + 8 * p, offset[p], 8);
      cursor[p] = offset[p];
    }
    for (i = 0; i < s.rows; i++) {
      uint8_t *rec = image + cursor[part_of[i]];
      memset(rec, 0, (size_t)slot);
      memcpy(rec, s.keys + i * (uint64_t)kb, (size_t)kb);
      put_le(rec + slot - 8, s.row_id[i], 8);
      cursor[part_of[i]] += (uint64_t)slot;
    }
    job->out = image;
    job->out_len = total;
    job->e.rows = s.rows;
    job->e.bytes = total;
  }
  free(count);
  free(offset);
  free(cursor);
  free(part_of);
  scan_free(&s);
}

static uint8_t *join_records(const desc_t *d, const scan_t *build, const scan_t *probe, int kb,
                             uint64_t record_bytes, uint64_t *count_out) {
  int type = d->join_type;
  uint64_t *order = (uint64_t *)malloc((size_t)(build->rows ? build->rows : 1) * sizeof(uint64_t));
  uint8_t *matched = (uint8_t *)calloc((size_t)(build->rows ? build->rows : 1), 1);
  uint8_t *records = NULL;
  uint64_t count = 0;
  uint64_t capacity = 0;
  uint64_t i;

#define JOIN_EMIT(probe_id, build_id)                                                    \
  do {                                                                                   \
    if (count == capacity) {                                                             \
      capacity = capacity ? 2 * capacity : 1024;                                         \
      records = (uint8_t *)realloc(records, (size_t)(capacity * record_bytes));          \
    }                                                                                    \
    put_le(records + count * record_bytes, (probe_id), 8);                               \
    if (record_bytes == 16) put_le(records + count * record_bytes + 8, (build_id), 8);   \
    count++;                                                                             \
  } while (0)

  opw_sort_order(build->keys, build->rows, kb, order);
  for (i = 0; i < probe->rows; i++) {
    const uint8_t *key = probe->keys + i * (uint64_t)kb;
    uint64_t lo = 0;
    uint64_t hi = build->rows;
    uint64_t matches = 0;
    if (!probe->has_null[i]) {
      while (lo < hi) {
        uint64_t mid = (lo + hi) / 2;
        if (memcmp(build->keys + order[mid] * (uint64_t)kb, key, (size_t)kb) < 0)
          lo = mid + 1;
        else
          hi = mid;
      }
      for (hi = lo; hi < build->rows &&
                    !memcmp(build->keys + order[hi] * (uint64_t)kb, key, (size_t)kb);
           hi++) {
        if (build->has_null[order[hi]]) continue;
        matches++;
        matched[order[hi]] = 1;
        if (type == OPW_JOIN_INNER || type == OPW_JOIN_LEFT || type == OPW_JOIN_RIGHT)
          JOIN_EMIT(probe->row_id[i], build->row_id[order[hi]]);
      }
    }
    if (type == OPW_JOIN_LEFT && !matches) JOIN_EMIT(probe->row_id[i], ~0ull);
    if (type == OPW_JOIN_SEMI && matches) JOIN_EMIT(probe->row_id[i], 0);
    if (type == OPW_JOIN_ANTI && !matches) JOIN_EMIT(probe->row_id[i], 0);
  }
  if (type == OPW_JOIN_RIGHT)
    for (i = 0; i < build->rows; i++)
      if (!matched[i]) JOIN_EMIT(~0ull, build->row_id[i]);
#undef JOIN_EMIT

  free(matched);
  free(order);
  *count_out = count;
  return records;
}

static remainder_t *find_remainder(uint32_t pasid, uint64_t cont_addr) {
  int i;
  for (i = 0; i < MAX_REMAINDERS; i++)
    if (remainders[i].used && remainders[i].pasid == pasid && remainders[i].cont_addr == cont_addr)
      return &remainders[i];
  return NULL;
}

static void run_join(mjob_t *job, desc_t *d, const opw_key_t *build_keys, const opw_key_t *probe_keys,
                     int kb, uint64_t skip, uint64_t cont_addr, const uint8_t *cont) {
  uint32_t pasid = job->e.pasid;
  scan_t build;
  scan_t probe;
  uint64_t record_bytes = (d->join_type == OPW_JOIN_SEMI || d->join_type == OPW_JOIN_ANTI) ? 8 : 16;
  uint64_t spm_bytes = 2097152;
  uint64_t slot = (uint64_t)slot_bytes(kb);
  uint64_t capacity = spm_bytes * 5 / 8 / (20 + (kb <= 8 ? 0 : slot));
  uint64_t nb = d->table[0].rows;
  uint64_t np = d->table[1].rows;
  uint64_t chain = slot < 24 ? 24 : slot; /* three tuples a 64-byte chain line */
  uint64_t required = nb <= capacity ? nb * slot : 2 * (nb + np) * slot + nb * chain;
  uint8_t *records;
  uint64_t count;
  remainder_t *owed;

  if (d->scratch_size < required) {
    set_error(job, OPW_ST_SCRATCH_OVERFLOW);
    return;
  }

  /* Pass kind of a JOIN continuation, the other rules are not modelled */
  if (cont) {
    uint64_t pass_kind = get_le(cont + 8, 4);
    if (pass_kind != 2 && !(pass_kind == 3 && d->join_type == OPW_JOIN_RIGHT)) {
      set_error(job, OPW_ST_INVALID_DESCRIPTOR);
      job->e.origin_queue = -1;
      return;
    }
  }
  if (!scan_ranges_ok(pasid, &d->table[0]) || !scan_ranges_ok(pasid, &d->table[1])) {
    set_error(job, OPW_ST_MEMORY_ERROR);
    return;
  }

  /* Only a partitioned join is sure to touch its scratch region. An on-chip
     build may never spill there, so tests inject no scratch error into one. */
  if (nb > capacity && !opw_range_ok(pasid, d->scratch_base, required)) {
    set_error(job, OPW_ST_MEMORY_ERROR);
    return;
  }
  scan_table(pasid, d, 0, build_keys, kb, &build);
  scan_table(pasid, d, 1, probe_keys, kb, &probe);
  records = join_records(d, &build, &probe, kb, record_bytes, &count);
  job->e.unordered = 1;
  owed = skip ? find_remainder(pasid, cont_addr) : NULL;
  if (owed)
    emit_records(job, owed->data, owed->len / record_bytes, record_bytes, 0, 3);
  else
    emit_records(job, records, count, record_bytes, skip, 3);
  job->e.emitted_before = skip;
  if (job->has_cont) put_le(job->cont + 16, skip + job->e.rows, 8);
  free(records);
  scan_free(&build);
  scan_free(&probe);
}

static void run_command(mjob_t *job, const uint8_t *packet) {
  uint32_t pasid = job->e.pasid;
  uint64_t desc_addr = get_le(packet + 8, 8);
  uint64_t cont_addr = get_le(packet + 32, 8);
  opw_key_t keys0[OPW_MAX_KEYS];
  opw_key_t keys1[OPW_MAX_KEYS];
  int kb0 = 0;
  int kb1 = 0;
  uint8_t raw[512];
  uint8_t cont[OPW_CONT_BYTES];
  desc_t d;
  uint64_t skip = 0;
  int filter;

  job->e.out_base = get_le(packet + 16, 8);
  job->e.out_limit = get_le(packet + 24, 8);
  job->e.cont_addr = 0;
  job->e.check_data = 1;
  job->e.status = OPW_ST_OK;
  job->e.signal = 0;
  job->e.origin_queue = job->e.kind == OPW_PKT_RESUME ? -1 : job->e.queue;
  job->desc_addr = desc_addr;

  if (desc_addr % 64 || job->e.out_base % 64 || cont_addr % 64) {
    set_error(job, OPW_ST_INVALID_DESCRIPTOR);
    return;
  }
  if (!opw_range_ok(pasid, desc_addr, 512) ||
      (job->e.kind == OPW_PKT_RESUME && !opw_range_ok(pasid, cont_addr, OPW_CONT_BYTES))) {
    set_error(job, OPW_ST_MEMORY_ERROR);
    return;
  }
  vread(pasid, desc_addr, raw, sizeof(raw));
  decode_desc(raw, &d);
  job->e.scratch_base = d.scratch_base;
  job->e.scratch_size = d.scratch_size;
  job->e.cont_area = cont_addr;
  if (!desc_valid(&d, job->e.kind, keys0, &kb0, keys1, &kb1)) {
    set_error(job, OPW_ST_INVALID_DESCRIPTOR);
    return;
  }
  filter = load_filter(pasid, &d);
  if (filter <= 0) {
    set_error(job, filter < 0 ? OPW_ST_MEMORY_ERROR : OPW_ST_INVALID_DESCRIPTOR);
    return;
  }
  if (job->e.kind == OPW_PKT_RESUME) {
    vread(pasid, cont_addr, cont, sizeof(cont));
    if (get_le(cont, 4) != OPW_CONT_MAGIC || get_le(cont + 4, 4) >= OPW_NUM_QUEUES) {
      set_error(job, OPW_ST_INVALID_DESCRIPTOR);
      return;
    }
    job->e.origin_queue = (int)get_le(cont + 4, 4);
    skip = get_le(cont + 16, 8);
  }

  if (d.op == OPW_PKT_SORT)
    run_sort(job, &d, keys0, kb0, skip, job->e.kind == OPW_PKT_RESUME ? cont : NULL);
  else if (d.op == OPW_PKT_PARTITION)
    run_partition(job, &d, keys0, kb0);
  else
    run_join(job, &d, keys0, keys1, kb0, skip, cont_addr,
             job->e.kind == OPW_PKT_RESUME ? cont : NULL);
  if (!job->out) job->out = (uint8_t *)malloc(1);

  if (job->e.check_data && job->e.bytes &&
      !opw_range_writable(pasid, job->e.out_base, job->e.bytes))
    set_error(job, OPW_ST_MEMORY_ERROR);
  if (job->has_cont) {
    if (!opw_range_writable(pasid, cont_addr, 512))
      set_error(job, OPW_ST_MEMORY_ERROR);
    else
      job->e.cont_addr = cont_addr;
  }
}

/* Outcome of a barrier on the signals in memory now, -1 while it waits */
static int barrier_outcome(const mjob_t *job) {
  int any_zero = 0;
  int all_zero = 1;
  int present = 0;
  int i;
  for (i = 0; i < 5; i++)
    if (job->signal_addr[i] && !opw_range_ok(job->e.pasid, job->signal_addr[i], 8))
      return OPW_ST_MEMORY_ERROR;
  for (i = 0; i < 5; i++) {
    uint8_t raw[8];
    int64_t value;
    if (!job->signal_addr[i]) continue;
    present = 1;
    vread(job->e.pasid, job->signal_addr[i], raw, 8);
    value = (int64_t)get_le(raw, 8);
    if (value < 0) return OPW_ST_BARRIER_FAILED;
    if (value == 0)
      any_zero = 1;
    else
      all_zero = 0;
  }
  if (!present || (job->e.kind == OPW_PKT_BARRIER_AND ? all_zero : any_zero)) return OPW_ST_OK;
  return -1;
}

/* Returns 1 when the barrier has an outcome */
static int evaluate_barrier(mjob_t *job) {
  int outcome = barrier_outcome(job);
  if (outcome < 0) return 0;
  job->resolved = 1;
  if (outcome == OPW_ST_OK) {
    job->e.status = OPW_ST_OK;
    job->e.signal = 0;
    return 1;
  }
  set_error(job, outcome);
  queue_error(job->e.queue, outcome);
  set_error(job, outcome);
  return 1;
}

static int slot_malformed(const uint8_t *slot, int kind) {
  int i;
  if (kind < OPW_PKT_SORT || kind > OPW_PKT_BARRIER_OR) return 1;
  if (kind >= OPW_PKT_BARRIER_AND) {
    for (i = 0; i < 5; i++)
      if (get_le(slot + 8 + 8 * i, 8) % 64) return 1;
    return get_le(slot + 48, 8) % 64 != 0;
  }
  return get_le(slot + 40, 8) % 64 != 0;
}

/* Try to launch the next packet of a queue; returns 1 on progress */
static int queue_step(int q) {
  mqueue_t *mq = &queues[q];
  uint32_t n = 1u << mq->size_log2;
  uint64_t slot_addr = mq->base + 64ull * (mq->rd & (n - 1));
  uint8_t slot[64];
  uint8_t zero[2] = {0, 0};
  uint8_t index_bytes[4];
  int kind;
  int barrier_bit;
  int j;
  mjob_t *job;

  if (mq->state != OPW_Q_ACTIVE) return 0;
  if (mq->barrier_job >= 0) {
    mjob_t *waiting = &jobs[mq->barrier_job];
    if (!waiting->resolved && !evaluate_barrier(waiting)) return 0;
    mq->barrier_job = -1;
    if (mq->state != OPW_Q_ACTIVE) return 1;
  }
  if (mq->rd == mq->wr) return 0;

  if (!opw_range_ok(mq->pasid, slot_addr, 64)) {
    queue_error(q, OPW_ST_MEMORY_ERROR);
    return 1;
  }
  vread(mq->pasid, slot_addr, slot, 64);
  kind = slot[0];
  barrier_bit = slot[1] & 1;
  if (kind == OPW_PKT_INVALID) return 0;
  if (slot_malformed(slot, kind)) {
    queue_error(q, OPW_ST_MALFORMED_PACKET);
    return 1;
  }
  /* The job-table limit is not modelled. When an entry frees, the design may
     launch the next packet of any queue, so the model launches every packet as
     soon as its queue allows and leaves the order across queues free. */
  if (barrier_bit && (mq->inflight || (int32_t)mq->held > 0)) return 0;

  j = alloc_job();
  job = &jobs[j];
  job->barrier_bit = barrier_bit;
  job->e.queue = q;
  job->e.index = mq->rd;
  job->e.kind = kind;
  job->e.origin_queue = q;
  job->e.pasid = mq->pasid;
  mq->inflight++;

  if (kind >= OPW_PKT_BARRIER_AND) {
    int i;
    for (i = 0; i < 5; i++) job->signal_addr[i] = get_le(slot + 8 + 8 * i, 8);
    job->cmpl_addr = get_le(slot + 48, 8);
    job->out = (uint8_t *)malloc(1);
    mq->barrier_job = j;
  } else {
    job->cmpl_addr = get_le(slot + 40, 8);
    run_command(job, slot);
    job->resolved = 1;
  }
  if (opw_model_verbose)
    printf("opw_model: launch queue %d index %u kind %d status %d rows %llu\n", q, mq->rd, kind,
           job->e.status, (unsigned long long)job->e.rows);

  /* Header release, then the read index */
  if (opw_range_writable(mq->pasid, slot_addr, 2)) {
    vwrite(mq->pasid, slot_addr, zero, 2);
  } else {
    job->release_failed = 1;
    if (!mq->release_failed) mq->release_index = mq->rd;
    mq->release_failed = 1;
  }
  mq->rd++;

  /* A failed release keeps its header, and no read-index write passes it */
  if (!mq->release_failed) {
    put_le(index_bytes, mq->rd, 4);
    vwrite(mq->pasid, mq->rdidx_addr, index_bytes, 4);
  }

  if (mq->barrier_job == j && evaluate_barrier(job)) mq->barrier_job = -1;
  return 1;
}

void opw_model_step(void) {
  int progress = 1;
  while (progress) {
    int q;
    progress = 0;
    for (q = 0; q < OPW_NUM_QUEUES; q++) progress |= queue_step(q);
  }
}

/* =============================================================================
 * Queries and commit
 * ============================================================================= */

int opw_model_queue_state(int q) { return queues[q].state; }
int opw_model_queue_error(int q) { return queues[q].error; }
uint32_t opw_model_queue_held(int q) { return queues[q].held; }
int opw_model_queue_inflight(int q) { return queues[q].inflight; }

uint32_t opw_model_queue_index(int q, int which) {
  return which == 0 ? queues[q].wr : read_index(&queues[q]);
}

int opw_model_release_stop(int q, uint32_t *index) {
  if (!queues[q].release_failed) return 0;
  *index = queues[q].release_index;
  return 1;
}

int opw_model_pending(void) {
  int j;
  int count = 0;
  for (j = 0; j < MAX_MODEL_JOBS; j++) count += jobs[j].used;
  return count;
}

int opw_model_find_job(uint64_t cmpl_pa) {
  int j;
  for (j = 0; j < MAX_MODEL_JOBS; j++) {
    uint64_t pa;
    if (!jobs[j].used) continue;
    if (opw_translate(jobs[j].e.pasid, jobs[j].cmpl_addr, &pa) && pa == cmpl_pa) return j;
  }
  return -1;
}

int opw_model_job_resolved(int j) { return jobs[j].used && jobs[j].resolved; }

int opw_model_use_unaborted(int j) {
  if (!jobs[j].used || !jobs[j].has_unaborted) return 0;
  jobs[j].e = jobs[j].unaborted;
  jobs[j].has_unaborted = 0;

  /* The failed barrier, not the abort, then gave its queue the error code */
  if (jobs[j].e.kind >= OPW_PKT_BARRIER_AND && own_error(jobs[j].e.status))
    queues[jobs[j].e.queue].error = jobs[j].e.status;
  return 1;
}

/* Own error code of a job, as opposed to an ending forced by its queue */
static int own_error(int status) {
  return status != OPW_ST_OK && status != OPW_ST_SUSPENDED && status != OPW_ST_ABORTED &&
         status != OPW_ST_QUEUE_ERROR;
}

int opw_model_take_queue_error(int j) {
  int k;
  if (!jobs[j].used || !own_error(jobs[j].e.status) || jobs[j].e.kind >= OPW_PKT_BARRIER_AND)
    return 0;
  if (queues[jobs[j].e.queue].state == OPW_Q_ERROR) {
    set_error(&jobs[j], OPW_ST_QUEUE_ERROR);
    return 1;
  }
  for (k = 0; k < MAX_MODEL_JOBS; k++) {
    if (k == j || !jobs[k].used || jobs[k].e.queue != jobs[j].e.queue) continue;
    if (own_error(jobs[k].e.status)) {
      set_error(&jobs[j], OPW_ST_QUEUE_ERROR);
      return 1;
    }
  }
  return 0;
}

int opw_model_fail_job(int queue, uint32_t index, int status) {
  int j;
  for (j = 0; j < MAX_MODEL_JOBS; j++) {
    mjob_t *job = &jobs[j];
    if (!job->used || job->e.queue != queue || job->e.index != index) continue;
    if (job->e.kind >= OPW_PKT_BARRIER_AND) return 0;
    if (job->e.status == OPW_ST_ABORTED || job->e.status == OPW_ST_QUEUE_ERROR) return 1;
    set_error(job, status);
    /* A continuation refused on its private fields changes no HELD count */
    if (job->e.kind == OPW_PKT_RESUME && status == OPW_ST_INVALID_DESCRIPTOR)
      job->e.origin_queue = -1;
    return 1;
  }
  return 0;
}

int opw_model_expect(int j, opw_expect_t *expect) {
  if (j < 0 || j >= MAX_MODEL_JOBS || !jobs[j].used) return 0;
  *expect = jobs[j].e;
  expect->out_data = jobs[j].out;
  expect->out_len = jobs[j].out_len;
  return 1;
}

void opw_model_set_remainder(int j, const uint8_t *data, uint64_t len) {
  mjob_t *job = &jobs[j];
  remainder_t *slot = find_remainder(job->e.pasid, job->e.cont_addr);
  int i;
  for (i = 0; i < MAX_REMAINDERS && !slot; i++)
    if (!remainders[i].used) slot = &remainders[i];
  if (!slot) return;
  free(slot->data);
  slot->used = 1;
  slot->pasid = job->e.pasid;
  slot->cont_addr = job->e.cont_addr;
  slot->data = (uint8_t *)malloc((size_t)(len ? len : 1));
  memcpy(slot->data, data, (size_t)len);
  slot->len = len;
}

/* Packets the design never launched before its queue stopped */
int opw_model_unlaunch(int q, uint32_t rd_index) {
  int dropped = 0;
  int j;
  for (j = 0; j < MAX_MODEL_JOBS; j++) {
    mjob_t *job = &jobs[j];
    if (!job->used || job->e.queue != q || (int32_t)(job->e.index - rd_index) < 0) continue;
    if (job->e.status != OPW_ST_ABORTED && job->e.status != OPW_ST_QUEUE_ERROR) continue;
    if (job->release_failed) continue;
    queues[q].inflight--;
    if (queues[q].barrier_job == j) queues[q].barrier_job = -1;
    free(job->out);
    memset(job, 0, sizeof(*job));
    dropped++;
  }
  if (dropped) queues[q].rd = rd_index;
  return dropped;
}

int opw_model_disable(int q, uint32_t rd_index) {
  int dropped = 0;
  int j;
  for (j = 0; j < MAX_MODEL_JOBS; j++) {
    mjob_t *job = &jobs[j];
    if (!job->used || job->e.queue != q || (int32_t)(job->e.index - rd_index) < 0) continue;
    queues[q].inflight--;
    if (queues[q].barrier_job == j) queues[q].barrier_job = -1;
    free(job->out);
    memset(job, 0, sizeof(*job));
    dropped++;
  }
  queues[q].rd = rd_index;
  queues[q].release_failed = 0;
  opw_model_queue_enable(q, 0);
  return dropped;
}

/* Error log of retired jobs */
static void log_push(int queue, int code, uint32_t index, uint64_t addr) {
  if (log_count == MAX_LOG_ENTRIES) return;
  log_entries[log_count].queue = queue;
  log_entries[log_count].code = code;
  log_entries[log_count].index = index;
  log_entries[log_count].addr = addr;
  log_count++;
}

static uint64_t logged_addr(const mjob_t *job) {
  if (job->e.kind >= OPW_PKT_BARRIER_AND) return OPW_LOG_ANY_ADDR;
  switch (job->e.status) {
    case OPW_ST_INVALID_DESCRIPTOR: return job->desc_addr;
    case OPW_ST_SCRATCH_OVERFLOW:   return job->e.scratch_base;
    case OPW_ST_ECC_ERROR:          return 0;
    default:                        return OPW_LOG_ANY_ADDR;
  }
}

static void retire_job(int j, int record_ok) {
  mjob_t *job = &jobs[j];
  mqueue_t *mq = &queues[job->e.queue];
  uint8_t record[64];
  int own = own_error(job->e.status);

  if (job->e.check_data && job->out_len && !job->e.unordered)
    vwrite(job->e.pasid, job->e.out_base, job->out, job->out_len);
  if (job->has_cont) vwrite(job->e.pasid, job->e.cont_addr, job->cont, sizeof(job->cont));

  if (record_ok) {
    memset(record, 0, sizeof(record));
    put_le(record + 0, (uint64_t)job->e.signal, 8);
    put_le(record + 8, (uint64_t)job->e.status, 2);
    put_le(record + 10, (uint64_t)job->e.queue, 2);
    put_le(record + 12, job->e.index, 4);
    put_le(record + 16, job->e.rows, 8);
    put_le(record + 24, job->e.bytes, 8);
    put_le(record + 32, job->e.required, 8);
    put_le(record + 40, job->e.cont_addr, 8);
    vwrite(job->e.pasid, job->cmpl_addr, record, sizeof(record));
  }

  mq->inflight--;
  if (mq->barrier_job == j) mq->barrier_job = -1;
  if (job->e.status == OPW_ST_SUSPENDED && job->e.kind != OPW_PKT_RESUME) mq->held++;
  /* Only a RESUME that finished the suspended work releases HELD of its
     origin. HELD is signed, so a RESUME that retires first takes it to -1. */
  if (job->e.kind == OPW_PKT_RESUME && job->e.status == OPW_ST_OK && job->e.origin_queue >= 0)
    queues[job->e.origin_queue].held--;

  /* The job error is logged ahead of the error on its completion record */
  if (own) log_push(job->e.queue, job->e.status, job->e.index, logged_addr(job));
  if (!record_ok) log_push(job->e.queue, OPW_ST_MEMORY_ERROR, job->e.index, job->cmpl_addr);
  if (own) queue_error(job->e.queue, job->e.status);
  else if (!record_ok) queue_error(job->e.queue, OPW_ST_MEMORY_ERROR);

  free(job->out);
  memset(job, 0, sizeof(*job));
  opw_model_step();
}

void opw_model_commit(int j) { retire_job(j, 1); }

void opw_model_commit_failed(int j) { retire_job(j, 0); }

int opw_model_record_fails(int j) {
  return jobs[j].used && !opw_range_writable(jobs[j].e.pasid, jobs[j].cmpl_addr, 64);
}

/* An error response on the header release of packet index of queue q. It is
   logged with the slot address and stops the queue like a failed record.
   Returns 0 when the model expected that release to land. */
int opw_model_release_failed(int q, uint32_t index) {
  mqueue_t *mq = &queues[q];
  uint64_t slot_addr = mq->base + 64ull * (index & ((1u << mq->size_log2) - 1));
  log_push(q, OPW_ST_MEMORY_ERROR, index, slot_addr);
  queue_error(q, OPW_ST_MEMORY_ERROR);
  return !opw_range_writable(mq->pasid, slot_addr, 2);
}

int opw_model_log_count(void) { return log_count; }

int opw_model_log_entry(int i, opw_log_t *entry) {
  if (i < 0 || i >= log_count) return 0;
  *entry = log_entries[i];
  return 1;
}

