/* ========================================================================== */
/* hic_ref_lz4.c : reference model of the compressor parse                    */
/* ========================================================================== */
#include <stdint.h>
#include <string.h>

#include "hic_ref_lz4.h"

/* -------------------------------------------------------------------------- */
/* Constants of the parse                                                     */
/* -------------------------------------------------------------------------- */
enum {
  PAGE        = HIC_REF_PAGE_BYTES,
  LAST_HASHED = 4084,
  MATCH_LIMIT = 4091,
  TABLE       = 4096,
  BANKS       = 8,
  GROUP       = 8,
  MIN_MATCH   = 4
};

static uint32_t word_at(const unsigned char *page, int p) {
  return (uint32_t)page[p] | ((uint32_t)page[p + 1] << 8) |
         ((uint32_t)page[p + 2] << 16) | ((uint32_t)page[p + 3] << 24);
}

static int hash_of(uint32_t word) {
  return (int)((uint32_t)(word * 2654435761u) >> 20);
}

/* -------------------------------------------------------------------------- */
/* First pass: a candidate for every position                                 */
/* -------------------------------------------------------------------------- */
static void find_candidates(const unsigned char *page, int *candidate) {
  static int table_pos[TABLE];
  static uint32_t table_word[TABLE];
  static unsigned char table_valid[TABLE];
  int group, lane, p;

  memset(table_valid, 0, sizeof(table_valid));
  for (p = 0; p < PAGE; p++) candidate[p] = -1;

  for (group = 0; group * GROUP <= LAST_HASHED; group++) {
    int hashed[GROUP], bank[GROUP], keep[GROUP], hash[GROUP];
    uint32_t word[GROUP];

    for (lane = 0; lane < GROUP; lane++) {
      p = group * GROUP + lane;
      hashed[lane] = p <= LAST_HASHED;
      if (hashed[lane]) {
        word[lane] = word_at(page, p);
        hash[lane] = hash_of(word[lane]);
        bank[lane] = hash[lane] % BANKS;
      }
    }

    /* bank conflict: the lower position is dropped */
    for (lane = 0; lane < GROUP; lane++) {
      int higher;
      keep[lane] = hashed[lane];
      for (higher = lane + 1; keep[lane] && higher < GROUP; higher++)
        if (hashed[higher] && bank[higher] == bank[lane]) keep[lane] = 0;
    }

    /* lookups see earlier groups only */
    for (lane = 0; lane < GROUP; lane++) {
      int h;
      if (!keep[lane]) continue;
      h = hash[lane];
      if (table_valid[h] && table_word[h] == word[lane])
        candidate[group * GROUP + lane] = table_pos[h];
    }
    for (lane = 0; lane < GROUP; lane++) {
      int h;
      if (!keep[lane]) continue;
      h = hash[lane];
      table_valid[h] = 1;
      table_pos[h] = group * GROUP + lane;
      table_word[h] = word[lane];
    }
  }
}

/* -------------------------------------------------------------------------- */
/* Block writer                                                               */
/* -------------------------------------------------------------------------- */
typedef struct {
  unsigned char *out;
  int cap;
  int length;
} writer_t;

static void put(writer_t *w, unsigned char byte) {
  if (w->length < w->cap) w->out[w->length] = byte;
  w->length++;
}

static void put_count(writer_t *w, int extra) {
  while (extra >= 255) {
    put(w, 255);
    extra -= 255;
  }
  put(w, (unsigned char)extra);
}

static void put_sequence(writer_t *w, const unsigned char *page, int anchor,
                         int literals, int offset, int match_len) {
  int lit_nibble = literals < 15 ? literals : 15;
  int match_nibble = 0;
  int i;

  if (match_len > 0) match_nibble = (match_len - MIN_MATCH) < 15 ? (match_len - MIN_MATCH) : 15;
  put(w, (unsigned char)((lit_nibble << 4) | match_nibble));
  if (literals >= 15) put_count(w, literals - 15);
  for (i = 0; i < literals; i++) put(w, page[anchor + i]);
  if (match_len > 0) {
    put(w, (unsigned char)(offset & 0xFF));
    put(w, (unsigned char)(offset >> 8));
    if (match_len - MIN_MATCH >= 15) put_count(w, match_len - MIN_MATCH - 15);
  }
}

/* -------------------------------------------------------------------------- */
/* Second pass: greedy matches                                                */
/* -------------------------------------------------------------------------- */
int hic_ref_lz4_block(const unsigned char *page, unsigned char *block, int cap) {
  static int candidate[PAGE];
  writer_t w;
  int cursor = 0, anchor = 0, p, zero = 1;

  for (p = 0; p < PAGE; p++)
    if (page[p]) zero = 0;
  if (zero) return 0;

  w.out = block;
  w.cap = block ? cap : 0;
  w.length = 0;

  find_candidates(page, candidate);
  while (cursor <= LAST_HASHED) {
    int q = candidate[cursor];
    int length = 0;
    if (q < 0) {
      cursor++;
      continue;
    }
    while (cursor + length < MATCH_LIMIT && page[cursor + length] == page[q + length]) length++;
    put_sequence(&w, page, anchor, cursor - anchor, cursor - q, length);
    cursor += length;
    anchor = cursor;
  }
  put_sequence(&w, page, anchor, PAGE - anchor, 0, 0);
  return w.length;
}

/* -------------------------------------------------------------------------- */
/* Pages of a chosen block length                                             */
/* -------------------------------------------------------------------------- */

/* A page of k pseudo-random bytes followed by zeros gives a block that grows
   with k in steps of about eight bytes, because a match can only be found from
   the next group of eight positions on. A short run of nonzero bytes placed
   in the zero tail adds a sequence of a few bytes, and together the two knobs
   reach every length from a few bytes to past 4,096. */
static void fill_page(unsigned char *page, int random_bytes, int gap, int run, unsigned seed) {
  uint32_t state = seed * 2891336453u + 1u;
  int i;
  for (i = 0; i < PAGE; i++) {
    state = state * 1664525u + 1013904223u;
    page[i] = i < random_bytes ? (unsigned char)((state >> 24) | 1u) : 0;
  }
  for (i = 0; gap > 0 && i < run && random_bytes + gap + i < PAGE - 16; i++)
    page[random_bytes + gap + i] = (unsigned char)(0x5A + i);
}

int hic_ref_lz4_find_page(int target_len, unsigned seed, unsigned char *page) {
  unsigned attempt;
  for (attempt = 0; attempt < 16; attempt++) {
    int low = 1, high = PAGE, k, gap, run;
    while (low < high) {
      int mid = (low + high) / 2;
      fill_page(page, mid, 0, 0, seed + attempt);
      if (hic_ref_lz4_block(page, 0, 0) >= target_len) high = mid;
      else low = mid + 1;
    }
    for (k = low - 24; k <= low + 8; k++) {
      if (k < 1 || k > PAGE) continue;
      for (gap = 0; gap <= 48; gap++) {
        for (run = 1; run <= (gap ? 3 : 1); run++) {
          fill_page(page, k, gap, run, seed + attempt);
          if (hic_ref_lz4_block(page, 0, 0) == target_len) return 0;
        }
      }
    }
  }
  return -1;
}
