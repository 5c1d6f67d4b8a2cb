/* ==========================================================================
 * thm_regs.h : Thyme-MMSE registers and memory records
 * ========================================================================== */
#ifndef THM_REGS_H
#define THM_REGS_H

#include <stdint.h>

/* --------------------------------------------------------------------------
 * Register offsets
 * -------------------------------------------------------------------------- */
#define THM_ID                 0x000u
#define THM_CTRL               0x004u
#define THM_STATUS             0x008u
#define THM_ERR                0x00Cu
#define THM_IRQ_STATUS         0x010u
#define THM_IRQ_ENABLE         0x014u
#define THM_IRQ_COUNT          0x018u
#define THM_IRQ_TIMER          0x01Cu

#define THM_RING(r)            (0x040u + 0x20u * (r))
#define THM_R_BASE_LO(r)       (THM_RING(r) + 0x00u)
#define THM_R_BASE_HI(r)       (THM_RING(r) + 0x04u)
#define THM_R_SIZE(r)          (THM_RING(r) + 0x08u)
#define THM_R_HEAD(r)          (THM_RING(r) + 0x0Cu)
#define THM_R_TAIL(r)          (THM_RING(r) + 0x10u)
#define THM_R_ABORT(r)         (THM_RING(r) + 0x14u)

#define THM_C_BASE_LO          0x080u
#define THM_C_BASE_HI          0x084u
#define THM_C_SIZE             0x088u
#define THM_C_TAIL             0x08Cu
#define THM_C_HEAD             0x090u

#define THM_CYCLES_LO          0x100u
#define THM_CYCLES_HI          0x104u
#define THM_ABUSY_LO           0x108u
#define THM_ABUSY_HI           0x10Cu
#define THM_BBUSY_LO           0x110u
#define THM_BBUSY_HI           0x114u
#define THM_MBUSY_LO           0x118u
#define THM_MBUSY_HI           0x11Cu
#define THM_TASKS              0x120u
#define THM_IDBUSY_LO          0x124u
#define THM_IDBUSY_HI          0x128u
#define THM_MULTS              0x12Cu

/* --------------------------------------------------------------------------
 * Register fields
 * -------------------------------------------------------------------------- */
/* Bits outside the fields below read as zero, and writes ignore them. */
#define THM_ID_CODE_SHIFT      16
#define THM_ID_CODE_MASK       (0xFFFFu << THM_ID_CODE_SHIFT)
#define THM_ID_MAJOR_SHIFT     8
#define THM_ID_MAJOR_MASK      (0xFFu << THM_ID_MAJOR_SHIFT)
#define THM_ID_MINOR_SHIFT     0
#define THM_ID_MINOR_MASK      (0xFFu << THM_ID_MINOR_SHIFT)

#define THM_BLOCK_CODE         0x544Du
#define THM_RELEASE_MAJOR      1u
#define THM_RELEASE_MINOR      1u
#define THM_ID_VALUE           ((THM_BLOCK_CODE << THM_ID_CODE_SHIFT) | \
                                (THM_RELEASE_MAJOR << THM_ID_MAJOR_SHIFT) | \
                                (THM_RELEASE_MINOR << THM_ID_MINOR_SHIFT))

#define THM_MULTS_VALUE        236u            /* multipliers counted in MBUSY */

#define THM_CTRL_ENABLE        (1u << 0)
#define THM_CTRL_PERF_EN       (1u << 1)
#define THM_CTRL_PERF_CLEAR    (1u << 2)       /* acts only with byte 0 strobed, reads 0 */
#define THM_CTRL_READ_MASK     (THM_CTRL_ENABLE | THM_CTRL_PERF_EN)

#define THM_STATUS_BUSY         (1u << 0)
#define THM_STATUS_RING0_ACTIVE (1u << 1)
#define THM_STATUS_RING1_ACTIVE (1u << 2)
#define THM_STATUS_CPL_HOLD     (1u << 3)

#define THM_ERR_CPL_WRITE      (1u << 0)
#define THM_ERR_DOORBELL       (1u << 1)
#define THM_ERR_CONFIG         (1u << 2)

#define THM_IRQ_CPL            (1u << 0)
#define THM_IRQ_ERR            (1u << 1)

/* IRQ_COUNT and IRQ_TIMER act from the cycle after their write, also while
   completions wait. A threshold at or below the unacknowledged count then
   sets IRQ_STATUS.CPL, and a timeout at or below the running count expires
   the timer unless it has expired since its start. */
#define THM_IRQ_COUNT_MASK     0x0000FFFFu
#define THM_IRQ_TIMER_MASK     0x00FFFFFFu

#define THM_R_BASE_LO_MASK     0xFFFFFF80u     /* base bits 31:7 */
#define THM_R_BASE_HI_MASK     0x000000FFu     /* base bits 39:32 */
#define THM_R_INDEX_MASK       0x0000FFFFu     /* SIZE, HEAD and TAIL */
#define THM_R_ABORT_ABORT      (1u << 0)

#define THM_C_BASE_LO_MASK     0xFFFFFFC0u     /* base bits 31:6 */
#define THM_C_BASE_HI_MASK     0x000000FFu     /* base bits 39:32 */
#define THM_C_INDEX_MASK       0x0000FFFFu     /* SIZE, TAIL and HEAD */
#define THM_C_SIZE_MIN         2u              /* smallest C_SIZE taken */

/* --------------------------------------------------------------------------
 * Descriptor, 128 bytes
 * -------------------------------------------------------------------------- */
#define THM_PASS_FIRST         0u
#define THM_PASS_FEEDBACK      1u

#define THM_DESC_IRC           (1u << 1)       /* OR into the mode word of an IRC job */
#define THM_DESC_PREC          (1u << 2)       /* OR into the mode word of a precoder job */
#define THM_DESC_NORM          (1u << 3)       /* precoder normalization: 0 per layer, 1 total */

#define THM_QM_QPSK            0u
#define THM_QM_16QAM           1u
#define THM_QM_64QAM           2u
#define THM_QM_256QAM          3u

enum thm_buffer {
    THM_BUF_Y      = 0,
    THM_BUF_CHAN   = 1,
    THM_BUF_MF     = 2,
    THM_BUF_PRIOR  = 3,
    THM_BUF_LLR    = 4,
    THM_BUF_STAT   = 5,
    THM_NUM_BUFFERS
};

struct thm_buffer_ref {
    uint32_t base_lo;
    uint32_t base_hi;           /* bits 39:32 in [7:0] */
    uint32_t size;              /* bytes */
};

struct thm_descriptor {
    uint32_t tag;
    uint32_t mode;              /* [0] pass, [1] IRC, [2] PREC, [3] NORM, [7:4] NL, [10:8] ranges - 1,
                                   [31:16] variance floor u2.14 */
    uint32_t qm;                /* 2 bits per layer */
    uint32_t symbols;           /* [13:0] DMRS mask, [19:16] first, [23:20] last symbol */
    uint32_t prb_range[8];      /* [8:0] first PRB, [24:16] last PRB */
    struct thm_buffer_ref buffer[THM_NUM_BUFFERS];
    uint32_t reserved[2];
};

#define THM_DESC_MODE(pass, nl, nranges, floor) \
    (((uint32_t)(pass) & 1u) | (((uint32_t)(nl) & 0xFu) << 4) | \
     ((((uint32_t)(nranges) - 1u) & 7u) << 8) | (((uint32_t)(floor) & 0xFFFFu) << 16))
#define THM_DESC_SYMBOLS(mask, first, last) \
    (((uint32_t)(mask) & 0x3FFFu) | (((uint32_t)(first) & 0xFu) << 16) | \
     (((uint32_t)(last) & 0xFu) << 20))
#define THM_DESC_QM(layer, code) \
    (((uint32_t)(code) & 3u) << (2u * (uint32_t)(layer)))
#define THM_DESC_RANGE(first, last) \
    (((uint32_t)(first) & 0x1FFu) | (((uint32_t)(last) & 0x1FFu) << 16))

/* --------------------------------------------------------------------------
 * Completion entry, 64 bytes
 * -------------------------------------------------------------------------- */
#define THM_ST_DONE            0u
#define THM_ST_ABORTED         1u
#define THM_ST_DESC_ERR        2u
#define THM_ST_FETCH_ERR       3u
#define THM_ST_READ_ERR        4u
#define THM_ST_WRITE_ERR       5u

struct thm_completion {
    uint32_t tag;
    uint32_t source;            /* [15:0] descriptor index, [16] ring, [26:24] status */
    uint32_t tasks;             /* [15:0] tasks completed, [31:16] flagged segments */
    uint32_t llr_saturations;
    uint32_t hhy_saturations;
    int16_t  mean_sinr_db[8];   /* s7.8 dB */
    uint32_t cov_flagged;       /* [15:0] segments flagged by their covariance, also in tasks */
    uint32_t reserved[6];
};

#define THM_CPL_INDEX(e)       ((e)->source & 0xFFFFu)
#define THM_CPL_RING(e)        (((e)->source >> 16) & 1u)
#define THM_CPL_STATUS(e)      (((e)->source >> 24) & 7u)
#define THM_CPL_TASKS(e)       ((e)->tasks & 0xFFFFu)
#define THM_CPL_FLAGGED(e)     (((e)->tasks >> 16) & 0xFFFFu)
#define THM_CPL_COV_FLAGGED(e) ((e)->cov_flagged & 0xFFFFu)

/* --------------------------------------------------------------------------
 * Buffer layouts
 * -------------------------------------------------------------------------- */
#define THM_CHAN_STRIDE        576u
#define THM_MF_STRIDE          4992u
#define THM_IRC_CHAN_STRIDE    1152u
#define THM_IRC_MF_STRIDE      5376u

#define THM_Y_OFFSET(s, k) \
    ((3276u * (uint32_t)(s) + (uint32_t)(k)) * 64u)
#define THM_CHAN_OFFSET(o, r) \
    ((273u * (uint32_t)(o) + (uint32_t)(r)) * THM_CHAN_STRIDE)
#define THM_CHAN_COLUMN(l) \
    (64u * ((uint32_t)(l) + 1u))
#define THM_CHAN_N0(mantissa, exponent) \
    (((uint32_t)(mantissa) & 0xFFFFu) | (((uint32_t)(exponent) & 0x1Fu) << 16))
#define THM_MF_OFFSET(o, r, q, c) \
    ((273u * (uint32_t)(o) + (uint32_t)(r)) * THM_MF_STRIDE + (12u * (uint32_t)(q) + (uint32_t)(c)) * 32u)

/* IRC job */
#define THM_IRC_CHAN_OFFSET(o, r) \
    ((273u * (uint32_t)(o) + (uint32_t)(r)) * THM_IRC_CHAN_STRIDE)
#define THM_IRC_MF_OFFSET(o, r, q, c) \
    ((273u * (uint32_t)(o) + (uint32_t)(r)) * THM_IRC_MF_STRIDE + (12u * (uint32_t)(q) + (uint32_t)(c)) * 32u)

/* Covariance half of an IRC channel record, upper triangle of R row-major
   (i <= j). The quadrature part of a diagonal entry is ignored. */
#define THM_COV_OFFSET         576u
#define THM_COV_ENTRIES        136u
#define THM_COV_ENTRY(i, j) \
    (THM_COV_OFFSET + 4u * ((uint32_t)(i) * (31u - (uint32_t)(i)) / 2u + (uint32_t)(j)))
#define THM_COV_EXP_OFFSET     1120u
#define THM_COV_EXP_MASK       0x1Fu

/* Whitened Gram record of an IRC MF segment, written by the first pass and
   read by the feedback pass. Entry (i, j) of T~_w, i <= j, holds the in-phase
   and then the quadrature part, each s1.22 in 32 bits. */
#define THM_WHITE_OFFSET       4992u
#define THM_WHITE_BYTES        384u
#define THM_WHITE_ENTRY(i, j) \
    (8u * ((uint32_t)(i) * (15u - (uint32_t)(i)) / 2u + (uint32_t)(j)))
#define THM_WHITE_N0_OFFSET    288u
#define THM_WHITE_N0_MASK      0x00FFFFFFu     /* N0~_w, u1.22 */
#define THM_WHITE_EXP_OFFSET   292u
#define THM_WHITE_EXP_MASK     0x3Fu           /* block exponent */
#define THM_WHITE_COV_FLAG     (1u << 8)

/* --------------------------------------------------------------------------
 * Statistics record, 32 bytes
 * -------------------------------------------------------------------------- */
struct thm_statistics {
    uint32_t segment;           /* [8:0] PRB, [10:9] occasion, [11] flagged, [12] read error,
                                   [13] flagged by the covariance, [23:16] REs, [29:24] block exponent */
    uint32_t saturations;       /* [15:0] LLR, [31:16] H^H y */
    int16_t  sinr_db[8];        /* s7.8 dB */
    uint32_t reserved[2];
};

#define THM_STAT_PRB(s)        ((s)->segment & 0x1FFu)
#define THM_STAT_OCCASION(s)   (((s)->segment >> 9) & 3u)
#define THM_STAT_FLAGGED(s)    (((s)->segment >> 11) & 1u)
#define THM_STAT_READ_ERR(s)   (((s)->segment >> 12) & 1u)
#define THM_STAT_COV(s)        (((s)->segment >> 13) & 1u)
#define THM_STAT_RE_COUNT(s)   (((s)->segment >> 16) & 0xFFu)
#define THM_STAT_BLOCK_EXP(s)  (((s)->segment >> 24) & 0x3Fu)
#define THM_STAT_LLR_SAT(s)    ((s)->saturations & 0xFFFFu)
#define THM_STAT_HHY_SAT(s)    (((s)->saturations >> 16) & 0xFFFFu)

#endif
