/* Tealby-ME reference model and shared memory image, C side of the DPI */
#ifndef TME_MODEL_H
#define TME_MODEL_H

#include <stdint.h>

#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define TME_MODEL_HAVE_SVDPI 1
#endif
#endif
#ifndef TME_MODEL_HAVE_SVDPI
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* Memory image shared by the DRAM model and the reference model. Accesses
   beyond the image read as zero and write nothing. */
void tb_mem_init(unsigned int bytes);
void tb_mem_write8(unsigned int addr, unsigned int value);
unsigned int tb_mem_read8(unsigned int addr);
void tb_mem_write64(unsigned int addr, unsigned long long value);
unsigned long long tb_mem_read64(unsigned int addr);
unsigned int tb_mem_size(void);

/* Build and reset. tme_model_init selects the build and clears everything,
   error ranges included. tme_model_reset does what rst_ni does to the block
   (staging, queue, lambda table, microcode) and keeps the build, the image,
   the error ranges and the refinement switches. */
void tme_model_init(int large);
void tme_model_reset(void);

/* Register writes, every one the test makes and in order. When the block
   answers a write with PSLVERR (a PUSH to a full queue, a table write while
   busy), call tme_model_apb_refused right after it so that the model drops
   that write as the block did. */
void tme_model_apb_write(unsigned int offset, unsigned int value);
void tme_model_apb_refused(void);
int tme_model_queue_count(void);

/* Read errors. A burst is answered with SLVERR when any of its bytes lies in
   one of the ranges [lo, hi). tme_model_read_error tells the DRAM model the
   same thing for a burst of the given bytes. */
void tme_model_error_range(unsigned int lo, unsigned int hi);
void tme_model_error_clear(void);
int tme_model_read_error(unsigned int addr, unsigned int bytes);

/* Job. tme_model_run pops the head of the queue and runs it against the
   current image. It returns the number of records, the negated reject reason
   of a rejected job, or 0 with an empty queue. Its results stay until the
   next run. */
int tme_model_run(void);
int tme_model_record_beats(void);
void tme_model_beat(int record, int beat, svBitVecVal *data);
int tme_model_field_byte(unsigned int addr);
int tme_model_search_cycles(int record, int lane);
int tme_model_budget_stop(int record, int lane);
int tme_model_marked(int record);
int tme_model_marked_count(void);
int tme_model_budget_count(void);
int tme_model_job_tag(void);

/* Refinement of a lane PU of the last job, in quarter samples. tme_model_refine_trace gives
   the integer best and the half-sample winner and returns whether the PU was refined.
   tme_model_refine_cost gives the deciding metric and cost of any position, and returns 0
   when the job did not refine. */
int tme_model_refine_trace(int record, int lane, int pu, int *int_x, int *int_y, int *half_x,
                           int *half_y);
int tme_model_refine_cost(int record, int lane, int pu, int qx, int qy, unsigned int *metric,
                          unsigned int *cost);

/* Both switches start cleared, and a job's refinement or bi-prediction flag
   is then run as if clear. The testbench sets them for the features the block
   has. */
void tme_model_build_refinement(int built);
void tme_model_build_bi(int built);

#ifdef __cplusplus
}
#endif

#endif
