#include <stdio.h>
#include <stdlib.h>

#include "corpus.h"
#include "detect.h"
#include "tmc_model.h"

#define MISS_LIST_MAX 64

struct tally {
  unsigned count;
  unsigned flagged[4];
  unsigned without_stream_crc[4];
  unsigned page_intact;
};

struct miss {
  unsigned trial;
  unsigned page;
  int mode;
  int kind;
  size_t length;
};

/* next page that compresses, so it carries a stream */
static size_t compress_next(uint32_t seed, unsigned *index, int mode, uint8_t *page,
                            uint8_t *stream, struct tmc_compress_result *result) {
  for (;;) {
    corpus_page(seed, (*index)++, page, TMC_PAGE_4K);
    tmc_compress(page, TMC_PAGE_4K, mode, TMC_PAGE_4K, NULL, stream, TMC_BOUND_MAX, result);
    if (result->status == TMC_ST_SUCCESS) {
      return result->stream_size;
    }
  }
}

int main(int argc, char **argv) {
  static uint8_t page[TMC_PAGE_4K];
  static uint8_t other_page[TMC_PAGE_4K];
  static uint8_t decoded[TMC_PAGE_4K];
  static uint8_t stream[TMC_BOUND_MAX];
  static uint8_t other[TMC_BOUND_MAX];
  static uint8_t corrupted[TMC_BOUND_MAX];
  static struct miss misses[MISS_LIST_MAX];
  struct tally tallies[TMC_CORRUPT_KINDS + 1] = {{0}};
  unsigned trials = argc > 1 ? (unsigned)strtoul(argv[1], NULL, 0) : 20000;
  uint32_t seed = argc > 2 ? (uint32_t)strtoul(argv[2], NULL, 0) : 1;
  unsigned index = 0;
  unsigned miss_count = 0;

  for (unsigned trial = 0; trial < trials; trial++) {
    struct tmc_compress_result result;
    struct tmc_compress_result other_result;
    int mode = trial & 1;
    unsigned page_index = index;
    size_t length = compress_next(seed, &index, mode, page, stream, &result);
    unsigned other_index = index;
    size_t other_length = compress_next(seed, &other_index, mode, other_page, other, &other_result);

    size_t corrupted_length = 0;
    int kind = tmc_corrupt(((uint64_t)seed << 32) | trial, stream, length, other, other_length,
                           corrupted, TMC_BOUND(TMC_PAGE_4K), &corrupted_length);
    if (kind < 0) {
      fprintf(stderr, "corruption failed on trial %u\n", trial);
      return 1;
    }

    int status;
    int flagged = tmc_detect(corrupted, corrupted_length, TMC_PAGE_4K, 1, result.stream_crc,
                             result.page_crc, &status);
    int flagged_without = tmc_detect(corrupted, corrupted_length, TMC_PAGE_4K, 0, 0,
                                     result.page_crc, &status);
    if (flagged < 0 || flagged_without < 0) {
      fprintf(stderr, "model failed on trial %u\n", trial);
      return 1;
    }

    struct tmc_decode_result decode;
    tmc_decode(corrupted, corrupted_length, TMC_PAGE_4K, decoded, &decode);
    int intact = decode.cause == TMC_CAUSE_NONE && tmc_crc32(0, decoded, TMC_PAGE_4K) == result.page_crc;

    struct tally *groups[2] = {&tallies[kind], &tallies[TMC_CORRUPT_KINDS]};
    for (int g = 0; g < 2; g++) {
      groups[g]->count++;
      groups[g]->flagged[flagged]++;
      groups[g]->without_stream_crc[flagged_without]++;
      groups[g]->page_intact += intact ? 1u : 0u;
    }
    if (flagged == TMC_FLAGGED_NONE && miss_count < MISS_LIST_MAX) {
      misses[miss_count++] = (struct miss){trial, page_index, mode, kind, corrupted_length};
    }
  }

  printf("%-10s %7s %7s %10s %8s %7s | %7s %8s %7s %12s\n", "corruption", "pages", "parser",
         "stream-crc", "page-crc", "missed", "parser", "page-crc", "missed", "page-intact");
  for (int k = 0; k <= TMC_CORRUPT_KINDS; k++) {
    const struct tally *t = &tallies[k];
    printf("%-10s %7u %7u %10u %8u %7u | %7u %8u %7u %12u\n",
           k < TMC_CORRUPT_KINDS ? tmc_corruption_name(k) : "all", t->count,
           t->flagged[TMC_FLAGGED_PARSER], t->flagged[TMC_FLAGGED_STREAM_CRC],
           t->flagged[TMC_FLAGGED_PAGE_CRC], t->flagged[TMC_FLAGGED_NONE],
           t->without_stream_crc[TMC_FLAGGED_PARSER], t->without_stream_crc[TMC_FLAGGED_PAGE_CRC],
           t->without_stream_crc[TMC_FLAGGED_NONE], t->page_intact);
  }

  const struct tally *all = &tallies[TMC_CORRUPT_KINDS];
  unsigned missed = all->flagged[TMC_FLAGGED_NONE];
  double rate = all->count ? 100.0 * (all->count - missed) / all->count : 0.0;
  printf("flagged %u of %u (%.3f%%) with the stream crc, %u missed\n", all->count - missed,
         all->count, rate, missed);
  for (unsigned m = 0; m < miss_count; m++) {
    printf("miss: trial %u page %u %s mode %s length %zu\n", misses[m].trial, misses[m].page,
           misses[m].mode ? "word" : "byte", tmc_corruption_name(misses[m].kind),
           misses[m].length);
  }
  return all->count && (uint64_t)missed * 1000 <= all->count ? 0 : 1;
}
