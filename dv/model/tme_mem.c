/* Memory image and injected read-error ranges */
#include <stdlib.h>
#include <string.h>

#include "tme_model_int.h"

static uint8_t *image;
static uint32_t image_bytes;

static uint64_t *error_lo;
static uint64_t *error_hi;
static int error_count;
static int error_room;

void tb_mem_init(unsigned int bytes) {
  free(image);
  image = (uint8_t *)calloc(bytes ? bytes : 1, 1);
  image_bytes = image ? bytes : 0;
}

unsigned int tb_mem_size(void) { return image_bytes; }

void tb_mem_write8(unsigned int addr, unsigned int value) {
  if (addr < image_bytes) image[addr] = (uint8_t)value;
}

unsigned int tb_mem_read8(unsigned int addr) { return addr < image_bytes ? image[addr] : 0; }

void tb_mem_write64(unsigned int addr, unsigned long long value) {
  for (int i = 0; i < 8; i++) tb_mem_write8(addr + (unsigned int)i, (unsigned int)(value >> (8 * i)) & 0xFFu);
}

unsigned long long tb_mem_read64(unsigned int addr) {
  unsigned long long value = 0;
  for (int i = 0; i < 8; i++)
    value |= (unsigned long long)tb_mem_read8(addr + (unsigned int)i) << (8 * i);
  return value;
}

uint8_t tme_mem_byte(uint64_t addr) { return addr < image_bytes ? image[addr] : 0; }

/* Error ranges */
void tme_model_error_range(unsigned int lo, unsigned int hi) {
  if (hi <= lo) return;
  if (error_count == error_room) {
    int room = error_room ? 2 * error_room : 16;
    uint64_t *new_lo = (uint64_t *)realloc(error_lo, sizeof(uint64_t) * (size_t)room);
    if (!new_lo) return;
    error_lo = new_lo;
    uint64_t *new_hi = (uint64_t *)realloc(error_hi, sizeof(uint64_t) * (size_t)room);
    if (!new_hi) return;
    error_hi = new_hi;
    error_room = room;
  }
  error_lo[error_count] = lo;
  error_hi[error_count] = hi;
  error_count++;
}

void tme_model_error_clear(void) { error_count = 0; }

int tme_range_error(uint64_t addr, uint64_t bytes) {
  for (int i = 0; i < error_count; i++)
    if (addr < error_hi[i] && addr + bytes > error_lo[i]) return 1;
  return 0;
}

int tme_model_read_error(unsigned int addr, unsigned int bytes) {
  return tme_range_error(addr, bytes);
}
