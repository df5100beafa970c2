/* Tealby-ME register map: byte offsets from the APB base, field masks and shifts */
#ifndef TME_REGS_H
#define TME_REGS_H

/* Control and status */
#define TME_ID 0x000u
#define TME_BUILD 0x004u
#define TME_STATUS 0x008u
#define TME_ABORT 0x00Cu
#define TME_INT_STATUS 0x010u
#define TME_INT_ENABLE 0x014u
#define TME_DONE_INFO 0x018u
#define TME_REJECT_INFO 0x01Cu
#define TME_ABORT_INFO 0x020u
#define TME_PUSH 0x024u
#define TME_CYCLES 0x028u
#define TME_BUDGET_INFO 0x02Cu
#define TME_ERR_ADDR 0x030u
#define TME_ERR_INFO 0x034u

/* Staging set of the next job */
#define TME_JOB_SIZE 0x040u
#define TME_JOB_CTRL 0x044u
#define TME_JOB_RANGE 0x048u
#define TME_JOB_BUDGET 0x04Cu
#define TME_SRC_BASE 0x050u
#define TME_SRC_STRIDE 0x054u
#define TME_REF0_BASE 0x058u
#define TME_REF0_STRIDE 0x05Cu
#define TME_REF1_BASE 0x060u
#define TME_REF1_STRIDE 0x064u
#define TME_QP_BASE 0x068u
#define TME_QP_STRIDE 0x06Cu
#define TME_FIN_BASE 0x070u
#define TME_FIN_STRIDE 0x074u
#define TME_FOUT_BASE 0x078u
#define TME_FOUT_STRIDE 0x07Cu
#define TME_TSCALE 0x080u
#define TME_JOB_FME 0x084u
#define TME_JOB_TILE 0x088u

/* Running job's copy of a staging register, zero when idle */
#define TME_SHADOW(stage_offset) ((stage_offset) + 0x080u)
#define TME_SHADOW_FIRST 0x0C0u
#define TME_SHADOW_LAST 0x108u

/* Engine windows of tme_tile2, selected by address bit 12 */
#define TME_TILE2_ENGINE(engine) (0x1000u * (unsigned)(engine))

/* Tables, writable only while idle with an empty queue */
#define TME_LAMBDA(qp) (0x200u + 4u * (unsigned)(qp))
#define TME_STEP_LO(prog, step) (0x400u + 64u * (unsigned)(prog) + 8u * (unsigned)(step))
#define TME_STEP_HI(prog, step) (TME_STEP_LO(prog, step) + 4u)

#define TME_NUM_QP 52u
#define TME_NUM_PROGRAMS 16u
#define TME_STEPS_PER_PROGRAM 8u
#define TME_QUEUE_DEPTH 4u

/* ID */
#define TME_ID_VALUE 0x544D4530u

/* BUILD */
#define TME_BUILD_LANES_MASK 0x00000003u
#define TME_BUILD_LANES_SHIFT 0
#define TME_BUILD_AMP (1u << 2)
#define TME_BUILD_BI (1u << 3)
#define TME_BUILD_TEN_BIT (1u << 4)
#define TME_BUILD_RANGE_X_MASK 0x0000FF00u
#define TME_BUILD_RANGE_X_SHIFT 8
#define TME_BUILD_RANGE_Y_MASK 0x00FF0000u
#define TME_BUILD_RANGE_Y_SHIFT 16
#define TME_BUILD_ARRAY_MASK 0xFF000000u
#define TME_BUILD_ARRAY_SHIFT 24

/* STATUS */
#define TME_STATUS_BUSY (1u << 0)
#define TME_STATUS_DRAINING (1u << 1)
#define TME_STATUS_QUEUE_MASK 0x0000001Cu
#define TME_STATUS_QUEUE_SHIFT 2
#define TME_STATUS_QUEUE_FULL (1u << 5)
#define TME_STATUS_TAG_MASK 0xFFFF0000u
#define TME_STATUS_TAG_SHIFT 16

/* ABORT */
#define TME_ABORT_TAG_MASK 0x0000FFFFu

/* INT_STATUS and INT_ENABLE */
#define TME_INT_DONE (1u << 0)
#define TME_INT_REJECTED (1u << 1)
#define TME_INT_MARKED (1u << 2)
#define TME_INT_WRITE_ERROR (1u << 3)
#define TME_INT_OVERFLOW (1u << 4)
#define TME_INT_ABORT_DONE (1u << 5)
#define TME_INT_BUDGET_STOP (1u << 6)
#define TME_INT_ALL 0x0000007Fu

/* DONE_INFO */
#define TME_DONE_TAG_MASK 0x0000FFFFu
#define TME_DONE_TAG_SHIFT 0
#define TME_DONE_MARKED_MASK 0xFFFF0000u
#define TME_DONE_MARKED_SHIFT 16

/* REJECT_INFO */
#define TME_REJECT_TAG_MASK 0x0000FFFFu
#define TME_REJECT_TAG_SHIFT 0
#define TME_REJECT_REASON_MASK 0x000F0000u
#define TME_REJECT_REASON_SHIFT 16

/* Reject reasons, in the order the checks are applied */
#define TME_REJECT_SIZE 1u
#define TME_REJECT_DEPTH 2u
#define TME_REJECT_ALIGN 3u
#define TME_REJECT_STRIDE 4u
#define TME_REJECT_REFS 5u
#define TME_REJECT_RANGE 6u
#define TME_REJECT_BUDGET 7u
#define TME_REJECT_PROGRAM 8u
#define TME_REJECT_FEATURE 9u
#define TME_REJECT_METRIC 10u
#define TME_REJECT_TILE_EMPTY 11u
#define TME_REJECT_TILE_PAST 12u
#define TME_REJECT_TILE_WIDE 13u

/* ABORT_INFO */
#define TME_ABORT_INFO_TAG_MASK 0x0000FFFFu
#define TME_ABORT_INFO_TAG_SHIFT 0
#define TME_ABORT_INFO_STOPPED (1u << 16)

/* BUDGET_INFO, records of the last completed job with a budget stop in any lane */
#define TME_BUDGET_COUNT_MASK 0x0000FFFFu

/* ERR_INFO, first error response of the running or last job; ERR_ADDR holds its burst address */
#define TME_ERR_CAPTURED (1u << 0)
#define TME_ERR_STREAM_MASK 0x0000000Eu
#define TME_ERR_STREAM_SHIFT 1
#define TME_ERR_RESP_MASK 0x00000030u
#define TME_ERR_RESP_SHIFT 4
#define TME_ERR_TAG_MASK 0xFFFF0000u
#define TME_ERR_TAG_SHIFT 16

/* Streams of ERR_INFO */
#define TME_ERR_SOURCE 0u
#define TME_ERR_QP 1u
#define TME_ERR_STRIP_L0 2u
#define TME_ERR_STRIP_L1 3u
#define TME_ERR_FIELD_IN 4u
#define TME_ERR_FIELD_OUT 5u

/* JOB_SIZE, in samples */
#define TME_JOB_WIDTH_MASK 0x00003FFFu
#define TME_JOB_WIDTH_SHIFT 0
#define TME_JOB_HEIGHT_MASK 0x1FFF0000u
#define TME_JOB_HEIGHT_SHIFT 16

/* JOB_CTRL */
#define TME_JOB_TEN_BIT (1u << 0)
#define TME_JOB_REFS_MASK 0x00000006u
#define TME_JOB_REFS_SHIFT 1
#define TME_JOB_TEMPORAL (1u << 3)
#define TME_JOB_REFINE (1u << 4)
#define TME_JOB_AMP (1u << 5)
#define TME_JOB_BI (1u << 6)
#define TME_JOB_PROGRAM_MASK 0x00000F00u
#define TME_JOB_PROGRAM_SHIFT 8
#define TME_JOB_TAG_MASK 0xFFFF0000u
#define TME_JOB_TAG_SHIFT 16

/* JOB_TILE, in CTU columns; a count of 0 runs to the picture's last column */
#define TME_JOB_TILE_FIRST_MASK 0x0000007Fu
#define TME_JOB_TILE_FIRST_SHIFT 0
#define TME_JOB_TILE_COLS_MASK 0x00FF0000u
#define TME_JOB_TILE_COLS_SHIFT 16

/* Picture limits in samples, and the widest tile */
#define TME_MAX_WIDTH 8192u
#define TME_MAX_HEIGHT 4352u
#define TME_MAX_TILE_WIDTH 4096u

/* JOB_RANGE, integer samples, 128 written as 0x80 */
#define TME_JOB_RANGE_X_MASK 0x000000FFu
#define TME_JOB_RANGE_X_SHIFT 0
#define TME_JOB_RANGE_Y_MASK 0x00FF0000u
#define TME_JOB_RANGE_Y_SHIFT 16

/* JOB_BUDGET, cycles per lane per CTU */
#define TME_JOB_BUDGET_MASK 0x000FFFFFu

/* TSCALE, signed, 256 is 1.0 */
#define TME_TSCALE_L0_MASK 0x0000FFFFu
#define TME_TSCALE_L0_SHIFT 0
#define TME_TSCALE_L1_MASK 0xFFFF0000u
#define TME_TSCALE_L1_SHIFT 16

/* JOB_FME, deciding metric and residual clip in 8-bit units (0 for no clip) */
#define TME_JOB_METRIC_MASK 0x00000003u
#define TME_JOB_METRIC_SHIFT 0
#define TME_JOB_METRIC_SATD 0u
#define TME_JOB_METRIC_SAD 1u
#define TME_JOB_CLIP_MASK 0x0000FF00u
#define TME_JOB_CLIP_SHIFT 8

/* Bases and strides must be multiples of this many bytes */
#define TME_ALIGN_BYTES 64u

/* LAMBDA entry, unsigned with 4 fraction bits */
#define TME_LAMBDA_MASK 0x0000FFFFu

/* Step word, low half */
#define TME_STEP_SRC_MASK 0x00000007u
#define TME_STEP_SRC_SHIFT 0
#define TME_STEP_LAST (1u << 3)
#define TME_STEP_RATE_MASK 0x00000030u
#define TME_STEP_RATE_SHIFT 4
#define TME_STEP_OFF_X_MASK 0x0000FF00u
#define TME_STEP_OFF_X_SHIFT 8
#define TME_STEP_OFF_Y_MASK 0x00FF0000u
#define TME_STEP_OFF_Y_SHIFT 16

/* Step word, high half */
#define TME_STEP_HALF_W_MASK 0x000000FFu
#define TME_STEP_HALF_W_SHIFT 0
#define TME_STEP_HALF_H_MASK 0x0000FF00u
#define TME_STEP_HALF_H_SHIFT 8
#define TME_STEP_CORNER_MASK 0x00FF0000u
#define TME_STEP_CORNER_SHIFT 16

/* Start sources */
#define TME_SRC_ZERO 0u
#define TME_SRC_SPATIAL 1u
#define TME_SRC_TEMPORAL 2u
#define TME_SRC_MVP 3u
#define TME_SRC_PRIOR 4u

#endif
