/* Compile and sanity test of sw/kpd_regs.h */
#include <stdio.h>
#include "kpd_regs.h"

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

/* a mask must start at its shift */
static int aligned(uint32_t mask, unsigned shift)
{
    return mask != 0 && ((mask >> shift) & 1u) && ((mask & ((1u << shift) - 1u)) == 0);
}

int main(void)
{
    report("header_register_offsets",
           KPD_REG_CELL_CFG(3) == 0x1Cu && KPD_REG_M_MAX(3) == 0x3Cu && KPD_REG_C_MAX(2) == 0x48u &&
           KPD_REG_N_CELLS(1) == 0x64u && KPD_REG_ERR_COUNT(11) == 0xECu &&
           KPD_SHADOW_ADDR(3, 255) == 0x1FFCu && KPD_ACTIVE_ADDR(0, 0) == 0x2000u);

    report("header_ram_words",
           KPD_CW_CORESET(11, 5) == 0x67u && KPD_CW_SSSET(0, 0) == 0x68u &&
           KPD_CW_SSSET(39, 2) == 0xDFu && KPD_CW_RNTI(15) == 0x1Fu && KPD_CW_SIZE(3) == 0x0Bu);

    {
        const uint32_t cs1[] = {KPD_CS1_BITMAP_HI_MASK, KPD_CS1_RB_OFFSET_MASK, KPD_CS1_DURATION_MASK,
                                KPD_CS1_INTERLEAVED, KPD_CS1_VALID};
        const uint32_t cs2[] = {KPD_CS2_BUNDLE_MASK, KPD_CS2_ILV_SIZE_MASK, KPD_CS2_SHIFT_INDEX_MASK,
                                KPD_CS2_QCL_ID_MASK, KPD_CS2_QCL_VALID};
        const uint32_t ss0[] = {KPD_SS0_PERIOD_MASK, KPD_SS0_OFFSET_MASK, KPD_SS0_CORESET_MASK,
                                KPD_SS0_CSS, KPD_SS0_ENABLE};
        const uint32_t ss1[] = {KPD_SS1_DURATION_MASK, KPD_SS1_SYMBOLS_MASK, KPD_SS1_SIZE_MASK_MASK};
        const uint32_t ss2[] = {KPD_SS2_CAND_MASK(0), KPD_SS2_CAND_MASK(1), KPD_SS2_CAND_MASK(2),
                                KPD_SS2_CAND_MASK(3), KPD_SS2_CAND_MASK(4), KPD_SS2_RNTI_MASK_MASK};
        report("header_fields_disjoint",
               disjoint(cs1, 5) && disjoint(cs2, 5) && disjoint(ss0, 5) && disjoint(ss1, 3) &&
               disjoint(ss2, 6));
    }

    report("header_masks_match_shifts",
           aligned(KPD_CS1_RB_OFFSET_MASK, KPD_CS1_RB_OFFSET_SHIFT) &&
           aligned(KPD_CS1_DURATION_MASK, KPD_CS1_DURATION_SHIFT) &&
           aligned(KPD_CS2_SHIFT_INDEX_MASK, KPD_CS2_SHIFT_INDEX_SHIFT) &&
           aligned(KPD_CS2_QCL_ID_MASK, KPD_CS2_QCL_ID_SHIFT) &&
           aligned(KPD_CS4_SEED_MASK, KPD_CS4_SEED_SHIFT) &&
           aligned(KPD_SS0_OFFSET_MASK, KPD_SS0_OFFSET_SHIFT) &&
           aligned(KPD_SS1_SYMBOLS_MASK, KPD_SS1_SYMBOLS_SHIFT) &&
           aligned(KPD_SS1_SIZE_MASK_MASK, KPD_SS1_SIZE_MASK_SHIFT) &&
           aligned(KPD_SS2_RNTI_MASK_MASK, KPD_SS2_RNTI_MASK_SHIFT) &&
           aligned(KPD_SIZE_RNTI_MASK_MASK, KPD_SIZE_RNTI_MASK_SHIFT) &&
           aligned(KPD_RNTI_TYPE_MASK, KPD_RNTI_TYPE_SHIFT) &&
           aligned(KPD_CELL_CFG_BAND_GROUP_MASK, KPD_CELL_CFG_BAND_GROUP_SHIFT));

    report("header_resets_and_irq",
           KPD_M_MAX_RESET(0) == 44u && KPD_M_MAX_RESET(3) == 20u && KPD_C_MAX_RESET(2) == 48u &&
           KPD_IRQ_MASK == 0x00010FFFu && KPD_IRQ_CAUSE(KPD_E_OVERBOOK_PCELL) == 0x800u &&
           kpd_field_get(kpd_field_put(3u, KPD_CS1_DURATION_MASK, KPD_CS1_DURATION_SHIFT),
                         KPD_CS1_DURATION_MASK, KPD_CS1_DURATION_SHIFT) == 3u);

    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
