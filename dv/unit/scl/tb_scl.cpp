// Testbench for kpd_scl against the Fast-SSCL model and py3gpp codewords
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vkpd_scl.h"
#include "kpd_model.h"
#include "verilated.h"

namespace {

constexpr int kBeatLlrs = 16;
constexpr int kKmax = 164;

struct Job {
  int n_log = 0;
  int k = 0;
  int seq = 0;
  std::vector<int> llrs;
  std::vector<uint8_t> frozen;
  std::array<kpd::Path, kpd::kList> expect;  // model paths, best first
  std::vector<uint8_t> payload;              // py3gpp info bits, empty for model jobs
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

struct Stats {
  uint64_t max_latency = 0;
  uint64_t last_latency = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, int seed)
      : top_(new Vkpd_scl(context)), context_(context), rng_(seed) {
    top_->clk = 0;
    top_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
  }
  ~Bench() { top_->final(); }

  void clear_inputs() {
    top_->s_valid = 0;
    top_->s_first = 0;
    top_->s_last = 0;
    top_->m_ready = 0;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  // Drive a reset for a few cycles and forget everything in flight.
  void reset(int cycles) {
    top_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; ++i) tick();
    top_->rst_n = 1;
    pending_.clear();
    inflight_.clear();
    beat_ = 0;
    path_ = 0;
    driving_ = false;
  }

  void submit(const Job& job) { pending_.push_back(job); }

  // Run until every submitted job has returned its paths. An empty string
  // means every check passed.
  std::string run(double p_valid, double p_ready, uint64_t budget, Stats* stats,
                  uint64_t stop_after = 0) {
    uint64_t start = cycle_;
    int errors_before = context_->errorCount();
    while (!pending_.empty() || !inflight_.empty()) {
      if (cycle_ - start > budget) return "time-out after " + std::to_string(budget) + " cycles";
      if (stop_after && cycle_ - start >= stop_after) return "";

      // input side: hold a beat until it is taken
      if (!driving_ && !pending_.empty() && uniform_(rng_) < p_valid) {
        driving_ = true;
        load_beat();
      }
      top_->s_valid = driving_;
      top_->m_ready = uniform_(rng_) < p_ready;
      top_->eval();

      bool in_fire = top_->s_valid && top_->s_ready;
      bool out_fire = top_->m_valid && top_->m_ready;
      std::string error;
      if (out_fire) error = check_path();
      tick();
      if (!error.empty()) return error;
      if (context_->errorCount() != errors_before) return "assertion failed in the checker";

      if (in_fire) {
        Job& job = pending_.front();
        if (beat_ == 0) job.first_cycle = cycle_;
        ++beat_;
        driving_ = false;
        if (beat_ == (1 << job.n_log) / kBeatLlrs) {
          inflight_.push_back(job);
          pending_.pop_front();
          beat_ = 0;
        }
      }
      if (out_fire && path_ == kpd::kList) {
        Job& job = inflight_.front();
        job.last_cycle = cycle_;
        uint64_t latency = job.last_cycle - job.first_cycle;
        if (stats) {
          stats->last_latency = latency;
          if (latency > stats->max_latency) stats->max_latency = latency;
        }
        inflight_.pop_front();
        path_ = 0;
      }
    }
    return "";
  }

  uint64_t cycle() const { return cycle_; }
  bool idle_ready() const { return top_->s_ready; }

 private:
  void load_beat() {
    const Job& job = pending_.front();
    int beats = (1 << job.n_log) / kBeatLlrs;
    for (int word = 0; word < 4; ++word) top_->s_llr[word] = 0;
    uint32_t frozen = 0;
    for (int lane = 0; lane < kBeatLlrs; ++lane) {
      int position = beat_ * kBeatLlrs + lane;
      uint32_t byte = static_cast<uint8_t>(job.llrs[position]);
      top_->s_llr[lane / 4] |= byte << (8 * (lane % 4));
      if (job.frozen[position]) frozen |= 1u << lane;
    }
    top_->s_frozen = frozen;
    top_->s_first = beat_ == 0;
    top_->s_last = beat_ == beats - 1;
    top_->s_nlog = job.n_log;
    top_->s_k = job.k;
    top_->s_seq = job.seq;
  }

  std::string check_path() {
    if (inflight_.empty()) return "path beat with no decode in flight";
    const Job& job = inflight_.front();
    std::ostringstream why;
    int rank = path_;
    if (rank >= kpd::kList) return "more than eight paths for one decode";
    if (top_->m_seq != job.seq) why << "seq " << int(top_->m_seq) << " expected " << job.seq << " ";
    if (top_->m_k != job.k) why << "k " << int(top_->m_k) << " expected " << job.k << " ";
    if (top_->m_last != (rank == kpd::kList - 1)) why << "m_last wrong at rank " << rank << " ";
    std::vector<uint8_t> bits(kKmax);
    for (int b = 0; b < kKmax; ++b) bits[b] = (top_->m_bits[b / 32] >> (b % 32)) & 1;
    if (job.payload.empty()) {
      const kpd::Path& expect = job.expect[rank];
      if (static_cast<int>(top_->m_pm) != expect.metric)
        why << "rank " << rank << " metric " << top_->m_pm << " expected " << expect.metric << " ";
      for (int b = 0; b < kKmax; ++b) {
        int want = b < static_cast<int>(expect.bits.size()) ? expect.bits[b] : 0;
        if (bits[b] != want) {
          why << "rank " << rank << " bit " << b << " differs ";
          break;
        }
      }
    } else if (rank == 0) {
      if (top_->m_pm != 0) why << "best metric " << top_->m_pm << " expected 0 ";
      for (int b = 0; b < kKmax; ++b) {
        int want = b < job.k ? job.payload[b] : 0;
        if (bits[b] != want) {
          why << "best path bit " << b << " differs from the payload ";
          break;
        }
      }
    }
    ++path_;
    if (why.str().empty()) return "";
    return "N=" + std::to_string(1 << job.n_log) + " K=" + std::to_string(job.k) + " seq=" +
           std::to_string(job.seq) + ": " + why.str();
  }

  std::unique_ptr<Vkpd_scl> top_;
  VerilatedContext* context_;
  uint64_t cycle_ = 0;
  std::deque<Job> pending_;
  std::deque<Job> inflight_;
  int beat_ = 0;
  int path_ = 0;
  bool driving_ = false;
  std::mt19937 rng_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
};

// ---------------------------------------------------------------------------
// job sources

int log2_of(int value) {
  int log = 0;
  while ((1 << log) < value) ++log;
  return log;
}

Job model_job(int n_len, int k, const std::vector<int>& llrs, const std::vector<uint8_t>& frozen,
              int seq) {
  Job job;
  job.n_log = log2_of(n_len);
  job.k = k;
  job.seq = seq & 0xFF;
  job.llrs = llrs;
  job.frozen = frozen;
  job.expect = kpd::fsscl_decode(n_len, llrs, frozen, k);
  return job;
}

// x = u G_N in natural order
std::vector<int> polar_encode(std::vector<int> u) {
  int n_len = static_cast<int>(u.size());
  for (int half = 1; half < n_len; half *= 2)
    for (int block = 0; block < n_len; block += 2 * half)
      for (int i = block; i < block + half; ++i) u[i] ^= u[i + half];
  return u;
}

// A codeword of a rate-recovery frozen set, with Gaussian noise, and the
// punctured or shortened positions set the way rate recovery sets them.
Job noisy_codeword_job(std::mt19937& rng, int n_len, int k, int e, double sigma, int seq) {
  std::vector<uint8_t> frozen = kpd::frozen_mask(k, e, n_len);
  std::vector<int> u(n_len, 0);
  for (int i = 0; i < n_len; ++i)
    if (!frozen[i]) u[i] = rng() & 1;
  std::vector<int> x = polar_encode(u);
  std::normal_distribution<double> noise(0.0, sigma);
  std::vector<int> llrs(n_len);
  for (int i = 0; i < n_len; ++i) {
    double value = (x[i] ? -24.0 : 24.0) + noise(rng);
    int rounded = static_cast<int>(value >= 0 ? value + 0.5 : value - 0.5);
    llrs[i] = std::max(-127, std::min(127, rounded));
  }
  if (e < n_len) {
    bool puncture = 16 * k <= 7 * e;
    for (int n = 0; n < n_len; ++n) {
      int position = kpd::subblock_index(n, n_len);
      if (puncture && n < n_len - e) llrs[position] = 0;
      if (!puncture && n >= e) llrs[position] = 127;
    }
  }
  return model_job(n_len, k, llrs, frozen, seq);
}

// A full candidate through the model's rate recovery: E = 108 L LLRs of -31 to 31.
Job rate_recovered_job(std::mt19937& rng, int k, int al_code, int seq) {
  int e = 108 << al_code;
  std::uniform_int_distribution<int> value(-31, 31);
  std::vector<int> rate_matched(e);
  for (int& v : rate_matched) v = value(rng);
  kpd::Recovered recovered = kpd::rate_recover(k, rate_matched);
  return model_job(recovered.n, k, recovered.llrs, recovered.frozen, seq);
}

std::vector<Job> read_encoded(const std::string& path) {
  std::vector<Job> jobs;
  std::ifstream in(path);
  std::string line;
  int seq = 0;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    int n_len, k;
    std::string frozen, payload;
    fields >> n_len >> k >> frozen >> payload;
    Job job;
    job.n_log = log2_of(n_len);
    job.k = k;
    job.seq = seq++ & 0xFF;
    for (char c : frozen) job.frozen.push_back(c == '1');
    for (char c : payload) job.payload.push_back(c == '1');
    job.llrs.resize(n_len);
    for (int& v : job.llrs) fields >> v;
    if (static_cast<int>(job.frozen.size()) != n_len || static_cast<int>(job.payload.size()) != k ||
        !fields)
      return {};
    jobs.push_back(job);
  }
  return jobs;
}

// ---------------------------------------------------------------------------

int passed = 0;
int failed = 0;

void report(const std::string& name, const std::string& error) {
  if (error.empty()) {
    std::printf("PASS %s\n", name.c_str());
    ++passed;
  } else {
    std::printf("FAIL %s: %s\n", name.c_str(), error.c_str());
    ++failed;
  }
  std::fflush(stdout);
}

std::string run_jobs(Bench& bench, const std::vector<Job>& jobs, double p_valid, double p_ready,
                     Stats* stats = nullptr) {
  for (const Job& job : jobs) bench.submit(job);
  uint64_t budget = 20000 * (jobs.size() + 1);
  std::string error = bench.run(p_valid, p_ready, budget, stats);
  // start the next test clean
  if (!error.empty()) bench.reset(3);
  return error;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->errorLimit(1000);
  context->commandArgs(argc, argv);
  std::string encoded_path = argc > 1 ? argv[1] : "encoded.txt";
  int seed = argc > 2 ? std::atoi(argv[2]) : 1;
  std::mt19937 rng(seed);
  Bench bench(context.get(), seed + 100);
  int seq = 0;

  // py3gpp codewords: the best path must return the payload with metric 0
  {
    std::vector<Job> jobs = read_encoded(encoded_path);
    report("py3gpp_noiseless", jobs.empty() ? "no vectors read from " + encoded_path
                                            : run_jobs(bench, jobs, 1.0, 1.0));
    // the same codewords, every path against the model
    std::vector<Job> exact;
    for (const Job& job : jobs)
      exact.push_back(model_job(1 << job.n_log, job.k, job.llrs, job.frozen, seq++));
    report("model_noiseless", jobs.empty() ? "no vectors" : run_jobs(bench, exact, 1.0, 1.0));
  }

  // noisy codewords with punctured, shortened and repeated frozen sets
  const int lengths[] = {32, 64, 128, 256, 512};
  for (int n_len : lengths) {
    std::vector<Job> jobs;
    for (int trial = 0; trial < 12; ++trial) {
      int k_max = std::min(n_len, 164);
      int k_min = std::min(36, n_len / 2);
      int k = std::uniform_int_distribution<int>(k_min, k_max)(rng);
      int e_min = std::min(n_len, std::max(k + 1, n_len / 2));
      int e = (trial % 3 == 0) ? n_len : std::uniform_int_distribution<int>(e_min, n_len)(rng);
      double sigma = (trial % 4 == 0) ? 60.0 : 16.0 + trial;
      jobs.push_back(noisy_codeword_job(rng, n_len, k, e, sigma, seq++));
    }
    report("model_noisy_n" + std::to_string(n_len), run_jobs(bench, jobs, 1.0, 1.0));
  }

  // whole candidates through rate recovery, every K and AL class
  {
    std::vector<Job> jobs;
    for (int trial = 0; trial < 40; ++trial) {
      int al_code = trial % 5;
      int k_limit = std::min(164, 108 << al_code);
      int k = std::uniform_int_distribution<int>(36, k_limit)(rng);
      jobs.push_back(rate_recovered_job(rng, k, al_code, seq++));
    }
    report("model_rate_recovered", run_jobs(bench, jobs, 1.0, 1.0));
  }

  // raw LLRs over the whole 8-bit range, -128 included
  {
    std::vector<Job> jobs;
    for (int trial = 0; trial < 10; ++trial) {
      int n_len = 128 << (trial % 3);
      int k = std::uniform_int_distribution<int>(36, std::min(164, n_len))(rng);
      std::vector<int> llrs(n_len);
      std::uniform_int_distribution<int> value(-128, 127);
      for (int& v : llrs) v = (trial % 2) ? value(rng) : (value(rng) < 0 ? -128 : 127);
      jobs.push_back(model_job(n_len, k, llrs, kpd::frozen_mask(k, n_len, n_len), seq++));
    }
    report("model_llr_extremes", run_jobs(bench, jobs, 1.0, 1.0));
  }

  // random gaps on the input and backpressure on the output
  {
    std::vector<Job> jobs;
    for (int trial = 0; trial < 16; ++trial) {
      int al_code = 2 + trial % 3;
      int k = std::uniform_int_distribution<int>(36, 164)(rng);
      jobs.push_back(rate_recovered_job(rng, k, al_code, seq++));
    }
    report("model_backpressure", run_jobs(bench, jobs, 0.6, 0.3));
  }

  // reset in mid-decode, then a clean run must still match
  {
    std::string error;
    for (int attempt = 0; attempt < 3 && error.empty(); ++attempt) {
      bench.submit(rate_recovered_job(rng, 164, 4, seq++));
      bench.submit(rate_recovered_job(rng, 100, 3, seq++));
      bench.run(1.0, 0.5, 100000, nullptr, 200 + 700 * attempt);
      bench.reset(3);
      std::vector<Job> jobs;
      for (int trial = 0; trial < 3; ++trial)
        jobs.push_back(rate_recovered_job(rng, 36 + 40 * trial, 2 + trial, seq++));
      error = run_jobs(bench, jobs, 0.8, 0.7);
    }
    report("reset_mid_decode", error);
  }

  // many equal magnitudes, so the reliability order and the sort meet ties
  {
    std::vector<Job> jobs;
    const int magnitudes[] = {0, 1, 5, 20};
    for (int trial = 0; trial < 24; ++trial) {
      int n_len = 128 << (trial % 3);
      int k = std::uniform_int_distribution<int>(36, std::min(164, n_len))(rng);
      int e = std::uniform_int_distribution<int>(std::max(k + 1, n_len / 2), 2 * n_len)(rng);
      int distinct = 1 + trial % 3;
      std::vector<int> rate_matched(e);
      for (int& v : rate_matched) {
        int magnitude = magnitudes[1 + std::uniform_int_distribution<int>(0, distinct - 1)(rng)];
        if (trial % 4 == 3 && (rng() & 7) == 0) magnitude = magnitudes[0];
        v = (rng() & 1) ? -magnitude : magnitude;
      }
      kpd::Recovered recovered = kpd::rate_recover(k, rate_matched);
      jobs.push_back(model_job(recovered.n, k, recovered.llrs, recovered.frozen, seq++));
    }
    report("model_forced_ties", run_jobs(bench, jobs, 1.0, 1.0));
  }

  // every rate-matching mode at every code length that occurs
  {
    std::vector<Job> jobs;
    int modes[3] = {0, 0, 0};
    for (int al_code = 0; al_code < 5; ++al_code) {
      for (int k = 36; k <= 164; k += 8) {
        int e = 108 << al_code;
        int n_len = 1 << kpd::code_log_length(k, e);
        int mode = e >= n_len ? 0 : (16 * k <= 7 * e ? 1 : 2);
        if (modes[mode] >= 12 && (k % 32) != 4) continue;
        ++modes[mode];
        jobs.push_back(rate_recovered_job(rng, k, al_code, seq++));
      }
    }
    std::string error = run_jobs(bench, jobs, 1.0, 1.0);
    if (error.empty() && (!modes[0] || !modes[1] || !modes[2]))
      error = "a rate-matching mode was not reached";
    report("model_rate_modes", error);
  }

  // N = 512, K = 164 for each E that gives N = 512, alone on an idle dispatcher:
  // cycles from the first channel beat taken to the eighth path out
  {
    constexpr uint64_t kLatencyLimit = 640;
    std::string error;
    for (int e : {432, 864, 1728}) {
      Stats stats;
      std::vector<Job> jobs;
      jobs.push_back(noisy_codeword_job(rng, 512, 164, e, 20.0, seq++));
      std::string run_error = run_jobs(bench, jobs, 1.0, 1.0, &stats);
      std::printf("INFO decode latency N=512 K=164 E=%d: %llu cycles (limit %llu)\n", e,
                  static_cast<unsigned long long>(stats.last_latency),
                  static_cast<unsigned long long>(kLatencyLimit));
      if (!run_error.empty() && error.empty()) error = run_error;
      if (run_error.empty() && stats.last_latency > kLatencyLimit && error.empty())
        error = "E=" + std::to_string(e) + " took " + std::to_string(stats.last_latency) + " cycles";
    }
    report("latency_n512_k164", error);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
