/* Kenton-PDCCH registers and configuration RAM layout */
#ifndef KPD_REGS_H
#define KPD_REGS_H

#include <stdint.h>

/* register offsets, bytes from the block base */
#define KPD_REG_ID                0x0000u
#define KPD_REG_VERSION           0x0004u
#define KPD_REG_CTRL              0x0008u
#define KPD_REG_STATUS            0x000Cu
#define KPD_REG_CELL_CFG(c)       (0x0010u + 4u * (uint32_t)(c))
#define KPD_REG_COMMIT            0x0020u
#define KPD_REG_M_MAX(m)          (0x0030u + 4u * (uint32_t)(m))
#define KPD_REG_C_MAX(m)          (0x0040u + 4u * (uint32_t)(m))
#define KPD_REG_N_CAP             0x0050u
#define KPD_REG_N_CELLS(m)        (0x0060u + 4u * (uint32_t)(m))
#define KPD_REG_IRQ_STATUS        0x0080u
#define KPD_REG_IRQ_ENABLE        0x0084u
#define KPD_REG_RESULT_LEVEL      0x0088u
#define KPD_REG_BUSY_CYCLES       0x008Cu
#define KPD_REG_ERR_COUNT(i)      (0x00C0u + 4u * (uint32_t)(i))

/* configuration RAM banks, word w of cell c at base + 4 (256 c + w) */
#define KPD_SHADOW_BASE           0x1000u
#define KPD_ACTIVE_BASE           0x2000u
#define KPD_CFG_WORDS_PER_CELL    256u
#define KPD_SHADOW_ADDR(c, w)     (KPD_SHADOW_BASE + 4u * (KPD_CFG_WORDS_PER_CELL * (uint32_t)(c) + (uint32_t)(w)))
#define KPD_ACTIVE_ADDR(c, w)     (KPD_ACTIVE_BASE + 4u * (KPD_CFG_WORDS_PER_CELL * (uint32_t)(c) + (uint32_t)(w)))

/* block size */
#define KPD_CELLS                 4u
#define KPD_MU_COUNT              4u
#define KPD_ERR_CAUSES            12u

/* fixed values */
#define KPD_ID_VALUE              0x4B504443u
#define KPD_VERSION_VALUE         0x01000000u

/* VERSION: release 1.0 */
#define KPD_VERSION_MAJOR_SHIFT   24
#define KPD_VERSION_MAJOR_MASK    0xFF000000u
#define KPD_VERSION_MINOR_SHIFT   16
#define KPD_VERSION_MINOR_MASK    0x00FF0000u
#define KPD_VERSION_PATCH_MASK    0x0000FFFFu

/* CTRL */
#define KPD_CTRL_ENABLE           0x00000001u
#define KPD_CTRL_DP_RESET         0x00000002u

/* STATUS */
#define KPD_STATUS_TICK_PENDING_SHIFT 0
#define KPD_STATUS_TICK_PENDING_MASK  0x0000000Fu
#define KPD_STATUS_COPY_SHIFT         4
#define KPD_STATUS_COPY_MASK          0x000000F0u
#define KPD_STATUS_DECODE_BUSY        0x00000100u

/* CELL_CFG */
#define KPD_CELL_CFG_ENABLE           0x00000001u
#define KPD_CELL_CFG_PRIMARY          0x00000002u
#define KPD_CELL_CFG_BAND_GROUP_SHIFT 4
#define KPD_CELL_CFG_BAND_GROUP_MASK  0x00000030u

/* COMMIT, one bit per cell */
#define KPD_COMMIT_CELL(c)        (1u << (c))
#define KPD_COMMIT_MASK           0x0000000Fu

/* limits */
#define KPD_M_MAX_MASK            0x0000003Fu
#define KPD_C_MAX_MASK            0x000000FFu
#define KPD_N_CAP_MASK            0x0000001Fu
#define KPD_N_CELLS_MASK          0x0000000Fu
#define KPD_M_MAX_RESET(m)        ((m) == 0 ? 44u : (m) == 1 ? 36u : (m) == 2 ? 22u : 20u)
#define KPD_C_MAX_RESET(m)        ((m) == 0 ? 56u : (m) == 1 ? 56u : (m) == 2 ? 48u : 32u)
#define KPD_N_CAP_RESET           4u

/* IRQ_STATUS and IRQ_ENABLE */
#define KPD_IRQ_CAUSE(i)          (1u << (i))
#define KPD_IRQ_CAUSE_MASK        0x00000FFFu
#define KPD_IRQ_RESULT            0x00010000u
#define KPD_IRQ_MASK              (KPD_IRQ_CAUSE_MASK | KPD_IRQ_RESULT)

/* RESULT_LEVEL and ERR_COUNT */
#define KPD_RESULT_LEVEL_MASK     0x0000001Fu
#define KPD_ERR_COUNT_MASK        0x0000FFFFu

/* error causes, bit numbers in IRQ_STATUS and ERR_COUNT indices */
#define KPD_E_TICK_OVERRUN        0
#define KPD_E_OCCASION_OVERFLOW   1
#define KPD_E_OCCASION_CROSSING   2
#define KPD_E_CSS_OVER_LIMIT      3
#define KPD_E_OVERBOOK_SCELL      4
#define KPD_E_SIZE_BUDGET         5
#define KPD_E_K_GT_E              6
#define KPD_E_CFG_GEOMETRY        7
#define KPD_E_INPUT_SHORT         8
#define KPD_E_INPUT_UNPLANNED     9
#define KPD_E_INPUT_FRAMING       10
#define KPD_E_OVERBOOK_PCELL      11

/* RNTI types, also the bit numbers of RNTI-type masks */
#define KPD_RNTI_C                0
#define KPD_RNTI_MCS_C            1
#define KPD_RNTI_CS               2
#define KPD_RNTI_TC               3
#define KPD_RNTI_SI               4
#define KPD_RNTI_P                5
#define KPD_RNTI_RA               6
#define KPD_RNTI_GROUP            7

/* configuration RAM words of one cell */
#define KPD_BWPS                  4u
#define KPD_SIZES                 4u
#define KPD_RNTIS                 16u
#define KPD_CORESETS_PER_BWP      3u
#define KPD_SETS_PER_BWP          10u
#define KPD_CORESET_WORDS         6u
#define KPD_SSSET_WORDS           3u

#define KPD_CW_BWP(b)             (0x00u + (uint32_t)(b))
#define KPD_CW_CELL               0x04u
#define KPD_CW_SIZE(s)            (0x08u + (uint32_t)(s))
#define KPD_CW_RNTI(r)            (0x10u + (uint32_t)(r))
#define KPD_CW_CORESET(k, i)      (0x20u + KPD_CORESET_WORDS * (uint32_t)(k) + (uint32_t)(i))
#define KPD_CW_SSSET(s, i)        (0x68u + KPD_SSSET_WORDS * (uint32_t)(s) + (uint32_t)(i))

/* BWP word */
#define KPD_BWP_MU_SHIFT          0
#define KPD_BWP_MU_MASK           0x00000007u
#define KPD_BWP_VALID             0x80000000u

/* cell word */
#define KPD_CELL_PCI_SHIFT        0
#define KPD_CELL_PCI_MASK         0x000003FFu

/* DCI size word */
#define KPD_SIZE_A_SHIFT          0
#define KPD_SIZE_A_MASK           0x000000FFu
#define KPD_SIZE_SPECIAL          0x00000100u
#define KPD_SIZE_RNTI_MASK_SHIFT  16
#define KPD_SIZE_RNTI_MASK_MASK   0x00FF0000u

/* RNTI word */
#define KPD_RNTI_VALUE_SHIFT      0
#define KPD_RNTI_VALUE_MASK       0x0000FFFFu
#define KPD_RNTI_TYPE_SHIFT       16
#define KPD_RNTI_TYPE_MASK        0x00070000u
#define KPD_RNTI_VALID            0x80000000u

/* CORESET word 0: 6-RB group bitmap bits 31:0 */
#define KPD_CS0_BITMAP_LO_MASK    0xFFFFFFFFu

/* CORESET word 1 */
#define KPD_CS1_BITMAP_HI_SHIFT   0
#define KPD_CS1_BITMAP_HI_MASK    0x00001FFFu
#define KPD_CS1_RB_OFFSET_SHIFT   16
#define KPD_CS1_RB_OFFSET_MASK    0x01FF0000u
#define KPD_CS1_DURATION_SHIFT    26
#define KPD_CS1_DURATION_MASK     0x0C000000u
#define KPD_CS1_INTERLEAVED       0x10000000u
#define KPD_CS1_VALID             0x80000000u

/* CORESET word 2, size codes 0: 2, 1: 3, 2: 6 */
#define KPD_CS2_BUNDLE_SHIFT      0
#define KPD_CS2_BUNDLE_MASK       0x00000003u
#define KPD_CS2_ILV_SIZE_SHIFT    2
#define KPD_CS2_ILV_SIZE_MASK     0x0000000Cu
#define KPD_CS2_SHIFT_INDEX_SHIFT 8
#define KPD_CS2_SHIFT_INDEX_MASK  0x0001FF00u
#define KPD_CS2_QCL_ID_SHIFT      20
#define KPD_CS2_QCL_ID_MASK       0x00700000u
#define KPD_CS2_QCL_VALID         0x00800000u
#define KPD_SIZE_CODE_2           0u
#define KPD_SIZE_CODE_3           1u
#define KPD_SIZE_CODE_6           2u

/* CORESET word 3 */
#define KPD_CS3_DMRS_ID_SHIFT     0
#define KPD_CS3_DMRS_ID_MASK      0x0000FFFFu
#define KPD_CS3_DMRS_ID_VALID     0x00010000u

/* CORESET word 4 */
#define KPD_CS4_HASH_A_SHIFT      0
#define KPD_CS4_HASH_A_MASK       0x0000FFFFu
#define KPD_CS4_SEED_SHIFT        16
#define KPD_CS4_SEED_MASK         0xFFFF0000u

/* CORESET word 5 */
#define KPD_CS5_HASH_D_SHIFT      0
#define KPD_CS5_HASH_D_MASK       0x0001FFFFu

/* search-space set word 0 */
#define KPD_SS0_PERIOD_SHIFT      0
#define KPD_SS0_PERIOD_MASK       0x00000FFFu
#define KPD_SS0_OFFSET_SHIFT      12
#define KPD_SS0_OFFSET_MASK       0x00FFF000u
#define KPD_SS0_CORESET_SHIFT     24
#define KPD_SS0_CORESET_MASK      0x03000000u
#define KPD_SS0_CSS               0x10000000u
#define KPD_SS0_ENABLE            0x80000000u

/* search-space set word 1 */
#define KPD_SS1_DURATION_SHIFT    0
#define KPD_SS1_DURATION_MASK     0x00000FFFu
#define KPD_SS1_SYMBOLS_SHIFT     12
#define KPD_SS1_SYMBOLS_MASK      0x03FFF000u
#define KPD_SS1_SIZE_MASK_SHIFT   26
#define KPD_SS1_SIZE_MASK_MASK    0x3C000000u

/* search-space set word 2, candidates at AL 2^a in bits 4a+3:4a */
#define KPD_SS2_CAND_SHIFT(a)     (4 * (a))
#define KPD_SS2_CAND_MASK(a)      (0x0000000Fu << (4 * (a)))
#define KPD_SS2_RNTI_MASK_SHIFT   20
#define KPD_SS2_RNTI_MASK_MASK    0x0FF00000u

/* place a value into a field and take it out again */
static inline uint32_t kpd_field_put(uint32_t value, uint32_t mask, unsigned shift)
{
    return (value << shift) & mask;
}

static inline uint32_t kpd_field_get(uint32_t word, uint32_t mask, unsigned shift)
{
    return (word & mask) >> shift;
}

#endif /* KPD_REGS_H */
