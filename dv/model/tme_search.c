/* Integer search of one lane over one CTU */
#include <stdlib.h>
#include <string.h>

#include "tme_model_int.h"

/* PU lists */
static tme_pu_list_t pu_lists[2][2];
static int pu_lists_built;

static void add_cu(tme_pu_list_t *list, int shapes, int cu_x, int cu_y, int n) {
  static const int rect[13][4] = {{0, 0, 4, 4}, {0, 0, 4, 2}, {0, 2, 4, 2}, {0, 0, 2, 4},
                                  {2, 0, 2, 4}, {0, 0, 4, 1}, {0, 1, 4, 3}, {0, 0, 4, 3},
                                  {0, 3, 4, 1}, {0, 0, 1, 4}, {1, 0, 3, 4}, {0, 0, 3, 4},
                                  {3, 0, 1, 4}};

  for (int s = 0; s < shapes; s++) {
    tme_pu_t *pu = &list->pu[list->count++];
    pu->x = cu_x + rect[s][0] * n / 4;
    pu->y = cu_y + rect[s][1] * n / 4;
    pu->w = rect[s][2] * n / 4;
    pu->h = rect[s][3] * n / 4;
    pu->cu_x = cu_x;
    pu->cu_y = cu_y;
    pu->cu_size = n;
    pu->shape = s;
  }
}

static int z_x(int k) { return (k & 1) + 2 * ((k >> 2) & 1); }

static int z_y(int k) { return ((k >> 1) & 1) + 2 * ((k >> 3) & 1); }

static void build_pu_lists(void) {
  for (int large = 0; large < 2; large++) {
    int shapes = large ? 13 : 5;

    tme_pu_list_t *d = &pu_lists[large][1];
    d->count = 0;
    add_cu(d, shapes, 0, 0, 32);

    tme_pu_list_t *q = &pu_lists[large][0];
    q->count = 0;
    add_cu(q, shapes, 0, 0, 32);
    for (int k = 0; k < 4; k++) add_cu(q, shapes, 16 * z_x(k), 16 * z_y(k), 16);
    for (int k = 0; k < 16; k++) add_cu(q, 1, 8 * z_x(k), 8 * z_y(k), 8);
  }
  pu_lists_built = 1;
}

const tme_pu_list_t *tme_pu_lists(int large, int unit_is_d) {
  if (!pu_lists_built) build_pu_lists();
  return &pu_lists[large ? 1 : 0][unit_is_d ? 1 : 0];
}

int tme_lane_pu_index(const tme_build_t *build, int unit, int pos) {
  return unit == 0 ? pos : build->pus_d + build->pus_quarter * (unit - 1) + pos;
}

/* Costs and trackers */
int tme_eg_bits(int v) {
  uint32_t u = v > 0 ? 2u * (uint32_t)v : (uint32_t)(1 - 2 * (int64_t)v);
  int msb = 0;
  while (u >> (msb + 1)) msb++;
  return 2 * msb + 1;
}

uint32_t tme_lambda_term(int lambda, int bits) {
  return (uint32_t)(((uint64_t)lambda * (uint64_t)bits + 8) >> 4);
}

int tme_pred_to_int(int p) { return (p + 2) >> 2; }

int tme_clamp_parity(int v, int lo, int hi) {
  if (v < lo) return ((lo - v) % 2 == 0) ? lo : lo + 1;
  if (v > hi) return ((v - hi) % 2 == 0) ? hi : hi - 1;
  return v;
}

int tme_track_better(uint32_t cost, int mvd_sum, int mv_x, int mv_y, const tme_track_t *held) {
  if (!held->visited) return 1;
  if (cost != held->cost) return cost < held->cost;
  if (mvd_sum != held->mvd_sum) return mvd_sum < held->mvd_sum;
  if (mv_y != held->mv_y) return mv_y < held->mv_y;
  return mv_x < held->mv_x;
}

void tme_track_offer(tme_track_t *track, uint32_t dist, uint32_t cost, int mvd_sum, int mv_x,
                     int mv_y) {
  if (!tme_track_better(cost, mvd_sum, mv_x, mv_y, track)) return;
  track->visited = 1;
  track->mv_x = mv_x;
  track->mv_y = mv_y;
  track->dist = dist;
  track->cost = cost;
  track->mvd_sum = mvd_sum;
}

/* Microcode */
void tme_step_decode(uint32_t low, uint32_t high, tme_step_t *step) {
  step->src = (int)(low & 7u);
  step->last = (int)((low >> 3) & 1u);
  step->rate = (int)((low >> 4) & 3u);
  step->off_x = (int)(int8_t)(uint8_t)(low >> 8);
  step->off_y = (int)(int8_t)(uint8_t)(low >> 16);
  step->half_w = (int)(high & 0xFFu);
  step->half_h = (int)((high >> 8) & 0xFFu);
  step->corner = (int)((high >> 16) & 0xFFu);
}

int tme_step_legal(const tme_build_t *build, const tme_step_t *step, int first) {
  if (step->src > TME_SRC_PRIOR) return 0;
  if (first && step->src == TME_SRC_PRIOR) return 0;
  if (step->rate != 1 && step->rate != 2) return 0;
  if (step->half_w > build->range_x || step->half_h > build->range_y) return 0;
  int smaller = step->half_w < step->half_h ? step->half_w : step->half_h;
  return step->corner <= smaller;
}

/* Hexagon lattice in snake order, in-range points only */
int tme_lattice(const tme_step_t *step, int unit_is_d, int sx, int sy, int range_x, int range_y,
                int *xs, int *ys, int max_points) {
  int g = unit_is_d ? 2 : step->rate;
  int rows_reach = (step->half_h / g) * g;
  int count = 0;
  int row_number = 0;

  for (int dy = -rows_reach; dy <= rows_reach; dy += g) {
    int y = sy + dy;
    if (y < -range_y || y > range_y - 1) continue;

    int ady = dy < 0 ? -dy : dy;
    int cut = step->corner - (step->half_h - ady);
    int limit = step->half_w - (cut > 0 ? cut : 0);
    int reach = (limit / g) * g;
    int row_first = count;
    for (int dx = -reach; dx <= reach; dx += g) {
      int x = sx + dx;
      if (x < -range_x || x > range_x - 1) continue;
      if (count == max_points) return -1;
      xs[count] = x;
      ys[count] = y;
      count++;
    }
    if (count == row_first) continue;

    if (row_number & 1) {
      for (int a = row_first, b = count - 1; a < b; a++, b--) {
        int t = xs[a];
        xs[a] = xs[b];
        xs[b] = t;
      }
    }
    row_number++;
  }
  return count;
}

int tme_move_cycles(int ax, int ay, int bx, int by) {
  int dx = bx > ax ? bx - ax : ax - bx;
  int dy = by > ay ? by - ay : ay - by;
  return (dx + 1) / 2 + (dy + 1) / 2 - 1;
}

/* Start points */
int tme_step_start(const tme_lane_search_t *lane, int step_index, int unit, int *sx, int *sy) {
  const tme_step_t *step = &lane->job->step[step_index];
  const tme_pred_t *pred = &lane->pred[unit];
  int bx = 0;
  int by = 0;

  switch (step->src) {
    case TME_SRC_SPATIAL:
      bx = tme_pred_to_int(pred->spatial[0]);
      by = tme_pred_to_int(pred->spatial[1]);
      break;
    case TME_SRC_TEMPORAL:
      bx = tme_pred_to_int(pred->temporal[0]);
      by = tme_pred_to_int(pred->temporal[1]);
      break;
    case TME_SRC_MVP:
      bx = tme_pred_to_int(pred->mvp[0]);
      by = tme_pred_to_int(pred->mvp[1]);
      break;
    case TME_SRC_PRIOR:
      if (!lane->track[unit][0].visited) return 0;
      bx = lane->track[unit][0].mv_x;
      by = lane->track[unit][0].mv_y;
      break;
    default:
      break;
  }

  *sx = tme_clamp_parity(bx + step->off_x, -lane->job->range_x, lane->job->range_x - 1);
  *sy = tme_clamp_parity(by + step->off_y, -lane->job->range_y, lane->job->range_y - 1);
  return 1;
}

/* Origin of a unit in picture samples */
static void unit_origin(const tme_lane_search_t *lane, int unit, int *x0, int *y0) {
  *x0 = 64 * lane->cx + (unit == 0 ? 0 : 32 * ((unit - 1) & 1));
  *y0 = 64 * lane->cy + (unit == 0 ? 0 : 32 * ((unit - 1) >> 1));
}

static void load_sources(tme_lane_search_t *lane) {
  const tme_plane_t *src = lane->src;
  for (int u = 0; u < TME_UNITS; u++) {
    int step = u == 0 ? 2 : 1;
    int x0;
    int y0;
    unit_origin(lane, u, &x0, &y0);
    for (int j = 0; j < 32; j++)
      for (int i = 0; i < 32; i++)
        lane->source[u][32 * j + i] =
            src->trunc[(size_t)(y0 + step * j + TME_PAD) * (size_t)src->pitch + (size_t)(x0 + step * i + TME_PAD)];
  }
}

/* SAD of every PU of a unit for one candidate, in 8-bit units */
void tme_unit_sads(const tme_lane_search_t *lane, int unit, int mx, int my, uint32_t *sad) {
  const tme_plane_t *ref = lane->ref;
  const tme_pu_list_t *list = tme_pu_lists(lane->build->large, unit == 0);
  uint32_t sub[9][9];
  const uint8_t *row;
  size_t pitch;
  int x0;
  int y0;

  unit_origin(lane, unit, &x0, &y0);
  int x = x0 + mx + TME_PAD;
  int y = y0 + my + TME_PAD;
  if (unit == 0) {
    pitch = (size_t)ref->pitch / 2;
    row = ref->decimated[(x & 1) | ((y & 1) << 1)] + (size_t)(y >> 1) * pitch + (size_t)(x >> 1);
  } else {
    pitch = (size_t)ref->pitch;
    row = ref->trunc + (size_t)y * pitch + (size_t)x;
  }

  memset(sub, 0, sizeof(sub));
  for (int g = 0; g < 8; g++) {
    uint16_t column[32] = {0};
    for (int j = 4 * g; j < 4 * g + 4; j++, row += pitch) {
      const uint8_t *s = lane->source[unit] + 32 * j;
      for (int i = 0; i < 32; i++)
        column[i] = (uint16_t)(column[i] + (s[i] > row[i] ? s[i] - row[i] : row[i] - s[i]));
    }
    for (int b = 0; b < 8; b++)
      sub[g + 1][b + 1] = (uint32_t)column[4 * b] + column[4 * b + 1] + column[4 * b + 2] + column[4 * b + 3];
  }

  /* Prefix sums over the 4x4 grid */
  for (int j = 1; j <= 8; j++)
    for (int i = 1; i <= 8; i++) sub[j][i] += sub[j - 1][i] + sub[j][i - 1] - sub[j - 1][i - 1];

  uint32_t scale = unit == 0 ? 32u : 8u;
  for (int p = 0; p < list->count; p++) {
    const tme_pu_t *pu = &list->pu[p];
    int a = pu->x / 4;
    int b = pu->y / 4;
    int c = (pu->x + pu->w) / 4;
    int d = (pu->y + pu->h) / 4;
    sad[p] = scale * (sub[d][c] - sub[b][c] - sub[d][a] + sub[b][a]);
  }
}

static void evaluate(tme_lane_search_t *lane, int unit, int mx, int my) {
  const tme_pu_list_t *list = tme_pu_lists(lane->build->large, unit == 0);
  const tme_pred_t *pred = &lane->pred[unit];
  uint32_t sad[TME_MAX_PUS_UNIT];

  tme_unit_sads(lane, unit, mx, my, sad);

  int mvd_x = 4 * mx - pred->mvp[0];
  int mvd_y = 4 * my - pred->mvp[1];
  int mvd_sum = (mvd_x < 0 ? -mvd_x : mvd_x) + (mvd_y < 0 ? -mvd_y : mvd_y);
  uint32_t term = tme_lambda_term(lane->lambda, tme_eg_bits(mvd_x) + tme_eg_bits(mvd_y));

  for (int p = 0; p < list->count; p++)
    tme_track_offer(&lane->track[unit][p], sad[p], sad[p] + term, mvd_sum, mx, my);
}

/* Program walk with cycle accounting, budget stop and drain */
void tme_search_lane(tme_lane_search_t *lane) {
  const tme_job_t *job = lane->job;
  static int xs[257 * 129];
  static int ys[257 * 129];
  int unit_visited[TME_UNITS] = {0};
  long cycles = 0;

  memset(lane->track, 0, sizeof(lane->track));
  load_sources(lane);
  lane->cycles = 0;
  lane->stop = 0;

  for (int s = 0; s < job->num_steps && !lane->stop; s++) {
    cycles += 4;
    for (int u = 0; u < TME_UNITS && !lane->stop; u++) {
      int sx;
      int sy;
      tme_step_start(lane, s, u, &sx, &sy);
      int count = tme_lattice(&job->step[s], u == 0, sx, sy, job->range_x, job->range_y, xs, ys,
                              257 * 129);
      for (int k = 0; k < count; k++) {
        cycles += k == 0 ? 32 : tme_move_cycles(xs[k - 1], ys[k - 1], xs[k], ys[k]);
        cycles += lane->build->cand_cycles;
        if (cycles > job->budget) {
          lane->stop = 1;
          break;
        }
        evaluate(lane, u, xs[k], ys[k]);
        lane->cycles = (int)cycles;
        unit_visited[u] = 1;
      }
    }
  }

  if (!lane->stop) return;
  for (int u = 0; u < TME_UNITS; u++) {
    if (unit_visited[u]) continue;
    int sx;
    int sy;
    tme_step_start(lane, 0, u, &sx, &sy);
    evaluate(lane, u, sx, sy);
  }
}
