/* Check of sw/kpd_ceq_regs.h against the register map of the interface document */
#include <stdio.h>
#include "kpd_ceq_regs.h"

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

/* fields of one word must not overlap */
static int disjoint(const uint32_t *masks, int count)
{
    uint32_t seen = 0;
    for (int i = 0; i < count; i++) {
        if (seen & masks[i]) return 0;
        seen |= masks[i];
    }
    return 1;
}

/* a mask of the given width starting at its shift */
static int field(uint32_t mask, unsigned shift, unsigned width)
{
    uint32_t ones = (width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1u);
    return mask == (ones << shift);
}

int main(void)
{
    report("ceq_header_global_addresses",
           KPD_CEQ_REG_ID == 0x000u && KPD_CEQ_REG_VERSION == 0x004u && KPD_CEQ_REG_CTRL == 0x008u &&
           KPD_CEQ_REG_STATUS == 0x00Cu && KPD_CEQ_REG_IRQ_STATUS == 0x010u &&
           KPD_CEQ_REG_IRQ_ENABLE == 0x014u && KPD_CEQ_REG_COMMIT == 0x018u &&
           KPD_CEQ_REG_NOISE_FLOOR == 0x01Cu);

    report("ceq_header_cell_addresses",
           KPD_CEQ_CELL_BASE(0) == 0x100u && KPD_CEQ_CELL_BASE(3) == 0x1C0u &&
           KPD_CEQ_REG_CELL_CFG(1) == 0x140u && KPD_CEQ_REG_LLR_SCALE(1) == 0x144u &&
           KPD_CEQ_REG_NOISE_INIT(2) == 0x188u && KPD_CEQ_REG_NOISE_EST(2) == 0x18Cu &&
           KPD_CEQ_REG_NOISE_SCALE(3) == 0x1D0u && KPD_CEQ_REG_DROPPED_RUNS(3) == 0x1D4u &&
           KPD_CEQ_REG_FRAMING(0) == 0x118u && KPD_CEQ_REG_OVERLAP(0) == 0x11Cu &&
           KPD_CEQ_REG_SATURATED(3) == 0x1E0u);

    report("ceq_header_descriptor_addresses",
           KPD_CEQ_DESC_BASE == 0x400u && KPD_CEQ_CORESETS == 12u &&
           KPD_CEQ_DESC_ADDR(0, 0, 0) == 0x400u && KPD_CEQ_DESC_ADDR(0, 11, 3) == 0x4BCu &&
           KPD_CEQ_DESC_ADDR(1, 0, 0) == 0x4C0u && KPD_CEQ_DESC_ADDR(3, 11, 3) == 0x6FCu &&
           KPD_CEQ_CELLS == 4u && KPD_CEQ_ANTENNAS == 4u);

    report("ceq_header_fixed_values",
           KPD_CEQ_ID_VALUE == 0x4B434551u && KPD_CEQ_VERSION_VALUE == 0x01000000u &&
           ((KPD_CEQ_VERSION_VALUE & KPD_CEQ_VERSION_MAJOR_MASK) >> KPD_CEQ_VERSION_MAJOR_SHIFT) == 1u &&
           ((KPD_CEQ_VERSION_VALUE & KPD_CEQ_VERSION_MINOR_MASK) >> KPD_CEQ_VERSION_MINOR_SHIFT) == 0u &&
           (KPD_CEQ_VERSION_VALUE & KPD_CEQ_VERSION_PATCH_MASK) == 0u &&
           field(KPD_CEQ_VERSION_MAJOR_MASK, KPD_CEQ_VERSION_MAJOR_SHIFT, 8) &&
           field(KPD_CEQ_VERSION_MINOR_MASK, KPD_CEQ_VERSION_MINOR_SHIFT, 8) &&
           field(KPD_CEQ_VERSION_PATCH_MASK, 0, 16));

    report("ceq_header_global_fields",
           KPD_CEQ_CTRL_ENABLE == 0x1u &&
           field(KPD_CEQ_STATUS_RUN_OPEN_MASK, KPD_CEQ_STATUS_RUN_OPEN_SHIFT, 4) &&
           KPD_CEQ_STATUS_RUN_OPEN_SHIFT == 0 &&
           field(KPD_CEQ_STATUS_UPDATE_MASK, KPD_CEQ_STATUS_UPDATE_SHIFT, 4) &&
           KPD_CEQ_STATUS_UPDATE_SHIFT == 4 &&
           field(KPD_CEQ_STATUS_COMMIT_MASK, KPD_CEQ_STATUS_COMMIT_SHIFT, 4) &&
           KPD_CEQ_STATUS_COMMIT_SHIFT == 8 && KPD_CEQ_IRQ_DROPPED == 0x01u &&
           KPD_CEQ_IRQ_FRAMING == 0x02u && KPD_CEQ_IRQ_OVERLAP == 0x04u &&
           KPD_CEQ_IRQ_FLOOR == 0x08u && KPD_CEQ_IRQ_COMMIT == 0x10u);

    report("ceq_header_cell_fields",
           KPD_CEQ_CELL_ENABLE == 0x1u && KPD_CEQ_CELL_ANT_SHIFT == 1 &&
           field(KPD_CEQ_CELL_ANT_MASK, KPD_CEQ_CELL_ANT_SHIFT, 2) && KPD_CEQ_CELL_ANT_1 == 0u &&
           KPD_CEQ_CELL_ANT_2 == 1u && KPD_CEQ_CELL_ANT_4 == 2u && KPD_CEQ_CELL_ALPHA_SHIFT == 3 &&
           field(KPD_CEQ_CELL_ALPHA_MASK, KPD_CEQ_CELL_ALPHA_SHIFT, 4) &&
           field(KPD_CEQ_LLR_SCALE_MASK, 0, 16) && KPD_CEQ_LLR_SCALE_ONE == 0x100u &&
           field(KPD_CEQ_SCALE_MANT_MASK, 0, 16) && KPD_CEQ_SCALE_SHIFT_SHIFT == 16 &&
           field(KPD_CEQ_SCALE_SHIFT_MASK, KPD_CEQ_SCALE_SHIFT_SHIFT, 6) &&
           field(KPD_CEQ_COUNT16_MASK, 0, 16));

    report("ceq_header_descriptor_fields",
           KPD_CEQ_D0_VALID == 0x1u && KPD_CEQ_D0_REF_CORESET == 0x2u &&
           KPD_CEQ_D0_GRAN_CONTIGUOUS == 0x4u && KPD_CEQ_D0_WIDTH_SHIFT == 3 &&
           field(KPD_CEQ_D0_WIDTH_MASK, KPD_CEQ_D0_WIDTH_SHIFT, 2) && KPD_CEQ_D0_DUR_SHIFT == 5 &&
           field(KPD_CEQ_D0_DUR_MASK, KPD_CEQ_D0_DUR_SHIFT, 2) && KPD_CEQ_D0_BUNDLE_SHIFT == 7 &&
           field(KPD_CEQ_D0_BUNDLE_MASK, KPD_CEQ_D0_BUNDLE_SHIFT, 2) && KPD_CEQ_D0_NID_SHIFT == 16 &&
           field(KPD_CEQ_D0_NID_MASK, KPD_CEQ_D0_NID_SHIFT, 16) &&
           field(KPD_CEQ_D1_BWP_START_MASK, 0, 12) && KPD_CEQ_D1_FIRST_SHIFT == 16 &&
           field(KPD_CEQ_D1_FIRST_MASK, KPD_CEQ_D1_FIRST_SHIFT, 9) &&
           field(KPD_CEQ_D3_BITMAP_MASK, 0, 13) && KPD_CEQ_WIDTH_1 == 0u && KPD_CEQ_WIDTH_3 == 1u &&
           KPD_CEQ_WIDTH_5 == 2u && KPD_CEQ_WIDTH_7 == 3u && KPD_CEQ_BUNDLE_2 == 0u &&
           KPD_CEQ_BUNDLE_3 == 1u && KPD_CEQ_BUNDLE_6 == 2u);

    {
        const uint32_t word0[] = {KPD_CEQ_D0_VALID, KPD_CEQ_D0_REF_CORESET, KPD_CEQ_D0_GRAN_CONTIGUOUS,
                                  KPD_CEQ_D0_WIDTH_MASK, KPD_CEQ_D0_DUR_MASK, KPD_CEQ_D0_BUNDLE_MASK,
                                  KPD_CEQ_D0_NID_MASK};
        const uint32_t word1[] = {KPD_CEQ_D1_BWP_START_MASK, KPD_CEQ_D1_FIRST_MASK};
        const uint32_t cell[] = {KPD_CEQ_CELL_ENABLE, KPD_CEQ_CELL_ANT_MASK, KPD_CEQ_CELL_ALPHA_MASK};
        const uint32_t status[] = {KPD_CEQ_STATUS_RUN_OPEN_MASK, KPD_CEQ_STATUS_UPDATE_MASK,
                                   KPD_CEQ_STATUS_COMMIT_MASK};
        report("ceq_header_fields_disjoint",
               disjoint(word0, 7) && disjoint(word1, 2) && disjoint(cell, 3) && disjoint(status, 3));
    }

    report("ceq_header_re_stream_user",
           KPD_CEQ_TU_CELL_SHIFT == 0 && KPD_CEQ_TU_SLOT_SHIFT == 2 && KPD_CEQ_TU_SYM_SHIFT == 9 &&
           KPD_CEQ_TU_CORESET_SHIFT == 13 && KPD_CEQ_TU_PRB_SHIFT == 17 &&
           KPD_CEQ_TU_GROUP_SHIFT == 26 && KPD_CEQ_TU_RUN_END_SHIFT == 28);

    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
