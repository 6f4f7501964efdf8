// Kenton-PDCCH bit-true transaction-level reference model
#ifndef KPD_MODEL_H
#define KPD_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace kpd {

// block size
constexpr int kCells = 4;
constexpr int kContextsPerCell = 8;
constexpr int kSnapshotWords = 64;
constexpr int kDescriptorsPerContext = 64;
constexpr int kConfigWords = 256;
constexpr int kMaxWindows = 4;
constexpr int kBufferRows = 1024;
constexpr int kPrbs = 275;
constexpr int kRegLlrs = 18;
constexpr int kList = 8;
constexpr int kMetricMax = 4095;
constexpr int kMaxPayload = 140;
constexpr int kCauses = 12;

// error causes (bit numbers of IRQ_STATUS and ERR_COUNT)
enum Cause : int {
  kTickOverrun = 0,
  kOccasionOverflow = 1,
  kOccasionCrossing = 2,
  kCssOverLimit = 3,
  kOverbookScell = 4,
  kSizeBudget = 5,
  kKGreaterThanE = 6,
  kCfgGeometry = 7,
  kInputShort = 8,
  kInputUnplanned = 9,
  kInputFraming = 10,
  kOverbookPcell = 11,
};

// ---------------------------------------------------------------------------
// Decode descriptor

struct Descriptor {
  int coreset = 0;       // [1:0] local CORESET
  int first_symbol = 0;  // [5:2]
  int last_symbol = 0;   // [9:6]
  int first_cce = 0;     // [17:10]
  int al_code = 0;       // [20:18], L = 1 << al_code
  int k = 0;             // [28:21], K = max(A, 12) + 24
  int size_mask = 0;     // [32:29]
  bool scrambled = false;  // [33] scrambled with the C-RNTI
  bool special = false;    // [34] class, false C-RNTI, true special
  int rnti_mask = 0;     // [42:35]
  int set_mask = 0;      // [52:43] by local set index

  int aggregation() const { return 1 << al_code; }
  int e() const { return 108 * aggregation(); }
  uint64_t pack() const;
  static Descriptor unpack(uint64_t word);
  bool operator==(const Descriptor& other) const { return pack() == other.pack(); }
};

// ---------------------------------------------------------------------------
// Configuration of one cell (256 words of one bank)

struct BwpConfig {
  int mu = 0;
  bool valid = false;
};

struct SizeConfig {
  int a = 0;  // payload size, 0 is unused
  bool special = false;
  int rnti_mask = 0;
};

struct RntiConfig {
  int value = 0;
  int type = 0;
  bool valid = false;
};

struct CoresetConfig {
  uint64_t bitmap = 0;  // 45 six-RB groups
  int rb_offset = 0;
  int duration = 0;
  bool interleaved = false;
  int bundle_code = 0;       // 0: 2, 1: 3, 2: 6
  int interleaver_code = 0;  // 0: 2, 1: 3, 2: 6
  int shift_index = 0;
  int qcl_id = 0;
  bool qcl_valid = false;
  int dmrs_id = 0;
  bool dmrs_valid = false;
  int hash_a = 0;
  int hash_seed = 0;  // Y(-1)
  int hash_d = 0;
  bool valid = false;
};

struct SetConfig {
  int periodicity = 0;
  int offset = 0;
  int coreset = 0;
  bool css = false;
  bool enable = false;
  int duration = 0;
  int symbol_bitmap = 0;
  int size_mask = 0;
  std::array<int, 5> candidates{};  // AL 1, 2, 4, 8, 16
  int rnti_mask = 0;
};

// one BWP's view of a cell's words, decoded field by field
struct CellConfig {
  std::array<uint32_t, kConfigWords> words{};

  BwpConfig bwp(int b) const;
  int cell_id() const;
  SizeConfig size(int s) const;
  RntiConfig rnti(int r) const;
  CoresetConfig coreset(int k) const;  // global CORESET index 0..11
  SetConfig set(int s) const;          // global set index 0..39
};

// register fields the planner needs
struct Registers {
  std::array<bool, kCells> cell_enable{};
  std::array<bool, kCells> primary{};
  std::array<int, kCells> band_group{};
  std::array<int, 4> m_max{{44, 36, 22, 20}};
  std::array<int, 4> c_max{{56, 56, 48, 32}};
  int n_cap = 4;
  std::array<int, 4> n_cells{};
};

// ---------------------------------------------------------------------------
// CORESET geometry as held in a snapshot

struct CoresetGeometry {
  uint64_t bitmap = 0;
  int rb_offset = 0;
  int duration = 0;
  bool interleaved = false;
  int shift = 0;      // shift index mod the bundle count
  int bundles = 0;    // N_REG / B
  int columns = 0;    // interleaver columns C
  int bundle_code = 0;
  int interleaver_code = 0;
  int n_id = 0;
  int n_cce = 0;

  int bundle_size() const;       // B (6 when not interleaved)
  int interleaver_size() const;  // R
};

// Usable-CORESET check of the specification ("Planning"), and the geometry
// derived from a usable CORESET. n_id is the DMRS scrambling ID if valid,
// else the cell ID.
bool coreset_usable(const CoresetConfig& coreset);
CoresetGeometry coreset_geometry(const CoresetConfig& coreset, int cell_id);

// ---------------------------------------------------------------------------
// Context snapshot (64 words)

struct Snapshot {
  std::array<uint32_t, kSnapshotWords> words{};

  int frame() const { return words[0] & 0x3FF; }
  int slot() const { return (words[0] >> 10) & 0x7F; }
  int bwp() const { return (words[0] >> 17) & 0x3; }
  int mu() const { return (words[0] >> 19) & 0x7; }
  int crnti() const { return words[1] & 0xFFFF; }
  int window_first() const { return words[2] & 0xF; }
  int window_last() const { return (words[2] >> 4) & 0xF; }
  SizeConfig size(int s) const;  // s = 0..3
  int set_rnti_mask(int n) const { return words[8 + n] & 0xFF; }
  bool set_css(int n) const { return (words[8 + n] >> 8) & 1; }
  CoresetGeometry coreset(int k) const;  // local k = 0..2
  RntiConfig rnti(int r) const;          // r = 0..15

  void set_coreset(int k, const CoresetGeometry& geometry);
};

// ---------------------------------------------------------------------------
// Planning

struct PlanRequest {
  int cells = 0;  // bit c: cell c ticked
  std::array<int, kCells> frame{};
  std::array<int, kCells> slot{};
  std::array<int, kCells> bwp{};
};

struct ContextPlan {
  int context = 0;  // 0..7 within the cell
  int first_symbol = 0;
  int last_symbol = 0;
  std::vector<Descriptor> c_list;        // list order, RAM entries 0 upward
  std::vector<Descriptor> special_list;  // list order, RAM entries 63 downward
  Snapshot snapshot;
};

struct CellPlan {
  std::vector<ContextPlan> windows;  // publish order, ascending first symbol
  int causes = 0;                    // bit per Cause raised
  std::array<int, kCauses> cause_events{};  // events per cause
  int blind_decodes = 0;
  int cces = 0;
};

struct PlanResult {
  std::array<CellPlan, kCells> cells;
};

// busy_contexts[c] bit x: context x of cell c is not free. Cells not in the
// request come back empty.
PlanResult plan_slot(const PlanRequest& request, const std::array<CellConfig, kCells>& banks,
                     const Registers& registers, const std::array<int, kCells>& busy_contexts);

// ---------------------------------------------------------------------------
// CCE-to-REG mapping and gather

struct Reg {
  int symbol = 0;
  int prb = 0;  // BWP-relative
  bool operator==(const Reg& other) const { return symbol == other.symbol && prb == other.prb; }
};

// The candidate's REGs in PDCCH order (symbol, then PRB ascending).
std::vector<Reg> candidate_rows(const Descriptor& descriptor, const Snapshot& snapshot);

// Buffer row of a REG: (symbol - window first) x 275 + PRB.
int buffer_row(const Reg& reg, const Snapshot& snapshot);

struct LlrBuffer {
  std::array<std::array<int8_t, kRegLlrs>, kBufferRows> rows{};
  std::array<bool, kBufferRows> written{};
};

// E = 108 L descrambled LLRs, -31..31.
std::vector<int> gather(const Descriptor& descriptor, const Snapshot& snapshot, const LlrBuffer& buffer);

// c(0) .. c(length-1) of TS 38.211 section 5.2.1
std::vector<uint8_t> gold_sequence(uint32_t c_init, int length);

// ---------------------------------------------------------------------------
// Rate recovery

struct Recovered {
  int n_log = 0;
  int n = 0;
  std::vector<int> llrs;        // N channel LLRs, codeword order, -127..127
  std::vector<uint8_t> frozen;  // N flags, 1 = frozen
};

int code_log_length(int k, int e);
int subblock_index(int n, int code_length);  // J(n)
std::vector<uint8_t> frozen_mask(int k, int e, int code_length);
Recovered rate_recover(int k, const std::vector<int>& rate_matched);

// ---------------------------------------------------------------------------
// List-8 decoder

struct Path {
  std::vector<uint8_t> bits;  // K decisions, information positions ascending
  int metric = 0;
};

// Eight paths, best first.
std::array<Path, kList> scl_decode(int code_length, const std::vector<int>& llrs,
                                   const std::vector<uint8_t>& frozen, int k);

// ---------------------------------------------------------------------------
// Fast-SSCL list-8 decoder

enum class NodeKind : int { kRate0 = 0, kRate1 = 1, kRepetition = 2, kSpc = 3, kLeaf = 4 };

struct Node {
  NodeKind kind = NodeKind::kLeaf;
  int start = 0;  // first leaf
  int size = 1;
};

constexpr int kMaxSpecialNode = 32;

// Nodes of the frozen mask in SC order.
std::vector<Node> fsscl_nodes(const std::vector<uint8_t>& frozen);

// Eight paths, best first, with the special nodes of the specification.
std::array<Path, kList> fsscl_decode(int code_length, const std::vector<int>& llrs,
                                     const std::vector<uint8_t>& frozen, int k);

// ---------------------------------------------------------------------------
// CRC and RNTI check, results

struct Result {
  bool hit = false;
  int cell = 0;
  int frame = 0;
  int slot = 0;
  int symbol = 0;
  int set = 0;  // 10 x BWP + local index
  int al_code = 0;
  int first_cce = 0;
  int rnti_type = 0;
  int size = 0;
  int margin = 0;
  int path = 0;   // rank of the winning path, 0..7
  int rnti = 0;   // index of the matched RNTI
  int size_index = 0;
  std::vector<uint8_t> payload;  // a_0 .. a_(A-1)

  std::array<uint64_t, 4> pack() const;
  static Result unpack(const std::array<uint64_t, 4>& beats);
};

// Deinterleave K decisions with the 164-entry pattern (c' to c).
std::vector<uint8_t> deinterleave(const std::vector<uint8_t>& decisions);

// CRC24C register over the given bits, initial value 0; bit i of the
// result is parity bit p_(23 - i), so p_0 is bit 23.
uint32_t crc24c(const std::vector<uint8_t>& bits);

Result crc_check(const std::array<Path, kList>& paths, const Descriptor& descriptor,
                 const Snapshot& snapshot, int cell);

// Gather, rate recovery, decoding and CRC check of one decode.
Result decode(const Descriptor& descriptor, const Snapshot& snapshot, const LlrBuffer& buffer,
              int cell);

std::string to_string(const Descriptor& descriptor);

}  // namespace kpd

#endif
