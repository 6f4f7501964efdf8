// Performance harness: replays a case at its own pace and times occasions, decode occupancy and planning
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "tb_case.h"
#include "tb_ref.h"
#include "tb_regs.h"
#include "verilated.h"

namespace {

// customer's figures
constexpr uint64_t kOccasionLimit = 7600;
constexpr double kOccupancyLimit = 0.60;
constexpr uint64_t kPlanLimit = 4000;
constexpr uint64_t kSlotCycles = 56250;  // mu = 3 at 450 MHz

constexpr uint64_t kWatchdogCycles = 400000;
constexpr uint64_t kMaxErrors = 8;

enum class Measure { kOccasion, kOccupancy, kPlan };

struct Options {
  std::vector<std::string> cases;
  Measure measure = Measure::kOccasion;
  bool model_only = false;
  bool verbose = false;
};

struct Tally {
  int passed = 0;
  int failed = 0;

  void check(const std::string& name, bool ok, const std::string& why) {
    if (ok) {
      std::printf("PASS %s\n", name.c_str());
      ++passed;
    } else {
      std::printf("FAIL %s: %s\n", name.c_str(), why.c_str());
      ++failed;
    }
  }
};

std::string join_errors(const std::vector<std::string>& errors) {
  std::string text = errors.front();
  if (errors.size() > 1) text += " (+" + std::to_string(errors.size() - 1) + " more)";
  return text;
}

// Checks a planned context against the case's stated shape: decodes per window and code length.
void check_shape(const tb::Case& test, const tb::RefContext& context, std::vector<std::string>& errors) {
  int decodes = static_cast<int>(test.option("window_decodes", 0));
  int code_length = static_cast<int>(test.option("code_length", 0));
  std::string where = "cell " + std::to_string(context.cell) + " slot " + std::to_string(context.slot) +
                      " symbols " + std::to_string(context.first_symbol) + "-" + std::to_string(context.last_symbol);
  if (decodes > 0 && static_cast<int>(context.decodes.size()) != decodes)
    errors.push_back(where + " plans " + std::to_string(context.decodes.size()) + " decodes, the case needs " +
                     std::to_string(decodes));
  if (code_length > 0)
    for (const kpd::Descriptor& d : context.decodes)
      if ((1 << kpd::code_log_length(d.k, d.e())) != code_length)
        errors.push_back(where + " has a decode at N = " +
                         std::to_string(1 << kpd::code_log_length(d.k, d.e())) + ": " + kpd::to_string(d));
}

// ---------------------------------------------------------------------------
// Model alone: every context is decoded when its cell ticks again, or at the drain.

bool model_check(const tb::Case& test, std::string& why) {
  tb::Reference reference;
  std::vector<kpd::Result> hits;
  std::vector<tb::ExpectedDci> truth;
  std::vector<std::string> errors;
  int decodes = 0;
  int windows_needed = static_cast<int>(test.option("windows", 0));
  // the causes that every ticked cell must raise, none unless the case names them
  int causes_needed = static_cast<int>(test.option("plan_causes", 0));

  auto finish = [&](int cells) {
    for (tb::RefContext* context : reference.live_contexts()) {
      if (!((cells >> context->cell) & 1)) continue;
      for (const kpd::Descriptor& descriptor : context->decodes) {
        tb::ModelDecode decode = reference.run(*context, descriptor);
        ++decodes;
        if (decode.result.hit) hits.push_back(decode.result);
      }
      reference.release(context->cell, context->context);
    }
  };

  for (const tb::Event& event : test.events) {
    switch (event.kind) {
      case tb::EventKind::kApbWrite:
        reference.apb_write(event.address, event.data);
        break;
      case tb::EventKind::kTick: {
        finish(event.tick_mask);
        reference.tick(event.tick_mask, event.frame, event.slot, event.bwp);
        std::array<int, 4> windows{};
        for (tb::RefContext* context : reference.plan(reference.pending().cells)) {
          reference.publish(*context);
          if (context->decodes.empty()) reference.cancel(context->cell, context->context);
          ++windows[context->cell];
          check_shape(test, *context, errors);
        }
        for (int c = 0; c < 4; ++c) {
          if (!((event.tick_mask >> c) & 1)) continue;
          if (reference.plan_causes(c) != causes_needed) {
            char causes[64];
            std::snprintf(causes, sizeof causes, " raises causes 0x%03x, the case needs 0x%03x",
                          reference.plan_causes(c), causes_needed);
            errors.push_back("cell " + std::to_string(c) + " slot " + std::to_string(event.slot[c]) + causes);
          }
          if (windows_needed > 0 && windows[c] != windows_needed)
            errors.push_back("cell " + std::to_string(c) + " slot " + std::to_string(event.slot[c]) + " plans " +
                             std::to_string(windows[c]) + " windows, the case needs " +
                             std::to_string(windows_needed));
        }
        break;
      }
      case tb::EventKind::kBeats:
        for (const tb::LlrBeat& beat : event.beats) reference.beat(beat);
        break;
      case tb::EventKind::kDci:
        truth.push_back(event.dci);
        break;
      case tb::EventKind::kDrain:
        finish(0xF);
        break;
      default:
        break;
    }
  }
  tb::GroundTruthReport report = tb::compare_with_truth(hits, truth);
  errors.insert(errors.end(), report.errors.begin(), report.errors.end());
  if (report.expected == 0) errors.push_back("the case transmits no DCI");
  std::printf("  model %s: %d decodes, %d of %d transmitted DCIs found, %d aliases\n", test.name.c_str(), decodes,
              report.found, report.expected, report.aliases);
  if (errors.empty()) return true;
  why = join_errors(errors);
  return false;
}

// ---------------------------------------------------------------------------
// Design run

struct InFlight {
  int cell = 0;
  int context = 0;
  tb::ModelDecode model;
};

struct Occasion {
  int cell = 0;
  int slot = 0;
  int last_symbol = 0;
  int decodes = 0;
  int verdicts = 0;
  bool last_hit = false;  // the last decode in issue order gives a result
  uint64_t last_verdict = 0;
  uint64_t last_result = 0;
  uint64_t coreset_done = 0;  // tlast of the window's last symbol
};

struct PlanTiming {
  uint64_t tick = 0;
  int mask = 0;
  int windows_expected = 0;
  int windows_seen = 0;
  uint64_t last_window = 0;
};

class Bench {
 public:
  Bench(const tb::Case& test, const Options& options);
  ~Bench();
  bool run(std::string& why);

  // figures
  std::vector<Occasion> occasions;
  std::vector<PlanTiming> plans;
  uint64_t busy_cycles = 0;
  uint64_t busy_register = 0;
  bool busy_register_read = false;
  uint64_t ready_low_cycles = 0;
  uint64_t first_tick = 0;
  uint64_t slots = 0;
  uint64_t cycles = 0;
  bool completed = false;  // every event of the case was played
  int decodes = 0;
  int results = 0;
  std::vector<kpd::Result> design_results;
  std::vector<tb::ExpectedDci> truth;

 private:
  void step();
  void drive();
  void sample();
  void error(const std::string& text);
  void trace(const std::string& text);
  bool work_outstanding() const;
  bool start_event(const tb::Event& event);
  bool event_done();

  void on_plan_request();
  void on_window();
  void on_commit();
  void on_job();
  void on_verdict();
  void on_release();
  void on_result_beat();

  const tb::Case& test_;
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_top> top_;
  tb::Reference reference_;
  uint64_t cycle_ = 0;
  std::vector<std::string> errors_;

  size_t event_index_ = 0;
  const tb::Event* current_ = nullptr;
  int wait_cycles_ = 0;
  int apb_phase_ = 0;  // 0 idle, 1 setup, 2 access
  bool apb_done_ = false;
  size_t beat_index_ = 0;
  bool tick_pulse_ = false;
  int reset_cycles_ = 10;

  bool progress_ = false;
  uint64_t last_progress_ = 0;
  std::array<std::deque<tb::RefContext*>, 4> expected_windows_;
  std::map<int, tb::RefContext*> committed_;
  std::map<int, size_t> occasion_of_;  // context key to its entry in occasions
  std::map<int, InFlight> in_flight_;
  std::deque<int> issue_order_;
  std::deque<std::pair<kpd::Result, int>> expected_results_;  // with the occasion it closes, or -1
  std::vector<uint64_t> result_beats_;
  std::map<std::array<int, 3>, uint64_t> symbol_done_;  // (cell, slot, symbol) to the cycle of its tlast
};

Bench::Bench(const tb::Case& test, const Options& options)
    : test_(test), options_(options), context_(new VerilatedContext) {
  context_->randReset(2);
  context_->fatalOnError(false);
  context_->randSeed(static_cast<int>(test.seed & 0x7FFFFFFF));
  top_.reset(new Vtb_top(context_.get()));
  slots = static_cast<uint64_t>(test.option("slots", 1));
}

Bench::~Bench() { top_->final(); }

void Bench::trace(const std::string& text) {
  if (options_.verbose) std::printf("    [%llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
}

void Bench::error(const std::string& text) {
  if (errors_.size() < kMaxErrors) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
}

bool Bench::work_outstanding() const {
  return !in_flight_.empty() || !committed_.empty() || !result_beats_.empty() || !expected_results_.empty() ||
         reference_.pending().cells != 0 || reference_.any_live();
}

bool Bench::start_event(const tb::Event& event) {
  switch (event.kind) {
    case tb::EventKind::kApbWrite:
    case tb::EventKind::kApbRead:
      apb_phase_ = 1;
      apb_done_ = false;
      return false;
    case tb::EventKind::kTick:
      tick_pulse_ = true;
      return false;
    case tb::EventKind::kGap:
      wait_cycles_ = event.cycles;
      return false;
    case tb::EventKind::kBeats:
      beat_index_ = 0;
      return false;
    case tb::EventKind::kDci:
      truth.push_back(event.dci);
      return true;
    case tb::EventKind::kDrain:
      wait_cycles_ = 64;
      return false;
    default:
      error("event kind " + std::to_string(static_cast<int>(event.kind)) + " is not used in performance cases");
      return true;
  }
}

bool Bench::event_done() {
  const tb::Event& event = *current_;
  switch (event.kind) {
    case tb::EventKind::kApbWrite:
    case tb::EventKind::kApbRead:
      return apb_done_;
    case tb::EventKind::kTick:
      return !tick_pulse_;
    case tb::EventKind::kGap:
    case tb::EventKind::kDrain:
      return wait_cycles_ == 0 && (event.kind == tb::EventKind::kGap || !work_outstanding());
    case tb::EventKind::kBeats:
      return beat_index_ == event.beats.size();
    default:
      return true;
  }
}

void Bench::drive() {
  Vtb_top& t = *top_;
  bool apb = current_ && (current_->kind == tb::EventKind::kApbWrite || current_->kind == tb::EventKind::kApbRead);
  t.s_apb_psel = apb && apb_phase_ != 0;
  t.s_apb_penable = apb && apb_phase_ == 2;
  t.s_apb_pwrite = apb && current_->kind == tb::EventKind::kApbWrite;
  t.s_apb_paddr = apb ? current_->address & 0xFFFF : 0;
  t.s_apb_pwdata = apb ? current_->data : 0;
  t.s_apb_pstrb = 0xF;
  t.s_apb_pprot = 0;

  t.slot_tick = 0;
  if (tick_pulse_) {
    uint64_t frames = 0;
    uint32_t slots_field = 0;
    uint32_t bwps = 0;
    for (int c = 0; c < 4; ++c) {
      frames |= static_cast<uint64_t>(current_->frame[c] & 0x3FF) << (10 * c);
      slots_field |= static_cast<uint32_t>(current_->slot[c] & 0x7F) << (7 * c);
      bwps |= static_cast<uint32_t>(current_->bwp[c] & 0x3) << (2 * c);
    }
    t.slot_tick = current_->tick_mask;
    t.slot_frame = frames;
    t.slot_num = slots_field;
    t.slot_bwp = bwps;
  }

  bool beat = current_ && current_->kind == tb::EventKind::kBeats && beat_index_ < current_->beats.size();
  t.s_axis_llr_tvalid = beat;
  if (beat) {
    const tb::LlrBeat& b = current_->beats[beat_index_];
    t.s_axis_llr_tuser = b.tuser;
    for (int w = 0; w < 3; ++w) t.s_axis_llr_tdata[w] = b.tdata[w];
    t.s_axis_llr_tlast = b.last;
  }
  t.m_axis_dci_tready = 1;
  t.rst_n = reset_cycles_ == 0;
}

void Bench::step() {
  Vtb_top& t = *top_;
  t.clk = 0;
  drive();
  t.eval();
  context_->timeInc(1);
  progress_ = false;
  sample();
  t.clk = 1;
  t.eval();
  context_->timeInc(1);
  ++cycle_;
  if (context_->gotError()) {
    error("assertion failed (see the %Error line above)");
    context_->gotError(false);
  }
  if (progress_) last_progress_ = cycle_;
  if (work_outstanding() && cycle_ - last_progress_ > kWatchdogCycles)
    error("no progress for " + std::to_string(kWatchdogCycles) + " cycles (hang)");
}

void Bench::sample() {
  Vtb_top& t = *top_;

  if (t.slot_tick) {
    trace("tick " + std::to_string(t.slot_tick));
    if (first_tick == 0) first_tick = cycle_;
    reference_.tick(t.slot_tick, current_->frame, current_->slot, current_->bwp);
    PlanTiming plan;
    plan.tick = cycle_;
    plan.mask = t.slot_tick;
    plans.push_back(plan);
    tick_pulse_ = false;
  }

  // windows and cancels first, so a beat in the same cycle sees them
  if (t.probe_dp_rst_n) {
    if (t.probe_plan_req_valid && t.probe_plan_req_ready) on_plan_request();
    if (t.probe_win_valid && t.probe_win_ready) on_window();
    if (t.probe_cancel_valid) reference_.cancel(t.probe_cancel_cell, t.probe_cancel_ctx);
  }

  if (t.s_axis_llr_tvalid && t.s_axis_llr_tready) {
    progress_ = true;
    const tb::LlrBeat& b = current_->beats[beat_index_++];
    reference_.beat(b);
    if (b.last) symbol_done_[{b.cell(), b.slot(), b.symbol()}] = cycle_;
  } else if (t.s_axis_llr_tvalid && t.rst_n) {
    ++ready_low_cycles;
  }

  // Occupancy counts the cycles that start with a decode issued and not yet given its verdict.
  if (!issue_order_.empty()) ++busy_cycles;

  // internal channels carry unknowns while the data path is in reset
  if (t.probe_dp_rst_n) {
    if (t.probe_commit_valid && t.probe_commit_ready) on_commit();
    if (t.probe_job_valid && t.probe_job_ready) on_job();
    if (t.probe_verdict_valid) on_verdict();
    if (t.probe_ctx_release_valid) on_release();
    if ((t.probe_rd_valid && t.probe_rd_ready) || (t.probe_path_valid && t.probe_path_ready) ||
        (t.probe_rr_valid && t.probe_rr_ready) || (t.probe_gat_valid && t.probe_gat_ready))
      progress_ = true;
  }
  if (t.m_axis_dci_tvalid && t.m_axis_dci_tready) on_result_beat();

  if (apb_phase_ == 2 && t.s_apb_pready) {
    progress_ = true;
    uint32_t address = t.s_apb_paddr;
    if (t.s_apb_pslverr) error("PSLVERR at address " + std::to_string(address));
    if (t.s_apb_pwrite && !t.s_apb_pslverr) reference_.apb_write(address, t.s_apb_pwdata);
    if (!t.s_apb_pwrite && address == KPD_REG_BUSY_CYCLES) {
      busy_register = t.s_apb_prdata;
      busy_register_read = true;
    } else if (!t.s_apb_pwrite && t.s_apb_prdata != current_->data) {
      error("read of address " + std::to_string(address) + " gave " + std::to_string(t.s_apb_prdata) +
            ", expected " + std::to_string(current_->data));
    }
    apb_phase_ = 0;
    apb_done_ = true;
  } else if (apb_phase_ == 1) {
    apb_phase_ = 2;
  }

  if (reset_cycles_ > 0) {
    --reset_cycles_;
    return;
  }
  if (wait_cycles_ > 0) --wait_cycles_;
  while (true) {
    if (current_ == nullptr) {
      if (event_index_ == test_.events.size()) break;
      current_ = &test_.events[event_index_++];
      if (start_event(*current_)) {
        current_ = nullptr;
        continue;
      }
      break;
    }
    if (!event_done()) break;
    current_ = nullptr;
  }
}

void Bench::on_plan_request() {
  progress_ = true;
  int cells = top_->probe_plan_req_cells;
  if ((cells & ~reference_.pending().cells) != 0) error("plan request for cells without a pending tick");
  int planned = 0;
  for (tb::RefContext* context : reference_.plan(cells)) {
    expected_windows_[context->cell].push_back(context);
    ++planned;
  }
  // Windows count toward the latest tick that named the cells.
  for (auto it = plans.rbegin(); it != plans.rend(); ++it)
    if ((it->mask & cells) == cells) {
      it->windows_expected += planned;
      break;
    }
  trace("plan request " + std::to_string(cells) + ", " + std::to_string(planned) + " windows");
}

void Bench::on_window() {
  Vtb_top& t = *top_;
  progress_ = true;
  int cell = t.probe_win_cell;
  if (expected_windows_[cell].empty()) {
    error("window of cell " + std::to_string(cell) + " that the model does not plan");
    return;
  }
  tb::RefContext* expected = expected_windows_[cell].front();
  expected_windows_[cell].pop_front();
  reference_.publish(*expected);
  if (t.probe_win_ctx != expected->context || t.probe_win_slot != expected->slot ||
      t.probe_win_first_sym != expected->first_symbol || t.probe_win_last_sym != expected->last_symbol)
    error("window of cell " + std::to_string(cell) + " differs from the model's (suspect plan)");
  for (auto it = plans.rbegin(); it != plans.rend(); ++it)
    if ((it->mask >> cell) & 1) {
      ++it->windows_seen;
      it->last_window = cycle_;
      break;
    }
  trace("window cell " + std::to_string(cell) + " ctx " + std::to_string(t.probe_win_ctx));
}

void Bench::on_commit() {
  Vtb_top& t = *top_;
  progress_ = true;
  int cell = t.probe_commit_cell;
  int ctx = t.probe_commit_ctx;
  tb::RefContext* context = reference_.find(cell, ctx);
  if (context == nullptr) {
    error("commit of cell " + std::to_string(cell) + " ctx " + std::to_string(ctx) + " that the model does not plan");
    return;
  }
  if (t.probe_commit_c_count != context->c_count || t.probe_commit_s_count != context->s_count)
    error("commit counts differ from the model's (suspect plan)");
  committed_[cell * 8 + ctx] = context;
  if (!context->decodes.empty()) {
    Occasion occasion;
    occasion.cell = cell;
    occasion.slot = context->slot;
    occasion.last_symbol = context->last_symbol;
    occasion.decodes = static_cast<int>(context->decodes.size());
    occasion_of_[cell * 8 + ctx] = occasions.size();
    occasions.push_back(occasion);
  }
}

void Bench::on_job() {
  Vtb_top& t = *top_;
  progress_ = true;
  int key = t.probe_job_cell * 8 + t.probe_job_ctx;
  auto found = committed_.find(key);
  if (found == committed_.end()) {
    error("job for an uncommitted context");
    return;
  }
  tb::RefContext* context = found->second;
  if (context->issued >= static_cast<int>(context->decodes.size())) {
    error("extra job for cell " + std::to_string(key / 8) + " ctx " + std::to_string(key % 8));
    return;
  }
  const kpd::Descriptor& expected = context->decodes[context->issued];
  kpd::Descriptor seen = kpd::Descriptor::unpack(t.probe_job_desc);
  if (!(seen == expected))
    error("job " + kpd::to_string(seen) + ", model " + kpd::to_string(expected) + " (suspect plan or sched)");
  ++context->issued;
  ++decodes;

  int seq = t.probe_job_seq;
  if (in_flight_.count(seq)) error("sequence number " + std::to_string(seq) + " reused while in flight");
  InFlight& entry = in_flight_[seq];
  entry.cell = key / 8;
  entry.context = key % 8;
  entry.model = reference_.run(*context, expected);
  issue_order_.push_back(seq);
}

void Bench::on_verdict() {
  Vtb_top& t = *top_;
  progress_ = true;
  int key = t.probe_verdict_cell * 8 + t.probe_verdict_ctx;
  if (issue_order_.empty()) {
    error("verdict with no decode in flight");
    return;
  }
  int seq = issue_order_.front();
  issue_order_.pop_front();
  InFlight entry = in_flight_[seq];
  in_flight_.erase(seq);
  if (entry.cell * 8 + entry.context != key) error("verdict out of decode order");
  auto found = committed_.find(key);
  if (found == committed_.end()) {
    error("verdict for an uncommitted context");
    return;
  }
  ++found->second->verdicts;
  int index = -1;
  auto occasion = occasion_of_.find(key);
  if (occasion != occasion_of_.end()) {
    Occasion& o = occasions[occasion->second];
    o.last_verdict = cycle_;
    if (++o.verdicts == o.decodes) {
      o.last_hit = entry.model.result.hit;
      index = static_cast<int>(occasion->second);
    }
  }
  if (entry.model.result.hit) expected_results_.push_back({entry.model.result, index});
}

void Bench::on_release() {
  progress_ = true;
  int key = top_->probe_ctx_release_id;
  auto found = committed_.find(key);
  if (found == committed_.end()) {
    error("release of an uncommitted context");
    return;
  }
  tb::RefContext* context = found->second;
  if (context->verdicts != static_cast<int>(context->decodes.size()))
    error("release of cell " + std::to_string(key / 8) + " ctx " + std::to_string(key % 8) + " after " +
          std::to_string(context->verdicts) + " of " + std::to_string(context->decodes.size()) + " verdicts");
  committed_.erase(found);
  occasion_of_.erase(key);
  reference_.release(key / 8, key % 8);
}

void Bench::on_result_beat() {
  Vtb_top& t = *top_;
  progress_ = true;
  result_beats_.push_back(t.m_axis_dci_tdata);
  bool last = result_beats_.size() == 4;
  if (t.m_axis_dci_tlast != last) error("m_axis_dci_tlast on beat " + std::to_string(result_beats_.size() - 1));
  if (!last) return;
  std::array<uint64_t, 4> seen{};
  for (int i = 0; i < 4; ++i) seen[i] = result_beats_[i];
  result_beats_.clear();
  ++results;
  kpd::Result got = kpd::Result::unpack(seen);
  design_results.push_back(got);
  if (expected_results_.empty()) {
    error("result that the model does not expect: " + tb::describe(got));
    return;
  }
  auto [model, index] = expected_results_.front();
  expected_results_.pop_front();
  if (seen != model.pack()) error("result " + tb::describe(got) + ", model " + tb::describe(model));
  if (index >= 0) {
    Occasion& o = occasions[index];
    o.last_result = cycle_;
    auto done = symbol_done_.find({o.cell, o.slot, o.last_symbol});
    if (done != symbol_done_.end()) o.coreset_done = done->second;
  }
}

bool Bench::run(std::string& why) {
  top_->rst_n = 0;
  uint64_t limit = static_cast<uint64_t>(test_.option("max_cycles", 2e7));
  while (cycle_ < limit && errors_.size() < kMaxErrors) {
    step();
    if (current_ == nullptr && event_index_ == test_.events.size()) break;
  }
  cycles = cycle_;
  completed = current_ == nullptr && event_index_ == test_.events.size();
  if (!completed)
    error("stopped at event " + std::to_string(event_index_) + " of " + std::to_string(test_.events.size()));
  if (!busy_register_read) error("BUSY_CYCLES was not read");
  tb::GroundTruthReport report = tb::compare_with_truth(design_results, truth);
  for (const std::string& text : report.errors) error("design: " + text);
  if (report.expected == 0) error("the case transmits no DCI");
  std::printf("  %s: %llu cycles, %d decodes, %d results, %d of %d transmitted DCIs found\n", test_.name.c_str(),
              static_cast<unsigned long long>(cycle_), decodes, results, report.found, report.expected);
  if (errors_.empty()) return true;
  why = errors_.front();
  for (size_t i = 1; i < errors_.size(); ++i) std::printf("    also %s\n", errors_[i].c_str());
  return false;
}

// ---------------------------------------------------------------------------
// Figures

void figure(Tally& tally, const std::string& name, const std::string& value, const std::string& target, bool ok,
            const std::string& why) {
  std::printf("%s: %s (target %s)\n", name.c_str(), value.c_str(), target.c_str());
  tally.check(name, ok, why);
}

void report_occasion(Tally& tally, const std::string& name, const Bench& bench) {
  uint64_t worst = 0;
  std::vector<std::string> problems;
  for (const Occasion& o : bench.occasions) {
    std::string where = "cell " + std::to_string(o.cell) + " slot " + std::to_string(o.slot);
    if (!o.last_hit || o.last_result == 0 || o.coreset_done == 0) {
      problems.push_back(where + ": the last decode gave no timed result");
      continue;
    }
    worst = std::max(worst, o.last_result - o.coreset_done);
  }
  if (bench.occasions.empty()) problems.push_back("no occasion was decoded");
  if (!bench.completed) problems.push_back("the run stopped before the end of the case");
  bool measured = problems.empty();
  std::string value = measured ? std::to_string(worst) + " cycles" : "not measured";
  std::string why = measured ? std::to_string(worst) + " cycles from the CORESET's last LLR to the last result"
                             : join_errors(problems);
  figure(tally, name + "_latency", value, "<= " + std::to_string(kOccasionLimit) + " cycles",
         measured && worst <= kOccasionLimit, why);
}

void report_occupancy(Tally& tally, const std::string& name, const Bench& bench) {
  // A run cut short would understate both figures, so it measures nothing.
  double span = static_cast<double>(bench.slots * kSlotCycles);
  double share = bench.busy_cycles / span;
  char value[64];
  std::snprintf(value, sizeof value, "%.1f %%", 100.0 * share);
  char why[160];
  std::snprintf(why, sizeof why, "%llu busy cycles over %llu slots of %llu cycles",
                static_cast<unsigned long long>(bench.busy_cycles), static_cast<unsigned long long>(bench.slots),
                static_cast<unsigned long long>(kSlotCycles));
  std::string cut = "not measured, the run stopped before the end of the case";
  figure(tally, name + "_occupancy", bench.completed ? value : "not measured", "< 60 %",
         bench.completed && bench.decodes > 0 && share < kOccupancyLimit, bench.completed ? why : cut);
  figure(tally, name + "_tready_low",
         bench.completed ? std::to_string(bench.ready_low_cycles) + " cycles" : "not measured", "0 cycles",
         bench.completed && bench.ready_low_cycles == 0,
         bench.completed ? std::to_string(bench.ready_low_cycles) +
                               " cycles with a beat offered and s_axis_llr_tready low"
                         : cut);

  // The register and the probes count the same thing, up to a cycle at each end of a busy stretch.
  uint64_t difference = bench.busy_register > bench.busy_cycles ? bench.busy_register - bench.busy_cycles
                                                                : bench.busy_cycles - bench.busy_register;
  std::printf("%s_busy_register: %llu cycles (probes %llu)\n", name.c_str(),
              static_cast<unsigned long long>(bench.busy_register), static_cast<unsigned long long>(bench.busy_cycles));
  tally.check(name + "_busy_register", bench.busy_register_read && difference <= bench.busy_cycles / 100 + 16,
              "BUSY_CYCLES reads " + std::to_string(bench.busy_register) + ", the probes count " +
                  std::to_string(bench.busy_cycles));
}

void report_plan(Tally& tally, const std::string& name, const Bench& bench) {
  uint64_t worst = 0;
  std::vector<std::string> problems;
  for (const PlanTiming& plan : bench.plans) {
    if (plan.windows_expected == 0 || plan.windows_seen != plan.windows_expected) {
      problems.push_back("tick at cycle " + std::to_string(plan.tick) + ": " + std::to_string(plan.windows_seen) +
                         " of " + std::to_string(plan.windows_expected) + " windows published");
      continue;
    }
    std::printf("  ticks 0x%x at cycle %llu: %d windows, the last published %llu cycles later\n", plan.mask,
                static_cast<unsigned long long>(plan.tick), plan.windows_seen,
                static_cast<unsigned long long>(plan.last_window - plan.tick));
    worst = std::max(worst, plan.last_window - plan.tick);
  }
  if (bench.plans.empty()) problems.push_back("no tick");
  if (!bench.completed) problems.push_back("the run stopped before the end of the case");
  bool measured = problems.empty();
  std::string value = measured ? std::to_string(worst) + " cycles" : "not measured";
  std::string why = measured ? std::to_string(worst) + " cycles from the ticks to the last window publish"
                             : join_errors(problems);
  figure(tally, name + "_publish", value, "<= " + std::to_string(kPlanLimit) + " cycles",
         measured && worst <= kPlanLimit, why);
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--measure" && i + 1 < argc) {
      std::string kind = argv[++i];
      options.measure = kind == "occupancy" ? Measure::kOccupancy : kind == "plan" ? Measure::kPlan : Measure::kOccasion;
      if (kind != "occupancy" && kind != "plan" && kind != "occasion") {
        std::printf("FAIL perf: unknown measurement %s\n0 passed, 1 failed\n", kind.c_str());
        return 1;
      }
    } else if (arg == "--model-only") {
      options.model_only = true;
    } else if (arg == "--verbose") {
      options.verbose = true;
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else {
      options.cases.push_back(arg);
    }
  }
  Verilated::commandArgs(argc, argv);

  Tally tally;
  for (const std::string& path : options.cases) {
    tb::Case test;
    std::string why;
    if (!tb::read_case(path, test, why)) {
      tally.check("perf_" + path.substr(path.find_last_of('/') + 1), false, why);
      continue;
    }
    std::string name = "perf_" + test.name;
    bool modelled = model_check(test, why);
    tally.check("model_" + test.name, modelled, why);
    if (options.model_only) continue;

    Bench bench(test, options);
    auto start = std::chrono::steady_clock::now();
    bool ok = bench.run(why);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    std::printf("  %s: %.0f s of simulation\n", test.name.c_str(), seconds);
    tally.check(name + "_results", ok, why);
    switch (options.measure) {
      case Measure::kOccasion:
        report_occasion(tally, name, bench);
        break;
      case Measure::kOccupancy:
        report_occupancy(tally, name, bench);
        break;
      case Measure::kPlan:
        report_plan(tally, name, bench);
        break;
    }
  }
  if (options.cases.empty()) tally.check("perf", false, "no case files given");
  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed ? 1 : 0;
}
