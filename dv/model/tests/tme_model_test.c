/* Reference model self-checks. Build and run from the repository root:
   gcc -std=c99 -O2 -Wall -Wextra -Idv/model -o build/refmodel/tme_model_test \
     dv/model/tme_*.c dv/model/tests/tme_model_test.c && build/refmodel/tme_model_test */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tme_model_int.h"

static int checks;
static int failures;

#define CHECK(cond, ...)                              \
  do {                                                \
    checks++;                                         \
    if (!(cond)) {                                    \
      failures++;                                     \
      if (failures <= 40) {                           \
        printf("FAIL %s:%d: ", __func__, __LINE__);   \
        printf(__VA_ARGS__);                          \
        printf("\n");                                 \
      }                                               \
    }                                                 \
  } while (0)

/* Seeded generator */
static uint32_t rng_state = 1;

static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static int rng_range(int lo, int hi) { return lo + (int)(rng() % (uint32_t)(hi - lo + 1)); }

/* Memory map of the tests */
#define MEM_BYTES (96u << 20)
#define SRC_BASE 0x00100000u
#define REF0_BASE 0x01000000u
#define REF1_BASE 0x02000000u
#define QP_BASE 0x03000000u
#define FIN_BASE 0x03100000u
#define FOUT_BASE 0x03200000u

typedef struct {
  int width;
  int height;
  int bit10;
  int refs;
  int temporal;
  int refine;
  int amp;
  int bi;
  int metric;
  int clip;
  int program;
  int tag;
  int range_x;
  int range_y;
  int budget;
  uint32_t src_base;
  uint32_t src_stride;
  uint32_t ref_base[2];
  uint32_t ref_stride[2];
  uint32_t qp_base;
  uint32_t qp_stride;
  uint32_t fin_base;
  uint32_t fin_stride;
  uint32_t fout_base;
  uint32_t fout_stride;
  int tscale[2];
  int tile_first;
  int tile_count;
} job_cfg_t;

static uint32_t stride_for(int width, int bps) { return ((uint32_t)(width * bps) + 63u) & ~63u; }

static job_cfg_t default_job(int width, int height, int bit10) {
  job_cfg_t c;
  memset(&c, 0, sizeof(c));
  c.width = width;
  c.height = height;
  c.bit10 = bit10;
  c.refs = 1;
  c.tag = 0x1234;
  c.range_x = 64;
  c.range_y = 64;
  c.budget = 0xFFFFF;
  c.src_base = SRC_BASE;
  c.src_stride = stride_for(width, bit10 ? 2 : 1);
  c.ref_base[0] = REF0_BASE;
  c.ref_base[1] = REF1_BASE;
  c.ref_stride[0] = c.src_stride;
  c.ref_stride[1] = c.src_stride;
  c.qp_base = QP_BASE;
  c.qp_stride = 64;
  c.fin_base = FIN_BASE;
  c.fin_stride = stride_for(16 * ((width + 15) / 16), 1);
  c.fout_base = FOUT_BASE;
  c.fout_stride = c.fin_stride;
  c.tscale[0] = 256;
  c.tscale[1] = 256;
  return c;
}

static void push_job(const job_cfg_t *c) {
  tme_model_apb_write(0x040, (uint32_t)c->width | ((uint32_t)c->height << 16));
  tme_model_apb_write(0x044, (uint32_t)c->bit10 | ((uint32_t)c->refs << 1) |
                                 ((uint32_t)c->temporal << 3) | ((uint32_t)c->refine << 4) |
                                 ((uint32_t)c->amp << 5) | ((uint32_t)c->bi << 6) |
                                 ((uint32_t)c->program << 8) | ((uint32_t)c->tag << 16));
  tme_model_apb_write(0x048, ((uint32_t)c->range_x & 0xFFu) | (((uint32_t)c->range_y & 0xFFu) << 16));
  tme_model_apb_write(0x04C, (uint32_t)c->budget);
  tme_model_apb_write(0x050, c->src_base);
  tme_model_apb_write(0x054, c->src_stride);
  tme_model_apb_write(0x058, c->ref_base[0]);
  tme_model_apb_write(0x05C, c->ref_stride[0]);
  tme_model_apb_write(0x060, c->ref_base[1]);
  tme_model_apb_write(0x064, c->ref_stride[1]);
  tme_model_apb_write(0x068, c->qp_base);
  tme_model_apb_write(0x06C, c->qp_stride);
  tme_model_apb_write(0x070, c->fin_base);
  tme_model_apb_write(0x074, c->fin_stride);
  tme_model_apb_write(0x078, c->fout_base);
  tme_model_apb_write(0x07C, c->fout_stride);
  tme_model_apb_write(0x080, ((uint32_t)c->tscale[0] & 0xFFFFu) | ((uint32_t)c->tscale[1] << 16));
  tme_model_apb_write(0x084, ((uint32_t)c->metric & 3u) | (((uint32_t)c->clip & 0xFFu) << 8));
  tme_model_apb_write(0x088, ((uint32_t)c->tile_first & 0x7Fu) | (((uint32_t)c->tile_count & 0xFFu) << 16));
  tme_model_apb_write(0x024, 1);
}

typedef struct {
  int src;
  int last;
  int rate;
  int off_x;
  int off_y;
  int half_w;
  int half_h;
  int corner;
} test_step_t;

static test_step_t test_program[16][8];
static int test_lambda[52];

static void write_step(int program, int s, int src, int last, int rate, int off_x, int off_y,
                       int half_w, int half_h, int corner) {
  test_step_t step = {src, last, rate, off_x, off_y, half_w, half_h, corner};
  test_program[program][s] = step;
  uint32_t low = (uint32_t)src | ((uint32_t)last << 3) | ((uint32_t)rate << 4) |
                 (((uint32_t)off_x & 0xFFu) << 8) | (((uint32_t)off_y & 0xFFu) << 16);
  uint32_t high = (uint32_t)half_w | ((uint32_t)half_h << 8) | ((uint32_t)corner << 16);
  tme_model_apb_write(0x400u + 64u * (uint32_t)program + 8u * (uint32_t)s, low);
  tme_model_apb_write(0x404u + 64u * (uint32_t)program + 8u * (uint32_t)s, high);
}

static void write_lambda(int qp, int value) {
  tme_model_apb_write(0x200u + 4u * (uint32_t)qp, (uint32_t)value);
  test_lambda[qp] = value & 0xFFFF;
}

static void write_lambdas(int value) {
  for (int q = 0; q < TME_QPS; q++) write_lambda(q, value);
}

static void fill_qp(const job_cfg_t *c, int qp) {
  for (int cy = 0; cy < (c->height + 63) / 64; cy++)
    for (int cx = 0; cx < (c->width + 63) / 64; cx++)
      tb_mem_write8(c->qp_base + (uint32_t)cy * c->qp_stride + (uint32_t)cx, (uint32_t)qp);
}

static void put_sample(uint32_t base, uint32_t stride, int bit10, int x, int y, int value) {
  if (bit10) {
    uint32_t a = base + (uint32_t)y * stride + 2u * (uint32_t)x;
    tb_mem_write8(a, (uint32_t)value & 0xFFu);
    tb_mem_write8(a + 1u, ((uint32_t)value >> 8) & 0xFFu);
  } else {
    tb_mem_write8(base + (uint32_t)y * stride + (uint32_t)x, (uint32_t)value);
  }
}

/* Record fields */
static uint64_t rec_bits(int record, int beat, int lo, int width) {
  svBitVecVal word[4];
  uint64_t value = 0;
  tme_model_beat(record, beat, word);
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    value |= (uint64_t)((word[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

static int sext(uint64_t v, int width) {
  int64_t s = (int64_t)(v << (64 - width));
  return (int)(s >> (64 - width));
}

typedef struct {
  int mv_x;
  int mv_y;
  uint32_t sad;
  uint32_t satd;
  uint32_t cost;
  int valid;
  int inside;
  int refined;
  int satd_valid;
  int index;
  int zero_top;
} rec_entry_t;

static rec_entry_t rec_entry(int record, int beat) {
  rec_entry_t e;
  e.mv_x = sext(rec_bits(record, beat, 0, 16), 16);
  e.mv_y = sext(rec_bits(record, beat, 16, 16), 16);
  e.sad = (uint32_t)rec_bits(record, beat, 32, 24);
  e.satd = (uint32_t)rec_bits(record, beat, 56, 24);
  e.cost = (uint32_t)rec_bits(record, beat, 80, 28);
  e.valid = (int)rec_bits(record, beat, 108, 1);
  e.inside = (int)rec_bits(record, beat, 109, 1);
  e.refined = (int)rec_bits(record, beat, 110, 1);
  e.satd_valid = (int)rec_bits(record, beat, 111, 1);
  e.index = (int)rec_bits(record, beat, 112, 9);
  e.zero_top = rec_bits(record, beat, 121, 7) == 0;
  return e;
}

static rec_entry_t rec_bi_entry(int record, int k, int *mv1_x, int *mv1_y) {
  int beat = 677 + k;
  rec_entry_t e;
  e.mv_x = sext(rec_bits(record, beat, 0, 12), 12);
  e.mv_y = sext(rec_bits(record, beat, 12, 12), 12);
  *mv1_x = sext(rec_bits(record, beat, 24, 12), 12);
  *mv1_y = sext(rec_bits(record, beat, 36, 12), 12);
  e.sad = (uint32_t)rec_bits(record, beat, 48, 20);
  e.satd = (uint32_t)rec_bits(record, beat, 68, 24);
  e.cost = (uint32_t)rec_bits(record, beat, 92, 23);
  e.valid = (int)rec_bits(record, beat, 115, 1);
  e.inside = (int)rec_bits(record, beat, 116, 1);
  e.refined = (int)rec_bits(record, beat, 117, 1);
  e.satd_valid = (int)rec_bits(record, beat, 118, 1);
  e.index = (int)rec_bits(record, beat, 119, 9);
  e.zero_top = 1;
  return e;
}

static int lane_beat(int large, int lane, int pu) { return 3 + lane * (large ? 337 : 169) + pu; }

/* Costs, clamp and rounding */
static void test_eg_bits(void) {
  static const int value[] = {0, 1, -1, 2, -2, 3, -3, 4, -4, 7, 8, -8, 127, -128, 512, -2560};
  static const int bits[] = {1, 3, 3, 5, 5, 5, 5, 7, 7, 7, 9, 9, 15, 17, 21, 25};
  for (int i = 0; i < (int)(sizeof(value) / sizeof(value[0])); i++)
    CHECK(tme_eg_bits(value[i]) == bits[i], "eg_bits(%d) = %d, want %d", value[i],
          tme_eg_bits(value[i]), bits[i]);

  CHECK(tme_lambda_term(16, 14) == 14, "lambda term 1.0 x 14");
  CHECK(tme_lambda_term(24, 3) == 5, "lambda term 1.5 x 3 rounds 4.5 up");
  CHECK(tme_lambda_term(20, 3) == 4, "lambda term 1.25 x 3 = 3.75");
  CHECK(tme_lambda_term(0xFFFF, 50) == 204797u, "lambda term at the widest");
  CHECK(tme_pred_to_int(-6) == -1 && tme_pred_to_int(-7) == -2 && tme_pred_to_int(6) == 2 &&
            tme_pred_to_int(5) == 1 && tme_pred_to_int(-2) == 0,
        "quarter to integer rounding");
}

static void test_clamp(void) {
  /* Temporal base -140 with offsets 0 and 1 at range x 128 */
  CHECK(tme_clamp_parity(-140, -128, 127) == -128, "-140 clamps to -128");
  CHECK(tme_clamp_parity(-139, -128, 127) == -127, "-139 clamps to -127");
  CHECK(tme_clamp_parity(140, -128, 127) == 126, "140 clamps to 126");
  CHECK(tme_clamp_parity(139, -128, 127) == 127, "139 clamps to 127");
  CHECK(tme_clamp_parity(128, -128, 127) == 126, "128 clamps to 126");
  CHECK(tme_clamp_parity(5, -128, 127) == 5, "inside stays");

  /* Range 1 keeps the parity exactly */
  CHECK(tme_clamp_parity(-5, -1, 0) == -1, "-5 to -1");
  CHECK(tme_clamp_parity(-4, -1, 0) == 0, "-4 to 0");
  CHECK(tme_clamp_parity(3, -1, 0) == -1, "3 to -1");
  CHECK(tme_clamp_parity(2, -1, 0) == 0, "2 to 0");
}

static void test_lattice(void) {
  static int xs[257 * 129];
  static int ys[257 * 129];
  tme_step_t step;
  memset(&step, 0, sizeof(step));

  /* Two-step program of the budget table, step 1: 32 wide, 16 high, 45-degree corners, rate 2 */
  step.rate = 2;
  step.half_w = 16;
  step.half_h = 8;
  step.corner = 8;
  int n = tme_lattice(&step, 0, 0, 0, 128, 64, xs, ys, 257 * 129);
  CHECK(n == 113, "step 1 quarter points %d, want 113", n);
  n = tme_lattice(&step, 1, 0, 0, 128, 64, xs, ys, 257 * 129);
  CHECK(n == 113, "step 1 D points %d, want 113", n);

  /* Step 2: 8 by 8, rate 1 */
  step.rate = 1;
  step.half_w = 4;
  step.half_h = 4;
  step.corner = 0;
  n = tme_lattice(&step, 0, 3, -2, 128, 64, xs, ys, 257 * 129);
  CHECK(n == 81, "step 2 quarter points %d, want 81", n);
  n = tme_lattice(&step, 1, 3, -2, 128, 64, xs, ys, 257 * 129);
  CHECK(n == 25, "step 2 D points %d, want 25", n);

  /* Corner of zero is a rectangle */
  step.rate = 2;
  step.half_w = 16;
  step.half_h = 8;
  n = tme_lattice(&step, 0, 0, 0, 128, 64, xs, ys, 257 * 129);
  CHECK(n == 153, "rectangle points %d, want 153", n);

  /* Clipped at the right and bottom range edges */
  step.rate = 1;
  step.half_w = 4;
  step.half_h = 4;
  n = tme_lattice(&step, 0, 127, 63, 128, 64, xs, ys, 257 * 129);
  CHECK(n == 25, "clipped points %d, want 25", n);
  CHECK(xs[0] == 123 && ys[0] == 59 && xs[5] == 127 && ys[5] == 60 && xs[9] == 123,
        "clipped snake order");

  /* Snake order of a small hexagon */
  static const int want_x[] = {-1, 0, 1, 2, 1, 0, -1, -2, -1, 0, 1};
  static const int want_y[] = {-1, -1, -1, 0, 0, 0, 0, 0, 1, 1, 1};
  step.half_w = 2;
  step.half_h = 1;
  step.corner = 1;
  n = tme_lattice(&step, 0, 0, 0, 128, 64, xs, ys, 257 * 129);
  CHECK(n == 11, "small hexagon points %d", n);
  int cycles = 0;
  for (int k = 0; k < n && k < 11; k++) {
    CHECK(xs[k] == want_x[k] && ys[k] == want_y[k], "snake point %d is (%d,%d)", k, xs[k], ys[k]);
    cycles += k == 0 ? 32 : tme_move_cycles(xs[k - 1], ys[k - 1], xs[k], ys[k]);
    cycles += 1;
  }
  CHECK(cycles == 45, "small hexagon pass cycles %d, want 45", cycles);

  /* Right end of a row at dx 10 to the right end of the next row at dx 12 */
  CHECK(tme_move_cycles(10, 0, 12, 2) == 1, "row change of the example");
  CHECK(tme_move_cycles(0, 0, 2, 0) == 0 && tme_move_cycles(0, 0, 1, 0) == 0 &&
            tme_move_cycles(4, 0, 4, 1) == 0 && tme_move_cycles(0, 0, 0, 4) == 1,
        "moves within the overlap");
}

/* Validation reasons in code order */
static int run_reason(job_cfg_t *c) {
  push_job(c);
  return tme_model_run();
}

static void test_validation(void) {
  tb_mem_init(MEM_BYTES);

  for (int large = 0; large < 2; large++) {
    tme_model_init(large);
    write_step(0, 0, TME_SRC_ZERO, 1, 1, 0, 0, 2, 2, 0);
    job_cfg_t base = default_job(128, 64, 0);
    job_cfg_t c;

    c = base;
    CHECK(run_reason(&c) == 2, "valid job gives 2 records");
    c = base;
    c.width = 0;
    CHECK(run_reason(&c) == -1, "width 0");
    c = base;
    c.height = 68;
    CHECK(run_reason(&c) == -1, "height not a multiple of 8");
    c = base;
    c.width = 4104;
    c.src_stride = 8192;
    CHECK(run_reason(&c) == -1, "width above 4096");
    c = base;
    c.height = 4360;
    CHECK(run_reason(&c) == -1, "height above 4352");
    c = base;
    c.height = 2184;
    CHECK(run_reason(&c) == 2 * 35, "height above 2176 passes");
    c = base;
    c.width = 4096;
    c.height = 2176;
    c.src_stride = 4096;
    c.ref_stride[0] = 4096;
    c.fout_stride = 4096;
    c.qp_stride = 64;
    c.budget = 0;
    CHECK(run_reason(&c) == -7, "largest picture passes the size check");

    /* Wide pictures and the tile checks, which come last */
    job_cfg_t wide = base;
    wide.width = 8192;
    wide.height = 64;
    wide.src_stride = stride_for(8192, 1);
    wide.ref_stride[0] = wide.src_stride;
    wide.qp_stride = 128;
    wide.fin_stride = 16 * 512;
    wide.fout_stride = 16 * 512;
    c = wide;
    CHECK(run_reason(&c) == -1, "width above 4096 with the whole-picture tile");
    c.tile_first = 64;
    CHECK(run_reason(&c) == 64, "right half of an 8192-wide picture");
    c.tile_first = 0;
    c.tile_count = 64;
    CHECK(run_reason(&c) == 64, "left half of an 8192-wide picture");
    c.tile_count = 65;
    CHECK(run_reason(&c) == -13, "tile of 65 columns");
    c.tile_count = 128;
    CHECK(run_reason(&c) == -13, "tile of the whole 8192-wide picture");
    c.tile_count = 129;
    CHECK(run_reason(&c) == -12, "tile one column past the picture");
    c.tile_first = 63;
    c.tile_count = 0;
    CHECK(run_reason(&c) == -13, "tile from column 63 to the end");
    c.tile_first = 127;
    c.tile_count = 2;
    CHECK(run_reason(&c) == -12, "tile from the last column, two wide");
    c.tile_count = 1;
    CHECK(run_reason(&c) == 1, "tile of the last column");
    c.width = 8200;
    c.src_stride = stride_for(8200, 1);
    c.ref_stride[0] = c.src_stride;
    CHECK(run_reason(&c) == -1, "width above 8192 with a tile");
    c = wide;
    c.height = 4352;
    c.tile_count = 64;
    c.budget = 0;
    CHECK(run_reason(&c) == -7, "8192x4352 with a tile passes the size check");
    c = wide;
    c.width = 4104;
    c.tile_first = 1;
    CHECK(run_reason(&c) == 64, "4104 wide without its first column");
    c = base;
    c.tile_first = 2;
    CHECK(run_reason(&c) == -11, "tile starting at the picture's CTU columns");
    c.tile_first = 127;
    c.tile_count = 1;
    CHECK(run_reason(&c) == -11, "tile empty before past");
    c.tile_first = 1;
    c.tile_count = 2;
    CHECK(run_reason(&c) == -12, "tile past the picture");
    c.tile_count = 255;
    CHECK(run_reason(&c) == -12, "largest count");
    c.tile_count = 1;
    CHECK(run_reason(&c) == 1, "tile of the right column");
    c.tile_first = 0;
    CHECK(run_reason(&c) == 1, "tile of the left column");
    c.tile_count = 2;
    CHECK(run_reason(&c) == 2, "tile of both columns");
    c.tile_first = 2;
    c.metric = 2;
    CHECK(run_reason(&c) == -10, "metric before the tile");
    c = wide;
    c.tile_count = 200;
    c.range_x = 0;
    CHECK(run_reason(&c) == -6, "range before the tile");
    c = wide;
    c.src_stride = 4096;
    CHECK(run_reason(&c) == -1, "size before stride");
    c.tile_count = 64;
    CHECK(run_reason(&c) == -4, "stride of the picture, not of the tile");
    c = wide;
    c.tile_count = 64;
    c.qp_stride = 64;
    CHECK(run_reason(&c) == -4, "QP stride below the picture's CTU columns");
    c.qp_stride = 128;
    c.fout_stride = 16 * 256;
    CHECK(run_reason(&c) == -4, "field-out stride below the picture's block columns");
    /* The first column has 7 bits and the count 8 */
    c = base;
    CHECK(run_reason(&c) == 2, "staging of the base job");
    tme_model_apb_write(0x088, 0xFF01FF81u);
    tme_model_apb_write(0x024, 1);
    CHECK(tme_model_run() == 1 && rec_bits(0, 0, 0, 8) == 1, "tile word 0xFF01FF81 is column 1");
    c = base;
    c.bit10 = 1;
    CHECK(run_reason(&c) == (large ? -4 : -2), "10-bit samples");
    c = base;
    c.src_base += 32;
    CHECK(run_reason(&c) == -3, "source base alignment");
    c = base;
    c.ref_base[1] = 0x21;
    CHECK(run_reason(&c) == 2, "L1 base not in use");
    c = base;
    c.fin_stride = 100;
    CHECK(run_reason(&c) == 2, "field-in stride without the temporal flag");
    c.temporal = 1;
    CHECK(run_reason(&c) == -3, "field-in stride alignment with the temporal flag");
    c = base;
    c.width = 65;
    CHECK(run_reason(&c) == -1, "size before alignment");
    c = base;
    c.src_stride = 64;
    CHECK(run_reason(&c) == -4, "source stride short");
    c = base;
    c.qp_stride = 0;
    CHECK(run_reason(&c) == -4, "QP stride short");
    c = base;
    c.fout_stride = 64;
    CHECK(run_reason(&c) == -4, "field-out stride short");
    c = base;
    c.refs = 0;
    CHECK(run_reason(&c) == -5, "no references");
    c = base;
    c.refs = 2;
    CHECK(run_reason(&c) == (large ? 2 : -5), "two references");
    c = base;
    c.refs = 3;
    CHECK(run_reason(&c) == -5, "three references");
    c = base;
    c.range_x = 0;
    CHECK(run_reason(&c) == -6, "range x 0");
    c = base;
    c.range_x = large ? 129 : 65;
    CHECK(run_reason(&c) == -6, "range x above the build");
    c = base;
    c.range_x = large ? 128 : 64;
    c.range_y = 65;
    CHECK(run_reason(&c) == -6, "range y above the build");
    c = base;
    c.budget = 0;
    CHECK(run_reason(&c) == -7, "budget 0");
    c = base;
    c.program = 1;
    CHECK(run_reason(&c) == -8, "program never written");
    c = base;
    c.amp = 1;
    CHECK(run_reason(&c) == (large ? 2 : -9), "AMP");
    c = base;
    c.bi = 1;
    CHECK(run_reason(&c) == -9, "bi-prediction with one reference");
    c = base;
    c.metric = 1;
    c.clip = 255;
    CHECK(run_reason(&c) == 2, "SAD metric and the largest clip");
    for (int m = 2; m < 4; m++) {
      c = base;
      c.metric = m;
      CHECK(run_reason(&c) == -10, "metric %d", m);
      c.bi = 1;
      CHECK(run_reason(&c) == -9, "feature before metric %d", m);
    }

    /* Program checks */
    struct {
      int src, last, rate, hw, hh, corner, want;
    } step_case[] = {
        {TME_SRC_PRIOR, 1, 1, 1, 1, 0, -8}, {5, 1, 1, 1, 1, 0, -8},
        {TME_SRC_MVP, 1, 3, 1, 1, 0, -8},  {TME_SRC_MVP, 1, 0, 1, 1, 0, -8},
        {TME_SRC_MVP, 1, 2, 2, 1, 2, -8},  {TME_SRC_MVP, 1, 2, 2, 2, 2, 2},
        {TME_SRC_MVP, 1, 1, 0, 65, 0, -8}, {TME_SRC_MVP, 1, 1, 0, 64, 0, 2},
        {TME_SRC_MVP, 1, 1, 129, 0, 0, -8}, {TME_SRC_MVP, 0, 1, 1, 1, 0, -8},
        {TME_SRC_MVP, 1, 1, 128, 0, 0, large ? 2 : -8}, {TME_SRC_MVP, 1, 1, 64, 0, 0, 2},
    };
    for (int k = 0; k < (int)(sizeof(step_case) / sizeof(step_case[0])); k++) {
      write_step(2, 0, step_case[k].src, step_case[k].last, step_case[k].rate, 0, 0,
                 step_case[k].hw, step_case[k].hh, step_case[k].corner);
      for (int s = 1; s < 8; s++) write_step(2, s, TME_SRC_MVP, 0, 1, 0, 0, 1, 1, 0);
      c = base;
      c.program = 2;
      CHECK(run_reason(&c) == step_case[k].want, "step case %d", k);
    }

    /* Prior best is legal after step 1, and steps after the last flag are unchecked */
    write_step(3, 0, TME_SRC_ZERO, 0, 2, 0, 0, 2, 2, 2);
    write_step(3, 1, TME_SRC_PRIOR, 1, 1, 0, 0, 1, 1, 0);
    write_step(3, 2, 7, 0, 0, 0, 0, 200, 200, 0);
    c = base;
    c.program = 3;
    CHECK(run_reason(&c) == 2, "prior best in step 2");
    c.range_x = 0;
    c.budget = 0;
    CHECK(run_reason(&c) == -6, "range before budget");
  }
}

/* Queue and the refused-write hook */
static void test_registers(void) {
  tb_mem_init(MEM_BYTES);
  tme_model_init(0);
  write_step(0, 0, TME_SRC_ZERO, 1, 1, 0, 0, 1, 1, 0);
  job_cfg_t c = default_job(64, 64, 0);

  for (int k = 0; k < 5; k++) {
    c.tag = 100 + k;
    push_job(&c);
  }
  tme_model_apb_refused();
  CHECK(tme_model_queue_count() == 4, "refused push leaves 4 jobs");
  for (int k = 0; k < 4; k++) {
    CHECK(tme_model_run() == 1, "job %d runs", k);
    CHECK(tme_model_job_tag() == 100 + k, "job %d tag %d", k, tme_model_job_tag());
  }
  CHECK(tme_model_run() == 0, "empty queue");

  /* A refused table write keeps the old entry */
  write_lambdas(16);
  tme_model_apb_write(0x200 + 4 * 30, 99);
  tme_model_apb_refused();
  fill_qp(&c, 30);
  push_job(&c);
  CHECK(tme_model_run() == 1, "job after refused lambda write");
  CHECK(rec_bits(0, 0, 40, 16) == 16, "lambda of QP 30 is %d", (int)rec_bits(0, 0, 40, 16));
  CHECK(rec_bits(0, 0, 32, 6) == 30, "QP field");

  /* QP above 51 */
  fill_qp(&c, 200);
  write_lambda(51, 0x12345);
  push_job(&c);
  tme_model_run();
  CHECK(rec_bits(0, 0, 32, 6) == 51 && rec_bits(0, 0, 40, 16) == 0x2345, "QP clamps to 51");

  /* Reset clears tables and the queue */
  push_job(&c);
  tme_model_reset();
  CHECK(tme_model_queue_count() == 0, "reset clears the queue");
  push_job(&c);
  CHECK(tme_model_run() == -8, "reset clears the microcode");
}

/* Independent integer-search checker */
typedef struct {
  int large;
  int shapes;
  int pus_d;
  int pus_q;
  int pus_lane;
  int lanes;
  int range_x;
  int range_y;
  int cand_cycles;
} bf_build_t;

typedef struct {
  int width;
  int height;
  uint8_t *src;
  uint8_t *ref[2];
  uint16_t *src_full;
  uint16_t *ref_full[2];
} bf_pictures_t;

static bf_build_t bf_build(int large) {
  bf_build_t b;
  b.large = large;
  b.shapes = large ? 13 : 5;
  b.pus_d = b.shapes;
  b.pus_q = b.shapes * 5 + 16;
  b.pus_lane = b.pus_d + 4 * b.pus_q;
  b.lanes = large ? 2 : 1;
  b.range_x = large ? 128 : 64;
  b.range_y = 64;
  b.cand_cycles = large ? 1 : 4;
  return b;
}

static uint8_t *bf_load(uint32_t base, uint32_t stride, int width, int height, int bit10) {
  uint8_t *plane = malloc((size_t)width * (size_t)height);
  for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++) {
      uint32_t a = base + (uint32_t)y * stride;
      int v = bit10 ? (int)((tb_mem_read8(a + 2u * (uint32_t)x) | (tb_mem_read8(a + 2u * (uint32_t)x + 1u) << 8)) & 0x3FFu) >> 5
                    : (int)tb_mem_read8(a + (uint32_t)x) >> 3;
      plane[(size_t)y * (size_t)width + (size_t)x] = (uint8_t)v;
    }
  return plane;
}

static int bf_at(const bf_pictures_t *p, const uint8_t *plane, int x, int y) {
  x = x < 0 ? 0 : (x >= p->width ? p->width - 1 : x);
  y = y < 0 ? 0 : (y >= p->height ? p->height - 1 : y);
  return plane[(size_t)y * (size_t)p->width + (size_t)x];
}

/* PU rectangle, CU and shape of position pos of a unit */
static void bf_pu(const bf_build_t *b, int unit, int pos, int *rect, int *cu) {
  int n;
  int shape;
  int ox = 0;
  int oy = 0;
  if (unit == 0 || pos < b->shapes) {
    n = 32;
    shape = pos;
  } else if (pos < 5 * b->shapes) {
    int k = (pos - b->shapes) / b->shapes;
    n = 16;
    shape = (pos - b->shapes) % b->shapes;
    ox = 16 * ((k & 1) + 2 * ((k >> 2) & 1));
    oy = 16 * (((k >> 1) & 1) + 2 * ((k >> 3) & 1));
  } else {
    int k = pos - 5 * b->shapes;
    n = 8;
    shape = 0;
    ox = 8 * ((k & 1) + 2 * ((k >> 2) & 1));
    oy = 8 * (((k >> 1) & 1) + 2 * ((k >> 3) & 1));
  }
  int x = 0, y = 0, w = n, h = n;
  switch (shape) {
    case 1: h = n / 2; break;
    case 2: y = n / 2; h = n / 2; break;
    case 3: w = n / 2; break;
    case 4: x = n / 2; w = n / 2; break;
    case 5: h = n / 4; break;
    case 6: y = n / 4; h = 3 * n / 4; break;
    case 7: h = 3 * n / 4; break;
    case 8: y = 3 * n / 4; h = n / 4; break;
    case 9: w = n / 4; break;
    case 10: x = n / 4; w = 3 * n / 4; break;
    case 11: w = 3 * n / 4; break;
    case 12: x = 3 * n / 4; w = n / 4; break;
    default: break;
  }
  rect[0] = ox + x;
  rect[1] = oy + y;
  rect[2] = w;
  rect[3] = h;
  cu[0] = ox;
  cu[1] = oy;
  cu[2] = n;
  cu[3] = shape;
}

static int bf_bits(int v) {
  uint32_t u = v > 0 ? (uint32_t)(2 * v) : (uint32_t)(1 - 2 * v);
  int length = 0;
  for (uint32_t t = u; t > 1; t >>= 1) length++;
  return 2 * length + 1;
}

static int bf_clamp(int v, int lo, int hi) {
  if (v >= lo && v <= hi) return v;
  int best = lo;
  int best_distance = 1 << 30;
  for (int t = lo; t <= hi; t++) {
    int distance = t > v ? t - v : v - t;
    if ((distance & 1) == 0 && distance < best_distance) {
      best = t;
      best_distance = distance;
    }
  }
  return best;
}

typedef struct {
  int have;
  uint64_t key;
  int mv_x;
  int mv_y;
  uint32_t sad;
  uint32_t cost;
} bf_best_t;

typedef struct {
  const bf_build_t *b;
  const job_cfg_t *c;
  const bf_pictures_t *pics;
  int lane;
  int cx;
  int cy;
  int lambda;
  int mvp[5][2];
  int spatial[5][2];
  int temporal[5][2];
  bf_best_t best[5][81];
} bf_lane_t;

static void bf_visit(bf_lane_t *s, int unit, int mx, int my) {
  static int diff[33][33];
  const uint8_t *ref = s->pics->ref[s->lane];
  int step = unit == 0 ? 2 : 1;
  int x0 = 64 * s->cx + (unit ? 32 * ((unit - 1) % 2) : 0);
  int y0 = 64 * s->cy + (unit ? 32 * ((unit - 1) / 2) : 0);

  /* Prefix sums of the absolute differences */
  for (int j = 0; j <= 32; j++) diff[j][0] = diff[0][j] = 0;
  for (int j = 0; j < 32; j++)
    for (int i = 0; i < 32; i++) {
      int d = bf_at(s->pics, s->pics->src, x0 + step * i, y0 + step * j) -
              bf_at(s->pics, ref, x0 + mx + step * i, y0 + my + step * j);
      diff[j + 1][i + 1] = (d < 0 ? -d : d) + diff[j][i + 1] + diff[j + 1][i] - diff[j][i];
    }

  int dx = 4 * mx - s->mvp[unit][0];
  int dy = 4 * my - s->mvp[unit][1];
  int mvd_sum = abs(dx) + abs(dy);
  uint32_t term = (uint32_t)((s->lambda * (bf_bits(dx) + bf_bits(dy)) + 8) / 16);
  int count = unit == 0 ? s->b->pus_d : s->b->pus_q;
  for (int p = 0; p < count; p++) {
    int rect[4];
    int cu[4];
    bf_pu(s->b, unit, p, rect, cu);
    int x1 = rect[0], y1 = rect[1], x2 = rect[0] + rect[2], y2 = rect[1] + rect[3];
    uint32_t sad = (uint32_t)(diff[y2][x2] - diff[y1][x2] - diff[y2][x1] + diff[y1][x1]) *
                   (unit == 0 ? 32u : 8u);
    uint32_t cost = sad + term;
    uint64_t key = ((uint64_t)cost << 32) | ((uint64_t)mvd_sum << 18) |
                   ((uint64_t)(my + 256) << 9) | (uint64_t)(mx + 256);
    bf_best_t *best = &s->best[unit][p];
    if (!best->have || key < best->key) {
      best->have = 1;
      best->key = key;
      best->mv_x = mx;
      best->mv_y = my;
      best->sad = sad;
      best->cost = cost;
    }
  }
}

static void bf_start(const bf_lane_t *s, const test_step_t *st, int unit, int *sx, int *sy) {
  int base[2] = {0, 0};
  for (int c = 0; c < 2; c++) {
    int q = 0;
    if (st->src == TME_SRC_SPATIAL) q = s->spatial[unit][c];
    if (st->src == TME_SRC_TEMPORAL) q = s->temporal[unit][c];
    if (st->src == TME_SRC_MVP) q = s->mvp[unit][c];
    /* Round half up in quarter samples */
    int whole = q >= 0 ? (q + 2) / 4 : -((-q + 1) / 4);
    base[c] = whole;
    if (st->src == TME_SRC_PRIOR) base[c] = c ? s->best[unit][0].mv_y : s->best[unit][0].mv_x;
  }
  *sx = bf_clamp(base[0] + st->off_x, -s->c->range_x, s->c->range_x - 1);
  *sy = bf_clamp(base[1] + st->off_y, -s->c->range_y, s->c->range_y - 1);
}

/* Returns the search cycles, and sets *stop */
static int bf_search(bf_lane_t *s, int *stop) {
  const test_step_t *program = test_program[s->c->program];
  int visited[5] = {0};
  long t = 0;
  int last_t = 0;
  int steps = 0;
  while (!program[steps].last) steps++;
  steps++;

  *stop = 0;
  for (int k = 0; k < steps && !*stop; k++) {
    const test_step_t *st = &program[k];
    t += 4;
    for (int u = 0; u < 5 && !*stop; u++) {
      int g = u == 0 ? 2 : st->rate;
      int sx;
      int sy;
      bf_start(s, st, u, &sx, &sy);

      int row = 0;
      int have_last = 0;
      int lx = 0;
      int ly = 0;
      for (int y = sy - st->half_h; y <= sy + st->half_h && !*stop; y++) {
        int dy = y - sy;
        if (dy % g || y < -s->c->range_y || y >= s->c->range_y) continue;
        int cut = st->corner - (st->half_h - abs(dy));
        int limit = st->half_w - (cut > 0 ? cut : 0);
        int xs[300];
        int n = 0;
        for (int x = sx - st->half_w; x <= sx + st->half_w; x++)
          if ((x - sx) % g == 0 && abs(x - sx) <= limit && x >= -s->c->range_x && x < s->c->range_x)
            xs[n++] = x;
        if (!n) continue;
        for (int i = 0; i < n && !*stop; i++) {
          int x = (row % 2) ? xs[n - 1 - i] : xs[i];
          if (!have_last)
            t += 32;
          else {
            int move = (abs(x - lx) + 1) / 2 + (abs(y - ly) + 1) / 2 - 1;
            t += move > 0 ? move : 0;
          }
          t += s->b->cand_cycles;
          if (t > s->c->budget) {
            *stop = 1;
            break;
          }
          bf_visit(s, u, x, y);
          visited[u] = 1;
          last_t = (int)t;
          have_last = 1;
          lx = x;
          ly = y;
        }
        row++;
      }
    }
  }

  if (*stop)
    for (int u = 0; u < 5; u++)
      if (!visited[u]) {
        int sx;
        int sy;
        bf_start(s, &program[0], u, &sx, &sy);
        bf_visit(s, u, sx, sy);
      }
  return last_t;
}

static int bf_lane_index(const bf_build_t *b, int unit, int pos) {
  return unit ? b->pus_d + b->pus_q * (unit - 1) + pos : pos;
}

static int bf_block_index(const bf_build_t *b, int bx, int by) {
  int quarter = bx / 2 + 2 * (by / 2);
  int cu = bx % 2 + 2 * (by % 2);
  return bf_lane_index(b, 1 + quarter, b->shapes * (1 + cu));
}

/* Refinement by direct evaluation: HEVC prediction per sample and the
   Hadamard transform as a matrix product */
static int bf_full(const bf_pictures_t *p, const uint16_t *plane, int x, int y) {
  x = x < 0 ? 0 : (x >= p->width ? p->width - 1 : x);
  y = y < 0 ? 0 : (y >= p->height ? p->height - 1 : y);
  return plane[(size_t)y * (size_t)p->width + (size_t)x];
}

static int bf_floor_div(int v, int d) { return v >= 0 ? v / d : -((-v + d - 1) / d); }

static int bf_pred14(const bf_pictures_t *p, const uint16_t *ref, int depth, int x, int y, int qx,
                     int qy) {
  static const int taps[4][8] = {{0, 0, 0, 64, 0, 0, 0, 0},
                                 {-1, 4, -10, 58, 17, -5, 1, 0},
                                 {-1, 4, -11, 40, 40, -11, 4, -1},
                                 {0, 1, -5, 17, 58, -10, 4, -1}};
  int xi = x + bf_floor_div(qx, 4);
  int yi = y + bf_floor_div(qy, 4);
  int xf = qx - 4 * bf_floor_div(qx, 4);
  int yf = qy - 4 * bf_floor_div(qy, 4);
  int shift1 = depth - 8;

  if (!xf && !yf) return bf_full(p, ref, xi, yi) * (1 << (14 - depth));
  if (!yf) {
    int a = 0;
    for (int i = 0; i < 8; i++) a += taps[xf][i] * bf_full(p, ref, xi + i - 3, yi);
    return bf_floor_div(a, 1 << shift1);
  }
  if (!xf) {
    int a = 0;
    for (int i = 0; i < 8; i++) a += taps[yf][i] * bf_full(p, ref, xi, yi + i - 3);
    return bf_floor_div(a, 1 << shift1);
  }
  int a = 0;
  for (int n = 0; n < 8; n++) {
    int h = 0;
    for (int i = 0; i < 8; i++) h += taps[xf][i] * bf_full(p, ref, xi + i - 3, yi + n - 3);
    a += taps[yf][n] * bf_floor_div(h, 1 << shift1);
  }
  return bf_floor_div(a, 64);
}

static int bf_clip(int v, int depth) { return v < 0 ? 0 : (v > (1 << depth) - 1 ? (1 << depth) - 1 : v); }

static uint32_t bf_hadamard(const int *d, int pitch, int n) {
  int h[8][8];
  int t[8][8];
  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) {
      int bits = i & j;
      int parity = 0;
      for (; bits; bits >>= 1) parity ^= bits & 1;
      h[i][j] = parity ? -1 : 1;
    }
  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) {
      t[i][j] = 0;
      for (int k = 0; k < n; k++) t[i][j] += h[i][k] * d[k * pitch + j];
    }
  uint32_t sum = 0;
  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) {
      int v = 0;
      for (int k = 0; k < n; k++) v += t[i][k] * h[j][k];
      sum += (uint32_t)abs(v);
    }
  return n == 8 ? (sum + 2) / 4 : (sum + 1) / 2;
}

/* SAD and SATD of a prediction over a PU, 8-bit units */
static void bf_cost_of(const bf_pictures_t *p, int depth, int clip, const int *rect,
                       const int *pred, uint32_t *sad, uint32_t *satd) {
  static int d[64 * 64];
  int w = rect[2];
  int h = rect[3];
  int n = (w == 4 || w == 12 || h == 4 || h == 12) ? 4 : 8;
  int bound = clip * (depth == 10 ? 4 : 1);
  uint32_t a = 0;
  uint32_t b = 0;
  for (int j = 0; j < h; j++)
    for (int i = 0; i < w; i++) {
      int v = bf_full(p, p->src_full, rect[0] + i, rect[1] + j) - pred[j * w + i];
      a += (uint32_t)abs(v);
      d[j * w + i] = clip && v > bound ? bound : (clip && v < -bound ? -bound : v);
    }
  for (int j = 0; j < h; j += n)
    for (int i = 0; i < w; i += n) b += bf_hadamard(d + j * w + i, w, n);
  *sad = a >> (depth - 8);
  *satd = b >> (depth - 8);
}

typedef struct {
  int mv_x;
  int mv_y;
  uint32_t sad;
  uint32_t satd;
  uint32_t cost;
  int refined;
} bf_result_t;

static void bf_refine(const bf_pictures_t *p, const uint16_t *ref, const job_cfg_t *c, int lambda,
                      const int *rect, const int *mvp, bf_result_t *r) {
  static int pred[64 * 64];
  int depth = c->bit10 ? 10 : 8;
  int have = 0;
  uint64_t best_key = 0;
  bf_result_t best = *r;

  for (int phase = 0; phase < 2; phase++) {
    int ox = phase ? best.mv_x : r->mv_x;
    int oy = phase ? best.mv_y : r->mv_y;
    for (int k = 0; k < 9; k++) {
      int qx = ox + (phase ? 1 : 2) * (k % 3 - 1);
      int qy = oy + (phase ? 1 : 2) * (k / 3 - 1);
      if (phase && qx == ox && qy == oy) continue;
      if (qx < -4 * c->range_x || qx > 4 * c->range_x - 4 || qy < -4 * c->range_y || qy > 4 * c->range_y - 4)
        continue;
      for (int j = 0; j < rect[3]; j++)
        for (int i = 0; i < rect[2]; i++)
          pred[j * rect[2] + i] = bf_clip(
              bf_floor_div(bf_pred14(p, ref, depth, rect[0] + i, rect[1] + j, qx, qy) + (1 << (13 - depth)),
                           1 << (14 - depth)),
              depth);
      uint32_t sad;
      uint32_t satd;
      bf_cost_of(p, depth, c->clip, rect, pred, &sad, &satd);
      int dx = qx - mvp[0];
      int dy = qy - mvp[1];
      uint32_t cost = (c->metric ? sad : satd) + (uint32_t)((lambda * (bf_bits(dx) + bf_bits(dy)) + 8) / 16);
      uint64_t key = ((uint64_t)cost << 35) | ((uint64_t)(abs(dx) + abs(dy)) << 22) |
                     ((uint64_t)(qy + 1024) << 11) | (uint64_t)(qx + 1024);
      if (!have || key < best_key) {
        have = 1;
        best_key = key;
        best.mv_x = qx;
        best.mv_y = qy;
        best.sad = sad;
        best.satd = satd;
        best.cost = cost;
      }
    }
  }
  best.refined = 1;
  *r = best;
}

static void bf_bi(const bf_pictures_t *p, const job_cfg_t *c, int lambda, const int *rect,
                  const bf_result_t *l0, const bf_result_t *l1, const int *mvp0, const int *mvp1,
                  bf_result_t *r) {
  static int pred[64 * 64];
  int depth = c->bit10 ? 10 : 8;
  for (int j = 0; j < rect[3]; j++)
    for (int i = 0; i < rect[2]; i++) {
      int a = bf_pred14(p, p->ref_full[0], depth, rect[0] + i, rect[1] + j, l0->mv_x, l0->mv_y);
      int b = bf_pred14(p, p->ref_full[1], depth, rect[0] + i, rect[1] + j, l1->mv_x, l1->mv_y);
      pred[j * rect[2] + i] = bf_clip(bf_floor_div(a + b + (1 << (14 - depth)), 1 << (15 - depth)), depth);
    }
  bf_cost_of(p, depth, c->clip, rect, pred, &r->sad, &r->satd);
  int bits = bf_bits(l0->mv_x - mvp0[0]) + bf_bits(l0->mv_y - mvp0[1]) + bf_bits(l1->mv_x - mvp1[0]) +
             bf_bits(l1->mv_y - mvp1[1]);
  r->cost = (c->metric ? r->sad : r->satd) + (uint32_t)((lambda * bits + 8) / 16);
  r->mv_x = 0;
  r->mv_y = 0;
  r->refined = l0->refined;
}

static uint16_t *bf_load_full(uint32_t base, uint32_t stride, int width, int height, int bit10) {
  uint16_t *plane = malloc(sizeof(uint16_t) * (size_t)width * (size_t)height);
  for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++) {
      uint32_t a = base + (uint32_t)y * stride;
      plane[(size_t)y * (size_t)width + (size_t)x] =
          (uint16_t)(bit10 ? (tb_mem_read8(a + 2u * (uint32_t)x) | (tb_mem_read8(a + 2u * (uint32_t)x + 1u) << 8)) & 0x3FFu
                           : tb_mem_read8(a + (uint32_t)x));
    }
  return plane;
}

/* Picture rectangle of lane PU p */
static void bf_pu_rect(const bf_build_t *b, int cx, int cy, int p, int *unit, int *pos, int *rect, int *cu) {
  *unit = p < b->pus_d ? 0 : 1 + (p - b->pus_d) / b->pus_q;
  *pos = p < b->pus_d ? p : (p - b->pus_d) % b->pus_q;
  bf_pu(b, *unit, *pos, rect, cu);
  int scale = *unit ? 1 : 2;
  int ox = *unit ? 64 * cx + 32 * ((*unit - 1) % 2) : 64 * cx;
  int oy = *unit ? 64 * cy + 32 * ((*unit - 1) / 2) : 64 * cy;
  rect[0] = ox + scale * rect[0];
  rect[1] = oy + scale * rect[1];
  rect[2] *= scale;
  rect[3] *= scale;
  cu[0] = ox + scale * cu[0];
  cu[1] = oy + scale * cu[1];
  cu[2] *= scale;
}

/* Checks every record of the job and the field it writes. Marks are taken
   from the records, and their reduced form and effect on predictors are
   checked. */
static void bf_check_job_as(int large, const job_cfg_t *c, int records, int refine_on, int bi_on) {
  bf_build_t b = bf_build(large);
  int cols = (c->width + 63) / 64;
  int rows = (c->height + 63) / 64;
  int bcols = (c->width + 15) / 16;
  int brows = (c->height + 15) / 16;
  int first = c->tile_first;
  int tcols = c->tile_count ? c->tile_count : cols - first;
  int tend = first + tcols;
  bf_pictures_t pics;
  static bf_lane_t s;
  static bf_result_t want[2][337];
  static int has_result[2][337];
  int mvps[2][5][2];
  int left_valid = 0;
  int left_mv[2][3][2];

  CHECK(records == tcols * rows, "records %d, want %d", records, tcols * rows);
  if (records != tcols * rows) return;

  memset(&pics, 0, sizeof(pics));
  pics.width = c->width;
  pics.height = c->height;
  pics.src = bf_load(c->src_base, c->src_stride, c->width, c->height, c->bit10);
  pics.src_full = bf_load_full(c->src_base, c->src_stride, c->width, c->height, c->bit10);
  for (int l = 0; l < c->refs; l++) {
    pics.ref[l] = bf_load(c->ref_base[l], c->ref_stride[l], c->width, c->height, c->bit10);
    pics.ref_full[l] = bf_load_full(c->ref_base[l], c->ref_stride[l], c->width, c->height, c->bit10);
  }

  int errors_before = failures;
  for (int cy = 0; cy < rows; cy++)
    for (int cx = first; cx < tend; cx++) {
      int r = cy * tcols + cx - first;
      int marked = (int)rec_bits(r, 0, 56, 1);
      int qp = tb_mem_read8(c->qp_base + (uint32_t)cy * c->qp_stride + (uint32_t)cx);
      qp = qp > 51 ? 51 : qp;
      if (cx == first) left_valid = 0;

      /* Header */
      CHECK(rec_bits(r, 0, 0, 8) == (uint64_t)cx && rec_bits(r, 0, 8, 8) == (uint64_t)cy,
            "CTU %d position", r);
      CHECK(rec_bits(r, 0, 16, 16) == (uint64_t)c->tag, "CTU %d tag", r);
      CHECK(marked == (int)(rec_bits(r, 0, 59, 1) | rec_bits(r, 0, 60, 1) | rec_bits(r, 0, 61, 1)),
            "CTU %d marked equals its error flags", r);
      CHECK(rec_bits(r, 0, 57, 1) == (uint64_t)(cx == tend - 1), "CTU %d last of row", r);
      CHECK(rec_bits(r, 0, 58, 1) == (uint64_t)(r == tcols * rows - 1), "CTU %d last", r);
      CHECK(rec_bits(r, 0, 62, 1) == (uint64_t)(refine_on && c->refine), "CTU %d refinement flag", r);
      CHECK(rec_bits(r, 0, 63, 1) == (uint64_t)c->temporal, "CTU %d temporal flag", r);
      CHECK(rec_bits(r, 0, 66, 2) == (uint64_t)c->refs, "CTU %d references", r);
      CHECK(rec_bits(r, 0, 112, 16) == (uint64_t)(cy * cols + cx), "CTU %d raster index", r);
      CHECK(rec_bits(r, 0, 68, 1) == (uint64_t)(c->metric == 1), "CTU %d metric flag", r);
      CHECK(rec_bits(r, 0, 69, 1) == (uint64_t)c->bi, "CTU %d bi-prediction flag", r);
      CHECK(rec_bits(r, 0, 38, 2) == 0 && rec_bits(r, 0, 70, 2) == 0, "CTU %d reserved bits", r);
      if (marked) {
        CHECK(rec_bits(r, 0, 32, 6) == 0 && rec_bits(r, 0, 40, 16) == 0 &&
                  rec_bits(r, 0, 64, 2) == 0 && rec_bits(r, 0, 72, 40) == 0,
              "CTU %d reduced header", r);
        CHECK(rec_bits(r, 1, 0, 64) == 0 && rec_bits(r, 1, 64, 64) == 0 &&
                  rec_bits(r, 2, 0, 64) == 0 && rec_bits(r, 2, 64, 64) == 0,
              "CTU %d MVP beats of a marked CTU", r);
      } else {
        CHECK(rec_bits(r, 0, 32, 6) == (uint64_t)qp, "CTU %d QP", r);
        CHECK(rec_bits(r, 0, 40, 16) == (uint64_t)test_lambda[qp], "CTU %d lambda", r);
      }

      /* Expected results per lane */
      memset(has_result, 0, sizeof(has_result));
      for (int l = 0; l < c->refs; l++) {
        memset(&s, 0, sizeof(s));
        s.b = &b;
        s.c = c;
        s.pics = &pics;
        s.lane = l;
        s.cx = cx;
        s.cy = cy;
        s.lambda = test_lambda[qp];

        for (int u = 0; u < 5; u++) {
          int left_ok = cx > first && left_valid;
          int *left = left_mv[l][u == 0 ? 0 : (u <= 2 ? 1 : 2)];

          int column = u == 0 ? (cx + 1 < tend ? 4 * cx + 4 : 4 * cx + 3)
                              : 4 * cx + ((u == 1 || u == 3) ? 1 : 3);
          int above_record = r - tcols + (column / 4 - cx);
          int above_ok = cy > 0 && column < bcols && !rec_bits(above_record, 0, 56, 1);
          int above[2] = {0, 0};
          if (above_ok) {
            rec_entry_t e = rec_entry(above_record, lane_beat(large, l, bf_block_index(&b, column % 4, 3)));
            above[0] = e.mv_x;
            above[1] = e.mv_y;
          }

          int bx = u == 0 ? 4 * cx + 2 : 4 * cx + 2 * ((u - 1) % 2) + 1;
          int by = u == 0 ? 4 * cy + 2 : 4 * cy + 2 * ((u - 1) / 2) + 1;
          int temporal_ok = 0;
          int temporal[2] = {0, 0};
          if (c->temporal && bx < bcols && by < brows) {
            uint32_t a = c->fin_base + (uint32_t)by * c->fin_stride + 16u * (uint32_t)bx;
            temporal_ok = (tb_mem_read8(a + 8) >> l) & 1;
            for (int k = 0; k < 2 && temporal_ok; k++) {
              int v = (int16_t)(tb_mem_read8(a + 4u * (uint32_t)l + 2u * (uint32_t)k) |
                                (tb_mem_read8(a + 4u * (uint32_t)l + 2u * (uint32_t)k + 1u) << 8));
              double scaled = ((double)v * c->tscale[l] + 128.0) / 256.0;
              int w = (int)scaled;
              if ((double)w > scaled) w--;
              temporal[k] = w < -2048 ? -2048 : (w > 2047 ? 2047 : w);
            }
          }

          for (int k = 0; k < 2; k++) {
            s.mvp[u][k] = left_ok ? left[k] : above_ok ? above[k] : temporal_ok ? temporal[k] : 0;
            s.spatial[u][k] = left_ok ? left[k] : above_ok ? above[k] : 0;
            s.temporal[u][k] = temporal_ok ? temporal[k] : 0;
            mvps[l][u][k] = s.mvp[u][k];
          }
          if (!marked) {
            CHECK(sext(rec_bits(r, 1 + l, 24 * u, 12), 12) == s.mvp[u][0] &&
                      sext(rec_bits(r, 1 + l, 24 * u + 12, 12), 12) == s.mvp[u][1],
                  "CTU %d lane %d unit %d MVP (%d,%d), want (%d,%d)", r, l, u,
                  sext(rec_bits(r, 1 + l, 24 * u, 12), 12),
                  sext(rec_bits(r, 1 + l, 24 * u + 12, 12), 12), s.mvp[u][0], s.mvp[u][1]);
          }
        }

        int stop;
        int t = bf_search(&s, &stop);
        CHECK(tme_model_search_cycles(r, l) == t, "CTU %d lane %d cycles %d, want %d", r, l,
              tme_model_search_cycles(r, l), t);
        CHECK(tme_model_budget_stop(r, l) == stop, "CTU %d lane %d stop", r, l);
        if (!marked) {
          CHECK(rec_bits(r, 0, 72 + 20 * l, 20) == (uint64_t)t, "CTU %d lane %d header cycles", r, l);
          CHECK(rec_bits(r, 0, 64 + l, 1) == (uint64_t)stop, "CTU %d lane %d header stop", r, l);
        }

        /* Integer results, the left predictor of the next CTU */
        for (int p = 0; p < b.pus_lane; p++) {
          int unit = p < b.pus_d ? 0 : 1 + (p - b.pus_d) / b.pus_q;
          int pos = p < b.pus_d ? p : (p - b.pus_d) % b.pus_q;
          const bf_best_t *best = &s.best[unit][pos];
          want[l][p].mv_x = 4 * best->mv_x;
          want[l][p].mv_y = 4 * best->mv_y;
          want[l][p].sad = best->sad;
          want[l][p].satd = 0;
          want[l][p].cost = best->cost;
          want[l][p].refined = 0;
          has_result[l][p] = 1;
        }
        for (int k = 0; k < 2; k++) {
          left_mv[l][0][k] = k ? want[l][0].mv_y : want[l][0].mv_x;
          left_mv[l][1][k] = k ? want[l][bf_lane_index(&b, 2, 0)].mv_y : want[l][bf_lane_index(&b, 2, 0)].mv_x;
          left_mv[l][2][k] = k ? want[l][bf_lane_index(&b, 4, 0)].mv_y : want[l][bf_lane_index(&b, 4, 0)].mv_x;
        }

        /* Refinement of every 2Nx2N PU and the cheapest split of CUs from 16 up */
        if (refine_on && c->refine) {
          int chosen[337];
          memset(chosen, 0, sizeof(chosen));
          for (int p = 0; p < b.pus_lane; p++) {
            int unit, pos, rect[4], cu[4];
            bf_pu_rect(&b, cx, cy, p, &unit, &pos, rect, cu);
            if (cu[3] != 0) continue;
            chosen[p] = 1;
            if (cu[2] < 16) continue;
            int pairs = c->amp ? 6 : 2;
            int pick = 0;
            for (int k = 1; k < pairs; k++)
              if (want[l][p + 1 + 2 * k].cost + want[l][p + 2 + 2 * k].cost <
                  want[l][p + 1 + 2 * pick].cost + want[l][p + 2 + 2 * pick].cost)
                pick = k;
            chosen[p + 1 + 2 * pick] = 1;
            chosen[p + 2 + 2 * pick] = 1;
          }
          for (int p = 0; p < b.pus_lane; p++) {
            if (!chosen[p]) continue;
            int unit, pos, rect[4], cu[4];
            bf_pu_rect(&b, cx, cy, p, &unit, &pos, rect, cu);
            bf_refine(&pics, pics.ref_full[l], c, s.lambda, rect, s.mvp[unit], &want[l][p]);
          }
        }
      }
      left_valid = !marked;

      /* Lane entries */
      for (int l = 0; l < b.lanes; l++) {
        if (l >= c->refs && !marked)
          CHECK(rec_bits(r, 0, 64 + l, 1) == 0 && rec_bits(r, 0, 72 + 20 * l, 20) == 0 &&
                    rec_bits(r, 2, 0, 64) == 0 && rec_bits(r, 2, 64, 64) == 0,
                "CTU %d lane %d disabled header", r, l);
        for (int p = 0; p < b.pus_lane; p++) {
          int unit, pos, rect[4], cu[4];
          bf_pu_rect(&b, cx, cy, p, &unit, &pos, rect, cu);
          int inside = cu[0] + cu[2] <= c->width && cu[1] + cu[2] <= c->height;
          int result = has_result[l][p] && !marked && (cu[3] < 5 || c->amp);

          rec_entry_t e = rec_entry(r, lane_beat(large, l, p));
          CHECK(e.index == p && e.inside == inside && e.zero_top, "CTU %d lane %d PU %d index/inside", r, l, p);
          if (!result) {
            CHECK(!e.valid && e.mv_x == 0 && e.mv_y == 0 && e.sad == 0 && e.satd == 0 &&
                      e.cost == 0 && !e.refined && !e.satd_valid,
                  "CTU %d lane %d PU %d carries no result", r, l, p);
            continue;
          }
          const bf_result_t *w = &want[l][p];
          CHECK(e.valid && e.refined == w->refined && e.satd_valid == w->refined, "CTU %d lane %d PU %d flags", r, l, p);
          CHECK(e.mv_x == w->mv_x && e.mv_y == w->mv_y && e.sad == w->sad && e.satd == w->satd && e.cost == w->cost,
                "CTU %d lane %d PU %d got (%d,%d) sad %u satd %u cost %u, want (%d,%d) sad %u satd %u cost %u",
                r, l, p, e.mv_x, e.mv_y, e.sad, e.satd, e.cost, w->mv_x, w->mv_y, w->sad, w->satd, w->cost);
        }
      }

      /* Bi-prediction entries */
      if (large)
        for (int k = 0; k < 85; k++) {
          int mv1_x;
          int mv1_y;
          rec_entry_t e = rec_bi_entry(r, k, &mv1_x, &mv1_y);
          int q = (k - 1) / 21;
          int w = (k - 1) % 21;
          int p = k == 0 ? 0 : bf_lane_index(&b, 1 + q, w == 0 ? 0 : (w <= 4 ? 13 * w : 65 + w - 5));
          int unit, pos, rect[4], cu[4];
          bf_pu_rect(&b, cx, cy, p, &unit, &pos, rect, cu);
          int inside = cu[0] + cu[2] <= c->width && cu[1] + cu[2] <= c->height;
          CHECK(e.index == p && e.inside == inside, "CTU %d bi entry %d index", r, k);
          if (bi_on && c->bi && !marked) {
            bf_result_t bi;
            bf_bi(&pics, c, test_lambda[qp], rect, &want[0][p], &want[1][p], mvps[0][unit], mvps[1][unit], &bi);
            CHECK(e.valid && e.satd_valid && e.refined == (refine_on && c->refine) &&
                      e.mv_x == want[0][p].mv_x && e.mv_y == want[0][p].mv_y &&
                      mv1_x == want[1][p].mv_x && mv1_y == want[1][p].mv_y,
                  "CTU %d bi entry %d flags and MVs", r, k);
            CHECK(e.sad == bi.sad && e.satd == bi.satd && e.cost == bi.cost,
                  "CTU %d bi entry %d got sad %u satd %u cost %u, want %u %u %u", r, k, e.sad, e.satd,
                  e.cost, bi.sad, bi.satd, bi.cost);
          } else {
            CHECK(!e.valid && !e.satd_valid && !e.refined && e.mv_x == 0 && e.mv_y == 0 && mv1_x == 0 &&
                      mv1_y == 0 && e.sad == 0 && e.satd == 0 && e.cost == 0,
                  "CTU %d bi entry %d carries no result", r, k);
          }
        }

      /* Motion field */
      for (int by = 4 * cy; by < 4 * cy + 4 && by < brows; by++)
        for (int bx = 4 * cx; bx < 4 * cx + 4 && bx < bcols; bx++) {
          uint8_t expect[16];
          memset(expect, 0, sizeof(expect));
          for (int l = 0; l < c->refs && !marked; l++) {
            const bf_result_t *w = &want[l][bf_block_index(&b, bx % 4, by % 4)];
            expect[4 * l] = (uint8_t)w->mv_x;
            expect[4 * l + 1] = (uint8_t)(w->mv_x >> 8);
            expect[4 * l + 2] = (uint8_t)w->mv_y;
            expect[4 * l + 3] = (uint8_t)(w->mv_y >> 8);
            expect[8] |= (uint8_t)(1 << l);
          }
          uint32_t a = c->fout_base + (uint32_t)by * c->fout_stride + 16u * (uint32_t)bx;
          for (int k = 0; k < 16; k++)
            CHECK(tme_model_field_byte(a + (uint32_t)k) == expect[k], "field byte %d of block (%d,%d)", k, bx, by);
        }
    }

  /* Records with a budget stop in either lane, as BUDGET_INFO counts them */
  int stopped = 0;
  for (int r = 0; r < records; r++) stopped += rec_bits(r, 0, 64, 2) != 0;
  CHECK(tme_model_budget_count() == stopped, "budget count %d, the records give %d", tme_model_budget_count(),
        stopped);

  /* Blocks of other tiles and the bytes around the field are not written */
  for (int by = 0; by < brows; by++)
    for (int bx = 0; bx < bcols; bx++)
      if (bx < 4 * first || bx >= 4 * tend)
        for (uint32_t k = 0; k < 16u; k += 5)
          CHECK(tme_model_field_byte(c->fout_base + (uint32_t)by * c->fout_stride + 16u * (uint32_t)bx + k) ==
                    -1,
                "byte %u of block (%d,%d) outside the tile", k, bx, by);
  CHECK(tme_model_field_byte(c->fout_base - 1) == -1, "byte before the field");
  for (int by = 0; by < brows; by++)
    for (uint32_t k = 16u * (uint32_t)bcols; k < c->fout_stride; k += 7)
      CHECK(tme_model_field_byte(c->fout_base + (uint32_t)by * c->fout_stride + k) == -1,
            "gap byte %u of block row %d", k, by);
  CHECK(tme_model_field_byte(c->fout_base + (uint32_t)brows * c->fout_stride) == -1, "byte after the field");

  if (failures != errors_before)
    printf("  in job %dx%d tile %d+%d %s bit10 %d refs %d program %d budget %d\n", c->width,
           c->height, first, tcols, large ? "large" : "small", c->bit10, c->refs, c->program,
           c->budget);
  free(pics.src);
  free(pics.src_full);
  for (int l = 0; l < 2; l++) {
    free(pics.ref[l]);
    free(pics.ref_full[l]);
  }
}

static void bf_check_job(int large, const job_cfg_t *c, int records) {
  bf_check_job_as(large, c, records, 0, 0);
}

/* Picture content */
static uint32_t hash2(int x, int y) {
  uint32_t h = (uint32_t)x * 0x9E3779B1u ^ (uint32_t)y * 0x85EBCA77u;
  h ^= h >> 15;
  h *= 0x2C1B3C6Du;
  h ^= h >> 12;
  h *= 0x297A2D39u;
  h ^= h >> 15;
  return h;
}

static void fill_shifted(const job_cfg_t *c, int lane, int shift_x, int shift_y, uint32_t seed) {
  int mask = c->bit10 ? 0x3FF : 0xFF;
  for (int y = 0; y < c->height; y++)
    for (int x = 0; x < c->width; x++) {
      int g = (int)(hash2(x + (int)seed, y) & (uint32_t)mask);
      int r = (int)(hash2(x - shift_x + (int)seed, y - shift_y) & (uint32_t)mask);
      if (lane == 0) put_sample(c->src_base, c->src_stride, c->bit10, x, y, g);
      put_sample(c->ref_base[lane], c->ref_stride[lane], c->bit10, x, y, r);
    }
}

static void fill_flat(const job_cfg_t *c, int value) {
  for (int y = 0; y < c->height; y++)
    for (int x = 0; x < c->width; x++) {
      put_sample(c->src_base, c->src_stride, c->bit10, x, y, value);
      for (int l = 0; l < c->refs; l++) put_sample(c->ref_base[l], c->ref_stride[l], c->bit10, x, y, value);
    }
}

static void clear_field_in(const job_cfg_t *c) {
  int brows = (c->height + 15) / 16;
  for (uint32_t a = 0; a < (uint32_t)brows * c->fin_stride; a++) tb_mem_write8(c->fin_base + a, 0);
}

/* A reference displaced by a known integer MV */
static void test_known_best(void) {
  for (int variant = 0; variant < 3; variant++) {
    int large = variant > 0;
    int bit10 = variant == 2;
    tb_mem_init(MEM_BYTES);
    tme_model_init(large);
    job_cfg_t c = default_job(192, 192, bit10);
    c.amp = large;
    write_step(0, 0, TME_SRC_ZERO, 1, 1, 1, 1, 8, 8, 0);
    write_lambdas(0);
    fill_qp(&c, 20);
    fill_shifted(&c, 0, 5, -3, 7);

    for (int pass = 0; pass < 2; pass++) {
      push_job(&c);
      int records = tme_model_run();
      CHECK(records == 9, "known best records %d", records);
      bf_check_job(large, &c, records);

      int r = 4;
      int pus = large ? 337 : 169;
      for (int p = 0; p < pus; p++) {
        rec_entry_t e = rec_entry(r, 3 + p);
        int unit = p < (large ? 13 : 5) ? 0 : 1 + (p - (large ? 13 : 5)) / (large ? 81 : 41);
        int mvp_x = sext(rec_bits(r, 1, 24 * unit, 12), 12);
        int mvp_y = sext(rec_bits(r, 1, 24 * unit + 12, 12), 12);
        uint32_t want_cost = tme_lambda_term(test_lambda[20], bf_bits(20 - mvp_x) + bf_bits(-12 - mvp_y));
        CHECK(e.valid && e.mv_x == 20 && e.mv_y == -12 && e.sad == 0 && e.cost == want_cost,
              "variant %d pass %d PU %d got (%d,%d) sad %u cost %u", variant, pass, p, e.mv_x,
              e.mv_y, e.sad, e.cost);
      }
      write_lambdas(64);
    }
  }
}

/* Flat content: every SAD ties and the tie order decides */
static void test_flat(void) {
  for (int large = 0; large < 2; large++) {
    tb_mem_init(MEM_BYTES);
    tme_model_init(large);
    job_cfg_t c = default_job(128, 64, 0);
    c.amp = large;
    write_step(0, 0, TME_SRC_ZERO, 1, 2, 1, 1, 2, 2, 0);
    write_lambdas(16);
    fill_qp(&c, 0);
    fill_flat(&c, 100);
    push_job(&c);
    int records = tme_model_run();
    bf_check_job(large, &c, records);

    int pus = large ? 337 : 169;
    for (int r = 0; r < 2; r++)
      for (int p = 0; p < pus; p++) {
        rec_entry_t e = rec_entry(r, 3 + p);
        uint32_t want_cost = r == 0 ? 14u : 2u;
        CHECK(e.valid && e.mv_x == -4 && e.mv_y == -4 && e.sad == 0 && e.cost == want_cost,
              "flat CTU %d PU %d got (%d,%d) cost %u", r, p, e.mv_x, e.mv_y, e.cost);
      }
    CHECK(sext(rec_bits(1, 1, 0, 12), 12) == -4 && sext(rec_bits(1, 1, 24 * 4 + 12, 12), 12) == -4,
          "left MVP of the second CTU");

    /* Temporal predictor with scaling and clamp */
    c.temporal = 1;
    c.tscale[0] = 128;
    clear_field_in(&c);
    uint32_t d = c.fin_base + 2u * c.fin_stride + 16u * 2u;
    tb_mem_write64(d, (uint64_t)(uint16_t)-13 | ((uint64_t)22 << 16));
    tb_mem_write8(d + 8, 1);
    uint32_t q0 = c.fin_base + 1u * c.fin_stride + 16u * 1u;
    tb_mem_write64(q0, (uint64_t)(uint16_t)-7 | ((uint64_t)(uint16_t)-9 << 16));
    tb_mem_write8(q0 + 8, 2);
    uint32_t q3 = c.fin_base + 3u * c.fin_stride + 16u * 3u;
    tb_mem_write64(q3, (uint64_t)(uint16_t)-7 | ((uint64_t)(uint16_t)-9 << 16));
    tb_mem_write8(q3 + 8, 1);
    push_job(&c);
    records = tme_model_run();
    bf_check_job(large, &c, records);
    CHECK(sext(rec_bits(0, 1, 0, 12), 12) == -6 && sext(rec_bits(0, 1, 12, 12), 12) == 11,
          "scaled temporal MVP of D");
    CHECK(rec_bits(0, 1, 24, 24) == 0, "Q0 temporal entry of lane 1 only is unavailable");
    CHECK(sext(rec_bits(0, 1, 96, 12), 12) == -3 && sext(rec_bits(0, 1, 108, 12), 12) == -4,
          "scaled temporal MVP of Q3");

    c.tscale[0] = 32767;
    tb_mem_write64(d, (uint64_t)1000 | ((uint64_t)(uint16_t)-1000 << 16));
    push_job(&c);
    records = tme_model_run();
    bf_check_job(large, &c, records);
    CHECK(sext(rec_bits(0, 1, 0, 12), 12) == 2047 && sext(rec_bits(0, 1, 12, 12), 12) == -2048,
          "temporal clamp");
  }
}

/* Cycle accounting of the two-step program, budget stop and drain */
static void test_cycles(void) {
  for (int large = 0; large < 2; large++) {
    tb_mem_init(MEM_BYTES);
    tme_model_init(large);
    job_cfg_t c = default_job(64, 64, 0);
    c.range_x = large ? 128 : 64;
    c.amp = large;
    write_step(0, 0, TME_SRC_MVP, 0, 2, 0, 0, 16, 8, 8);
    write_step(0, 1, TME_SRC_PRIOR, 1, 1, 0, 0, 4, 4, 0);
    write_lambdas(40);
    fill_qp(&c, 30);
    fill_shifted(&c, 0, 3, 2, 11);

    push_job(&c);
    int records = tme_model_run();
    bf_check_job(large, &c, records);
    int want = large ? 1282 : 4024;
    CHECK(rec_bits(0, 0, 72, 20) == (uint64_t)want && !rec_bits(0, 0, 64, 1),
          "two-step program cycles %d, want %d", (int)rec_bits(0, 0, 72, 20), want);

    /* Stop inside Q2 of step 1, Q3 drained at its start point */
    c.budget = large ? 500 : 1500;
    push_job(&c);
    records = tme_model_run();
    bf_check_job(large, &c, records);
    int pus_d = large ? 13 : 5;
    int pus_q = large ? 81 : 41;
    if (large) {
      CHECK(rec_bits(0, 0, 72, 20) == 500 && rec_bits(0, 0, 64, 1) == 1, "stop at 500");
      rec_entry_t q2 = rec_entry(0, 3 + pus_d + 2 * pus_q);
      CHECK(q2.mv_y == -32 && q2.mv_x <= 0 && q2.mv_x >= -32, "Q2 saw five candidates of row 0");
    }
    for (int p = 0; p < pus_q; p++) {
      rec_entry_t q3 = rec_entry(0, 3 + pus_d + 3 * pus_q + p);
      CHECK(q3.valid && q3.mv_x == 0 && q3.mv_y == 0, "Q3 PU %d drained at zero", p);
    }

    /* The first candidate alone fits */
    c.budget = large ? 37 : 40;
    push_job(&c);
    records = tme_model_run();
    bf_check_job(large, &c, records);
    CHECK(rec_bits(0, 0, 72, 20) == (uint64_t)c.budget && rec_bits(0, 0, 64, 1) == 1, "one candidate");
    CHECK(rec_entry(0, 3).mv_x == -32 && rec_entry(0, 3).mv_y == -32, "D kept its first candidate");

    /* Nothing fits: every unit drains */
    c.budget = 20;
    push_job(&c);
    records = tme_model_run();
    bf_check_job(large, &c, records);
    CHECK(rec_bits(0, 0, 72, 20) == 0 && rec_bits(0, 0, 64, 1) == 1, "no candidate fits");
  }
}

/* Read errors mark the CTUs that use the data */
static void test_marks(void) {
  tb_mem_init(MEM_BYTES);
  tme_model_init(1);
  job_cfg_t c = default_job(512, 320, 0);
  c.refs = 2;
  c.temporal = 1;
  write_step(0, 0, TME_SRC_MVP, 0, 2, 0, 0, 6, 4, 2);
  write_step(0, 1, TME_SRC_PRIOR, 1, 1, 0, 0, 2, 2, 0);
  write_lambdas(30);
  fill_qp(&c, 25);
  fill_shifted(&c, 0, 2, 1, 3);
  fill_shifted(&c, 1, -3, 2, 3);
  clear_field_in(&c);
  for (int by = 0; by < 20; by++)
    for (int bx = 0; bx < 32; bx++) {
      uint32_t a = c.fin_base + (uint32_t)by * c.fin_stride + 16u * (uint32_t)bx;
      tb_mem_write64(a, hash2(bx, by) & 0x003F003Fu);
      tb_mem_write8(a + 8, 3);
    }

  /* Strip 6 of L0 at picture row 140: fetched for CTU rows 1 to 3 */
  uint32_t strip = c.ref_base[0] + 140u * c.ref_stride[0] + 64u * 6u + 10u;
  tme_model_error_range(strip, strip + 1);
  /* Source row of CTU (1, 4) */
  uint32_t source = c.src_base + 300u * c.src_stride + 64u + 63u;
  tme_model_error_range(source, source + 1);
  /* QP beat of row 2 holds every CTU of the row */
  tme_model_error_range(c.qp_base + 2u * c.qp_stride + 20u, c.qp_base + 2u * c.qp_stride + 21u);
  /* Field rows: 4cy + 1 of CTU (2, 0) is read, block row 12 is never read */
  uint32_t fin_read = c.fin_base + 1u * c.fin_stride + 64u * 2u + 40u;
  tme_model_error_range(fin_read, fin_read + 1);
  uint32_t fin_unread = c.fin_base + 12u * c.fin_stride + 64u * 5u;
  tme_model_error_range(fin_unread, fin_unread + 16);
  /* Strip 0 of L1 at row 0: fetched for CTU rows 0 and 1 */
  tme_model_error_range(c.ref_base[1], c.ref_base[1] + 1);

  push_job(&c);
  int records = tme_model_run();
  CHECK(records == 40, "marks records");
  int count = 0;
  for (int cy = 0; cy < 5; cy++)
    for (int cx = 0; cx < 8; cx++) {
      int r = cy * 8 + cx;
      int strip_err = (cy >= 1 && cy <= 3 && cx >= 3) || (cy <= 1 && cx <= 3);
      int src_err = (cy == 4 && cx == 1) || cy == 2;
      int fld_err = cy == 0 && cx == 2;
      int marked = strip_err || src_err || fld_err;
      count += marked;
      CHECK(rec_bits(r, 0, 59, 1) == (uint64_t)src_err && rec_bits(r, 0, 60, 1) == (uint64_t)strip_err &&
                rec_bits(r, 0, 61, 1) == (uint64_t)fld_err && rec_bits(r, 0, 56, 1) == (uint64_t)marked,
            "CTU (%d,%d) flags %d%d%d", cx, cy, (int)rec_bits(r, 0, 59, 1), (int)rec_bits(r, 0, 60, 1),
            (int)rec_bits(r, 0, 61, 1));
      CHECK(tme_model_marked(r) == marked, "CTU %d marked query", r);
    }
  CHECK(tme_model_marked_count() == count, "marked count %d, want %d", tme_model_marked_count(), count);
  bf_check_job(1, &c, records);

  /* The rounded-up tail of a short row belongs to its burst */
  tme_model_init(1);
  write_step(0, 0, TME_SRC_ZERO, 1, 1, 0, 0, 1, 1, 0);
  c = default_job(136, 64, 0);
  uint32_t tail = c.src_base + 5u * c.src_stride + 128u + 8u + 20u;
  tme_model_error_range(tail, tail + 1);
  push_job(&c);
  records = tme_model_run();
  CHECK(records == 3 && !tme_model_marked(0) && !tme_model_marked(1) && tme_model_marked(2),
        "error in the padding of the last source beat");
  CHECK(tme_model_read_error(tail - 4, 8) && !tme_model_read_error(tail + 1, 8), "read error query");

  /* Small build: a strip marks CTUs within two strips */
  tme_model_init(0);
  write_step(0, 0, TME_SRC_ZERO, 1, 1, 0, 0, 1, 1, 0);
  c = default_job(512, 64, 0);
  uint32_t small_strip = c.ref_base[0] + 10u * c.ref_stride[0] + 64u * 4u;
  tme_model_error_range(small_strip, small_strip + 1);
  push_job(&c);
  records = tme_model_run();
  for (int cx = 0; cx < 8; cx++)
    CHECK(tme_model_marked(cx) == (cx >= 2 && cx <= 6), "small build strip mark of CTU %d", cx);

  /* First and last strip rows of a CTU row's fetch: 64cy - 67 and 64cy + 131 */
  tme_model_init(0);
  write_step(0, 0, TME_SRC_ZERO, 1, 1, 0, 0, 1, 1, 0);
  c = default_job(512, 320, 0);
  uint32_t top_row = c.ref_base[0] + 61u * c.ref_stride[0] + 64u * 4u;
  uint32_t bottom_row = c.ref_base[0] + 259u * c.ref_stride[0] + 64u * 0u + 63u;
  tme_model_error_range(top_row, top_row + 1);
  tme_model_error_range(bottom_row, bottom_row + 1);
  push_job(&c);
  records = tme_model_run();
  for (int cy = 0; cy < 5; cy++)
    for (int cx = 0; cx < 8; cx++) {
      int want = (cy <= 2 && cx >= 2 && cx <= 6) || (cy >= 2 && cx <= 2);
      CHECK(tme_model_marked(8 * cy + cx) == want, "strip row range mark of CTU (%d,%d)", cx, cy);
    }
}

/* Random jobs against the independent checker */
static void test_random(int jobs, int features, int tiles) {
  for (int k = 0; k < jobs; k++) {
    int large = (int)(rng() & 1);
    tb_mem_init(MEM_BYTES);
    tme_model_init(large);
    tme_model_build_refinement(features);
    tme_model_build_bi(features);

    int bit10 = large && (rng() & 1);
    job_cfg_t c = features ? default_job(8 * rng_range(1, 16), 8 * rng_range(1, 16), bit10)
                           : default_job(8 * rng_range(1, 32), 8 * rng_range(1, 24), bit10);
    c.refs = large ? rng_range(1, 2) : 1;
    c.amp = large && (rng() & 1);
    c.refine = (int)(rng() & 1);
    c.bi = c.refs == 2 && (rng() & 1);
    c.metric = features ? (int)(rng() & 1) : 0;
    c.clip = features && (rng() & 1) ? rng_range(1, 255) : 0;
    c.temporal = (int)(rng() & 1);
    c.tscale[0] = rng_range(-600, 600);
    c.tscale[1] = rng_range(-600, 600);
    c.range_x = rng() & 3 ? rng_range(1, large ? 128 : 64) : rng_range(1, 4);
    c.range_y = rng() & 3 ? rng_range(1, 64) : rng_range(1, 4);
    c.program = rng_range(0, 15);
    c.tag = (int)(rng() & 0xFFFF);
    c.budget = rng() & 1 ? 0xFFFFF : rng_range(1, large ? 3000 : 9000);
    c.qp_stride = 64u * (uint32_t)rng_range(1, 2);
    c.fout_stride += 64u * (uint32_t)rng_range(0, 1);

    int steps = rng_range(1, 3);
    for (int s = 0; s < steps; s++) {
      int hw = rng_range(0, 10);
      int hh = rng_range(0, 7);
      int lo = hw < hh ? hw : hh;
      int wide = (rng() & 3) == 0;
      write_step(c.program, s, s == 0 ? rng_range(0, 3) : rng_range(0, 4), s == steps - 1,
                 rng_range(1, 2), wide ? rng_range(-128, 127) : rng_range(-12, 12),
                 wide ? rng_range(-128, 127) : rng_range(-12, 12), hw, hh, rng_range(0, lo));
    }
    for (int q = 0; q < 52; q++) write_lambda(q, rng() & 1 ? rng_range(0, 600) : rng_range(0, 0xFFFF));
    int cols = (c.width + 63) / 64;
    int rows = (c.height + 63) / 64;
    for (int cy = 0; cy < rows; cy++)
      for (int cx = 0; cx < cols; cx++)
        tb_mem_write8(c.qp_base + (uint32_t)cy * c.qp_stride + (uint32_t)cx, (uint32_t)rng_range(0, 70));

    /* Content: texture, flat or two-level noise, displaced per lane */
    int kind = rng_range(0, 2);
    int mask = bit10 ? 0x3FF : 0xFF;
    int shift[2][2] = {{rng_range(-20, 20), rng_range(-12, 12)}, {rng_range(-20, 20), rng_range(-12, 12)}};
    for (int y = 0; y < c.height; y++)
      for (int x = 0; x < c.width; x++) {
        int value[3];
        for (int l = 0; l < 3; l++) {
          int sx = l ? x - shift[l - 1][0] : x;
          int sy = l ? y - shift[l - 1][1] : y;
          uint32_t h = hash2(sx + 1000 * k, sy);
          value[l] = kind == 0 ? (int)(h & (uint32_t)mask) : kind == 1 ? 77 : (int)((h & 1u) * (bit10 ? 64 : 8));
          if (l && (hash2(x, y + 5000 * l) & 15u) == 0) value[l] = (int)(hash2(x, y) & (uint32_t)mask);
        }
        put_sample(c.src_base, c.src_stride, bit10, x, y, value[0]);
        for (int l = 0; l < c.refs; l++) put_sample(c.ref_base[l], c.ref_stride[l], bit10, x, y, value[1 + l]);
      }
    if (c.temporal) {
      int bcols = (c.width + 15) / 16;
      int brows = (c.height + 15) / 16;
      for (int by = 0; by < brows; by++)
        for (int bx = 0; bx < bcols; bx++) {
          uint32_t a = c.fin_base + (uint32_t)by * c.fin_stride + 16u * (uint32_t)bx;
          for (int b = 0; b < 8; b++) tb_mem_write8(a + (uint32_t)b, rng() & 0xFFu);
          tb_mem_write8(a + 8, rng() & 3u);
        }
    }

    /* Occasional read errors */
    if ((rng() & 3) == 0) {
      uint32_t where = rng() % 4;
      uint32_t base = where == 0 ? c.src_base : where == 1 ? c.ref_base[0] : where == 2 ? c.qp_base : c.fin_base;
      uint32_t at = base + rng() % (uint32_t)(c.src_stride * (uint32_t)c.height);
      tme_model_error_range(at, at + 1);
    }

    /* Any tile of the picture, a count of 0 reaching its last column */
    if (tiles) {
      c.tile_first = rng_range(0, cols - 1);
      c.tile_count = rng() & 1 ? 0 : rng_range(1, cols - c.tile_first);
    }

    push_job(&c);
    int records = tme_model_run();
    bf_check_job_as(large, &c, records, features, features);
  }
}

/* Refinement and bi-prediction */
static void test_refine_arithmetic(void) {
  int block[64];
  for (int k = 0; k < 64; k++) block[k] = 1;
  CHECK(tme_satd_block(block, 8, 8) == 16, "8x8 of ones");
  CHECK(tme_satd_block(block, 4, 4) == 8, "4x4 of ones");
  memset(block, 0, sizeof(block));
  block[0] = 1;
  CHECK(tme_satd_block(block, 8, 8) == 16, "8x8 impulse");
  CHECK(tme_satd_block(block, 4, 4) == 8, "4x4 impulse");
  for (int k = 0; k < 4; k++) block[k] = k + 1;
  CHECK(tme_satd_block(block, 4, 4) == 32, "4x4 single row 1 2 3 4");
  for (int j = 0; j < 8; j++)
    for (int i = 0; i < 8; i++) block[8 * j + i] = ((i + j) & 1) ? -3 : 3;
  CHECK(tme_satd_block(block, 8, 8) == 48, "8x8 checkerboard");

  /* Constant and ramp planes */
  tb_mem_init(1u << 20);
  for (int y = 0; y < 32; y++)
    for (int x = 0; x < 128; x++) {
      tb_mem_write8(0x1000u + (uint32_t)(y * 128 + x), 100);
      tb_mem_write8(0x9000u + (uint32_t)(y * 128 + x), (uint32_t)(x + 50));
      tb_mem_write8(0x20000u + (uint32_t)(y * 256 + 2 * x), 500 & 0xFF);
      tb_mem_write8(0x20000u + (uint32_t)(y * 256 + 2 * x + 1), 500 >> 8);
    }
  tme_plane_t flat = {0};
  tme_plane_t ramp = {0};
  tme_plane_t flat10 = {0};
  tme_plane_load(&flat, 0x1000, 128, 128, 32, 0, 1);
  tme_plane_load(&ramp, 0x9000, 128, 128, 32, 0, 1);
  tme_plane_load(&flat10, 0x20000, 256, 128, 32, 1, 1);
  int pred[64];
  uint32_t sad;
  uint32_t satd;
  for (int q = 0; q < 16; q++) {
    tme_interpolate(&flat, 8, 20, 10, 8, 8, q % 4 + 4, q / 4 - 8, pred);
    CHECK(pred[0] == 6400 && pred[63] == 6400, "flat prediction phase %d", q);
    tme_interpolate(&flat10, 10, 20, 10, 8, 8, q % 4 - 4, q / 4 + 1, pred);
    CHECK(pred[0] == 8000 && pred[63] == 8000, "flat 10-bit prediction phase %d", q);
  }
  tme_interpolate(&ramp, 8, 20, 10, 8, 8, 2, 0, pred);
  CHECK(pred[0] == 64 * 70 + 32 && pred[7] == 64 * 77 + 32, "half-sample ramp %d", pred[0]);
  tme_interpolate(&ramp, 8, 20, 10, 8, 8, 1, 0, pred);
  CHECK(pred[0] == 64 * 70 + 15, "quarter-sample ramp %d", pred[0]);
  tme_interpolate(&ramp, 8, 20, 10, 8, 8, 3, 6, pred);
  CHECK(pred[0] == 64 * 70 + 64 - 15, "three-quarter ramp with a vertical phase %d", pred[0]);

  /* An impulse in the residual, without and with the clip, at both depths */
  tme_job_t job;
  memset(&job, 0, sizeof(job));
  for (int k = 0; k < 64; k++) pred[k] = 100;
  pred[27] = 300;
  tme_distortion(&flat, &job, 20, 10, 8, 8, pred, &sad, &satd);
  CHECK(sad == 200 && satd == 3200, "impulse without clip: sad %u satd %u", sad, satd);
  job.clip = 24;
  tme_distortion(&flat, &job, 20, 10, 8, 8, pred, &sad, &satd);
  CHECK(sad == 200 && satd == 384, "impulse clipped to 24: sad %u satd %u", sad, satd);
  job.bit10 = 1;
  for (int k = 0; k < 64; k++) pred[k] = 500;
  pred[27] = 1000;
  tme_distortion(&flat10, &job, 20, 10, 8, 8, pred, &sad, &satd);
  CHECK(sad == 125 && satd == 384, "10-bit impulse clipped to 4 x 24: sad %u satd %u", sad, satd);
  pred[27] = 480;
  tme_distortion(&flat10, &job, 20, 10, 8, 8, pred, &sad, &satd);
  CHECK(sad == 5 && satd == 80, "10-bit impulse inside the clip: sad %u satd %u", sad, satd);
  tme_plane_free(&flat);
  tme_plane_free(&ramp);
  tme_plane_free(&flat10);
}

/* Smooth texture displaced by a quarter-sample MV */
static int smooth(int x, int y, uint32_t seed, int depth) {
  int cx = bf_floor_div(x, 8);
  int cy = bf_floor_div(y, 8);
  int fx = x - 8 * cx;
  int fy = y - 8 * cy;
  int range = (1 << depth) - 32;
  int a = (int)(hash2(cx + (int)seed, cy) % (uint32_t)range);
  int b = (int)(hash2(cx + 1 + (int)seed, cy) % (uint32_t)range);
  int c = (int)(hash2(cx + (int)seed, cy + 1) % (uint32_t)range);
  int d = (int)(hash2(cx + 1 + (int)seed, cy + 1) % (uint32_t)range);
  int top = a * (8 - fx) + b * fx;
  int bottom = c * (8 - fx) + d * fx;
  return 16 + (top * (8 - fy) + bottom * fy) / 64;
}

static void fill_quarter(const job_cfg_t *c, int lane, int qx, int qy, uint32_t seed) {
  int depth = c->bit10 ? 10 : 8;
  bf_pictures_t pics;
  memset(&pics, 0, sizeof(pics));
  pics.width = c->width;
  pics.height = c->height;
  for (int y = 0; y < c->height; y++)
    for (int x = 0; x < c->width; x++)
      put_sample(c->ref_base[lane], c->ref_stride[lane], c->bit10, x, y, smooth(x, y, seed, depth));
  if (lane) return;
  pics.ref_full[0] = bf_load_full(c->ref_base[0], c->ref_stride[0], c->width, c->height, c->bit10);
  for (int y = 0; y < c->height; y++)
    for (int x = 0; x < c->width; x++) {
      int p = bf_pred14(&pics, pics.ref_full[0], depth, x, y, qx, qy);
      put_sample(c->src_base, c->src_stride, c->bit10, x, y,
                 bf_clip(bf_floor_div(p + (1 << (13 - depth)), 1 << (14 - depth)), depth));
    }
  free(pics.ref_full[0]);
}

/* Variants 3 to 5 run bi-prediction: SATD without clip, SAD at 10 bits, SATD with a clip */
/* The refinement trace and cost probe of every refined lane PU agree with the record */
static void check_refine_probe(int large, int records, int refs) {
  int pus_lane = large ? 337 : 169;
  for (int r = 0; r < records; r++)
    for (int l = 0; l < refs; l++)
      for (int p = 0; p < pus_lane; p++) {
        rec_entry_t e = rec_entry(r, lane_beat(large, l, p));
        int int_x;
        int int_y;
        int half_x;
        int half_y;
        unsigned metric;
        unsigned cost;
        int refined = tme_model_refine_trace(r, l, p, &int_x, &int_y, &half_x, &half_y);
        CHECK(refined == e.refined, "record %d lane %d PU %d trace refined %d, record %d", r, l, p,
              refined, e.refined);
        if (!refined) continue;
        CHECK(int_x % 4 == 0 && int_y % 4 == 0 && abs(half_x - int_x) <= 2 &&
                  abs(half_y - int_y) <= 2 && (half_x - int_x) % 2 == 0 &&
                  (half_y - int_y) % 2 == 0 && abs(e.mv_x - half_x) <= 1 &&
                  abs(e.mv_y - half_y) <= 1,
              "record %d lane %d PU %d steps (%d,%d) (%d,%d) (%d,%d)", r, l, p, int_x, int_y,
              half_x, half_y, e.mv_x, e.mv_y);
        CHECK(tme_model_refine_cost(r, l, p, e.mv_x, e.mv_y, &metric, &cost) && cost == e.cost,
              "record %d lane %d PU %d probe cost %u, record %u", r, l, p, cost, e.cost);
        CHECK(tme_model_refine_cost(r, l, p, half_x, half_y, &metric, &cost) && cost >= e.cost,
              "record %d lane %d PU %d half-sample winner costs %u, below the final %u", r, l, p,
              cost, e.cost);
      }
}

static void test_refine(void) {
  for (int variant = 0; variant < 6; variant++) {
    int large = variant > 0;
    int bi = variant >= 3;
    tb_mem_init(MEM_BYTES);
    tme_model_init(large);
    tme_model_build_refinement(1);
    tme_model_build_bi(bi);
    job_cfg_t c = default_job(192, 128, variant == 2 || variant == 4);
    c.refine = 1;
    c.amp = variant >= 2 && variant != 5;
    c.refs = bi ? 2 : 1;
    c.bi = bi;
    c.metric = variant == 4;
    c.clip = variant == 5 ? 24 : (variant == 1 ? 7 : 0);
    c.range_x = 32;
    c.range_y = 24;
    write_step(0, 0, TME_SRC_ZERO, 0, 2, 0, 0, 12, 8, 4);
    write_step(0, 1, TME_SRC_ZERO, 0, 2, 1, 1, 12, 8, 4);
    write_step(0, 2, TME_SRC_PRIOR, 1, 1, 0, 0, 3, 3, 0);
    write_lambdas(variant == 1 ? 0 : 25);
    fill_qp(&c, 33);
    fill_quarter(&c, 0, 13, -6, 21);
    if (c.refs == 2) {
      /* L1 holds the same texture moved the other way */
      for (int y = 0; y < c.height; y++)
        for (int x = 0; x < c.width; x++) {
          int depth = c.bit10 ? 10 : 8;
          put_sample(c.ref_base[1], c.ref_stride[1], c.bit10, x, y, smooth(x + 4, y - 2, 21, depth));
        }
    }

    push_job(&c);
    int records = tme_model_run();
    bf_check_job_as(large, &c, records, 1, bi);
    check_refine_probe(large, records, c.refs);

    /* The interior 32x32 PU of Q3 in CTU 1 finds the construction exactly */
    int pus_d = large ? 13 : 5;
    int pus_q = large ? 81 : 41;
    rec_entry_t e = rec_entry(1, 3 + pus_d + 3 * pus_q);
    CHECK(e.refined && e.mv_x == 13 && e.mv_y == -6 && e.satd == 0 && e.sad == 0,
          "variant %d quarter MV got (%d,%d) satd %u", variant, e.mv_x, e.mv_y, e.satd);

    /* The same job with refinement clear */
    c.refine = 0;
    push_job(&c);
    records = tme_model_run();
    bf_check_job_as(large, &c, records, 1, bi);
  }
}

/* Tiles */
static int same_results(int large, int records_a, const uint32_t *beats_a, const uint8_t *field_a,
                        const job_cfg_t *c) {
  int beats = large ? 762 : 172;
  int brows = (c->height + 15) / 16;
  int same = tme_model_record_beats() == beats;
  for (int r = 0; r < records_a && same; r++)
    for (int b = 0; b < beats && same; b++) {
      svBitVecVal word[4];
      tme_model_beat(r, b, word);
      same = memcmp(word, beats_a + 4 * ((size_t)r * (size_t)beats + (size_t)b), 16) == 0;
    }
  for (uint32_t a = 0; a < (uint32_t)brows * c->fout_stride && same; a++)
    same = tme_model_field_byte(c->fout_base + a) == field_a[a];
  return same;
}

static void keep_results(int large, int records, uint32_t **beats, uint8_t **field, const job_cfg_t *c) {
  int per = large ? 762 : 172;
  int brows = (c->height + 15) / 16;
  *beats = (uint32_t *)malloc(sizeof(uint32_t) * 4u * (size_t)records * (size_t)per);
  *field = (uint8_t *)malloc((size_t)brows * c->fout_stride);
  for (int r = 0; r < records; r++)
    for (int b = 0; b < per; b++) tme_model_beat(r, b, *beats + 4 * ((size_t)r * (size_t)per + (size_t)b));
  for (uint32_t a = 0; a < (uint32_t)brows * c->fout_stride; a++)
    (*field)[a] = (uint8_t)tme_model_field_byte(c->fout_base + a);
}

/* Temporal entries pointing left and right, so that the first CTU of a tile row starts far from
   zero when its left neighbour in the picture is not available */
static void fill_field_in(const job_cfg_t *c, int value_x, int value_y) {
  int bcols = (c->width + 15) / 16;
  int brows = (c->height + 15) / 16;
  for (int by = 0; by < brows; by++)
    for (int bx = 0; bx < bcols; bx++) {
      uint32_t a = c->fin_base + (uint32_t)by * c->fin_stride + 16u * (uint32_t)bx;
      int vx = (bx & 1) ? value_x : -value_x;
      tb_mem_write64(a, (uint64_t)(uint16_t)vx | ((uint64_t)(uint16_t)value_y << 16) |
                            ((uint64_t)(uint16_t)-vx << 32) | ((uint64_t)(uint16_t)value_y << 48));
      tb_mem_write64(a + 8, 3);
    }
}

static void test_tiles(void) {
  for (int variant = 0; variant < 4; variant++) {
    int large = variant & 1;
    int features = variant >= 2;
    tb_mem_init(MEM_BYTES);
    tme_model_init(large);
    tme_model_build_refinement(features);
    tme_model_build_bi(features);
    job_cfg_t c = default_job(576, 128, large && features);
    c.refs = large ? 2 : 1;
    c.bi = large && features;
    c.refine = features;
    c.amp = large;
    c.temporal = 1;
    c.range_x = large ? 128 : 64;
    c.range_y = 40;
    c.tag = 0x0777 + variant;
    write_step(0, 0, TME_SRC_MVP, 0, 2, 0, 0, 6, 4, 2);
    write_step(0, 1, TME_SRC_PRIOR, 1, 1, 0, 0, 2, 2, 0);
    write_lambdas(40);
    fill_qp(&c, 28);
    fill_shifted(&c, 0, 9, -4, 11);
    if (c.refs == 2) fill_shifted(&c, 1, -13, 5, 11);
    fill_field_in(&c, 4 * 37, 8);

    /* The whole-picture tile written out equals the reset value */
    push_job(&c);
    int records = tme_model_run();
    CHECK(records == 18, "whole picture records %d", records);
    bf_check_job_as(large, &c, records, features, features);
    uint32_t *beats;
    uint8_t *field;
    keep_results(large, records, &beats, &field, &c);
    c.tile_count = 9;
    push_job(&c);
    CHECK(tme_model_run() == 18 && same_results(large, 18, beats, field, &c),
          "variant %d: tile 0+9 differs from the whole picture", variant);
    c.tile_count = 0;

    /* Left, middle, right and one-column tiles; one CTU row is enough apart from the line buffer */
    int tile[6][2] = {{0, 3}, {3, 4}, {7, 0}, {4, 1}, {0, 1}, {8, 1}};
    for (int t = 0; t < 6; t++) {
      c.tile_first = tile[t][0];
      c.tile_count = tile[t][1];
      int tcols = c.tile_count ? c.tile_count : 9 - c.tile_first;
      push_job(&c);
      records = tme_model_run();
      CHECK(records == 2 * tcols, "tile %d+%d records %d", c.tile_first, tcols, records);
      bf_check_job_as(large, &c, records, features, features);

      /* The first CTU has no left or above neighbour in the tile, so its D unit takes the
         temporal entry of block (4cx+2, 2), which points left at an even column */
      int r0_mvp_x = sext(rec_bits(0, 1, 0, 12), 12);
      int want_x = -4 * 37;
      CHECK(r0_mvp_x == want_x, "tile %d+%d first CTU's D MVP x %d, want %d", c.tile_first, tcols,
            r0_mvp_x, want_x);
    }
    c.tile_first = 0;
    c.tile_count = 0;
    free(beats);
    free(field);
  }

  /* A strip error beside the tile marks the tile's CTUs whose windows hold the strip */
  for (int large = 0; large < 2; large++) {
    int reach = large ? 3 : 2;
    tb_mem_init(MEM_BYTES);
    tme_model_init(large);
    write_step(0, 0, TME_SRC_ZERO, 1, 1, 0, 0, 1, 1, 0);
    job_cfg_t c = default_job(1024, 64, 0);
    c.tile_first = 6;
    c.tile_count = 4;
    for (int s = 0; s < 16; s++) {
      tme_model_error_clear();
      uint32_t at = c.ref_base[0] + 20u * c.ref_stride[0] + 64u * (uint32_t)s + 5u;
      tme_model_error_range(at, at + 1);
      push_job(&c);
      int records = tme_model_run();
      CHECK(records == 4, "strip error records");
      for (int k = 0; k < 4; k++) {
        int cx = 6 + k;
        int want = s >= cx - reach && s <= cx + reach;
        CHECK(tme_model_marked(k) == want && (int)rec_bits(k, 0, 60, 1) == want,
              "%s strip %d error, CTU %d mark %d", large ? "large" : "small", s, cx,
              tme_model_marked(k));
      }
    }
    tme_model_error_clear();
  }

  /* An 8192-wide picture in two tiles of 64 columns, two CTU rows */
  tb_mem_init(MEM_BYTES);
  tme_model_init(1);
  write_step(0, 0, TME_SRC_MVP, 0, 2, 0, 0, 4, 2, 0);
  write_step(0, 1, TME_SRC_PRIOR, 1, 1, 0, 0, 1, 1, 0);
  write_lambdas(20);
  job_cfg_t c = default_job(8192, 128, 0);
  c.qp_stride = 128;
  c.range_x = 128;
  fill_qp(&c, 30);
  fill_shifted(&c, 0, 3, 2, 5);
  for (int half = 0; half < 2; half++) {
    c.tile_first = 64 * half;
    c.tile_count = half ? 0 : 64;
    push_job(&c);
    int records = tme_model_run();
    CHECK(records == 128, "8192-wide half %d records %d", half, records);
    bf_check_job(1, &c, records);
    CHECK(rec_bits(127, 0, 112, 16) == (uint64_t)(128 + 64 * half + 63) &&
              rec_bits(127, 0, 0, 8) == (uint64_t)(64 * half + 63) && rec_bits(127, 0, 8, 8) == 1,
          "8192-wide half %d last record position", half);
  }

  /* A picture of 68 CTU rows */
  tb_mem_init(MEM_BYTES);
  tme_model_init(0);
  write_step(0, 0, TME_SRC_ZERO, 1, 1, 0, 0, 2, 2, 0);
  write_lambdas(12);
  c = default_job(128, 4352, 0);
  fill_qp(&c, 30);
  fill_shifted(&c, 0, -1, 1, 6);
  push_job(&c);
  int records = tme_model_run();
  CHECK(records == 136, "68 rows records %d", records);
  bf_check_job(0, &c, records);
  CHECK(rec_bits(135, 0, 8, 8) == 67 && rec_bits(135, 0, 58, 1) == 1, "68 rows last record");
}

int main(int argc, char **argv) {
  int jobs = argc > 1 ? atoi(argv[1]) : 60;
  rng_state = argc > 2 ? (uint32_t)strtoul(argv[2], NULL, 0) : 0x1234567u;
  if (!rng_state) rng_state = 1;

  test_eg_bits();
  test_clamp();
  test_lattice();
  test_validation();
  test_registers();
  test_known_best();
  test_flat();
  test_cycles();
  test_marks();
  test_refine_arithmetic();
  test_refine();
  test_random(jobs, 0, 0);
  test_random(jobs / 6, 1, 0);
  test_tiles();
  test_random(jobs / 3, 0, 1);
  test_random(jobs / 6, 1, 1);

  printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
