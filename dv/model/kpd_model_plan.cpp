// Slot planning: occasions, windows, contexts, snapshots and decode lists
#include <algorithm>
#include <bitset>

#include "kpd_model.h"

namespace kpd {

namespace {

struct Occasion {
  int set = 0;  // local set index
  int first = 0;
  int last = 0;
  bool kept = true;
  int window = -1;
};

struct CellWork {
  bool active = false;
  const CellConfig* config = nullptr;
  int bwp = 0;
  int mu = 0;
  std::array<SizeConfig, 4> sizes{};
  std::array<uint32_t, 4> size_words{};
  std::array<CoresetConfig, 3> coresets{};
  std::array<bool, 3> usable{};
  std::array<SetConfig, 10> sets{};
  std::array<bool, 10> monitored{};
  std::vector<Occasion> occasions;  // priority order
  std::vector<int> window_context;  // context per window, -1 if dropped
};

void raise(CellPlan& plan, int cause) {
  plan.causes |= 1 << cause;
  ++plan.cause_events[cause];
}

// CSS sets ascending, then USS sets ascending
std::vector<int> priority_order(const CellWork& work) {
  std::vector<int> order;
  for (int pass = 0; pass < 2; ++pass)
    for (int s = 0; s < 10; ++s)
      if (work.monitored[s] && work.sets[s].css == (pass == 0)) order.push_back(s);
  return order;
}

int scrambling_crnti(const CellConfig& config) {
  for (int r = 0; r < 16; ++r) {
    RntiConfig rnti = config.rnti(r);
    if (rnti.valid && rnti.type == 0) return rnti.value;
  }
  return 0;
}

// pass 1 up to the occasions: sizes, CORESETs and monitored sets
void prepare_cell(CellWork& work, CellPlan& plan, const PlanRequest& request, int cell) {
  const CellConfig& config = *work.config;
  for (int s = 0; s < 4; ++s) {
    work.sizes[s] = config.size(s);
    work.size_words[s] = config.words[0x08 + s];
  }
  bool all_c = true;
  for (int s = 0; s < 4; ++s) all_c = all_c && work.sizes[s].a != 0 && !work.sizes[s].special;
  if (all_c) {
    raise(plan, kSizeBudget);
    work.sizes[3] = SizeConfig{};
    work.size_words[3] = 0;
  }

  for (int k = 0; k < 3; ++k) {
    work.coresets[k] = config.coreset(3 * work.bwp + k);
    work.usable[k] = coreset_usable(work.coresets[k]);
  }

  int slots_per_frame = 10 << work.mu;
  int n_abs = request.frame[cell] * slots_per_frame + request.slot[cell];
  int hyperframe = 1024 * slots_per_frame;
  for (int s = 0; s < 10; ++s) {
    SetConfig set = config.set(10 * work.bwp + s);
    work.sets[s] = set;
    // a zero periodicity never monitors, to avoid a modulo by zero
    if (!set.enable || set.periodicity == 0) continue;
    int since = ((n_abs - set.offset) % hyperframe + hyperframe) % hyperframe;
    if (since % set.periodicity >= set.duration) continue;
    if (set.coreset > 2 || !work.usable[set.coreset]) {
      raise(plan, kCfgGeometry);
      continue;
    }
    work.monitored[s] = true;
  }

  for (int s : priority_order(work)) {
    int duration = work.coresets[work.sets[s].coreset].duration;
    for (int n = 0; n < 14; ++n) {
      if (!((work.sets[s].symbol_bitmap >> n) & 1)) continue;
      if (n + duration - 1 > 13) {
        raise(plan, kCfgGeometry);
        continue;
      }
      work.occasions.push_back(Occasion{s, n, n + duration - 1, true, -1});
    }
  }
}

// QCL-TypeD rule over the cells of one band group
void apply_qcl(std::array<CellWork, kCells>& work, const std::vector<int>& cells) {
  std::array<int, 14> mark;
  mark.fill(-1);
  for (int pass = 0; pass < 2; ++pass) {
    for (int cell : cells) {
      for (Occasion& occasion : work[cell].occasions) {
        const SetConfig& set = work[cell].sets[occasion.set];
        if (set.css != (pass == 0)) continue;
        const CoresetConfig& coreset = work[cell].coresets[set.coreset];
        if (coreset.qcl_valid) {
          for (int s = occasion.first; s <= occasion.last; ++s)
            if (mark[s] >= 0 && mark[s] != coreset.qcl_id) occasion.kept = false;
        }
        if (!occasion.kept || !coreset.qcl_valid) continue;
        for (int s = occasion.first; s <= occasion.last; ++s)
          if (mark[s] < 0) mark[s] = coreset.qcl_id;
      }
    }
  }
}

// group the kept occasions into windows and give each a context
void form_windows(CellWork& work, CellPlan& plan, int busy, const PlanRequest& request,
                  int cell) {
  int free_contexts = ~busy & 0xFF;
  int covered_to = -1;  // last symbol covered by a window
  int window_count = 0;
  std::vector<std::pair<int, int>> spans;  // first, last

  while (true) {
    int start = 14;
    for (const Occasion& occasion : work.occasions)
      if (occasion.kept && occasion.window < 0 && occasion.first > covered_to)
        start = std::min(start, occasion.first);
    if (start == 14) break;
    int end = start + 2;
    covered_to = end;

    int window = window_count++;
    int last = start;
    for (Occasion& occasion : work.occasions) {
      if (!occasion.kept || occasion.first < start || occasion.first > end) continue;
      if (occasion.last > end) {
        raise(plan, kOccasionCrossing);
        occasion.kept = false;
        continue;
      }
      occasion.window = window;
      last = std::max(last, occasion.last);
    }

    int context = -1;
    if (window < kMaxWindows && free_contexts != 0) {
      context = __builtin_ctz(free_contexts);
      free_contexts &= ~(1 << context);
    } else {
      raise(plan, kOccasionOverflow);
      for (Occasion& occasion : work.occasions)
        if (occasion.window == window) occasion.kept = false;
    }
    work.window_context.push_back(context);
    spans.push_back({start, last});
  }

  // snapshot common to the cell's windows
  const CellConfig& config = *work.config;
  Snapshot base;
  base.words[0] = (request.frame[cell] & 0x3FF) | ((request.slot[cell] & 0x7F) << 10) |
                  ((work.bwp & 3) << 17) | ((work.mu & 7) << 19);
  base.words[1] = scrambling_crnti(config);
  for (int s = 0; s < 4; ++s) base.words[4 + s] = work.size_words[s];
  for (int n = 0; n < 10; ++n) base.words[8 + n] = (work.sets[n].rnti_mask & 0xFF) | (work.sets[n].css << 8);
  for (int k = 0; k < 3; ++k)
    if (work.usable[k]) base.set_coreset(k, coreset_geometry(work.coresets[k], config.cell_id()));
  for (int r = 0; r < 16; ++r) base.words[32 + r] = config.words[0x10 + r];

  for (size_t w = 0; w < spans.size(); ++w) {
    if (work.window_context[w] < 0) continue;
    ContextPlan context;
    context.context = work.window_context[w];
    context.first_symbol = spans[w].first;
    context.last_symbol = spans[w].second;
    context.snapshot = base;
    context.snapshot.words[2] = spans[w].first | (spans[w].second << 4);
    plan.windows.push_back(context);
  }
}

constexpr int kMaxCces = 45 * 3;

int limit(int per_mu, int cap, int cells_mu, int cells_total) {
  if (cells_total <= cap) return per_mu;
  return std::min(per_mu, cap * per_mu * cells_mu / cells_total);
}

// pass 2: candidates, merging, limits
struct MapState {
  std::vector<ContextPlan> windows;
  // CCE bits, up to 135 for 45 groups of three symbols
  std::array<std::array<std::array<std::bitset<kMaxCces>, 14>, 3>, kMaxWindows> occupancy{};
  int blind_decodes = 0;
  int cces = 0;
};

void map_cell(CellWork& work, CellPlan& plan, const Registers& registers, const PlanRequest& request,
              int cell) {
  int mu = work.mu > 3 ? 3 : work.mu;
  int cells_total = 0;
  for (int m = 0; m < 4; ++m) cells_total += registers.n_cells[m];
  int bd_limit = limit(registers.m_max[mu], registers.n_cap, registers.n_cells[mu], cells_total);
  int cce_limit = limit(registers.c_max[mu], registers.n_cap, registers.n_cells[mu], cells_total);

  std::array<int, 3> hash{};
  for (int k = 0; k < 3; ++k) {
    const CoresetConfig& coreset = work.coresets[k];
    uint64_t y = coreset.hash_seed;
    for (int p = 0; p <= request.slot[cell]; ++p)
      y = coreset.hash_d ? (uint64_t(coreset.hash_a) * y) % coreset.hash_d : 0;
    hash[k] = static_cast<int>(y);
  }

  // window index to position in plan.windows
  std::vector<int> window_slot(work.window_context.size(), -1);
  for (size_t w = 0, i = 0; w < work.window_context.size(); ++w)
    if (work.window_context[w] >= 0) window_slot[w] = static_cast<int>(i++);

  MapState state;
  state.windows = plan.windows;
  bool dropping = false;

  for (int s : priority_order(work)) {
    const SetConfig& set = work.sets[s];
    bool has_occasions = false;
    for (const Occasion& occasion : work.occasions)
      has_occasions = has_occasions || (occasion.set == s && occasion.kept);
    if (!has_occasions) continue;

    MapState saved = state;
    bool over = dropping;
    const CoresetConfig& coreset = work.coresets[set.coreset];
    CoresetGeometry geometry = coreset_geometry(coreset, work.config->cell_id());
    int n_cce = geometry.n_cce;
    int y = set.css ? 0 : hash[set.coreset];
    bool scrambled = !set.css && coreset.dmrs_valid;

    for (const Occasion& occasion : work.occasions) {
      if (over) break;
      if (occasion.set != s || !occasion.kept) continue;
      ContextPlan& context = state.windows[window_slot[occasion.window]];
      auto& occupied = state.occupancy[occasion.window][set.coreset][occasion.first];

      for (int al = 0; al < 5 && !over; ++al) {
        int l = 1 << al;
        int m_count = set.candidates[al];
        if (m_count == 0 || l > n_cce) continue;
        for (int m = 0; m < m_count && !over; ++m) {
          int cce = l * ((y + m * n_cce / (l * m_count)) % (n_cce / l));
          for (int z = 0; z < 4 && !over; ++z) {
            if (!((set.size_mask >> z) & 1)) continue;
            const SizeConfig& size = work.sizes[z];
            if (size.a == 0) continue;
            int rnti_mask = set.rnti_mask & size.rnti_mask;
            if (rnti_mask == 0) continue;
            int k = std::max(size.a, 12) + 24;
            if (k > 108 * l) {
              raise(plan, kKGreaterThanE);
              continue;
            }

            Descriptor* existing = nullptr;
            for (ContextPlan& other : state.windows) {
              for (auto* list : {&other.c_list, &other.special_list}) {
                for (Descriptor& d : *list) {
                  if (d.coreset == set.coreset && d.first_symbol == occasion.first && d.first_cce == cce &&
                      d.al_code == al && d.k == k && d.scrambled == scrambled)
                    existing = &d;
                }
              }
            }
            if (existing) {
              existing->rnti_mask |= rnti_mask;
              existing->set_mask |= 1 << s;
              existing->size_mask |= 1 << z;
              continue;
            }

            Descriptor d;
            d.coreset = set.coreset;
            d.first_symbol = occasion.first;
            d.last_symbol = occasion.last;
            d.first_cce = cce;
            d.al_code = al;
            d.k = k;
            d.size_mask = 1 << z;
            d.scrambled = scrambled;
            d.special = size.special;
            d.rnti_mask = rnti_mask;
            d.set_mask = 1 << s;
            (size.special ? context.special_list : context.c_list).push_back(d);

            ++state.blind_decodes;
            for (int j = cce; j < cce + l; ++j) {
              if (!occupied.test(j)) {
                occupied.set(j);
                ++state.cces;
              }
            }
            if (state.blind_decodes > bd_limit || state.cces > cce_limit) over = true;
          }
        }
      }
    }

    if (over) {
      state = saved;
      dropping = true;
      if (set.css) raise(plan, kCssOverLimit);
      if (registers.primary[cell]) {
        if (!set.css) raise(plan, kOverbookPcell);
      } else {
        raise(plan, kOverbookScell);
      }
    }
  }

  plan.windows = state.windows;
  plan.blind_decodes = state.blind_decodes;
  plan.cces = state.cces;
}

}  // namespace

PlanResult plan_slot(const PlanRequest& request, const std::array<CellConfig, kCells>& banks,
                     const Registers& registers, const std::array<int, kCells>& busy_contexts) {
  PlanResult result;
  std::array<CellWork, kCells> work;

  for (int cell = 0; cell < kCells; ++cell) {
    if (!((request.cells >> cell) & 1)) continue;
    work[cell].config = &banks[cell];
    work[cell].bwp = request.bwp[cell] & 3;
    BwpConfig bwp = banks[cell].bwp(work[cell].bwp);
    if (!bwp.valid) continue;
    work[cell].active = true;
    work[cell].mu = bwp.mu;
    prepare_cell(work[cell], result.cells[cell], request, cell);
  }

  for (int group = 0; group < 4; ++group) {
    std::vector<int> cells;
    for (int cell = 0; cell < kCells; ++cell)
      if (work[cell].active && registers.band_group[cell] == group) cells.push_back(cell);
    if (!cells.empty()) apply_qcl(work, cells);
  }

  for (int cell = 0; cell < kCells; ++cell)
    if (work[cell].active) form_windows(work[cell], result.cells[cell], busy_contexts[cell], request, cell);

  for (int cell = 0; cell < kCells; ++cell)
    if (work[cell].active) map_cell(work[cell], result.cells[cell], registers, request, cell);

  return result;
}

}  // namespace kpd
