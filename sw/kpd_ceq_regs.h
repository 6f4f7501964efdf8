/* kpd_ceq registers and CORESET descriptor layout */
#ifndef KPD_CEQ_REGS_H
#define KPD_CEQ_REGS_H

#include <stdint.h>

/* global registers, bytes from the block base */
#define KPD_CEQ_REG_ID                0x000u
#define KPD_CEQ_REG_VERSION           0x004u
#define KPD_CEQ_REG_CTRL              0x008u
#define KPD_CEQ_REG_STATUS            0x00Cu
#define KPD_CEQ_REG_IRQ_STATUS        0x010u
#define KPD_CEQ_REG_IRQ_ENABLE        0x014u
#define KPD_CEQ_REG_COMMIT            0x018u
#define KPD_CEQ_REG_NOISE_FLOOR       0x01Cu

/* registers of cell c */
#define KPD_CEQ_CELL_BASE(c)          (0x100u + 0x40u * (uint32_t)(c))
#define KPD_CEQ_REG_CELL_CFG(c)       (KPD_CEQ_CELL_BASE(c) + 0x00u)
#define KPD_CEQ_REG_LLR_SCALE(c)      (KPD_CEQ_CELL_BASE(c) + 0x04u)
#define KPD_CEQ_REG_NOISE_INIT(c)     (KPD_CEQ_CELL_BASE(c) + 0x08u)
#define KPD_CEQ_REG_NOISE_EST(c)      (KPD_CEQ_CELL_BASE(c) + 0x0Cu)
#define KPD_CEQ_REG_NOISE_SCALE(c)    (KPD_CEQ_CELL_BASE(c) + 0x10u)
#define KPD_CEQ_REG_DROPPED_RUNS(c)   (KPD_CEQ_CELL_BASE(c) + 0x14u)
#define KPD_CEQ_REG_FRAMING(c)        (KPD_CEQ_CELL_BASE(c) + 0x18u)
#define KPD_CEQ_REG_OVERLAP(c)        (KPD_CEQ_CELL_BASE(c) + 0x1Cu)
#define KPD_CEQ_REG_SATURATED(c)      (KPD_CEQ_CELL_BASE(c) + 0x20u)

/* descriptor k of cell c, word w */
#define KPD_CEQ_DESC_BASE             0x400u
#define KPD_CEQ_CORESETS              12u
#define KPD_CEQ_DESC_ADDR(c, k, w)    (KPD_CEQ_DESC_BASE + 0x10u * (KPD_CEQ_CORESETS * (uint32_t)(c) + (uint32_t)(k)) + 4u * (uint32_t)(w))

/* block size */
#define KPD_CEQ_CELLS                 4u
#define KPD_CEQ_ANTENNAS              4u

/* fixed values */
#define KPD_CEQ_ID_VALUE              0x4B434551u
#define KPD_CEQ_VERSION_VALUE         0x01000000u

/* VERSION: 1.0 */
#define KPD_CEQ_VERSION_MAJOR_SHIFT   24
#define KPD_CEQ_VERSION_MAJOR_MASK    0xFF000000u
#define KPD_CEQ_VERSION_MINOR_SHIFT   16
#define KPD_CEQ_VERSION_MINOR_MASK    0x00FF0000u
#define KPD_CEQ_VERSION_PATCH_MASK    0x0000FFFFu

/* CTRL */
#define KPD_CEQ_CTRL_ENABLE           0x00000001u

/* STATUS */
#define KPD_CEQ_STATUS_RUN_OPEN_SHIFT 0
#define KPD_CEQ_STATUS_RUN_OPEN_MASK  0x0000000Fu
#define KPD_CEQ_STATUS_UPDATE_SHIFT   4
#define KPD_CEQ_STATUS_UPDATE_MASK    0x000000F0u
#define KPD_CEQ_STATUS_COMMIT_SHIFT   8
#define KPD_CEQ_STATUS_COMMIT_MASK    0x00000F00u

/* IRQ_STATUS and IRQ_ENABLE */
#define KPD_CEQ_IRQ_DROPPED           0x00000001u
#define KPD_CEQ_IRQ_FRAMING           0x00000002u
#define KPD_CEQ_IRQ_OVERLAP           0x00000004u
#define KPD_CEQ_IRQ_FLOOR             0x00000008u
#define KPD_CEQ_IRQ_COMMIT            0x00000010u

/* CELL_CFG */
#define KPD_CEQ_CELL_ENABLE           0x00000001u
#define KPD_CEQ_CELL_ANT_SHIFT        1
#define KPD_CEQ_CELL_ANT_MASK         0x00000006u
#define KPD_CEQ_CELL_ANT_1            0u
#define KPD_CEQ_CELL_ANT_2            1u
#define KPD_CEQ_CELL_ANT_4            2u
#define KPD_CEQ_CELL_ALPHA_SHIFT      3
#define KPD_CEQ_CELL_ALPHA_MASK       0x00000078u

/* LLR_SCALE: unsigned, eight fractional bits */
#define KPD_CEQ_LLR_SCALE_MASK        0x0000FFFFu
#define KPD_CEQ_LLR_SCALE_ONE         0x00000100u

/* NOISE_SCALE */
#define KPD_CEQ_SCALE_MANT_MASK       0x0000FFFFu
#define KPD_CEQ_SCALE_SHIFT_SHIFT     16
#define KPD_CEQ_SCALE_SHIFT_MASK      0x003F0000u

/* counters */
#define KPD_CEQ_COUNT16_MASK          0x0000FFFFu

/* descriptor word 0 */
#define KPD_CEQ_D0_VALID              0x00000001u
#define KPD_CEQ_D0_REF_CORESET        0x00000002u
#define KPD_CEQ_D0_GRAN_CONTIGUOUS    0x00000004u
#define KPD_CEQ_D0_WIDTH_SHIFT        3
#define KPD_CEQ_D0_WIDTH_MASK         0x00000018u
#define KPD_CEQ_D0_DUR_SHIFT          5
#define KPD_CEQ_D0_DUR_MASK           0x00000060u
#define KPD_CEQ_D0_BUNDLE_SHIFT       7
#define KPD_CEQ_D0_BUNDLE_MASK        0x00000180u
#define KPD_CEQ_D0_NID_SHIFT          16
#define KPD_CEQ_D0_NID_MASK           0xFFFF0000u

/* smoothing width codes */
#define KPD_CEQ_WIDTH_1               0u
#define KPD_CEQ_WIDTH_3               1u
#define KPD_CEQ_WIDTH_5               2u
#define KPD_CEQ_WIDTH_7               3u

/* bundle size codes */
#define KPD_CEQ_BUNDLE_2              0u
#define KPD_CEQ_BUNDLE_3              1u
#define KPD_CEQ_BUNDLE_6              2u

/* descriptor word 1 */
#define KPD_CEQ_D1_BWP_START_MASK     0x00000FFFu
#define KPD_CEQ_D1_FIRST_SHIFT        16
#define KPD_CEQ_D1_FIRST_MASK         0x01FF0000u

/* descriptor word 3: bitmap bits 44:32 */
#define KPD_CEQ_D3_BITMAP_MASK        0x00001FFFu

/* RE stream TUSER */
#define KPD_CEQ_TU_CELL_SHIFT         0
#define KPD_CEQ_TU_SLOT_SHIFT         2
#define KPD_CEQ_TU_SYM_SHIFT          9
#define KPD_CEQ_TU_CORESET_SHIFT      13
#define KPD_CEQ_TU_PRB_SHIFT          17
#define KPD_CEQ_TU_GROUP_SHIFT        26
#define KPD_CEQ_TU_RUN_END_SHIFT      28

#endif
