/* ========================================================================== */
/* hic_ref_lz4_test.c : self-test of the compressor reference model           */
/* ========================================================================== */
#include <lz4.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hic_ref_lz4.h"

#define PAGE HIC_REF_PAGE_BYTES

static int failures;

static void report(const char *name, unsigned seed, int ok, const char *why) {
  if (ok) printf("PASS lz4ref %s seed=%u\n", name, seed);
  else {
    printf("FAIL lz4ref %s seed=%u %s\n", name, seed, why);
    failures++;
  }
}

/* -------------------------------------------------------------------------- */
/* Page classes                                                               */
/* -------------------------------------------------------------------------- */
static unsigned next_random(unsigned *state) {
  *state = *state * 1103515245u + 12345u;
  return *state >> 16;
}

static void page_random(unsigned char *page, unsigned seed) {
  int i;
  for (i = 0; i < PAGE; i++) page[i] = (unsigned char)next_random(&seed);
}

static void page_text(unsigned char *page, unsigned seed) {
  static const char *words[] = {"the ", "memory ", "page ", "of ", "compressed ", "tier ",
                                "controller ", "and ", "a ", "line ", "\n", "frame ",
                                "chunk ", "is ", "to ", "block "};
  int i = 0;
  while (i < PAGE) {
    const char *word = words[next_random(&seed) % 16];
    while (*word && i < PAGE) page[i++] = (unsigned char)*word++;
  }
}

static void page_sparse(unsigned char *page, unsigned seed) {
  int i;
  memset(page, 0, PAGE);
  for (i = 0; i < 64; i++) page[next_random(&seed) % PAGE] = (unsigned char)(next_random(&seed) | 1);
}

static void page_period(unsigned char *page, unsigned seed) {
  int period = 1 + (int)(next_random(&seed) % 64), i;
  unsigned char pattern[64];
  for (i = 0; i < period; i++) pattern[i] = (unsigned char)next_random(&seed);
  for (i = 0; i < PAGE; i++) page[i] = pattern[i % period];
}

/* Random bytes with one copy of an early run placed near the page end. */
static void page_tail_match(unsigned char *page, unsigned seed) {
  int length = 4 + (int)(next_random(&seed) % 40), start = PAGE - 24 + (int)(next_random(&seed) % 20);
  int i;
  page_random(page, seed);
  for (i = 0; i < length && start + i < PAGE; i++) page[start + i] = page[100 + i];
}

/* -------------------------------------------------------------------------- */
/* Checks                                                                     */
/* -------------------------------------------------------------------------- */

/* Walks the block and checks the end-of-block rules of the LZ4 block format:
   the last sequence is literals only, at least 5 of them, and every match
   starts at least 12 bytes before the end of the output. */
static int end_rules_hold(const unsigned char *block, int length) {
  int in = 0, out = 0;
  while (in < length) {
    int token = block[in++], literals = token >> 4, match;
    if (literals == 15) {
      int byte;
      do {
        if (in >= length) return 0;
        byte = block[in++];
        literals += byte;
      } while (byte == 255);
    }
    in += literals;
    out += literals;
    if (in == length) return literals >= 5 && (token & 15) == 0 && out == PAGE;
    if (in + 2 > length) return 0;
    in += 2;
    if (out + 12 > PAGE) return 0;
    match = (token & 15) + 4;
    if ((token & 15) == 15) {
      int byte;
      do {
        if (in >= length) return 0;
        byte = block[in++];
        match += byte;
      } while (byte == 255);
    }
    out += match;
  }
  return 0;
}

static void check_page(const char *name, unsigned seed, const unsigned char *page) {
  static unsigned char block[2 * PAGE], decoded[PAGE];
  int length = hic_ref_lz4_block(page, block, (int)sizeof(block)), got;
  char why[128];
  int zero = 1, i;

  for (i = 0; i < PAGE; i++)
    if (page[i]) zero = 0;
  if (zero) {
    report(name, seed, length == 0, "zero page gave a block");
    return;
  }
  got = LZ4_decompress_safe((const char *)block, (char *)decoded, length, PAGE);
  if (got != PAGE || memcmp(decoded, page, PAGE) != 0) {
    snprintf(why, sizeof(why), "liblz4 decoded %d bytes from a %d-byte block", got, length);
    report(name, seed, 0, why);
    return;
  }
  if (!end_rules_hold(block, length)) {
    snprintf(why, sizeof(why), "end-of-block rules broken, length %d", length);
    report(name, seed, 0, why);
    return;
  }
  if (hic_ref_lz4_block(page, 0, 0) != length) {
    report(name, seed, 0, "length differs without an output buffer");
    return;
  }
  report(name, seed, 1, "");
}

int main(void) {
  static unsigned char page[PAGE];
  unsigned seed;
  int target;

  for (seed = 1; seed <= 4; seed++) {
    page_random(page, seed);
    check_page("random", seed, page);
    page_text(page, seed);
    check_page("text", seed, page);
    page_sparse(page, seed);
    check_page("sparse", seed, page);
    page_period(page, seed);
    check_page("period", seed, page);
    page_tail_match(page, seed);
    check_page("tail_match", seed, page);
  }
  memset(page, 0, PAGE);
  check_page("zero", 1, page);

  for (target = 3583; target <= 3586; target++) {
    char name[32];
    snprintf(name, sizeof(name), "find_%d", target);
    if (hic_ref_lz4_find_page(target, 1, page) != 0) {
      report(name, 1, 0, "no page found");
      continue;
    }
    if (hic_ref_lz4_block(page, 0, 0) != target) report(name, 1, 0, "length differs");
    else check_page(name, 1, page);
  }
  return failures ? 1 : 0;
}
