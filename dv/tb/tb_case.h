// Test case file of the top-level testbench, as written by dv/scripts/gen_case.py
#ifndef TB_CASE_H
#define TB_CASE_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace tb {

struct LlrBeat {
  uint32_t tuser = 0;
  std::array<uint32_t, 3> tdata{};  // 96 bits, word 0 holds LLRs 0 to 4 and part of 5
  bool last = false;

  int cell() const { return tuser & 0x3; }
  int slot() const { return (tuser >> 2) & 0x7F; }
  int symbol() const { return (tuser >> 9) & 0xF; }
  int prb() const { return (tuser >> 13) & 0x1FF; }
  int re() const { return (tuser >> 22) & 0xF; }
  int res() const { return (tuser >> 26) & 0xF; }
  int llr(int i) const;  // sign-extended, -32 read as -31
};

struct ExpectedDci {
  int cell = 0;
  int frame = 0;
  int slot = 0;
  int symbol = 0;
  int set = 0;
  int al_code = 0;
  int cce = 0;
  int rnti_type = 0;
  int size = 0;
  bool noiseless = true;
  bool required = true;  // noiseless and not cut short by a reset
  std::vector<uint8_t> payload;
};

enum class EventKind {
  kApbWrite, kApbRead, kTick, kGap, kBeats, kDci, kDrain, kReset, kDpReset, kDciHold, kDciRelease
};

// expected read data taken from the model instead of the case file
enum class ModelRead { kNone, kCause, kCauseBits, kResultLevel };

struct Event {
  EventKind kind = EventKind::kGap;
  uint32_t address = 0;
  uint32_t data = 0;
  int cycles = 0;
  int tick_mask = 0;
  std::array<int, 4> frame{};
  std::array<int, 4> slot{};
  std::array<int, 4> bwp{};
  std::vector<LlrBeat> beats;
  ExpectedDci dci;

  // APB options
  uint32_t mask = 0xFFFFFFFF;
  int strobe = 0xF;
  bool expect_error = false;
  ModelRead model = ModelRead::kNone;
  int cause = 0;

  bool async = false;  // beats or tick start and the next event follows at once
  int delay = 0;       // cycles before an async tick
  bool check_first_cycle = false;  // after a reset: APB and LLR taken in its first cycle
};

struct Case {
  std::string name;
  uint64_t seed = 1;
  std::map<std::string, std::string> options;
  std::vector<Event> events;

  double option(const std::string& key, double fallback) const;
};

// Returns false and sets error on a malformed file.
bool read_case(const std::string& path, Case& result, std::string& error);

}  // namespace tb

#endif
