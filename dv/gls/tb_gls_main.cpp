// Port-level harness for the synthesized netlist: kpd_top driven from case files, results matched against the model
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vgls.h"
#include "tb_case.h"
#include "tb_ref.h"
#include "tb_regs.h"
#include "verilated.h"

namespace {

constexpr uint64_t kWatchdogCycles = 200000;
constexpr uint64_t kQuietCycles = 5000;
constexpr uint64_t kMaxErrors = 8;
constexpr int kResetCycles = 10;

struct Options {
  std::vector<std::string> cases;
  uint64_t seed = 1;
  bool verbose = false;
};

// Model hits of a whole case, with the number owed by the end of each drain
struct Prediction {
  std::vector<kpd::Result> hits;
  std::vector<size_t> owed_at_drain;
  std::vector<std::vector<tb::ExpectedDci>> truth_at_drain;
  std::vector<std::vector<kpd::Result>> hits_at_drain;
};

// Decodes every closed context before the next plan, as the case checker does, and
// everything left at a drain.
void decode_live(tb::Reference& reference, bool closed_only, std::vector<kpd::Result>& hits,
                 std::vector<kpd::Result>& interval) {
  for (tb::RefContext* context : reference.live_contexts()) {
    if (closed_only && !context->closed && !context->decodes.empty()) continue;
    for (const kpd::Descriptor& descriptor : context->decodes) {
      tb::ModelDecode decode = reference.run(*context, descriptor);
      if (decode.result.hit) {
        hits.push_back(decode.result);
        interval.push_back(decode.result);
      }
    }
    reference.release(context->cell, context->context);
  }
}

bool predict(const tb::Case& test, Prediction& prediction, std::string& why) {
  tb::Reference reference;
  std::vector<const tb::Event*> order;
  for (size_t i = 0; i < test.events.size(); ++i) {
    const tb::Event& event = test.events[i];
    if (event.kind == tb::EventKind::kTick && event.async && event.delay >= 2 && i + 1 < test.events.size()) {
      order.push_back(&test.events[++i]);
      order.push_back(&event);
    } else {
      order.push_back(&event);
    }
  }
  std::vector<tb::ExpectedDci> truth;
  std::vector<kpd::Result> interval;
  for (const tb::Event* next : order) {
    const tb::Event& event = *next;
    switch (event.kind) {
      case tb::EventKind::kApbWrite:
        reference.apb_write(event.address, event.data);
        break;
      case tb::EventKind::kApbRead:
        if (event.model != tb::ModelRead::kNone) {
          why = "case reads a register whose value only the probed harness can predict";
          return false;
        }
        break;
      case tb::EventKind::kTick:
        decode_live(reference, true, prediction.hits, interval);
        reference.tick(event.tick_mask, event.frame, event.slot, event.bwp);
        for (tb::RefContext* context : reference.plan(reference.pending().cells)) {
          reference.publish(*context);
          if (context->decodes.empty()) reference.cancel(context->cell, context->context);
        }
        break;
      case tb::EventKind::kBeats:
        for (const tb::LlrBeat& beat : event.beats) reference.beat(beat);
        break;
      case tb::EventKind::kDci:
        truth.push_back(event.dci);
        break;
      case tb::EventKind::kDrain:
        decode_live(reference, false, prediction.hits, interval);
        prediction.owed_at_drain.push_back(prediction.hits.size());
        prediction.truth_at_drain.push_back(truth);
        prediction.hits_at_drain.push_back(interval);
        truth.clear();
        interval.clear();
        break;
      case tb::EventKind::kReset:
      case tb::EventKind::kDpReset:
        why = "case resets the block mid-run, which the port-level harness does not model";
        return false;
      default:
        break;
    }
  }
  if (prediction.owed_at_drain.empty()) {
    why = "case has no drain, so no result would be checked";
    return false;
  }
  return true;
}

class Bench {
 public:
  Bench(const tb::Case& test, const Prediction& prediction, const Options& options);
  ~Bench();
  bool run(std::string& why);

 private:
  void step();
  void drive();
  void sample();
  void error(const std::string& text);
  void trace(const std::string& text);
  bool start_event(const tb::Event& event);
  bool event_done();
  size_t unmatched() const;
  void on_result_beat();
  void check_apb_read(const tb::Event& event, uint32_t data);

  const tb::Case& test_;
  const Prediction& prediction_;
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgls> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  std::vector<std::string> errors_;

  // stimulus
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
  double llr_gap_ = 0.0;
  double dci_stall_ = 0.0;

  // results
  std::vector<uint64_t> result_beats_;
  std::vector<bool> matched_;  // one flag for each hit of the prediction
  size_t owed_ = 0;            // hits due by the end of the current drain
  size_t drains_ = 0;
  uint64_t quiet_until_ = 0;
  bool progress_ = false;
  uint64_t last_progress_ = 0;
  int results_ = 0;
  int reads_checked_ = 0;
};

Bench::Bench(const tb::Case& test, const Prediction& prediction, const Options& options)
    : test_(test),
      prediction_(prediction),
      options_(options),
      context_(new VerilatedContext),
      rng_(options.seed ^ test.seed) {
  context_->randReset(2);
  context_->fatalOnError(false);
  context_->randSeed(static_cast<int>(options.seed & 0x7FFFFFFF));
  top_.reset(new Vgls(context_.get()));
  matched_.assign(prediction.hits.size(), false);
  llr_gap_ = test.option("llr_gap", 0.0);
  dci_stall_ = test.option("dci_stall", 0.0);
}

Bench::~Bench() { top_->final(); }

void Bench::trace(const std::string& text) {
  if (options_.verbose) std::printf("    [%llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
}

void Bench::error(const std::string& text) {
  if (errors_.size() < kMaxErrors) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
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
    case tb::EventKind::kDrain:
      wait_cycles_ = 64;
      quiet_until_ = 0;
      owed_ = prediction_.owed_at_drain[drains_];
      trace("drain " + std::to_string(drains_) + ": " + std::to_string(unmatched()) + " results owed");
      return false;
    case tb::EventKind::kDciHold:
      dci_hold_ = true;
      dci_hold_beats_ = event.cycles;
      return true;
    case tb::EventKind::kDciRelease:
      dci_hold_ = false;
      return true;
    default:
      return true;
  }
}

// A drain ends when every result owed has come out and the port has then stayed
// quiet long enough to show up a late extra result.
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
    case tb::EventKind::kDrain: {
      if (wait_cycles_ > 0 || unmatched() > 0 || !result_beats_.empty()) return false;
      if (quiet_until_ == 0) quiet_until_ = cycle_ + kQuietCycles;
      if (cycle_ < quiet_until_) return false;
      tb::GroundTruthReport report =
          tb::compare_with_truth(prediction_.hits_at_drain[drains_], prediction_.truth_at_drain[drains_]);
      for (const std::string& text : report.errors) error("model against the case: " + text);
      ++drains_;
      return true;
    }
    default:
      return true;
  }
}

void Bench::drive() {
  Vgls& t = *top_;
  std::uniform_real_distribution<double> chance(0.0, 1.0);

  bool apb_event = current_ && (current_->kind == tb::EventKind::kApbRead || current_->kind == tb::EventKind::kApbWrite);
  t.s_apb_psel = apb_phase_ != 0;
  t.s_apb_penable = apb_phase_ == 2;
  t.s_apb_pwrite = apb_event && current_->kind == tb::EventKind::kApbWrite;
  t.s_apb_paddr = apb_event ? current_->address & 0xFFFF : 0;
  t.s_apb_pwdata = apb_event ? current_->data : 0;
  t.s_apb_pstrb = apb_event ? current_->strobe : 0xF;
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

  // LLR beats, held once offered; random data in idle cycles
  if (!llr_valid_ && !llr_queue_.empty() && chance(rng_) >= llr_gap_) llr_valid_ = true;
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
  Vgls& t = *top_;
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
    error("the simulator reported an error (see the %Error line above)");
    context_->gotError(false);
  }
  if (progress_) last_progress_ = cycle_;
  if (unmatched() > 0 && cycle_ - last_progress_ > kWatchdogCycles)
    error("no port handshake for " + std::to_string(kWatchdogCycles) + " cycles with " +
          std::to_string(unmatched()) + " results owed (hang)");
}

// ---------------------------------------------------------------------------
// Sampling before the clock edge

void Bench::sample() {
  Vgls& t = *top_;

  if (t.slot_tick) {
    trace("tick " + std::to_string(t.slot_tick));
    tick_event_ = nullptr;
  } else if (tick_event_ != nullptr && tick_delay_ > 0) {
    --tick_delay_;
  }

  if (t.s_axis_llr_tvalid && t.s_axis_llr_tready) {
    progress_ = true;
    llr_queue_.pop_front();
    llr_valid_ = false;
  }

  if (t.m_axis_dci_tvalid && t.m_axis_dci_tready) on_result_beat();

  if (apb_phase_ == 2 && t.s_apb_pready) {
    progress_ = true;
    bool write = t.s_apb_pwrite;
    bool expect_error = current_->expect_error;
    if (t.s_apb_pslverr != expect_error) {
      std::ostringstream text;
      text << std::hex << (t.s_apb_pslverr ? "PSLVERR" : "no PSLVERR") << " on " << (write ? "write" : "read")
           << " of 0x" << current_->address;
      error(text.str());
    }
    if (!write) check_apb_read(*current_, t.s_apb_prdata);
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

void Bench::on_result_beat() {
  Vgls& t = *top_;
  progress_ = true;
  result_beats_.push_back(t.m_axis_dci_tdata);
  if (dci_hold_ && dci_hold_beats_ > 0) --dci_hold_beats_;
  bool last = result_beats_.size() == 4;
  if (t.m_axis_dci_tlast != last) error("m_axis_dci_tlast on beat " + std::to_string(result_beats_.size() - 1));
  if (!last && !t.m_axis_dci_tlast) return;
  std::array<uint64_t, 4> seen{};
  for (size_t i = 0; i < 4 && i < result_beats_.size(); ++i) seen[i] = result_beats_[i];
  result_beats_.clear();
  ++results_;

  // Owed hits first, then later ones: a result may come out ahead of its drain.
  kpd::Result got = kpd::Result::unpack(seen);
  for (int pass = 0; pass < 2; ++pass) {
    size_t first = pass == 0 ? 0 : owed_;
    size_t last = pass == 0 ? owed_ : prediction_.hits.size();
    for (size_t i = first; i < last; ++i) {
      if (matched_[i] || prediction_.hits[i].pack() != seen) continue;
      matched_[i] = true;
      trace("result " + tb::describe(got));
      return;
    }
  }
  size_t next = 0;
  while (next < owed_ && matched_[next]) ++next;
  std::string owed = next < owed_ ? "first owed " + tb::describe(prediction_.hits[next]) : "none owed";
  error("result that the model does not give: " + tb::describe(got) + " (" + owed + ")");
}

size_t Bench::unmatched() const {
  size_t count = 0;
  for (size_t i = 0; i < owed_; ++i)
    if (!matched_[i]) ++count;
  return count;
}

void Bench::check_apb_read(const tb::Event& event, uint32_t data) {
  ++reads_checked_;
  if ((data & event.mask) != (event.data & event.mask)) {
    std::ostringstream text;
    text << std::hex << "read of 0x" << event.address << " gave 0x" << data << ", expected 0x" << event.data;
    if (event.mask != 0xFFFFFFFF) text << " under mask 0x" << event.mask;
    error(text.str());
  }
}

bool Bench::run(std::string& why) {
  Vgls& t = *top_;
  reset_cycles_ = kResetCycles;
  t.rst_n = 0;
  uint64_t limit = static_cast<uint64_t>(test_.option("max_cycles", 5e6));
  while (cycle_ < limit && errors_.empty()) {
    step();
    if (current_ == nullptr && event_index_ == test_.events.size()) break;
  }
  if (errors_.empty() && (current_ != nullptr || event_index_ < test_.events.size()))
    error("cycle limit reached at event " + std::to_string(event_index_));
  if (errors_.empty() && drains_ != prediction_.owed_at_drain.size()) error("not every drain ran");
  std::printf("  %s: %llu cycles, %d results matched against %zu model hits, %d register reads checked\n",
              test_.name.c_str(), static_cast<unsigned long long>(cycle_), results_, prediction_.hits.size(),
              reads_checked_);
  if (errors_.empty() && results_ == 0) error("no result came out, so nothing was checked");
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
    Prediction prediction;
    std::string why;
    bool ok = tb::read_case(path, test, why) && predict(test, prediction, why);
    if (ok) {
      Bench bench(test, prediction, options);
      ok = bench.run(why);
    }
    if (ok) {
      std::printf("PASS gls_%s\n", name.c_str());
      ++passed;
    } else {
      std::printf("FAIL gls_%s: %s\n", name.c_str(), why.c_str());
      ++failed;
    }
  }
  if (options.cases.empty()) {
    std::printf("FAIL gls: no case files given\n");
    ++failed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
