// Top-level harness: drives kpd_top from case files and checks it decode by decode against the model
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "tb_case.h"
#include "tb_ref.h"
#include "tb_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr uint64_t kWatchdogCycles = 200000;
constexpr double kReadyLowLimit = 100000;
constexpr uint64_t kMaxErrors = 8;
constexpr uint64_t kDecoderLimit = 640;  // customer's limit at N = 512, K = 164

// Deadlock bound for a beat that waits on buffers: the plan target, then every decode
// still owed at the start of the wait, each at gather (E / 16 <= 108 beats), rate
// recovery (40), decoder (640) and CRC check (200), rounded up.
constexpr uint64_t kPlanTarget = 4000;
constexpr uint64_t kDecodeBudget = 1000;

struct Options {
  std::vector<std::string> cases;
  uint64_t seed = 1;
  bool perf = false;
  bool verbose = false;
  bool trace_beats = false;
  std::string coverage;
};

struct InFlight {
  int cell = 0;
  int context = 0;
  kpd::Descriptor descriptor;
  bool modelled = false;
  tb::ModelDecode model;
  int paths_seen = 0;
  int gathered_beats = 0;
  int recovered_beats = 0;
  uint64_t decoder_start = 0;
  bool started = false;
};

class Bench {
 public:
  Bench(const tb::Case& test, const Options& options);
  ~Bench();
  bool run(std::string& why);
  uint64_t decoder_cycles() const;

 private:
  // one clock cycle: drive, sample the handshakes, clock edge
  void step();
  void drive();
  void sample();
  void error(const std::string& text);
  void trace(const std::string& text);
  bool work_outstanding() const;

  // event handlers
  bool start_event(const tb::Event& event);
  bool event_done();

  // monitors
  void on_plan_request();
  void on_window();
  void on_cancel();
  bool planner_idle();
  uint64_t work_bound();
  void on_snapshot_write();
  void on_commit();
  void on_job();
  void on_path();
  void on_gathered();
  void on_recovered();
  InFlight* modelled(int seq);
  void on_verdict();
  void on_release();
  void on_result_beat();
  void check_drain();
  void clear_in_flight();
  void check_apb_read(const tb::Event& event, uint32_t data);
  void check_first_cycle();
  void check_cancel_pairs();
  void log_first_beat(const tb::LlrBeat& beat);
  void check_cancel_meetings();

  const tb::Case& test_;
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_top> top_;
  std::mt19937_64 rng_;
  tb::Reference reference_;
  uint64_t cycle_ = 0;
  std::vector<std::string> errors_;

  // stimulus state
  size_t event_index_ = 0;
  const tb::Event* current_ = nullptr;
  int wait_cycles_ = 0;
  int apb_phase_ = 0;  // 0 idle, 1 setup, 2 access
  bool apb_done_ = false;
  std::deque<tb::LlrBeat> llr_queue_;
  bool llr_valid_ = false;
  const tb::Event* tick_event_ = nullptr;
  int tick_delay_ = 0;
  int reset_cycles_ = 0;
  bool dci_hold_ = false;
  int dci_hold_beats_ = 0;
  int dp_reset_step_ = 0;
  double llr_gap_ = 0.0;
  double dci_stall_ = 0.0;

  // monitor state
  bool progress_ = false;
  uint64_t last_progress_ = 0;
  uint64_t ready_low_ = 0;
  uint64_t ready_low_max_ = 0;
  uint64_t ready_low_limit_ = 0;
  bool ready_low_work_ = false;
  uint64_t ready_low_bound_ = 0;
  uint64_t ready_low_max_bound_ = 0;
  std::array<uint64_t, 4> tick_cycle_{};
  std::array<bool, 4> tick_idle_{};
  uint64_t plan_latency_max_ = 0;
  int plan_timed_ = 0;
  int plan_untimed_ = 0;
  int early_eligible_ = 0;
  std::array<int, 3> cancel_categories_{};  // cancelled before, during and after the window's input
  std::map<std::pair<int, uint64_t>, std::vector<int>> cancelled_by_slot_;  // keyed by cell and tick cycle

  // first cycle after a reset
  bool first_check_ = false;
  bool first_check_dp_ = false;
  uint64_t first_apb_cycle_ = 0;
  bool first_apb_pending_ = false;
  bool first_llr_pending_ = false;
  std::array<std::deque<tb::RefContext*>, 4> expected_windows_;
  std::map<int, tb::RefContext*> committed_;
  std::map<int, InFlight> in_flight_;
  std::deque<int> issue_order_;
  int next_seq_ = -1;
  std::deque<kpd::Result> expected_results_;
  std::vector<uint64_t> result_beats_;
  bool result_started_ = false;
  bool result_orphan_ = false;
  bool dp_active_ = false;
  std::vector<tb::ExpectedDci> truth_;
  std::vector<kpd::Result> model_hits_;
  int decodes_ = 0;
  int truth_expected_ = 0;
  int truth_found_ = 0;
  int results_ = 0;
  int verdicts_ = 0;
  std::vector<uint64_t> perf_cycles_;

  // Published windows in order, for the cycles at which a cancel meets a
  // publish or a window's first beat.
  struct WindowTimes {
    int cell = 0;
    int context = 0;
    int slot = 0;
    int first_symbol = 0;
    int last_symbol = 0;
    uint64_t publish = 0;
    int64_t first_beat = -1;
    int64_t cancel = -1;
  };
  std::vector<WindowTimes> window_times_;
};

Bench::Bench(const tb::Case& test, const Options& options)
    : test_(test), options_(options), context_(new VerilatedContext), rng_(options.seed ^ test.seed) {
  context_->randReset(2);
  context_->fatalOnError(false);
  context_->randSeed(static_cast<int>(options.seed & 0x7FFFFFFF));
  top_.reset(new Vtb_top(context_.get()));
  llr_gap_ = test.option("llr_gap", 0.0);
  dci_stall_ = test.option("dci_stall", 0.0);
  ready_low_limit_ = static_cast<uint64_t>(test.option("ready_low_limit", kReadyLowLimit));
  ready_low_work_ = test.option("ready_low_work", 0) != 0;
}

Bench::~Bench() {
  top_->final();
  if (!options_.coverage.empty()) {
#if VM_COVERAGE
    context_->coveragep()->write(options_.coverage.c_str());
#endif
  }
}

void Bench::trace(const std::string& text) {
  if (options_.verbose) std::printf("    [%llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
}

void Bench::error(const std::string& text) {
  if (errors_.size() < kMaxErrors) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
}

bool Bench::work_outstanding() const {
  return !llr_queue_.empty() || llr_valid_ || !in_flight_.empty() || !committed_.empty() || result_started_ ||
         !expected_results_.empty() || reference_.pending().cells != 0 || reference_.any_live();
}

// ---------------------------------------------------------------------------
// Stimulus

bool Bench::start_event(const tb::Event& event) {
  switch (event.kind) {
    case tb::EventKind::kApbWrite:
    case tb::EventKind::kApbRead:
      apb_phase_ = 1;
      apb_done_ = false;
      return false;
    case tb::EventKind::kTick:
      if (tick_event_ != nullptr) error("case file: a tick starts while an earlier one waits");
      tick_event_ = &event;
      tick_delay_ = event.delay;
      return event.async;
    case tb::EventKind::kGap:
      wait_cycles_ = event.cycles;
      return false;
    case tb::EventKind::kBeats:
      llr_queue_.insert(llr_queue_.end(), event.beats.begin(), event.beats.end());
      return event.async;
    case tb::EventKind::kDci:
      truth_.push_back(event.dci);
      return true;
    case tb::EventKind::kDrain:
      wait_cycles_ = 64;
      return false;
    case tb::EventKind::kReset:
      reset_cycles_ = event.cycles;
      first_check_ = event.check_first_cycle;
      return false;
    case tb::EventKind::kDpReset:
      dp_reset_step_ = 1;
      wait_cycles_ = event.cycles;
      first_check_dp_ = event.check_first_cycle;
      return false;
    case tb::EventKind::kDciHold:
      dci_hold_ = true;
      dci_hold_beats_ = event.cycles;
      return true;
    case tb::EventKind::kDciRelease:
      dci_hold_ = false;
      return true;
  }
  return true;
}

bool Bench::event_done() {
  const tb::Event& event = *current_;
  switch (event.kind) {
    case tb::EventKind::kApbWrite:
    case tb::EventKind::kApbRead:
      return apb_done_;
    case tb::EventKind::kTick:
      return tick_event_ == nullptr;
    case tb::EventKind::kGap:
      return wait_cycles_ == 0;
    case tb::EventKind::kBeats:
      return llr_queue_.empty() && !llr_valid_;
    case tb::EventKind::kDrain:
      if (wait_cycles_ > 0 || work_outstanding()) return false;
      check_drain();
      return true;
    case tb::EventKind::kReset:
      return reset_cycles_ == 0;
    case tb::EventKind::kDpReset:
      return dp_reset_step_ == 0;
    default:
      return true;
  }
}

void Bench::drive() {
  Vtb_top& t = *top_;
  std::uniform_real_distribution<double> chance(0.0, 1.0);

  // APB, with the data of a DP_RESET sequence when one runs
  bool apb_event = current_ && (current_->kind == tb::EventKind::kApbRead || current_->kind == tb::EventKind::kApbWrite);
  uint32_t address = apb_event ? current_->address : 0;
  uint32_t data = apb_event ? current_->data : 0;
  int strobe = apb_event ? current_->strobe : 0xF;
  bool write = apb_event && current_->kind == tb::EventKind::kApbWrite;
  if (dp_reset_step_ == 1 || dp_reset_step_ == 3) {
    address = tb::kCtrl;
    data = dp_reset_step_ == 1 ? (tb::kCtrlEnable | tb::kCtrlDpReset) : tb::kCtrlEnable;
    write = true;
    strobe = 0xF;
  }
  t.s_apb_psel = apb_phase_ != 0;
  t.s_apb_penable = apb_phase_ == 2;
  t.s_apb_pwrite = write;
  t.s_apb_paddr = address & 0xFFFF;
  t.s_apb_pwdata = data;
  t.s_apb_pstrb = strobe;
  t.s_apb_pprot = 0;

  // slot tick
  t.slot_tick = 0;
  if (tick_event_ != nullptr && tick_delay_ == 0) {
    const tb::Event* tick = tick_event_;
    t.slot_tick = tick->tick_mask;
    uint64_t frames = 0;
    uint32_t slots = 0;
    uint32_t bwps = 0;
    for (int c = 0; c < 4; ++c) {
      frames |= static_cast<uint64_t>(tick->frame[c] & 0x3FF) << (10 * c);
      slots |= static_cast<uint32_t>(tick->slot[c] & 0x7F) << (7 * c);
      bwps |= static_cast<uint32_t>(tick->bwp[c] & 0x3) << (2 * c);
    }
    t.slot_frame = frames;
    t.slot_num = slots;
    t.slot_bwp = bwps;
  }

  // LLR beats: a beat once offered is held until taken
  // the beat that must be taken in the first cycle after a reset is offered without a gap
  if (!llr_valid_ && !llr_queue_.empty() && (chance(rng_) >= llr_gap_ || first_llr_pending_)) llr_valid_ = true;
  t.s_axis_llr_tvalid = llr_valid_;
  if (llr_valid_) {
    const tb::LlrBeat& beat = llr_queue_.front();
    t.s_axis_llr_tuser = beat.tuser;
    for (int w = 0; w < 3; ++w) t.s_axis_llr_tdata[w] = beat.tdata[w];
    t.s_axis_llr_tlast = beat.last;
  } else {
    t.s_axis_llr_tuser = static_cast<uint32_t>(rng_()) & 0x3FFFFFFF;
    for (int w = 0; w < 3; ++w) t.s_axis_llr_tdata[w] = static_cast<uint32_t>(rng_());
    t.s_axis_llr_tlast = rng_() & 1;
  }

  t.m_axis_dci_tready = chance(rng_) >= dci_stall_;
  if (dci_hold_) t.m_axis_dci_tready = dci_hold_beats_ > 0;
  t.rst_n = reset_cycles_ == 0;
}

void Bench::step() {
  Vtb_top& t = *top_;
  t.clk = 0;
  drive();
  t.eval();
  context_->timeInc(1);
  progress_ = false;
  reference_.set_cycle(cycle_);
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

// ---------------------------------------------------------------------------
// Sampling before the clock edge

void Bench::sample() {
  Vtb_top& t = *top_;

  // tick
  if (t.slot_tick) {
    trace("tick " + std::to_string(t.slot_tick));
    bool idle = planner_idle();
    reference_.tick(t.slot_tick, tick_event_->frame, tick_event_->slot, tick_event_->bwp);
    for (int c = 0; c < 4; ++c)
      if ((t.slot_tick >> c) & 1) {
        tick_cycle_[c] = cycle_;
        tick_idle_[c] = idle;
      }
    tick_event_ = nullptr;
  } else if (tick_event_ != nullptr && tick_delay_ > 0) {
    --tick_delay_;
  }

  // Windows and cancels go first, so a beat in the same cycle sees them.
  if (t.probe_dp_rst_n && t.probe_plan_req_valid && t.probe_plan_req_ready) on_plan_request();
  if (t.probe_dp_rst_n && t.probe_win_valid && t.probe_win_ready) on_window();
  if (t.probe_dp_rst_n && t.probe_cancel_valid) on_cancel();

  // LLR stream
  if (t.s_axis_llr_tvalid && t.s_axis_llr_tready) {
    progress_ = true;
    if (current_ && current_->kind == tb::EventKind::kBeats && llr_queue_.size() == current_->beats.size())
      trace("first beat of a burst taken");
    if (options_.trace_beats) {
      const tb::LlrBeat& beat = llr_queue_.front();
      trace("beat cell " + std::to_string(beat.cell()) + " slot " + std::to_string(beat.slot()) + " sym " +
            std::to_string(beat.symbol()) + " prb " + std::to_string(beat.prb()) + (beat.last ? " tlast" : ""));
    }
    log_first_beat(llr_queue_.front());
    reference_.beat(llr_queue_.front());
    llr_queue_.pop_front();
    llr_valid_ = false;
    ready_low_ = 0;
  } else if (t.s_axis_llr_tvalid && t.rst_n && t.probe_dp_rst_n) {
    if (ready_low_ == 0) ready_low_bound_ = work_bound();
    ++ready_low_;
    if (ready_low_ > ready_low_max_) {
      ready_low_max_ = ready_low_;
      ready_low_max_bound_ = ready_low_bound_;
    }
    if (ready_low_ == ready_low_limit_ + 1)
      error("s_axis_llr_tready low for more than " + std::to_string(ready_low_limit_) + " cycles");
    if (ready_low_work_ && ready_low_ == ready_low_bound_ + 1)
      error("s_axis_llr_tready low for more than " + std::to_string(ready_low_bound_) +
            " cycles, the bound from the plan and the decodes owed when the wait began (suspect llrbuf or sched)");
  }

  // first cycle after a reset, seen at the LLR port when dp_rst_n rises
  if (t.rst_n && !dp_active_ && t.probe_dp_rst_n && first_llr_pending_) {
    first_llr_pending_ = false;
    if (!(t.s_axis_llr_tvalid && t.s_axis_llr_tready))
      error(std::string(t.s_axis_llr_tvalid ? "waiting LLR beat not taken" : "no LLR beat offered") +
            " in the first cycle after the reset (suspect llrbuf or top)");
  }
  check_first_cycle();

  // The data path drops its work on the cycle DP_RESET takes effect.
  if (t.rst_n && dp_active_ && !t.probe_dp_rst_n) clear_in_flight();
  dp_active_ = t.probe_dp_rst_n;

  if (t.probe_dp_rst_n && t.probe_snap_wr_en) on_snapshot_write();
  if (t.probe_dp_rst_n && t.probe_commit_valid && t.probe_commit_ready) on_commit();
  if (t.probe_dp_rst_n && t.probe_job_valid && t.probe_job_ready) on_job();
  if (t.probe_dp_rst_n && t.probe_rr_valid && t.probe_rr_ready) {
    progress_ = true;
    auto found = in_flight_.find(t.probe_rr_seq);
    if (t.probe_rr_first && found != in_flight_.end() && !found->second.started) {
      found->second.started = true;
      found->second.decoder_start = cycle_;
    }
    on_recovered();
  }
  if (t.probe_dp_rst_n && (t.probe_gat_valid && t.probe_gat_ready)) on_gathered();
  if (t.probe_dp_rst_n && (t.probe_rd_valid && t.probe_rd_ready)) progress_ = true;
  if (t.probe_dp_rst_n && t.probe_path_valid && t.probe_path_ready) on_path();
  if (t.probe_dp_rst_n && t.probe_verdict_valid) on_verdict();
  if (t.probe_dp_rst_n && t.probe_ctx_release_valid) on_release();
  if (t.m_axis_dci_tvalid && t.m_axis_dci_tready) on_result_beat();

  // APB completion
  if (apb_phase_ == 2 && t.s_apb_pready) {
    progress_ = true;
    bool write = t.s_apb_pwrite;
    uint32_t address = t.s_apb_paddr;
    bool own = dp_reset_step_ == 0 && current_ &&
               (current_->kind == tb::EventKind::kApbRead || current_->kind == tb::EventKind::kApbWrite);
    bool expect_error = own && current_->expect_error;
    if (t.s_apb_pslverr != expect_error) {
      std::ostringstream text;
      text << std::hex << (t.s_apb_pslverr ? "PSLVERR" : "no PSLVERR") << " on " << (write ? "write" : "read")
           << " of 0x" << address << " (suspect cfg)";
      error(text.str());
    }
    if (write && !t.s_apb_pslverr) reference_.apb_write(address, t.s_apb_pwdata);
    if (!write && own) check_apb_read(*current_, t.s_apb_prdata);
    if (own && write && current_->check_first_cycle) first_check_dp_ = true;
    apb_phase_ = 0;
    if (dp_reset_step_ == 1) {
      dp_reset_step_ = 2;
    } else if (dp_reset_step_ == 3) {
      dp_reset_step_ = 0;
    } else {
      apb_done_ = true;
    }
  } else if (apb_phase_ == 1) {
    apb_phase_ = 2;
  }
  if (dp_reset_step_ == 2 && wait_cycles_ == 0) {
    dp_reset_step_ = 3;
    apb_phase_ = 1;
  }
  if (dp_reset_step_ == 1 && apb_phase_ == 0) apb_phase_ = 1;

  // stimulus sequencing
  if (reset_cycles_ > 0) {
    if (--reset_cycles_ == 0) {
      clear_in_flight();
      if (first_check_) {
        first_check_ = false;
        first_apb_pending_ = true;
        first_apb_cycle_ = cycle_ + 1;
        first_llr_pending_ = !llr_queue_.empty();
      }
    }
    reference_.reset();
  }
  if (dp_reset_step_ == 0 && first_check_dp_) {
    first_check_dp_ = false;
    first_apb_pending_ = true;
    first_apb_cycle_ = cycle_ + 1;
    first_llr_pending_ = !llr_queue_.empty();
  }
  if (wait_cycles_ > 0) --wait_cycles_;
  if (reset_cycles_ > 0) return;
  while (event_index_ <= test_.events.size()) {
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

void Bench::clear_in_flight() {
  in_flight_.clear();
  issue_order_.clear();
  committed_.clear();
  for (auto& queue : expected_windows_) queue.clear();
  expected_results_.clear();
  next_seq_ = -1;
  if (!top_->rst_n) {
    result_beats_.clear();
    result_started_ = false;
  } else {
    result_orphan_ = result_started_ || top_->m_axis_dci_tvalid;
  }
  reference_.dp_reset();
}

void Bench::on_plan_request() {
  Vtb_top& t = *top_;
  progress_ = true;
  int cells = t.probe_plan_req_cells;
  const kpd::PlanRequest& pending = reference_.pending();
  if ((cells & ~pending.cells) != 0)
    error("plan request names cells " + std::to_string(cells) + " without a pending tick (pending " +
          std::to_string(pending.cells) + ")");
  for (int c = 0; c < 4; ++c) {
    if (!((cells >> c) & 1)) continue;
    int frame = (t.probe_plan_req_frame >> (10 * c)) & 0x3FF;
    int slot = (t.probe_plan_req_slot >> (7 * c)) & 0x7F;
    int bwp = (t.probe_plan_req_bwp >> (2 * c)) & 0x3;
    if (frame != pending.frame[c] || slot != pending.slot[c] || bwp != pending.bwp[c])
      error("plan request of cell " + std::to_string(c) + " carries frame/slot/bwp " + std::to_string(frame) + "/" +
            std::to_string(slot) + "/" + std::to_string(bwp) + ", ticked " + std::to_string(pending.frame[c]) + "/" +
            std::to_string(pending.slot[c]) + "/" + std::to_string(pending.bwp[c]));
  }
  trace("plan request cells " + std::to_string(cells));
  for (tb::RefContext* context : reference_.plan(cells)) {
    trace("  model window cell " + std::to_string(context->cell) + " ctx " + std::to_string(context->context) +
          " symbols " + std::to_string(context->first_symbol) + "-" + std::to_string(context->last_symbol) + ", " +
          std::to_string(context->c_count) + "+" + std::to_string(context->s_count) + " decodes");
    context->tick_cycle = tick_cycle_[context->cell];
    context->idle_planner = tick_idle_[context->cell];
    expected_windows_[context->cell].push_back(context);
  }
}

void Bench::on_window() {
  Vtb_top& t = *top_;
  progress_ = true;
  int cell = t.probe_win_cell;
  if (expected_windows_[cell].empty()) {
    error("window of cell " + std::to_string(cell) + " ctx " + std::to_string(t.probe_win_ctx) +
          " that the model does not plan");
    return;
  }
  trace("window cell " + std::to_string(cell) + " ctx " + std::to_string(t.probe_win_ctx));
  tb::RefContext* expected = expected_windows_[cell].front();
  expected_windows_[cell].pop_front();
  reference_.publish(*expected);
  window_times_.push_back({cell, expected->context, expected->slot, expected->first_symbol, expected->last_symbol,
                           cycle_});
  if (expected->idle_planner) {
    ++plan_timed_;
    plan_latency_max_ = std::max(plan_latency_max_, cycle_ - expected->tick_cycle);
  } else {
    ++plan_untimed_;
  }
  if (t.probe_win_ctx != expected->context || t.probe_win_slot != expected->slot ||
      t.probe_win_first_sym != expected->first_symbol || t.probe_win_last_sym != expected->last_symbol) {
    std::ostringstream text;
    text << "window of cell " << cell << ": ctx/slot/symbols " << int(t.probe_win_ctx) << "/" << int(t.probe_win_slot)
         << "/" << int(t.probe_win_first_sym) << "-" << int(t.probe_win_last_sym) << ", model " << expected->context
         << "/" << expected->slot << "/" << expected->first_symbol << "-" << expected->last_symbol << " (suspect plan)";
    error(text.str());
  }
}

void Bench::on_cancel() {
  Vtb_top& t = *top_;
  progress_ = true;
  trace("cancel cell " + std::to_string(t.probe_cancel_cell) + " ctx " + std::to_string(t.probe_cancel_ctx));
  reference_.cancel(t.probe_cancel_cell, t.probe_cancel_ctx);
  for (auto window = window_times_.rbegin(); window != window_times_.rend(); ++window)
    if (window->cell == t.probe_cancel_cell && window->context == t.probe_cancel_ctx) {
      window->cancel = static_cast<int64_t>(cycle_);
      break;
    }
}

// The planner is idle when no tick waits and every planned window is committed.
bool Bench::planner_idle() {
  if (reference_.pending().cells != 0) return false;
  for (const tb::RefContext* context : reference_.live_contexts())
    if (!context->committed) return false;
  return true;
}

uint64_t Bench::work_bound() {
  uint64_t owed = 0;
  for (const tb::RefContext* context : reference_.live_contexts())
    owed += context->decodes.size() - static_cast<size_t>(context->verdicts);
  return kPlanTarget + kDecodeBudget * owed;
}

void Bench::on_snapshot_write() {
  Vtb_top& t = *top_;
  int address = t.probe_snap_wr_addr;
  int cell = address >> 9;
  int ctx = (address >> 6) & 7;
  int word = address & 63;
  tb::RefContext* context = reference_.find(cell, ctx);
  if (context == nullptr) {
    error("snapshot write to cell " + std::to_string(cell) + " ctx " + std::to_string(ctx) +
          " that the model does not hold (suspect plan)");
    return;
  }
  if (t.probe_snap_wr_data != context->snapshot.words[word]) {
    std::ostringstream text;
    text << std::hex << "snapshot word " << std::dec << word << " of cell " << cell << " ctx " << ctx << std::hex
         << ": 0x" << t.probe_snap_wr_data << ", model 0x" << context->snapshot.words[word] << " (suspect plan)";
    error(text.str());
  }
}

void Bench::on_commit() {
  Vtb_top& t = *top_;
  progress_ = true;
  int cell = t.probe_commit_cell;
  int ctx = t.probe_commit_ctx;
  tb::RefContext* context = reference_.find(cell, ctx);
  if (context == nullptr) {
    error("commit of cell " + std::to_string(cell) + " ctx " + std::to_string(ctx) + " that the model does not hold");
    return;
  }
  if (t.probe_commit_c_count != context->c_count || t.probe_commit_s_count != context->s_count) {
    std::ostringstream text;
    text << "commit of cell " << cell << " ctx " << ctx << ": counts " << int(t.probe_commit_c_count) << "+"
         << int(t.probe_commit_s_count) << ", model " << context->c_count << "+" << context->s_count
         << " (suspect plan)";
    for (const kpd::Descriptor& d : context->decodes) text << "\n    model decode " << kpd::to_string(d);
    error(text.str());
  }
  trace("commit cell " + std::to_string(cell) + " ctx " + std::to_string(ctx) + " " +
        std::to_string(t.probe_commit_c_count) + "+" + std::to_string(t.probe_commit_s_count));
  committed_[cell * 8 + ctx] = context;
  context->committed = true;
  if (context->decodes.empty()) {
    int category = context->closed ? 2 : context->rows > 0 ? 1 : 0;
    ++cancel_categories_[category];
    cancelled_by_slot_[{cell, context->tick_cycle}].push_back(category);
  }
  // a cancelled context is released at once and needs no verdict
}

void Bench::on_job() {
  Vtb_top& t = *top_;
  progress_ = true;
  int cell = t.probe_job_cell;
  int ctx = t.probe_job_ctx;
  int seq = t.probe_job_seq;
  kpd::Descriptor seen = kpd::Descriptor::unpack(t.probe_job_desc);
  trace("job seq " + std::to_string(seq) + " cell " + std::to_string(cell) + " ctx " + std::to_string(ctx) + " " +
        kpd::to_string(seen));
  if (next_seq_ >= 0 && seq != next_seq_) error("job sequence " + std::to_string(seq) + ", expected " +
                                                std::to_string(next_seq_));
  next_seq_ = (seq + 1) & 0xFF;
  ++decodes_;

  auto found = committed_.find(cell * 8 + ctx);
  if (found == committed_.end()) {
    error("job for uncommitted cell " + std::to_string(cell) + " ctx " + std::to_string(ctx) + ": " +
          kpd::to_string(seen));
    return;
  }
  tb::RefContext* context = found->second;
  int total = static_cast<int>(context->decodes.size());
  if (context->issued >= total) {
    error("extra job for cell " + std::to_string(cell) + " ctx " + std::to_string(ctx) + ": " + kpd::to_string(seen));
    return;
  }
  const kpd::Descriptor& expected = context->decodes[context->issued];
  if (!(seen == expected))
    error("job " + std::to_string(context->issued) + " of cell " + std::to_string(cell) + " ctx " +
          std::to_string(ctx) + ": " + kpd::to_string(seen) + ", model " + kpd::to_string(expected) +
          " (suspect plan or sched)");
  bool last = context->issued == total - 1;
  if (t.probe_job_last != last) error("job_last " + std::to_string(t.probe_job_last) + " on job " +
                                      std::to_string(context->issued) + " of " + std::to_string(total));
  if (context->symbols_done < expected.last_symbol && !context->closed_early)
    error("job issued before the tlast of symbol " + std::to_string(expected.last_symbol) + " (suspect sched)");
  if (test_.option("early_issue", 0) != 0 && expected.last_symbol < context->last_symbol) {
    ++early_eligible_;
    if (context->symbols_done >= context->last_symbol || context->closed)
      error("decode of an occasion ending at symbol " + std::to_string(expected.last_symbol) +
            " issued after the tlast of window symbol " + std::to_string(context->last_symbol) + " (suspect sched)");
  }
  ++context->issued;

  InFlight entry;
  entry.cell = cell;
  entry.context = ctx;
  entry.descriptor = expected;
  if (in_flight_.count(seq)) error("sequence number " + std::to_string(seq) + " reused while in flight");
  in_flight_[seq] = entry;
  issue_order_.push_back(seq);
}

void Bench::on_path() {
  Vtb_top& t = *top_;
  progress_ = true;
  int seq = t.probe_path_seq;
  auto found = in_flight_.find(seq);
  if (found == in_flight_.end()) {
    error("path for sequence " + std::to_string(seq) + " that is not in flight");
    return;
  }
  InFlight& entry = found->second;
  if (modelled(seq) == nullptr) return;
  int rank = entry.paths_seen++;
  if (rank >= kpd::kList) {
    error("more than eight paths for sequence " + std::to_string(seq));
    return;
  }
  const kpd::Path& expected = entry.model.paths[rank];
  int k = entry.descriptor.k;
  bool bits_ok = true;
  std::string seen_bits;
  std::string model_bits;
  for (int i = 0; i < k; ++i) {
    int bit = (t.probe_path_bits[i / 32] >> (i % 32)) & 1;
    seen_bits.push_back('0' + bit);
    model_bits.push_back('0' + expected.bits[i]);
    bits_ok = bits_ok && bit == expected.bits[i];
  }
  if (t.probe_path_k != k) error("path K " + std::to_string(t.probe_path_k) + ", descriptor K " + std::to_string(k));
  if (!bits_ok || static_cast<int>(t.probe_path_pm) != expected.metric) {
    std::ostringstream text;
    text << "path " << rank << " of seq " << seq << " (" << kpd::to_string(entry.descriptor) << "): metric "
         << t.probe_path_pm << ", model " << expected.metric;
    if (!bits_ok) text << "\n    bits  " << seen_bits << "\n    model " << model_bits;
    text << " (suspect gather, rr or scl)";
    error(text.str());
  }
  if (t.probe_path_last != (rank == kpd::kList - 1))
    error("path_last on path " + std::to_string(rank) + " of seq " + std::to_string(seq));
  if (rank == kpd::kList - 1 && entry.started) {
    uint64_t cycles = cycle_ - entry.decoder_start;
    int code_length = 1 << kpd::code_log_length(k, entry.descriptor.e());
    if (options_.perf && code_length == 512 && k == 164) perf_cycles_.push_back(cycles);
  }
}

InFlight* Bench::modelled(int seq) {
  auto found = in_flight_.find(seq);
  if (found == in_flight_.end()) {
    error("channel beat for sequence " + std::to_string(seq) + " that is not in flight");
    return nullptr;
  }
  InFlight& entry = found->second;
  if (!entry.modelled) {
    auto context = committed_.find(entry.cell * 8 + entry.context);
    if (context == committed_.end()) {
      error("channel beat of seq " + std::to_string(seq) + " for a released context");
      return nullptr;
    }
    entry.model = reference_.run(*context->second, entry.descriptor);
    entry.modelled = true;
    if (entry.model.result.hit) model_hits_.push_back(entry.model.result);
  }
  return &entry;
}

// gathered LLRs against the model's gather, 16 a beat
void Bench::on_gathered() {
  Vtb_top& t = *top_;
  progress_ = true;
  InFlight* entry = modelled(t.probe_gat_seq);
  if (entry == nullptr) return;
  const std::vector<int>& e = entry->model.gathered;
  int beat = entry->gathered_beats++;
  int beats = (static_cast<int>(e.size()) + 15) / 16;
  if (t.probe_gat_first != (beat == 0) || t.probe_gat_last != (beat == beats - 1))
    error("gathered beat " + std::to_string(beat) + " of " + std::to_string(beats) + " for seq " +
          std::to_string(t.probe_gat_seq) + " has first/last " + std::to_string(t.probe_gat_first) + "/" +
          std::to_string(t.probe_gat_last) + " (suspect gather)");
  std::ostringstream seen;
  std::ostringstream model;
  bool same = true;
  for (int i = 0; i < 16 && 16 * beat + i < static_cast<int>(e.size()); ++i) {
    int bit = 6 * i;
    uint64_t window = t.probe_gat_llr[bit / 32];
    if (bit / 32 + 1 < 3) window |= static_cast<uint64_t>(t.probe_gat_llr[bit / 32 + 1]) << 32;
    int value = static_cast<int>((window >> (bit % 32)) & 0x3F);
    if (value >= 32) value -= 64;
    seen << " " << value;
    model << " " << e[16 * beat + i];
    same = same && value == e[16 * beat + i];
  }
  if (!same)
    error("gathered beat " + std::to_string(beat) + " of seq " + std::to_string(t.probe_gat_seq) + " (" +
          kpd::to_string(entry->descriptor) + "):" + seen.str() + "\n    model:" + model.str() + " (suspect gather)");
}

// channel LLRs and frozen flags against the model's rate recovery
void Bench::on_recovered() {
  Vtb_top& t = *top_;
  InFlight* entry = modelled(t.probe_rr_seq);
  if (entry == nullptr) return;
  const kpd::Recovered& recovered = entry->model.recovered;
  int beat = entry->recovered_beats++;
  int beats = recovered.n / 16;
  if (t.probe_rr_nlog != recovered.n_log || t.probe_rr_k != entry->descriptor.k)
    error("rate recovery of seq " + std::to_string(t.probe_rr_seq) + " gives log2 N " +
          std::to_string(t.probe_rr_nlog) + " and K " + std::to_string(t.probe_rr_k) + ", model " +
          std::to_string(recovered.n_log) + " and " + std::to_string(entry->descriptor.k) + " (suspect rr)");
  if (t.probe_rr_first != (beat == 0) || t.probe_rr_last != (beat == beats - 1))
    error("channel beat " + std::to_string(beat) + " of " + std::to_string(beats) + " has first/last " +
          std::to_string(t.probe_rr_first) + "/" + std::to_string(t.probe_rr_last) + " (suspect rr)");
  if (beat >= beats) return;
  std::ostringstream seen;
  std::ostringstream model;
  bool same = true;
  for (int i = 0; i < 16; ++i) {
    int value = static_cast<int8_t>((t.probe_rr_llr[i / 4] >> (8 * (i % 4))) & 0xFF);
    int frozen = (t.probe_rr_frozen >> i) & 1;
    int position = 16 * beat + i;
    seen << " " << value << (frozen ? "f" : "");
    model << " " << recovered.llrs[position] << (recovered.frozen[position] ? "f" : "");
    same = same && value == recovered.llrs[position] && frozen == recovered.frozen[position];
  }
  if (!same)
    error("channel beat " + std::to_string(beat) + " of seq " + std::to_string(t.probe_rr_seq) + " (" +
          kpd::to_string(entry->descriptor) + "):" + seen.str() + "\n    model:" + model.str() + " (suspect rr)");
}

void Bench::on_verdict() {
  Vtb_top& t = *top_;
  progress_ = true;
  ++verdicts_;
  int key = t.probe_verdict_cell * 8 + t.probe_verdict_ctx;
  auto found = committed_.find(key);
  if (found == committed_.end()) {
    error("verdict for cell " + std::to_string(key / 8) + " ctx " + std::to_string(key % 8) + " not committed");
    return;
  }
  tb::RefContext* context = found->second;
  if (++context->verdicts > context->issued) error("more verdicts than jobs for ctx " + std::to_string(key));

  // verdicts follow decode order
  if (issue_order_.empty()) {
    error("verdict with no decode in flight");
    return;
  }
  int seq = issue_order_.front();
  issue_order_.pop_front();
  InFlight entry = in_flight_[seq];
  in_flight_.erase(seq);
  if (entry.cell * 8 + entry.context != key)
    error("verdict for cell " + std::to_string(key / 8) + " ctx " + std::to_string(key % 8) + ", oldest decode seq " +
          std::to_string(seq) + " is of cell " + std::to_string(entry.cell) + " ctx " + std::to_string(entry.context));
  if (!entry.modelled || entry.paths_seen != kpd::kList) {
    error("verdict for seq " + std::to_string(seq) + " after " + std::to_string(entry.paths_seen) + " paths");
    return;
  }
  if (entry.model.result.hit) expected_results_.push_back(entry.model.result);
}

void Bench::on_release() {
  Vtb_top& t = *top_;
  progress_ = true;
  int key = t.probe_ctx_release_id;
  trace("release " + std::to_string(key));
  auto found = committed_.find(key);
  if (found == committed_.end()) {
    error("release of cell " + std::to_string(key / 8) + " ctx " + std::to_string(key % 8) + " not committed");
    return;
  }
  tb::RefContext* context = found->second;
  int total = static_cast<int>(context->decodes.size());
  if (context->issued != total || context->verdicts != total)
    error("release of cell " + std::to_string(key / 8) + " ctx " + std::to_string(key % 8) + " with " +
          std::to_string(context->issued) + " jobs and " + std::to_string(context->verdicts) + " verdicts of " +
          std::to_string(total));
  committed_.erase(found);
  reference_.release(key / 8, key % 8);
}

void Bench::on_result_beat() {
  Vtb_top& t = *top_;
  progress_ = true;
  result_beats_.push_back(t.m_axis_dci_tdata);
  result_started_ = true;
  if (dci_hold_ && dci_hold_beats_ > 0) --dci_hold_beats_;
  bool last = result_beats_.size() == 4;
  if (t.m_axis_dci_tlast != last) error("m_axis_dci_tlast on beat " + std::to_string(result_beats_.size() - 1));
  if (!last && !t.m_axis_dci_tlast) return;
  std::array<uint64_t, 4> seen{};
  for (size_t i = 0; i < 4 && i < result_beats_.size(); ++i) seen[i] = result_beats_[i];
  result_beats_.clear();
  result_started_ = false;
  ++results_;

  if (result_orphan_) {
    // started before a DP_RESET and finished by the output stage
    result_orphan_ = false;
    return;
  }
  if (expected_results_.empty()) {
    error("result that the model does not expect: " + tb::describe(kpd::Result::unpack(seen)) + " (suspect crc)");
    return;
  }
  kpd::Result model = expected_results_.front();
  expected_results_.pop_front();
  if (seen != model.pack()) {
    kpd::Result got = kpd::Result::unpack(seen);
    error("result " + tb::describe(got) + ", model " + tb::describe(model) +
          (got.payload != model.payload ? " (payload differs)" : "") + " (suspect crc)");
  }
}

void Bench::check_apb_read(const tb::Event& event, uint32_t data) {
  Vtb_top& t = *top_;
  uint32_t expected = event.data;
  switch (event.model) {
    case tb::ModelRead::kCause:
      expected = std::min<uint32_t>(event.data + reference_.cause_count(event.cause), KPD_ERR_COUNT_MASK);
      break;
    case tb::ModelRead::kCauseBits:
      expected = event.data | static_cast<uint32_t>(reference_.cause_bits());
      break;
    case tb::ModelRead::kResultLevel: {
      bool staged = (t.m_axis_dci_tvalid || result_started_) && !result_orphan_;
      expected = static_cast<uint32_t>(expected_results_.size()) - (staged ? 1 : 0);
      if (expected != event.data)
        error("the case meant RESULT_LEVEL " + std::to_string(event.data) + " here, but the model has " +
              std::to_string(expected) + " results waiting (stimulus)");
      break;
    }
    case tb::ModelRead::kNone:
      break;
  }
  if ((data & event.mask) != (expected & event.mask)) {
    std::ostringstream text;
    text << std::hex << "read of 0x" << event.address << " gave 0x" << data << ", expected 0x" << expected;
    if (event.mask != 0xFFFFFFFF) text << " under mask 0x" << event.mask;
    text << std::dec;
    if (event.model == tb::ModelRead::kCause) text << " (ERR_COUNT[" << event.cause << "])";
    text << " (suspect cfg or the unit raising the cause)";
    error(text.str());
  }
}

void Bench::check_first_cycle() {
  if (!first_apb_pending_) return;
  if (cycle_ == first_apb_cycle_ && apb_phase_ != 1) {
    error("no APB setup phase in the first cycle after the reset (case file)");
    first_apb_pending_ = false;
  } else if (cycle_ == first_apb_cycle_ + 1) {
    if (!(apb_phase_ == 2 && top_->s_apb_pready)) error("APB access in the first cycle after the reset waited");
    first_apb_pending_ = false;
  }
}

void Bench::check_drain() {
  tb::GroundTruthReport report = tb::compare_with_truth(model_hits_, truth_);
  for (const std::string& text : report.errors) error(text);
  truth_expected_ += report.expected;
  truth_found_ += report.found;
  truth_.clear();
  model_hits_.clear();
}

// Slots of one cell with two or more cancelled windows, sorted by when the cancel
// met their input: all before it, all after it, or across it.
void Bench::check_cancel_pairs() {
  std::array<int, 3> kinds{};
  for (const auto& entry : cancelled_by_slot_) {
    const std::vector<int>& categories = entry.second;
    if (categories.size() < 2) continue;
    bool all_before = std::all_of(categories.begin(), categories.end(), [](int c) { return c == 0; });
    bool all_after = std::all_of(categories.begin(), categories.end(), [](int c) { return c == 2; });
    ++kinds[all_before ? 0 : all_after ? 2 : 1];
  }
  std::printf("  %s: slots with two or more windows cancelled before/during/after their input: %d/%d/%d\n",
              test_.name.c_str(), kinds[0], kinds[1], kinds[2]);
  if (kinds[0] == 0 || kinds[1] == 0 || kinds[2] == 0)
    error("the stimulus did not cancel two windows of one slot before, during and after their input");
}

// The first beat that a published window of the cell covers, whatever becomes of it
void Bench::log_first_beat(const tb::LlrBeat& beat) {
  for (WindowTimes& window : window_times_) {
    if (window.cell != beat.cell() || window.slot != beat.slot() || beat.symbol() < window.first_symbol ||
        beat.symbol() > window.last_symbol)
      continue;
    if (window.first_beat < 0) window.first_beat = static_cast<int64_t>(cycle_);
  }
}

// Offsets from each cancel to the first beat of the cancelled window, to the first
// beat of the cell's next window, and to the nearest publish of any cell. The case
// sweeps its timing so that the first two meet the cancel in the same cycle.
void Bench::check_cancel_meetings() {
  constexpr int64_t kSpan = 8;
  std::map<int64_t, int> own;
  std::map<int64_t, int> next;
  int64_t nearest_publish = -1;
  for (size_t i = 0; i < window_times_.size(); ++i) {
    const WindowTimes& cancelled = window_times_[i];
    if (cancelled.cancel < 0) continue;
    if (cancelled.first_beat >= 0 && std::abs(cancelled.first_beat - cancelled.cancel) <= kSpan)
      ++own[cancelled.first_beat - cancelled.cancel];
    for (size_t j = i + 1; j < window_times_.size(); ++j) {
      const WindowTimes& later = window_times_[j];
      if (later.cell != cancelled.cell || later.cancel >= 0) continue;
      if (later.first_beat >= 0 && std::abs(later.first_beat - cancelled.cancel) <= kSpan)
        ++next[later.first_beat - cancelled.cancel];
      break;
    }
    for (const WindowTimes& window : window_times_) {
      int64_t distance = std::abs(static_cast<int64_t>(window.publish) - cancelled.cancel);
      if (nearest_publish < 0 || distance < nearest_publish) nearest_publish = distance;
    }
  }
  auto show = [](const std::map<int64_t, int>& offsets) {
    std::string text;
    for (const auto& entry : offsets)
      text += " " + std::to_string(entry.first) + "(" + std::to_string(entry.second) + ")";
    return text.empty() ? std::string(" none") : text;
  };
  std::printf("  %s: first beat of the cancelled window, cycles after its cancel:%s\n", test_.name.c_str(),
              show(own).c_str());
  std::printf("  %s: first beat of the cell's next window, cycles after the cancel:%s\n", test_.name.c_str(),
              show(next).c_str());
  std::printf("  %s: nearest window publish to a cancel: %lld cycles\n", test_.name.c_str(),
              static_cast<long long>(nearest_publish));
  if (!own.count(0)) error("no cancel met the first beat of its own window in the same cycle (stimulus)");
  if (!next.count(0)) error("no cancel met the first beat of the cell's next window in the same cycle (stimulus)");
}

uint64_t Bench::decoder_cycles() const {
  uint64_t worst = 0;
  for (uint64_t cycles : perf_cycles_) worst = std::max(worst, cycles);
  return worst;
}

bool Bench::run(std::string& why) {
  Vtb_top& t = *top_;
  reset_cycles_ = 10;
  t.rst_n = 0;
  uint64_t limit = static_cast<uint64_t>(test_.option("max_cycles", 5e6));
  while (cycle_ < limit && errors_.empty()) {
    step();
    if (current_ == nullptr && event_index_ == test_.events.size()) break;
  }
  if (errors_.empty() && (current_ != nullptr || event_index_ < test_.events.size()))
    error("cycle limit reached at event " + std::to_string(event_index_));
  if (first_apb_pending_ || first_llr_pending_) error("first-cycle check after a reset did not run");
  if (test_.options.count("ready_low_limit"))
    std::printf("  %s: longest tready-low stretch %llu cycles, bound %llu\n", test_.name.c_str(),
                static_cast<unsigned long long>(ready_low_max_), static_cast<unsigned long long>(ready_low_limit_));
  if (ready_low_work_)
    std::printf("  %s: longest tready-low stretch %llu cycles, bound %llu from the decodes owed at its start, "
                "deadlock bound %llu\n",
                test_.name.c_str(), static_cast<unsigned long long>(ready_low_max_),
                static_cast<unsigned long long>(ready_low_max_bound_),
                static_cast<unsigned long long>(ready_low_limit_));
  if (test_.options.count("plan_limit")) {
    // The target holds for ticks that find the planner idle, so only their windows are timed.
    uint64_t limit = static_cast<uint64_t>(test_.option("plan_limit", 0));
    std::printf("  %s: %llu cycles from tick to last window publish, target %llu (%d windows timed, %d skipped "
                "because their tick found the planner busy)\n",
                test_.name.c_str(), static_cast<unsigned long long>(plan_latency_max_),
                static_cast<unsigned long long>(limit), plan_timed_, plan_untimed_);
    if (plan_timed_ == 0) error("no window came from a tick that found the planner idle, so the plan time was not measured");
    if (plan_latency_max_ > limit)
      error("windows published " + std::to_string(plan_latency_max_) + " cycles after the tick, target " +
            std::to_string(limit) + " (suspect plan)");
  }
  if (test_.option("cancel_mix", 0) != 0) {
    std::printf("  %s: windows cancelled before/during/after their input: %d/%d/%d\n", test_.name.c_str(),
                cancel_categories_[0], cancel_categories_[1], cancel_categories_[2]);
    if (cancel_categories_[0] == 0 || cancel_categories_[1] == 0 || cancel_categories_[2] == 0)
      error("the stimulus did not cancel a window before, during and after its input");
  }
  if (test_.option("cancel_pairs", 0) != 0) check_cancel_pairs();
  if (test_.option("cancel_meetings", 0) != 0) check_cancel_meetings();
  if (test_.option("early_issue", 0) != 0) {
    std::printf("  %s: %d decodes of occasions ending before their window's last symbol\n", test_.name.c_str(),
                early_eligible_);
    if (early_eligible_ == 0) error("no decode ended before its window's last symbol, so the early-issue check did not run");
  }
  std::printf("  %s: %llu cycles, %d decodes, %d verdicts, %d results\n", test_.name.c_str(),
              static_cast<unsigned long long>(cycle_), decodes_, verdicts_, results_);
  if (truth_expected_ > 0)
    std::printf("  %s: %d of %d transmitted DCIs found by the model\n", test_.name.c_str(), truth_found_,
                truth_expected_);
  if (errors_.empty()) return true;
  why = errors_.front();
  for (size_t i = 1; i < errors_.size(); ++i) std::printf("    also %s\n", errors_[i].c_str());
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) {
      options.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--verbose") {
      options.verbose = true;
    } else if (arg == "--trace-beats") {
      options.verbose = true;
      options.trace_beats = true;
    } else if (arg == "--perf") {
      options.perf = true;
    } else if (arg == "--coverage" && i + 1 < argc) {
      options.coverage = argv[++i];
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else {
      options.cases.push_back(arg);
    }
  }
  Verilated::commandArgs(argc, argv);

  int passed = 0;
  int failed = 0;
  for (const std::string& path : options.cases) {
    std::string name = path.substr(path.find_last_of('/') + 1);
    name = name.substr(0, name.find('.'));
    tb::Case test;
    std::string why;
    bool ok = tb::read_case(path, test, why);
    if (ok) {
      Bench bench(test, options);
      ok = bench.run(why);
      if (options.perf) {
        uint64_t cycles = bench.decoder_cycles();
        if (cycles == 0) {
          std::printf("FAIL perf_decoder: no decode with N = 512 and K = 164 was timed\n");
          ++failed;
        } else {
          std::printf("decoder N=512 K=164: %llu cycles\n", static_cast<unsigned long long>(cycles));
          if (cycles > kDecoderLimit) {
            std::printf("FAIL perf_decoder: %llu cycles, above the limit of %llu\n",
                        static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(kDecoderLimit));
            ++failed;
          } else {
            std::printf("PASS perf_decoder\n");
            ++passed;
          }
        }
      }
    }
    if (ok) {
      std::printf("PASS top_%s\n", name.c_str());
      ++passed;
    } else {
      std::printf("FAIL top_%s: %s\n", name.c_str(), why.c_str());
      ++failed;
    }
  }
  if (options.cases.empty()) {
    std::printf("FAIL top: no case files given\n");
    ++failed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
