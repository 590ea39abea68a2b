#include <stdint.h>
#include <string.h>

#include "../../model/tmc_model.h"
#include "../../tests/cases/corpus.h"

#define MAX_SEQUENCES (TMC_PAGE_16K / 4 + 16)

struct sequence {
  int literals;
  int match;
  int offset;
};

static uint8_t page[TMC_PAGE_16K];
static size_t page_size = TMC_PAGE_4K;
static uint8_t stream[TMC_BOUND_MAX];
static struct sequence sequences[MAX_SEQUENCES];
static int sequence_count;
static struct tmc_compress_result result;

void cmf_make_page(int seed, int index, int kind, int size) {
  page_size = (size_t)size;
  if (kind < 0) {
    corpus_page((uint32_t)seed, (uint32_t)index, page, page_size);
  } else {
    corpus_page_of_kind((uint32_t)seed, (uint32_t)index, kind, page, page_size);
  }
}

int cmf_page_byte(int position) { return page[position]; }

void cmf_set_page_byte(int position, int value) { page[position] = (uint8_t)value; }

static int read_length(size_t *ip, size_t length, int nibble, int *value) {
  *value = nibble;
  if (nibble != 15) {
    return 0;
  }
  for (;;) {
    if (*ip >= length) {
      return -1;
    }
    uint8_t byte = stream[(*ip)++];
    *value += byte;
    if (byte != 255) {
      return 0;
    }
  }
}

/* The model writes the whole stream, which is cut back into sequences here. */
int cmf_model(int word_mode, int miss_position) {
  uint32_t miss_value = (uint32_t)miss_position;
  struct tmc_miss_list miss = {&miss_value, miss_position < 0 ? 0u : 1u};

  if (tmc_compress(page, page_size, word_mode, TMC_BOUND(page_size), &miss, stream,
                   sizeof(stream), &result) != 0) {
    return -1;
  }
  size_t ip = 0;
  size_t length = result.stream_size;
  sequence_count = 0;
  while (ip < length && sequence_count < MAX_SEQUENCES) {
    uint8_t token = stream[ip++];
    struct sequence *s = &sequences[sequence_count++];
    if (read_length(&ip, length, token >> 4, &s->literals)) {
      return -1;
    }
    ip += (size_t)s->literals;
    s->match = 0;
    s->offset = 0;
    if (ip >= length) {
      break;
    }
    s->offset = stream[ip] | stream[ip + 1] << 8;
    ip += 2;
    if (read_length(&ip, length, token & 15, &s->match)) {
      return -1;
    }
    s->match += TMC_MIN_MATCH;
  }
  return ip == length ? sequence_count : -1;
}

int cmf_model_literals(int index) { return sequences[index].literals; }

int cmf_model_match(int index) { return sequences[index].match; }

int cmf_model_offset(int index) { return sequences[index].offset; }

int cmf_model_stat(int which) {
  switch (which) {
    case 0:
      return (int)result.lookups;
    case 1:
      return (int)result.hits;
    case 2:
      return (int)result.skipped;
    case 3:
      return (int)result.parity_events;
    default:
      return (int)result.stream_size;
  }
}

static uint32_t word_at(size_t position) {
  return (uint32_t)page[position] | (uint32_t)page[position + 1] << 8 |
         (uint32_t)page[position + 2] << 16 | (uint32_t)page[position + 3] << 24;
}

static int target_hash;

/* First claimed position at or after boundary whose table entry was last
   written before boundary - distance, found by walking the claims in order,
   or -1. cmf_parity_hash gives its table entry. */
int cmf_parity_hash(void) { return target_hash; }

int cmf_parity_target(int word_mode, int boundary, int distance) {
  static int32_t writer[TMC_HASH_ENTRIES];
  size_t granule = word_mode ? 4 : 1;
  for (size_t i = 0; i < TMC_HASH_ENTRIES; i++) {
    writer[i] = -1;
  }
  for (size_t base = 0; base <= page_size - TMC_MFLIMIT; base += 4 * granule) {
    unsigned claimed = 0;
    for (size_t j = 0; j < 4; j++) {
      size_t p = base + j * granule;
      uint32_t h = tmc_hash(word_at(p));
      if (claimed & (1u << (h & 3u))) {
        continue;
      }
      claimed |= 1u << (h & 3u);
      if ((int)p >= boundary && writer[h] >= 0 && writer[h] < boundary - distance) {
        target_hash = (int)h;
        return (int)p;
      }
      writer[h] = (int32_t)p;
    }
  }
  return -1;
}

int cmf_hash(int word) { return (int)tmc_hash((uint32_t)word); }

static uint32_t craft_state;

static uint32_t craft_next(void) {
  craft_state ^= craft_state << 13;
  craft_state ^= craft_state >> 17;
  craft_state ^= craft_state << 5;
  return craft_state;
}

static void put_word(size_t position, uint32_t word) {
  for (size_t i = 0; i < 4; i++) {
    page[position + i] = (uint8_t)(word >> (8 * i));
  }
}

/* A page of blocks of one group each. Block X holds the words a[], block Y
   holds a[] ^ d, and d leaves every hash unchanged, so each group looks up
   the entries that the group before it inserted. The first quarter strictly
   alternates X and Y, where every lookup must miss on the entry just
   inserted; the rest mixes X, Y and rare blocks of random bytes. In word mode
   the four words of a block fall in four different banks. */
void cmf_make_same_entry_page(int seed, int word_mode, int size) {
  size_t words = word_mode ? 4 : 1;
  size_t block = word_mode ? 16 : 4;
  uint32_t a[4];
  uint32_t x;
  uint32_t d;

  craft_state = 0x9E3779B9u ^ (uint32_t)seed;
  page_size = (size_t)size;
  for (;;) {
    unsigned banks = 0;
    for (size_t i = 0; i < 4; i++) {
      a[i] = craft_next();
      banks |= 1u << (tmc_hash(a[i]) & 3u);
    }
    if (!word_mode || banks == 0xFu) {
      break;
    }
  }
  do {
    x = craft_next() & 0xFFFu;
  } while (x == 0);
  d = x | x << 12;

  for (size_t base = 0, index = 0; base < page_size; base += block, index++) {
    uint32_t draw = craft_next();
    int y = (base < page_size / 4) ? (int)(index & 1u) : (int)(draw & 1u);
    if (base >= page_size / 4 && (draw >> 8) % 32 == 0) {
      for (size_t i = 0; i < block; i += 4) {
        put_word(base + i, craft_next());
      }
      continue;
    }
    for (size_t i = 0; i < words; i++) {
      put_word(base + 4 * i, y ? a[i] ^ d : a[i]);
    }
  }
}
