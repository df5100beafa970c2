/* Refinement accuracy of the reference model over many pictures of the accuracy generator.
   Build and run from the repository root:
   gcc -std=c99 -O2 -Wall -Wextra -Idv/model -o build/refmodel/tme_accuracy_sweep \
     dv/model/tme_*.c dv/model/tests/tme_accuracy_sweep.c -lm
   for s in $(seq 1 100); do python3 dv/content/accuracy.py --seed $s --out build/sweep/s$s; done
   build/refmodel/tme_accuracy_sweep large 0 24 8 build/sweep/s*

   The job is the one of top_measure_accuracy: 256x128, QP 30, the default lambda table and
   the three-step program. The arguments are the build, the metric (0 SATD, 1 SAD), the clip
   level, the bit depth of the pictures and their path prefixes. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tme_model_int.h"

#define WIDTH 256
#define HEIGHT 128
#define SRC_BASE 0x00100000u
#define REF_BASE 0x01000000u
#define QP_BASE 0x03000000u
#define FIELD_BASE 0x03100000u
#define FIELD_STRIDE 256u

static uint64_t record_bits(int record, int beat, int lo, int width) {
  svBitVecVal word[4];
  uint64_t value = 0;
  tme_model_beat(record, beat, word);
  for (int i = 0; i < width; i++)
    value |= (uint64_t)((word[(lo + i) / 32] >> ((lo + i) % 32)) & 1u) << i;
  return value;
}

static int sign_extend(uint64_t v, int width) { return (int)((int64_t)(v << (64 - width)) >> (64 - width)); }

static void write_step(int s, int src, int last, int rate, int half_w, int half_h, int corner) {
  tme_model_apb_write(0x400u + 8u * (uint32_t)s,
                      (uint32_t)src | (uint32_t)last << 3 | (uint32_t)rate << 4);
  tme_model_apb_write(0x404u + 8u * (uint32_t)s,
                      (uint32_t)half_w | (uint32_t)half_h << 8 | (uint32_t)corner << 16);
}

/* Lane PU of the 16x16 2Nx2N PU of block (bx, by) of a CTU */
static int block_pu(int large, int bx, int by) {
  int quarter = bx / 2 + 2 * (by / 2);
  int within = bx % 2 + 2 * (by % 2);
  int shapes = large ? 13 : 5;
  return (large ? 13 : 5) + quarter * (large ? 81 : 41) + shapes * (1 + within);
}

static int load_plane(const char *prefix, const char *suffix, uint32_t base, int bytes_per_sample) {
  static uint8_t row[2 * WIDTH];
  char path[1024];
  snprintf(path, sizeof(path), "%s%s", prefix, suffix);
  FILE *file = fopen(path, "rb");
  if (!file) return 0;
  size_t row_bytes = (size_t)WIDTH * (size_t)bytes_per_sample;
  for (int y = 0; y < HEIGHT; y++) {
    if (fread(row, 1, row_bytes, file) != row_bytes) {
      fclose(file);
      return 0;
    }
    for (size_t i = 0; i < row_bytes; i++)
      tb_mem_write8(base + (uint32_t)(y * WIDTH * bytes_per_sample) + (uint32_t)i, row[i]);
  }
  fclose(file);
  return 1;
}

/* Hits of one picture, or -1 when it cannot be run */
static int run_picture(int large, int metric, int clip, int bit10, const char *prefix) {
  int bytes = bit10 ? 2 : 1;
  uint32_t stride = (uint32_t)(WIDTH * bytes);

  tb_mem_init(64u << 20);
  tme_model_init(large);
  tme_model_build_refinement(1);
  for (int qp = 0; qp < TME_QPS; qp++)
    tme_model_apb_write(0x200u + 4u * (uint32_t)qp,
                        (uint32_t)(sqrt(0.57 * pow(2.0, (qp - 12.0) / 3.0)) * 16.0 + 0.5));
  write_step(0, TME_SRC_ZERO, 0, 1, 48, 48, 0);
  write_step(1, TME_SRC_PRIOR, 0, 1, 2, 2, 0);
  write_step(2, TME_SRC_MVP, 1, 2, 4, 4, 2);
  if (!load_plane(prefix, "_ref.y", REF_BASE, bytes) || !load_plane(prefix, "_src.y", SRC_BASE, bytes))
    return -1;
  for (int cy = 0; cy < HEIGHT / 64; cy++)
    for (int cx = 0; cx < WIDTH / 64; cx++) tb_mem_write8(QP_BASE + 64u * (uint32_t)cy + (uint32_t)cx, 30);

  tme_model_apb_write(0x040, WIDTH | HEIGHT << 16);
  tme_model_apb_write(0x044, (uint32_t)bit10 | 1u << 1 | 1u << 4);
  tme_model_apb_write(0x048, (large ? 128u : 64u) | 64u << 16);
  tme_model_apb_write(0x04C, 0xFFFFF);
  tme_model_apb_write(0x050, SRC_BASE);
  tme_model_apb_write(0x054, stride);
  tme_model_apb_write(0x058, REF_BASE);
  tme_model_apb_write(0x05C, stride);
  tme_model_apb_write(0x060, REF_BASE);
  tme_model_apb_write(0x064, stride);
  tme_model_apb_write(0x068, QP_BASE);
  tme_model_apb_write(0x06C, 64);
  tme_model_apb_write(0x070, FIELD_BASE);
  tme_model_apb_write(0x074, FIELD_STRIDE);
  tme_model_apb_write(0x078, FIELD_BASE);
  tme_model_apb_write(0x07C, FIELD_STRIDE);
  tme_model_apb_write(0x080, 256u | 256u << 16);
  tme_model_apb_write(0x084, (uint32_t)metric | (uint32_t)clip << 8);
  tme_model_apb_write(0x024, 1);
  int records = tme_model_run();
  if (records <= 0) return -1;

  int true_x[HEIGHT / 16][WIDTH / 16];
  int true_y[HEIGHT / 16][WIDTH / 16];
  char path[1024];
  snprintf(path, sizeof(path), "%s_mv.txt", prefix);
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  int bx;
  int by;
  int mv_x;
  int mv_y;
  int lines = 0;
  while (fscanf(file, "%d %d %d %d", &bx, &by, &mv_x, &mv_y) == 4)
    if (bx >= 0 && bx < WIDTH / 16 && by >= 0 && by < HEIGHT / 16) {
      true_x[by][bx] = mv_x;
      true_y[by][bx] = mv_y;
      lines++;
    }
  fclose(file);
  if (lines != (WIDTH / 16) * (HEIGHT / 16)) return -1;

  int hits = 0;
  for (int r = 0; r < records; r++) {
    int cx = (int)record_bits(r, 0, 0, 8);
    int cy = (int)record_bits(r, 0, 8, 8);
    for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++) {
        int beat = 3 + block_pu(large, x, y);
        int found_x = sign_extend(record_bits(r, beat, 0, 16), 16);
        int found_y = sign_extend(record_bits(r, beat, 16, 16), 16);
        hits += found_x == true_x[4 * cy + y][4 * cx + x] && found_y == true_y[4 * cy + y][4 * cx + x];
      }
  }
  return hits;
}

int main(int argc, char **argv) {
  if (argc < 6) {
    fprintf(stderr, "usage: %s small|large METRIC CLIP BITS PREFIX..\n", argv[0]);
    return 2;
  }
  int large = strcmp(argv[1], "large") == 0;
  int metric = atoi(argv[2]);
  int clip = atoi(argv[3]);
  int bit10 = atoi(argv[4]) == 10;
  int blocks = (WIDTH / 16) * (HEIGHT / 16);
  int total = 0;
  int pictures = 0;
  int below = 0;

  for (int i = 5; i < argc; i++) {
    int hits = run_picture(large, metric, clip, bit10, argv[i]);
    if (hits < 0) {
      fprintf(stderr, "cannot run %s\n", argv[i]);
      return 1;
    }
    printf("%s: %d of %d\n", argv[i], hits, blocks);
    total += hits;
    pictures++;
    below += 100 * hits < 95 * blocks;
  }
  printf("%d pictures, %d of %d 16x16 PUs with the true MV, %.2f%%, %d pictures below 95%%\n",
         pictures, total, pictures * blocks, 100.0 * total / (pictures * blocks), below);
  return 0;
}
