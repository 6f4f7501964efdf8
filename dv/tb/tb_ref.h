// Reference side of the top-level testbench: register and bank shadows, planned
// contexts with their LLR buffers, and the model's verdict for every decode
#ifndef TB_REF_H
#define TB_REF_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "kpd_model.h"
#include "tb_case.h"

namespace tb {

struct RefContext {
  int cell = 0;
  int context = 0;
  int slot = 0;
  int first_symbol = 0;
  int last_symbol = 0;
  std::vector<kpd::Descriptor> decodes;  // issue order: C list, then special list
  int c_count = 0;
  int s_count = 0;
  kpd::Snapshot snapshot;
  std::unique_ptr<kpd::LlrBuffer> buffer;
  int symbols_done = -1;  // highest symbol whose tlast was accepted
  int issued = 0;
  int verdicts = 0;
  bool live = true;
  bool published = false;     // window accepted by kpd_llrbuf
  bool cancelled = false;     // committed with no decodes and cancelled at kpd_llrbuf
  bool closed = false;        // last tlast seen or closed early by a later window
  bool closed_early = false;
  int rows = 0;
  uint64_t tick_cycle = 0;    // cycle of the tick that planned it
  bool idle_planner = false;  // its tick found no request in the planner
  bool committed = false;
  uint64_t close_cycle = 0;
};

struct ModelDecode {
  kpd::Descriptor descriptor;
  int cell = 0;
  int context = 0;
  std::vector<int> gathered;
  kpd::Recovered recovered;
  std::array<kpd::Path, kpd::kList> paths;
  kpd::Result result;
};

class Reference {
 public:
  Reference();

  // port-level events
  void reset();     // rst_n
  void dp_reset();  // CTRL.DP_RESET
  void apb_write(uint32_t address, uint32_t data);
  void tick(int mask, const std::array<int, 4>& frame, const std::array<int, 4>& slot, const std::array<int, 4>& bwp);
  void beat(const LlrBeat& beat);

  // Plans the ticked cells of one request; returns the new contexts in publish order.
  std::vector<RefContext*> plan(int cells);

  // Window and cancel events at kpd_llrbuf. Only published windows that are not
  // cancelled take beats.
  void publish(RefContext& context);
  void cancel(int cell, int context);

  // Contexts freed by the design (release channel) or by the reference itself.
  void release(int cell, int context);
  RefContext* find(int cell, int context);
  std::vector<RefContext*> live_contexts();
  bool any_live() const;

  // One decode through gather, rate recovery, list decoding and the CRC check.
  ModelDecode run(const RefContext& context, const kpd::Descriptor& descriptor) const;

  bool enabled() const { return ctrl_enable_ && !ctrl_dp_reset_; }
  bool cell_enabled(int cell) const { return registers_.cell_enable[cell]; }
  const kpd::PlanRequest& pending() const { return pending_; }
  int plan_causes(int cell) const { return causes_[cell]; }

  // Events the model accounts for: plan causes and early closes (INPUT_SHORT).
  // Cleared by a write of ERR_COUNT and IRQ_STATUS as the registers are.
  int cause_count(int cause) const { return cause_counts_[cause]; }
  int cause_bits() const { return cause_bits_; }
  void set_cycle(uint64_t cycle) { cycle_ = cycle; }

 private:
  struct Assembly {
    int prb = -1;
    int next_re = 0;
    int symbol = 0;
    int slot = 0;
    std::array<int8_t, kpd::kRegLlrs> llrs{};
  };

  struct StoredReg {
    int slot = 0;
    int symbol = 0;
    int prb = 0;  // -1 for a tlast
    std::array<int8_t, kpd::kRegLlrs> llrs{};
  };

  std::vector<RefContext*> open_windows(int cell);
  bool covered(int cell, int slot, int symbol);
  bool holding(int cell);
  void release_held(int cell);
  void take(const LlrBeat& beat);
  void store_reg(int cell, const StoredReg& reg);
  void close_before(int cell, int slot, int symbol);
  void count(int cause, int events);

  std::array<kpd::CellConfig, kpd::kCells> shadow_;
  std::array<kpd::CellConfig, kpd::kCells> active_;
  kpd::Registers registers_;
  bool ctrl_enable_ = false;
  bool ctrl_dp_reset_ = false;
  int commit_ = 0;
  // Shadow bank of a COMMIT copy that a tick scheduled. It reaches the active bank
  // when the cell's plan request is taken, after every earlier request of the cell.
  std::array<bool, kpd::kCells> copy_pending_{};
  std::array<kpd::CellConfig, kpd::kCells> copy_;
  kpd::PlanRequest pending_;
  std::array<int, kpd::kCells> causes_{};
  std::array<int, kpd::kCauses> cause_counts_{};
  int cause_bits_ = 0;
  uint64_t cycle_ = 0;
  std::array<Assembly, kpd::kCells> assembly_;
  // Beats that kpd_llrbuf took and holds while the cell's tick is pending or in pass 1
  std::array<std::deque<LlrBeat>, kpd::kCells> held_;
  std::deque<std::unique_ptr<RefContext>> contexts_;
};

// Model results of a whole case without the design: every context decoded in
// plan order at each drain. Used by the case checker and the noiseless checks.
struct GroundTruthReport {
  int expected = 0;
  int found = 0;
  int aliases = 0;
  std::vector<std::string> errors;
};

GroundTruthReport compare_with_truth(const std::vector<kpd::Result>& hits, const std::vector<ExpectedDci>& truth);

std::string describe(const kpd::Result& result);
std::string describe(const ExpectedDci& dci);

}  // namespace tb

#endif
