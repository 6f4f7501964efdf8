// Reference side of the top-level testbench
#include "tb_ref.h"

#include <algorithm>
#include <sstream>

#include "tb_regs.h"

namespace tb {

Reference::Reference() { reset(); }

void Reference::reset() {
  for (auto& bank : shadow_) bank.words.fill(0);
  for (auto& bank : active_) bank.words.fill(0);
  registers_ = kpd::Registers();
  ctrl_enable_ = false;
  ctrl_dp_reset_ = false;
  commit_ = 0;
  copy_pending_.fill(false);
  pending_ = kpd::PlanRequest();
  causes_.fill(0);
  cause_counts_.fill(0);
  cause_bits_ = 0;
  contexts_.clear();
  for (auto& assembly : assembly_) assembly = Assembly();
  for (auto& held : held_) held.clear();
}

// kpd_cfg is outside DP_RESET, so a scheduled copy still ends in the active bank.
void Reference::dp_reset() {
  for (int cell = 0; cell < kpd::kCells; ++cell)
    if (copy_pending_[cell]) active_[cell] = copy_[cell];
  copy_pending_.fill(false);
  pending_ = kpd::PlanRequest();
  contexts_.clear();
  for (auto& assembly : assembly_) assembly = Assembly();
  for (auto& held : held_) held.clear();
}

void Reference::apb_write(uint32_t address, uint32_t data) {
  address &= 0xFFFC;
  if (address >= kShadowBase && address < kShadowBase + 4 * kpd::kCells * kpd::kConfigWords) {
    int word = (address - kShadowBase) / 4;
    shadow_[word / kpd::kConfigWords].words[word % kpd::kConfigWords] = data;
  } else if (address == kCtrl) {
    ctrl_enable_ = data & kCtrlEnable;
    ctrl_dp_reset_ = data & kCtrlDpReset;
    if (ctrl_dp_reset_) dp_reset();
  } else if (address >= kCellCfg0 && address < kCellCfg0 + 4 * kpd::kCells) {
    int cell = (address - kCellCfg0) / 4;
    registers_.cell_enable[cell] = data & KPD_CELL_CFG_ENABLE;
    registers_.primary[cell] = data & KPD_CELL_CFG_PRIMARY;
    registers_.band_group[cell] = kpd_field_get(data, KPD_CELL_CFG_BAND_GROUP_MASK, KPD_CELL_CFG_BAND_GROUP_SHIFT);
  } else if (address == kCommit) {
    commit_ |= data & KPD_COMMIT_MASK;
  } else if (address >= kMMax0 && address < kMMax0 + 16) {
    if ((data & ~KPD_M_MAX_MASK) == 0) registers_.m_max[(address - kMMax0) / 4] = data & KPD_M_MAX_MASK;
  } else if (address >= kCMax0 && address < kCMax0 + 16) {
    registers_.c_max[(address - kCMax0) / 4] = data & KPD_C_MAX_MASK;
  } else if (address == kNCap) {
    registers_.n_cap = data & KPD_N_CAP_MASK;
  } else if (address >= kNCells0 && address < kNCells0 + 16) {
    registers_.n_cells[(address - kNCells0) / 4] = data & KPD_N_CELLS_MASK;
  } else if (address >= kErrCount0 && address < kErrCount0 + 4 * kpd::kCauses) {
    cause_counts_[(address - kErrCount0) / 4] = 0;
  } else if (address == kIrqStatus) {
    cause_bits_ &= ~static_cast<int>(data & KPD_IRQ_CAUSE_MASK);
  }
}

void Reference::tick(int mask, const std::array<int, 4>& frame, const std::array<int, 4>& slot,
                     const std::array<int, 4>& bwp) {
  if (!enabled()) return;
  for (int cell = 0; cell < kpd::kCells; ++cell) {
    if (!((mask >> cell) & 1) || !registers_.cell_enable[cell]) continue;
    if ((commit_ >> cell) & 1) {
      copy_[cell] = shadow_[cell];
      copy_pending_[cell] = true;
      commit_ &= ~(1 << cell);
    }
    pending_.cells |= 1 << cell;
    pending_.frame[cell] = frame[cell];
    pending_.slot[cell] = slot[cell];
    pending_.bwp[cell] = bwp[cell];
  }
}

std::vector<RefContext*> Reference::plan(int cells) {
  kpd::PlanRequest request = pending_;
  request.cells = cells & pending_.cells;
  pending_.cells &= ~cells;
  for (int cell = 0; cell < kpd::kCells; ++cell)
    if (((request.cells >> cell) & 1) && copy_pending_[cell]) {
      active_[cell] = copy_[cell];
      copy_pending_[cell] = false;
    }

  // free contexts as they stand when the request is taken
  std::array<int, kpd::kCells> busy{};
  for (const auto& context : contexts_)
    if (context->live) busy[context->cell] |= 1 << context->context;

  kpd::PlanResult result = kpd::plan_slot(request, active_, registers_, busy);
  std::vector<RefContext*> created;
  for (int cell = 0; cell < kpd::kCells; ++cell) {
    if (!((request.cells >> cell) & 1)) continue;
    causes_[cell] = result.cells[cell].causes;
    for (int cause = 0; cause < kpd::kCauses; ++cause) count(cause, result.cells[cell].cause_events[cause]);
    for (const kpd::ContextPlan& window : result.cells[cell].windows) {
      auto context = std::make_unique<RefContext>();
      context->cell = cell;
      context->context = window.context;
      context->slot = request.slot[cell];
      context->first_symbol = window.first_symbol;
      context->last_symbol = window.last_symbol;
      context->decodes = window.c_list;
      context->decodes.insert(context->decodes.end(), window.special_list.begin(), window.special_list.end());
      context->c_count = static_cast<int>(window.c_list.size());
      context->s_count = static_cast<int>(window.special_list.size());
      context->snapshot = window.snapshot;
      context->buffer = std::make_unique<kpd::LlrBuffer>();
      context->tick_cycle = cycle_;
      created.push_back(context.get());
      contexts_.push_back(std::move(context));
    }
  }

  // A cell that plans no window ends its hold here.
  for (int cell = 0; cell < kpd::kCells; ++cell)
    if ((request.cells >> cell) & 1) release_held(cell);
  return created;
}

void Reference::publish(RefContext& context) {
  context.published = true;
  release_held(context.cell);
}

void Reference::cancel(int cell, int context) {
  RefContext* entry = find(cell, context);
  if (entry != nullptr) entry->cancelled = true;
}

bool Reference::covered(int cell, int slot, int symbol) {
  for (const RefContext* context : open_windows(cell))
    if (context->slot == slot && symbol >= context->first_symbol && symbol <= context->last_symbol) return true;
  return false;
}

// The hold lasts while the cell's tick waits for the planner or its pass 1 still publishes.
bool Reference::holding(int cell) {
  if ((pending_.cells >> cell) & 1) return true;
  for (const auto& entry : contexts_)
    if (entry->live && entry->cell == cell && !entry->published) return true;
  return false;
}

// Held beats leave in order: the front one once a published window covers it, or
// when the hold ends, whatever then becomes of it.
void Reference::release_held(int cell) {
  std::deque<LlrBeat>& held = held_[cell];
  while (!held.empty()) {
    const LlrBeat& front = held.front();
    if (holding(cell) && !covered(cell, front.slot(), front.symbol())) break;
    LlrBeat beat = front;
    held.pop_front();
    take(beat);
  }
}

void Reference::release(int cell, int context) {
  for (auto& entry : contexts_)
    if (entry->live && entry->cell == cell && entry->context == context) {
      entry->live = false;
      break;
    }
  while (!contexts_.empty() && !contexts_.front()->live) contexts_.pop_front();
}

RefContext* Reference::find(int cell, int context) {
  for (auto& entry : contexts_)
    if (entry->live && entry->cell == cell && entry->context == context) return entry.get();
  return nullptr;
}

bool Reference::any_live() const {
  for (const auto& entry : contexts_)
    if (entry->live) return true;
  return false;
}

std::vector<RefContext*> Reference::live_contexts() {
  std::vector<RefContext*> list;
  for (auto& entry : contexts_)
    if (entry->live) list.push_back(entry.get());
  return list;
}

void Reference::count(int cause, int events) {
  if (events == 0) return;
  cause_counts_[cause] = std::min(cause_counts_[cause] + events, static_cast<int>(KPD_ERR_COUNT_MASK));
  cause_bits_ |= 1 << cause;
}

// Published windows of a cell that still take beats, oldest first. The first is the head.
std::vector<RefContext*> Reference::open_windows(int cell) {
  std::vector<RefContext*> open;
  for (auto& entry : contexts_)
    if (entry->live && entry->cell == cell && entry->published && !entry->cancelled && !entry->closed)
      open.push_back(entry.get());
  return open;
}

// A beat that a later published window covers closes the head early, as often as needed.
void Reference::close_before(int cell, int slot, int symbol) {
  std::vector<RefContext*> open = open_windows(cell);
  auto covers = [&](const RefContext* context) {
    return context->slot == slot && symbol >= context->first_symbol && symbol <= context->last_symbol;
  };
  while (open.size() > 1 && !covers(open.front())) {
    bool later = false;
    for (size_t i = 1; i < open.size(); ++i) later = later || covers(open[i]);
    if (!later) break;
    open.front()->closed = true;
    open.front()->closed_early = true;
    open.front()->close_cycle = cycle_;
    count(kpd::kInputShort, 1);
    open.erase(open.begin());
  }
}

void Reference::beat(const LlrBeat& beat) {
  int cell = beat.cell();
  if (!held_[cell].empty() || (holding(cell) && !covered(cell, beat.slot(), beat.symbol()))) {
    held_[cell].push_back(beat);
    return;
  }
  take(beat);
}

void Reference::take(const LlrBeat& beat) {
  int cell = beat.cell();
  close_before(cell, beat.slot(), beat.symbol());
  Assembly& reg = assembly_[cell];
  int prb = beat.prb();
  int re = beat.re();
  for (int j = 0; j < beat.res(); ++j) {
    bool continues = reg.prb == prb && reg.next_re == re && reg.symbol == beat.symbol() && reg.slot == beat.slot();
    if (!continues) {
      reg = Assembly();
      if (re != 0) {
        // broken continuity: the rest of this REG is dropped
        reg.prb = -1;
        if (++re == kpd::kRegLlrs / 2) {
          re = 0;
          ++prb;
        }
        continue;
      }
      reg.prb = prb;
      reg.symbol = beat.symbol();
      reg.slot = beat.slot();
    }
    reg.llrs[2 * re] = static_cast<int8_t>(beat.llr(2 * j));
    reg.llrs[2 * re + 1] = static_cast<int8_t>(beat.llr(2 * j + 1));
    reg.next_re = re + 1;
    if (reg.next_re == kpd::kRegLlrs / 2) {
      StoredReg whole;
      whole.slot = reg.slot;
      whole.symbol = reg.symbol;
      whole.prb = reg.prb;
      whole.llrs = reg.llrs;
      store_reg(cell, whole);
      reg = Assembly();
      re = 0;
      ++prb;
    } else {
      ++re;
    }
  }
  if (beat.last) {
    StoredReg mark;
    mark.slot = beat.slot();
    mark.symbol = beat.symbol();
    mark.prb = -1;
    store_reg(cell, mark);
  }
}

// A whole REG or a tlast goes to the head window only, and only if its slot matches
// and its symbol lies in the window. Anything else is dropped.
void Reference::store_reg(int cell, const StoredReg& reg) {
  std::vector<RefContext*> open = open_windows(cell);
  if (open.empty()) return;
  RefContext& head = *open.front();
  if (head.slot != reg.slot || reg.symbol < head.first_symbol || reg.symbol > head.last_symbol) return;
  if (reg.prb < 0) {
    head.symbols_done = std::max(head.symbols_done, reg.symbol);
    if (reg.symbol == head.last_symbol) {
      head.closed = true;
      head.close_cycle = cycle_;
    }
    return;
  }
  int row = (reg.symbol - head.first_symbol) * kpd::kPrbs + reg.prb;
  ++head.rows;
  head.buffer->rows[row] = reg.llrs;
  head.buffer->written[row] = true;
}

ModelDecode Reference::run(const RefContext& context, const kpd::Descriptor& descriptor) const {
  ModelDecode decode;
  decode.descriptor = descriptor;
  decode.cell = context.cell;
  decode.context = context.context;
  decode.gathered = kpd::gather(descriptor, context.snapshot, *context.buffer);
  decode.recovered = kpd::rate_recover(descriptor.k, decode.gathered);
  const kpd::Recovered& recovered = decode.recovered;
  decode.paths = kpd::fsscl_decode(recovered.n, recovered.llrs, recovered.frozen, descriptor.k);
  decode.result = kpd::crc_check(decode.paths, descriptor, context.snapshot, context.cell);
  return decode;
}

std::string describe(const kpd::Result& r) {
  std::ostringstream text;
  text << "cell " << r.cell << " frame " << r.frame << " slot " << r.slot << " sym " << r.symbol << " set " << r.set
       << " al " << (1 << r.al_code) << " cce " << r.first_cce << " type " << r.rnti_type << " size " << r.size
       << " margin " << r.margin;
  return text.str();
}

std::string describe(const ExpectedDci& d) {
  std::ostringstream text;
  text << "cell " << d.cell << " frame " << d.frame << " slot " << d.slot << " sym " << d.symbol << " set " << d.set
       << " al " << (1 << d.al_code) << " cce " << d.cce << " type " << d.rnti_type << " size " << d.size;
  return text.str();
}

GroundTruthReport compare_with_truth(const std::vector<kpd::Result>& hits, const std::vector<ExpectedDci>& truth) {
  GroundTruthReport report;
  std::vector<bool> used(hits.size(), false);
  for (const ExpectedDci& dci : truth) {
    ++report.expected;
    bool found = false;
    for (size_t h = 0; h < hits.size() && !found; ++h) {
      const kpd::Result& r = hits[h];
      if (used[h] || r.cell != dci.cell || r.frame != dci.frame || r.slot != dci.slot || r.symbol != dci.symbol ||
          r.al_code != dci.al_code || r.first_cce != dci.cce)
        continue;
      used[h] = true;
      found = true;
      if (r.set != dci.set || r.rnti_type != dci.rnti_type || r.size != dci.size || r.payload != dci.payload)
        report.errors.push_back("model found " + describe(r) + ", transmitted " + describe(dci) +
                                (r.payload != dci.payload ? " (payload differs)" : ""));
    }
    if (found) {
      ++report.found;
    } else if (dci.required) {
      report.errors.push_back("model missed noiseless " + describe(dci));
    }
  }

  // A lower AL candidate inside a repeated codeword decodes the same DCI, and so can a
  // higher AL candidate around it, whose repetition sums hold the whole codeword.
  for (size_t h = 0; h < hits.size(); ++h) {
    if (used[h]) continue;
    const kpd::Result& r = hits[h];
    bool alias = false;
    for (const ExpectedDci& dci : truth) {
      int span = 1 << dci.al_code;
      int r_span = 1 << r.al_code;
      bool inside = r.first_cce >= dci.cce && r.first_cce + r_span <= dci.cce + span;
      bool around = dci.cce >= r.first_cce && dci.cce + span <= r.first_cce + r_span;
      if (r.cell == dci.cell && r.slot == dci.slot && r.symbol == dci.symbol && r.payload == dci.payload &&
          (inside || around))
        alias = true;
    }
    if (alias)
      ++report.aliases;
    else
      report.errors.push_back("model found an untransmitted DCI: " + describe(r));
  }
  return report;
}

}  // namespace tb
