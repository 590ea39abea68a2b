#ifndef CORPUS_H
#define CORPUS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum corpus_kind {
  CORPUS_ZERO,
  CORPUS_SAME_FILLED,
  CORPUS_RANDOM,
  CORPUS_POINTER_ASCENDING,
  CORPUS_POINTER_SCATTERED,
  CORPUS_SMALL_INTEGER,
  CORPUS_STRUCTURE,
  CORPUS_STRING,
  CORPUS_STACK,
  CORPUS_SPARSE,
  CORPUS_HEAP_MIX,
  CORPUS_KINDS
};

#define CORPUS_PAGE_4K 4096u
#define CORPUS_PAGE_64K 65536u
#define CORPUS_PARTS_64K 16u

/* Fills page with page index of the corpus named by seed and returns its
   kind. The result depends on seed, index and page_size only. A 64 KB page
   is the 4 KB pages 16 * index to 16 * index + 15 back to back, and its kind
   is theirs when all 16 share one, otherwise CORPUS_HEAP_MIX. */
int corpus_page(uint32_t seed, uint32_t index, uint8_t *page, size_t page_size);

/* Same, with the kind chosen by the caller for every part of a 64 KB page. */
void corpus_page_of_kind(uint32_t seed, uint32_t index, int kind, uint8_t *page,
                         size_t page_size);

int corpus_kind_of(uint32_t seed, uint32_t index);
const char *corpus_kind_name(int kind);

/* share of each kind in thousandths */
unsigned corpus_kind_share(int kind);

#ifdef __cplusplus
}
#endif

#endif
