/* kpd_ldpc registers, job descriptor words and status beat layout */
#ifndef KPD_LDPC_REGS_H
#define KPD_LDPC_REGS_H

#include <stdint.h>

/* registers, bytes from the block base */
#define KPD_LDPC_REG_ID                 0x000u
#define KPD_LDPC_REG_VERSION            0x004u
#define KPD_LDPC_REG_CTRL               0x008u
#define KPD_LDPC_REG_STATUS             0x00Cu
#define KPD_LDPC_REG_IRQ_STATUS         0x010u
#define KPD_LDPC_REG_IRQ_ENABLE         0x014u
#define KPD_LDPC_REG_MAX_ITER           0x018u
#define KPD_LDPC_REG_AXI_ATTR           0x01Cu
#define KPD_LDPC_REG_JOB_DESC(w)        (0x020u + 4u * (uint32_t)(w))
#define KPD_LDPC_REG_JOB_PUSH           0x040u
#define KPD_LDPC_REG_JOBS               0x080u
#define KPD_LDPC_REG_TB_CRC_FAIL        0x084u
#define KPD_LDPC_REG_CB_CRC_FAIL        0x088u
#define KPD_LDPC_REG_DESC_ERRORS        0x08Cu
#define KPD_LDPC_REG_FRAMING            0x090u
#define KPD_LDPC_REG_AXI_ERRORS         0x094u
#define KPD_LDPC_REG_PUSH_REJECTS       0x098u
#define KPD_LDPC_REG_ITERATIONS         0x09Cu

/* block size */
#define KPD_LDPC_JOB_DESC_WORDS         8u
#define KPD_LDPC_JOB_FIFO_DEPTH         8u

/* fixed values */
#define KPD_LDPC_ID_VALUE               0x4B4C4450u
#define KPD_LDPC_VERSION_VALUE          0x00010000u

/* VERSION: 0.1 */
#define KPD_LDPC_VERSION_MAJOR_SHIFT    24
#define KPD_LDPC_VERSION_MAJOR_MASK     0xFF000000u
#define KPD_LDPC_VERSION_MINOR_SHIFT    16
#define KPD_LDPC_VERSION_MINOR_MASK     0x00FF0000u
#define KPD_LDPC_VERSION_PATCH_MASK     0x0000FFFFu

/* CTRL */
#define KPD_LDPC_CTRL_ENABLE            0x00000001u
#define KPD_LDPC_CTRL_CLEAR_COUNTERS    0x00000002u

/* STATUS */
#define KPD_LDPC_STATUS_BUSY            0x00000001u
#define KPD_LDPC_STATUS_LEVEL_SHIFT     8
#define KPD_LDPC_STATUS_LEVEL_MASK      0x00000F00u

/* IRQ_STATUS and IRQ_ENABLE */
#define KPD_LDPC_IRQ_JOB_DONE           0x00000001u
#define KPD_LDPC_IRQ_DESC_ERROR         0x00000002u
#define KPD_LDPC_IRQ_FRAMING            0x00000004u
#define KPD_LDPC_IRQ_AXI_ERROR          0x00000008u
#define KPD_LDPC_IRQ_CRC_FAIL           0x00000010u
#define KPD_LDPC_IRQ_PUSH_REJECT        0x00000020u
#define KPD_LDPC_IRQ_ALL                0x0000003Fu

/* MAX_ITER: a write of 0 is taken as 1 */
#define KPD_LDPC_MAX_ITER_MASK          0x0000003Fu
#define KPD_LDPC_MAX_ITER_RESET         8u

/* AXI_ATTR */
#define KPD_LDPC_AXI_ATTR_CACHE_SHIFT   0
#define KPD_LDPC_AXI_ATTR_CACHE_MASK    0x0000000Fu
#define KPD_LDPC_AXI_ATTR_PROT_SHIFT    4
#define KPD_LDPC_AXI_ATTR_PROT_MASK     0x00000070u

/* JOB_DESC0 */
#define KPD_LDPC_D0_TAG_SHIFT           0
#define KPD_LDPC_D0_TAG_MASK            0x000000FFu
#define KPD_LDPC_D0_BG2                 0x00000100u
#define KPD_LDPC_D0_RV_SHIFT            9
#define KPD_LDPC_D0_RV_MASK             0x00000600u
#define KPD_LDPC_D0_QM_SHIFT            11
#define KPD_LDPC_D0_QM_MASK             0x00007800u
#define KPD_LDPC_D0_NL_SHIFT            15
#define KPD_LDPC_D0_NL_MASK             0x00038000u
#define KPD_LDPC_D0_MAX_ITER_SHIFT      18
#define KPD_LDPC_D0_MAX_ITER_MASK       0x00FC0000u
#define KPD_LDPC_D0_ET                  0x01000000u
#define KPD_LDPC_D0_COMBINE             0x02000000u
#define KPD_LDPC_D0_WRITE_BACK          0x04000000u

/* JOB_DESC1 to JOB_DESC6 */
#define KPD_LDPC_D1_TBS_MASK            0x001FFFFFu
#define KPD_LDPC_D2_G_MASK              0x00FFFFFFu
#define KPD_LDPC_D3_TBS_LBRM_MASK       0x001FFFFFu
#define KPD_LDPC_D4_BASE_LOW_MASK       0xFFFFFFFFu
#define KPD_LDPC_D5_BASE_HIGH_MASK      0x000000FFu
#define KPD_LDPC_D6_STORED_LEN_MASK     0x000003FFu

/* descriptor limits */
#define KPD_LDPC_TBS_MIN                24u
#define KPD_LDPC_TBS_MAX                1277992u
#define KPD_LDPC_BASE_ALIGN             512u
#define KPD_LDPC_MAX_ITER_MAX           63u

/* status beat, 64 bits */
#define KPD_LDPC_STS_TAG_SHIFT          0
#define KPD_LDPC_STS_TAG_MASK           0x00000000000000FFull
#define KPD_LDPC_STS_TB_CRC_FAIL        0x0000000000000100ull
#define KPD_LDPC_STS_DESC_ERROR         0x0000000000000200ull
#define KPD_LDPC_STS_PACKET_MISSING     0x0000000000000400ull
#define KPD_LDPC_STS_PACKET_SHORT       0x0000000000000800ull
#define KPD_LDPC_STS_PACKET_LONG        0x0000000000001000ull
#define KPD_LDPC_STS_AXI_READ_ERROR     0x0000000000002000ull
#define KPD_LDPC_STS_AXI_WRITE_ERROR    0x0000000000004000ull
#define KPD_LDPC_STS_DECODED            0x0000000000008000ull
#define KPD_LDPC_STS_CBS_SHIFT          16
#define KPD_LDPC_STS_CBS_MASK           0x0000000001FF0000ull
#define KPD_LDPC_STS_CB_CRC_FAILS_SHIFT 25
#define KPD_LDPC_STS_CB_CRC_FAILS_MASK  0x00000003FE000000ull
#define KPD_LDPC_STS_STORED_LEN_SHIFT   34
#define KPD_LDPC_STS_STORED_LEN_MASK    0x00000FFC00000000ull
#define KPD_LDPC_STS_ITERATIONS_SHIFT   44
#define KPD_LDPC_STS_ITERATIONS_MASK    0x0FFFF00000000000ull

#endif
