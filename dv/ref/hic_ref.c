// ============================================================================
// hic_ref.c : transaction-level reference model of the block
// ============================================================================

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hic_ref.h"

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
} page_t;

enum { K_DATA = 0, K_ZERO = 1, K_ERR = 2 };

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
  hmap_t frames;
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

  // counters
  uint64_t cnt[16];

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
  if (l && l->has_base) {
    memcpy(out, l->base, LINE_BYTES);
  } else if (pg && pg->state == ST_NEAR) {
    ref_pattern_line(near_dram_line(pg->frame, hline), out);
  } else {
    memset(out, 0, LINE_BYTES);
  }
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
  return e;
}

// ----------------------------------------------------------------------------
// Host bursts
// ----------------------------------------------------------------------------
static int pinned_total;

static int pinned_in_set(uint32_t page) {
  int count = 0;
  if (pinned_total < 8) return 0;
  for (uint32_t i = 0; i < M.pages.cap; i++) {
    if (!M.pages.used[i]) continue;
    page_t *pg = (page_t *)M.pages.vals[i];
    if (pg->pinned && ((uint32_t)M.pages.keys[i] & 511) == (page & 511)) count++;
  }
  return count;
}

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
    if (pg && entry_double(pg)) {
      rl->kind = K_ERR;
      rl->resp = RESP_SLVERR;
      erec_t *e = erec_add(EC_META_UNC, b, (uint64_t)rl->page << 12, RESP_SLVERR, cycle, i == 0);
      e->info = 0;
      e->check_info = 1;
      // whether a double error in a fetched entry counts as a failed fill,
      // which carries the request's ID, is not settled, so either is taken
      e->check_host = 0;
      continue;
    }
    if (!(pg && pg->pinned) && pinned_in_set(rl->page) >= 8) {
      rl->kind = K_ERR;
      rl->resp = RESP_SLVERR;
      // records written after the lookup carry no AXI ID
      erec_t *e = erec_add(EC_PINNED, b, rl->hline << 6, RESP_SLVERR, cycle, 1);
      e->id = 0;
      continue;
    }
    if (pg && pg->wb_error_state) state = ST_ERROR;
    if (state >= ST_ERROR) {
      rl->kind = K_ERR;
      rl->resp = RESP_SLVERR;
      M.cnt[HIC_REF_CNT_ERR_PAGE]++;
    } else if (state == ST_NEAR) {
      rl->kind = K_DATA;
    } else if (state == ST_ZERO && !write) {
      rl->kind = K_ZERO;
    } else {
      rl->kind = K_ERR;
      rl->resp = RESP_SLVERR;
      erec_t *e = erec_add(EC_NOT_IMPL, b, rl->hline << 6, RESP_SLVERR, cycle, 1);
      e->id = 0;
      e->info = state;
      e->check_info = 1;
    }
  }
  return b;
}

static void drain_early(int port);

int ref_ar(int port, int id, uint64_t addr, int len, int size, int burst, uint64_t cycle) {
  uint64_t before = M.errors;
  burst_t *b = burst_new(port, id, 0, addr, (uint32_t)len, (uint32_t)size, (uint32_t)burst, cycle);
  bq_push(&M.rq[port][id], b);
  M.outstanding++;
  return (int)(M.errors - before);
}

int ref_aw(int port, int id, uint64_t addr, int len, int size, int burst, uint64_t cycle) {
  uint64_t before = M.errors;
  burst_t *b = burst_new(port, id, 1, addr, (uint32_t)len, (uint32_t)size, (uint32_t)burst, cycle);
  for (uint32_t i = 0; i < b->beats; i++) {
    rline_t *rl = &b->lines[i];
    if (b->port_resp != RESP_OKAY) continue;
    version_t *v = version_add(rl->line);
    v->accept_cycle = cycle;
    v->page = rl->page;
    v->state = rl->kind == K_DATA ? V_PEND : V_FAIL;
    rl->ver = rl->line->count - 1;
  }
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
      allowed = 1;
    } else if (resp == RESP_SLVERR) {
      int window = window_match(rl->page, b->accept_cycle);
      allowed = window != 0;
      // a miss answered because its set is pinned leaves one record
      if (window == 2) {
        erec_t *e = erec_add(EC_PINNED, b, rl->hline << 6, RESP_SLVERR, cycle, 0);
        e->id = 0;
      }
    }
    if (!allowed)
      fail("port %d id %02x addr %010llx beat %u line %09llx: RRESP %s, expected OKAY", port, id,
           (unsigned long long)b->addr, beat, (unsigned long long)rl->hline, resp_name(resp));
  } else {
    uint8_t expect[LINE_BYTES];
    uint64_t defined = ~0ull;
    const uint8_t *got = (const uint8_t *)data;
    if (rl->kind == K_ZERO) {
      memset(expect, 0, LINE_BYTES);
      M.cnt[HIC_REF_CNT_ZERO_RD]++;
    } else if (line_value(rl->hline, rl->line, rl->ver, expect, &defined) < 0) {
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

static int near_line(uint64_t dline, uint64_t *hline) {
  uint64_t frame_abs = dline >> 6;
  if (frame_abs < geo(GEO_MGD_BASE)) return 0;
  uint32_t *page = (uint32_t *)hmap_get(&M.frames, frame_abs - geo(GEO_MGD_BASE));
  if (!page) return 0;
  page_t *pg = page_get(*page);
  if (!pg || pg->state != ST_NEAR) return 0;
  *hline = ((uint64_t)*page << 6) | (dline & 63);
  return 1;
}

int ref_dram_rd(int mport, uint64_t dline, int resp, uint64_t cycle) {
  uint64_t before = M.errors;
  uint32_t page0;
  uint64_t hline;
  (void)mport;
  if (tt_region(dline, &page0)) {
    if (resp != RESP_OKAY) {
      window_add(page0, 0, cycle + FILL_SLACK, 1);
      window_add(page0 + 1, 0, cycle + FILL_SLACK, 0);
      erec_add(EC_META_FILL, NULL, (uint64_t)page0 << 12, RESP_SLVERR, cycle, 1);
    }
    M.cnt[HIC_REF_CNT_META_FILLS]++;
  } else if (near_line(dline, &hline)) {
    if (resp != RESP_OKAY) {
      line_t *l = line_get(hline, 1);
      l->read_err_tokens++;
      erec_t *e = erec_add(EC_DEM_RD, NULL, hline << 6, RESP_SLVERR, cycle, 1);
      e->info = (uint32_t)resp;
      e->check_info = 1;
    }
  } else {
    fail("downstream read of line %09llx at cycle %llu outside the table and every near frame",
         (unsigned long long)dline, (unsigned long long)cycle);
  }
  return (int)(M.errors - before);
}

int ref_dram_wr(int mport, uint64_t dline, const svBitVecVal *data, const svBitVecVal *strb,
                int resp, uint64_t cycle) {
  uint64_t before = M.errors;
  uint32_t page0;
  uint64_t hline;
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
    uint64_t words[ENTRY_WORDS];
    page_t expect = *pg;
    if (pg->wb_fail_run >= 2) payload_set(expect.payload, 0, 3, ST_ERROR);
    entry_image(&expect, 0, words);
    if (memcmp(words, bytes + 32 * half, 32) != 0) {
      uint64_t got[ENTRY_WORDS];
      memcpy(got, bytes + 32 * half, 32);
      fail("write-back of page %u entry: word0 %016llx expected %016llx (clean encoding%s)", page,
           (unsigned long long)got[0], (unsigned long long)words[0],
           pg->wb_fail_run >= 2 ? " with state ERROR" : "");
    }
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
  } else if (near_line(dline, &hline)) {
    line_t *l = line_get(hline, 0);
    version_t *v = NULL;
    if (l) {
      for (uint32_t i = 0; i < l->count; i++) {
        if (l->list[i].state == V_PEND && !l->list[i].down_seen) {
          v = &l->list[i];
          break;
        }
      }
    }
    if (!v) {
      fail("downstream write of line %09llx (host line %09llx) at cycle %llu with no host write "
           "waiting for it",
           (unsigned long long)dline, (unsigned long long)hline, (unsigned long long)cycle);
      return 1;
    }
    if (!v->have_data) {
      fail("downstream write of host line %09llx before its host data arrived",
           (unsigned long long)hline);
    } else {
      if (mask != v->strb)
        fail("downstream write of host line %09llx: strobes %016llx, host gave %016llx",
             (unsigned long long)hline, (unsigned long long)mask, (unsigned long long)v->strb);
      for (int b = 0; b < LINE_BYTES; b++) {
        if (((v->strb >> b) & 1) && bytes[b] != v->data[b]) {
          fail("downstream write of host line %09llx: byte %d is %02x, host wrote %02x",
               (unsigned long long)hline, b, bytes[b], v->data[b]);
          break;
        }
      }
    }
    v->down_seen = 1;
    if (resp != RESP_OKAY) {
      v->state = V_FAIL;
      v->down_err = 1;
      erec_t *e = erec_add(EC_DEM_WR, NULL, hline << 6, RESP_SLVERR, cycle, 1);
      e->write = 1;
      e->info = (uint32_t)resp;
      e->check_info = 1;
    } else {
      v->state = V_OK;
    }
  } else {
    fail("downstream write of line %09llx at cycle %llu outside the table and every near frame",
         (unsigned long long)dline, (unsigned long long)cycle);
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
    hmap_free(&M.pages, 1);
    hmap_free(&M.frames, 1);
  }
  uint64_t errors = M.errors;
  memset(&M, 0, sizeof(M));
  early_count[0] = early_count[1] = 0;
  pinned_total = 0;
  M.errors = errors;
  hmap_init(&M.lines, 1 << 16);
  hmap_init(&M.pages, 1 << 14);
  hmap_init(&M.frames, 1 << 14);
}

void ref_set_entry(int page, int state, int frame, int flip_a, int flip_b, svBitVecVal *image) {
  page_t *pg = page_get((uint32_t)page);
  if (!pg) {
    pg = calloc(1, sizeof(page_t));
    hmap_put(&M.pages, (uint32_t)page, pg);
  } else if (pg->state == ST_NEAR) {
    uint32_t *old = (uint32_t *)hmap_get(&M.frames, pg->frame);
    if (old && *old == (uint32_t)page) *old = 0xFFFFFFFFu;
  }
  memset(pg->payload, 0, sizeof(pg->payload));
  memset(pg->flip, 0, sizeof(pg->flip));
  pg->state = (uint8_t)state;
  pg->frame = (uint32_t)frame;
  pg->wb_fail_run = 0;
  pg->wb_error_state = 0;
  if (pg->pinned) pinned_total--;
  pg->pinned = 0;
  payload_set(pg->payload, 0, 3, (uint64_t)state);
  payload_set(pg->payload, 32, 28, (uint64_t)frame);
  if (state == ST_NEAR) {
    uint32_t *slot = (uint32_t *)hmap_get(&M.frames, (uint32_t)frame);
    if (!slot) {
      slot = malloc(sizeof(uint32_t));
      hmap_put(&M.frames, (uint32_t)frame, slot);
    }
    *slot = (uint32_t)page;
  }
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
    entry_image(&expect, 0, words);
  }
  memcpy(image, words, 32);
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

static int variant_f;

void ref_set_variant(int far) { variant_f = far; }

static uint32_t lane_merge(uint32_t old, uint32_t data, int strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++) {
    if ((strb >> i) & 1) mask |= 0xFFu << (8 * i);
  }
  return (old & ~mask) | (data & mask);
}

int ref_apb_wr(int addr, uint32_t data, int slverr, uint64_t cycle) {
  return ref_apb_wr_strb(addr, data, 0xF, slverr, cycle);
}

int ref_apb_wr_strb(int addr, uint32_t data, int strb, int slverr, uint64_t cycle) {
  uint64_t before = M.errors;
  addr &= ~3;
  int expect_err = 0;
  int g = geo_index(addr);
  (void)cycle;
  if (!reg_mapped(addr) || addr == 0x000 || addr == 0x004) {
    expect_err = !reg_mapped(addr);
  } else if (g >= 0) {
    if (M.locked)
      expect_err = 1;
    else
      M.geo[g] = lane_merge(M.geo[g], data, strb) & 0x0FFFFFFFu;
  } else if (addr == 0x008) {
    M.ctrl = lane_merge(M.ctrl, data, strb) & 1;
    if (M.ctrl & 1) M.locked = 1;
  } else if (addr == 0x2FC) {
    if ((strb & 1) && (data & 1)) {
      for (int i = 0; i < HIC_REF_CNTS; i++) M.cnt[i] = 0;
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
  (void)cycle;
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
    if (variant_f) mask = ~0x30u;
  } else if (g >= 0) {
    expect = M.geo[g];
  } else if (addr >= 0x200 && addr < 0x200 + 4 * HIC_REF_CNTS) {
    int idx = (addr - 0x200) / 4;
    if (idx == HIC_REF_CNT_RD_LINES || idx == HIC_REF_CNT_WR_LINES ||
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
  for (uint32_t i = 0; i < M.nerec; i++) {
    erec_t *e = &M.erec[i];
    if (e->matched || e->code != code) continue;
    if (e->check_host && (e->port != port || e->write != write || e->id != id || e->resp != resp))
      continue;
    if (e->check_info && e->info != info) continue;
    int addr_ok;
    switch (code) {
      case EC_META_FILL:
        addr_ok = (addr & 0xFFF) == 0 && ((addr >> 12) & ~1ull) == (e->addr >> 12);
        break;
      case EC_META_WB:
        addr_ok = addr == e->addr && id == 0 && port == 0 && write == 0 && resp == 0;
        break;
      case EC_DEM_RD:
      case EC_DEM_WR:
        addr_ok = addr == e->addr && write == e->write && resp == RESP_SLVERR;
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
