#ifndef TMC_DETECT_H
#define TMC_DETECT_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum tmc_corruption {
  TMC_CORRUPT_FLIP_ONE,
  TMC_CORRUPT_FLIP_MANY,
  TMC_CORRUPT_TRUNCATE,
  TMC_CORRUPT_SPLICE,
  TMC_CORRUPT_KINDS
};

enum tmc_flagged_by {
  TMC_FLAGGED_NONE,
  TMC_FLAGGED_PARSER,
  TMC_FLAGGED_STREAM_CRC,
  TMC_FLAGGED_PAGE_CRC
};

const char *tmc_corruption_name(int kind);
const char *tmc_flagged_name(int flagged_by);

/* Corrupts a compressed stream, deterministically from seed. A splice joins
   a head of stream with a tail of other. The result is at most capacity
   bytes (pass the descriptor's length bound) and always differs from the
   stream in length or content. Returns the corruption kind, or -1 for bad
   arguments. */
int tmc_corrupt(uint64_t seed, const uint8_t *stream, size_t length,
                const uint8_t *other, size_t other_length, uint8_t *out,
                size_t capacity, size_t *out_length);

/* Decompresses a corrupted stream as a job with the original page's CRCs and
   says what flags it. status receives the job status. */
int tmc_detect(const uint8_t *stream, size_t length, size_t page_size,
               int stream_crc_valid, uint32_t stream_crc, uint32_t page_crc,
               int *status);

#ifdef __cplusplus
}
#endif

#endif
