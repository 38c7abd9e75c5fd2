// ============================================================================
// hic_ref.c : transaction-level reference model of the block
// ============================================================================

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <lz4.h>

#include "hic_ref.h"

// The testbench build compiles the model as one file, so the parse model is
// taken in here.
#include "hic_ref_lz4.c"

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
#define LINE_BYTES      64
#define PAGE_LINES      64
#define CW_DATA_BITS    57
#define ENTRY_WORDS     4

#define RESP_OKAY       0
#define RESP_SLVERR     2
#define RESP_DECERR     3

#define BURST_FIXED     0
#define BURST_INCR      1
#define BURST_WRAP      2

#define ST_ZERO         0
#define ST_NEAR         1
#define ST_COMP         2
#define ST_FAR          3
#define ST_ERROR        4

#define EC_DECODE       0x01
#define EC_UNSUP        0x02
#define EC_DISABLED     0x03
#define EC_DEM_RD       0x04
#define EC_DEM_WR       0x05
#define EC_META_UNC     0x06
#define EC_META_FILL    0x07
#define EC_META_WB      0x08
#define EC_PINNED       0x09
#define EC_MIG_RD       0x0A
#define EC_MIG_WR       0x0B
#define EC_MALFORMED    0x0C
#define EC_ALLOC_TO     0x0D
#define EC_FAR          0x0E
#define EC_NOT_IMPL     0x0F

#define FILL_SLACK      32
#define MAX_ERRORS_SHOWN 20

// ----------------------------------------------------------------------------
// Hash map of 64-bit keys
// ----------------------------------------------------------------------------
typedef struct {
  uint64_t *keys;
  void **vals;
  uint8_t *used;
  uint32_t cap;
  uint32_t count;
} hmap_t;

static uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static void hmap_init(hmap_t *m, uint32_t cap) {
  m->cap = cap;
  m->count = 0;
  m->keys = calloc(cap, sizeof(uint64_t));
  m->vals = calloc(cap, sizeof(void *));
  m->used = calloc(cap, 1);
}

static void hmap_free(hmap_t *m, int free_vals) {
  if (free_vals) {
    for (uint32_t i = 0; i < m->cap; i++) {
      if (m->used[i]) free(m->vals[i]);
    }
  }
  free(m->keys);
  free(m->vals);
  free(m->used);
  memset(m, 0, sizeof(*m));
}

static void hmap_put(hmap_t *m, uint64_t key, void *val);

static void hmap_grow(hmap_t *m) {
  hmap_t old = *m;
  hmap_init(m, old.cap * 2);
  for (uint32_t i = 0; i < old.cap; i++) {
    if (old.used[i]) hmap_put(m, old.keys[i], old.vals[i]);
  }
  hmap_free(&old, 0);
}

static void hmap_put(hmap_t *m, uint64_t key, void *val) {
  if (2 * (m->count + 1) > m->cap) hmap_grow(m);
  uint32_t i = (uint32_t)(mix64(key) & (m->cap - 1));
  while (m->used[i] && m->keys[i] != key) i = (i + 1) & (m->cap - 1);
  if (!m->used[i]) m->count++;
  m->used[i] = 1;
  m->keys[i] = key;
  m->vals[i] = val;
}

static void *hmap_get(const hmap_t *m, uint64_t key) {
  uint32_t i = (uint32_t)(mix64(key) & (m->cap - 1));
  while (m->used[i]) {
    if (m->keys[i] == key) return m->vals[i];
    i = (i + 1) & (m->cap - 1);
  }
  return NULL;
}

// ----------------------------------------------------------------------------
// Model state
// ----------------------------------------------------------------------------
enum { V_PEND = 0, V_OK = 1, V_FAIL = 2 };

typedef struct {
  uint8_t data[LINE_BYTES];
  uint64_t strb;
  uint8_t have_data;
  uint8_t state;
  uint8_t down_seen;
  uint8_t down_err;
  uint64_t accept_cycle;
  uint32_t page;
  uint8_t id;
  uint8_t port;
} version_t;

typedef struct {
  uint32_t count;
  uint32_t cap;
  version_t *list;
  uint8_t has_base;
  uint8_t base[LINE_BYTES];
  uint32_t read_err_tokens;
} line_t;

typedef struct {
  uint64_t payload[ENTRY_WORDS];
  uint8_t state;
  uint32_t frame;
  uint64_t flip[ENTRY_WORDS];
  uint8_t wb_fail_run;
  uint8_t wb_error_state;
  uint8_t pinned;
  uint8_t sram_lost;
  uint8_t src;
  uint8_t written;
  uint8_t fetched;
  uint8_t corrupt;
  uint32_t src_frame;
  uint8_t *bytes;
} page_t;

// A dirty SRAM copy with a double error, waiting for its first host line
// or already turned into an error entry (Interface Specification, 7.2)
enum { SRAM_FIND = 1, SRAM_LOST = 2 };

// Source of a page's initial content
enum { SRC_ZERO = 0, SRC_FRAME = 1, SRC_BYTES = 2 };

enum { K_DATA = 0, K_ERR = 1 };

typedef struct {
  uint64_t hline;
  uint32_t page;
  uint32_t ver;
  uint8_t kind;
  uint8_t resp;
  line_t *line;
} rline_t;

typedef struct burst {
  uint8_t port;
  uint8_t id;
  uint8_t write;
  uint8_t port_resp;
  uint32_t beats;
  uint32_t beat;
  uint64_t accept_cycle;
  uint64_t addr;
  rline_t *lines;
  struct burst *next_id;
  struct burst *next_w;
} burst_t;

typedef struct {
  burst_t *head;
  burst_t *tail;
} bqueue_t;

typedef struct {
  uint32_t page;
  uint64_t lo;
  uint64_t hi;
  uint32_t hits;
  uint8_t needs_hit;
  uint8_t pinned_ok;
} window_t;

typedef struct {
  uint8_t code;
  uint8_t id;
  uint8_t port;
  uint8_t write;
  uint8_t resp;
  uint64_t addr;
  uint64_t cycle;
  uint32_t info;
  uint8_t check_info;
  uint8_t check_host;
  uint8_t mandatory;
  uint8_t matched;
  uint8_t any_addr;
  uint8_t sets_irq;
  uint8_t host_from_aw;
} erec_t;

#define MAX_WINDOWS 4096
#define MAX_ERECS   65536

static struct {
  // registers
  uint32_t geo[16];
  uint32_t ctrl;
  uint8_t locked;

  // memory image
  hmap_t lines;
  hmap_t pages;
  uint64_t pattern_floor;

  // outstanding host bursts
  bqueue_t rq[2][256];
  bqueue_t bq[2][256];
  burst_t *wq_head[2];
  burst_t *wq_tail[2];
  burst_t *r_active[2];
  uint32_t outstanding;

  // error windows and records
  window_t win[MAX_WINDOWS];
  uint32_t nwin;
  erec_t erec[MAX_ERECS];
  uint32_t nerec;

  // counters, exact where the model knows the outcome and otherwise
  // bounded by cnt_hi
  uint64_t cnt[16];
  uint64_t cnt_hi[16];

  // host writes waiting for their downstream write
  uint64_t *pend_hline;
  uint32_t *pend_ver;
  uint32_t npend;
  uint32_t pend_cap;
  uint32_t loose_read_errors;

  // statistics
  uint64_t read_lines_checked;
  uint64_t write_lines_checked;
  uint64_t errors;
} M;

// ----------------------------------------------------------------------------
// Reporting
// ----------------------------------------------------------------------------
static void fail(const char *fmt, ...) __attribute__((format(printf, 1, 2)));

#include <stdarg.h>
static void fail(const char *fmt, ...) {
  M.errors++;
  if (M.errors <= MAX_ERRORS_SHOWN) {
    va_list ap;
    va_start(ap, fmt);
    printf("REF ERROR: ");
    vprintf(fmt, ap);
    printf("\n");
    va_end(ap);
    fflush(stdout);
  }
}

// ----------------------------------------------------------------------------
// SECDED (64,57)
// ----------------------------------------------------------------------------
static int is_pow2(int x) { return (x & (x - 1)) == 0; }

uint64_t ref_secded_encode(uint64_t data) {
  uint64_t cw = 0;
  int k = 0;
  for (int pos = 3; pos < 64; pos++) {
    if (is_pow2(pos)) continue;
    if ((data >> k) & 1) cw |= 1ull << pos;
    k++;
  }
  for (int b = 0; b < 6; b++) {
    int parity = 0;
    for (int pos = 3; pos < 64; pos++) {
      if (!is_pow2(pos) && ((pos >> b) & 1)) parity ^= (int)((cw >> pos) & 1);
    }
    if (parity) cw |= 1ull << (1 << b);
  }
  if (__builtin_popcountll(cw) & 1) cw |= 1;
  return cw;
}

// ----------------------------------------------------------------------------
// Entries
// ----------------------------------------------------------------------------
static void payload_set(uint64_t *payload, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int p = lsb + i;
    uint64_t bit = 1ull << (p % CW_DATA_BITS);
    if ((value >> i) & 1)
      payload[p / CW_DATA_BITS] |= bit;
    else
      payload[p / CW_DATA_BITS] &= ~bit;
  }
}

static void entry_image(const page_t *pg, int with_flips, uint64_t *words) {
  for (int w = 0; w < ENTRY_WORDS; w++) {
    words[w] = ref_secded_encode(pg->payload[w]);
    if (with_flips) words[w] ^= pg->flip[w];
  }
}

static int entry_double(const page_t *pg) {
  for (int w = 0; w < ENTRY_WORDS; w++) {
    if (__builtin_popcountll(pg->flip[w]) >= 2) return 1;
  }
  return 0;
}

static page_t *page_get(uint32_t page) {
  return (page_t *)hmap_get(&M.pages, page);
}

static uint32_t geo(int index) { return M.geo[index]; }

#define GEO_HOST_PAGES  0
#define GEO_TT_BASE     1
#define GEO_CBMP_BASE   2
#define GEO_FBMP_BASE   3
#define GEO_MGD_BASE    4
#define GEO_MGD_CHUNKS  5
#define GEO_POOL_LIMIT  6
#define GEO_FAR_BASE    7
#define GEO_FAR_FRAMES  8
#define GEO_COUNT       9

// ----------------------------------------------------------------------------
// Memory image
// ----------------------------------------------------------------------------
void ref_pattern_line(uint64_t line, uint8_t *out) {
  for (int i = 0; i < LINE_BYTES / 8; i++) {
    uint64_t v = mix64(line * 8 + i + 0x5A5A0000ull);
    memcpy(out + 8 * i, &v, 8);
  }
}

static uint64_t near_dram_line(uint32_t frame, uint64_t hline) {
  return ((uint64_t)(geo(GEO_MGD_BASE) + frame) << 6) | (hline & 63);
}

static void page_base(const page_t *pg, uint64_t hline, uint8_t *out) {
  if (pg && pg->src == SRC_FRAME)
    ref_pattern_line(near_dram_line(pg->src_frame, hline), out);
  else if (pg && pg->src == SRC_BYTES)
    memcpy(out, pg->bytes + (hline & 63) * LINE_BYTES, LINE_BYTES);
  else
    memset(out, 0, LINE_BYTES);
}

static line_t *line_get(uint64_t hline, int create) {
  line_t *l = (line_t *)hmap_get(&M.lines, hline);
  if (!l && create) {
    l = calloc(1, sizeof(line_t));
    hmap_put(&M.lines, hline, l);
  }
  return l;
}

static version_t *version_add(line_t *l) {
  if (l->count == l->cap) {
    l->cap = l->cap ? 2 * l->cap : 4;
    l->list = realloc(l->list, l->cap * sizeof(version_t));
  }
  version_t *v = &l->list[l->count++];
  memset(v, 0, sizeof(*v));
  return v;
}

// A write answered with a downstream error leaves its strobed bytes
// undefined until a later write covers them, so those bytes are masked.
static int line_value(uint64_t hline, line_t *l, uint32_t upto, uint8_t *out,
                      uint64_t *defined) {
  *defined = ~0ull;
  uint32_t page = (uint32_t)(hline >> 6);
  page_t *pg = page_get(page);
  if (l && l->has_base)
    memcpy(out, l->base, LINE_BYTES);
  else
    page_base(pg, hline, out);
  if (!l) return 0;
  for (uint32_t i = 0; i < upto && i < l->count; i++) {
    version_t *v = &l->list[i];
    if (v->state == V_FAIL) {
      if (v->down_err) *defined &= ~v->strb;
      continue;
    }
    if (!v->have_data) return -1;
    for (int b = 0; b < LINE_BYTES; b++) {
      if ((v->strb >> b) & 1) out[b] = v->data[b];
    }
    *defined |= v->strb;
  }
  return 0;
}

// ----------------------------------------------------------------------------
// Error windows and records
// ----------------------------------------------------------------------------
static void window_add(uint32_t page, uint64_t lo, uint64_t hi, int needs_hit) {
  if (M.nwin == MAX_WINDOWS) {
    fail("model: error window table full");
    return;
  }
  window_t *w = &M.win[M.nwin++];
  w->page = page;
  w->lo = lo;
  w->hi = hi;
  w->hits = 0;
  w->needs_hit = (uint8_t)needs_hit;
  w->pinned_ok = 0;
}

static int window_match(uint32_t page, uint64_t accept_cycle) {
  for (uint32_t i = 0; i < M.nwin; i++) {
    window_t *w = &M.win[i];
    if (w->page == page && accept_cycle >= w->lo && accept_cycle <= w->hi) {
      w->hits++;
      return 1 + w->pinned_ok;
    }
  }
  return 0;
}

static void irq_event(uint8_t code, int mandatory);
static void ctl_reset(void);

static erec_t *erec_add(uint8_t code, const burst_t *b, uint64_t addr, uint8_t resp,
                        uint64_t cycle, int mandatory) {
  static erec_t spare;
  if (M.nerec == MAX_ERECS) return &spare;
  erec_t *e = &M.erec[M.nerec++];
  memset(e, 0, sizeof(*e));
  e->code = code;
  e->id = b ? b->id : 0;
  e->port = b ? b->port : 0;
  e->write = b ? b->write : 0;
  e->resp = resp;
  e->addr = addr;
  e->cycle = cycle;
  e->mandatory = (uint8_t)mandatory;
  e->check_host = b != NULL;
  irq_event(code, mandatory);
  return e;
}

// A record expected before its burst is issued takes the host fields of the
// first burst that holds its line.
static void erec_take_host(const burst_t *b) {
  for (uint32_t i = 0; i < M.nerec; i++) {
    erec_t *e = &M.erec[i];
    if (!e->host_from_aw || e->write != b->write) continue;
    for (uint32_t k = 0; k < b->beats; k++) {
      if (b->lines && (e->addr >> 6) == b->lines[k].hline) {
        e->id = b->id;
        e->port = b->port;
        e->host_from_aw = 0;
        break;
      }
    }
  }
}

// Host read lines answered SLVERR for a downstream error. A DEM_RD record
// must name one of them, with its burst's ID and port.
typedef struct {
  uint64_t hline;
  uint8_t id;
  uint8_t port;
  uint8_t used;
} failed_read_t;

#define MAX_FAILED_READS 4096
static failed_read_t failed_read[MAX_FAILED_READS];
static uint32_t nfailed_read;

static void failed_read_add(const burst_t *b, uint64_t hline) {
  if (nfailed_read == MAX_FAILED_READS) return;
  failed_read_t *f = &failed_read[nfailed_read++];
  f->hline = hline;
  f->id = b->id;
  f->port = b->port;
  f->used = 0;
}

static int failed_read_take(uint64_t addr, uint8_t id, uint8_t port) {
  for (uint32_t i = 0; i < nfailed_read; i++) {
    failed_read_t *f = &failed_read[i];
    if (!f->used && (f->hline << 6) == addr && f->id == id && f->port == port) {
      f->used = 1;
      return 1;
    }
  }
  return 0;
}

// ----------------------------------------------------------------------------
// Host bursts
// ----------------------------------------------------------------------------
static int pinned_total;

static int pinned_count(uint32_t page) {
  int count = 0;
  for (uint32_t i = 0; i < M.pages.cap; i++) {
    if (!M.pages.used[i]) continue;
    page_t *pg = (page_t *)M.pages.vals[i];
    if (pg->pinned && ((uint32_t)M.pages.keys[i] & 511) == (page & 511)) count++;
  }
  return count;
}

static int pinned_in_set(uint32_t page) {
  if (pinned_total < 8) return 0;
  return pinned_count(page);
}

// Pinned ways of a page's set, as the write-back responses have shown them
// (Interface Specification, Section 7.2)
int ref_pinned_in_set(int page) { return pinned_count((uint32_t)page); }

static void bq_push(bqueue_t *q, burst_t *b) {
  b->next_id = NULL;
  if (q->tail)
    q->tail->next_id = b;
  else
    q->head = b;
  q->tail = b;
}

static burst_t *bq_pop(bqueue_t *q) {
  burst_t *b = q->head;
  if (b) {
    q->head = b->next_id;
    if (!q->head) q->tail = NULL;
  }
  return b;
}

static void burst_free(burst_t *b) {
  free(b->lines);
  free(b);
}

static uint64_t burst_line(uint64_t addr, uint32_t len, uint32_t burst, uint32_t beat) {
  uint64_t line = addr >> 6;
  if (burst == BURST_WRAP) {
    uint64_t beats = len + 1;
    uint64_t base = line & ~(beats - 1);
    return base + ((line - base + beat) & (beats - 1));
  }
  return line + beat;
}

static int wrap_len_ok(uint32_t len) {
  return len == 1 || len == 3 || len == 7 || len == 15;
}

static int variant_f;
static page_t *page_touch(uint32_t page);

static void pend_add(uint64_t hline, uint32_t ver) {
  if (M.npend == M.pend_cap) {
    M.pend_cap = M.pend_cap ? 2 * M.pend_cap : 256;
    M.pend_hline = realloc(M.pend_hline, M.pend_cap * sizeof(uint64_t));
    M.pend_ver = realloc(M.pend_ver, M.pend_cap * sizeof(uint32_t));
  }
  M.pend_hline[M.npend] = hline;
  M.pend_ver[M.npend] = ver;
  M.npend++;
}

static void pend_remove(uint64_t hline, uint32_t ver) {
  for (uint32_t i = 0; i < M.npend; i++) {
    if (M.pend_hline[i] == hline && M.pend_ver[i] == ver) {
      memmove(&M.pend_hline[i], &M.pend_hline[i + 1], (M.npend - i - 1) * sizeof(uint64_t));
      memmove(&M.pend_ver[i], &M.pend_ver[i + 1], (M.npend - i - 1) * sizeof(uint32_t));
      M.npend--;
      return;
    }
  }
}

static burst_t *burst_new(int port, int id, int write, uint64_t addr, uint32_t len,
                          uint32_t size, uint32_t burst, uint64_t cycle) {
  burst_t *b = calloc(1, sizeof(burst_t));
  b->port = (uint8_t)port;
  b->id = (uint8_t)id;
  b->write = (uint8_t)write;
  b->beats = len + 1;
  b->accept_cycle = cycle;
  b->addr = addr;
  b->lines = calloc(b->beats, sizeof(rline_t));

  // port-level checks, in priority order
  uint8_t code = 0;
  if (!(M.ctrl & 1)) {
    code = EC_DISABLED;
    b->port_resp = RESP_SLVERR;
  } else if (burst == BURST_FIXED || burst > BURST_WRAP || size != 6 ||
             (burst == BURST_WRAP && !wrap_len_ok(len)) ||
             (burst == BURST_INCR && ((addr >> 6) & (PAGE_LINES - 1)) + len >= PAGE_LINES)) {
    code = EC_UNSUP;
    b->port_resp = RESP_SLVERR;
  } else if ((addr >> 12) >= geo(GEO_HOST_PAGES)) {
    code = EC_DECODE;
    b->port_resp = RESP_DECERR;
  }
  if (code) {
    erec_t *e = erec_add(code, b, addr, b->port_resp, cycle, 1);
    e->info = (len & 0xFF) | ((size & 7) << 8) | ((burst & 3) << 11);
    e->check_info = 1;
    M.cnt[HIC_REF_CNT_HOST_ERR]++;
    for (uint32_t i = 0; i < b->beats; i++) {
      b->lines[i].kind = K_ERR;
      b->lines[i].resp = b->port_resp;
    }
    return b;
  }

  M.cnt[HIC_REF_CNT_DEMAND] += b->beats;
  for (uint32_t i = 0; i < b->beats; i++) {
    rline_t *rl = &b->lines[i];
    rl->hline = burst_line(addr, len, burst, i);
    rl->page = (uint32_t)(rl->hline >> 6);
    page_t *pg = page_get(rl->page);
    uint8_t state = pg ? pg->state : ST_ZERO;
    rl->line = line_get(rl->hline, 1);
    rl->ver = rl->line->count;
    if (pg && pg->sram_lost == SRAM_FIND) {
      // the first line to read the broken SRAM copy finds it and answers
      // for it, and the page is in the error state from then on
      rl->kind = K_ERR;
      rl->resp = RESP_SLVERR;
      erec_t *e = erec_add(EC_META_UNC, b, rl->hline << 6, RESP_SLVERR, cycle, 1);
      e->info = 1;
      e->check_info = 1;
      pg->sram_lost = SRAM_LOST;
      continue;
    }
    if (pg && entry_double(pg)) {
      rl->kind = K_ERR;
      rl->resp = RESP_SLVERR;
      erec_t *e = erec_add(EC_META_UNC, b, (uint64_t)rl->page << 12, RESP_SLVERR, cycle, i == 0);
      e->info = 0;
      e->check_info = 1;
      // found in a fetched entry, so the record names no host request
      e->id = 0;
      e->port = 0;
      e->write = 0;
      continue;
    }
    if (!(pg && pg->pinned) && pinned_in_set(rl->page) >= 8) {
      rl->kind = K_ERR;
      rl->resp = RESP_SLVERR;
      erec_add(EC_PINNED, b, rl->hline << 6, RESP_SLVERR, cycle, 1);
      continue;
    }
    if (pg && (pg->wb_error_state || pg->sram_lost == SRAM_LOST)) state = ST_ERROR;
    if (!variant_f && state == ST_FAR) state = ST_ERROR;
    if (state >= ST_ERROR) {
      rl->kind = K_ERR;
      rl->resp = RESP_SLVERR;
      M.cnt[HIC_REF_CNT_ERR_PAGE]++;
      M.cnt_hi[HIC_REF_CNT_ERR_PAGE]++;
    } else {
      rl->kind = K_DATA;
      if (write) page_touch(rl->page)->written = 1;
    }
  }
  return b;
}

static void drain_early(int port);

// Tier state of every page at the last point where the DRAM table was exact,
// and the host accesses since, for the space prediction of RESIZE and
// RANGE_DISABLE (see space_short)
static struct {
  int on;
  uint32_t pages;
  uint32_t limit;
  uint32_t free_frames;
  uint32_t near_pages;
  uint8_t *state;
  uint8_t *chunks;
  uint32_t *top_chunk;
  uint32_t (*slots)[7];
  uint8_t *touched;
  int64_t frames_taken;
  uint32_t chunks_taken;
  uint32_t moved_in;
  int recovery;
  int last_short;
  uint32_t predicted;
  uint64_t cycle;
} S;

static void space_touch(const burst_t *b, uint8_t how) {
  if (!S.on) return;
  for (uint32_t i = 0; i < b->beats; i++)
    if (b->lines[i].page < S.pages) S.touched[b->lines[i].page] |= how;
}

int ref_ar(int port, int id, uint64_t addr, int len, int size, int burst, uint64_t cycle) {
  uint64_t before = M.errors;
  burst_t *b = burst_new(port, id, 0, addr, (uint32_t)len, (uint32_t)size, (uint32_t)burst, cycle);
  space_touch(b, 1);
  erec_take_host(b);
  bq_push(&M.rq[port][id], b);
  M.outstanding++;
  return (int)(M.errors - before);
}

int ref_aw(int port, int id, uint64_t addr, int len, int size, int burst, uint64_t cycle) {
  uint64_t before = M.errors;
  burst_t *b = burst_new(port, id, 1, addr, (uint32_t)len, (uint32_t)size, (uint32_t)burst, cycle);
  space_touch(b, 2);
  for (uint32_t i = 0; i < b->beats; i++) {
    rline_t *rl = &b->lines[i];
    if (b->port_resp != RESP_OKAY) continue;
    version_t *v = version_add(rl->line);
    v->accept_cycle = cycle;
    v->page = rl->page;
    v->id = b->id;
    v->port = b->port;
    v->state = rl->kind == K_DATA ? V_PEND : V_FAIL;
    rl->ver = rl->line->count - 1;
    if (v->state == V_PEND) pend_add(rl->hline, rl->ver);
  }
  erec_take_host(b);
  bq_push(&M.bq[port][id], b);
  b->next_w = NULL;
  if (M.wq_tail[port])
    M.wq_tail[port]->next_w = b;
  else
    M.wq_head[port] = b;
  M.wq_tail[port] = b;
  M.outstanding++;
  drain_early(port);
  return (int)(M.errors - before);
}

// W beats accepted ahead of their AW wait here until the AW arrives.
typedef struct {
  uint8_t data[LINE_BYTES];
  uint32_t strb[2];
  int last;
} early_beat_t;

#define MAX_EARLY 4096
static early_beat_t early[2][MAX_EARLY];
static uint32_t early_head[2], early_count[2];

static int apply_w(int port, const void *data, const svBitVecVal *strb, int last);

int ref_w(int port, const svBitVecVal *data, const svBitVecVal *strb, int last, uint64_t cycle) {
  (void)cycle;
  if (!M.wq_head[port] || early_count[port]) {
    if (early_count[port] == MAX_EARLY) {
      fail("port %d: more than %d W beats ahead of their AW", port, MAX_EARLY);
      return 1;
    }
    early_beat_t *e = &early[port][(early_head[port] + early_count[port]++) % MAX_EARLY];
    memcpy(e->data, data, LINE_BYTES);
    e->strb[0] = strb[0];
    e->strb[1] = strb[1];
    e->last = last;
    return 0;
  }
  return apply_w(port, data, strb, last);
}

static void drain_early(int port) {
  while (early_count[port] && M.wq_head[port]) {
    early_beat_t *e = &early[port][early_head[port]];
    early_head[port] = (early_head[port] + 1) % MAX_EARLY;
    early_count[port]--;
    apply_w(port, e->data, e->strb, e->last);
  }
}

static int apply_w(int port, const void *data, const svBitVecVal *strb, int last) {
  uint64_t before = M.errors;
  burst_t *b = M.wq_head[port];
  uint32_t beat = b->beat++;
  int expect_last = b->beat == b->beats;
  if (!!last != expect_last) {
    fail("port %d id %02x: testbench WLAST %d on beat %u of %u", port, b->id, last, beat, b->beats);
  }
  rline_t *rl = &b->lines[beat];
  if (b->port_resp == RESP_OKAY) {
    version_t *v = &rl->line->list[rl->ver];
    memcpy(v->data, data, LINE_BYTES);
    v->strb = (uint64_t)strb[0] | ((uint64_t)strb[1] << 32);
    v->have_data = 1;
  }
  if (expect_last) {
    M.wq_head[port] = b->next_w;
    if (!M.wq_head[port]) M.wq_tail[port] = NULL;
  }
  return (int)(M.errors - before);
}

static const char *resp_name(int resp) {
  static const char *names[4] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

int ref_r(int port, int id, const svBitVecVal *data, int resp, int last, uint64_t cycle) {
  uint64_t before = M.errors;
  burst_t *b = M.r_active[port];
  if (b && b->id != id) {
    fail("port %d: R beat id %02x at cycle %llu interleaves burst id %02x (beat %u of %u)", port,
         id, (unsigned long long)cycle, b->id, b->beat, b->beats);
    return 1;
  }
  if (!b) {
    b = M.rq[port][id].head;
    if (!b) {
      fail("port %d: R beat id %02x at cycle %llu with no outstanding read of that id", port, id,
           (unsigned long long)cycle);
      return 1;
    }
    M.r_active[port] = b;
  }
  uint32_t beat = b->beat++;
  rline_t *rl = &b->lines[beat];
  int expect_last = b->beat == b->beats;
  if (!!last != expect_last) {
    fail("port %d id %02x addr %010llx: RLAST %d on beat %u of %u", port, id,
         (unsigned long long)b->addr, last, beat, b->beats);
  }

  // response and data
  if (rl->kind == K_ERR) {
    if (resp != rl->resp)
      fail("port %d id %02x addr %010llx beat %u: RRESP %s, expected %s", port, id,
           (unsigned long long)b->addr, beat, resp_name(resp), resp_name(rl->resp));
  } else if (resp != RESP_OKAY) {
    int allowed = 0;
    if (resp == RESP_SLVERR && rl->line->read_err_tokens) {
      rl->line->read_err_tokens--;
      failed_read_add(b, rl->hline);
      allowed = 1;
    } else if (resp == RESP_SLVERR && M.loose_read_errors) {
      M.loose_read_errors--;
      failed_read_add(b, rl->hline);
      allowed = 1;
    } else if (resp == RESP_SLVERR) {
      int window = window_match(rl->page, b->accept_cycle);
      allowed = window != 0;
      if (allowed) M.cnt_hi[HIC_REF_CNT_ERR_PAGE]++;
      // a miss answered because its set is pinned leaves one record
      if (window == 2) {
        erec_add(EC_PINNED, b, rl->hline << 6, RESP_SLVERR, cycle, 0);
      }
    }
    if (!allowed)
      fail("port %d id %02x addr %010llx beat %u line %09llx: RRESP %s, expected OKAY", port, id,
           (unsigned long long)b->addr, beat, (unsigned long long)rl->hline, resp_name(resp));
  } else {
    uint8_t expect[LINE_BYTES];
    uint64_t defined = ~0ull;
    const uint8_t *got = (const uint8_t *)data;
    if (line_value(rl->hline, rl->line, rl->ver, expect, &defined) < 0) {
      fail("port %d id %02x line %09llx: read returned before an older write's data arrived",
           port, id, (unsigned long long)rl->hline);
    }
    int first = 0;
    while (first < LINE_BYTES && (!((defined >> first) & 1) || expect[first] == got[first]))
      first++;
    if (first < LINE_BYTES) {
      fail("port %d id %02x addr %010llx beat %u line %09llx (version %u of %u): data mismatch "
           "from byte %d, got %02x expected %02x",
           port, id, (unsigned long long)b->addr, beat, (unsigned long long)rl->hline, rl->ver,
           rl->line->count, first, ((const uint8_t *)data)[first], expect[first]);
    }
  }
  // Any page may have been demoted to zero unless it has stayed zero since
  // it was loaded or initialised.
  if (rl->kind == K_DATA && resp == RESP_OKAY) {
    page_t *pg = page_get(rl->page);
    if (!pg || (pg->state == ST_ZERO && pg->src == SRC_ZERO && !pg->written))
      M.cnt[HIC_REF_CNT_ZERO_RD]++;
    M.cnt_hi[HIC_REF_CNT_ZERO_RD]++;
  }
  M.read_lines_checked++;
  M.cnt[HIC_REF_CNT_RD_LINES]++;

  if (expect_last) {
    M.r_active[port] = NULL;
    bq_pop(&M.rq[port][id]);
    burst_free(b);
    M.outstanding--;
  }
  return (int)(M.errors - before);
}

int ref_b(int port, int id, int resp, uint64_t cycle) {
  uint64_t before = M.errors;
  burst_t *b = bq_pop(&M.bq[port][id]);
  if (!b) {
    fail("port %d: B id %02x at cycle %llu with no outstanding write of that id", port, id,
         (unsigned long long)cycle);
    return 1;
  }
  if (b->beat != b->beats) {
    fail("port %d id %02x addr %010llx: B before all %u W beats were accepted (%u)", port, id,
         (unsigned long long)b->addr, b->beats, b->beat);
  }
  int expect = b->port_resp;
  int fuzzy = 0;
  if (expect == RESP_OKAY) {
    for (uint32_t i = 0; i < b->beats; i++) {
      rline_t *rl = &b->lines[i];
      if (rl->kind == K_ERR) {
        expect = RESP_SLVERR;
        continue;
      }
      version_t *v = &rl->line->list[rl->ver];
      if (v->state == V_FAIL) {
        expect = RESP_SLVERR;
      } else if (!v->down_seen) {
        if (resp == RESP_SLVERR && window_match(rl->page, b->accept_cycle)) {
          v->state = V_FAIL;
          pend_remove(rl->hline, rl->ver);
          M.cnt_hi[HIC_REF_CNT_ERR_PAGE]++;
          fuzzy = 1;
        } else {
          fail("port %d id %02x addr %010llx line %09llx: B at cycle %llu before the line's "
               "downstream write response",
               port, id, (unsigned long long)b->addr, (unsigned long long)rl->hline,
               (unsigned long long)cycle);
        }
      }
    }
  }
  if (fuzzy && expect == RESP_OKAY) expect = RESP_SLVERR;
  if (resp != expect) {
    fail("port %d id %02x addr %010llx len %u: BRESP %s, expected %s", port, id,
         (unsigned long long)b->addr, b->beats, resp_name(resp), resp_name(expect));
  }
  M.write_lines_checked += b->beats;
  M.cnt[HIC_REF_CNT_WR_LINES] += b->beats;
  burst_free(b);
  M.outstanding--;
  return (int)(M.errors - before);
}

// ----------------------------------------------------------------------------
// Testbench memories, exported by the testbench package
// ----------------------------------------------------------------------------
extern void tb_dram_peek_line(uint64_t line, svBitVecVal *data);
extern void tb_dram_poke_line(uint64_t line, const svBitVecVal *data);
extern void tb_far_peek_half(uint64_t unit, svBitVecVal *data);
extern void tb_far_poke_half(uint64_t unit, const svBitVecVal *data);

static void dram_peek(uint64_t line, uint8_t *out) { tb_dram_peek_line(line, (svBitVecVal *)out); }

static void dram_poke(uint64_t line, const uint8_t *in) {
  tb_dram_poke_line(line, (const svBitVecVal *)in);
}

static void far_peek_line(uint64_t line, uint8_t *out) {
  tb_far_peek_half(2 * line, (svBitVecVal *)out);
  tb_far_peek_half(2 * line + 1, (svBitVecVal *)(out + 32));
}

static void far_poke_line(uint64_t line, const uint8_t *in) {
  tb_far_poke_half(2 * line, (const svBitVecVal *)in);
  tb_far_poke_half(2 * line + 1, (const svBitVecVal *)(in + 32));
}

static page_t *page_touch(uint32_t page) {
  page_t *pg = page_get(page);
  if (!pg) {
    pg = calloc(1, sizeof(page_t));
    hmap_put(&M.pages, page, pg);
  }
  return pg;
}

// ----------------------------------------------------------------------------
// Entry decoding
// ----------------------------------------------------------------------------
// Returns 0 for a clean word, 1 for a corrected single error and 2 for a
// double error.
static int secded_decode(uint64_t cw, uint64_t *data) {
  int syndrome = 0;
  for (int pos = 1; pos < 64; pos++) {
    if ((cw >> pos) & 1) syndrome ^= pos;
  }
  int parity = __builtin_popcountll(cw) & 1;
  int status = 0;
  if (parity) {
    cw ^= 1ull << syndrome;
    status = 1;
  } else if (syndrome) {
    return 2;
  }
  uint64_t d = 0;
  int k = 0;
  for (int pos = 3; pos < 64; pos++) {
    if (is_pow2(pos)) continue;
    if ((cw >> pos) & 1) d |= 1ull << k;
    k++;
  }
  *data = d;
  return status;
}

static uint64_t payload_get(const uint64_t *payload, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int p = lsb + i;
    if ((payload[p / CW_DATA_BITS] >> (p % CW_DATA_BITS)) & 1) value |= 1ull << i;
  }
  return value;
}

typedef struct {
  uint8_t state;
  uint8_t incompressible;
  uint32_t length;
  uint32_t slot[7];
  int ecc;
} entry_t;

static void entry_unpack(const uint64_t *words, entry_t *e) {
  uint64_t payload[ENTRY_WORDS];
  e->ecc = 0;
  for (int w = 0; w < ENTRY_WORDS; w++) {
    int status = secded_decode(words[w], &payload[w]);
    if (status > e->ecc) e->ecc = status;
  }
  e->state = (uint8_t)payload_get(payload, 0, 3);
  e->incompressible = (uint8_t)payload_get(payload, 3, 1);
  e->length = (uint32_t)payload_get(payload, 4, 12);
  for (int k = 0; k < 7; k++) e->slot[k] = (uint32_t)payload_get(payload, 32 + 28 * k, 28);
}

static void entry_pack(const entry_t *e, uint64_t *words) {
  uint64_t payload[ENTRY_WORDS] = {0, 0, 0, 0};
  payload_set(payload, 0, 3, e->state);
  payload_set(payload, 3, 1, e->incompressible);
  payload_set(payload, 4, 12, e->length);
  for (int k = 0; k < 7; k++) payload_set(payload, 32 + 28 * k, 28, e->slot[k]);
  for (int w = 0; w < ENTRY_WORDS; w++) words[w] = ref_secded_encode(payload[w]);
}

static uint32_t chunks_of(uint32_t length) { return (length + 511) / 512; }

// Pool bounds the table is checked against, moved by RESIZE completions
static uint32_t pool_limit(void) { return geo(GEO_POOL_LIMIT); }

// Field rules of a translation entry. Returns a description of the first
// broken rule, or NULL.
static const char *entry_rule(const entry_t *e) {
  static char why[160];
  uint32_t frames = geo(GEO_MGD_CHUNKS) / 8;
  int far_ok = variant_f;
  switch (e->state) {
    case ST_ZERO:
      if (e->length) return "ZERO entry with a nonzero length";
      for (int k = 0; k < 7; k++)
        if (e->slot[k]) return "ZERO entry with a nonzero slot";
      return NULL;
    case ST_NEAR:
      if (e->slot[0] >= frames || 8ull * e->slot[0] < pool_limit()) {
        snprintf(why, sizeof(why), "NEAR entry names frame %u outside the frame pool", e->slot[0]);
        return why;
      }
      if (e->length) return "NEAR entry with a nonzero length";
      for (int k = 1; k < 7; k++)
        if (e->slot[k]) return "NEAR entry with a nonzero slot above slot 0";
      return NULL;
    case ST_COMP:
      if (e->length < 1 || e->length > 3584) {
        snprintf(why, sizeof(why), "COMP entry with length %u", e->length);
        return why;
      }
      for (uint32_t k = 0; k < 7; k++) {
        if (k < chunks_of(e->length) && e->slot[k] >= pool_limit()) {
          snprintf(why, sizeof(why), "COMP entry slot %u names chunk %u at or above the limit %u",
                   k, e->slot[k], pool_limit());
          return why;
        }
        if (k >= chunks_of(e->length) && e->slot[k]) return "COMP entry with a slot past its chunks";
      }
      return NULL;
    case ST_FAR:
      if (!far_ok) return NULL;
      if (e->slot[0] >= geo(GEO_FAR_FRAMES)) {
        snprintf(why, sizeof(why), "FAR entry names far frame %u past FAR_FRAMES", e->slot[0]);
        return why;
      }
      if (e->length) return "FAR entry with a nonzero length";
      for (int k = 1; k < 7; k++)
        if (e->slot[k]) return "FAR entry with a nonzero slot above slot 0";
      return NULL;
    default:
      return NULL;
  }
}

static void entry_read(uint32_t page, uint64_t *words) {
  uint8_t line[LINE_BYTES];
  dram_peek(((uint64_t)geo(GEO_TT_BASE) << 6) + page / 2, line);
  memcpy(words, line + 32 * (page & 1), 32);
}

static void entry_write(uint32_t page, const uint64_t *words) {
  uint8_t line[LINE_BYTES];
  uint64_t addr = ((uint64_t)geo(GEO_TT_BASE) << 6) + page / 2;
  dram_peek(addr, line);
  memcpy(line + 32 * (page & 1), words, 32);
  dram_poke(addr, line);
}

// ----------------------------------------------------------------------------
// Page content
// ----------------------------------------------------------------------------
enum { CONTENT_ZERO = 0, CONTENT_CHUNKS = 1, CONTENT_RANDOM = 2, CONTENT_EXACT = 3 };

static uint8_t lz4_block[LZ4_COMPRESSBOUND(4096)];

static int lz4_length(const uint8_t *page) {
  return LZ4_compress_default((const char *)page, (char *)lz4_block, 4096,
                              (int)sizeof(lz4_block));
}

// Random bytes up to a cut, then a short repeated motif. The block length
// grows by about one byte for each byte of the cut.
static void fill_cut(uint8_t *page, uint32_t cut, uint64_t seed) {
  for (uint32_t i = 0; i < 4096; i += 8) {
    uint64_t v = mix64(seed * 4096 + i);
    memcpy(page + i, &v, 8);
  }
  for (uint32_t i = cut; i < 4096; i++) page[i] = (uint8_t)(0x41 + (i % 13));
}

// Fills a page and returns its liblz4 block length, or -1 when no content
// with the requested length was found.
static int make_content(uint8_t *page, int kind, int param, uint64_t seed) {
  switch (kind) {
    case CONTENT_ZERO:
      memset(page, 0, 4096);
      return 0;
    case CONTENT_RANDOM:
      fill_cut(page, 4096, seed);
      return lz4_length(page);
    case CONTENT_CHUNKS: {
      uint32_t lo = 512 * (uint32_t)(param - 1) + 1;
      uint32_t hi = 512 * (uint32_t)param;
      uint32_t cut = (lo + hi) / 2 > 40 ? (lo + hi) / 2 - 40 : 16;
      for (int attempt = 0; attempt < 64; attempt++) {
        fill_cut(page, cut, seed);
        int length = lz4_length(page);
        if ((uint32_t)length >= lo && (uint32_t)length <= hi) return length;
        cut = (uint32_t)length > hi ? cut - 16 : cut + 16;
      }
      return -1;
    }
    // The length is that of the block the compressor gives (HIC-ENG-05 to
    // HIC-ENG-10), which is not the liblz4 length.
    case CONTENT_EXACT:
      if (hic_ref_lz4_find_page(param, (unsigned)seed, page) < 0) return -1;
      return hic_ref_lz4_block(page, lz4_block, (int)sizeof(lz4_block));
    default:
      return -1;
  }
}

// ----------------------------------------------------------------------------
// Loading pages into DRAM (HIC-CMD-05)
// ----------------------------------------------------------------------------
static uint32_t *chunk_used;
static uint32_t *frame_used;
static uint32_t *far_used;
static uint32_t used_chunks_cap;
static uint32_t used_frames_cap;
static uint32_t used_far_cap;

static void used_reset(void) {
  free(chunk_used);
  free(frame_used);
  free(far_used);
  used_chunks_cap = geo(GEO_MGD_CHUNKS);
  used_frames_cap = used_chunks_cap / 8;
  used_far_cap = variant_f ? geo(GEO_FAR_FRAMES) : 0;
  chunk_used = calloc(used_chunks_cap + 1, sizeof(uint32_t));
  frame_used = calloc(used_frames_cap + 1, sizeof(uint32_t));
  far_used = calloc(used_far_cap + 1, sizeof(uint32_t));
}

static void used_mark_entry(uint32_t page, const page_t *pg);

// Starts the loader's record of used locations from the pages the model
// already holds.
static void used_ensure(void) {
  if (chunk_used && used_chunks_cap == geo(GEO_MGD_CHUNKS)) return;
  used_reset();
  for (uint32_t i = 0; i < M.pages.cap; i++) {
    if (M.pages.used[i]) used_mark_entry((uint32_t)M.pages.keys[i], (page_t *)M.pages.vals[i]);
  }
}

static uint64_t load_seed = 1;

static uint32_t pick_free(uint32_t *used, uint32_t lo, uint32_t hi) {
  if (hi <= lo) return 0xFFFFFFFFu;
  uint32_t span = hi - lo;
  uint32_t start = (uint32_t)(mix64(load_seed++) % span);
  for (uint32_t i = 0; i < span; i++) {
    uint32_t index = lo + (start + i) % span;
    if (!used[index]) return index;
  }
  return 0xFFFFFFFFu;
}

static void page_set_bytes(page_t *pg, const uint8_t *bytes) {
  if (!pg->bytes) pg->bytes = malloc(4096);
  memcpy(pg->bytes, bytes, 4096);
  pg->src = SRC_BYTES;
}

// Forgets every write to a page, so its content is the loaded one.
static void page_forget_lines(uint32_t page) {
  for (int n = 0; n < PAGE_LINES; n++) {
    line_t *l = line_get(((uint64_t)page << 6) | (uint64_t)n, 0);
    if (l) {
      l->count = 0;
      l->has_base = 0;
      l->read_err_tokens = 0;
    }
  }
}

// Loads one page in the given tier. The frame argument of a near page is
// used when it is not negative, otherwise a free frame is picked. Returns
// the block length of a compressed page, 0 otherwise, or -1 on failure.
int ref_load_page(int page, int tier, int kind, int param, int frame) {
  uint8_t bytes[4096];
  entry_t e;
  uint64_t words[ENTRY_WORDS];
  int length = 0;
  used_ensure();
  page_t *pg = page_touch((uint32_t)page);
  if (pg->state == ST_NEAR && pg->frame < used_frames_cap && frame_used[pg->frame] == (uint32_t)page + 1)
    frame_used[pg->frame] = 0;
  memset(&e, 0, sizeof(e));
  memset(pg->payload, 0, sizeof(pg->payload));
  memset(pg->flip, 0, sizeof(pg->flip));
  page_forget_lines((uint32_t)page);
  pg->written = 0;
  pg->corrupt = 0;
  pg->wb_fail_run = 0;
  pg->wb_error_state = 0;
  pg->sram_lost = 0;
  e.state = (uint8_t)tier;
  if (tier == ST_NEAR) {
    uint32_t f = frame >= 0 ? (uint32_t)frame
                            : pick_free(frame_used, pool_limit() / 8, used_frames_cap);
    if (f == 0xFFFFFFFFu) {
      fail("loader: no free frame for page %d", page);
      return -1;
    }
    frame_used[f] = (uint32_t)page + 1;
    e.slot[0] = f;
    pg->frame = f;
    if (kind < 0) {
      pg->src = SRC_FRAME;
      pg->src_frame = f;
    } else {
      if (make_content(bytes, kind, param, mix64((uint64_t)page + 77)) < 0) {
        fail("loader: no content of kind %d and size %d for page %d", kind, param, page);
        return -1;
      }
      page_set_bytes(pg, bytes);
      for (int n = 0; n < PAGE_LINES; n++)
        dram_poke(((uint64_t)(geo(GEO_MGD_BASE) + f) << 6) + (uint64_t)n, bytes + 64 * n);
    }
  } else if (tier == ST_COMP) {
    length = make_content(bytes, kind, param, mix64((uint64_t)page + 77));
    if (length < 1 || length > 3584) {
      fail("loader: page %d content of kind %d gives a block of %d bytes, not a compressed page",
           page, kind, length);
      return -1;
    }
    page_set_bytes(pg, bytes);
    e.length = (uint32_t)length;
    for (uint32_t k = 0; k < chunks_of((uint32_t)length); k++) {
      uint32_t c = pick_free(chunk_used, 0, pool_limit());
      if (c == 0xFFFFFFFFu) {
        fail("loader: no free chunk for page %d", page);
        return -1;
      }
      chunk_used[c] = (uint32_t)page + 1;
      e.slot[k] = c;
      for (int n = 0; n < 8; n++) {
        uint8_t line[LINE_BYTES];
        memset(line, 0xA5, LINE_BYTES);
        uint32_t b = 512 * k + 64 * (uint32_t)n;
        if (b < (uint32_t)length)
          memcpy(line, lz4_block + b, (uint32_t)length - b < 64 ? (uint32_t)length - b : 64);
        dram_poke(((uint64_t)geo(GEO_MGD_BASE) << 6) + 8ull * c + (uint64_t)n, line);
      }
    }
  } else if (tier == ST_FAR) {
    if (make_content(bytes, kind < 0 ? CONTENT_RANDOM : kind, param,
                     mix64((uint64_t)page + 77)) < 0) {
      fail("loader: no content for far page %d", page);
      return -1;
    }
    page_set_bytes(pg, bytes);
    if (variant_f) {
      uint32_t k = frame >= 0 ? (uint32_t)frame : pick_free(far_used, 0, used_far_cap);
      if (k == 0xFFFFFFFFu || k >= used_far_cap) {
        fail("loader: no free far frame for page %d", page);
        return -1;
      }
      far_used[k] = (uint32_t)page + 1;
      e.slot[0] = k;
      pg->frame = k;
      for (int n = 0; n < PAGE_LINES; n++)
        far_poke_line(((uint64_t)(geo(GEO_FAR_BASE) + k) << 6) + (uint64_t)n, bytes + 64 * n);
    } else {
      e.slot[0] = frame >= 0 ? (uint32_t)frame : 3;
    }
  } else if (tier == ST_ERROR && frame >= 0) {
    e.slot[0] = (uint32_t)frame;
    if ((uint32_t)frame < used_frames_cap) frame_used[frame] = (uint32_t)page + 1;
  } else {
    pg->src = SRC_ZERO;
  }
  if (tier != ST_NEAR && tier != ST_COMP && tier != ST_FAR) pg->src = SRC_ZERO;
  if (tier == ST_ZERO) pg->src = SRC_ZERO;
  pg->state = (uint8_t)tier;
  entry_pack(&e, words);
  for (int w = 0; w < ENTRY_WORDS; w++) secded_decode(words[w], &pg->payload[w]);
  entry_write((uint32_t)page, words);
  return length;
}

// Marks a location of a page loaded through ref_set_entry, so that the
// bitmaps written by ref_load_bitmaps hold it.
static void used_mark_entry(uint32_t page, const page_t *pg) {
  if (pg->state == ST_NEAR && pg->frame < used_frames_cap) frame_used[pg->frame] = page + 1;
  if (pg->state == ST_FAR && variant_f && pg->frame < used_far_cap) far_used[pg->frame] = page + 1;
}

// Writes both bitmaps from the pages the model holds.
void ref_load_bitmaps(void) {
  used_ensure();
  for (uint32_t i = 0; i < M.pages.cap; i++) {
    if (M.pages.used[i]) used_mark_entry((uint32_t)M.pages.keys[i], (page_t *)M.pages.vals[i]);
  }
  uint32_t chunk_bits = used_chunks_cap;
  uint32_t frame_bits = used_frames_cap + used_far_cap;
  uint8_t line[LINE_BYTES];
  for (uint32_t base = 0; base < chunk_bits; base += 512) {
    memset(line, 0, LINE_BYTES);
    for (uint32_t b = 0; b < 512 && base + b < chunk_bits; b++)
      if (chunk_used[base + b]) line[b / 8] |= (uint8_t)(1u << (b % 8));
    dram_poke(((uint64_t)geo(GEO_CBMP_BASE) << 6) + base / 512, line);
  }
  for (uint32_t base = 0; base < frame_bits; base += 512) {
    memset(line, 0, LINE_BYTES);
    for (uint32_t b = 0; b < 512 && base + b < frame_bits; b++) {
      uint32_t index = base + b;
      int used = index < used_frames_cap ? frame_used[index] != 0
                                         : far_used[index - used_frames_cap] != 0;
      if (used) line[b / 8] |= (uint8_t)(1u << (b % 8));
    }
    dram_poke(((uint64_t)geo(GEO_FBMP_BASE) << 6) + base / 512, line);
  }
}

// ----------------------------------------------------------------------------
// Tier expectations
// ----------------------------------------------------------------------------
#define MAX_TIER_RULES 64

static struct {
  uint32_t first;
  uint32_t count;
  uint32_t states;
} tier_rule[MAX_TIER_RULES];
static uint32_t tier_rules;

// The pages of a range must be found in one of the states of the mask at
// every later table check.
void ref_expect_tiers(int first, int count, int states) {
  for (uint32_t i = 0; i < tier_rules; i++) {
    if (tier_rule[i].first == (uint32_t)first && tier_rule[i].count == (uint32_t)count) {
      tier_rule[i].states = (uint32_t)states;
      return;
    }
  }
  if (tier_rules == MAX_TIER_RULES) {
    fail("model: tier rule table full");
    return;
  }
  tier_rule[tier_rules].first = (uint32_t)first;
  tier_rule[tier_rules].count = (uint32_t)count;
  tier_rule[tier_rules].states = (uint32_t)states;
  tier_rules++;
}

static int tier_seen[8];
static uint32_t chunk_rule_lo;
static uint32_t chunk_rule_hi;

// Returns the state found in the DRAM table for a page.
int ref_table_state(int page) {
  uint64_t words[ENTRY_WORDS];
  entry_t e;
  entry_read((uint32_t)page, words);
  entry_unpack(words, &e);
  return e.ecc == 2 ? -1 : e.state;
}

// ----------------------------------------------------------------------------
// Locations kept by INIT
// ----------------------------------------------------------------------------
// INIT never frees what its pages held (HIC-CMD-04, HIC-MD-08), so their
// bitmap bits stay 1 with no page naming them until an INIT that clears the
// bitmaps. The locations come from the table after a FLUSH, taken just
// before the INIT, and are kept once that INIT completes with OK. Those of a
// page in a normal state must stay used. Those named by an error entry may
// stay used, because the fields of such an entry carry no meaning.
enum { KEEP_NONE = 0, KEEP_MAY = 1, KEEP_MUST = 2 };
enum { LOC_CHUNK = 0, LOC_FRAME = 1, LOC_FAR = 2 };

typedef struct {
  uint8_t kind;
  uint8_t rule;
  uint32_t index;
  uint32_t page;
} keep_t;

static struct {
  keep_t *list;
  uint32_t count;
  uint32_t cap;
  keep_t *pending;
  uint32_t npending;
  uint32_t pending_cap;
  uint32_t pending_first;
  uint32_t pending_count;
  int have_pending;
} K;

static void keep_add(keep_t **list, uint32_t *count, uint32_t *cap, uint8_t kind, uint8_t rule,
                     uint32_t index, uint32_t page) {
  if (*count == *cap) {
    *cap = *cap ? 2 * *cap : 64;
    *list = realloc(*list, *cap * sizeof(keep_t));
  }
  keep_t *k = &(*list)[(*count)++];
  k->kind = kind;
  k->rule = rule;
  k->index = index;
  k->page = page;
}

static void keep_reset(void) {
  free(K.list);
  free(K.pending);
  memset(&K, 0, sizeof(K));
}

// Takes the locations of a page range from the DRAM table for the next INIT.
void ref_init_keep(int first, int count) {
  K.npending = 0;
  K.pending_first = (uint32_t)first;
  K.pending_count = (uint32_t)count;
  K.have_pending = 1;
  for (uint32_t page = (uint32_t)first; page < (uint32_t)first + (uint32_t)count; page++) {
    uint64_t words[ENTRY_WORDS];
    entry_t e;
    uint8_t rule = KEEP_MUST;
    entry_read(page, words);
    entry_unpack(words, &e);
    if (e.ecc == 2) {
      page_t *pg = page_get(page);
      if (!pg || !entry_double(pg)) continue;
      entry_image(pg, 0, words);
      entry_unpack(words, &e);
      rule = KEEP_MAY;
    }
    if (e.state >= ST_ERROR) {
      for (uint32_t k = 0; k < 7 && k < chunks_of(e.length); k++)
        keep_add(&K.pending, &K.npending, &K.pending_cap, LOC_CHUNK, KEEP_MAY, e.slot[k], page);
      keep_add(&K.pending, &K.npending, &K.pending_cap, LOC_FRAME, KEEP_MAY, e.slot[0], page);
      keep_add(&K.pending, &K.npending, &K.pending_cap, LOC_FAR, KEEP_MAY, e.slot[0], page);
    } else if (e.state == ST_NEAR) {
      keep_add(&K.pending, &K.npending, &K.pending_cap, LOC_FRAME, rule, e.slot[0], page);
    } else if (e.state == ST_COMP) {
      for (uint32_t k = 0; k < 7 && k < chunks_of(e.length); k++)
        keep_add(&K.pending, &K.npending, &K.pending_cap, LOC_CHUNK, rule, e.slot[k], page);
    } else if (e.state == ST_FAR && variant_f) {
      keep_add(&K.pending, &K.npending, &K.pending_cap, LOC_FAR, rule, e.slot[0], page);
    }
  }
}

// An INIT completed. With OK its pages' locations are kept, and the clear
// forgets every kept location.
static void keep_init_done(uint32_t first, uint32_t count, int clear, int ok) {
  if (ok && clear) {
    K.count = 0;
  } else if (ok && K.have_pending && K.pending_first == first && K.pending_count == count) {
    for (uint32_t i = 0; i < K.npending; i++)
      keep_add(&K.list, &K.count, &K.cap, K.pending[i].kind, K.pending[i].rule,
               K.pending[i].index, K.pending[i].page);
  }
  K.have_pending = 0;
  K.npending = 0;
}

// ----------------------------------------------------------------------------
// Table, bitmap and data check at a quiescent point
// ----------------------------------------------------------------------------
static int page_expected(uint32_t page, uint8_t *out, uint64_t *defined) {
  page_t *pg = page_get(page);
  for (int n = 0; n < PAGE_LINES; n++) {
    uint64_t hline = ((uint64_t)page << 6) | (uint64_t)n;
    line_t *l = line_get(hline, 0);
    if (line_value(hline, l, l ? l->count : 0, out + 64 * n, &defined[n]) < 0) return -1;
  }
  (void)pg;
  return 0;
}

static int page_compare(uint32_t page, const char *where, const uint8_t *got) {
  uint8_t expect[4096];
  uint64_t defined[PAGE_LINES];
  if (page_expected(page, expect, defined) < 0) {
    fail("table check: page %u has a write without data", page);
    return 1;
  }
  for (int b = 0; b < 4096; b++) {
    if (((defined[b / 64] >> (b % 64)) & 1) && expect[b] != got[b]) {
      fail("table check: page %u %s byte %d is %02x, model %02x", page, where, b, got[b], expect[b]);
      return 1;
    }
  }
  return 0;
}

static int bit_get(uint64_t base_line, uint32_t index) {
  uint8_t line[LINE_BYTES];
  dram_peek(base_line + index / 512, line);
  return (line[(index % 512) / 8] >> (index % 8)) & 1;
}

// Called after a FLUSH completed on an idle block, so DRAM must be exact.
// Marks in held what the page's entry named before any error was injected.
static void hold_clean_entry(const page_t *pg, uint8_t *held, uint32_t chunks, uint32_t frames,
                             uint32_t far_frames) {
  uint64_t clean_words[ENTRY_WORDS];
  entry_t clean;
  entry_image(pg, 0, clean_words);
  entry_unpack(clean_words, &clean);
  for (uint32_t k = 0; k < 7 && clean.state == ST_COMP && k < chunks_of(clean.length); k++)
    if (clean.slot[k] < chunks) held[clean.slot[k]] = 1;
  if (clean.state == ST_NEAR && clean.slot[0] < frames) held[chunks + clean.slot[0]] = 1;
  if (clean.state == ST_FAR && clean.slot[0] < far_frames) held[chunks + frames + clean.slot[0]] = 1;
}

int ref_check_tables(void) {
  uint64_t before = M.errors;
  uint32_t host_pages = geo(GEO_HOST_PAGES);
  uint32_t chunks = geo(GEO_MGD_CHUNKS);
  uint32_t frames = chunks / 8;
  uint32_t far_frames = variant_f ? geo(GEO_FAR_FRAMES) : 0;
  uint32_t limit = pool_limit();
  uint32_t *chunk_owner = calloc(chunks + 1, sizeof(uint32_t));
  uint32_t *frame_owner = calloc(frames + 1, sizeof(uint32_t));
  uint32_t *far_owner = calloc(far_frames + 1, sizeof(uint32_t));
  uint8_t *held = calloc(chunks + frames + far_frames + 3, 1);
  uint8_t *keep = calloc(chunks + frames + far_frames + 3, 1);
  uint32_t *keep_page = calloc(chunks + frames + far_frames + 3, sizeof(uint32_t));
  uint8_t page_bytes[4096];
  uint8_t block[4096];
  int lz4_checked = 0;
  memset(tier_seen, 0, sizeof(tier_seen));

  for (uint32_t page = 0; page < host_pages; page++) {
    uint64_t words[ENTRY_WORDS];
    entry_t e;
    const char *why;
    entry_read(page, words);
    entry_unpack(words, &e);
    page_t *flipped = page_get(page);
    int injected = flipped && (flipped->flip[0] | flipped->flip[1] | flipped->flip[2] |
                               flipped->flip[3]) != 0;
    // An entry with a double error is never installed, so FLUSH leaves it
    // in DRAM. A corrected entry is installed dirty and FLUSH writes it back,
    // so a single error stays only in an entry that was never fetched.
    if (e.ecc == 2) {
      if (!(injected && entry_double(flipped)))
        fail("table check: entry of page %u has an uncorrectable error", page);
      // what the entry named before the errors stays used in the bitmaps
      if (injected && entry_double(flipped)) hold_clean_entry(flipped, held, chunks, frames, far_frames);
      continue;
    }
    if (e.ecc == 1 && !(injected && !flipped->fetched))
      fail("table check: entry of page %u has a single-bit error%s", page,
           injected ? " after it was fetched and corrected" : "");
    tier_seen[e.state & 7]++;
    // a reserved state, and FAR in variant N, count as ERROR (HIC-MEM-10)
    uint32_t treated =
        (e.state > ST_ERROR || (e.state == ST_FAR && !variant_f)) ? ST_ERROR : e.state;
    for (uint32_t i = 0; i < tier_rules; i++) {
      if (page >= tier_rule[i].first && page - tier_rule[i].first < tier_rule[i].count &&
          !((tier_rule[i].states >> e.state) & 1) && !((tier_rule[i].states >> treated) & 1))
        fail("table check: page %u is in state %u, expected one of mask %02x", page, e.state,
             tier_rule[i].states);
    }
    why = entry_rule(&e);
    if (why) {
      fail("table check: page %u: %s", page, why);
      continue;
    }
    page_t *pg = page_get(page);
    int known = pg != NULL || line_get((uint64_t)page << 6, 0) != NULL;
    switch (e.state) {
      case ST_ZERO:
        if (known) {
          memset(page_bytes, 0, sizeof(page_bytes));
          page_compare(page, "as a zero page", page_bytes);
        }
        break;
      case ST_NEAR:
        if (frame_owner[e.slot[0]])
          fail("table check: frame %u named by pages %u and %u", e.slot[0],
               frame_owner[e.slot[0]] - 1, page);
        frame_owner[e.slot[0]] = page + 1;
        for (int n = 0; n < PAGE_LINES; n++)
          dram_peek(((uint64_t)(geo(GEO_MGD_BASE) + e.slot[0]) << 6) + (uint64_t)n,
                    page_bytes + 64 * n);
        page_compare(page, "in its frame", page_bytes);
        break;
      case ST_COMP: {
        for (uint32_t k = 0; k < chunks_of(e.length); k++) {
          if (chunk_owner[e.slot[k]])
            fail("table check: chunk %u named by pages %u and %u", e.slot[k],
                 chunk_owner[e.slot[k]] - 1, page);
          chunk_owner[e.slot[k]] = page + 1;
          if (e.slot[k] >= chunk_rule_lo && e.slot[k] < chunk_rule_hi)
            fail("table check: page %u holds chunk %u inside the range %u to %u that must be empty",
                 page, e.slot[k], chunk_rule_lo, chunk_rule_hi - 1);
          for (int n = 0; n < 8 && 512 * k + 64 * (uint32_t)n < e.length; n++)
            dram_peek(((uint64_t)geo(GEO_MGD_BASE) << 6) + 8ull * e.slot[k] + (uint64_t)n,
                      block + 512 * k + 64 * n);
        }
        // a block the test corrupted on purpose is only checked for ownership
        if (pg && pg->corrupt) break;
        int out = LZ4_decompress_safe((const char *)block, (char *)page_bytes, (int)e.length, 4096);
        lz4_checked++;
        if (out != 4096)
          fail("table check: page %u block of %u bytes decodes to %d bytes with liblz4", page,
               e.length, out);
        else
          page_compare(page, "decoded by liblz4", page_bytes);
        break;
      }
      case ST_FAR:
        if (!variant_f) break;
        if (far_owner[e.slot[0]])
          fail("table check: far frame %u named by pages %u and %u", e.slot[0],
               far_owner[e.slot[0]] - 1, page);
        far_owner[e.slot[0]] = page + 1;
        for (int n = 0; n < PAGE_LINES; n++)
          far_peek_line(((uint64_t)(geo(GEO_FAR_BASE) + e.slot[0]) << 6) + (uint64_t)n,
                        page_bytes + 64 * n);
        page_compare(page, "in its far frame", page_bytes);
        break;
      default:
        // A lost SRAM copy leaves what the page held used in the bitmaps.
        if (pg && pg->sram_lost == SRAM_LOST) hold_clean_entry(pg, held, chunks, frames, far_frames);
        // An error entry keeps naming what the page held (HIC-MD-08).
        for (uint32_t k = 0; k < 7 && k < chunks_of(e.length); k++)
          if (e.slot[k] < chunks) held[e.slot[k]] = 1;
        if (e.slot[0] < frames) held[chunks + e.slot[0]] = 1;
        if (e.slot[0] < far_frames) held[chunks + frames + e.slot[0]] = 1;
        break;
    }
  }

  // locations kept by INIT, indexed as the bitmaps are
  for (uint32_t i = 0; i < K.count; i++) {
    const keep_t *k = &K.list[i];
    uint32_t index;
    if (k->kind == LOC_CHUNK && k->index < chunks)
      index = k->index;
    else if (k->kind == LOC_FRAME && k->index < frames)
      index = chunks + k->index;
    else if (k->kind == LOC_FAR && k->index < far_frames)
      index = chunks + frames + k->index;
    else
      continue;
    if (k->rule > keep[index]) {
      keep[index] = k->rule;
      keep_page[index] = k->page;
    }
  }

  // bitmaps (HIC-MEM-05)
  uint64_t cbmp = (uint64_t)geo(GEO_CBMP_BASE) << 6;
  uint64_t fbmp = (uint64_t)geo(GEO_FBMP_BASE) << 6;
  int bad = 0;
  for (uint32_t c = 0; c < chunks && bad < 8; c++) {
    int bit = bit_get(cbmp, c);
    int owned = chunk_owner[c] != 0;
    if (owned && !bit) {
      fail("table check: chunk %u of page %u is free in the chunk bitmap", c, chunk_owner[c] - 1);
      bad++;
    } else if (keep[c] == KEEP_MUST && (owned || !bit)) {
      fail("table check: chunk %u, which INIT of page %u keeps used, is %s", c, keep_page[c],
           owned ? "named by another page" : "free in the chunk bitmap");
      bad++;
    } else if (bit && !owned && !held[c] && !keep[c]) {
      fail("table check: chunk %u is used in the chunk bitmap but named by no page%s", c,
           c >= limit ? " (above the pool limit)" : "");
      bad++;
    }
  }
  for (uint32_t f = 0; f < frames + far_frames && bad < 16; f++) {
    int bit = bit_get(fbmp, f);
    uint32_t owner = f < frames ? frame_owner[f] : far_owner[f - frames];
    if (owner && !bit) {
      fail("table check: frame bitmap index %u of page %u is free", f, owner - 1);
      bad++;
    } else if (keep[chunks + f] == KEEP_MUST && (owner || !bit)) {
      fail("table check: frame bitmap index %u, which INIT of page %u keeps used, is %s", f,
           keep_page[chunks + f], owner ? "named by another page" : "free");
      bad++;
    } else if (bit && !owner && !held[chunks + f] && !keep[chunks + f]) {
      fail("table check: frame bitmap index %u is used but named by no page%s", f,
           (f < frames && 8ull * f < limit) ? " (below the pool limit)" : "");
      bad++;
    }
  }
  printf("INFO tables: zero=%d near=%d comp=%d far=%d error=%d, %d blocks decoded by liblz4, "
         "%u locations kept by INIT, %llu errors\n",
         tier_seen[0], tier_seen[1], tier_seen[2], tier_seen[3],
         tier_seen[4] + tier_seen[5] + tier_seen[6] + tier_seen[7], lz4_checked, K.count,
         (unsigned long long)(M.errors - before));
  free(chunk_owner);
  free(frame_owner);
  free(far_owner);
  free(held);
  free(keep);
  free(keep_page);
  return (int)(M.errors - before);
}

int ref_tier_count(int state) { return tier_seen[state & 7]; }

// Frames of the frame pool the loader has not handed to a page.
int ref_free_frames(void) {
  used_ensure();
  int count = 0;
  for (uint32_t f = pool_limit() / 8; f < used_frames_cap; f++) count += !frame_used[f];
  return count;
}

// ----------------------------------------------------------------------------
// Test expectations
// ----------------------------------------------------------------------------
// A record a directed test expects. Migration and far records carry no host
// fields, and a record of a host line takes them from the burst that is
// issued next for that line.
void ref_expect_elog(int code, uint64_t addr, int write, int resp, int mandatory) {
  erec_t *e = erec_add((uint8_t)code, NULL, addr, (uint8_t)resp, 0, mandatory);
  e->write = (uint8_t)write;
  e->check_host = 1;
  e->host_from_aw = code == EC_ALLOC_TO || code == EC_DEM_RD || code == EC_DEM_WR ||
                    code == EC_PINNED || code == EC_NOT_IMPL;
}

// No compressed page may hold a chunk in [lo, hi) at later table checks.
void ref_expect_no_chunks(int lo, int hi) {
  chunk_rule_lo = (uint32_t)lo;
  chunk_rule_hi = (uint32_t)hi;
}

// Counts the compressed pages of the DRAM table with a chunk in [lo, hi).
int ref_pages_with_chunks(int lo, int hi) {
  int count = 0;
  for (uint32_t page = 0; page < geo(GEO_HOST_PAGES); page++) {
    uint64_t words[ENTRY_WORDS];
    entry_t e;
    entry_read(page, words);
    entry_unpack(words, &e);
    if (e.ecc == 2 || e.state != ST_COMP || e.length < 1 || e.length > 3584) continue;
    for (uint32_t k = 0; k < chunks_of(e.length); k++) {
      if (e.slot[k] >= (uint32_t)lo && e.slot[k] < (uint32_t)hi) {
        count++;
        break;
      }
    }
  }
  return count;
}

// Counts the pages of a range found in a state in the DRAM table.
int ref_pages_in_state(int first, int count, int state) {
  int n = 0;
  for (int page = first; page < first + count; page++)
    if (ref_table_state(page) == state) n++;
  return n;
}

// Checks the outcome of a demote of a page against the parse the
// specification gives (HIC-MIG-02, HIC-ENG-05 to HIC-ENG-10). A block of at
// most 3,584 bytes must be stored byte for byte, and a longer one must leave
// the page near with its incompressible flag set. Call after a FLUSH.
int ref_check_parse(int page) {
  uint64_t before = M.errors;
  uint64_t words[ENTRY_WORDS];
  uint64_t defined[PAGE_LINES];
  uint8_t bytes[4096];
  static uint8_t expect_block[4096 + 512];
  uint8_t stored[4096];
  entry_t e;
  if (page_expected((uint32_t)page, bytes, defined) < 0) {
    fail("parse check: page %d has a write without data", page);
    return 1;
  }
  for (int n = 0; n < PAGE_LINES; n++) {
    if (defined[n] != ~0ull) {
      fail("parse check: page %d line %d is not fully known to the model", page, n);
      return 1;
    }
  }
  int length = hic_ref_lz4_block(bytes, expect_block, (int)sizeof(expect_block));
  entry_read((uint32_t)page, words);
  entry_unpack(words, &e);
  if (e.ecc) {
    fail("parse check: entry of page %d is not a clean codeword", page);
  } else if (length == 0) {
    if (e.state != ST_ZERO) fail("parse check: all-zero page %d is in state %u", page, e.state);
  } else if (length > HIC_REF_BLOCK_MAX) {
    if (e.state != ST_NEAR || !e.incompressible)
      fail("parse check: page %d with a %d-byte block is in state %u with incompressible %u, "
           "expected NEAR with the flag set",
           page, length, e.state, e.incompressible);
  } else if (e.state != ST_COMP || e.length != (uint32_t)length) {
    fail("parse check: page %d with a %d-byte block is in state %u with length %u, expected "
         "COMP of that length",
         page, length, e.state, e.length);
  } else {
    for (uint32_t k = 0; k < chunks_of(e.length); k++)
      for (uint32_t n = 0; n < 8 && 512 * k + 64 * n < e.length; n++)
        dram_peek(((uint64_t)geo(GEO_MGD_BASE) << 6) + 8ull * e.slot[k] + n,
                  stored + 512 * k + 64 * n);
    for (int b = 0; b < length; b++) {
      if (stored[b] != expect_block[b]) {
        fail("parse check: page %d block byte %d is %02x, the parse gives %02x", page, b,
             stored[b], expect_block[b]);
        break;
      }
    }
  }
  printf("INFO parse check: page %d block %d bytes, entry state %u length %u incompressible %u\n",
         page, length, e.state, e.length, e.incompressible);
  return (int)(M.errors - before);
}

// Sets the incompressible flag of the near pages of a range that hold the
// DRAM pattern, whose block never fits in seven chunks (HIC-MIG-02), so that
// background demotion passes over them (HIC-POL-04).
void ref_mark_incompressible(int first, int count) {
  for (uint32_t page = (uint32_t)first; page < (uint32_t)first + (uint32_t)count; page++) {
    page_t *pg = page_get(page);
    uint64_t words[ENTRY_WORDS];
    if (!pg || pg->state != ST_NEAR || pg->src != SRC_FRAME) continue;
    payload_set(pg->payload, 3, 1, 1);
    entry_image(pg, 1, words);
    entry_write(page, words);
  }
}

// Marks the block of a compressed page as corrupted by the test, so that
// table checks no longer decode it.
void ref_block_corrupt(int page) { page_touch((uint32_t)page)->corrupt = 1; }

// Returns slot k of a page's entry in the DRAM table.
int ref_table_slot(int page, int k) {
  uint64_t words[ENTRY_WORDS];
  entry_t e;
  entry_read((uint32_t)page, words);
  entry_unpack(words, &e);
  return (int)e.slot[k % 7];
}

// Lets reads of a page answer SLVERR from now on, for pages that may enter
// the error state.
void ref_allow_errors(int page) {
  window_add((uint32_t)page, 0, ~0ull, 0);
}

// ----------------------------------------------------------------------------
// Downstream accesses
// ----------------------------------------------------------------------------
static int tt_region(uint64_t dline, uint32_t *page0) {
  uint64_t first = (uint64_t)geo(GEO_TT_BASE) << 6;
  uint64_t count = ((uint64_t)geo(GEO_HOST_PAGES) + 1) / 2;
  if (dline >= first && dline < first + count) {
    *page0 = (uint32_t)((dline - first) * 2);
    return 1;
  }
  return 0;
}

static int bmp_region(uint64_t dline) {
  uint64_t chunk_lines = ((uint64_t)geo(GEO_MGD_CHUNKS) + 511) / 512;
  uint64_t frame_lines =
      ((uint64_t)geo(GEO_MGD_CHUNKS) / 8 + (variant_f ? geo(GEO_FAR_FRAMES) : 0) + 511) / 512;
  uint64_t cbmp = (uint64_t)geo(GEO_CBMP_BASE) << 6;
  uint64_t fbmp = (uint64_t)geo(GEO_FBMP_BASE) << 6;
  return (dline >= cbmp && dline < cbmp + chunk_lines) ||
         (dline >= fbmp && dline < fbmp + frame_lines);
}

static int mgd_region(uint64_t dline) {
  uint64_t first = (uint64_t)geo(GEO_MGD_BASE) << 6;
  return dline >= first && dline < first + (uint64_t)geo(GEO_MGD_CHUNKS) * 8;
}

static const char *class_name(int id) {
  static const char *names[4] = {"demand", "demand", "metadata", "migration"};
  return names[(id >> 6) & 3];
}

// Downstream traffic with migrations: a demand write is matched to the
// oldest waiting host write of the same line offset with the same strobes
// and strobed bytes, because the frame a page occupies is not known here.
static int dram_rd_full(int id, uint64_t dline, int resp, uint64_t cycle) {
  uint64_t before = M.errors;
  int cls = (id >> 6) & 3;
  if (bmp_region(dline)) {
    if (cls != 2)
      fail("%s read of bitmap line %09llx (id %02x)", class_name(id), (unsigned long long)dline, id);
  } else if (mgd_region(dline)) {
    if (cls == 2) {
      fail("metadata read of managed line %09llx (id %02x)", (unsigned long long)dline, id);
    } else if (cls < 2 && resp != RESP_OKAY) {
      M.loose_read_errors++;
      erec_t *e = erec_add(EC_DEM_RD, NULL, 0, RESP_SLVERR, cycle, 1);
      e->info = (uint32_t)resp;
      e->check_info = 1;
      e->any_addr = 1;
    } else if (cls == 3 && resp != RESP_OKAY) {
      erec_t *e = erec_add(EC_MIG_RD, NULL, 0, 0, cycle, 0);
      e->any_addr = 1;
      e->sets_irq = 0;
    }
  } else {
    fail("downstream read of line %09llx (%s, id %02x) at cycle %llu outside the table, the "
         "bitmaps and the managed region",
         (unsigned long long)dline, class_name(id), id, (unsigned long long)cycle);
  }
  return (int)(M.errors - before);
}

static version_t *pend_match(uint64_t dline, uint64_t mask, const uint8_t *bytes,
                             uint64_t *hline_out) {
  for (uint32_t i = 0; i < M.npend; i++) {
    uint64_t hline = M.pend_hline[i];
    if ((hline & 63) != (dline & 63)) continue;
    line_t *l = line_get(hline, 0);
    if (!l || M.pend_ver[i] >= l->count) continue;
    version_t *v = &l->list[M.pend_ver[i]];
    if (v->state != V_PEND || v->down_seen || !v->have_data || v->strb != mask) continue;
    int same = 1;
    for (int b = 0; b < LINE_BYTES && same; b++)
      if (((mask >> b) & 1) && bytes[b] != v->data[b]) same = 0;
    if (!same) continue;
    // an older version of the line that still waits goes first
    int older = 0;
    for (uint32_t k = 0; k < M.pend_ver[i]; k++)
      if (l->list[k].state == V_PEND && !l->list[k].down_seen) older = 1;
    if (older) continue;
    *hline_out = hline;
    pend_remove(hline, M.pend_ver[i]);
    return v;
  }
  return NULL;
}

static int demand_write_seen(uint64_t dline, uint64_t mask, const uint8_t *bytes, int resp,
                             uint64_t cycle, int far) {
  uint64_t hline;
  version_t *v = pend_match(dline, mask, bytes, &hline);
  if (!v) {
    fail("%s demand write of line %09llx at cycle %llu (strobes %016llx) matches no waiting "
         "host write of line offset %llu",
         far ? "far" : "DRAM", (unsigned long long)dline, (unsigned long long)cycle,
         (unsigned long long)mask, (unsigned long long)(dline & 63));
    return 1;
  }
  v->down_seen = 1;
  if (resp != RESP_OKAY) {
    v->state = V_FAIL;
    v->down_err = 1;
    erec_t *e = erec_add(EC_DEM_WR, NULL, hline << 6, RESP_SLVERR, cycle, 1);
    e->write = 1;
    e->id = v->id;
    e->port = v->port;
    e->check_host = 1;
    e->info = (uint32_t)resp | (far ? 4u : 0u);
    e->check_info = 1;
  } else {
    v->state = V_OK;
  }
  return 0;
}

static int dram_wr_full(int id, uint64_t dline, const uint8_t *bytes, uint64_t mask, int resp,
                        uint64_t cycle) {
  uint64_t before = M.errors;
  int cls = (id >> 6) & 3;
  if (bmp_region(dline)) {
    if (cls != 2)
      fail("%s write of bitmap line %09llx (id %02x)", class_name(id), (unsigned long long)dline,
           id);
  } else if (mgd_region(dline)) {
    if (cls == 2)
      fail("metadata write of managed line %09llx (id %02x)", (unsigned long long)dline, id);
    else if (cls < 2)
      demand_write_seen(dline, mask, bytes, resp, cycle, 0);
    else if (resp != RESP_OKAY) {
      erec_t *e = erec_add(EC_MIG_WR, NULL, 0, 0, cycle, 0);
      e->any_addr = 1;
    }
  } else {
    fail("downstream write of line %09llx (%s, id %02x) at cycle %llu outside the table, the "
         "bitmaps and the managed region",
         (unsigned long long)dline, class_name(id), id, (unsigned long long)cycle);
  }
  return (int)(M.errors - before);
}

static int far_region(uint64_t fline) {
  uint64_t first = (uint64_t)geo(GEO_FAR_BASE) << 6;
  return fline >= first && fline < first + (uint64_t)geo(GEO_FAR_FRAMES) * 64;
}

int ref_far_rd(int id, uint64_t fline, int resp, uint64_t cycle) {
  uint64_t before = M.errors;
  int cls = (id >> 6) & 3;
  if (!far_region(fline)) {
    fail("far read of line %09llx outside the far region", (unsigned long long)fline);
  } else if (resp != RESP_OKAY) {
    if (cls < 2) {
      M.loose_read_errors++;
      erec_t *e = erec_add(EC_DEM_RD, NULL, 0, RESP_SLVERR, cycle, 1);
      e->info = (uint32_t)resp | 4u;
      e->check_info = 1;
      e->any_addr = 1;
    } else {
      erec_t *e = erec_add(EC_FAR, NULL, 0, 0, cycle, 0);
      e->any_addr = 1;
    }
  }
  return (int)(M.errors - before);
}

int ref_far_wr(int id, uint64_t fline, const svBitVecVal *data, const svBitVecVal *strb, int resp,
               uint64_t cycle) {
  uint64_t before = M.errors;
  int cls = (id >> 6) & 3;
  uint64_t mask = (uint64_t)strb[0] | ((uint64_t)strb[1] << 32);
  if (!far_region(fline)) {
    fail("far write of line %09llx outside the far region", (unsigned long long)fline);
  } else if (cls < 2) {
    demand_write_seen(fline, mask, (const uint8_t *)data, resp, cycle, 1);
  } else if (resp != RESP_OKAY) {
    erec_t *e = erec_add(EC_FAR, NULL, 0, 0, cycle, 0);
    e->any_addr = 1;
  }
  return (int)(M.errors - before);
}

int ref_dram_rd(int mport, int id, uint64_t dline, int resp, uint64_t cycle) {
  uint64_t before = M.errors;
  uint32_t page0;
  (void)mport;
  if (tt_region(dline, &page0)) {
    if (((id >> 6) & 3) != 2)
      fail("%s read of table line %09llx (id %02x)", class_name(id), (unsigned long long)dline,
           id);
    if (resp == RESP_OKAY) {
      for (uint32_t half = 0; half < 2; half++) {
        page_t *fetched = page_get(page0 + half);
        if (fetched) fetched->fetched = 1;
      }
    }
    if (resp != RESP_OKAY) {
      window_add(page0, 0, cycle + FILL_SLACK, 1);
      window_add(page0 + 1, 0, cycle + FILL_SLACK, 0);
      erec_add(EC_META_FILL, NULL, (uint64_t)page0 << 12, RESP_SLVERR, cycle, 1)->check_host = 1;
    }
    M.cnt[HIC_REF_CNT_META_FILLS]++;
  } else {
    return dram_rd_full(id, dline, resp, cycle);
  }
  return (int)(M.errors - before);
}

int ref_dram_wr(int mport, int id, uint64_t dline, const svBitVecVal *data,
                const svBitVecVal *strb, int resp, uint64_t cycle) {
  uint64_t before = M.errors;
  uint32_t page0;
  uint64_t mask = (uint64_t)strb[0] | ((uint64_t)strb[1] << 32);
  const uint8_t *bytes = (const uint8_t *)data;
  (void)mport;
  if (tt_region(dline, &page0)) {
    int half;
    if (mask == 0x00000000FFFFFFFFull)
      half = 0;
    else if (mask == 0xFFFFFFFF00000000ull)
      half = 1;
    else {
      fail("metadata write to line %09llx with strobes %016llx, expected one 32-byte entry",
           (unsigned long long)dline, (unsigned long long)mask);
      return 1;
    }
    uint32_t page = page0 + half;
    page_t *pg = page_get(page);
    page_t clean;
    if (!pg) {
      memset(&clean, 0, sizeof(clean));
      pg = &clean;
    }
    entry_t seen;
    const char *why;
    uint64_t got[ENTRY_WORDS];
    memcpy(got, bytes + 32 * half, 32);
    entry_unpack(got, &seen);
    why = entry_rule(&seen);
    if (((id >> 6) & 3) != 2)
      fail("%s write of table line %09llx (id %02x)", class_name(id), (unsigned long long)dline,
           id);
    if (seen.ecc)
      fail("write-back of page %u entry is not a clean codeword (word0 %016llx)", page,
           (unsigned long long)got[0]);
    else if (why)
      fail("write-back of page %u entry: %s", page, why);
    else if (pg->wb_fail_run >= 2 && seen.state != ST_ERROR)
      fail("write-back of page %u entry after a failed retry holds state %u, expected ERROR",
           page, seen.state);
    else if (pg->sram_lost == SRAM_LOST && seen.state != ST_ERROR)
      fail("write-back of page %u entry after a double error in its dirty SRAM copy holds "
           "state %u, expected ERROR", page, seen.state);
    if (resp != RESP_OKAY) {
      if (pg != &clean) {
        if (pg->wb_fail_run < 255) pg->wb_fail_run++;
        if (pg->wb_fail_run == 2) {
          pg->wb_error_state = 1;
          if (!pg->pinned) pinned_total++;
          pg->pinned = 1;
          erec_add(EC_META_WB, NULL, (uint64_t)page << 12, RESP_SLVERR, cycle, 1);
          window_add(page, 0, cycle + FILL_SLACK, 0);
        } else if (pg->wb_fail_run > 2) {
          erec_add(EC_META_WB, NULL, (uint64_t)page << 12, RESP_SLVERR, cycle, 0);
        }
      }
    } else if (pg != &clean) {
      if (pg->wb_fail_run >= 2) payload_set(pg->payload, 0, 3, ST_ERROR);
      pg->flip[0] = pg->flip[1] = pg->flip[2] = pg->flip[3] = 0;
      pg->wb_fail_run = 0;
      if (pg->pinned) pinned_total--;
      pg->pinned = 0;
    }
    M.cnt[HIC_REF_CNT_META_WBS]++;
  } else {
    return dram_wr_full(id, dline, bytes, mask, resp, cycle);
  }
  return (int)(M.errors - before);
}

// ----------------------------------------------------------------------------
// Setup
// ----------------------------------------------------------------------------
void ref_reset(void) {
  for (int p = 0; p < 2; p++) {
    for (int i = 0; i < 256; i++) {
      burst_t *b;
      while ((b = bq_pop(&M.rq[p][i])) != NULL) burst_free(b);
      while ((b = bq_pop(&M.bq[p][i])) != NULL) burst_free(b);
    }
  }
  if (M.lines.cap) {
    for (uint32_t i = 0; i < M.lines.cap; i++) {
      if (M.lines.used[i]) free(((line_t *)M.lines.vals[i])->list);
    }
    hmap_free(&M.lines, 1);
    for (uint32_t i = 0; i < M.pages.cap; i++) {
      if (M.pages.used[i]) free(((page_t *)M.pages.vals[i])->bytes);
    }
    hmap_free(&M.pages, 1);
  }
  uint64_t errors = M.errors;
  free(M.pend_hline);
  free(M.pend_ver);
  memset(&M, 0, sizeof(M));
  ctl_reset();
  tier_rules = 0;
  keep_reset();
  chunk_rule_lo = chunk_rule_hi = 0;
  free(chunk_used);
  chunk_used = NULL;
  early_count[0] = early_count[1] = 0;
  pinned_total = 0;
  nfailed_read = 0;
  M.errors = errors;
  hmap_init(&M.lines, 1 << 16);
  hmap_init(&M.pages, 1 << 14);
}

void ref_set_entry(int page, int state, int frame, int flip_a, int flip_b, svBitVecVal *image) {
  page_t *pg = page_get((uint32_t)page);
  if (!pg) {
    pg = calloc(1, sizeof(page_t));
    hmap_put(&M.pages, (uint32_t)page, pg);
  }
  memset(pg->payload, 0, sizeof(pg->payload));
  memset(pg->flip, 0, sizeof(pg->flip));
  pg->state = (uint8_t)state;
  pg->frame = (uint32_t)frame;
  pg->wb_fail_run = 0;
  pg->wb_error_state = 0;
  pg->sram_lost = 0;
  if (pg->pinned) pinned_total--;
  pg->pinned = 0;
  payload_set(pg->payload, 0, 3, (uint64_t)state);
  payload_set(pg->payload, 32, 28, (uint64_t)frame);
  pg->src = state == ST_NEAR ? SRC_FRAME : SRC_ZERO;
  pg->src_frame = (uint32_t)frame;
  pg->written = 0;
  pg->fetched = 0;
  if (flip_a >= 0) pg->flip[(flip_a >> 6) & 3] ^= 1ull << (flip_a & 63);
  if (flip_b >= 0) pg->flip[(flip_b >> 6) & 3] ^= 1ull << (flip_b & 63);
  uint64_t words[ENTRY_WORDS];
  entry_image(pg, 1, words);
  memcpy(image, words, 32);
}

void ref_entry_clean(int page, svBitVecVal *image) {
  page_t *pg = page_get((uint32_t)page);
  uint64_t words[ENTRY_WORDS] = {0, 0, 0, 0};
  if (pg) {
    page_t expect = *pg;
    if (pg->wb_error_state) payload_set(expect.payload, 0, 3, ST_ERROR);
    // nothing of a lost entry is known but its new state
    if (pg->sram_lost == SRAM_LOST) {
      memset(expect.payload, 0, sizeof(expect.payload));
      payload_set(expect.payload, 0, 3, ST_ERROR);
    }
    entry_image(&expect, 0, words);
  }
  memcpy(image, words, 32);
}

// Flips one bit of a page's entry in DRAM, keeping everything else.
void ref_flip_entry(int page, int flip) {
  page_t *pg = page_touch((uint32_t)page);
  uint64_t words[ENTRY_WORDS];
  pg->flip[(flip >> 6) & 3] ^= 1ull << (flip & 63);
  pg->fetched = 0;
  entry_image(pg, 1, words);
  entry_write((uint32_t)page, words);
}

// A double error injected into the dirty SRAM copy of a page's entry. The
// first host line to read it finds it, unless a migration or command finds
// it first, whose record names no host request (HIC-ERR-03).
void ref_sram_double_dirty(int page, int host_finds) {
  page_t *pg = page_touch((uint32_t)page);
  if (host_finds) {
    pg->sram_lost = SRAM_FIND;
    return;
  }
  pg->sram_lost = SRAM_LOST;
  erec_t *e = erec_add(EC_META_UNC, NULL, (uint64_t)page << 12, RESP_OKAY, 0, 1);
  e->info = 1;
  e->check_info = 1;
  e->check_host = 1;
}

void ref_allow(int page, uint64_t lo, uint64_t hi) {
  window_add((uint32_t)page, lo, hi, 0);
  if (M.nwin > 0) M.win[M.nwin - 1].pinned_ok = 1;
}

void ref_pattern(uint64_t line, svBitVecVal *data) { ref_pattern_line(line, (uint8_t *)data); }

void ref_encode(uint64_t data, uint64_t *cw) { *cw = ref_secded_encode(data); }

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
static int geo_index(int addr) {
  if (addr >= 0x010 && addr <= 0x030 && (addr & 3) == 0) return (addr - 0x010) / 4;
  return -1;
}

static int reg_mapped(int addr) {
  if (addr < 0x034) return 1;
  if (addr >= 0x160 && addr <= 0x174) return 1;
  if (addr >= 0x200 && addr < 0x200 + 4 * HIC_REF_CNTS) return 1;
  if (addr == 0x2FC) return 1;
  return 0;
}

void ref_set_variant(int far) { variant_f = far; }

static uint32_t lane_merge(uint32_t old, uint32_t data, int strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++) {
    if ((strb >> i) & 1) mask |= 0xFFu << (8 * i);
  }
  return (old & ~mask) | (data & mask);
}

// ----------------------------------------------------------------------------
// Policy set, epochs, commands and interrupts
// ----------------------------------------------------------------------------
#define POLICY_REGS     8
#define EPOCH_SLACK     8
#define CMD_RING        256
#define IRQ_CMD_DONE    1u
#define IRQ_ERROR       2u
#define IRQ_ELOG_OVF    4u
#define IRQ_POLICY      8u

// EPOCH_CYCLES follows the EPOCH_CYCLES_RESET parameter the testbench gives
static uint32_t policy_reset[POLICY_REGS] = {0, 0, 6, 64, 64, 256, 1000000, 2};
static const uint32_t policy_mask[POLICY_REGS] = {0xFF,       0xFF,       0xF,        0xFFFF,
                                                  0x0FFFFFFF, 0x0FFFFFFF, 0xFFFFFFFF, 0xF};

typedef struct {
  uint8_t op;
  uint8_t tag;
  uint32_t arg[3];
  uint32_t status_mask;
  uint32_t count_lo;
  uint32_t count_hi;
  uint64_t push_cycle;
} cmd_t;

static struct {
  uint32_t shadow[POLICY_REGS];
  uint32_t active[POLICY_REGS];
  int commit_pending;
  uint64_t commit_cycle;
  int epoch_steady;
  uint64_t release_cycle;
  uint32_t epoch_last;
  uint32_t alloc_timeout;
  uint32_t cmd_data[4];
  cmd_t cmd[CMD_RING];
  uint32_t cmd_head;
  uint32_t cmd_tail;
  int have_expect;
  uint32_t expect_mask;
  uint32_t expect_lo;
  uint32_t expect_hi;
  uint32_t ranges[4][2];
  int nranges;
  uint32_t irq_must;
  uint32_t irq_may;
  uint32_t irq_enable;
  int ovf_cleared;
  int far_state;
  int gap;
  int enabled_once;
} X;

static void ctl_reset(void) {
  memset(&X, 0, sizeof(X));
  memcpy(X.shadow, policy_reset, sizeof(X.shadow));
  memcpy(X.active, policy_reset, sizeof(X.active));
  X.epoch_steady = 1;
  X.alloc_timeout = 0x1000;
}

void ref_mark_release(uint64_t cycle) { X.release_cycle = cycle; }

void ref_set_epoch_reset(int cycles) { policy_reset[6] = (uint32_t)cycles; }

static uint32_t epoch_length(void) { return X.active[6] < 64 ? 64 : X.active[6]; }

// A commit is copied at the first tick after it, so it is certain once a
// whole epoch and the slack have passed.
static void policy_settle(uint64_t cycle) {
  if (X.commit_pending && cycle > X.commit_cycle + epoch_length() + EPOCH_SLACK) {
    if (X.shadow[6] != X.active[6]) X.epoch_steady = 0;
    memcpy(X.active, X.shadow, sizeof(X.active));
    X.commit_pending = 0;
    X.irq_must |= IRQ_POLICY;
  }
}

static void irq_event(uint8_t code, int mandatory) {
  if (code == EC_META_UNC || code == EC_META_FILL || code == EC_META_WB || code == EC_MALFORMED ||
      code == EC_FAR) {
    X.irq_may |= IRQ_ERROR;
    if (mandatory) X.irq_must |= IRQ_ERROR;
  }
  X.irq_may |= IRQ_ELOG_OVF;
}

// Expected outcome of the next pushed command, unless it is invalid.
void ref_cmd_expect(int status_mask, int count_lo, int count_hi) {
  X.have_expect = 1;
  X.expect_mask = (uint32_t)status_mask;
  X.expect_lo = (uint32_t)count_lo;
  X.expect_hi = (uint32_t)count_hi;
}

static int range_bad(uint32_t first, uint32_t count) {
  return count == 0 || (uint64_t)first + count > geo(GEO_HOST_PAGES);
}

static uint32_t cmd_outstanding(void);

static void cmd_evaluate(cmd_t *c) {
  int bad = 0;
  c->status_mask = 1u << HIC_REF_CPL_OK;
  c->count_lo = 0;
  c->count_hi = 0xFFFFFFFFu;
  switch (c->op) {
    case 0x01:
      bad = range_bad(c->arg[0], c->arg[1]) ||
            ((c->arg[2] & 1) && !(c->arg[0] == 0 && c->arg[1] == geo(GEO_HOST_PAGES)));
      c->count_hi = c->arg[1];
      break;
    case 0x02:
      bad = (c->arg[0] % 4096) != 0 || c->arg[0] > geo(GEO_MGD_CHUNKS);
      // both bounds already at the limit, known only with no command ahead
      if (!bad && !cmd_outstanding() && !X.gap && c->arg[0] == pool_limit()) c->count_hi = 0;
      break;
    case 0x03:
      bad = range_bad(c->arg[0], c->arg[1]) || X.nranges == 4;
      if (!bad) {
        X.ranges[X.nranges][0] = c->arg[0];
        X.ranges[X.nranges][1] = c->arg[1];
        X.nranges++;
      }
      break;
    case 0x04: {
      int found = -1;
      bad = range_bad(c->arg[0], c->arg[1]);
      for (int i = 0; i < X.nranges && !bad; i++)
        if (X.ranges[i][0] == c->arg[0] && X.ranges[i][1] == c->arg[1]) found = i;
      if (found < 0) bad = 1;
      else {
        X.ranges[found][0] = X.ranges[X.nranges - 1][0];
        X.ranges[found][1] = X.ranges[X.nranges - 1][1];
        X.nranges--;
      }
      c->count_lo = c->count_hi = 0;
      break;
    }
    case 0x05:
      bad = c->arg[1] == 0 || (uint64_t)c->arg[0] + c->arg[1] > pool_limit();
      break;
    case 0x06:
      bad = !variant_f;
      if (!bad && X.far_state == 0) c->count_lo = c->count_hi = 0;
      break;
    case 0x07:
      bad = !variant_f;
      c->count_lo = c->count_hi = 0;
      break;
    case 0x08:
      break;
    default:
      bad = 1;
      break;
  }
  if (bad) {
    c->status_mask = 1u << HIC_REF_CPL_BAD_COMMAND;
    c->count_lo = c->count_hi = 0;
  } else if (X.have_expect) {
    c->status_mask = X.expect_mask;
    if (X.expect_lo > c->count_lo) c->count_lo = X.expect_lo;
    if (X.expect_hi < c->count_hi) c->count_hi = X.expect_hi;
  }
  X.have_expect = 0;
}

static uint32_t cmd_outstanding(void) { return X.cmd_tail - X.cmd_head; }

int ref_cmd_outstanding(void) { return (int)cmd_outstanding(); }

static void cmd_apply(const cmd_t *c, uint32_t status) {
  switch (c->op) {
    case 0x01:
      keep_init_done(c->arg[0], c->arg[1], (int)(c->arg[2] & 1), status == HIC_REF_CPL_OK);
      if (status != HIC_REF_CPL_OK) break;
      for (uint32_t p = c->arg[0]; p < c->arg[0] + c->arg[1]; p++) {
        page_t *pg = page_get(p);
        if (pg) {
          pg->state = ST_ZERO;
          pg->src = SRC_ZERO;
          pg->written = 0;
          pg->corrupt = 0;
          pg->wb_error_state = 0;
          pg->sram_lost = 0;
          memset(pg->payload, 0, sizeof(pg->payload));
          memset(pg->flip, 0, sizeof(pg->flip));
        }
        page_forget_lines(p);
      }
      break;
    case 0x02:
      if (status == HIC_REF_CPL_OK) {
        M.geo[GEO_POOL_LIMIT] = c->arg[0];
        X.gap = 0;
      } else if (status != HIC_REF_CPL_BAD_COMMAND) {
        X.gap = 1;
      }
      break;
    case 0x06:
      if (status == HIC_REF_CPL_OK) X.far_state = 0;
      else if (status == HIC_REF_CPL_ERROR || status == HIC_REF_CPL_NO_SPACE) X.far_state = 1;
      break;
    case 0x07:
      if (status == HIC_REF_CPL_OK) X.far_state = 1;
      break;
    default:
      break;
  }
}

// ----------------------------------------------------------------------------
// Space prediction (HIC-MIG-12, HIC-CMD-08)
// ----------------------------------------------------------------------------
// A walker move that allocates a frame pauses while the free frames are at or
// below FRAME_LOW_WM, and its command may end NO_SPACE four ticks later. A
// RESIZE shrink ends NO_SPACE when the chunks below the new limit run out.
// Between exact points the model knows only the table at the last one and
// the pages the host has touched since, so it predicts that NO_SPACE may
// happen when the worst case of the specification runs out: every touched
// compressed page (and written zero page, and in F touched far page) takes a
// frame by a demand or heat promote, every command since the mark took all
// it could and demotion frees nothing. Up to SPACE_HELD frames are neither
// named by an entry nor free, so frames are short when this worst case
// leaves at most FRAME_LOW_WM + SPACE_HELD frames that no near or error page
// names. A shortage of frames also needs three whole epochs, which must lie
// between the push and the completion. Frames that a completed shrink hands
// to the frame pool are not counted, as the rule does not count them.
//
// With POLICY_EN.DEMOTE set, each epoch since the mark may demote
// DEMOTE_BUDGET pages into seven chunks each. Every near page may be demoted
// once the budget can be lifted (free frames below FRAME_HIGH_WM), and also
// with DEMOTE clear once a walk may have paused for frames since the mark.
#define SPACE_HELD 73

void ref_space_mark(int on, uint64_t cycle) {
  uint32_t pages = geo(GEO_HOST_PAGES);
  uint32_t limit = pool_limit();
  uint32_t frames = geo(GEO_MGD_CHUNKS) / 8;
  uint8_t *frame_held;
  if (S.pages != pages) {
    free(S.state);
    free(S.chunks);
    free(S.top_chunk);
    free(S.slots);
    free(S.touched);
    S.pages = pages;
    S.state = calloc(pages ? pages : 1, 1);
    S.chunks = calloc(pages ? pages : 1, 1);
    S.top_chunk = calloc(pages ? pages : 1, sizeof(uint32_t));
    S.slots = calloc(pages ? pages : 1, sizeof(*S.slots));
    S.touched = calloc(pages ? pages : 1, 1);
  }
  S.on = on;
  S.cycle = cycle;
  S.limit = limit;
  S.frames_taken = 0;
  S.chunks_taken = 0;
  S.moved_in = 0;
  S.recovery = 0;
  S.last_short = -1;
  S.near_pages = 0;
  memset(S.touched, 0, pages ? pages : 1);
  frame_held = calloc(frames ? frames : 1, 1);
  for (uint32_t page = 0; page < pages; page++) {
    uint64_t words[ENTRY_WORDS];
    entry_t e;
    entry_read(page, words);
    entry_unpack(words, &e);
    S.state[page] = e.ecc == 2 ? ST_ERROR : e.state;
    S.chunks[page] = 0;
    S.top_chunk[page] = 0;
    if (e.ecc == 2) continue;
    if ((e.state == ST_NEAR || e.state == ST_ERROR) && e.slot[0] < frames) frame_held[e.slot[0]] = 1;
    if (e.state == ST_NEAR) S.near_pages++;
    if (e.state == ST_COMP && e.length >= 1 && e.length <= 3584) {
      S.chunks[page] = (uint8_t)chunks_of(e.length);
      for (uint32_t k = 0; k < S.chunks[page]; k++) {
        S.slots[page][k] = e.slot[k];
        if (e.slot[k] > S.top_chunk[page]) S.top_chunk[page] = e.slot[k];
      }
    }
  }
  S.free_frames = 0;
  for (uint32_t f = (limit + 7) / 8; f < frames; f++) S.free_frames += !frame_held[f];
  free(frame_held);
}

int ref_space_predicted(void) { return (int)S.predicted; }

// Free frame count R of HIC-MIG-12 at the last mark
int ref_space_free(void) { return (int)S.free_frames; }

// Prediction of the last completion of a space-taking command: -1 when none
// was judged since the mark, else 1 for a shortage
int ref_space_last(void) { return S.last_short; }

// Frames a command may take, from the table at the mark
static uint32_t space_frames_needed(const cmd_t *c) {
  uint32_t need = 0;
  if (c->op == 0x03) {
    for (uint32_t p = c->arg[0]; p < c->arg[0] + c->arg[1] && p < S.pages; p++)
      need += S.state[p] == ST_COMP;
  } else if (c->op == 0x06) {
    for (uint32_t p = 0; p < S.pages; p++) need += S.state[p] == ST_FAR;
  } else if (c->op == 0x02 && c->arg[0] > pool_limit()) {
    need = (c->arg[0] - pool_limit()) / 8;
  }
  return need;
}

// Chunks a shrink evacuates or a COMPACT moves, from the table at the mark
static uint32_t space_chunks_needed(const cmd_t *c) {
  uint32_t need = 0;
  if (c->op == 0x05) {
    for (uint32_t p = 0; p < S.pages; p++)
      for (uint32_t k = 0; k < S.chunks[p]; k++)
        if (S.slots[p][k] >= c->arg[0] && S.slots[p][k] - c->arg[0] < c->arg[1]) {
          need += S.chunks[p];
          break;
        }
    return need;
  }
  if (c->op != 0x02 || c->arg[0] >= pool_limit()) return 0;
  for (uint32_t p = 0; p < S.pages; p++)
    if (S.chunks[p] && S.top_chunk[p] >= c->arg[0]) need += S.chunks[p];
  return need;
}

static uint64_t space_promotes(void) {
  uint64_t promotes = 0;
  for (uint32_t p = 0; p < S.pages; p++) {
    uint8_t t = S.touched[p];
    if ((S.state[p] == ST_COMP && t) || (S.state[p] == ST_ZERO && (t & 2)) ||
        (S.state[p] == ST_FAR && t))
      promotes++;
  }
  return promotes;
}

// Worst case of the frames that no near or error page names, once the
// command has taken all it could
static int64_t space_frames_left(const cmd_t *c, uint64_t promotes) {
  return (int64_t)S.free_frames - S.frames_taken - (int64_t)promotes -
         (int64_t)space_frames_needed(c);
}

static uint64_t policy_max(int reg) {
  return X.active[reg] > X.shadow[reg] ? X.active[reg] : X.shadow[reg];
}

static int space_frames_short(const cmd_t *c, uint64_t promotes) {
  return space_frames_left(c, promotes) <= (int64_t)(policy_max(4) + SPACE_HELD);
}

static int space_budget_lifted(const cmd_t *c, uint64_t promotes) {
  return S.recovery ||
         space_frames_left(c, promotes) < (int64_t)(policy_max(5) + SPACE_HELD);
}

// Shortest epoch that the active or shadow set can give
static uint64_t space_epoch_min(void) {
  uint64_t active = X.active[6] < 64 ? 64 : X.active[6];
  uint64_t shadow = X.shadow[6] < 64 ? 64 : X.shadow[6];
  return active < shadow ? active : shadow;
}

static int space_short(const cmd_t *c, uint64_t cycle) {
  uint64_t promotes;
  int demote = ((X.active[7] | X.shadow[7]) & 1) != 0;
  if (!S.on || (c->op != 0x02 && c->op != 0x03 && c->op != 0x06)) return 0;
  promotes = space_promotes();
  if (c->op == 0x02 && c->arg[0] < pool_limit()) {
    uint64_t used = 0;
    uint64_t need = space_chunks_needed(c) + S.chunks_taken;
    uint64_t demotes = 0;
    for (uint32_t p = 0; p < S.pages; p++)
      if (S.chunks[p] && S.top_chunk[p] < c->arg[0]) used += S.chunks[p];
    if (demote) demotes = policy_max(3) * ((cycle - S.cycle) / epoch_length() + 1);
    if (space_budget_lifted(c, promotes) || demotes > S.near_pages + promotes + S.moved_in)
      demotes = S.near_pages + promotes + S.moved_in;
    need += 7 * demotes;
    return used + need > c->arg[0];
  }
  if (cycle < c->push_cycle + 3 * space_epoch_min()) return 0;
  return space_frames_short(c, promotes);
}

// Frames the worst case leaves above FRAME_LOW_WM + SPACE_HELD for a command
// of frames pushed now, so 0 or less predicts a shortage
int ref_space_frames_margin(int op, int arg0, int arg1) {
  cmd_t c;
  memset(&c, 0, sizeof(c));
  c.op = (uint8_t)op;
  c.arg[0] = (uint32_t)arg0;
  c.arg[1] = (uint32_t)arg1;
  return (int)(space_frames_left(&c, space_promotes()) - (int64_t)(policy_max(4) + SPACE_HELD));
}

// The worst case of a completed command stays taken until the next mark,
// and a walk that may have been short of frames may have recovered them by
// demotion.
static void space_account(const cmd_t *c) {
  if (!S.on) return;
  if ((c->op == 0x02 && c->arg[0] > pool_limit()) || c->op == 0x03 || c->op == 0x06)
    if (space_frames_short(c, space_promotes())) S.recovery = 1;
  S.frames_taken += space_frames_needed(c);
  if (c->op == 0x03 || c->op == 0x06) S.moved_in += space_frames_needed(c);
  S.chunks_taken += space_chunks_needed(c);
}

// Checks the head completion against the oldest command not yet completed.
int ref_cpl_check(uint32_t d0, uint32_t d1, uint64_t cycle) {
  uint64_t before = M.errors;
  if (!cmd_outstanding()) {
    fail("completion opcode %02x tag %02x status %u with no command pushed", d0 & 0xFF,
         (d0 >> 8) & 0xFF, (d0 >> 16) & 0xF);
    return 1;
  }
  cmd_t *c = &X.cmd[X.cmd_head % CMD_RING];
  uint32_t status = (d0 >> 16) & 0xF;
  int judged = S.on && (c->op == 0x02 || c->op == 0x03 || c->op == 0x06);
  if (judged) S.last_short = space_short(c, cycle);
  if ((d0 & 0xFF) != c->op || ((d0 >> 8) & 0xFF) != c->tag)
    fail("completion opcode %02x tag %02x, expected opcode %02x tag %02x (push order)", d0 & 0xFF,
         (d0 >> 8) & 0xFF, c->op, c->tag);
  else if (status == HIC_REF_CPL_NO_SPACE && !((c->status_mask >> status) & 1) &&
           (c->status_mask & (1u << HIC_REF_CPL_OK)) && judged) {
    if (S.last_short) S.predicted++;
    else
      fail("completion of opcode %02x tag %02x: status NO_SPACE after %llu cycles where the worst "
           "case of HIC-MIG-12 leaves space", c->op, c->tag,
           (unsigned long long)(cycle - c->push_cycle));
  } else if (!((c->status_mask >> status) & 1))
    fail("completion of opcode %02x tag %02x: status %u, expected one of mask %x", c->op, c->tag,
         status, c->status_mask);
  else if (d1 < c->count_lo || d1 > c->count_hi)
    fail("completion of opcode %02x tag %02x: count %u, expected %u to %u", c->op, c->tag, d1,
         c->count_lo, c->count_hi);
  else if (c->op == 0x01 && status == HIC_REF_CPL_OK && d1 != c->arg[1])
    fail("completion of INIT tag %02x: status OK with count %u, expected every page, %u", c->tag,
         d1, c->arg[1]);
  if (d0 & 0xFFF00000u) fail("completion word 0 %08x has reserved bits set", d0);
  space_account(c);
  cmd_apply(c, status);
  X.cmd_head++;
  X.irq_must |= IRQ_CMD_DONE;
  return (int)(M.errors - before);
}

int ref_cpl_status(void) {
  if (!cmd_outstanding()) return -1;
  cmd_t *c = &X.cmd[X.cmd_head % CMD_RING];
  return (int)c->status_mask;
}

int ref_irq_must(void) { return (int)X.irq_must; }

int ref_irq_enable(void) { return (int)X.irq_enable; }

static int reg_mapped_full(int addr) {
  if (addr <= 0x034) return 1;
  if (addr >= 0x040 && addr <= 0x060) return 1;
  if (addr >= 0x080 && addr <= 0x0A0) return 1;
  if (addr >= 0x100 && addr <= 0x114) return 1;
  if (addr >= 0x120 && addr <= 0x12C) return 1;
  if (addr == 0x140 || addr == 0x144) return 1;
  return 0;
}

// Registers of Section 9 other than identification, geometry, the error
// log and the counters. Returns 1 when the offset was handled here.
static int apb_wr_full(int addr, uint32_t data, int strb, int slverr, uint64_t cycle) {
  uint32_t value;
  policy_settle(cycle);
  if (addr == 0x034) {
    X.alloc_timeout = lane_merge(X.alloc_timeout, data, strb);
  } else if (addr >= 0x040 && addr <= 0x05C) {
    int i = (addr - 0x040) / 4;
    X.shadow[i] = lane_merge(X.shadow[i], data, strb) & policy_mask[i];
  } else if (addr == 0x060) {
    if ((strb & 1) && (data & 1) && !X.commit_pending) {
      X.commit_pending = 1;
      X.commit_cycle = cycle;
      X.irq_may |= IRQ_POLICY;
    }
  } else if (addr >= 0x100 && addr <= 0x10C) {
    int i = (addr - 0x100) / 4;
    X.cmd_data[i] = lane_merge(X.cmd_data[i], data, strb);
  } else if (addr == 0x110) {
    if (strb) {
      uint32_t out = cmd_outstanding();
      if (slverr && out < 8)
        fail("CMD_PUSH answered PSLVERR with %u commands outstanding", out);
      else if (!slverr && out >= 17)
        fail("CMD_PUSH accepted with %u commands outstanding, more than both queues hold", out);
      if (!slverr) {
        cmd_t *c = &X.cmd[X.cmd_tail % CMD_RING];
        c->op = (uint8_t)(X.cmd_data[0] & 0xFF);
        c->tag = (uint8_t)((X.cmd_data[0] >> 8) & 0xFF);
        c->arg[0] = X.cmd_data[1];
        c->arg[1] = X.cmd_data[2];
        c->arg[2] = X.cmd_data[3];
        c->push_cycle = cycle;
        cmd_evaluate(c);
        X.cmd_tail++;
        X.irq_may |= IRQ_CMD_DONE;
      } else {
        X.have_expect = 0;
      }
    } else if (slverr) {
      fail("CMD_PUSH with no strobe answered PSLVERR");
    }
    return 1;
  } else if (addr == 0x128) {
    // popped by the testbench after ref_cpl_check
  } else if (addr == 0x140) {
    value = lane_merge(0, data, strb) & 0xF;
    X.irq_must &= ~value;
    if (value & IRQ_ELOG_OVF) X.ovf_cleared = 1;
  } else if (addr == 0x144) {
    X.irq_enable = lane_merge(X.irq_enable, data, strb) & 0xF;
  } else if (!reg_mapped_full(addr)) {
    return 0;
  }
  if (slverr) fail("APB write %03x = %08x: PSLVERR, expected none", addr, data);
  return 1;
}

static int apb_rd_full(int addr, uint32_t data, int slverr, uint64_t cycle) {
  uint32_t expect = 0;
  uint32_t mask = 0xFFFFFFFFu;
  policy_settle(cycle);
  if (addr == 0x034) {
    expect = X.alloc_timeout;
  } else if (addr >= 0x040 && addr <= 0x05C) {
    expect = X.shadow[(addr - 0x040) / 4];
    if (!variant_f && addr == 0x05C) mask = 0x3;
  } else if (addr == 0x060) {
    // a commit reads 1 until its copy, and a copy seen here is certain
    if (X.commit_pending) {
      mask = 0;
      if (!(data & 1)) {
        X.commit_cycle = 0;
        X.commit_pending = 1;
        if (X.shadow[6] != X.active[6]) X.epoch_steady = 0;
        memcpy(X.active, X.shadow, sizeof(X.active));
        X.commit_pending = 0;
        X.irq_must |= IRQ_POLICY;
      } else if (cycle > X.commit_cycle + epoch_length() + 4 * EPOCH_SLACK) {
        fail("POLICY_COMMIT still reads 1 %llu cycles after the commit, epoch %u cycles",
             (unsigned long long)(cycle - X.commit_cycle), epoch_length());
      }
    }
  } else if (addr >= 0x080 && addr <= 0x09C) {
    int i = (addr - 0x080) / 4;
    expect = X.active[i];
    if (X.commit_pending && X.shadow[i] != X.active[i]) {
      mask = 0;
      if (data != X.active[i] && data != X.shadow[i])
        fail("APB read %03x: %08x, expected the active %08x or the committed %08x", addr, data,
             X.active[i], X.shadow[i]);
    }
    if (!variant_f && addr == 0x09C) mask &= 0x3;
  } else if (addr == 0x0A0) {
    mask = 0;
    if (data < X.epoch_last)
      fail("EPOCH %u read after %u, it went back", data, X.epoch_last);
    if (X.epoch_steady && !X.commit_pending) {
      uint64_t since = cycle - X.release_cycle;
      uint64_t lo = since > EPOCH_SLACK ? (since - EPOCH_SLACK) / epoch_length() : 0;
      uint64_t hi = (since + EPOCH_SLACK) / epoch_length();
      if (data < (uint32_t)lo || data > (uint32_t)hi)
        fail("EPOCH %u at %llu cycles after reset with EPOCH_CYCLES %u, expected %llu to %llu",
             data, (unsigned long long)since, epoch_length(), (unsigned long long)lo,
             (unsigned long long)hi);
    }
    X.epoch_last = data;
  } else if (addr >= 0x100 && addr <= 0x10C) {
    expect = X.cmd_data[(addr - 0x100) / 4];
    if (addr == 0x100) mask = 0xFFFF;
  } else if (addr == 0x110 || addr == 0x128) {
    expect = 0;
  } else if (addr == 0x114) {
    mask = ~0x10Fu;
    if ((data & 0xF) + ((data >> 8) & 1) > cmd_outstanding())
      fail("CMD_STATUS %08x with only %u commands outstanding", data, cmd_outstanding());
  } else if (addr == 0x120 || addr == 0x124) {
    if (cmd_outstanding()) mask = 0;
  } else if (addr == 0x12C) {
    mask = ~0xFu;
    if ((data & 0xF) > cmd_outstanding() || (data & 0xF) > 8)
      fail("CPL_STATUS %08x with %u commands outstanding", data, cmd_outstanding());
  } else if (addr == 0x140) {
    mask = ~0xFu;
    if ((data & X.irq_must) != X.irq_must || (data & 0xF & ~(X.irq_may | X.irq_must)))
      fail("IRQ_STATUS %x, bits %x must be set and only bits %x may be", data & 0xF, X.irq_must,
           X.irq_may | X.irq_must);
  } else if (addr == 0x144) {
    expect = X.irq_enable;
  } else if (!reg_mapped_full(addr)) {
    return 0;
  }
  if (slverr) fail("APB read %03x: PSLVERR, expected none", addr);
  if ((data & mask) != (expect & mask))
    fail("APB read %03x: %08x, expected %08x (mask %08x)", addr, data, expect, mask);
  return 1;
}

int ref_apb_wr(int addr, uint32_t data, int slverr, uint64_t cycle) {
  return ref_apb_wr_strb(addr, data, 0xF, slverr, cycle);
}

int ref_apb_wr_strb(int addr, uint32_t data, int strb, int slverr, uint64_t cycle) {
  uint64_t before = M.errors;
  addr &= ~3;
  int expect_err = 0;
  int g = geo_index(addr);
  if (!reg_mapped(addr) && apb_wr_full(addr, data, strb, slverr, cycle))
    return (int)(M.errors - before);
  if (addr == 0x034 && apb_wr_full(addr, data, strb, slverr, cycle))
    return (int)(M.errors - before);
  if (!reg_mapped(addr) || addr == 0x000 || addr == 0x004) {
    expect_err = !reg_mapped(addr);
  } else if (g >= 0) {
    if (M.locked)
      expect_err = 1;
    else
      M.geo[g] = lane_merge(M.geo[g], data, strb) & 0x0FFFFFFFu;
  } else if (addr == 0x008) {
    M.ctrl = lane_merge(M.ctrl, data, strb) & 1;
    if (M.ctrl & 1) {
      if (!X.enabled_once && variant_f && geo(GEO_FAR_FRAMES)) X.far_state = 1;
      X.enabled_once = 1;
      M.locked = 1;
    }
  } else if (addr == 0x2FC) {
    if ((strb & 1) && (data & 1)) {
      for (int i = 0; i < HIC_REF_CNTS; i++) M.cnt[i] = M.cnt_hi[i] = 0;
      M.cnt[HIC_REF_CNT_META_WBS] = 0;
      M.cnt[HIC_REF_CNT_DEMAND] = 0;
    }
  }
  if (!!slverr != expect_err)
    fail("APB write %03x = %08x strobes %x: PSLVERR %d, expected %d", addr, data, strb & 0xF,
         slverr, expect_err);
  return (int)(M.errors - before);
}

// Returns the expected PSLVERR and, through the mask, which data bits are checked.
int ref_apb_rd(int addr, uint32_t data, int slverr, uint64_t cycle) {
  uint64_t before = M.errors;
  addr &= ~3;
  int expect_err = !reg_mapped(addr);
  uint32_t expect = 0;
  uint32_t mask = 0xFFFFFFFFu;
  int g = geo_index(addr);
  if ((expect_err || addr == 0x034) && apb_rd_full(addr, data, slverr, cycle))
    return (int)(M.errors - before);
  if (expect_err) {
    expect = 0;
  } else if (addr == 0x000) {
    expect = 0x48494D43u;
  } else if (addr == 0x004) {
    expect = variant_f ? 0x00010001u : 0x00000001u;
  } else if (addr == 0x008) {
    expect = M.ctrl;
  } else if (addr == 0x00C) {
    // reads are made on an idle block
    expect = (M.ctrl & 1) | (M.locked ? 2u : 0u) | 4u;
    // migrations and commands may run in the background
    mask = ~0x3Cu;
    if (!cmd_outstanding()) {
      expect |= (uint32_t)X.gap << 6;
      mask |= 0x40u;
      if (variant_f && X.far_state >= 0) {
        expect |= (uint32_t)X.far_state << 4;
        mask |= 0x30u;
      }
    }
  } else if (g >= 0) {
    expect = M.geo[g];
    if (g == GEO_POOL_LIMIT && cmd_outstanding()) mask = 0;
  } else if (addr >= 0x200 && addr < 0x200 + 4 * HIC_REF_CNTS) {
    int idx = (addr - 0x200) / 4;
    if ((idx == HIC_REF_CNT_ZERO_RD || idx == HIC_REF_CNT_ERR_PAGE) &&
        M.cnt_hi[idx] > M.cnt[idx]) {
      mask = 0;
      if (data < (uint32_t)M.cnt[idx] || data > (uint32_t)M.cnt_hi[idx])
        fail("APB read %03x (counter %d): %u, expected %llu to %llu", addr, idx, data,
             (unsigned long long)M.cnt[idx], (unsigned long long)M.cnt_hi[idx]);
    } else if (idx == HIC_REF_CNT_RD_LINES || idx == HIC_REF_CNT_WR_LINES ||
        idx == HIC_REF_CNT_HOST_ERR || idx == HIC_REF_CNT_ZERO_RD ||
        idx == HIC_REF_CNT_ERR_PAGE) {
      expect = (uint32_t)M.cnt[idx];
    } else if (idx == HIC_REF_CNT_META_WB) {
      expect = (uint32_t)M.cnt[HIC_REF_CNT_META_WBS];
    } else {
      mask = 0;
    }
  } else if (addr == 0x170 || addr == 0x2FC) {
    expect = 0;
  } else {
    mask = 0;
  }
  if (!!slverr != expect_err)
    fail("APB read %03x: PSLVERR %d, expected %d", addr, slverr, expect_err);
  if ((data & mask) != (expect & mask))
    fail("APB read %03x: %08x, expected %08x (mask %08x)", addr, data, expect, mask);
  return (int)(M.errors - before);
}

// ----------------------------------------------------------------------------
// Error log
// ----------------------------------------------------------------------------
int ref_elog_record(uint32_t d0, uint32_t d1, uint32_t d2, uint32_t d3, uint64_t cycle) {
  uint64_t before = M.errors;
  uint8_t code = d0 & 0xFF;
  uint8_t id = (d0 >> 8) & 0xFF;
  uint8_t port = (d0 >> 16) & 1;
  uint8_t write = (d0 >> 17) & 1;
  uint8_t resp = (d0 >> 18) & 3;
  uint64_t addr = ((uint64_t)(d2 & 0xFF) << 32) | d1;
  uint32_t info = d2 >> 8;
  if (d3 > cycle) fail("error log record cycle %u is later than the read at %llu", d3,
                       (unsigned long long)cycle);
  // Records with an exact address are tried first, so that an any-address
  // record of one page cannot take the record another page must have.
  for (uint32_t n = 0; n < 2 * M.nerec; n++) {
    erec_t *e = &M.erec[n % M.nerec];
    if ((n < M.nerec) == (e->any_addr != 0)) continue;
    if (e->matched || e->code != code) continue;
    if (e->check_host && (e->port != port || e->write != write || e->id != id || e->resp != resp))
      continue;
    if (e->check_info && e->info != info) continue;
    int addr_ok;
    if (e->any_addr) {
      // a demand read record names a line answered SLVERR, with that line's
      // ID and port (HIC-ERR-03)
      if (code == EC_DEM_RD)
        addr_ok = resp == RESP_SLVERR && write == 0 && failed_read_take(addr, id, port);
      else
        addr_ok = (addr & 0xFFF) == 0 && id == 0 && port == 0 && write == 0 && resp == 0;
      if (!addr_ok) continue;
      e->matched = 1;
      return 0;
    }
    switch (code) {
      case EC_META_FILL:
        addr_ok = (addr & 0xFFF) == 0 && ((addr >> 12) & ~1ull) == (e->addr >> 12);
        break;
      case EC_META_WB:
        addr_ok = addr == e->addr && id == 0 && port == 0 && write == 0 && resp == 0;
        break;
      case EC_DEM_RD:
        addr_ok = addr == e->addr && write == 0 && resp == RESP_SLVERR &&
                  failed_read_take(addr, id, port);
        break;
      case EC_DEM_WR:
        addr_ok = addr == e->addr && write == e->write && resp == RESP_SLVERR;
        break;
      case EC_META_UNC:
        // A broken SRAM copy is marked by whichever line of the burst that
        // reached it first gets the write-back buffer, so any of its lines
        // may be named.
        if (e->check_info && e->info == 1 && e->resp == RESP_SLVERR)
          addr_ok = (addr & 0x3F) == 0 && (addr >> 12) == (e->addr >> 12);
        else
          addr_ok = addr == e->addr;
        break;
      default:
        addr_ok = addr == e->addr;
        break;
    }
    if (!addr_ok) continue;
    e->matched = 1;
    return 0;
  }
  fail("error log record code %02x id %02x port %d write %d resp %s addr %010llx info %06x "
       "matches no expected record",
       code, id, port, write, resp_name(resp), (unsigned long long)addr, info);
  return (int)(M.errors - before);
}

// Called when the testbench has drained the log. Checks the expected records
// against what was read, given the overflow state, and forgets them.
int ref_elog_done(int count_read, int overflow, int dropped) {
  uint64_t before = M.errors;
  // ELOG_OVF may have been cleared since the drop, while OVERFLOW stays
  // until the testbench clears it after this call.
  if (overflow && !X.ovf_cleared) X.irq_must |= IRQ_ELOG_OVF;
  X.ovf_cleared = 0;
  uint32_t mandatory = 0, unmatched = 0;
  for (uint32_t i = 0; i < M.nerec; i++) {
    if (M.erec[i].mandatory) mandatory++;
    if (M.erec[i].mandatory && !M.erec[i].matched) unmatched++;
  }
  if (!overflow) {
    if (unmatched)
      fail("error log: %u expected records missing (%d read, %u expected)", unmatched, count_read,
           mandatory);
    if (dropped) fail("error log: %d records dropped without overflow", dropped);
  } else if (mandatory && (uint32_t)(count_read + dropped) < mandatory) {
    fail("error log: %d read plus %d dropped, fewer than the %u expected", count_read, dropped,
         mandatory);
  }
  M.nerec = 0;
  nfailed_read = 0;
  return (int)(M.errors - before);
}

int ref_elog_expected(void) {
  uint32_t n = 0;
  for (uint32_t i = 0; i < M.nerec; i++) n += M.erec[i].mandatory;
  return (int)n;
}

// ----------------------------------------------------------------------------
// End of test
// ----------------------------------------------------------------------------
int ref_outstanding(void) { return (int)M.outstanding; }

int ref_end_check(void) {
  uint64_t before = M.errors;
  if (M.outstanding) fail("%u host bursts still outstanding at the end", M.outstanding);
  if (early_count[0] || early_count[1]) fail("W beats accepted without their AW");
  for (uint32_t i = 0; i < M.lines.cap; i++) {
    if (!M.lines.used[i]) continue;
    line_t *l = (line_t *)M.lines.vals[i];
    if (l->read_err_tokens)
      fail("host line %09llx: %u injected downstream read errors never reached the host",
           (unsigned long long)M.lines.keys[i], l->read_err_tokens);
  }
  for (uint32_t i = 0; i < M.nwin; i++) {
    if (M.win[i].needs_hit && M.win[i].hits == 0) {
      // a fill for the other entry of the line is also legal, so only report
      // when neither page of the pair was answered with an error
      if (i + 1 < M.nwin && M.win[i + 1].page == M.win[i].page + 1 && M.win[i + 1].hits) continue;
      fail("metadata fill error on page %u at cycle %llu reached no host request", M.win[i].page,
           (unsigned long long)(M.win[i].hi - FILL_SLACK));
    }
  }
  return (int)(M.errors - before);
}

int ref_errors(void) { return (int)M.errors; }

int ref_counter(int index) { return (int)(uint32_t)M.cnt[index]; }

uint64_t ref_lines_checked(void) { return M.read_lines_checked + M.write_lines_checked; }

// Prints every burst still waiting for its response, for a test that stops
// on a stall.
void ref_dump_pending(uint64_t cycle) {
  for (int port = 0; port < 2; port++)
    for (int id = 0; id < 256; id++)
      for (int write = 0; write < 2; write++)
        for (burst_t *b = write ? M.bq[port][id].head : M.rq[port][id].head; b; b = b->next_id) {
          uint8_t state = b->beats ? ref_table_state((int)b->lines[0].page) : 0;
          printf("INFO pending %s port %d id %d addr %09llx page %u (table state %u), "
                 "beat %u of %u, accepted %llu cycles ago\n",
                 write ? "write" : "read", port, id, (unsigned long long)b->addr,
                 b->beats ? b->lines[0].page : 0, state, b->beat, b->beats,
                 (unsigned long long)(cycle - b->accept_cycle));
        }
  fflush(stdout);
}
