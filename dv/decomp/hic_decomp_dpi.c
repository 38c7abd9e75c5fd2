/* ============================================================================
 * hic_decomp_dpi.c : LZ4 pages and blocks for the decompressor testbench
 * ============================================================================ */

#include <lz4.h>
#include <lz4hc.h>
#include <stdint.h>
#include <string.h>

#define PAGE_BYTES 4096
#define BLOCK_MAX  4095
#define SLOTS      64

/* ----------------------------------------------------------------------------
 * Page classes and block kinds
 * ---------------------------------------------------------------------------- */
enum {
  CLASS_TEXT = 0,
  CLASS_ZERO = 1,
  CLASS_RANDOM = 2,
  CLASS_BINARY = 3,
  CLASS_SHORT = 4,
  CLASS_COUNT = 5
};

enum { MODE_DEFAULT = 0, MODE_HC = 1 };

typedef struct {
  uint8_t page[PAGE_BYTES];
  uint8_t block[BLOCK_MAX + 64];
  int length;
  int reason;
  int good_bytes;
  int sequences;
} job_slot;

static job_slot slots[SLOTS];
static uint64_t rng_state;

static uint32_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}

static uint32_t rng_below(uint32_t limit) { return limit ? rng_next() % limit : 0; }

static void rng_seed(uint32_t seed, uint32_t salt) {
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)seed << 32) ^ salt;
  if (rng_state == 0) rng_state = 1;
  for (int i = 0; i < 8; i++) rng_next();
}

/* ----------------------------------------------------------------------------
 * Page generators
 * ---------------------------------------------------------------------------- */
static const char *const words[] = {
    "the",    "memory", "page",   "of",      "and",    "controller", "a",     "to",
    "is",     "read",   "write",  "channel", "in",     "data",       "cache", "line",
    "tier",   "near",   "far",    "block",   "return", "static",     "int",   "struct",
    "config", "value",  "error",  "for",     "while",  "if",         "else",  "buffer"};

static void page_text(uint8_t *page) {
  int at = 0;
  while (at < PAGE_BYTES) {
    const char *word = words[rng_below(sizeof words / sizeof words[0])];
    for (int i = 0; word[i] && at < PAGE_BYTES; i++) page[at++] = (uint8_t)word[i];
    if (at < PAGE_BYTES) {
      uint32_t pick = rng_below(16);
      page[at++] = pick == 0 ? '\n' : pick == 1 ? ',' : pick == 2 ? '.' : ' ';
    }
  }
}

static void page_zero(uint8_t *page) {
  memset(page, 0, PAGE_BYTES);
  int spots = 1 + (int)rng_below(24);
  for (int s = 0; s < spots; s++) {
    int at = (int)rng_below(PAGE_BYTES);
    int run = 1 + (int)rng_below(12);
    for (int i = 0; i < run && at + i < PAGE_BYTES; i++) page[at + i] = (uint8_t)rng_next();
  }
}

/* Random literal runs and random copies of earlier bytes, overlapping ones included */
static void page_random(uint8_t *page, int copy_weight) {
  int at = 0;
  while (at < PAGE_BYTES) {
    if (at >= 4 && (int)rng_below(16) < copy_weight) {
      int offset = rng_below(4) == 0 ? 1 + (int)rng_below(16) : 1 + (int)rng_below((uint32_t)at);
      if (offset > at) offset = at;
      int run = 4 + (int)rng_below(rng_below(8) == 0 ? 300 : 40);
      for (int i = 0; i < run && at < PAGE_BYTES; i++, at++) page[at] = page[at - offset];
    } else {
      int run = 1 + (int)rng_below(rng_below(8) == 0 ? 90 : 14);
      for (int i = 0; i < run && at < PAGE_BYTES; i++) page[at++] = (uint8_t)rng_next();
    }
  }
}

static void page_binary(uint8_t *page) {
  uint32_t base = rng_next();
  uint32_t flags = rng_next();
  int record = 8 << rng_below(3);
  for (int at = 0, index = 0; at < PAGE_BYTES; at += record, index++) {
    uint32_t fields[8] = {(uint32_t)index, flags, base + (uint32_t)index * 64u, 0, flags ^ 0xffu, 0,
                          (uint32_t)index * 3u, 0};
    if (rng_below(8) == 0) fields[3] = rng_next();
    if (rng_below(16) == 0) flags = rng_next();
    for (int i = 0; i < record && at + i < PAGE_BYTES; i++) {
      page[at + i] = (uint8_t)(fields[i / 4] >> (8 * (i % 4)));
    }
  }
}

/* Many short sequences: short literal runs and short matches */
static void page_short(uint8_t *page) {
  int at = 0;
  while (at < PAGE_BYTES) {
    int lits = (int)rng_below(4);
    for (int i = 0; i < lits && at < PAGE_BYTES; i++) page[at++] = (uint8_t)rng_next();
    if (at < 8) continue;
    int offset = 1 + (int)rng_below(at < 200 ? (uint32_t)at : 200u);
    int run = 4 + (int)rng_below(6);
    for (int i = 0; i < run && at < PAGE_BYTES; i++, at++) page[at] = page[at - offset];
  }
}

/* ----------------------------------------------------------------------------
 * Hand-built blocks
 * ---------------------------------------------------------------------------- */
typedef struct {
  uint8_t *out;
  int at;
} writer;

static void put_length(writer *w, int extra) {
  while (extra >= 255) {
    w->out[w->at++] = 255;
    extra -= 255;
  }
  w->out[w->at++] = (uint8_t)extra;
}

static void put_sequence(writer *w, const uint8_t *literals, int count, int offset, int match) {
  int lit_field = count < 15 ? count : 15;
  int match_field = match < 0 ? 0 : (match - 4 < 15 ? match - 4 : 15);
  w->out[w->at++] = (uint8_t)((lit_field << 4) | match_field);
  if (count >= 15) put_length(w, count - 15);
  memcpy(w->out + w->at, literals, (size_t)count);
  w->at += count;
  if (match < 0) return;
  w->out[w->at++] = (uint8_t)offset;
  w->out[w->at++] = (uint8_t)(offset >> 8);
  if (match - 4 >= 15) put_length(w, match - 19);
}

static int count_sequences(const uint8_t *block, int length) {
  int at = 0, sequences = 0;
  while (at < length) {
    int token = block[at++];
    int lits = token >> 4;
    if (lits == 15) {
      int extra;
      do {
        extra = block[at++];
        lits += extra;
      } while (extra == 255 && at < length);
    }
    at += lits;
    sequences++;
    if (at >= length) break;
    at += 2;
    if ((token & 15) == 15) {
      int extra;
      do {
        extra = block[at++];
      } while (extra == 255 && at < length);
    }
  }
  return sequences;
}

static int finish_valid(job_slot *slot) {
  int decoded = LZ4_decompress_safe((const char *)slot->block, (char *)slot->page, slot->length,
                                    PAGE_BYTES);
  slot->reason = 0;
  slot->good_bytes = PAGE_BYTES;
  slot->sequences = count_sequences(slot->block, slot->length);
  return decoded == PAGE_BYTES ? slot->length : -1;
}

/* Offset d after a prefix, a match that starts after a literals, then fill */
static int build_offset(job_slot *slot, int offset, int lead, int match) {
  uint8_t literals[128];
  writer w = {slot->block, 0};
  for (int i = 0; i < 128; i++) literals[i] = (uint8_t)rng_next();
  put_sequence(&w, literals, 80, offset, match);
  put_sequence(&w, literals + 80, lead, offset, match + 17);
  int used = 80 + match + lead + match + 17;
  put_sequence(&w, literals + 100, 3, 40 + offset, 1500);
  used += 1503;
  put_sequence(&w, literals, 0, offset, PAGE_BYTES - 12 - used);
  put_sequence(&w, literals + 40, 12, 0, -1);
  slot->length = w.at;
  return finish_valid(slot);
}

/* A literal run of run bytes after lead bytes of prefix. Variant 0 follows the
 * run with a match and final literals, variant 1 ends the block with the run
 * and variant 2 is the same page shape compressed by LZ4_compress_default. */
static int build_long_run(job_slot *slot, int lead, int run, int variant) {
  static uint8_t literals[PAGE_BYTES];
  writer w = {slot->block, 0};
  for (int i = 0; i < PAGE_BYTES; i++) literals[i] = (uint8_t)rng_next();
  if (variant == 2) {
    char bound[LZ4_COMPRESSBOUND(PAGE_BYTES)];
    memset(slot->page, 0, PAGE_BYTES);
    if (lead + run > PAGE_BYTES) return -1;
    memcpy(slot->page + lead, literals, (size_t)run);
    int length =
        LZ4_compress_default((const char *)slot->page, bound, PAGE_BYTES, (int)sizeof bound);
    if (length <= 0 || length > BLOCK_MAX) return -1;
    memcpy(slot->block, bound, (size_t)length);
    slot->length = length;
    uint8_t check[PAGE_BYTES];
    memcpy(check, slot->page, PAGE_BYTES);
    if (finish_valid(slot) < 0 || memcmp(check, slot->page, PAGE_BYTES) != 0) return -1;
    return length;
  }
  int used = lead;
  if (lead > 0) put_sequence(&w, literals, 4, 1, lead - 4);
  if (variant == 1) {
    if (used + run != PAGE_BYTES) return -1;
    put_sequence(&w, literals + 8, run, 0, -1);
  } else {
    int match = PAGE_BYTES - 12 - used - run;
    if (match < 4) return -1;
    put_sequence(&w, literals + 8, run, 1 + (int)rng_below(64), match);
    put_sequence(&w, literals + 20, 12, 0, -1);
  }
  slot->length = w.at;
  if (slot->length > BLOCK_MAX) return -1;
  return finish_valid(slot);
}

/* Blocks with a valid prefix of 300 bytes, then one fault of the reason given.
 * Reason 0 instead ends the block with a match at exactly 4,096 bytes. */
static int build_malformed(job_slot *slot, int reason, int variant) {
  uint8_t literals[128];
  writer w = {slot->block, 0};
  for (int i = 0; i < 128; i++) literals[i] = (uint8_t)rng_next();
  memset(slot->page, 0, PAGE_BYTES);
  memcpy(slot->page, literals, 100);
  for (int i = 100; i < 300; i++) slot->page[i] = slot->page[i - 50];
  put_sequence(&w, literals, 100, 50, 200);
  slot->good_bytes = 300;
  slot->reason = reason;
  slot->sequences = 1;
  switch (reason) {
    case 1:
      put_sequence(&w, literals + 100, 5, 0, 8);
      put_sequence(&w, literals, 5, 0, -1);
      break;
    case 2:
      put_sequence(&w, literals + 100, 5, variant ? 4000 : 306, 8);
      put_sequence(&w, literals, 5, 0, -1);
      break;
    case 3:
      if (variant) {
        put_sequence(&w, literals, 0, 1, PAGE_BYTES - 6 - 300);
        for (int i = 300; i < PAGE_BYTES - 6; i++) slot->page[i] = slot->page[299];
        slot->good_bytes = PAGE_BYTES - 6;
        put_sequence(&w, literals, 10, 0, -1);
      } else {
        put_sequence(&w, literals + 100, 5, 1, PAGE_BYTES);
        put_sequence(&w, literals, 5, 0, -1);
      }
      break;
    case 4:
      if (variant) {
        put_sequence(&w, literals + 100, 5, 7, 8);
        w.at -= 1;
      } else {
        put_sequence(&w, literals + 100, 20, 7, 8);
        w.at -= 13;
      }
      break;
    case 0:
      /* not malformed: the block ends after a match at exactly 4,096 bytes */
      put_sequence(&w, literals, 0, 1, PAGE_BYTES - 300);
      for (int i = 300; i < PAGE_BYTES; i++) slot->page[i] = slot->page[299];
      slot->good_bytes = PAGE_BYTES;
      break;
    default:
      if (variant) {
        w.at = 0;
        slot->good_bytes = 0;
      } else {
        put_sequence(&w, literals, 5, 0, -1);
      }
      break;
  }
  slot->length = w.at;
  return slot->length;
}

/* ----------------------------------------------------------------------------
 * Exports
 * ---------------------------------------------------------------------------- */

/* Verilator compiles this file as C++, so the exports keep C names. */
#ifdef __cplusplus
extern "C" {
#endif

/* Page of a class compressed by liblz4. Level 0 is LZ4_compress_default, and
 * any other level is LZ4_compress_HC at that level. Returns the block length,
 * or -1 when the block does not fit the job length field. */
int dpi_prepare_page(int slot_index, int page_class, int level, int seed) {
  job_slot *slot = &slots[slot_index % SLOTS];
  rng_seed((uint32_t)seed, (uint32_t)page_class * 7919u + (uint32_t)level);
  switch (page_class % CLASS_COUNT) {
    case CLASS_TEXT: page_text(slot->page); break;
    case CLASS_ZERO: page_zero(slot->page); break;
    case CLASS_RANDOM: page_random(slot->page, 4 + (int)rng_below(8)); break;
    case CLASS_BINARY: page_binary(slot->page); break;
    default: page_short(slot->page); break;
  }
  char bound[LZ4_COMPRESSBOUND(PAGE_BYTES)];
  int length = level == 0
                   ? LZ4_compress_default((const char *)slot->page, bound, PAGE_BYTES, sizeof bound)
                   : LZ4_compress_HC((const char *)slot->page, bound, PAGE_BYTES, sizeof bound, level);
  if (length <= 0 || length > BLOCK_MAX) return -1;
  memcpy(slot->block, bound, (size_t)length);
  slot->length = length;
  slot->reason = 0;
  slot->good_bytes = PAGE_BYTES;
  slot->sequences = count_sequences(slot->block, length);
  uint8_t check[PAGE_BYTES];
  if (LZ4_decompress_safe(bound, (char *)check, length, PAGE_BYTES) != PAGE_BYTES) return -1;
  if (memcmp(check, slot->page, PAGE_BYTES) != 0) return -1;
  return length;
}

int dpi_prepare_offset(int slot_index, int offset, int lead, int match, int seed) {
  rng_seed((uint32_t)seed, (uint32_t)(offset * 4096 + lead * 64 + match));
  return build_offset(&slots[slot_index % SLOTS], offset, lead, match);
}

int dpi_prepare_malformed(int slot_index, int reason, int variant, int seed) {
  rng_seed((uint32_t)seed, (uint32_t)(reason * 16 + variant));
  return build_malformed(&slots[slot_index % SLOTS], reason, variant);
}

int dpi_prepare_long_run(int slot_index, int lead, int run, int variant, int seed) {
  rng_seed((uint32_t)seed, (uint32_t)(lead * 8192 + run * 4 + variant));
  return build_long_run(&slots[slot_index % SLOTS], lead, run, variant);
}

int dpi_block_byte(int slot_index, int index) {
  job_slot *slot = &slots[slot_index % SLOTS];
  return index < slot->length ? slot->block[index] : 0;
}

int dpi_page_byte(int slot_index, int index) { return slots[slot_index % SLOTS].page[index]; }

int dpi_expect_reason(int slot_index) { return slots[slot_index % SLOTS].reason; }

int dpi_good_bytes(int slot_index) { return slots[slot_index % SLOTS].good_bytes; }

int dpi_sequences(int slot_index) { return slots[slot_index % SLOTS].sequences; }

#ifdef __cplusplus
}
#endif
