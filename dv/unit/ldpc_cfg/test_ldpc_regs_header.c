/* Check of sw/kpd_ldpc_regs.h against the register map of the interface document */
#include <stdio.h>
#include "kpd_ldpc_regs.h"

static int passed;
static int failed;

static void report(const char *name, int ok)
{
    if (ok) {
        printf("PASS %s\n", name);
        passed++;
    } else {
        printf("FAIL %s: value differs from the register map\n", name);
        failed++;
    }
}

/* a mask of the given width starting at its shift */
static int field(uint32_t mask, unsigned shift, unsigned width)
{
    uint32_t ones = (width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1u);
    return mask == (ones << shift);
}

static int field64(uint64_t mask, unsigned shift, unsigned width)
{
    return mask == (((1ull << width) - 1ull) << shift);
}

int main(void)
{
    report("ldpc_header_addresses",
           KPD_LDPC_REG_ID == 0x000u && KPD_LDPC_REG_VERSION == 0x004u &&
           KPD_LDPC_REG_CTRL == 0x008u && KPD_LDPC_REG_STATUS == 0x00Cu &&
           KPD_LDPC_REG_IRQ_STATUS == 0x010u && KPD_LDPC_REG_IRQ_ENABLE == 0x014u &&
           KPD_LDPC_REG_MAX_ITER == 0x018u && KPD_LDPC_REG_AXI_ATTR == 0x01Cu &&
           KPD_LDPC_REG_JOB_DESC(0) == 0x020u && KPD_LDPC_REG_JOB_DESC(7) == 0x03Cu &&
           KPD_LDPC_REG_JOB_PUSH == 0x040u && KPD_LDPC_REG_JOBS == 0x080u &&
           KPD_LDPC_REG_TB_CRC_FAIL == 0x084u && KPD_LDPC_REG_CB_CRC_FAIL == 0x088u &&
           KPD_LDPC_REG_DESC_ERRORS == 0x08Cu && KPD_LDPC_REG_FRAMING == 0x090u &&
           KPD_LDPC_REG_AXI_ERRORS == 0x094u && KPD_LDPC_REG_PUSH_REJECTS == 0x098u &&
           KPD_LDPC_REG_ITERATIONS == 0x09Cu);

    report("ldpc_header_values",
           KPD_LDPC_ID_VALUE == 0x4B4C4450u && KPD_LDPC_VERSION_VALUE == 0x00010000u &&
           KPD_LDPC_MAX_ITER_RESET == 8u && KPD_LDPC_TBS_MAX == 1277992u);

    report("ldpc_header_registers",
           KPD_LDPC_CTRL_ENABLE == 0x1u && KPD_LDPC_CTRL_CLEAR_COUNTERS == 0x2u &&
           KPD_LDPC_STATUS_BUSY == 0x1u &&
           field(KPD_LDPC_STATUS_LEVEL_MASK, KPD_LDPC_STATUS_LEVEL_SHIFT, 4) &&
           KPD_LDPC_STATUS_LEVEL_SHIFT == 8 && field(KPD_LDPC_MAX_ITER_MASK, 0, 6) &&
           field(KPD_LDPC_AXI_ATTR_CACHE_MASK, KPD_LDPC_AXI_ATTR_CACHE_SHIFT, 4) &&
           field(KPD_LDPC_AXI_ATTR_PROT_MASK, KPD_LDPC_AXI_ATTR_PROT_SHIFT, 3) &&
           KPD_LDPC_AXI_ATTR_PROT_SHIFT == 4);

    report("ldpc_header_irq",
           KPD_LDPC_IRQ_JOB_DONE == 1u << 0 && KPD_LDPC_IRQ_DESC_ERROR == 1u << 1 &&
           KPD_LDPC_IRQ_FRAMING == 1u << 2 && KPD_LDPC_IRQ_AXI_ERROR == 1u << 3 &&
           KPD_LDPC_IRQ_CRC_FAIL == 1u << 4 && KPD_LDPC_IRQ_PUSH_REJECT == 1u << 5 &&
           KPD_LDPC_IRQ_ALL == 0x3Fu);

    report("ldpc_header_descriptor",
           field(KPD_LDPC_D0_TAG_MASK, KPD_LDPC_D0_TAG_SHIFT, 8) && KPD_LDPC_D0_BG2 == 1u << 8 &&
           field(KPD_LDPC_D0_RV_MASK, KPD_LDPC_D0_RV_SHIFT, 2) && KPD_LDPC_D0_RV_SHIFT == 9 &&
           field(KPD_LDPC_D0_QM_MASK, KPD_LDPC_D0_QM_SHIFT, 4) && KPD_LDPC_D0_QM_SHIFT == 11 &&
           field(KPD_LDPC_D0_NL_MASK, KPD_LDPC_D0_NL_SHIFT, 3) && KPD_LDPC_D0_NL_SHIFT == 15 &&
           field(KPD_LDPC_D0_MAX_ITER_MASK, KPD_LDPC_D0_MAX_ITER_SHIFT, 6) &&
           KPD_LDPC_D0_MAX_ITER_SHIFT == 18 && KPD_LDPC_D0_ET == 1u << 24 &&
           KPD_LDPC_D0_COMBINE == 1u << 25 && KPD_LDPC_D0_WRITE_BACK == 1u << 26 &&
           field(KPD_LDPC_D1_TBS_MASK, 0, 21) && field(KPD_LDPC_D2_G_MASK, 0, 24) &&
           field(KPD_LDPC_D3_TBS_LBRM_MASK, 0, 21) && field(KPD_LDPC_D4_BASE_LOW_MASK, 0, 32) &&
           field(KPD_LDPC_D5_BASE_HIGH_MASK, 0, 8) && field(KPD_LDPC_D6_STORED_LEN_MASK, 0, 10));

    report("ldpc_header_status_beat",
           field64(KPD_LDPC_STS_TAG_MASK, KPD_LDPC_STS_TAG_SHIFT, 8) &&
           KPD_LDPC_STS_TB_CRC_FAIL == 1ull << 8 && KPD_LDPC_STS_DESC_ERROR == 1ull << 9 &&
           KPD_LDPC_STS_PACKET_MISSING == 1ull << 10 && KPD_LDPC_STS_PACKET_SHORT == 1ull << 11 &&
           KPD_LDPC_STS_PACKET_LONG == 1ull << 12 && KPD_LDPC_STS_AXI_READ_ERROR == 1ull << 13 &&
           KPD_LDPC_STS_AXI_WRITE_ERROR == 1ull << 14 && KPD_LDPC_STS_DECODED == 1ull << 15 &&
           field64(KPD_LDPC_STS_CBS_MASK, KPD_LDPC_STS_CBS_SHIFT, 9) &&
           KPD_LDPC_STS_CBS_SHIFT == 16 &&
           field64(KPD_LDPC_STS_CB_CRC_FAILS_MASK, KPD_LDPC_STS_CB_CRC_FAILS_SHIFT, 9) &&
           KPD_LDPC_STS_CB_CRC_FAILS_SHIFT == 25 &&
           field64(KPD_LDPC_STS_STORED_LEN_MASK, KPD_LDPC_STS_STORED_LEN_SHIFT, 10) &&
           KPD_LDPC_STS_STORED_LEN_SHIFT == 34 &&
           field64(KPD_LDPC_STS_ITERATIONS_MASK, KPD_LDPC_STS_ITERATIONS_SHIFT, 16) &&
           KPD_LDPC_STS_ITERATIONS_SHIFT == 44);

    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
