// Gather, rate recovery, list decoding and CRC check of one decode
#include <algorithm>
#include <cstdlib>

#include "kpd_model.h"

namespace kpd {

#include "kpd_model_tables.inc"

// CCE-to-REG mapping
std::vector<Reg> candidate_rows(const Descriptor& descriptor, const Snapshot& snapshot) {
  CoresetGeometry g = snapshot.coreset(descriptor.coreset);
  int duration = g.duration;
  int bundle = g.bundle_size();
  int width = bundle / duration;
  int bundles_per_cce = 6 / bundle;
  int rows = g.interleaver_size();

  std::vector<int> group_of;
  for (int bit = 0; bit < 45; ++bit)
    if ((g.bitmap >> bit) & 1) group_of.push_back(bit);

  std::vector<int> rbs;
  for (int j = descriptor.first_cce; j < descriptor.first_cce + descriptor.aggregation(); ++j) {
    for (int k = 0; k < bundles_per_cce; ++k) {
      int x = j * bundles_per_cce + k;
      int f = x;
      if (g.interleaved) {
        int c = x / rows;
        int r = x % rows;
        f = (r * g.columns + c + g.shift) % g.bundles;
      }
      for (int i = 0; i < width; ++i) rbs.push_back(f * width + i);
    }
  }
  std::sort(rbs.begin(), rbs.end());

  std::vector<Reg> regs;
  for (int s = 0; s < duration; ++s) {
    for (int rb : rbs) {
      int prb = g.rb_offset + 6 * group_of[rb / 6] + rb % 6;
      regs.push_back(Reg{descriptor.first_symbol + s, prb});
    }
  }
  return regs;
}

int buffer_row(const Reg& reg, const Snapshot& snapshot) {
  return (reg.symbol - snapshot.window_first()) * kPrbs + reg.prb;
}

// Gold sequence
std::vector<uint8_t> gold_sequence(uint32_t c_init, int length) {
  uint32_t x1 = kGoldX1Warm;
  uint32_t x2 = 0;
  for (int i = 0; i < 31; ++i)
    if ((c_init >> i) & 1) x2 ^= kGoldX2Warm[i];

  std::vector<uint8_t> c(length);
  for (int n = 0; n < length; ++n) {
    c[n] = (x1 ^ x2) & 1;
    uint32_t x1_new = (x1 ^ (x1 >> 3)) & 1;
    uint32_t x2_new = (x2 ^ (x2 >> 1) ^ (x2 >> 2) ^ (x2 >> 3)) & 1;
    x1 = (x1 >> 1) | (x1_new << 30);
    x2 = (x2 >> 1) | (x2_new << 30);
  }
  return c;
}

// gather and descrambling
std::vector<int> gather(const Descriptor& descriptor, const Snapshot& snapshot,
                        const LlrBuffer& buffer) {
  std::vector<int> e;
  for (const Reg& reg : candidate_rows(descriptor, snapshot)) {
    int row = buffer_row(reg, snapshot);
    bool valid = row >= 0 && row < kBufferRows && buffer.written[row];
    for (int i = 0; i < kRegLlrs; ++i) {
      int llr = valid ? buffer.rows[row][i] : 0;
      e.push_back(std::max(llr, -31));
    }
  }

  uint32_t n_rnti = descriptor.scrambled ? snapshot.crnti() : 0;
  uint32_t n_id = snapshot.coreset(descriptor.coreset).n_id;
  uint32_t c_init = ((n_rnti << 16) + n_id) & 0x7FFFFFFFu;
  std::vector<uint8_t> c = gold_sequence(c_init, static_cast<int>(e.size()));
  for (size_t i = 0; i < e.size(); ++i)
    if (c[i]) e[i] = -e[i];
  return e;
}

// rate recovery
int code_log_length(int k, int e) {
  int ceil_log = 0;
  while ((1 << ceil_log) < e) ++ceil_log;
  int n1 = ceil_log;
  if (8 * e <= 9 * (1 << (ceil_log - 1)) && 16 * k < 9 * e) n1 = ceil_log - 1;
  int n2 = 0;
  while ((1 << n2) < 8 * k) ++n2;
  return std::max(std::min({n1, n2, 9}), 5);
}

int subblock_index(int n, int code_length) {
  int part = code_length / 32;
  return kSubblockPattern[n / part] * part + n % part;
}

namespace {

int saturate(int value, int limit) { return std::max(-limit, std::min(limit, value)); }

int ceil_div(int numerator, int denominator) {
  return (numerator + denominator - 1) / denominator;
}

bool puncturing(int k, int e) { return 16 * k <= 7 * e; }

}  // namespace

std::vector<uint8_t> frozen_mask(int k, int e, int code_length) {
  int n_len = code_length;
  std::vector<uint8_t> excluded(n_len, 0);
  if (e < n_len) {
    if (puncturing(k, e)) {
      for (int n = 0; n < n_len - e; ++n) excluded[subblock_index(n, n_len)] = 1;
      int t = (4 * e >= 3 * n_len) ? ceil_div(3 * n_len - 2 * e, 4) : ceil_div(9 * n_len - 4 * e, 16);
      for (int n = 0; n < t; ++n) excluded[n] = 1;
    } else {
      for (int n = e; n < n_len; ++n) excluded[subblock_index(n, n_len)] = 1;
    }
  }

  std::vector<uint8_t> frozen(n_len, 1);
  int chosen = 0;
  for (int i = 1023; i >= 0 && chosen < k; --i) {
    int position = kReliability[i];
    if (position < n_len && !excluded[position]) {
      frozen[position] = 0;
      ++chosen;
    }
  }
  return frozen;
}

Recovered rate_recover(int k, const std::vector<int>& rate_matched) {
  int e = static_cast<int>(rate_matched.size());
  Recovered out;
  out.n_log = code_log_length(k, e);
  out.n = 1 << out.n_log;
  int n_len = out.n;

  std::vector<int> y(n_len, 0);
  if (e >= n_len) {
    for (int i = 0; i < e; ++i) y[i % n_len] += rate_matched[i];
    for (int& value : y) value = saturate(value, 127);
  } else if (puncturing(k, e)) {
    for (int n = n_len - e; n < n_len; ++n) y[n] = rate_matched[n - n_len + e];
  } else {
    for (int n = 0; n < n_len; ++n) y[n] = n < e ? rate_matched[n] : 127;
  }

  out.llrs.assign(n_len, 0);
  for (int n = 0; n < n_len; ++n) out.llrs[subblock_index(n, n_len)] = y[n];
  out.frozen = frozen_mask(k, e, n_len);
  return out;
}

// list-8 decoder
namespace {

struct DecoderPath {
  std::vector<std::vector<int>> alpha;         // LLRs per depth
  std::vector<std::vector<uint8_t>> left;      // partial sums of the last left child per depth
  std::vector<uint8_t> bits;
  int metric = 0;
};

int f_node(int a, int b) {
  int sign = ((a < 0) != (b < 0)) ? -1 : 1;
  return sign * std::min(std::abs(a), std::abs(b));
}

int g_node(int a, int b, int u) { return saturate(u ? b - a : b + a, 127); }

int add_metric(int metric, int value) { return std::min(kMetricMax, metric + value); }

// Bring alpha[n][0] up to date for leaf i.
void compute_leaf(DecoderPath& p, int n_log, int i) {
  int start;
  if (i == 0) {
    start = 0;
  } else {
    int t = __builtin_ctz(i);
    int d = n_log - 1 - t;
    int half = (1 << n_log) >> (d + 1);
    for (int j = 0; j < half; ++j)
      p.alpha[d + 1][j] = g_node(p.alpha[d][j], p.alpha[d][j + half], p.left[d + 1][j]);
    start = d + 1;
  }
  for (int d = start; d < n_log; ++d) {
    int half = (1 << n_log) >> (d + 1);
    for (int j = 0; j < half; ++j) p.alpha[d + 1][j] = f_node(p.alpha[d][j], p.alpha[d][j + half]);
  }
}

// Propagate the decision of leaf i into the partial sums.
void update_sums(DecoderPath& p, int n_log, int i, uint8_t u) {
  std::vector<uint8_t> b{u};
  int d = n_log;
  int index = i;
  while (d > 0 && (index & 1)) {
    const std::vector<uint8_t>& l = p.left[d];
    std::vector<uint8_t> parent(2 * b.size());
    for (size_t j = 0; j < b.size(); ++j) {
      parent[j] = l[j] ^ b[j];
      parent[j + b.size()] = b[j];
    }
    b.swap(parent);
    --d;
    index >>= 1;
  }
  if (d > 0) p.left[d] = b;
}

}  // namespace

std::array<Path, kList> scl_decode(int code_length, const std::vector<int>& llrs,
                                   const std::vector<uint8_t>& frozen, int k) {
  int n_log = 0;
  while ((1 << n_log) < code_length) ++n_log;

  DecoderPath root;
  root.alpha.resize(n_log + 1);
  root.left.resize(n_log + 1);
  for (int d = 0; d <= n_log; ++d) {
    root.alpha[d].assign(code_length >> d, 0);
    root.left[d].assign(code_length >> d, 0);
  }
  for (int j = 0; j < code_length; ++j) root.alpha[0][j] = saturate(llrs[j], 127);

  std::vector<DecoderPath> paths{root};
  for (int i = 0; i < code_length; ++i) {
    for (DecoderPath& p : paths) compute_leaf(p, n_log, i);

    if (frozen[i]) {
      for (DecoderPath& p : paths) {
        int a = p.alpha[n_log][0];
        if (a < 0) p.metric = add_metric(p.metric, std::abs(a));
        update_sums(p, n_log, i, 0);
      }
      continue;
    }

    // candidates 2l (hard decision) and 2l + 1 (flipped)
    struct Candidate {
      int metric;
      int index;
    };
    std::vector<Candidate> candidates;
    for (size_t l = 0; l < paths.size(); ++l) {
      int a = paths[l].alpha[n_log][0];
      candidates.push_back({paths[l].metric, static_cast<int>(2 * l)});
      candidates.push_back({add_metric(paths[l].metric, std::abs(a)), static_cast<int>(2 * l + 1)});
    }
    std::stable_sort(candidates.begin(), candidates.end(), [](const Candidate& x, const Candidate& y) {
      return x.metric != y.metric ? x.metric < y.metric : x.index < y.index;
    });
    size_t survivors = std::min<size_t>(2 * paths.size(), kList);

    std::vector<DecoderPath> next;
    for (size_t r = 0; r < survivors; ++r) {
      const DecoderPath& parent = paths[candidates[r].index / 2];
      int a = parent.alpha[n_log][0];
      uint8_t hard = a < 0 ? 1 : 0;
      uint8_t u = (candidates[r].index & 1) ? hard ^ 1 : hard;
      DecoderPath child = parent;
      child.metric = candidates[r].metric;
      child.bits.push_back(u);
      update_sums(child, n_log, i, u);
      next.push_back(std::move(child));
    }
    paths.swap(next);
  }

  // best first, ties by path index
  std::vector<int> order(paths.size());
  for (size_t l = 0; l < paths.size(); ++l) order[l] = static_cast<int>(l);
  std::stable_sort(order.begin(), order.end(),
                   [&](int x, int y) { return paths[x].metric < paths[y].metric; });

  std::array<Path, kList> out;
  for (size_t r = 0; r < order.size() && r < kList; ++r) {
    out[r].bits = paths[order[r]].bits;
    out[r].metric = paths[order[r]].metric;
    out[r].bits.resize(k, 0);
  }
  return out;
}

// CRC and RNTI check
std::vector<uint8_t> deinterleave(const std::vector<uint8_t>& decisions) {
  int k = static_cast<int>(decisions.size());
  std::vector<uint8_t> c(k, 0);
  int index = 0;
  for (int p : kInterleaver) {
    if (p >= 164 - k) c[p - 164 + k] = decisions[index++];
  }
  return c;
}

uint32_t crc24c(const std::vector<uint8_t>& bits) {
  uint32_t crc = 0;
  for (uint8_t bit : bits) {
    uint32_t top = (crc >> 23) & 1;
    crc = (crc << 1) & 0xFFFFFF;
    if (top != bit) crc ^= kCrc24cPolynomial;
  }
  return crc;
}

Result crc_check(const std::array<Path, kList>& paths, const Descriptor& descriptor,
                 const Snapshot& snapshot, int cell) {
  Result result;
  result.cell = cell;
  result.frame = snapshot.frame();
  result.slot = snapshot.slot();
  result.symbol = descriptor.first_symbol;
  result.al_code = descriptor.al_code;
  result.first_cce = descriptor.first_cce;

  int k = descriptor.k;
  int a_prime = k - 24;
  for (int rank = 0; rank < kList && !result.hit; ++rank) {
    std::vector<uint8_t> c = deinterleave(paths[rank].bits);
    std::vector<uint8_t> message(24, 1);
    message.insert(message.end(), c.begin(), c.begin() + a_prime);
    uint32_t computed = crc24c(message);
    uint32_t received = 0;
    for (int i = 0; i < 24; ++i) received = (received << 1) | c[a_prime + i];
    uint32_t z = computed ^ received;  // z_0 is bit 23
    if ((z >> 16) != 0) continue;
    int value = z & 0xFFFF;

    for (int r = 0; r < 16 && !result.hit; ++r) {
      RntiConfig rnti = snapshot.rnti(r);
      if (!rnti.valid || rnti.value != value || !((descriptor.rnti_mask >> rnti.type) & 1)) continue;
      for (int s = 0; s < 4; ++s) {
        if (!((descriptor.size_mask >> s) & 1)) continue;
        SizeConfig size = snapshot.size(s);
        if (!((size.rnti_mask >> rnti.type) & 1)) continue;
        if (size.a == 0 || size.a > a_prime) continue;
        bool padding_zero = true;
        for (int j = size.a; j < a_prime; ++j) padding_zero = padding_zero && c[j] == 0;
        if (!padding_zero) continue;

        result.hit = true;
        result.path = rank;
        result.rnti = r;
        result.rnti_type = rnti.type;
        result.size_index = s;
        result.size = size.a;
        result.payload.assign(c.begin(), c.begin() + size.a);
        break;
      }
      // only the lowest-indexed matching RNTI is tried
      break;
    }
  }
  if (!result.hit) return result;

  int lowest_other = kMetricMax + 1;
  for (int rank = 0; rank < kList; ++rank)
    if (rank != result.path) lowest_other = std::min(lowest_other, paths[rank].metric);
  result.margin = std::max(-2048, std::min(2047, lowest_other - paths[result.path].metric));

  // reported set: CSS first, then USS, ascending index
  bool found = false;
  for (int pass = 0; pass < 2 && !found; ++pass) {
    for (int n = 0; n < 10 && !found; ++n) {
      if (!((descriptor.set_mask >> n) & 1)) continue;
      if (snapshot.set_css(n) != (pass == 0)) continue;
      if ((snapshot.set_rnti_mask(n) >> result.rnti_type) & 1) {
        result.set = 10 * snapshot.bwp() + n;
        found = true;
      }
    }
  }
  return result;
}

Result decode(const Descriptor& descriptor, const Snapshot& snapshot, const LlrBuffer& buffer,
              int cell) {
  std::vector<int> e = gather(descriptor, snapshot, buffer);
  Recovered recovered = rate_recover(descriptor.k, e);
  std::array<Path, kList> paths = scl_decode(recovered.n, recovered.llrs, recovered.frozen, descriptor.k);
  return crc_check(paths, descriptor, snapshot, cell);
}

}  // namespace kpd
