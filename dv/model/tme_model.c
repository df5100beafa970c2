/* Reference model: registers, job queue, validation, CTU walk and records */
#include <stdlib.h>
#include <string.h>

#include "tme_model_int.h"

enum { UNDO_NONE, UNDO_STAGE, UNDO_LAMBDA, UNDO_STEP, UNDO_PUSH };

typedef struct {
  uint32_t word[TME_STAGE_WORDS];
} tme_stage_t;

/* Registers and queue */
static tme_build_t build;
static uint32_t stage[TME_STAGE_WORDS];
static uint32_t lambda_table[TME_QPS];
static uint32_t step_words[TME_PROGRAMS][TME_STEPS][2];
static tme_stage_t *queue;
static int queue_head;
static int queue_tail;
static int queue_room;
static int undo_kind;
static int undo_index;
static uint32_t undo_value;
static int refine_built;
static int bi_built;

/* Results of the last job */
static tme_job_t job;
static int job_records;
static uint32_t *records;
static size_t records_room;
static uint8_t *field;
static size_t field_room;
static int *cycles;
static size_t cycles_room;
static int *stops;
static size_t stops_room;
static uint8_t *marks;
static size_t marks_room;
static int marked_total;
static int budget_total;

/* Refinement of every record, kept for the miss reports of the accuracy tests */
typedef struct {
  int lambda;
  tme_pred_t pred[2][TME_UNITS];
  tme_refine_trace_t trace[2][TME_MAX_PUS_LANE];
} tme_ctu_refine_t;

static tme_ctu_refine_t *refine_log;
static size_t refine_log_room;

/* Per-job state of the CTU walk */
typedef struct {
  int valid;
  int mv[2];
} tme_lb_entry_t;

static tme_lb_entry_t line_buffer[2][4 * TME_MAX_CTU_COLS];
static tme_plane_t src_plane;
static tme_plane_t ref_plane[2];

static void set_build(int large) {
  memset(&build, 0, sizeof(build));
  build.large = large ? 1 : 0;
  build.lanes = large ? 2 : 1;
  build.range_x = large ? 128 : 64;
  build.range_y = 64;
  build.amp = build.large;
  build.bi = build.large;
  build.ten_bit = build.large;
  build.shapes = large ? 13 : 5;
  build.pus_d = large ? 13 : 5;
  build.pus_quarter = large ? 81 : 41;
  build.pus_lane = large ? 337 : 169;
  build.bus_bytes = large ? 32 : 16;
  build.cand_cycles = large ? 1 : 4;
  build.record_beats = large ? 762 : 172;
}

void tme_model_reset(void) {
  memset(stage, 0, sizeof(stage));
  memset(lambda_table, 0, sizeof(lambda_table));
  memset(step_words, 0, sizeof(step_words));
  queue_head = 0;
  queue_tail = 0;
  undo_kind = UNDO_NONE;
  job_records = 0;
  marked_total = 0;
  budget_total = 0;
  memset(&job, 0, sizeof(job));
}

void tme_model_init(int large) {
  set_build(large);
  refine_built = 0;
  bi_built = 0;
  tme_model_error_clear();
  tme_model_reset();
}

void tme_model_build_refinement(int built) { refine_built = built ? 1 : 0; }

void tme_model_build_bi(int built) { bi_built = built ? 1 : 0; }

int tme_model_record_beats(void) { return build.record_beats; }

int tme_model_queue_count(void) { return queue_tail - queue_head; }

/* Register writes */
void tme_model_apb_write(unsigned int offset, unsigned int value) {
  offset &= 0xFFCu;
  undo_kind = UNDO_NONE;

  if (offset >= TME_REG_STAGE_FIRST && offset <= TME_REG_STAGE_LAST) {
    int index = (int)((offset - TME_REG_STAGE_FIRST) / 4);
    undo_kind = UNDO_STAGE;
    undo_index = index;
    undo_value = stage[index];
    stage[index] = value;
  } else if (offset >= TME_REG_LAMBDA_FIRST && offset <= TME_REG_LAMBDA_LAST) {
    int index = (int)((offset - TME_REG_LAMBDA_FIRST) / 4);
    undo_kind = UNDO_LAMBDA;
    undo_index = index;
    undo_value = lambda_table[index];
    lambda_table[index] = value & 0xFFFFu;
  } else if (offset >= TME_REG_STEP_FIRST && offset <= TME_REG_STEP_LAST) {
    int index = (int)((offset - TME_REG_STEP_FIRST) / 4);
    undo_kind = UNDO_STEP;
    undo_index = index;
    undo_value = step_words[index / 16][(index / 2) % 8][index % 2];
    step_words[index / 16][(index / 2) % 8][index % 2] = value;
  } else if (offset == TME_REG_PUSH) {
    if (queue_head > 0 && queue_head == queue_tail) {
      queue_head = 0;
      queue_tail = 0;
    }
    if (queue_tail == queue_room) {
      int room = queue_room ? 2 * queue_room : 16;
      tme_stage_t *grown = (tme_stage_t *)realloc(queue, sizeof(tme_stage_t) * (size_t)room);
      if (!grown) return;
      queue = grown;
      queue_room = room;
    }
    memcpy(queue[queue_tail].word, stage, sizeof(stage));
    queue_tail++;
    undo_kind = UNDO_PUSH;
  }
}

void tme_model_apb_refused(void) {
  switch (undo_kind) {
    case UNDO_STAGE:
      stage[undo_index] = undo_value;
      break;
    case UNDO_LAMBDA:
      lambda_table[undo_index] = undo_value;
      break;
    case UNDO_STEP:
      step_words[undo_index / 16][(undo_index / 2) % 8][undo_index % 2] = undo_value;
      break;
    case UNDO_PUSH:
      if (queue_tail > queue_head) queue_tail--;
      break;
    default:
      break;
  }
  undo_kind = UNDO_NONE;
}

/* Job decode and validation */
static void decode_job(const uint32_t *word, tme_job_t *out) {
  memset(out, 0, sizeof(*out));
  out->width = (int)(word[0] & 0x3FFFu);
  out->height = (int)((word[0] >> 16) & 0x1FFFu);
  out->bit10 = (int)(word[1] & 1u);
  out->num_refs = (int)((word[1] >> 1) & 3u);
  out->temporal = (int)((word[1] >> 3) & 1u);
  out->refine = (int)((word[1] >> 4) & 1u);
  out->amp = (int)((word[1] >> 5) & 1u);
  out->bi = (int)((word[1] >> 6) & 1u);
  out->program = (int)((word[1] >> 8) & 0xFu);
  out->tag = (int)(word[1] >> 16);
  out->range_x = (int)(word[2] & 0xFFu);
  out->range_y = (int)((word[2] >> 16) & 0xFFu);
  out->budget = (int)(word[3] & 0xFFFFFu);
  out->src_base = word[4];
  out->src_stride = word[5];
  out->ref_base[0] = word[6];
  out->ref_stride[0] = word[7];
  out->ref_base[1] = word[8];
  out->ref_stride[1] = word[9];
  out->qp_base = word[10];
  out->qp_stride = word[11];
  out->fin_base = word[12];
  out->fin_stride = word[13];
  out->fout_base = word[14];
  out->fout_stride = word[15];
  out->tscale[0] = (int)(int16_t)(uint16_t)(word[16] & 0xFFFFu);
  out->tscale[1] = (int)(int16_t)(uint16_t)(word[16] >> 16);
  out->metric = (int)(word[17] & 3u);
  out->clip = (int)((word[17] >> 8) & 0xFFu);
  out->bps = out->bit10 ? 2 : 1;
  out->ctu_cols = (out->width + 63) / 64;
  out->ctu_rows = (out->height + 63) / 64;
  out->block_cols = (out->width + 15) / 16;
  out->block_rows = (out->height + 15) / 16;
  out->tile_first = (int)(word[18] & 0x7Fu);
  out->tile_count = (int)((word[18] >> 16) & 0xFFu);
  out->tile_cols = out->tile_count ? out->tile_count : out->ctu_cols - out->tile_first;
}

static int validate_job(tme_job_t *j) {
  int refs_used = j->num_refs < build.lanes ? j->num_refs : build.lanes;

  int whole_picture = j->tile_first == 0 && j->tile_count == 0;
  if (j->width == 0 || j->height == 0 || j->width % 8 || j->height % 8 || j->width > 8192 ||
      j->height > 4352 || (j->width > 4096 && whole_picture))
    return TME_REJ_SIZE;

  if (j->bit10 && !build.ten_bit) return TME_REJ_DEPTH;

  uint32_t aligned = j->src_base | j->src_stride | j->qp_base | j->qp_stride | j->fout_base |
                     j->fout_stride;
  for (int l = 0; l < refs_used; l++) aligned |= j->ref_base[l] | j->ref_stride[l];
  if (j->temporal) aligned |= j->fin_base | j->fin_stride;
  if (aligned & 63u) return TME_REJ_ALIGN;

  uint32_t row_bytes = (uint32_t)(j->width * j->bps);
  int stride_short = j->src_stride < row_bytes || j->qp_stride < (uint32_t)j->ctu_cols ||
                     j->fout_stride < 16u * (uint32_t)j->block_cols;
  for (int l = 0; l < refs_used; l++) stride_short |= j->ref_stride[l] < row_bytes;
  if (j->temporal) stride_short |= j->fin_stride < 16u * (uint32_t)j->block_cols;
  if (stride_short) return TME_REJ_STRIDE;

  if (j->num_refs == 0 || j->num_refs > build.lanes) return TME_REJ_REFS;

  if (j->range_x == 0 || j->range_x > build.range_x || j->range_y == 0 ||
      j->range_y > build.range_y)
    return TME_REJ_RANGE;

  if (j->budget == 0) return TME_REJ_BUDGET;

  j->num_steps = 0;
  for (int s = 0; s < TME_STEPS; s++) {
    tme_step_decode(step_words[j->program][s][0], step_words[j->program][s][1], &j->step[s]);
    if (!tme_step_legal(&build, &j->step[s], s == 0)) return TME_REJ_PROGRAM;
    if (j->step[s].last) {
      j->num_steps = s + 1;
      break;
    }
  }
  if (j->num_steps == 0) return TME_REJ_PROGRAM;

  if ((j->amp && !build.amp) || (j->bi && !build.bi) || (j->bi && j->num_refs < 2))
    return TME_REJ_FEATURE;

  if (j->metric > TME_METRIC_SAD) return TME_REJ_METRIC;

  if (j->tile_first >= j->ctu_cols) return TME_REJ_TILE_EMPTY;
  if (j->tile_first + j->tile_count > j->ctu_cols) return TME_REJ_TILE_PAST;
  if (j->tile_cols > TME_MAX_TILE_COLS) return TME_REJ_TILE_WIDE;

  return 0;
}

/* Planes with edge replicas */
static uint16_t sample_at(uint32_t base, uint32_t stride, int x, int y, int bit10) {
  uint32_t addr = base + (uint32_t)y * stride + (uint32_t)x * (bit10 ? 2u : 1u);
  if (!bit10) return tme_mem_byte(addr);
  return (uint16_t)((tme_mem_byte(addr) | (tme_mem_byte((uint32_t)(addr + 1u)) << 8)) & 0x3FFu);
}

void tme_plane_load(tme_plane_t *plane, uint32_t base, uint32_t stride, int width, int height,
                    int bit10, int want_full) {
  int pitch = width + 2 * TME_PAD;
  size_t samples = (size_t)pitch * (size_t)(height + 2 * TME_PAD);
  int shift = bit10 ? 5 : 3;

  tme_plane_free(plane);
  plane->width = width;
  plane->height = height;
  plane->pitch = pitch;
  plane->trunc = (uint8_t *)malloc(samples);
  plane->full = want_full ? (uint16_t *)malloc(sizeof(uint16_t) * samples) : NULL;

  /* Picture area */
  for (int y = 0; y < height; y++) {
    size_t line = (size_t)(y + TME_PAD) * (size_t)pitch + TME_PAD;
    for (int x = 0; x < width; x++) {
      uint16_t v = sample_at(base, stride, x, y, bit10);
      plane->trunc[line + (size_t)x] = (uint8_t)(v >> shift);
      if (plane->full) plane->full[line + (size_t)x] = v;
    }
  }

  /* Left and right replicas */
  for (int y = TME_PAD; y < height + TME_PAD; y++) {
    size_t line = (size_t)y * (size_t)pitch;
    for (int x = 0; x < TME_PAD; x++) {
      plane->trunc[line + (size_t)x] = plane->trunc[line + TME_PAD];
      plane->trunc[line + (size_t)(TME_PAD + width + x)] =
          plane->trunc[line + (size_t)(TME_PAD + width - 1)];
      if (plane->full) {
        plane->full[line + (size_t)x] = plane->full[line + TME_PAD];
        plane->full[line + (size_t)(TME_PAD + width + x)] =
            plane->full[line + (size_t)(TME_PAD + width - 1)];
      }
    }
  }

  /* Top and bottom replicas */
  size_t top = (size_t)TME_PAD * (size_t)pitch;
  size_t bottom = (size_t)(TME_PAD + height - 1) * (size_t)pitch;
  for (int y = 0; y < TME_PAD; y++) {
    size_t above = (size_t)y * (size_t)pitch;
    size_t below = (size_t)(TME_PAD + height + y) * (size_t)pitch;
    memcpy(plane->trunc + above, plane->trunc + top, (size_t)pitch);
    memcpy(plane->trunc + below, plane->trunc + bottom, (size_t)pitch);
    if (plane->full) {
      memcpy(plane->full + above, plane->full + top, sizeof(uint16_t) * (size_t)pitch);
      memcpy(plane->full + below, plane->full + bottom, sizeof(uint16_t) * (size_t)pitch);
    }
  }

  /* Four phases of the 2:1 decimation for the D unit */
  int rows = height + 2 * TME_PAD;
  for (int phase = 0; phase < 4; phase++) {
    int px = phase & 1;
    int py = phase >> 1;
    plane->decimated[phase] = (uint8_t *)malloc((size_t)(pitch / 2) * (size_t)(rows / 2));
    for (int y = 0; y < rows / 2; y++)
      for (int x = 0; x < pitch / 2; x++)
        plane->decimated[phase][(size_t)y * (size_t)(pitch / 2) + (size_t)x] =
            plane->trunc[(size_t)(2 * y + py) * (size_t)pitch + (size_t)(2 * x + px)];
  }
}

void tme_plane_free(tme_plane_t *plane) {
  free(plane->trunc);
  free(plane->full);
  for (int phase = 0; phase < 4; phase++) free(plane->decimated[phase]);
  memset(plane, 0, sizeof(*plane));
}

/* Read bursts and marks */
static uint32_t round_up(uint32_t v, uint32_t m) { return (v + m - 1u) / m * m; }

static int burst_error(uint32_t addr, uint32_t bytes) { return tme_range_error(addr, bytes); }

static int source_error(int cx, int cy) {
  uint32_t bus = (uint32_t)build.bus_bytes;
  int samples = job.width - 64 * cx < 64 ? job.width - 64 * cx : 64;
  uint32_t bytes = round_up((uint32_t)(samples * job.bps), bus);
  int last_row = 64 * cy + 63 < job.height - 1 ? 64 * cy + 63 : job.height - 1;

  for (int y = 64 * cy; y <= last_row; y++) {
    uint32_t addr = job.src_base + (uint32_t)y * job.src_stride + (uint32_t)(64 * cx * job.bps);
    if (burst_error(addr, bytes)) return 1;
  }

  uint32_t qp_addr = job.qp_base + (uint32_t)cy * job.qp_stride + (uint32_t)cx;
  return burst_error(qp_addr & ~(bus - 1u), bus);
}

static int field_error(int cx, int cy) {
  if (!job.temporal) return 0;
  int entries = job.block_cols - 4 * cx < 4 ? job.block_cols - 4 * cx : 4;
  uint32_t bytes = round_up((uint32_t)(16 * entries), (uint32_t)build.bus_bytes);
  int last_row = 4 * cy + 3 < job.block_rows - 1 ? 4 * cy + 3 : job.block_rows - 1;

  for (int by = 4 * cy + 1; by <= last_row; by++) {
    uint32_t addr = job.fin_base + (uint32_t)by * job.fin_stride + (uint32_t)(64 * cx);
    if (burst_error(addr, bytes)) return 1;
  }
  return 0;
}

static void strip_errors(int cy, uint8_t *bad) {
  int first_row = 64 * cy - build.range_y - 3;
  int last_row = 64 * cy + 63 + build.range_y + 4;
  first_row = first_row < 0 ? 0 : first_row;
  last_row = last_row > job.height - 1 ? job.height - 1 : last_row;

  for (int s = 0; s < job.ctu_cols; s++) {
    int samples = job.width - 64 * s < 64 ? job.width - 64 * s : 64;
    uint32_t bytes = round_up((uint32_t)(samples * job.bps), (uint32_t)build.bus_bytes);
    bad[s] = 0;
    for (int l = 0; l < job.num_refs && !bad[s]; l++) {
      for (int y = first_row; y <= last_row; y++) {
        uint32_t addr =
            job.ref_base[l] + (uint32_t)y * job.ref_stride[l] + (uint32_t)(64 * s * job.bps);
        if (burst_error(addr, bytes)) {
          bad[s] = 1;
          break;
        }
      }
    }
  }
}

/* Record packing */
static void put_bits(uint32_t *word, int lo, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    if ((value >> i) & 1u)
      word[bit / 32] |= 1u << (bit % 32);
    else
      word[bit / 32] &= ~(1u << (bit % 32));
  }
}

static void pack_entry(uint32_t *word, const tme_entry_t *entry) {
  memset(word, 0, 16);
  if (entry->valid) {
    put_bits(word, 0, 16, (uint16_t)entry->mv_x);
    put_bits(word, 16, 16, (uint16_t)entry->mv_y);
    put_bits(word, 32, 24, entry->sad);
    put_bits(word, 56, 24, entry->satd);
    put_bits(word, 80, 28, entry->cost);
    put_bits(word, 108, 1, 1);
    put_bits(word, 110, 1, (uint64_t)entry->refined);
    put_bits(word, 111, 1, (uint64_t)entry->satd_valid);
  }
  put_bits(word, 109, 1, (uint64_t)entry->inside);
  put_bits(word, 112, 9, (uint64_t)entry->index);
}

static void pack_bi_entry(uint32_t *word, const tme_entry_t *entry) {
  memset(word, 0, 16);
  if (entry->valid) {
    put_bits(word, 0, 12, (uint64_t)(entry->mv_x & 0xFFF));
    put_bits(word, 12, 12, (uint64_t)(entry->mv_y & 0xFFF));
    put_bits(word, 24, 12, (uint64_t)(entry->mv1_x & 0xFFF));
    put_bits(word, 36, 12, (uint64_t)(entry->mv1_y & 0xFFF));
    put_bits(word, 48, 20, entry->sad);
    put_bits(word, 68, 24, entry->satd);
    put_bits(word, 92, 23, entry->cost);
    put_bits(word, 115, 1, 1);
    put_bits(word, 117, 1, (uint64_t)entry->refined);
    put_bits(word, 118, 1, 1);
  }
  put_bits(word, 116, 1, (uint64_t)entry->inside);
  put_bits(word, 119, 9, (uint64_t)entry->index);
}

/* Geometry of lane PU p */
static void lane_pu(int p, int *unit, int *pos) {
  if (p < build.pus_d) {
    *unit = 0;
    *pos = p;
  } else {
    *unit = 1 + (p - build.pus_d) / build.pus_quarter;
    *pos = (p - build.pus_d) % build.pus_quarter;
  }
}

static int pu_inside(int cx, int cy, int unit, int pos) {
  const tme_pu_t *pu = &tme_pu_lists(build.large, unit == 0)->pu[pos];
  int x;
  int y;
  int size;
  if (unit == 0) {
    x = 64 * cx;
    y = 64 * cy;
    size = 64;
  } else {
    x = 64 * cx + 32 * ((unit - 1) & 1) + pu->cu_x;
    y = 64 * cy + 32 * ((unit - 1) >> 1) + pu->cu_y;
    size = pu->cu_size;
  }
  return x + size <= job.width && y + size <= job.height;
}

/* Lane index of the 16x16 2Nx2N PU over block (bx, by) of a CTU */
static int block_pu(int bx, int by) {
  int quarter = (bx >> 1) + 2 * (by >> 1);
  int cu = (bx & 1) + 2 * (by & 1);
  return tme_lane_pu_index(&build, 1 + quarter, build.shapes * (1 + cu));
}

/* Predictors */
static int floor_shift(int64_t v, int s) { return (int)(v >= 0 ? v >> s : -((-v - 1) >> s) - 1); }

static void temporal_entry(int lane, int bx, int by, int *available, int *mv) {
  *available = 0;
  mv[0] = 0;
  mv[1] = 0;
  if (!job.temporal || bx >= job.block_cols || by >= job.block_rows) return;

  uint32_t addr = job.fin_base + (uint32_t)by * job.fin_stride + (uint32_t)(16 * bx);
  if (!((tme_mem_byte((uint32_t)(addr + 8u)) >> lane) & 1u)) return;

  for (int c = 0; c < 2; c++) {
    uint32_t a = addr + (uint32_t)(4 * lane + 2 * c);
    int v = (int16_t)(uint16_t)(tme_mem_byte(a) | (tme_mem_byte((uint32_t)(a + 1u)) << 8));
    int scaled = floor_shift((int64_t)v * job.tscale[lane] + 128, 8);
    mv[c] = scaled < -2048 ? -2048 : (scaled > 2047 ? 2047 : scaled);
  }
  *available = 1;
}

typedef struct {
  int valid;
  int mv[3][2];
} tme_left_t;

static void predictors(int lane, int cx, int cy, const tme_left_t *left, tme_pred_t *pred) {
  for (int u = 0; u < TME_UNITS; u++) {
    int left_ok = cx > job.tile_first && left->valid;
    const int *left_mv = left->mv[u == 0 ? 0 : (u <= 2 ? 1 : 2)];

    int tile_end = job.tile_first + job.tile_cols;
    int column = u == 0 ? (cx + 1 < tile_end ? 4 * cx + 4 : 4 * cx + 3)
                        : 4 * cx + ((u - 1) & 1 ? 3 : 1);
    int above_ok = cy > 0 && column < job.block_cols && line_buffer[lane][column].valid;
    const int *above_mv = line_buffer[lane][column].mv;

    int bx = u == 0 ? 4 * cx + 2 : 4 * cx + 2 * ((u - 1) & 1) + 1;
    int by = u == 0 ? 4 * cy + 2 : 4 * cy + 2 * ((u - 1) >> 1) + 1;
    int temporal_ok;
    int temporal_mv[2];
    temporal_entry(lane, bx, by, &temporal_ok, temporal_mv);

    for (int c = 0; c < 2; c++) {
      pred[u].mvp[c] = left_ok ? left_mv[c] : (above_ok ? above_mv[c] : (temporal_ok ? temporal_mv[c] : 0));
      pred[u].spatial[c] = left_ok ? left_mv[c] : (above_ok ? above_mv[c] : 0);
      pred[u].temporal[c] = temporal_ok ? temporal_mv[c] : 0;
    }
  }
}

/* Storage for a job's results */
static int reserve(void **buffer, size_t *room, size_t bytes) {
  if (bytes <= *room) return 1;
  void *grown = realloc(*buffer, bytes);
  if (!grown) return 0;
  *buffer = grown;
  *room = bytes;
  return 1;
}

static int reserve_results(void) {
  size_t ctus = (size_t)job.tile_cols * (size_t)job.ctu_rows;
  size_t record_bytes = ctus * (size_t)build.record_beats * 16u;
  size_t field_bytes = (size_t)job.block_cols * (size_t)job.block_rows * 16u;

  if (!reserve((void **)&records, &records_room, record_bytes)) return 0;
  if (!reserve((void **)&field, &field_room, field_bytes)) return 0;
  if (!reserve((void **)&cycles, &cycles_room, ctus * 2u * sizeof(int))) return 0;
  if (!reserve((void **)&stops, &stops_room, ctus * 2u * sizeof(int))) return 0;
  if (!reserve((void **)&marks, &marks_room, ctus)) return 0;
  if (!reserve((void **)&refine_log, &refine_log_room, ctus * sizeof(tme_ctu_refine_t))) return 0;
  memset(records, 0, record_bytes);
  memset(field, 0, field_bytes);
  memset(cycles, 0, ctus * 2u * sizeof(int));
  memset(stops, 0, ctus * 2u * sizeof(int));
  memset(marks, 0, ctus);
  memset(refine_log, 0, ctus * sizeof(tme_ctu_refine_t));
  return 1;
}

/* One CTU */
static void run_ctu(int cx, int cy, const uint8_t *strip_bad, tme_left_t *left) {
  static tme_lane_search_t search;
  static tme_entry_t entry[2][TME_MAX_PUS_LANE];
  static tme_entry_t bi[TME_TWO_NX_TWO_N];
  int index = cy * job.tile_cols + cx - job.tile_first;
  int tile_last = job.tile_first + job.tile_cols - 1;
  uint32_t *record = records + (size_t)index * (size_t)build.record_beats * 4u;
  int refine_on = refine_built && job.refine;
  int bi_on = bi_built && job.bi;

  /* Marks */
  int src_err = source_error(cx, cy);
  int fld_err = field_error(cx, cy);
  int strip_err = 0;
  int reach = build.range_x / 64 + 1;
  for (int s = cx - reach; s <= cx + reach; s++)
    if (s >= 0 && s < job.ctu_cols && strip_bad[s]) strip_err = 1;
  int marked = src_err || fld_err || strip_err;
  marks[index] = (uint8_t)marked;
  marked_total += marked;

  uint32_t qp_addr = job.qp_base + (uint32_t)cy * job.qp_stride + (uint32_t)cx;
  int qp = tme_mem_byte(qp_addr);
  qp = qp > 51 ? 51 : qp;
  int lambda = (int)(lambda_table[qp] & 0xFFFFu);

  /* Search, refinement and entries per lane */
  tme_pred_t pred[2][TME_UNITS];
  memset(pred, 0, sizeof(pred));
  for (int l = 0; l < build.lanes; l++) {
    int enabled = l < job.num_refs;
    if (enabled) {
      memset(&search, 0, sizeof(search));
      search.build = &build;
      search.job = &job;
      search.src = &src_plane;
      search.ref = &ref_plane[l];
      search.cx = cx;
      search.cy = cy;
      search.lambda = lambda;
      predictors(l, cx, cy, &left[l], search.pred);
      memcpy(pred[l], search.pred, sizeof(search.pred));
      tme_search_lane(&search);
      cycles[2 * index + l] = search.cycles;
      stops[2 * index + l] = search.stop;

      left[l].valid = !marked;
      for (int c = 0; c < 2; c++) {
        const tme_track_t *d = &search.track[0][0];
        const tme_track_t *q1 = &search.track[2][0];
        const tme_track_t *q3 = &search.track[4][0];
        left[l].mv[0][c] = 4 * (c ? d->mv_y : d->mv_x);
        left[l].mv[1][c] = 4 * (c ? q1->mv_y : q1->mv_x);
        left[l].mv[2][c] = 4 * (c ? q3->mv_y : q3->mv_x);
      }
    }

    for (int p = 0; p < build.pus_lane; p++) {
      int unit;
      int pos;
      lane_pu(p, &unit, &pos);
      tme_entry_t *e = &entry[l][p];
      memset(e, 0, sizeof(*e));
      e->index = p;
      e->inside = pu_inside(cx, cy, unit, pos);
      if (!enabled) continue;
      const tme_track_t *t = &search.track[unit][pos];
      e->valid = 1;
      e->mv_x = 4 * t->mv_x;
      e->mv_y = 4 * t->mv_y;
      e->sad = t->dist;
      e->cost = t->cost;
    }

    if (enabled && refine_on)
      tme_refine_lane(&build, &job, &src_plane, &ref_plane[l], cx, cy, lambda, pred[l], entry[l],
                      refine_log[index].trace[l]);
  }
  refine_log[index].lambda = lambda;
  memcpy(refine_log[index].pred, pred, sizeof(pred));

  for (int k = 0; k < TME_TWO_NX_TWO_N; k++) {
    int lane_index;
    if (k == 0)
      lane_index = 0;
    else {
      int quarter = (k - 1) / 21;
      int within = (k - 1) % 21;
      int pos = within == 0 ? 0 : (within <= 4 ? build.shapes * within : build.shapes * 5 + within - 5);
      lane_index = tme_lane_pu_index(&build, 1 + quarter, pos);
    }
    memset(&bi[k], 0, sizeof(bi[k]));
    bi[k].index = lane_index;
    bi[k].inside = entry[0][lane_index].inside;
  }
  if (build.bi && bi_on && !marked)
    tme_bi_entries(&build, &job, &src_plane, &ref_plane[0], &ref_plane[1], cx, cy, lambda,
                   pred[0], pred[1], entry[0], entry[1], bi);

  /* Entries that carry no result */
  for (int l = 0; l < build.lanes; l++) {
    for (int p = 0; p < build.pus_lane; p++) {
      int unit;
      int pos;
      lane_pu(p, &unit, &pos);
      int shape = tme_pu_lists(build.large, unit == 0)->pu[pos].shape;
      if (marked || (shape >= 5 && !job.amp)) entry[l][p].valid = 0;
    }
  }

  /* Header */
  uint32_t *beat = record;
  put_bits(beat, 0, 8, (uint64_t)cx);
  put_bits(beat, 8, 8, (uint64_t)cy);
  put_bits(beat, 16, 16, (uint64_t)job.tag);
  put_bits(beat, 56, 1, (uint64_t)marked);
  put_bits(beat, 57, 1, cx == tile_last);
  put_bits(beat, 58, 1, cx == tile_last && cy == job.ctu_rows - 1);
  put_bits(beat, 59, 1, (uint64_t)src_err);
  put_bits(beat, 60, 1, (uint64_t)strip_err);
  put_bits(beat, 61, 1, (uint64_t)fld_err);
  put_bits(beat, 62, 1, (uint64_t)refine_on);
  put_bits(beat, 63, 1, (uint64_t)job.temporal);
  put_bits(beat, 66, 2, (uint64_t)job.num_refs);
  put_bits(beat, 68, 1, job.metric == TME_METRIC_SAD);
  put_bits(beat, 69, 1, (uint64_t)job.bi);
  put_bits(beat, 112, 16, (uint64_t)(cy * job.ctu_cols + cx));
  if (!marked) {
    int stopped = 0;
    for (int l = 0; l < job.num_refs && l < build.lanes; l++) stopped |= stops[2 * index + l];
    budget_total += stopped;
    put_bits(beat, 32, 6, (uint64_t)qp);
    put_bits(beat, 40, 16, (uint64_t)lambda);
    for (int l = 0; l < job.num_refs && l < build.lanes; l++) {
      put_bits(beat, 64 + l, 1, (uint64_t)stops[2 * index + l]);
      put_bits(beat, 72 + 20 * l, 20, (uint64_t)cycles[2 * index + l]);
      for (int u = 0; u < TME_UNITS; u++) {
        put_bits(record + 4 * (1 + l), 24 * u, 12, (uint64_t)(pred[l][u].mvp[0] & 0xFFF));
        put_bits(record + 4 * (1 + l), 24 * u + 12, 12, (uint64_t)(pred[l][u].mvp[1] & 0xFFF));
      }
    }
  }

  for (int l = 0; l < build.lanes; l++)
    for (int p = 0; p < build.pus_lane; p++)
      pack_entry(record + 4 * (3 + l * build.pus_lane + p), &entry[l][p]);
  if (build.bi)
    for (int k = 0; k < TME_TWO_NX_TWO_N; k++)
      pack_bi_entry(record + 4 * (3 + 2 * build.pus_lane + k), &bi[k]);

  /* Line buffer and motion field */
  for (int bx = 0; bx < 4 && 4 * cx + bx < job.block_cols; bx++) {
    for (int l = 0; l < build.lanes; l++) {
      const tme_entry_t *e = &entry[l][block_pu(bx, 3)];
      tme_lb_entry_t *lb = &line_buffer[l][4 * cx + bx];
      lb->valid = l < job.num_refs && !marked;
      lb->mv[0] = lb->valid ? e->mv_x : 0;
      lb->mv[1] = lb->valid ? e->mv_y : 0;
    }
  }
  for (int by = 0; by < 4 && 4 * cy + by < job.block_rows; by++) {
    for (int bx = 0; bx < 4 && 4 * cx + bx < job.block_cols; bx++) {
      uint8_t *out = field + ((size_t)(4 * cy + by) * (size_t)job.block_cols + (size_t)(4 * cx + bx)) * 16u;
      memset(out, 0, 16);
      for (int l = 0; l < job.num_refs && l < build.lanes && !marked; l++) {
        const tme_entry_t *e = &entry[l][block_pu(bx, by)];
        out[4 * l] = (uint8_t)(e->mv_x & 0xFF);
        out[4 * l + 1] = (uint8_t)((e->mv_x >> 8) & 0xFF);
        out[4 * l + 2] = (uint8_t)(e->mv_y & 0xFF);
        out[4 * l + 3] = (uint8_t)((e->mv_y >> 8) & 0xFF);
        out[8] |= (uint8_t)(1u << l);
      }
    }
  }
}

/* Job */
int tme_model_run(void) {
  job_records = 0;
  marked_total = 0;
  budget_total = 0;
  if (queue_head == queue_tail) return 0;

  decode_job(queue[queue_head].word, &job);
  queue_head++;
  int reason = validate_job(&job);
  if (reason) return -reason;
  if (!reserve_results()) return 0;

  int want_full = (refine_built && job.refine) || (bi_built && job.bi);
  tme_plane_load(&src_plane, job.src_base, job.src_stride, job.width, job.height, job.bit10,
                 want_full);
  for (int l = 0; l < build.lanes; l++) {
    if (l < job.num_refs)
      tme_plane_load(&ref_plane[l], job.ref_base[l], job.ref_stride[l], job.width, job.height,
                     job.bit10, want_full);
    else
      tme_plane_free(&ref_plane[l]);
  }

  memset(line_buffer, 0, sizeof(line_buffer));
  uint8_t strip_bad[TME_MAX_CTU_COLS];
  tme_left_t left[2];
  for (int cy = 0; cy < job.ctu_rows; cy++) {
    strip_errors(cy, strip_bad);
    memset(left, 0, sizeof(left));
    for (int cx = job.tile_first; cx < job.tile_first + job.tile_cols; cx++)
      run_ctu(cx, cy, strip_bad, left);
  }

  job_records = job.tile_cols * job.ctu_rows;
  return job_records;
}

/* Results */
void tme_model_beat(int record, int beat, svBitVecVal *data) {
  for (int i = 0; i < 4; i++) data[i] = 0;
  if (record < 0 || record >= job_records || beat < 0 || beat >= build.record_beats) return;
  const uint32_t *word = records + ((size_t)record * (size_t)build.record_beats + (size_t)beat) * 4u;
  for (int i = 0; i < 4; i++) data[i] = word[i];
}

int tme_model_field_byte(unsigned int addr) {
  if (job_records == 0 || addr < job.fout_base) return -1;
  uint32_t offset = addr - job.fout_base;
  uint32_t by = offset / job.fout_stride;
  uint32_t bx = (offset % job.fout_stride) / 16u;
  if (by >= (uint32_t)job.block_rows || bx >= (uint32_t)job.block_cols) return -1;
  if (bx < 4u * (uint32_t)job.tile_first || bx >= 4u * (uint32_t)(job.tile_first + job.tile_cols))
    return -1;
  return field[((size_t)by * (size_t)job.block_cols + bx) * 16u + offset % 16u];
}

int tme_model_search_cycles(int record, int lane) {
  if (record < 0 || record >= job_records || lane < 0 || lane > 1) return 0;
  return cycles[2 * record + lane];
}

int tme_model_budget_stop(int record, int lane) {
  if (record < 0 || record >= job_records || lane < 0 || lane > 1) return 0;
  return stops[2 * record + lane];
}

int tme_model_marked(int record) {
  if (record < 0 || record >= job_records) return 0;
  return marks[record];
}

int tme_model_marked_count(void) { return marked_total; }

int tme_model_budget_count(void) { return budget_total; }

int tme_model_job_tag(void) { return job.tag; }

int tme_model_refine_trace(int record, int lane, int pu, int *int_x, int *int_y, int *half_x,
                           int *half_y) {
  if (record < 0 || record >= job_records || lane < 0 || lane >= build.lanes || pu < 0 ||
      pu >= build.pus_lane)
    return 0;
  const tme_refine_trace_t *t = &refine_log[record].trace[lane][pu];
  *int_x = t->int_mv[0];
  *int_y = t->int_mv[1];
  *half_x = t->half_mv[0];
  *half_y = t->half_mv[1];
  return t->refined;
}

int tme_model_refine_cost(int record, int lane, int pu, int qx, int qy, unsigned int *metric,
                          unsigned int *cost) {
  if (record < 0 || record >= job_records || lane < 0 || lane >= build.lanes ||
      lane >= job.num_refs || pu < 0 || pu >= build.pus_lane || !refine_built || !job.refine)
    return 0;
  uint32_t sad;
  uint32_t satd;
  int mvd_sum;
  const tme_ctu_refine_t *c = &refine_log[record];
  tme_refine_cost(&build, &job, &src_plane, &ref_plane[lane],
                  job.tile_first + record % job.tile_cols, record / job.tile_cols, c->lambda, c->pred[lane], pu, qx, qy, &sad, &satd, cost,
                  &mvd_sum);
  *metric = job.metric == TME_METRIC_SAD ? sad : satd;
  return 1;
}
