/* Reference model internals shared by its sources and self-checks */
#ifndef TME_MODEL_INT_H
#define TME_MODEL_INT_H

#include <stdint.h>
#include "tme_model.h"

#define TME_UNITS 5
#define TME_STEPS 8
#define TME_PROGRAMS 16
#define TME_QPS 52
#define TME_MAX_PUS_UNIT 81
#define TME_MAX_PUS_LANE 337
#define TME_TWO_NX_TWO_N 85
#define TME_PAD 256
#define TME_MAX_CTU_COLS 128
#define TME_MAX_TILE_COLS 64

/* Register offsets */
#define TME_REG_PUSH 0x024u
#define TME_REG_STAGE_FIRST 0x040u
#define TME_REG_STAGE_LAST 0x088u
#define TME_REG_LAMBDA_FIRST 0x200u
#define TME_REG_LAMBDA_LAST 0x2CCu
#define TME_REG_STEP_FIRST 0x400u
#define TME_REG_STEP_LAST 0x7FCu
#define TME_STAGE_WORDS 19

enum { TME_METRIC_SATD, TME_METRIC_SAD };

enum { TME_SRC_ZERO, TME_SRC_SPATIAL, TME_SRC_TEMPORAL, TME_SRC_MVP, TME_SRC_PRIOR };

enum {
  TME_REJ_SIZE = 1,
  TME_REJ_DEPTH,
  TME_REJ_ALIGN,
  TME_REJ_STRIDE,
  TME_REJ_REFS,
  TME_REJ_RANGE,
  TME_REJ_BUDGET,
  TME_REJ_PROGRAM,
  TME_REJ_FEATURE,
  TME_REJ_METRIC,
  TME_REJ_TILE_EMPTY,
  TME_REJ_TILE_PAST,
  TME_REJ_TILE_WIDE
};

typedef struct {
  int large;
  int lanes;
  int range_x;
  int range_y;
  int amp;
  int bi;
  int ten_bit;
  int shapes;
  int pus_d;
  int pus_quarter;
  int pus_lane;
  int bus_bytes;
  int cand_cycles;
  int record_beats;
} tme_build_t;

typedef struct {
  int src;
  int last;
  int rate;
  int off_x;
  int off_y;
  int half_w;
  int half_h;
  int corner;
} tme_step_t;

typedef struct {
  int width;
  int height;
  int bit10;
  int bps;
  int num_refs;
  int temporal;
  int refine;
  int amp;
  int bi;
  int program;
  int metric;
  int clip;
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
  int ctu_cols;
  int ctu_rows;
  int tile_first;
  int tile_count;
  int tile_cols;
  int block_cols;
  int block_rows;
  int num_steps;
  tme_step_t step[TME_STEPS];
} tme_job_t;

/* One PU of a search unit, in the unit's 32x32 sample space */
typedef struct {
  int x;
  int y;
  int w;
  int h;
  int cu_x;
  int cu_y;
  int cu_size;
  int shape;
} tme_pu_t;

typedef struct {
  int count;
  tme_pu_t pu[TME_MAX_PUS_UNIT];
} tme_pu_list_t;

/* Tracker entry. The MV is in the tracker's own units (integer for the
   search, quarter samples for refinement). */
typedef struct {
  int visited;
  int mv_x;
  int mv_y;
  uint32_t dist;
  uint32_t cost;
  int mvd_sum;
} tme_track_t;

/* Lane or bi-prediction entry; a bi-prediction entry has its L1 MV in mv1 */
typedef struct {
  int mv_x;
  int mv_y;
  int mv1_x;
  int mv1_y;
  uint32_t sad;
  uint32_t satd;
  uint32_t cost;
  int valid;
  int inside;
  int refined;
  int satd_valid;
  int index;
} tme_entry_t;

/* Padded picture planes, edge replicas out to TME_PAD samples */
typedef struct {
  int width;
  int height;
  int pitch;
  uint8_t *trunc;
  uint16_t *full;
  uint8_t *decimated[4];
} tme_plane_t;

/* Predictors of one unit, quarter samples */
typedef struct {
  int spatial[2];
  int temporal[2];
  int mvp[2];
} tme_pred_t;

/* What one lane's search of a CTU needs and gives */
typedef struct {
  const tme_build_t *build;
  const tme_job_t *job;
  const tme_plane_t *src;
  const tme_plane_t *ref;
  int cx;
  int cy;
  int lambda;
  tme_pred_t pred[TME_UNITS];
  tme_track_t track[TME_UNITS][TME_MAX_PUS_UNIT];
  uint8_t source[TME_UNITS][32 * 32];
  int cycles;
  int stop;
} tme_lane_search_t;

extern const tme_pu_list_t *tme_pu_lists(int large, int unit_is_d);

/* Costs, clamp and trackers */
int tme_eg_bits(int v);
int tme_clamp_parity(int v, int lo, int hi);
uint32_t tme_lambda_term(int lambda, int bits);
int tme_track_better(uint32_t cost, int mvd_sum, int mv_x, int mv_y, const tme_track_t *held);
void tme_track_offer(tme_track_t *track, uint32_t dist, uint32_t cost, int mvd_sum, int mv_x,
                     int mv_y);
int tme_pred_to_int(int p);

/* Search */
int tme_step_legal(const tme_build_t *build, const tme_step_t *step, int first);
void tme_step_decode(uint32_t low, uint32_t high, tme_step_t *step);
int tme_lattice(const tme_step_t *step, int unit_is_d, int sx, int sy, int range_x, int range_y,
                int *xs, int *ys, int max_points);
int tme_move_cycles(int ax, int ay, int bx, int by);
int tme_step_start(const tme_lane_search_t *lane, int step_index, int unit, int *sx, int *sy);
void tme_search_lane(tme_lane_search_t *lane);
void tme_unit_sads(const tme_lane_search_t *lane, int unit, int mx, int my, uint32_t *sad);

/* Planes */
void tme_plane_load(tme_plane_t *plane, uint32_t base, uint32_t stride, int width, int height,
                    int bit10, int want_full);
void tme_plane_free(tme_plane_t *plane);

/* Refinement steps of one lane PU, quarter samples */
typedef struct {
  int refined;
  int int_mv[2];
  int half_mv[2];
} tme_refine_trace_t;

/* Refinement and bi-prediction. The trace may be NULL. */
void tme_refine_lane(const tme_build_t *build, const tme_job_t *job, const tme_plane_t *src,
                     const tme_plane_t *ref, int cx, int cy, int lambda, const tme_pred_t *pred,
                     tme_entry_t *entry, tme_refine_trace_t *trace);
void tme_refine_cost(const tme_build_t *build, const tme_job_t *job, const tme_plane_t *src,
                     const tme_plane_t *ref, int cx, int cy, int lambda, const tme_pred_t *pred,
                     int p, int qx, int qy, uint32_t *sad, uint32_t *satd, uint32_t *cost,
                     int *mvd_sum);
void tme_bi_entries(const tme_build_t *build, const tme_job_t *job, const tme_plane_t *src,
                    const tme_plane_t *ref0, const tme_plane_t *ref1, int cx, int cy, int lambda,
                    const tme_pred_t *pred0, const tme_pred_t *pred1, const tme_entry_t *lane0,
                    const tme_entry_t *lane1, tme_entry_t *bi);
uint32_t tme_satd_block(const int *diff, int pitch, int size);
void tme_distortion(const tme_plane_t *src, const tme_job_t *job, int x0, int y0, int w, int h,
                    const int *pred, uint32_t *sad, uint32_t *satd);
void tme_interpolate(const tme_plane_t *ref, int bit_depth, int x0, int y0, int w, int h, int qx,
                     int qy, int *pred14);

/* PU bookkeeping */
int tme_lane_pu_index(const tme_build_t *build, int unit, int pos);

/* Memory image */
uint8_t tme_mem_byte(uint64_t addr);
int tme_range_error(uint64_t addr, uint64_t bytes);

#endif
