#include "detect.h"

#include <stdlib.h>
#include <string.h>

#include "tmc_model.h"

static uint64_t next(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static size_t below(uint64_t *state, size_t bound) {
  return bound ? (size_t)(next(state) % bound) : 0;
}

const char *tmc_corruption_name(int kind) {
  static const char *const names[TMC_CORRUPT_KINDS] = {"flip-one", "flip-many", "truncate",
                                                       "splice"};
  return kind >= 0 && kind < TMC_CORRUPT_KINDS ? names[kind] : "unknown";
}

const char *tmc_flagged_name(int flagged_by) {
  static const char *const names[] = {"missed", "parser", "stream-crc", "page-crc"};
  return flagged_by >= 0 && flagged_by <= TMC_FLAGGED_PAGE_CRC ? names[flagged_by] : "unknown";
}

static void flip_bits(uint64_t *state, uint8_t *out, size_t length, unsigned count) {
  size_t chosen[8];
  unsigned taken = 0;

  while (taken < count) {
    size_t bit = below(state, length * 8);
    int repeat = 0;
    for (unsigned i = 0; i < taken; i++) {
      repeat |= chosen[i] == bit;
    }
    if (!repeat) {
      chosen[taken++] = bit;
      out[bit / 8] ^= (uint8_t)(1u << (bit % 8));
    }
  }
}

int tmc_corrupt(uint64_t seed, const uint8_t *stream, size_t length,
                const uint8_t *other, size_t other_length, uint8_t *out,
                size_t capacity, size_t *out_length) {
  uint64_t state = seed ^ 0x6A09E667F3BCC909ull;

  if (!stream || length < 2 || !out || !out_length || capacity < length) {
    return -1;
  }
  next(&state);

  int kind;
  size_t draw = below(&state, 100);
  if (draw < 40) {
    kind = TMC_CORRUPT_FLIP_ONE;
  } else if (draw < 60) {
    kind = TMC_CORRUPT_FLIP_MANY;
  } else if (draw < 80) {
    kind = TMC_CORRUPT_TRUNCATE;
  } else {
    kind = TMC_CORRUPT_SPLICE;
  }

  /* splice a head of stream to a tail of other */
  if (kind == TMC_CORRUPT_SPLICE && other && other_length) {
    for (int attempt = 0; attempt < 16; attempt++) {
      size_t head = 1 + below(&state, length - 1);
      size_t tail_start = below(&state, other_length);
      size_t total = head + other_length - tail_start;
      if (total > capacity) {
        continue;
      }
      memcpy(out, stream, head);
      memcpy(out + head, other + tail_start, other_length - tail_start);
      if (total != length || memcmp(out, stream, length)) {
        *out_length = total;
        return kind;
      }
    }
  }
  if (kind == TMC_CORRUPT_SPLICE) {
    kind = TMC_CORRUPT_TRUNCATE;
  }

  memcpy(out, stream, length);
  switch (kind) {
    case TMC_CORRUPT_FLIP_ONE:
      flip_bits(&state, out, length, 1);
      *out_length = length;
      break;
    case TMC_CORRUPT_FLIP_MANY:
      flip_bits(&state, out, length, 2 + (unsigned)below(&state, 7));
      *out_length = length;
      break;
    default:
      *out_length = 1 + below(&state, length - 1);
      break;
  }
  return kind;
}

int tmc_detect(const uint8_t *stream, size_t length, size_t page_size,
               int stream_crc_valid, uint32_t stream_crc, uint32_t page_crc,
               int *status) {
  struct tmc_decompress_result result;
  uint8_t *page = malloc(page_size ? page_size : 1);

  if (!page || tmc_decompress(stream, length, page_size, stream_crc_valid, stream_crc,
                              page_crc, page, &result)) {
    free(page);
    return -1;
  }
  free(page);
  if (status) {
    *status = result.status;
  }
  switch (result.status) {
    case TMC_ST_DECODE_ERR:
      return TMC_FLAGGED_PARSER;
    case TMC_ST_STREAM_CRC_ERR:
      return TMC_FLAGGED_STREAM_CRC;
    case TMC_ST_CRC_ERR:
      return TMC_FLAGGED_PAGE_CRC;
    default:
      return TMC_FLAGGED_NONE;
  }
}
