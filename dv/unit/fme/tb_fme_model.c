/* Expected refinement results for the tme_fme unit testbench, from the reference model */
#include <string.h>

#include "../../model/tme_model_int.h"

#ifdef __cplusplus
extern "C" {
#endif

static tme_build_t build;
static tme_job_t job;
static tme_plane_t src_plane;
static tme_plane_t ref_plane;
static tme_entry_t entry[TME_MAX_PUS_LANE];
static tme_pred_t pred[TME_UNITS];

void tb_fme_setup(int large, int width, int height, int bit10, int range_x, int range_y, int amp,
                  int metric, int clip) {
  memset(&build, 0, sizeof(build));
  build.large = large;
  build.lanes = large ? 2 : 1;
  build.range_x = large ? 128 : 64;
  build.range_y = 64;
  build.amp = large;
  build.shapes = large ? 13 : 5;
  build.pus_d = large ? 13 : 5;
  build.pus_quarter = large ? 81 : 41;
  build.pus_lane = large ? 337 : 169;

  memset(&job, 0, sizeof(job));
  job.width = width;
  job.height = height;
  job.bit10 = bit10;
  job.bps = bit10 ? 2 : 1;
  job.num_refs = 1;
  job.refine = 1;
  job.amp = amp;
  job.metric = metric;
  job.clip = clip;
  job.range_x = range_x;
  job.range_y = range_y;
  job.ctu_cols = (width + 63) / 64;
  job.ctu_rows = (height + 63) / 64;
}

void tb_fme_planes(unsigned int src_base, unsigned int ref_base, unsigned int stride) {
  tme_plane_load(&src_plane, src_base, stride, job.width, job.height, job.bit10, 1);
  tme_plane_load(&ref_plane, ref_base, stride, job.width, job.height, job.bit10, 1);
}

void tb_fme_entry(int p, int mv_x, int mv_y, int sad, int cost) {
  memset(&entry[p], 0, sizeof(entry[p]));
  entry[p].index = p;
  entry[p].valid = 1;
  entry[p].mv_x = mv_x;
  entry[p].mv_y = mv_y;
  entry[p].sad = (uint32_t)sad;
  entry[p].cost = (uint32_t)cost;
}

void tb_fme_mvp(int unit, int x, int y) {
  pred[unit].mvp[0] = x;
  pred[unit].mvp[1] = y;
}

void tb_fme_refine(int cx, int cy, int lambda) {
  tme_refine_lane(&build, &job, &src_plane, &ref_plane, cx, cy, lambda, pred, entry, NULL);
}

/* Final-prediction blocks of a CTU in stream order. Fields of block b: 0 to 63 the 14-bit
   prediction at the PU's final MV, 64 to 127 the source, 128 entry, 129 first, 130 last, 131 and
   132 the final MV, 133 the MVD length against the unit's MVP. */
static int bi_cx;
static int bi_cy;
static int bi_cached = -1;
static int bi_fields[134];

void tb_fme_bi_ctu(int cx, int cy) {
  bi_cx = cx;
  bi_cy = cy;
  bi_cached = -1;
}

static void bi_prepare(int b) {
  int entry_number = 0;
  int blocks = 64;
  int unit = 0;
  int pos = 0;
  int k = b;

  /* Entry 0 is D's 64x64, then per quarter its 32x32, four 16x16 and sixteen 8x8 CUs */
  if (k >= 64) {
    k -= 64;
    int quarter = k / 48;
    int j;
    k %= 48;
    unit = 1 + quarter;
    if (k < 16) {
      j = 0;
      blocks = 16;
      pos = 0;
    } else if (k < 32) {
      j = 1 + (k - 16) / 4;
      k = (k - 16) % 4;
      blocks = 4;
      pos = build.shapes * j;
    } else {
      j = 5 + (k - 32);
      k = 0;
      blocks = 1;
      pos = 5 * build.shapes + (j - 5);
    }
    entry_number = 1 + 21 * quarter + j;
  }

  const tme_pu_t *pu = &tme_pu_lists(build.large, unit == 0)->pu[pos];
  int p = tme_lane_pu_index(&build, unit, pos);
  int x;
  int y;
  int w;
  if (unit == 0) {
    x = 64 * bi_cx + 2 * pu->x;
    y = 64 * bi_cy + 2 * pu->y;
    w = 2 * pu->w;
  } else {
    x = 64 * bi_cx + 32 * ((unit - 1) & 1) + pu->x;
    y = 64 * bi_cy + 32 * ((unit - 1) >> 1) + pu->y;
    w = pu->w;
  }
  x += 8 * (k % (w / 8));
  y += 8 * (k / (w / 8));

  int mv_x = entry[p].mv_x;
  int mv_y = entry[p].mv_y;
  tme_interpolate(&ref_plane, job.bit10 ? 10 : 8, x, y, 8, 8, mv_x, mv_y, bi_fields);
  for (int j = 0; j < 8; j++)
    for (int i = 0; i < 8; i++)
      bi_fields[64 + 8 * j + i] =
          src_plane.full[(size_t)(y + j + TME_PAD) * (size_t)src_plane.pitch + (size_t)(x + i + TME_PAD)];
  bi_fields[128] = entry_number;
  bi_fields[129] = k == 0;
  bi_fields[130] = k == blocks - 1;
  bi_fields[131] = mv_x;
  bi_fields[132] = mv_y;
  bi_fields[133] = tme_eg_bits(mv_x - pred[unit].mvp[0]) + tme_eg_bits(mv_y - pred[unit].mvp[1]);
  bi_cached = b;
}

int tb_fme_bi_block(int b, int field) {
  if (b != bi_cached) bi_prepare(b);
  return bi_fields[field];
}

/* Fields: 0 mv x, 1 mv y, 2 SAD, 3 SATD, 4 cost, 5 refined, 6 SATD valid */
int tb_fme_result(int p, int field) {
  const tme_entry_t *e = &entry[p];
  switch (field) {
    case 0: return e->mv_x;
    case 1: return e->mv_y;
    case 2: return (int)e->sad;
    case 3: return (int)e->satd;
    case 4: return (int)e->cost;
    case 5: return e->refined;
    default: return e->satd_valid;
  }
}

#ifdef __cplusplus
}
#endif
