// ============================================================================
// hic_comp_tb.c : compressor testbench DPI, liblz4 and test pages
// ============================================================================

#include <lz4.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "hic_ref_lz4.h"

#define PAGE_BYTES  4096
#define BLOCK_BYTES 8192

// ----------------------------------------------------------------------------
// Reference model and liblz4
// ----------------------------------------------------------------------------

int hic_comp_tb_expect(const unsigned char *page, unsigned char *block)
{
  return hic_ref_lz4_block(page, block, BLOCK_BYTES);
}

int hic_comp_tb_decode(const unsigned char *block, int length, unsigned char *page)
{
  if (length <= 0 || length > BLOCK_BYTES)
    return -1;
  return LZ4_decompress_safe((const char *)block, (char *)page, length, PAGE_BYTES);
}

int hic_comp_tb_liblz4_length(const unsigned char *page)
{
  char out[LZ4_COMPRESSBOUND(PAGE_BYTES)];

  return LZ4_compress_default((const char *)page, out, PAGE_BYTES, (int)sizeof out);
}

// ----------------------------------------------------------------------------
// Generated pages
// ----------------------------------------------------------------------------

static uint32_t next_random(uint32_t *state)
{
  // xorshift32, never seeded with zero
  uint32_t x = *state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *state = x;
  return x;
}

static const char *const words[] = {
  "the", "page", "memory", "of", "and", "a", "to", "in", "is", "that",
  "controller", "block", "for", "with", "as", "compressed", "on", "by",
  "this", "be", "are", "from", "at", "or", "an", "data", "which", "not",
  "request", "line", "chunk", "pool", "cache", "entry", "software",
  "hardware", "license", "program", "source", "code", "may", "any",
};

static void page_text(uint32_t *state, unsigned char *page)
{
  int at = 0;
  int column = 0;

  while (at < PAGE_BYTES) {
    const char *word = words[next_random(state) % (sizeof words / sizeof words[0])];
    int length = (int)strlen(word);
    for (int i = 0; i < length && at < PAGE_BYTES; i++)
      page[at++] = (unsigned char)word[i];
    column += length + 1;
    if (at < PAGE_BYTES)
      page[at++] = (column > 70) ? '\n' : ' ';
    if (column > 70)
      column = 0;
  }
}

static void page_zero_heavy(uint32_t *state, unsigned char *page)
{
  int runs = (int)(next_random(state) % 48);

  memset(page, 0, PAGE_BYTES);
  for (int run = 0; run < runs; run++) {
    int start = (int)(next_random(state) % PAGE_BYTES);
    int length = 1 + (int)(next_random(state) % 48);
    int small = (int)(next_random(state) & 1);
    for (int i = start; i < start + length && i < PAGE_BYTES; i++)
      page[i] = (unsigned char)(small ? (next_random(state) & 0x7) : next_random(state));
  }
}

// Runs of one byte value, each 1 to 40 bytes long
static void page_runs(uint32_t *state, unsigned char *page)
{
  int at = 0;

  while (at < PAGE_BYTES) {
    int length = 1 + (int)(next_random(state) % 40);
    unsigned char value = (unsigned char)next_random(state);
    for (int i = 0; i < length && at < PAGE_BYTES; i++)
      page[at++] = value;
  }
}

// Kinds: 0 zero, 1 random, 2 text-like, 3 zero-heavy, 4 one byte set,
// 5 runs of one byte
void hic_comp_tb_page(int kind, int seed, unsigned char *page)
{
  uint32_t state = 0x9E3779B9u ^ ((uint32_t)seed * 2654435761u);

  if (state == 0)
    state = 1;
  switch (kind) {
  case 1:
    for (int i = 0; i < PAGE_BYTES; i++)
      page[i] = (unsigned char)next_random(&state);
    break;
  case 2:
    page_text(&state, page);
    break;
  case 3:
    page_zero_heavy(&state, page);
    break;
  case 4:
    memset(page, 0, PAGE_BYTES);
    page[next_random(&state) % PAGE_BYTES] = (unsigned char)(1 + next_random(&state) % 255);
    break;
  case 5:
    page_runs(&state, page);
    break;
  default:
    memset(page, 0, PAGE_BYTES);
    break;
  }
}

// ----------------------------------------------------------------------------
// Pages of a given block length
// ----------------------------------------------------------------------------

static void page_mixed(int seed, int random_bytes, unsigned char *page)
{
  uint32_t state = 0x51ED270Bu ^ ((uint32_t)seed * 2654435761u);

  if (state == 0)
    state = 1;
  page_text(&state, page);
  for (int i = 0; i < random_bytes && i < PAGE_BYTES; i++)
    page[i] = (unsigned char)next_random(&state);
}

// The block length grows with the random prefix by about one byte a byte, so
// a bisection followed by a local scan finds the target. Returns 1 on success.
int hic_comp_tb_search(int target, int seed, unsigned char *page)
{
  static unsigned char block[BLOCK_BYTES];

  for (int attempt = 0; attempt < 64; attempt++) {
    int low = 0;
    int high = PAGE_BYTES;
    while (high - low > 1) {
      int middle = (low + high) / 2;
      page_mixed(seed + attempt, middle, page);
      if (hic_ref_lz4_block(page, block, BLOCK_BYTES) < target)
        low = middle;
      else
        high = middle;
    }
    for (int random_bytes = high - 48; random_bytes <= high + 48; random_bytes++) {
      if (random_bytes < 0 || random_bytes > PAGE_BYTES)
        continue;
      page_mixed(seed + attempt, random_bytes, page);
      if (hic_ref_lz4_block(page, block, BLOCK_BYTES) == target)
        return 1;
    }
  }
  return 0;
}
