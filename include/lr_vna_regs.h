#ifndef LR_VNA_REGS_H
#define LR_VNA_REGS_H

#include <stdint.h>

/* IDENTIFICATION AND CONTROL */
#define LR_ID                    0x000u
#define LR_BUILD                 0x004u
#define LR_CMD                   0x008u
#define LR_STATUS                0x00Cu
#define LR_IRQ_STATUS            0x010u
#define LR_IRQ_ENABLE            0x014u

#define LR_ID_VALUE              0x4C525641u

#define LR_BUILD_SLOTS_SHIFT     0u
#define LR_BUILD_SLOTS_MASK      0x000000FFu
#define LR_BUILD_LANES_SHIFT     8u
#define LR_BUILD_LANES_MASK      0x0000FF00u
#define LR_BUILD_DEPTH_SHIFT     16u
#define LR_BUILD_DEPTH_MASK      0x00FF0000u
#define LR_BUILD_VERSION_SHIFT   24u
#define LR_BUILD_VERSION_MASK    0xFF000000u

#define LR_CMD_SWEEP_ABORT       (1u << 0)
#define LR_CMD_PULSE_ABORT       (1u << 1)
#define LR_CMD_QUEUE_FLUSH       (1u << 2)

#define LR_STATUS_COUNT_MASK     0x0000001Fu
#define LR_STATUS_SWEEP_ACTIVE   (1u << 8)
#define LR_STATUS_PULSE_ACTIVE   (1u << 9)
#define LR_STATUS_BUS_FAULT      (1u << 10)
#define LR_STATUS_QUEUE_FULL     (1u << 11)

#define LR_IRQ_SWEEP_DONE        (1u << 0)
#define LR_IRQ_PULSE_DONE        (1u << 1)
#define LR_IRQ_SWEEP_ABNORMAL    (1u << 2)
#define LR_IRQ_PULSE_ABNORMAL    (1u << 3)
#define LR_IRQ_BUS_FAULT         (1u << 4)

/* JOB QUEUE */
#define LR_DESC(n)               (0x020u + 4u * (n))
#define LR_PUSH                  0x040u
#define LR_DESC_WORDS            8u
#define LR_QUEUE_DEPTH           16u

/* Descriptor word 0 */
#define LR_DESC0_KIND_MASK       0x00000003u
#define LR_DESC0_COMB            (1u << 2)
#define LR_DESC0_DIVIDE          (1u << 3)
#define LR_DESC0_TRACE_NORM      (1u << 4)
#define LR_DESC0_TRACE_ENABLE    (1u << 5)
#define LR_DESC0_IRQ_ON_DONE     (1u << 6)
#define LR_DESC0_TAG_SHIFT       8u
#define LR_DESC0_TAG_MASK        0x0000FF00u
#define LR_DESC0_FIT             (1u << 7)
#define LR_DESC0_REPEATS_SHIFT   16u
#define LR_DESC0_REPEATS_MASK    0x00070000u

#define LR_JOB_SEARCH            0u
#define LR_JOB_TRACK             1u
#define LR_JOB_READOUT           2u
#define LR_JOB_SEQUENCE          3u

/* Descriptor word 1 */
#define LR_DESC1_MASK_SHIFT      0u
#define LR_DESC1_MASK_MASK       0x0000FFFFu
#define LR_DESC1_POINTS_SHIFT    16u
#define LR_DESC1_POINTS_MASK     0x07FF0000u

/* Descriptor word 4 */
#define LR_DESC4_SETTLE_SHIFT    0u
#define LR_DESC4_SETTLE_MASK     0x0000FFFFu
#define LR_DESC4_DWELL_SHIFT     16u
#define LR_DESC4_DWELL_MASK      0x1FFF0000u

/* Descriptor words 2 to 4, readout job */
#define LR_PULSE_ROW_MASK        0x000003FFu
#define LR_PULSE_LENGTH_SHIFT    16u
#define LR_PULSE_LENGTH_MASK     0x07FF0000u
#define LR_DESC4_PERIOD_MASK     0x00FFFFFFu

/* Descriptor word 6, pulse side */
#define LR_DESC6_SHOTS_SHIFT     0u
#define LR_DESC6_SHOTS_MASK      0x0000FFFFu
#define LR_DESC6_PC_SHIFT        16u
#define LR_DESC6_PC_MASK         0x00FF0000u

/* Descriptor word 7 */
#define LR_DESC7_EXPECTED_MASK   0x0000007Fu
#define LR_DESC7_DESIGN_LIST     (1u << 7)
#define LR_DESC7_FREE_GAPS       (1u << 9)
#define LR_DESC7_ACQ_DELAY_SHIFT 16u
#define LR_DESC7_ACQ_DELAY_MASK  0xFFFF0000u

/* SIDE STATUS */
#define LR_SWEEP_BASE            0x050u
#define LR_PULSE_BASE            0x060u
#define LR_SIDE_RUN              0x0u
#define LR_SIDE_ABORT            0x4u
#define LR_SIDE_FAIL_ADDR        0x8u
#define LR_SWEEP_RUN             (LR_SWEEP_BASE + LR_SIDE_RUN)
#define LR_SWEEP_ABORT           (LR_SWEEP_BASE + LR_SIDE_ABORT)
#define LR_SWEEP_FAIL_ADDR       (LR_SWEEP_BASE + LR_SIDE_FAIL_ADDR)
#define LR_PULSE_RUN             (LR_PULSE_BASE + LR_SIDE_RUN)
#define LR_PULSE_ABORT           (LR_PULSE_BASE + LR_SIDE_ABORT)
#define LR_PULSE_FAIL_ADDR       (LR_PULSE_BASE + LR_SIDE_FAIL_ADDR)

#define LR_RUN_TAG_MASK          0x000000FFu
#define LR_RUN_ACTIVE            (1u << 8)
#define LR_RUN_LAST_TAG_SHIFT    16u
#define LR_RUN_LAST_TAG_MASK     0x00FF0000u
#define LR_RUN_LAST_STATUS_SHIFT 24u
#define LR_RUN_LAST_STATUS_MASK  0x0F000000u

#define LR_ABORT_STATUS_MASK     0x0000000Fu
#define LR_ABORT_RESP_SHIFT      4u
#define LR_ABORT_RESP_MASK       0x00000030u
#define LR_ABORT_TAG_SHIFT       8u
#define LR_ABORT_TAG_MASK        0x0000FF00u
#define LR_ABORT_VALID           (1u << 16)

#define LR_DONE_OK               0u
#define LR_DONE_HOST_ABORT       1u
#define LR_DONE_WATCHDOG         2u
#define LR_DONE_DESC_ERROR       3u
#define LR_DONE_AXI_ERROR        4u
#define LR_DONE_BUS_FAULT        5u
#define LR_DONE_RING_NOT_SET_UP  6u
#define LR_DONE_PROGRAM_ERROR    7u

/* SHADOWED CONFIGURATION */
#define LR_DELAY                 0x100u
#define LR_CLAMP                 0x104u
#define LR_MAG_SHIFT             0x108u
#define LR_SG_TAPS               0x10Cu
#define LR_SG_COEF(i)            (0x110u + 4u * (i))
#define LR_HYSTERESIS            0x120u
#define LR_PROMINENCE            0x124u
#define LR_TOLERANCE             0x128u
#define LR_MIN_SPACING           0x12Cu
#define LR_RETUNE_THRESHOLD      0x130u
#define LR_CAPTURE_RANGE         0x134u
#define LR_BUS_TIMEOUT           0x138u
#define LR_RINGDOWN              0x13Cu
#define LR_THRESH_MODE           0x140u
#define LR_HYST_MULT             0x144u
#define LR_PROM_MULT             0x148u
#define LR_LO_FREQ               0x14Cu
#define LR_FIT_RESIDUAL_LIMIT    0x150u

#define LR_CLAMP_MANT_MASK       0x00FFFFFFu
#define LR_CLAMP_EXP_SHIFT       24u
#define LR_CLAMP_EXP_MASK        0xFF000000u
#define LR_SG_TAPS_MIN           2u
#define LR_SG_TAPS_MAX           7u
#define LR_THRESH_NOISE          1u
#define LR_MULT_ONE              0x100u
#define LR_HYST_MULT_RESET       0x0040u
#define LR_PROM_MULT_RESET       0x0380u
#define LR_THRESH_MODE_RESET     LR_THRESH_NOISE
#define LR_MIN_SPACING_RESET     0x01000000u
#define LR_LO_FREQ_UNITS_MASK    0x7FFFFFFFu
#define LR_LO_FREQ_LOWER         0x80000000u
#define LR_FIT_RESIDUAL_RESET    0x000CCCCDu

/* RINGS */
#define LR_RING_TRACE            0u
#define LR_RING_REPORT           1u
#define LR_RING_READOUT          2u
#define LR_RING(r)               (0x200u + 0x20u * (r))
#define LR_RING_BASE(r)          (LR_RING(r) + 0x0u)
#define LR_RING_SIZE(r)          (LR_RING(r) + 0x4u)
#define LR_RING_HEAD(r)          (LR_RING(r) + 0x8u)
#define LR_RING_TAIL(r)          (LR_RING(r) + 0xCu)
#define LR_RING_MIN_SIZE(r)      (LR_RING(r) + 0x10u)
#define LR_RING_OFFSET_MASK      0x00FFFFF8u
#define LR_SHOT_DROPS            0x260u
#define LR_CAND_DROPS            0x264u

/* TONE TABLE */
#define LR_TONE_STAGE(s)         (0x400u + 0x10u * (s))
#define LR_TONE_ACTIVE(s)        (0x600u + 0x10u * (s))
#define LR_TONE_FREQ             0x0u
#define LR_TONE_AMP              0x4u
#define LR_TONE_ANGLE            0x8u
#define LR_TONE_THRESHOLD        0xCu
#define LR_TONE_COMMIT           0x500u
#define LR_TONE_PENDING          0x504u

/* PULSE-SIDE MEMORIES */
#define LR_MEM_SELECT            0x800u
#define LR_MEM_ADDR              0x804u
#define LR_MEM_DATA              0x808u

#define LR_MEM_ENVELOPE          0u
#define LR_MEM_WEIGHT            1u
#define LR_MEM_PROGRAM           2u
#define LR_MEM_DESIGN_LIST       3u

/* RECORDS */
#define LR_REC_PAD               0x00u
#define LR_REC_TRACE             0x01u
#define LR_REC_DIP               0x02u
#define LR_REC_ASSIGN            0x03u
#define LR_REC_SEGMENT           0x04u
#define LR_REC_ERROR             0x05u
#define LR_REC_DONE              0x06u
#define LR_REC_TRACK             0x07u
#define LR_REC_FIT               0x08u
#define LR_REC_SHOT              0x10u
#define LR_REC_ACQ               0x11u

#define LR_REC_KIND(h)           ((uint32_t)((h) & 0xFFu))
#define LR_REC_LENGTH(h)         ((uint32_t)(((h) >> 8) & 0xFFu))
#define LR_REC_TAG(h)            ((uint32_t)(((h) >> 16) & 0xFFu))
#define LR_REC_AUX(h)            ((uint32_t)(((h) >> 24) & 0xFFu))
#define LR_REC_SEQ(h)            ((uint32_t)(((h) >> 32) & 0xFFFFu))
#define LR_REC_INFO(h)           ((uint32_t)(((h) >> 48) & 0xFFFFu))

/* Error record word 3 */
#define LR_ERR_AXI_ADDR(w)       ((uint32_t)((w) & 0xFFFFFFFFu))
#define LR_ERR_AXI_RESP(w)       ((uint32_t)(((w) >> 32) & 0x3u))
#define LR_ERR_AXI_ERROR         (1ull << 34)
#define LR_ERR_BUS_FAULT         (1ull << 35)
#define LR_ERR_WATCHDOG          (1ull << 36)
#define LR_ERR_DESC_ERROR        (1ull << 37)
#define LR_ERR_FIFO_OVERFLOW     (1ull << 38)
#define LR_ERR_CAND_OVERFLOW     (1ull << 39)
#define LR_ERR_HOST_ABORT        (1ull << 40)
#define LR_ERR_ILLEGAL_INSTR     (1ull << 41)
#define LR_ERR_STACK_OVERFLOW    (1ull << 42)
#define LR_ERR_STACK_UNDERFLOW   (1ull << 43)
#define LR_ERR_PC_OVERRUN        (1ull << 44)
#define LR_ERR_OVERLAP           (1ull << 45)
#define LR_ERR_RING_NOT_SET_UP   (1ull << 46)

/* FIT record: status and window kind in the header's information field */
#define LR_FIT_STATUS(h)         ((uint32_t)(((h) >> 48) & 0xFFu))
#define LR_FIT_WINDOW(h)         ((uint32_t)(((h) >> 56) & 0x3u))
#define LR_FIT_FLAGGED_POINTS    (1u << 0)
#define LR_FIT_DEGENERATE        (1u << 1)
#define LR_FIT_NO_CROSSING       (1u << 2)
#define LR_FIT_AMBIGUOUS         (1u << 3)
#define LR_FIT_QI_NOT_POSITIVE   (1u << 4)
#define LR_FIT_NO_LO             (1u << 5)
#define LR_FIT_RESIDUAL_HIGH     (1u << 6)
#define LR_FIT_NO_RESULT         (1u << 7)
#define LR_FIT_F0_WORD(w1)       ((uint32_t)((w1) & 0xFFFFFFFFu))
#define LR_FIT_F0_FRAC(w1)       ((uint32_t)(((w1) >> 32) & 0xFFFFu))
#define LR_FIT_POINTS(w1)        ((uint32_t)(((w1) >> 48) & 0x7FFu))

/* Sequencer instructions, bits 63:60 */
#define LR_OP_PLAY               0x1u
#define LR_OP_ACQUIRE            0x2u
#define LR_OP_WAIT               0x3u
#define LR_OP_BRANCH             0x4u
#define LR_OP_TRIGGER            0x5u
#define LR_OP_LOOP               0x6u
#define LR_OP_NEXT               0x7u
#define LR_OP_END                0x8u
#define LR_OP_SHIFT              60u
#define LR_WAIT_CYCLES           0u
#define LR_WAIT_TRIGGER          1u
#define LR_WAIT_RESULT           2u
#define LR_WAIT_MODE_SHIFT       32u
#define LR_WAIT_FREE             (1ull << 34)
#define LR_ACQ_RECORD            (1ull << 26)

/* Done record: candidates in the header, the rest in word 1 */
#define LR_DONE_CANDIDATES(h)    LR_REC_INFO(h)
#define LR_DONE_STATUS(w)        ((uint32_t)((w) & 0xFu))
#define LR_DONE_POINTS(w)        ((uint32_t)(((w) >> 16) & 0xFFFFu))
#define LR_DONE_CYCLES(w)        ((uint32_t)((w) >> 32))

/* ASSIGN record: header auxiliary and information fields, word 2 */
#define LR_ASSIGN_SLOT_VALID     0x80u
#define LR_ASSIGN_SLOT(aux)      ((uint32_t)((aux) & 0xFu))
#define LR_ASSIGN_MATCHED        (1u << 0)
#define LR_ASSIGN_ASSIGNED       (1u << 1)
#define LR_ASSIGN_MISSING        (1u << 2)
#define LR_ASSIGN_EXTRA          (1u << 3)
#define LR_ASSIGN_MERGED         (1u << 4)
#define LR_ASSIGN_WIDE           (1u << 5)
#define LR_ASSIGN_SPACING        (1u << 6)
#define LR_ASSIGN_UNRELIABLE     (1u << 7)
#define LR_ASSIGN_NO_SLOT        (1u << 8)
#define LR_ASSIGN_RESEARCHED     (1u << 9)
#define LR_ASSIGN_FROM_RESEARCH  (1u << 10)
#define LR_ASSIGN_FREQ(w)        ((uint32_t)((w) & 0xFFFFFFFFu))
#define LR_ASSIGN_DESIGN(w)      ((uint32_t)(((w) >> 32) & 0x7Fu))
#define LR_ASSIGN_IS_DESIGN(w)   ((uint32_t)(((w) >> 39) & 0x1u))
#define LR_ASSIGN_CAND_FLAGS(w)  ((uint32_t)(((w) >> 40) & 0xFFu))
#define LR_ASSIGN_CAND_SLOT(w)   ((uint32_t)(((w) >> 48) & 0xFu))

#endif
