// kpd_ldpc bit-true transaction model
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace ldpc {

constexpr int kBeatLlrs = 32;
constexpr int kWordLlrs = 32;
constexpr int kBurstWords = 16;
constexpr int kAppMax = 511;
constexpr int kLlrMax = 127;
constexpr int kMagMax = 127;
constexpr int kFifoDepth = 8;
constexpr int kTbsMax = 1277992;

// descriptor as kept in the job FIFO
struct Descriptor {
  std::array<uint32_t, 8> word{};
  int max_iter = 8;  // resolved at the push
  int cache = 0;
  int prot = 0;

  int tag() const { return word[0] & 0xff; }
  int bg() const { return (word[0] >> 8) & 1 ? 2 : 1; }
  int rv() const { return (word[0] >> 9) & 3; }
  int qm() const { return (word[0] >> 11) & 0xf; }
  int nl() const { return (word[0] >> 15) & 7; }
  int desc_max_iter() const { return (word[0] >> 18) & 0x3f; }
  bool et() const { return (word[0] >> 24) & 1; }
  bool combine() const { return (word[0] >> 25) & 1; }
  bool write_back() const { return (word[0] >> 26) & 1; }
  int tbs() const { return word[1] & 0x1fffff; }
  int g() const { return word[2] & 0xffffff; }
  int tbs_lbrm() const { return word[3] & 0x1fffff; }
  uint64_t base() const { return (uint64_t(word[5] & 0xff) << 32) | word[4]; }
  int stored_len() const { return word[6] & 0x3ff; }
};

// descriptor checks, in the order the job unit applies them
enum DescError {
  kDescOk = 0,
  kErrTbs,
  kErrQm,
  kErrNl,
  kErrSegments,
  kErrG,
  kErrNcb,
  kErrEmax,
  kErrBase,
  kErrStoredLen,
};

const char* desc_error_name(int error);

struct JobParams {
  int error = kDescOk;
  int bg = 1, tbs = 0, g = 0, qm = 0, nl = 0, rv = 0, tbs_lbrm = 0;
  bool et = false, combine = false, write_back = false;
  uint64_t base = 0;
  int stored_len = 0, max_iter = 1;
  int L = 0, B = 0, C = 0, Bp = 0, Kp = 0, Kb = 0, Zc = 0, ils = 0, K = 0, F = 0, N = 0;
  int Ncb = 0, Ncbc = 0, Q = 0, Elo = 0, Ehi = 0, k0 = 0, k0c = 0, W = 0, old = 0, Lc = 0;
  int R = 0, stride = 0;
  bool crc24a = false;

  int E(int r) const { return r < C - (Q % C) ? Elo : Ehi; }
  int start(int r, int i) const { return int((int64_t(k0c) + int64_t(i) * (E(r) / qm)) % Ncbc); }
  int status_stored_len() const { return write_back ? Lc : stored_len; }
};

JobParams derive(const Descriptor& desc);

// CB parameters that the core needs, filled in from a job or directly by the self-tests
struct CbParams {
  int bg = 1, Zc = 0, ils = 0, Kp = 0, K = 0, F = 0, Ncbc = 0, Lc = 0, R = 0, max_iter = 1;
  bool et = false;
};

CbParams cb_params(const JobParams& job);
// a full-buffer CB of the given lifting size, every row decoded
CbParams cb_params_full(int bg, int Zc, int Kp, int max_iter, bool et);
int rows_for(int bg, int Zc, int Kp, int F, int Ncbc, int Lc);
int lifting_index(int Zc);
const std::vector<int>& lifting_sizes();

// base graphs
struct Edge {
  int col;
  int shift[8];
};
struct Graph {
  int rows, cols, kg;
  std::vector<std::vector<Edge>> row_edges;
};
const Graph& graph(int bg);

// row visiting order, natural unless loaded
struct RowOrder {
  std::vector<int> bg1, bg2;
  std::string source = "natural";
  const std::vector<int>& of(int bg) const { return bg == 1 ? bg1 : bg2; }
};
RowOrder natural_row_order();
bool load_row_order(const std::string& path, RowOrder& order, std::string& error);

// decoder
struct DecodeResult {
  int iterations = 0;
  std::vector<uint8_t> bits;  // c_0 to c_{K'-1}
  int64_t circulants = 0;     // circulants processed over all iterations
  int circulants_per_iteration = 0;
};
DecodeResult decode_cb(const CbParams& cb, const std::vector<int8_t>& buffer, const RowOrder& order);

// CRCs of TS 38.212, section 5.1, zero initial value
enum CrcPoly { kCrc24A, kCrc24B, kCrc16 };
uint32_t crc_remainder(const uint8_t* bits, size_t count, CrcPoly poly);

// rate recovery of one CB into the accumulators, compressed order
void accumulate_cb(const JobParams& job, int r, const int8_t* llrs, int available, std::vector<int>& acc);
// the combining pass: Lc words from the accumulators and the stored words
std::vector<int8_t> combine_pass(const JobParams& job, const std::vector<int>& acc,
                                 const std::vector<int8_t>& stored);

struct Beat {
  int tag = 0;
  bool last = false;
  std::array<int8_t, kBeatLlrs> llr{};
};

// the whole block at transaction level
class Block {
 public:
  explicit Block(const RowOrder& order);

  // memory and error bursts
  std::map<uint64_t, std::array<int8_t, kWordLlrs>> memory;
  std::set<uint64_t> read_errors, write_errors;
  std::set<uint64_t> written;

  // APB, returns false on PSLVERR
  bool apb_write(uint32_t addr, uint32_t data);
  bool apb_read(uint32_t addr, uint32_t& data);
  bool push_refused_now() const { return fifo_.size() >= kFifoDepth; }

  // LLR input: offers the front beat; true when it was taken
  void offer(const Beat& beat);
  bool front_pending() const { return front_valid_; }
  void withdraw_front() { front_valid_ = false; }

  void reset();
  int statuses() const { return statuses_; }

  // expected output records in order
  std::vector<std::string> records;
  std::vector<std::string> perf;
  std::vector<std::string> warnings;

  uint32_t reg(uint32_t addr) const;

 private:
  struct Job {
    Descriptor desc;
    int index = 0;
    JobParams params;
  };
  struct Bound {
    Job job;
    bool drop = false;
    std::vector<int8_t> llrs;
    bool g_reached = false;
    bool long_packet = false;
  };

  void settle();
  bool step_job_unit();
  bool step_rx();
  void end_packet();
  void finish_decoded(const Job& job, const std::vector<int8_t>& llrs, bool short_packet, bool long_packet);
  void post_status(const Job& job, uint64_t flags, int cbs, int cb_fails, int stored_len, int iterations);
  std::array<int8_t, kWordLlrs> read_word(uint64_t addr);

  const RowOrder& order_;
  std::deque<Job> fifo_;
  bool held_valid_ = false;
  Job held_;
  bool bound_valid_ = false;
  Bound bound_;
  bool front_valid_ = false;
  Beat front_;
  int pushes_ = 0;
  int statuses_ = 0;

  // registers
  bool enable_ = false;
  uint32_t irq_status_ = 0, irq_enable_ = 0, max_iter_ = 8, axi_attr_ = 0;
  std::array<uint32_t, 8> staging_{};
  uint32_t counter_[8] = {};
};

}  // namespace ldpc
