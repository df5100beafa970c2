/* Quarter-sample refinement and bi-prediction */
#include <stdlib.h>
#include <string.h>

#include "tme_model_int.h"

static const int luma_filter[4][8] = {{0, 0, 0, 64, 0, 0, 0, 0},
                                      {-1, 4, -10, 58, 17, -5, 1, 0},
                                      {-1, 4, -11, 40, 40, -11, 4, -1},
                                      {0, 1, -5, 17, 58, -10, 4, -1}};

static int shift_down(int v, int s) { return v >= 0 ? v >> s : -((-v - 1) >> s) - 1; }

static int full_at(const tme_plane_t *plane, int x, int y) {
  return plane->full[(size_t)(y + TME_PAD) * (size_t)plane->pitch + (size_t)(x + TME_PAD)];
}

/* HEVC luma prediction at 14-bit precision */
void tme_interpolate(const tme_plane_t *ref, int bit_depth, int x0, int y0, int w, int h, int qx,
                     int qy, int *pred14) {
  int ix = shift_down(qx, 2);
  int iy = shift_down(qy, 2);
  int fx = qx & 3;
  int fy = qy & 3;
  int shift1 = bit_depth - 8;
  static int tmp[(64 + 7) * 64];

  if (fx == 0 && fy == 0) {
    for (int j = 0; j < h; j++)
      for (int i = 0; i < w; i++)
        pred14[j * w + i] = full_at(ref, x0 + ix + i, y0 + iy + j) << (14 - bit_depth);
    return;
  }

  if (fy == 0) {
    for (int j = 0; j < h; j++)
      for (int i = 0; i < w; i++) {
        int acc = 0;
        for (int k = 0; k < 8; k++) acc += luma_filter[fx][k] * full_at(ref, x0 + ix + i + k - 3, y0 + iy + j);
        pred14[j * w + i] = shift_down(acc, shift1);
      }
    return;
  }

  if (fx == 0) {
    for (int j = 0; j < h; j++)
      for (int i = 0; i < w; i++) {
        int acc = 0;
        for (int k = 0; k < 8; k++) acc += luma_filter[fy][k] * full_at(ref, x0 + ix + i, y0 + iy + j + k - 3);
        pred14[j * w + i] = shift_down(acc, shift1);
      }
    return;
  }

  /* Horizontal pass over h + 7 rows, then vertical */
  for (int j = 0; j < h + 7; j++)
    for (int i = 0; i < w; i++) {
      int acc = 0;
      for (int k = 0; k < 8; k++) acc += luma_filter[fx][k] * full_at(ref, x0 + ix + i + k - 3, y0 + iy + j - 3);
      tmp[j * w + i] = shift_down(acc, shift1);
    }
  for (int j = 0; j < h; j++)
    for (int i = 0; i < w; i++) {
      int acc = 0;
      for (int k = 0; k < 8; k++) acc += luma_filter[fy][k] * tmp[(j + k) * w + i];
      pred14[j * w + i] = shift_down(acc, 6);
    }
}

static int clip_sample(int v, int bit_depth) {
  int max = (1 << bit_depth) - 1;
  return v < 0 ? 0 : (v > max ? max : v);
}

/* Hadamard SATD of one 8x8 or 4x4 block, normalized as in HM */
uint32_t tme_satd_block(const int *diff, int pitch, int size) {
  int m[64];

  for (int j = 0; j < size; j++)
    for (int i = 0; i < size; i++) m[j * size + i] = diff[j * pitch + i];

  for (int span = 1; span < size; span *= 2)
    for (int j = 0; j < size; j++)
      for (int i = 0; i < size; i++)
        if (!(i & span)) {
          int a = m[j * size + i];
          int b = m[j * size + i + span];
          m[j * size + i] = a + b;
          m[j * size + i + span] = a - b;
        }
  for (int span = 1; span < size; span *= 2)
    for (int j = 0; j < size; j++)
      if (!(j & span))
        for (int i = 0; i < size; i++) {
          int a = m[j * size + i];
          int b = m[(j + span) * size + i];
          m[j * size + i] = a + b;
          m[(j + span) * size + i] = a - b;
        }

  uint32_t sum = 0;
  for (int k = 0; k < size * size; k++) sum += (uint32_t)(m[k] < 0 ? -m[k] : m[k]);
  return size == 8 ? (sum + 2) >> 2 : (sum + 1) >> 1;
}

/* SAD and SATD of a prediction against the source, in 8-bit units. The SATD takes the
   residual clamped to the job's clip level, the SAD the residual as it is. */
void tme_distortion(const tme_plane_t *src, const tme_job_t *job, int x0, int y0, int w, int h,
                    const int *pred, uint32_t *sad, uint32_t *satd) {
  static int diff[64 * 64];
  int bit_depth = job->bit10 ? 10 : 8;
  int limit = job->clip << (bit_depth - 8);
  uint32_t sad_sum = 0;
  uint32_t satd_sum = 0;
  int block = (w % 8 || h % 8) ? 4 : 8;

  for (int j = 0; j < h; j++)
    for (int i = 0; i < w; i++) {
      int d = full_at(src, x0 + i, y0 + j) - pred[j * w + i];
      sad_sum += (uint32_t)(d < 0 ? -d : d);
      if (limit) d = d < -limit ? -limit : (d > limit ? limit : d);
      diff[j * w + i] = d;
    }
  for (int j = 0; j < h; j += block)
    for (int i = 0; i < w; i += block) satd_sum += tme_satd_block(diff + j * w + i, w, block);

  *sad = sad_sum >> (bit_depth - 8);
  *satd = satd_sum >> (bit_depth - 8);
}

static void uni_prediction(const tme_plane_t *ref, int bit_depth, int x0, int y0, int w, int h,
                           int qx, int qy, int *pred) {
  int shift = 14 - bit_depth;
  tme_interpolate(ref, bit_depth, x0, y0, w, h, qx, qy, pred);
  for (int k = 0; k < w * h; k++) pred[k] = clip_sample(shift_down(pred[k] + (1 << (shift - 1)), shift), bit_depth);
}

/* Picture rectangle of a lane PU */
static void pu_rect(const tme_build_t *build, int cx, int cy, int p, int *unit, int *x, int *y,
                    int *w, int *h) {
  int pos;
  if (p < build->pus_d) {
    *unit = 0;
    pos = p;
  } else {
    *unit = 1 + (p - build->pus_d) / build->pus_quarter;
    pos = (p - build->pus_d) % build->pus_quarter;
  }
  const tme_pu_t *pu = &tme_pu_lists(build->large, *unit == 0)->pu[pos];
  if (*unit == 0) {
    *x = 64 * cx + 2 * pu->x;
    *y = 64 * cy + 2 * pu->y;
    *w = 2 * pu->w;
    *h = 2 * pu->h;
  } else {
    *x = 64 * cx + 32 * ((*unit - 1) & 1) + pu->x;
    *y = 64 * cy + 32 * ((*unit - 1) >> 1) + pu->y;
    *w = pu->w;
    *h = pu->h;
  }
}

typedef struct {
  tme_track_t track;
  uint32_t sad;
} tme_fme_best_t;

/* SAD, SATD and cost of one position of a lane PU */
void tme_refine_cost(const tme_build_t *build, const tme_job_t *job, const tme_plane_t *src,
                     const tme_plane_t *ref, int cx, int cy, int lambda, const tme_pred_t *pred,
                     int p, int qx, int qy, uint32_t *sad, uint32_t *satd, uint32_t *cost,
                     int *mvd_sum) {
  static int prediction[64 * 64];
  int bit_depth = job->bit10 ? 10 : 8;
  int unit;
  int x;
  int y;
  int w;
  int h;

  pu_rect(build, cx, cy, p, &unit, &x, &y, &w, &h);
  uni_prediction(ref, bit_depth, x, y, w, h, qx, qy, prediction);
  tme_distortion(src, job, x, y, w, h, prediction, sad, satd);

  int mvd_x = qx - pred[unit].mvp[0];
  int mvd_y = qy - pred[unit].mvp[1];
  *mvd_sum = (mvd_x < 0 ? -mvd_x : mvd_x) + (mvd_y < 0 ? -mvd_y : mvd_y);
  uint32_t metric = job->metric == TME_METRIC_SAD ? *sad : *satd;
  *cost = metric + tme_lambda_term(lambda, tme_eg_bits(mvd_x) + tme_eg_bits(mvd_y));
}

static void refine_pu(const tme_build_t *build, const tme_job_t *job, const tme_plane_t *src,
                      const tme_plane_t *ref, int cx, int cy, int lambda, const tme_pred_t *pred,
                      int p, tme_entry_t *entry, tme_refine_trace_t *trace) {
  tme_fme_best_t best;

  memset(&best, 0, sizeof(best));
  if (trace) {
    trace->int_mv[0] = entry->mv_x;
    trace->int_mv[1] = entry->mv_y;
  }

  for (int phase = 0; phase < 2; phase++) {
    int centre_x = phase ? best.track.mv_x : entry->mv_x;
    int centre_y = phase ? best.track.mv_y : entry->mv_y;
    int span = phase ? 1 : 2;
    if (phase && trace) {
      trace->half_mv[0] = best.track.mv_x;
      trace->half_mv[1] = best.track.mv_y;
    }
    for (int dy = -1; dy <= 1; dy++)
      for (int dx = -1; dx <= 1; dx++) {
        if (phase && dx == 0 && dy == 0) continue;
        int qx = centre_x + span * dx;
        int qy = centre_y + span * dy;
        if (qx < -4 * job->range_x || qx > 4 * job->range_x - 4 || qy < -4 * job->range_y ||
            qy > 4 * job->range_y - 4)
          continue;

        uint32_t sad;
        uint32_t satd;
        uint32_t cost;
        int mvd_sum;
        tme_refine_cost(build, job, src, ref, cx, cy, lambda, pred, p, qx, qy, &sad, &satd, &cost,
                        &mvd_sum);
        if (tme_track_better(cost, mvd_sum, qx, qy, &best.track)) {
          tme_track_offer(&best.track, satd, cost, mvd_sum, qx, qy);
          best.sad = sad;
        }
      }
  }

  entry->mv_x = best.track.mv_x;
  entry->mv_y = best.track.mv_y;
  entry->sad = best.sad;
  entry->satd = best.track.dist;
  entry->cost = best.track.cost;
  entry->refined = 1;
  entry->satd_valid = 1;
  if (trace) trace->refined = 1;
}

/* Every 2Nx2N PU and the cheapest split of every CU of 16 and above */
void tme_refine_lane(const tme_build_t *build, const tme_job_t *job, const tme_plane_t *src,
                     const tme_plane_t *ref, int cx, int cy, int lambda, const tme_pred_t *pred,
                     tme_entry_t *entry, tme_refine_trace_t *trace) {
  int refine[TME_MAX_PUS_LANE];
  int splits = job->amp ? 6 : 2;

  memset(refine, 0, sizeof(refine));
  for (int u = 0; u < TME_UNITS; u++) {
    const tme_pu_list_t *list = tme_pu_lists(build->large, u == 0);
    for (int pos = 0; pos < list->count; pos++) {
      if (list->pu[pos].shape != 0) continue;
      int p = tme_lane_pu_index(build, u, pos);
      refine[p] = 1;
      if (list->pu[pos].cu_size < 16) continue;

      int chosen = -1;
      uint32_t least = 0;
      for (int s = 0; s < splits; s++) {
        uint32_t sum = entry[p + 1 + 2 * s].cost + entry[p + 2 + 2 * s].cost;
        if (chosen < 0 || sum < least) {
          chosen = s;
          least = sum;
        }
      }
      refine[p + 1 + 2 * chosen] = 1;
      refine[p + 2 + 2 * chosen] = 1;
    }
  }

  for (int p = 0; p < build->pus_lane; p++)
    if (refine[p])
      refine_pu(build, job, src, ref, cx, cy, lambda, pred, p, &entry[p], trace ? &trace[p] : NULL);
}

/* HEVC default weighted bi-prediction of every 2Nx2N PU */
void tme_bi_entries(const tme_build_t *build, const tme_job_t *job, const tme_plane_t *src,
                    const tme_plane_t *ref0, const tme_plane_t *ref1, int cx, int cy, int lambda,
                    const tme_pred_t *pred0, const tme_pred_t *pred1, const tme_entry_t *lane0,
                    const tme_entry_t *lane1, tme_entry_t *bi) {
  static int p0[64 * 64];
  static int p1[64 * 64];
  int bit_depth = job->bit10 ? 10 : 8;
  int shift = 15 - bit_depth;

  for (int k = 0; k < TME_TWO_NX_TWO_N; k++) {
    int p = bi[k].index;
    int unit;
    int x;
    int y;
    int w;
    int h;
    pu_rect(build, cx, cy, p, &unit, &x, &y, &w, &h);

    tme_interpolate(ref0, bit_depth, x, y, w, h, lane0[p].mv_x, lane0[p].mv_y, p0);
    tme_interpolate(ref1, bit_depth, x, y, w, h, lane1[p].mv_x, lane1[p].mv_y, p1);
    for (int i = 0; i < w * h; i++)
      p0[i] = clip_sample(shift_down(p0[i] + p1[i] + (1 << (shift - 1)), shift), bit_depth);

    uint32_t sad;
    uint32_t satd;
    tme_distortion(src, job, x, y, w, h, p0, &sad, &satd);

    int bits = tme_eg_bits(lane0[p].mv_x - pred0[unit].mvp[0]) +
               tme_eg_bits(lane0[p].mv_y - pred0[unit].mvp[1]) +
               tme_eg_bits(lane1[p].mv_x - pred1[unit].mvp[0]) +
               tme_eg_bits(lane1[p].mv_y - pred1[unit].mvp[1]);
    bi[k].valid = 1;
    bi[k].mv_x = lane0[p].mv_x;
    bi[k].mv_y = lane0[p].mv_y;
    bi[k].mv1_x = lane1[p].mv_x;
    bi[k].mv1_y = lane1[p].mv_y;
    bi[k].sad = sad;
    bi[k].satd = satd;
    bi[k].cost = (job->metric == TME_METRIC_SAD ? sad : satd) + tme_lambda_term(lambda, bits);
    bi[k].refined = lane0[p].refined;
    bi[k].satd_valid = 1;
  }
}
