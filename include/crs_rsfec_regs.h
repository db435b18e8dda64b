#ifndef CRS_RSFEC_REGS_H
#define CRS_RSFEC_REGS_H

#include <stdint.h>

/* register offsets */
#define CRS_REG_ID           0x000u
#define CRS_REG_BUILD        0x004u
#define CRS_REG_LIMITS       0x008u
#define CRS_REG_PROF_NK      0x010u
#define CRS_REG_PROF_CTL     0x014u
#define CRS_REG_COMMIT       0x018u
#define CRS_REG_STATUS       0x01Cu
#define CRS_REG_IRQ_STATUS   0x020u
#define CRS_REG_IRQ_ENABLE   0x024u
#define CRS_REG_CNT_CW       0x030u
#define CRS_REG_CNT_CORR     0x034u
#define CRS_REG_CNT_RESCUE   0x038u
#define CRS_REG_CNT_TIMEOUT  0x03Cu
#define CRS_REG_CNT_FAIL     0x040u
#define CRS_REG_CNT_FRAMING  0x044u
#define CRS_REG_CNT_OVERRUN  0x048u
#define CRS_REG_CNT_CLEAR    0x04Cu
#define CRS_REG_CNT_ERS      0x050u
#define CRS_REG_CNT_ERS_DROP 0x054u

/* header code banks */
#define CRS_HBANK0_BASE      0x1000u
#define CRS_HBANK1_BASE      0x2000u
#define CRS_HBANK_SIZE       0x1000u

/* ID */
#define CRS_ID_MAGIC_SHIFT       16u
#define CRS_ID_MAGIC_MASK        0xFFFF0000u
#define CRS_ID_MAGIC             0xC5ECu
#define CRS_ID_SYM_BITS_SHIFT    8u
#define CRS_ID_SYM_BITS_MASK     0x0000FF00u
#define CRS_ID_BEAT_SYMS_SHIFT   0u
#define CRS_ID_BEAT_SYMS_MASK    0x000000FFu

/* BUILD */
#define CRS_BUILD_N_MAX_SHIFT    0u
#define CRS_BUILD_N_MAX_MASK     0x000003FFu
#define CRS_BUILD_ETA_MAX_SHIFT  12u
#define CRS_BUILD_ETA_MAX_MASK   0x00007000u
#define CRS_BUILD_PAR_MAX_SHIFT  16u
#define CRS_BUILD_PAR_MAX_MASK   0x003F0000u
#define CRS_BUILD_ERS_RUNS_SHIFT 24u
#define CRS_BUILD_ERS_RUNS_MASK  0x07000000u

/* LIMITS */
#define CRS_LIMITS_ILV_LIMIT_SHIFT    0u
#define CRS_LIMITS_ILV_LIMIT_MASK     0x00000007u
#define CRS_LIMITS_HDR_CONTEXTS_SHIFT 8u
#define CRS_LIMITS_HDR_CONTEXTS_MASK  0x00001F00u
#define CRS_LIMITS_HDR_ROWS_SHIFT     16u
#define CRS_LIMITS_HDR_ROWS_MASK      0x001F0000u
#define CRS_LIMITS_HDR_BITS_SHIFT     23u
#define CRS_LIMITS_HDR_BITS_MASK      0xFF800000u

/* PROF_NK */
#define CRS_PROF_NK_N_SHIFT      0u
#define CRS_PROF_NK_N_MASK       0x000003FFu
#define CRS_PROF_NK_K_SHIFT      16u
#define CRS_PROF_NK_K_MASK       0x03FF0000u
#define CRS_PROF_NK_ERS_MAX_SHIFT 26u
#define CRS_PROF_NK_ERS_MAX_MASK 0xFC000000u

/* PROF_CTL */
#define CRS_PROF_CTL_T_SHIFT     0u
#define CRS_PROF_CTL_T_MASK      0x0000001Fu
#define CRS_PROF_CTL_ETA_SHIFT   8u
#define CRS_PROF_CTL_ETA_MASK    0x00000700u
#define CRS_PROF_CTL_SOFT_SHIFT  12u
#define CRS_PROF_CTL_SOFT_MASK   0x00001000u
#define CRS_PROF_CTL_HBANK_SHIFT 16u
#define CRS_PROF_CTL_HBANK_MASK  0x00030000u
#define CRS_PROF_CTL_ILV_SHIFT   20u
#define CRS_PROF_CTL_ILV_MASK    0x00300000u
#define CRS_PROF_CTL_TAG_SHIFT   24u
#define CRS_PROF_CTL_TAG_MASK    0xFF000000u

#define CRS_HBANK_NONE           0u
#define CRS_HBANK_0              1u
#define CRS_HBANK_1              2u

/* interleave depth I = 1 << ilv */
#define CRS_ILV_1                0u
#define CRS_ILV_2                1u
#define CRS_ILV_4                2u

/* COMMIT */
#define CRS_COMMIT_RX            0x00000001u
#define CRS_COMMIT_TX            0x00000002u

/* STATUS */
#define CRS_STATUS_RX_TAG_SHIFT  0u
#define CRS_STATUS_RX_TAG_MASK   0x000000FFu
#define CRS_STATUS_TX_TAG_SHIFT  8u
#define CRS_STATUS_TX_TAG_MASK   0x0000FF00u
#define CRS_STATUS_RX_PEND       0x00010000u
#define CRS_STATUS_TX_PEND       0x00020000u
#define CRS_STATUS_HBANK0_VALID  0x00040000u
#define CRS_STATUS_HBANK1_VALID  0x00080000u

/* IRQ_STATUS and IRQ_ENABLE */
#define CRS_IRQ_UNCORR           0x00000001u
#define CRS_IRQ_TIMEOUT          0x00000002u
#define CRS_IRQ_FRAMING          0x00000004u
#define CRS_IRQ_OVERRUN          0x00000008u
#define CRS_IRQ_MARKER           0x00000010u
#define CRS_IRQ_ALL              0x0000001Fu

/* CNT_CLEAR, bit i for the counter at CNT_CW + 4 * i, bit 7 reserved */
#define CRS_CNT_NUM              9u
#define CRS_CNT_CLEAR_BIT(reg)   (1u << (((reg) - CRS_REG_CNT_CW) >> 2))
#define CRS_CNT_CLEAR_ALL        0x0000037Fu

/* profile limits */
#define CRS_T_MAX                16u
#define CRS_PAR_MAX              32u
#define CRS_CW_MIN_CYCLES        11u
#define CRS_BLOCK_MAX_BEATS      64u
#define CRS_ERS_RUNS             4u

struct crs_profile {
    uint16_t n;
    uint16_t k;
    uint8_t t;
    uint8_t eta;
    uint8_t soft_en;
    uint8_t hbank;
    uint8_t tag;
    uint8_t ilv;
    uint8_t ers_max;
};

/* register words of a shadow profile, written before COMMIT */
static inline void crs_profile_pack(const struct crs_profile *prof, uint32_t *prof_nk,
                                    uint32_t *prof_ctl)
{
    *prof_nk = (((uint32_t)prof->n << CRS_PROF_NK_N_SHIFT) & CRS_PROF_NK_N_MASK) |
               (((uint32_t)prof->k << CRS_PROF_NK_K_SHIFT) & CRS_PROF_NK_K_MASK) |
               (((uint32_t)prof->ers_max << CRS_PROF_NK_ERS_MAX_SHIFT) & CRS_PROF_NK_ERS_MAX_MASK);
    *prof_ctl = (((uint32_t)prof->t << CRS_PROF_CTL_T_SHIFT) & CRS_PROF_CTL_T_MASK) |
                (((uint32_t)prof->eta << CRS_PROF_CTL_ETA_SHIFT) & CRS_PROF_CTL_ETA_MASK) |
                (((uint32_t)(prof->soft_en != 0u) << CRS_PROF_CTL_SOFT_SHIFT) &
                 CRS_PROF_CTL_SOFT_MASK) |
                (((uint32_t)prof->hbank << CRS_PROF_CTL_HBANK_SHIFT) & CRS_PROF_CTL_HBANK_MASK) |
                (((uint32_t)prof->ilv << CRS_PROF_CTL_ILV_SHIFT) & CRS_PROF_CTL_ILV_MASK) |
                (((uint32_t)prof->tag << CRS_PROF_CTL_TAG_SHIFT) & CRS_PROF_CTL_TAG_MASK);
}

#endif
