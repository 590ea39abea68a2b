#include <stdio.h>
#include <stdlib.h>

#include "corpus.h"

int main(int argc, char **argv) {
  static uint8_t page[CORPUS_PAGE_64K];
  unsigned counts[CORPUS_KINDS] = {0};

  if (argc < 3) {
    fprintf(stderr, "usage: %s FILE PAGES [SEED] [PAGE_SIZE]\n", argv[0]);
    return 2;
  }
  unsigned pages = (unsigned)strtoul(argv[2], NULL, 0);
  uint32_t seed = argc > 3 ? (uint32_t)strtoul(argv[3], NULL, 0) : 1;
  size_t page_size = argc > 4 ? (size_t)strtoul(argv[4], NULL, 0) : 4096;
  if (page_size != 4096 && page_size != 16384 && page_size != CORPUS_PAGE_64K) {
    fprintf(stderr, "page size must be 4096, 16384 or 65536\n");
    return 2;
  }

  FILE *file = fopen(argv[1], "wb");
  if (!file) {
    perror(argv[1]);
    return 1;
  }
  for (unsigned i = 0; i < pages; i++) {
    counts[corpus_page(seed, i, page, page_size)]++;
    if (fwrite(page, 1, page_size, file) != page_size) {
      perror(argv[1]);
      fclose(file);
      return 1;
    }
  }
  if (fclose(file)) {
    perror(argv[1]);
    return 1;
  }

  for (int kind = 0; kind < CORPUS_KINDS; kind++) {
    printf("%-18s %6u\n", corpus_kind_name(kind), counts[kind]);
  }
  return 0;
}
