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
  tme_refine_lane(&build, &job, &src_plane, &ref_plane, cx, cy, lambda, pred, entry);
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
