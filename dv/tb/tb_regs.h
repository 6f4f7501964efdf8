// Register addresses and fields of the software header, as the testbench uses them
#ifndef TB_REGS_H
#define TB_REGS_H

#include <cstdint>

#include "kpd_regs.h"

namespace tb {

constexpr uint32_t kCtrl = KPD_REG_CTRL;
constexpr uint32_t kCtrlEnable = KPD_CTRL_ENABLE;
constexpr uint32_t kCtrlDpReset = KPD_CTRL_DP_RESET;
constexpr uint32_t kStatus = KPD_REG_STATUS;
constexpr uint32_t kCellCfg0 = KPD_REG_CELL_CFG(0);
constexpr uint32_t kCommit = KPD_REG_COMMIT;
constexpr uint32_t kMMax0 = KPD_REG_M_MAX(0);
constexpr uint32_t kCMax0 = KPD_REG_C_MAX(0);
constexpr uint32_t kNCap = KPD_REG_N_CAP;
constexpr uint32_t kNCells0 = KPD_REG_N_CELLS(0);
constexpr uint32_t kIrqStatus = KPD_REG_IRQ_STATUS;
constexpr uint32_t kResultLevel = KPD_REG_RESULT_LEVEL;
constexpr uint32_t kErrCount0 = KPD_REG_ERR_COUNT(0);
constexpr uint32_t kShadowBase = KPD_SHADOW_BASE;

}  // namespace tb

#endif
