#include "corpus.h"

#include <string.h>

struct kind_info {
  const char *name;
  unsigned share;
};

static const struct kind_info kinds[CORPUS_KINDS] = {
    [CORPUS_ZERO] = {"zero", 60},
    [CORPUS_SAME_FILLED] = {"same-filled", 20},
    [CORPUS_RANDOM] = {"random", 40},
    [CORPUS_POINTER_ASCENDING] = {"pointer-ascending", 90},
    [CORPUS_POINTER_SCATTERED] = {"pointer-scattered", 90},
    [CORPUS_SMALL_INTEGER] = {"small-integer", 110},
    [CORPUS_STRUCTURE] = {"structure", 150},
    [CORPUS_STRING] = {"string", 100},
    [CORPUS_STACK] = {"stack", 140},
    [CORPUS_SPARSE] = {"sparse", 100},
    [CORPUS_HEAP_MIX] = {"heap-mix", 100},
};

/* random source */

struct rng {
  uint64_t state;
};

static uint64_t next(struct rng *r) {
  uint64_t z = (r->state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint32_t below(struct rng *r, uint32_t bound) {
  return bound ? (uint32_t)(next(r) % bound) : 0;
}

static uint32_t between(struct rng *r, uint32_t low, uint32_t high) {
  return low + below(r, high - low + 1);
}

static int chance(struct rng *r, unsigned percent) {
  return below(r, 100) < percent;
}

/* small values with a long tail */
static uint64_t small_value(struct rng *r) {
  unsigned bits = below(r, 100) < 70 ? between(r, 1, 6) : between(r, 7, 16);
  return next(r) & ((1ull << bits) - 1);
}

static struct rng page_rng(uint32_t seed, uint32_t index, uint32_t stream) {
  struct rng r = {(uint64_t)seed << 32 ^ index};
  r.state ^= (uint64_t)stream * 0xD1B54A32D192ED03ull;
  next(&r);
  return r;
}

/* address space of one process */

struct process {
  uint64_t code;
  uint64_t heap;
  uint64_t mmap;
  uint64_t stack;
  uint64_t canary;
  uint64_t call_sites[12];
};

static void process_init(struct process *proc, struct rng *r) {
  proc->code = 0x0000555555400000ull + ((uint64_t)below(r, 0x4000) << 12);
  proc->heap = proc->code + 0x200000ull + ((uint64_t)below(r, 0x100) << 12);
  proc->mmap = 0x00007F0000000000ull + ((uint64_t)below(r, 0x1000000) << 12);
  proc->stack = 0x00007FFC00000000ull + ((uint64_t)below(r, 0x3FFFFF) << 12);
  proc->canary = next(r) & ~0xFFull;
  for (int i = 0; i < 12; i++) {
    proc->call_sites[i] = proc->code + 0x1000 + below(r, 0x80000);
  }
}

static uint64_t heap_pointer(struct process *proc, struct rng *r, uint32_t span) {
  uint64_t base = chance(r, 75) ? proc->heap : proc->mmap;
  return base + ((uint64_t)below(r, span) << 4);
}

/* page writer */

struct page {
  uint8_t *bytes;
  size_t size;
  size_t at;
};

static void put(struct page *pg, uint64_t value, unsigned width) {
  for (unsigned i = 0; i < width && pg->at < pg->size; i++) {
    pg->bytes[pg->at++] = (uint8_t)(value >> (8 * i));
  }
}

static void put_text(struct page *pg, const char *text) {
  while (*text && pg->at < pg->size) {
    pg->bytes[pg->at++] = (uint8_t)*text++;
  }
}

static void align(struct page *pg, size_t boundary) {
  while (pg->at % boundary && pg->at < pg->size) {
    pg->bytes[pg->at++] = 0;
  }
}

static int full(const struct page *pg) {
  return pg->at >= pg->size;
}

/* kinds */

static void fill_same(struct page *pg, struct rng *r) {
  static const uint64_t common[] = {0xFFFFFFFFFFFFFFFFull, 0x0101010101010101ull,
                                    0x00000000FFFFFFFFull, 0x2020202020202020ull};
  uint64_t word = chance(r, 60) ? common[below(r, 4)] : next(r);
  if (word == 0) {
    word = 1;
  }
  while (!full(pg)) {
    put(pg, word, 8);
  }
}

static void fill_random(struct page *pg, struct rng *r) {
  while (!full(pg)) {
    put(pg, next(r), 8);
  }
}

static void pointer_run_ascending(struct page *pg, struct rng *r, struct process *proc,
                                  size_t count) {
  static const uint32_t strides[] = {16, 24, 32, 48, 64, 96, 128, 256};
  uint64_t pointer = heap_pointer(proc, r, 1 << 16);
  uint32_t stride = strides[below(r, 8)];

  for (size_t i = 0; i < count && !full(pg); i++) {
    put(pg, pointer, 8);
    pointer += stride;
    if (chance(r, 4)) {
      pointer += (uint64_t)between(r, 1, 64) << 4;
    }
  }
}

static void pointer_run_scattered(struct page *pg, struct rng *r, struct process *proc,
                                  size_t count) {
  uint64_t regions[4];
  unsigned region_count = between(r, 1, 4);
  unsigned null_percent = below(r, 25);

  for (unsigned i = 0; i < region_count; i++) {
    regions[i] = heap_pointer(proc, r, 1 << 20);
  }
  for (size_t i = 0; i < count && !full(pg); i++) {
    if (chance(r, null_percent)) {
      put(pg, 0, 8);
    } else {
      put(pg, regions[below(r, region_count)] + ((uint64_t)below(r, 1 << 14) << 4), 8);
    }
  }
}

static void small_integer_run(struct page *pg, struct rng *r, size_t bytes) {
  unsigned width = chance(r, 50) ? 4 : 8;
  int counting = chance(r, 30);
  uint64_t value = small_value(r);
  size_t end = pg->at + bytes;

  while (pg->at < end && !full(pg)) {
    if (counting) {
      put(pg, value, width);
      value += chance(r, 80) ? 1 : between(r, 2, 9);
    } else {
      put(pg, small_value(r), width);
    }
  }
}

enum field_type {
  FIELD_POINTER,
  FIELD_NEXT,
  FIELD_ID,
  FIELD_SMALL,
  FIELD_FLAGS,
  FIELD_CONSTANT,
  FIELD_ZERO,
  FIELD_TYPES
};

static void structure_run(struct page *pg, struct rng *r, struct process *proc,
                          size_t count) {
  unsigned type[12];
  unsigned width[12];
  uint64_t constant[12];
  unsigned fields = between(r, 3, 12);
  unsigned size = 0;
  uint64_t id = small_value(r);
  uint64_t self = heap_pointer(proc, r, 1 << 16);

  for (unsigned f = 0; f < fields; f++) {
    type[f] = below(r, FIELD_TYPES);
    width[f] = (type[f] == FIELD_SMALL || type[f] == FIELD_FLAGS) && chance(r, 50) ? 4 : 8;
    constant[f] = chance(r, 50) ? small_value(r) : next(r);
    size += width[f];
  }
  size = (size + 15u) & ~15u;

  for (size_t i = 0; i < count && !full(pg); i++) {
    size_t start = pg->at;
    for (unsigned f = 0; f < fields; f++) {
      uint64_t value = 0;
      switch (type[f]) {
        case FIELD_POINTER:
          value = chance(r, 15) ? 0 : heap_pointer(proc, r, 1 << 16);
          break;
        case FIELD_NEXT:
          value = chance(r, 10) ? 0 : self + size;
          break;
        case FIELD_ID:
          value = id;
          break;
        case FIELD_SMALL:
          value = small_value(r);
          break;
        case FIELD_FLAGS:
          value = 1u << below(r, 4);
          break;
        case FIELD_CONSTANT:
          value = constant[f];
          break;
        default:
          break;
      }
      put(pg, value, width[f]);
    }
    while (pg->at < start + size && !full(pg)) {
      put(pg, 0, 1);
    }
    id++;
    self += size;
  }
}

static const char *const words[] = {
    "the", "of", "and", "value", "name", "error", "file", "user", "id", "data",
    "index", "count", "/usr/lib/", "x86_64-linux-gnu", "libc.so.6", "config", "http://",
    "localhost", "status", "true", "false", "null", "request", "response", "buffer",
    "session", "key", "time", "2024-", "INFO", "WARN", "connection", "timeout", ".json",
    "{\"", "\":", "\", ", "}", "std::", "string", "vector", "map", "<", ">", "_t",
    "init", "main", "thread", "queue", "page", "memory", "cache", "0x", "%d", "%s\n",
};

static void string_run(struct page *pg, struct rng *r, size_t count) {
  const size_t word_count = sizeof(words) / sizeof(words[0]);

  for (size_t i = 0; i < count && !full(pg); i++) {
    size_t start = pg->at;
    unsigned length = between(r, 1, 12);
    put(pg, 0, 8);
    for (unsigned w = 0; w < length; w++) {
      put_text(pg, words[below(r, (uint32_t)word_count)]);
      if (chance(r, 60)) {
        put_text(pg, " ");
      }
      if (chance(r, 10)) {
        char digits[8];
        unsigned number = below(r, 10000);
        int n = 0;
        do {
          digits[n++] = (char)('0' + number % 10);
          number /= 10;
        } while (number);
        while (n > 0) {
          put(pg, (uint64_t)digits[--n], 1);
        }
      }
    }
    put(pg, 0, 1);
    align(pg, 16);

    /* chunk header with the in-use bit */
    size_t chunk = pg->at - start;
    for (unsigned b = 0; b < 8 && start + b < pg->size; b++) {
      pg->bytes[start + b] = (uint8_t)((chunk | 1u) >> (8 * b));
    }
  }
}

static void stack_frames(struct page *pg, struct rng *r, struct process *proc) {
  uint64_t frame_address = proc->stack + pg->size;
  unsigned pattern_sites[4];
  unsigned pattern_length = between(r, 1, 4);

  for (unsigned i = 0; i < pattern_length; i++) {
    pattern_sites[i] = below(r, 12);
  }
  for (unsigned depth = 0; !full(pg); depth++) {
    unsigned site = chance(r, 70) ? pattern_sites[depth % pattern_length] : below(r, 12);
    struct rng frame_rng = {proc->call_sites[site]};
    unsigned locals = between(&frame_rng, 2, 24);
    unsigned saved = between(&frame_rng, 0, 5);
    int guarded = chance(&frame_rng, 40);

    for (unsigned l = 0; l < locals && !full(pg); l++) {
      unsigned what = below(r, 10);
      if (what < 3) {
        put(pg, 0, 8);
      } else if (what < 6) {
        put(pg, small_value(r), 8);
      } else if (what < 8) {
        put(pg, heap_pointer(proc, r, 1 << 16), 8);
      } else {
        put(pg, frame_address - 8 * between(r, 1, 64), 8);
      }
    }
    if (guarded) {
      put(pg, proc->canary, 8);
    }
    for (unsigned s = 0; s < saved; s++) {
      put(pg, chance(r, 60) ? heap_pointer(proc, r, 1 << 16) : small_value(r), 8);
    }
    frame_address += 8u * (locals + saved + (guarded ? 1u : 0u) + 2u);
    put(pg, frame_address, 8);
    put(pg, proc->call_sites[site] + below(&frame_rng, 0x40), 8);
  }
}

static void sparse(struct page *pg, struct rng *r, struct process *proc) {
  unsigned islands = between(r, 1, 24);

  memset(pg->bytes, 0, pg->size);
  for (unsigned i = 0; i < islands; i++) {
    size_t length = between(r, 8, 256);
    size_t position = below(r, (uint32_t)pg->size) & ~(size_t)7;
    struct page island = {pg->bytes, position + length < pg->size ? position + length : pg->size,
                          position};
    switch (below(r, 4)) {
      case 0:
        fill_random(&island, r);
        break;
      case 1:
        small_integer_run(&island, r, length);
        break;
      case 2:
        pointer_run_scattered(&island, r, proc, length / 8);
        break;
      default:
        structure_run(&island, r, proc, 2);
        break;
    }
  }
  pg->at = pg->size;
}

static void heap_mix(struct page *pg, struct rng *r, struct process *proc) {
  while (!full(pg)) {
    size_t start = pg->at;
    put(pg, 0, 8);
    switch (below(r, 6)) {
      case 0:
        structure_run(pg, r, proc, between(r, 1, 16));
        break;
      case 1:
        string_run(pg, r, between(r, 1, 6));
        break;
      case 2:
        pointer_run_ascending(pg, r, proc, between(r, 2, 48));
        break;
      case 3:
        pointer_run_scattered(pg, r, proc, between(r, 2, 48));
        break;
      case 4:
        small_integer_run(pg, r, between(r, 16, 512));
        break;
      default: {
        size_t end = start + between(r, 16, 256);
        while (pg->at < end && !full(pg)) {
          put(pg, 0, 8);
        }
        break;
      }
    }
    align(pg, 16);
    size_t chunk = pg->at - start;
    for (unsigned b = 0; b < 8 && start + b < pg->size; b++) {
      pg->bytes[start + b] = (uint8_t)((chunk | 1u) >> (8 * b));
    }
  }
}

/* entry points */

const char *corpus_kind_name(int kind) {
  return kind >= 0 && kind < CORPUS_KINDS ? kinds[kind].name : "unknown";
}

unsigned corpus_kind_share(int kind) {
  return kind >= 0 && kind < CORPUS_KINDS ? kinds[kind].share : 0;
}

int corpus_kind_of(uint32_t seed, uint32_t index) {
  struct rng r = page_rng(seed, index, 0);
  uint32_t draw = below(&r, 1000);

  for (int kind = 0; kind < CORPUS_KINDS; kind++) {
    if (draw < kinds[kind].share) {
      return kind;
    }
    draw -= kinds[kind].share;
  }
  return CORPUS_HEAP_MIX;
}

void corpus_page_of_kind(uint32_t seed, uint32_t index, int kind, uint8_t *page,
                         size_t page_size) {
  if (page_size == CORPUS_PAGE_64K) {
    for (uint32_t part = 0; part < CORPUS_PARTS_64K; part++) {
      corpus_page_of_kind(seed, CORPUS_PARTS_64K * index + part, kind,
                          page + part * CORPUS_PAGE_4K, CORPUS_PAGE_4K);
    }
    return;
  }

  struct rng r = page_rng(seed, index, 1);
  struct page pg = {page, page_size, 0};
  struct process proc;

  memset(page, 0, page_size);
  process_init(&proc, &r);
  switch (kind) {
    case CORPUS_ZERO:
      break;
    case CORPUS_SAME_FILLED:
      fill_same(&pg, &r);
      break;
    case CORPUS_RANDOM:
      fill_random(&pg, &r);
      break;
    case CORPUS_POINTER_ASCENDING:
      while (!full(&pg)) {
        pointer_run_ascending(&pg, &r, &proc, between(&r, 32, 512));
      }
      break;
    case CORPUS_POINTER_SCATTERED:
      pointer_run_scattered(&pg, &r, &proc, page_size / 8);
      break;
    case CORPUS_SMALL_INTEGER:
      while (!full(&pg)) {
        small_integer_run(&pg, &r, between(&r, 64, 2048));
      }
      break;
    case CORPUS_STRUCTURE:
      while (!full(&pg)) {
        structure_run(&pg, &r, &proc, between(&r, 8, 128));
      }
      break;
    case CORPUS_STRING:
      string_run(&pg, &r, page_size);
      break;
    case CORPUS_STACK:
      stack_frames(&pg, &r, &proc);
      break;
    case CORPUS_SPARSE:
      sparse(&pg, &r, &proc);
      break;
    default:
      heap_mix(&pg, &r, &proc);
      break;
  }
}

int corpus_page(uint32_t seed, uint32_t index, uint8_t *page, size_t page_size) {
  if (page_size == CORPUS_PAGE_64K) {
    int kind = corpus_kind_of(seed, CORPUS_PARTS_64K * index);
    for (uint32_t part = 0; part < CORPUS_PARTS_64K; part++) {
      int part_kind = corpus_page(seed, CORPUS_PARTS_64K * index + part,
                                  page + part * CORPUS_PAGE_4K, CORPUS_PAGE_4K);
      if (part_kind != kind) {
        kind = CORPUS_HEAP_MIX;
      }
    }
    return kind;
  }
  int kind = corpus_kind_of(seed, index);
  corpus_page_of_kind(seed, index, kind, page, page_size);
  return kind;
}
