#include <lz4.h>
#include <stdint.h>
#include <string.h>
#include <zlib.h>

#include "tmc_model.h"

#define DPI_PAGE_MAX 65536u

static unsigned char page_buf[DPI_PAGE_MAX];
static unsigned char stream_buf[TMC_BOUND(DPI_PAGE_MAX)];
static unsigned char lz4_page_buf[DPI_PAGE_MAX];
static unsigned char model_page_buf[DPI_PAGE_MAX];

static int in_range(int index, size_t size) { return index >= 0 && (size_t)index < size; }

void dpi_page_set(int index, int value) {
  if (in_range(index, sizeof(page_buf))) page_buf[index] = (unsigned char)value;
}

int dpi_page_get(int index) { return in_range(index, sizeof(page_buf)) ? page_buf[index] : 0; }

void dpi_stream_set(int index, int value) {
  if (in_range(index, sizeof(stream_buf))) stream_buf[index] = (unsigned char)value;
}

int dpi_stream_get(int index) {
  return in_range(index, sizeof(stream_buf)) ? stream_buf[index] : 0;
}

int dpi_lz4_page_get(int index) {
  return in_range(index, sizeof(lz4_page_buf)) ? lz4_page_buf[index] : 0;
}

int dpi_model_page_get(int index) {
  return in_range(index, sizeof(model_page_buf)) ? model_page_buf[index] : 0;
}

/* page buffer to stream buffer with the library's default compressor */
int dpi_lz4_compress(int page_size) {
  return LZ4_compress_default((const char *)page_buf, (char *)stream_buf, page_size,
                              (int)sizeof(stream_buf));
}

/* stream buffer to the library page buffer, returning the decoded size or a negative value */
int dpi_lz4_decompress(int length, int page_size) {
  return LZ4_decompress_safe((const char *)stream_buf, (char *)lz4_page_buf, length, page_size);
}

int dpi_page_crc32(int length) { return (int)crc32(0L, page_buf, (unsigned)length); }

int dpi_stream_crc32(int length) { return (int)crc32(0L, stream_buf, (unsigned)length); }

/* stream buffer through the reference model into the model page buffer */
int dpi_model_decompress(int length, int page_size, int check_stream_crc,
                         int expected_stream_crc, int expected_page_crc, int *status, int *cause,
                         int *page_crc, int *stream_crc) {
  struct tmc_decompress_result result;
  if (tmc_decompress(stream_buf, (size_t)length, (size_t)page_size, check_stream_crc,
                     (uint32_t)expected_stream_crc, (uint32_t)expected_page_crc, model_page_buf,
                     &result)) {
    return -1;
  }
  *status = result.status;
  *cause = result.cause;
  *page_crc = (int)result.page_crc;
  *stream_crc = (int)result.stream_crc;
  return (int)result.produced;
}

/* stream buffer through the model's decoder alone */
int dpi_model_decode(int length, int page_size, int *cause, int *consumed) {
  struct tmc_decode_result result;
  if (tmc_decode(stream_buf, (size_t)length, (size_t)page_size, model_page_buf, &result)) {
    return -1;
  }
  *cause = result.cause;
  *consumed = (int)result.consumed;
  return (int)result.produced;
}

/* preset dictionary, which the lz4 library takes as the bytes before the page */
static unsigned char dict_buf[16384];

void dpi_dict_set(int index, int value) {
  if (in_range(index, sizeof(dict_buf))) dict_buf[index] = (unsigned char)value;
}

/* page buffer to stream buffer with the library's dictionary compressor */
int dpi_lz4_compress_dict(int dict_size, int page_size) {
  LZ4_stream_t stream;
  if (!in_range(dict_size - 1, sizeof(dict_buf)) || LZ4_initStream(&stream, sizeof(stream)) == NULL) {
    return -1;
  }
  LZ4_loadDict(&stream, (const char *)dict_buf, dict_size);
  return LZ4_compress_fast_continue(&stream, (const char *)page_buf, (char *)stream_buf, page_size,
                                    (int)sizeof(stream_buf), 1);
}

/* stream buffer to the library page buffer through the dictionary */
int dpi_lz4_decompress_dict(int length, int page_size, int dict_size) {
  if (!in_range(dict_size - 1, sizeof(dict_buf))) return -1;
  return LZ4_decompress_safe_usingDict((const char *)stream_buf, (char *)lz4_page_buf, length,
                                       page_size, (const char *)dict_buf, dict_size);
}

/* stream buffer through the model's decoder with the dictionary */
int dpi_model_decode_dict(int length, int page_size, int dict_size, int *cause, int *consumed) {
  struct tmc_decode_result result;
  if (!in_range(dict_size - 1, sizeof(dict_buf)) ||
      tmc_decode_dict(stream_buf, (size_t)length, (size_t)page_size, dict_buf, (size_t)dict_size,
                      model_page_buf, &result)) {
    return -1;
  }
  *cause = result.cause;
  *consumed = (int)result.consumed;
  return (int)result.produced;
}

/* stream buffer through the reference model with the dictionary, as a job checks it */
int dpi_model_decompress_dict(int length, int page_size, int dict_size, int check_stream_crc,
                              int expected_stream_crc, int expected_page_crc, int *status,
                              int *cause, int *page_crc, int *stream_crc) {
  struct tmc_decompress_result result;
  if (!in_range(dict_size - 1, sizeof(dict_buf)) ||
      tmc_decompress_dict(stream_buf, (size_t)length, (size_t)page_size, dict_buf,
                          (size_t)dict_size, check_stream_crc, (uint32_t)expected_stream_crc,
                          (uint32_t)expected_page_crc, model_page_buf, &result)) {
    return -1;
  }
  *status = result.status;
  *cause = result.cause;
  *page_crc = (int)result.page_crc;
  *stream_crc = (int)result.stream_crc;
  return (int)result.produced;
}
