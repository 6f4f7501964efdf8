// Hand-worked checks of the reference model's fields, mapping and planner
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "kpd_model.h"

using namespace kpd;

namespace {

int passed = 0;
int failed = 0;

void check(const std::string& name, bool ok, const std::string& why) {
  if (ok) {
    ++passed;
    std::printf("PASS %s\n", name.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s: %s\n", name.c_str(), why.c_str());
  }
}

// configuration word builders
struct CoresetSpec {
  uint64_t bitmap = 0xFF;
  int offset = 0;
  int duration = 1;
  bool interleaved = false;
  int bundle_code = 2;
  int interleaver_code = 0;
  int shift = 0;
  int qcl_id = 0;
  bool qcl_valid = false;
  int dmrs_id = 0;
  bool dmrs_valid = false;
  int hash_a = 0;
  int hash_seed = 0;
  int hash_d = 65537;
};

struct SetSpec {
  int periodicity = 1;
  int offset = 0;
  int coreset = 0;
  bool css = false;
  int duration = 1;
  int symbols = 1;
  int size_mask = 1;
  std::array<int, 5> candidates{};
  int rnti_mask = 0xFF;
};

void put_coreset(CellConfig& config, int k, const CoresetSpec& c) {
  uint32_t* w = &config.words[0x20 + 6 * k];
  w[0] = static_cast<uint32_t>(c.bitmap);
  w[1] = static_cast<uint32_t>(c.bitmap >> 32) | (c.offset << 16) | (c.duration << 26) |
         (c.interleaved << 28) | (1u << 31);
  w[2] = c.bundle_code | (c.interleaver_code << 2) | (c.shift << 8) | (c.qcl_id << 20) |
         (c.qcl_valid << 23);
  w[3] = c.dmrs_id | (c.dmrs_valid << 16);
  w[4] = c.hash_a | (static_cast<uint32_t>(c.hash_seed) << 16);
  w[5] = c.hash_d;
}

void put_set(CellConfig& config, int s, const SetSpec& c) {
  uint32_t* w = &config.words[0x68 + 3 * s];
  w[0] = c.periodicity | (c.offset << 12) | (c.coreset << 24) | (c.css << 28) | (1u << 31);
  w[1] = c.duration | (c.symbols << 12) | (c.size_mask << 26);
  w[2] = 0;
  for (int i = 0; i < 5; ++i) w[2] |= c.candidates[i] << (4 * i);
  w[2] |= c.rnti_mask << 20;
}

void put_size(CellConfig& config, int s, int a, bool special, int rnti_mask) {
  config.words[0x08 + s] = a | (special << 8) | (rnti_mask << 16);
}

CellConfig base_cell(int mu) {
  CellConfig config;
  config.words[0x00] = mu | (1u << 31);
  config.words[0x04] = 321;
  config.words[0x10] = 0x4601 | (1u << 31);  // C-RNTI
  return config;
}

struct Planned {
  PlanResult result;
  const CellPlan& cell0() const { return result.cells[0]; }
};

Planned plan_one(const CellConfig& config, int slot, Registers registers = Registers{}, int busy = 0) {
  PlanRequest request;
  request.cells = 1;
  request.frame[0] = 7;
  request.slot[0] = slot;
  std::array<CellConfig, kCells> banks{};
  banks[0] = config;
  registers.primary[0] = true;
  return Planned{plan_slot(request, banks, registers, {busy, 0, 0, 0})};
}

std::vector<Descriptor> all_decodes(const CellPlan& plan) {
  std::vector<Descriptor> out;
  for (const ContextPlan& context : plan.windows) {
    out.insert(out.end(), context.c_list.begin(), context.c_list.end());
    out.insert(out.end(), context.special_list.begin(), context.special_list.end());
  }
  return out;
}

std::string cce_list(const std::vector<Descriptor>& decodes) {
  std::string text;
  for (const Descriptor& d : decodes) text += std::to_string(d.aggregation()) + "@" + std::to_string(d.first_cce) + " ";
  return text;
}

// fields
void test_descriptor_fields() {
  Descriptor d;
  d.coreset = 2;
  d.first_symbol = 11;
  d.last_symbol = 13;
  d.first_cce = 0x85;
  d.al_code = 4;
  d.k = 164;
  d.size_mask = 0x9;
  d.scrambled = true;
  d.special = false;
  d.rnti_mask = 0xA5;
  d.set_mask = 0x201;
  uint64_t expected = 2ull | (11ull << 2) | (13ull << 6) | (0x85ull << 10) | (4ull << 18) | (164ull << 21) |
                      (0x9ull << 29) | (1ull << 33) | (0xA5ull << 35) | (0x201ull << 43);
  check("descriptor_pack", d.pack() == expected, "word differs");
  check("descriptor_unpack", Descriptor::unpack(expected).pack() == expected, "round trip differs");
}

void test_result_fields() {
  Result r;
  r.cell = 3;
  r.frame = 1023;
  r.slot = 79;
  r.symbol = 12;
  r.set = 37;
  r.al_code = 4;
  r.first_cce = 128;
  r.rnti_type = 5;
  r.size = 140;
  r.margin = -3;
  r.payload.assign(140, 0);
  r.payload[0] = 1;
  r.payload[63] = 1;
  r.payload[64] = 1;
  r.payload[139] = 1;
  auto beats = r.pack();
  uint64_t header = 3ull | (1023ull << 2) | (79ull << 12) | (12ull << 19) | (37ull << 23) | (4ull << 29) |
                    (128ull << 32) | (5ull << 40) | (140ull << 43) | (0xFFDull << 51);
  bool ok = beats[0] == header && beats[1] == (1ull | (1ull << 63)) && beats[2] == 1ull &&
            beats[3] == (1ull << (139 - 128));
  check("result_pack", ok, "beat differs");
  Result back = Result::unpack(beats);
  check("result_unpack", back.margin == -3 && back.payload == r.payload && back.set == 37, "round trip differs");
}

// mapping
void test_interleaved_rows() {
  // B = 6, R = 2, N_REG = 48, C = 4, n_shift = 1: CCE 0 -> bundle 1, CCE 1 -> bundle 5,
  // three RBs a symbol per bundle, so RBs 3-5 and 15-17 at PRB offset 10
  CoresetGeometry g;
  g.bitmap = 0xF;
  g.rb_offset = 10;
  g.duration = 2;
  g.interleaved = true;
  g.bundle_code = 2;
  g.interleaver_code = 0;
  g.bundles = 8;
  g.columns = 4;
  g.shift = 1;
  g.n_cce = 8;
  Snapshot snapshot;
  snapshot.words[2] = 4 | (5 << 4);
  snapshot.set_coreset(1, g);
  Descriptor d;
  d.coreset = 1;
  d.first_symbol = 4;
  d.last_symbol = 5;
  d.first_cce = 0;
  d.al_code = 1;
  std::vector<Reg> expected;
  for (int symbol : {4, 5})
    for (int prb : {13, 14, 15, 25, 26, 27}) expected.push_back(Reg{symbol, prb});
  check("rows_interleaved", candidate_rows(d, snapshot) == expected, "REG list differs");
  check("row_address", buffer_row(Reg{5, 27}, snapshot) == 275 + 27, "row differs");
}

void test_gapped_bitmap_rows() {
  // groups 1 and 3, non-interleaved, duration 3: CCE 1 is RBs 2-3 of each symbol
  CoresetGeometry g;
  g.bitmap = 0xA;
  g.rb_offset = 0;
  g.duration = 3;
  g.bundles = 6;
  g.n_cce = 6;
  Snapshot snapshot;
  snapshot.words[2] = 0 | (2 << 4);
  snapshot.set_coreset(0, g);
  Descriptor d;
  d.first_symbol = 0;
  d.last_symbol = 2;
  d.first_cce = 2;
  d.al_code = 1;
  std::vector<Reg> expected;
  for (int symbol : {0, 1, 2})
    for (int prb : {10, 11, 18, 19}) expected.push_back(Reg{symbol, prb});
  check("rows_gapped_bitmap", candidate_rows(d, snapshot) == expected, "REG list differs");
}

void test_gather_descrambling() {
  CoresetGeometry g;
  g.bitmap = 0x1;
  g.duration = 1;
  g.bundles = 1;
  g.n_cce = 1;
  g.n_id = 500;
  Snapshot snapshot;
  snapshot.words[1] = 0xBEEF;
  snapshot.words[2] = 3 | (3 << 4);
  snapshot.set_coreset(0, g);
  LlrBuffer buffer;
  for (int prb = 0; prb < 5; ++prb) {
    buffer.written[prb] = true;
    for (int i = 0; i < kRegLlrs; ++i) buffer.rows[prb][i] = static_cast<int8_t>((prb * 7 + i) % 63 - 31);
  }
  buffer.rows[0][0] = -32;
  Descriptor d;
  d.first_symbol = 3;
  d.last_symbol = 3;
  d.scrambled = true;
  std::vector<int> e = gather(d, snapshot, buffer);
  std::vector<uint8_t> c = gold_sequence(((0xBEEFu << 16) + 500) & 0x7FFFFFFF, 108);
  bool ok = e.size() == 108;
  for (int i = 0; ok && i < 108; ++i) {
    int raw = i < 90 ? buffer.rows[i / 18][i % 18] : 0;
    if (raw == -32) raw = -31;
    ok = e[i] == (c[i] ? -raw : raw);
  }
  check("gather_scrambled_and_unwritten", ok, "LLRs differ");
}

// planner
void test_hash() {
  // Y(3) = 39827^4 x 4660 mod 65537 = 65237, N_CCE = 8
  // AL1 M=3: (65237 + {0, 2, 5}) mod 8 = 5, 7, 2
  // AL2 M=2: 2 x ((65237 + {0, 2}) mod 4) = 2, 6
  // AL4 M=2: 4 x ((65237 + {0, 1}) mod 2) = 4, 0
  CellConfig config = base_cell(1);
  CoresetSpec coreset;
  coreset.hash_a = 39827;
  coreset.hash_seed = 4660;
  put_coreset(config, 0, coreset);
  SetSpec set;
  set.candidates = {3, 2, 2, 0, 0};
  set.rnti_mask = 0x01;
  put_set(config, 0, set);
  put_size(config, 0, 40, false, 0x01);
  Planned p = plan_one(config, 3);
  std::string got = cce_list(all_decodes(p.cell0()));
  check("plan_hash_uss", got == "1@5 1@7 1@2 2@2 2@6 4@4 4@0 ", got);
  check("plan_hash_counts", p.cell0().blind_decodes == 7 && p.cell0().cces == 8 && p.cell0().causes == 0,
        "counts " + std::to_string(p.cell0().blind_decodes) + " " + std::to_string(p.cell0().cces));
}

void test_cce_not_multiple() {
  // N_CCE = 5, CSS: AL2 M=3 gives 2 x floor(5m/6) mod 2 = 0, 0, 2 (the second merges),
  // AL4 M=1 gives 0, AL8 is larger than N_CCE
  CellConfig config = base_cell(0);
  CoresetSpec coreset;
  coreset.bitmap = 0x1F;
  put_coreset(config, 0, coreset);
  SetSpec set;
  set.css = true;
  set.candidates = {0, 3, 1, 2, 0};
  put_set(config, 0, set);
  put_size(config, 0, 20, false, 0xFF);
  Planned p = plan_one(config, 0);
  std::string got = cce_list(all_decodes(p.cell0()));
  check("plan_ncce_not_multiple", got == "2@0 2@2 4@0 ", got);
  check("plan_ncce_counts", p.cell0().blind_decodes == 3 && p.cell0().cces == 4,
        "counts " + std::to_string(p.cell0().blind_decodes) + " " + std::to_string(p.cell0().cces));
}

void test_merge_same_k() {
  // A = 8 (C-RNTI class) and A = 12 (special) both give K = 36
  CellConfig config = base_cell(1);
  put_coreset(config, 0, CoresetSpec{});
  SetSpec set;
  set.css = true;
  set.size_mask = 0x3;
  set.candidates = {0, 0, 2, 0, 0};
  set.rnti_mask = 0x11;
  put_set(config, 0, set);
  put_size(config, 0, 8, false, 0x01);
  put_size(config, 1, 12, true, 0x10);
  Planned p = plan_one(config, 0);
  const CellPlan& plan = p.cell0();
  bool ok = plan.windows.size() == 1 && plan.windows[0].c_list.size() == 2 && plan.windows[0].special_list.empty();
  if (ok) {
    for (const Descriptor& d : plan.windows[0].c_list)
      ok = ok && d.k == 36 && d.size_mask == 3 && d.rnti_mask == 0x11 && !d.special && d.set_mask == 1;
  }
  check("plan_merge_same_k", ok, ok ? "" : "lists differ");
  check("plan_merge_counts", plan.blind_decodes == 2, "blind decodes " + std::to_string(plan.blind_decodes));
}

void test_limit_drop(bool primary) {
  // M_MAX[1] = 6: CSS set 0 takes 3, USS set 1 would take 4 and is dropped with USS set 2
  CellConfig config = base_cell(1);
  put_coreset(config, 0, CoresetSpec{});
  SetSpec css;
  css.css = true;
  css.candidates = {0, 0, 1, 1, 0};
  put_set(config, 0, css);
  SetSpec uss1;
  uss1.candidates = {4, 0, 0, 0, 0};
  put_set(config, 1, uss1);
  SetSpec uss2;
  uss2.candidates = {0, 0, 0, 0, 0};
  uss2.candidates[1] = 1;
  put_set(config, 2, uss2);
  put_size(config, 0, 40, false, 0xFF);
  put_size(config, 1, 60, false, 0xFF);
  put_set(config, 0, css);
  config.words[0x68 + 3 * 0 + 1] |= 0x3 << 26;  // CSS set monitors both sizes
  Registers registers;
  registers.m_max[1] = 6;
  PlanRequest request;
  request.cells = 1;
  request.slot[0] = 2;
  std::array<CellConfig, kCells> banks{};
  banks[0] = config;
  registers.primary[0] = primary;
  PlanResult result = plan_slot(request, banks, registers, {0, 0, 0, 0});
  const CellPlan& plan = result.cells[0];
  std::vector<Descriptor> decodes = all_decodes(plan);
  bool ok = plan.blind_decodes == 4 && decodes.size() == 4;
  for (const Descriptor& d : decodes) ok = ok && d.set_mask == 1;
  int cause = primary ? (1 << kOverbookPcell) : (1 << kOverbookScell);
  std::string name = primary ? "plan_limit_drop_pcell" : "plan_limit_drop_scell";
  check(name, ok && plan.causes == cause,
        "decodes " + std::to_string(decodes.size()) + " causes " + std::to_string(plan.causes));
}

void test_limit_total() {
  // N_CAP = 2, N_CELLS = {3, 1}: C_total for mu 1 = floor(2 x 56 x 1 / 4) = 28, so a
  // CSS set needing 32 CCEs (AL8 at 0 and 16, AL16 at 0 and 16) is dropped and raises
  // CSS_OVER_LIMIT
  CellConfig config = base_cell(1);
  CoresetSpec coreset;
  coreset.bitmap = 0xFFFFF;  // 20 groups, N_CCE = 20 (in duration 1)
  coreset.duration = 2;      // N_CCE = 40
  put_coreset(config, 0, coreset);
  SetSpec set;
  set.css = true;
  set.candidates = {0, 0, 0, 2, 2};
  put_set(config, 0, set);
  put_size(config, 0, 40, false, 0xFF);
  Registers registers;
  registers.n_cap = 2;
  registers.n_cells = {3, 1, 0, 0};
  Planned p = plan_one(config, 0, registers);
  check("plan_limit_total_cce", p.cell0().causes == (1 << kCssOverLimit) && all_decodes(p.cell0()).empty(),
        "causes " + std::to_string(p.cell0().causes));
  registers.n_cap = 4;
  Planned q = plan_one(config, 0, registers);
  check("plan_limit_total_control", q.cell0().causes == 0 && q.cell0().cces == 32 && q.cell0().blind_decodes == 4,
        "cces " + std::to_string(q.cell0().cces));
}

void test_windows() {
  // symbols 0, 2, 5, 9, 12 with duration 2: the occasion at 2 crosses the first window
  CellConfig config = base_cell(0);
  CoresetSpec coreset;
  coreset.duration = 2;
  put_coreset(config, 0, coreset);
  SetSpec set;
  set.css = true;
  set.symbols = (1 << 0) | (1 << 2) | (1 << 5) | (1 << 9) | (1 << 12);
  set.candidates = {0, 0, 0, 1, 0};
  put_set(config, 0, set);
  put_size(config, 0, 40, false, 0xFF);
  Planned p = plan_one(config, 0, Registers{}, 0x05);
  const CellPlan& plan = p.cell0();
  std::string got;
  for (const ContextPlan& c : plan.windows)
    got += std::to_string(c.context) + ":" + std::to_string(c.first_symbol) + "-" + std::to_string(c.last_symbol) +
           "/" + std::to_string(c.c_list.size()) + " ";
  check("plan_windows", got == "1:0-1/1 3:5-6/1 4:9-10/1 5:12-13/1 " && plan.causes == (1 << kOccasionCrossing),
        got + "causes " + std::to_string(plan.causes));
  bool snap_ok = plan.windows.size() == 4 && plan.windows[1].snapshot.words[2] == (5 | (6 << 4)) &&
                 plan.windows[1].snapshot.words[0] == (7u | (0u << 10)) && plan.windows[1].snapshot.crnti() == 0x4601;
  check("plan_snapshot_header", snap_ok, "snapshot words differ");
  if (!plan.windows.empty()) {
    CoresetGeometry g = plan.windows[0].snapshot.coreset(0);
    check("plan_snapshot_coreset", g.bitmap == 0xFF && g.duration == 2 && g.bundles == 16 && g.n_cce == 16 &&
                                       g.n_id == 321 && !g.interleaved,
          "geometry differs");
  }

  Planned q = plan_one(config, 0, Registers{}, 0xFE);
  check("plan_windows_no_context", q.cell0().windows.size() == 1 && q.cell0().windows[0].context == 0 &&
                                       q.cell0().cause_events[kOccasionOverflow] == 3,
        "windows " + std::to_string(q.cell0().windows.size()));
}

void test_size_budget_and_geometry() {
  CellConfig config = base_cell(0);
  CoresetSpec bad;
  bad.interleaved = true;
  bad.bundle_code = 1;  // B = 3 is not allowed for duration 1
  put_coreset(config, 0, bad);
  put_coreset(config, 1, CoresetSpec{});
  SetSpec on_bad;
  on_bad.candidates = {1, 0, 0, 0, 0};
  put_set(config, 0, on_bad);
  SetSpec good;
  good.coreset = 1;
  good.size_mask = 0xF;
  good.candidates = {1, 0, 0, 0, 0};
  put_set(config, 1, good);
  for (int s = 0; s < 4; ++s) put_size(config, s, 30 + 10 * s, false, 0xFF);
  Planned p = plan_one(config, 0);
  std::vector<Descriptor> decodes = all_decodes(p.cell0());
  bool ok = p.cell0().causes == ((1 << kSizeBudget) | (1 << kCfgGeometry)) && decodes.size() == 3 &&
            p.cell0().windows[0].snapshot.words[7] == 0 && p.cell0().windows[0].snapshot.words[23] == 0;
  check("plan_size_budget_and_geometry", ok,
        "causes " + std::to_string(p.cell0().causes) + " decodes " + std::to_string(decodes.size()));
}

void test_qcl_and_periodicity() {
  // CSS on CORESET 0 (QCL 1) at symbol 0, USS on CORESET 1 (QCL 2) at symbols 0 and 4:
  // the USS occasion at 0 is dropped. USS set 2 has periodicity 4, offset 3.
  CellConfig config = base_cell(0);
  CoresetSpec a;
  a.qcl_id = 1;
  a.qcl_valid = true;
  put_coreset(config, 0, a);
  CoresetSpec b;
  b.qcl_id = 2;
  b.qcl_valid = true;
  b.dmrs_id = 77;
  b.dmrs_valid = true;
  put_coreset(config, 1, b);
  SetSpec css;
  css.css = true;
  css.candidates = {0, 0, 0, 1, 0};
  put_set(config, 3, css);
  SetSpec uss;
  uss.coreset = 1;
  uss.symbols = 0x11;
  uss.candidates = {0, 0, 0, 1, 0};
  put_set(config, 0, uss);
  SetSpec periodic = uss;
  periodic.symbols = 0x100;
  periodic.periodicity = 4;
  periodic.offset = 3;
  put_set(config, 2, periodic);
  put_size(config, 0, 40, false, 0xFF);
  // frame 7, slot 0, mu 0: n_abs = 70, (70 - 3) mod 4 = 3, not monitored; slot 1 is
  Planned p = plan_one(config, 0);
  std::vector<Descriptor> decodes = all_decodes(p.cell0());
  bool ok = decodes.size() == 2 && decodes[0].first_symbol == 0 && decodes[0].coreset == 0 &&
            decodes[1].first_symbol == 4 && decodes[1].scrambled && !decodes[0].scrambled;
  check("plan_qcl_drop", ok, "decodes " + std::to_string(decodes.size()));
  Planned q = plan_one(config, 1);
  check("plan_periodicity", all_decodes(q.cell0()).size() == 3, "decodes " + std::to_string(all_decodes(q.cell0()).size()));
}

}  // namespace

int main() {
  test_descriptor_fields();
  test_result_fields();
  test_interleaved_rows();
  test_gapped_bitmap_rows();
  test_gather_descrambling();
  test_hash();
  test_cce_not_multiple();
  test_merge_same_k();
  test_limit_drop(true);
  test_limit_drop(false);
  test_limit_total();
  test_windows();
  test_size_budget_and_geometry();
  test_qcl_and_periodicity();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
