// ============================================================================
// hic_comp_corpus.c : page corpus built from installed files
// ============================================================================

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PAGE_BYTES     4096
#define FILE_PAGES     48
#define ZERO_HEAVY     48
#define RANDOM_PAGES   16
#define ZERO_PAGES     4

enum { CLASS_TEXT, CLASS_BINARY, CLASS_ZERO_HEAVY, CLASS_RANDOM, CLASS_ZERO };

void hic_comp_tb_page(int kind, int seed, unsigned char *page);

static unsigned char *corpus_pages;
static int *corpus_classes;
static int corpus_count;
static int corpus_capacity;

static unsigned char *corpus_add(int page_class)
{
  if (corpus_count == corpus_capacity) {
    corpus_capacity = corpus_capacity ? 2 * corpus_capacity : 256;
    corpus_pages = realloc(corpus_pages, (size_t)corpus_capacity * PAGE_BYTES);
    corpus_classes = realloc(corpus_classes, (size_t)corpus_capacity * sizeof(int));
    if (!corpus_pages || !corpus_classes) {
      fprintf(stderr, "corpus: out of memory\n");
      exit(1);
    }
  }
  corpus_classes[corpus_count] = page_class;
  return corpus_pages + (size_t)PAGE_BYTES * corpus_count++;
}

// Up to FILE_PAGES pages are taken from each file, spread evenly over it. A
// short last page is padded with zeros, as the page cache holds it.
static int corpus_file(const char *path, int page_class)
{
  FILE *file = fopen(path, "rb");
  long size;
  long pages;
  long step;

  if (!file) {
    fprintf(stderr, "corpus: listed file %s is missing\n", path);
    return -1;
  }
  fseek(file, 0, SEEK_END);
  size = ftell(file);
  pages = (size + PAGE_BYTES - 1) / PAGE_BYTES;
  step = (pages > FILE_PAGES) ? pages / FILE_PAGES : 1;
  for (long page = 0, taken = 0; page < pages && taken < FILE_PAGES; page += step, taken++) {
    unsigned char *data = corpus_add(page_class);
    memset(data, 0, PAGE_BYTES);
    fseek(file, page * PAGE_BYTES, SEEK_SET);
    if (fread(data, 1, PAGE_BYTES, file) == 0) {
      fprintf(stderr, "corpus: read error in %s\n", path);
      fclose(file);
      return -1;
    }
  }
  fclose(file);
  return 0;
}

// Returns the number of pages, or -1 when the list or a listed file is missing
int hic_comp_corpus_build(const char *list_path, int seed)
{
  FILE *list = fopen(list_path, "r");
  char line[1024];

  corpus_count = 0;
  if (!list) {
    fprintf(stderr, "corpus: list %s is missing\n", list_path);
    return -1;
  }
  while (fgets(line, sizeof line, list)) {
    char kind[32];
    char path[960];
    if (line[0] == '#' || sscanf(line, "%31s %959s", kind, path) != 2)
      continue;
    if (corpus_file(path, strcmp(kind, "text") == 0 ? CLASS_TEXT : CLASS_BINARY) != 0) {
      fclose(list);
      return -1;
    }
  }
  fclose(list);
  for (int i = 0; i < ZERO_HEAVY; i++)
    hic_comp_tb_page(3, seed * 1000 + i, corpus_add(CLASS_ZERO_HEAVY));
  for (int i = 0; i < RANDOM_PAGES; i++)
    hic_comp_tb_page(1, seed * 1000 + i, corpus_add(CLASS_RANDOM));
  for (int i = 0; i < ZERO_PAGES; i++)
    hic_comp_tb_page(0, 0, corpus_add(CLASS_ZERO));
  return corpus_count;
}

// Copies page index out and returns its class
int hic_comp_corpus_page(int index, unsigned char *page)
{
  if (index < 0 || index >= corpus_count)
    return -1;
  memcpy(page, corpus_pages + (size_t)PAGE_BYTES * index, PAGE_BYTES);
  return corpus_classes[index];
}
