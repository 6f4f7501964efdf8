// Fast-SSCL list-8 decoder with rate-0, rate-1, repetition and SPC nodes
#include <algorithm>
#include <cstdlib>

#include "kpd_model.h"

namespace kpd {

namespace {

constexpr int kDescend = -1;

int saturate_llr(int value) { return std::max(-127, std::min(127, value)); }

int add_metric(int metric, int value) { return std::min(kMetricMax, metric + value); }

int f_node(int a, int b) {
  int sign = ((a < 0) != (b < 0)) ? -1 : 1;
  return sign * std::min(std::abs(a), std::abs(b));
}

int g_node(int a, int b, int u) { return saturate_llr(u ? b - a : b + a); }

uint8_t hard(int a) { return a < 0 ? 1 : 0; }

// node kind of the subtree, or kDescend
int classify(const std::vector<uint8_t>& frozen, int start, int size) {
  int information = 0;
  for (int i = start; i < start + size; ++i) information += frozen[i] ? 0 : 1;
  if (information == 0) return static_cast<int>(NodeKind::kRate0);
  if (size == 1) return static_cast<int>(NodeKind::kLeaf);
  if (size > kMaxSpecialNode) return kDescend;
  if (information == size) return static_cast<int>(NodeKind::kRate1);
  if (information == 1 && !frozen[start + size - 1]) return static_cast<int>(NodeKind::kRepetition);
  if (size >= 4 && information == size - 1 && frozen[start]) return static_cast<int>(NodeKind::kSpc);
  return kDescend;
}

void collect_nodes(const std::vector<uint8_t>& frozen, int start, int size, std::vector<Node>& nodes) {
  int kind = classify(frozen, start, size);
  if (kind != kDescend) {
    nodes.push_back(Node{static_cast<NodeKind>(kind), start, size});
    return;
  }
  collect_nodes(frozen, start, size / 2, nodes);
  collect_nodes(frozen, start + size / 2, size / 2, nodes);
}

// G_s over GF(2), its own inverse
std::vector<uint8_t> polar_transform(std::vector<uint8_t> bits) {
  for (size_t step = 1; step < bits.size(); step *= 2)
    for (size_t begin = 0; begin < bits.size(); begin += 2 * step)
      for (size_t j = begin; j < begin + step; ++j) bits[j] ^= bits[j + step];
  return bits;
}

struct FastPath {
  std::vector<std::vector<int>> alpha;     // node LLRs per depth
  std::vector<std::vector<uint8_t>> beta;  // codeword bits of the last node per depth
  std::vector<std::vector<uint8_t>> left;  // saved left-child bits per depth
  std::vector<uint8_t> bits;
  int metric = 0;

  // state of the node being decided
  std::vector<uint8_t> x;
  std::vector<int> order;
  int parity_flag = 0;
};

struct Candidate {
  int metric;
  int index;
};

class FastDecoder {
 public:
  FastDecoder(int code_length, const std::vector<int>& llrs, const std::vector<uint8_t>& frozen)
      : code_length_(code_length), frozen_(frozen) {
    while ((1 << n_log_) < code_length) ++n_log_;
    FastPath root;
    root.alpha.resize(n_log_ + 1);
    root.beta.resize(n_log_ + 1);
    root.left.resize(n_log_ + 1);
    for (int d = 0; d <= n_log_; ++d) {
      root.alpha[d].assign(code_length >> d, 0);
      root.beta[d].assign(code_length >> d, 0);
      root.left[d].assign(code_length >> d, 0);
    }
    for (int j = 0; j < code_length; ++j) root.alpha[0][j] = saturate_llr(llrs[j]);
    paths_.push_back(root);
  }

  std::vector<FastPath>& run() {
    decode(0, 0);
    return paths_;
  }

 private:
  void decode(int depth, int start) {
    int size = code_length_ >> depth;
    int kind = classify(frozen_, start, size);
    if (kind != kDescend) {
      decide(static_cast<NodeKind>(kind), depth, start, size);
      return;
    }

    int half = size / 2;
    for (FastPath& p : paths_)
      for (int j = 0; j < half; ++j) p.alpha[depth + 1][j] = f_node(p.alpha[depth][j], p.alpha[depth][j + half]);
    decode(depth + 1, start);

    for (FastPath& p : paths_) {
      p.left[depth + 1] = p.beta[depth + 1];
      for (int j = 0; j < half; ++j)
        p.alpha[depth + 1][j] = g_node(p.alpha[depth][j], p.alpha[depth][j + half], p.left[depth + 1][j]);
    }
    decode(depth + 1, start + half);

    for (FastPath& p : paths_) {
      for (int j = 0; j < half; ++j) {
        p.beta[depth][j] = p.left[depth + 1][j] ^ p.beta[depth + 1][j];
        p.beta[depth][j + half] = p.beta[depth + 1][j];
      }
    }
  }

  // Candidates 2l (unflipped) and 2l + 1 (flipped); rank r becomes path r.
  template <typename Flip>
  void split(const std::vector<int>& keep_metric, const std::vector<int>& flip_metric, Flip flip) {
    std::vector<Candidate> candidates;
    for (size_t l = 0; l < paths_.size(); ++l) {
      candidates.push_back({keep_metric[l], static_cast<int>(2 * l)});
      candidates.push_back({flip_metric[l], static_cast<int>(2 * l + 1)});
    }
    std::stable_sort(candidates.begin(), candidates.end(), [](const Candidate& a, const Candidate& b) {
      return a.metric != b.metric ? a.metric < b.metric : a.index < b.index;
    });
    size_t survivors = std::min<size_t>(2 * paths_.size(), kList);

    std::vector<FastPath> next;
    for (size_t r = 0; r < survivors; ++r) {
      FastPath child = paths_[candidates[r].index / 2];
      child.metric = candidates[r].metric;
      if (candidates[r].index & 1) flip(child);
      next.push_back(std::move(child));
    }
    paths_.swap(next);
  }

  void decide(NodeKind kind, int depth, int start, int size) {
    for (FastPath& p : paths_) {
      const std::vector<int>& a = p.alpha[depth];
      p.x.assign(size, 0);
      for (int i = 0; i < size; ++i) p.x[i] = hard(a[i]);
      p.order.resize(size);
      for (int i = 0; i < size; ++i) p.order[i] = i;
      std::stable_sort(p.order.begin(), p.order.end(),
                       [&](int i, int j) { return std::abs(a[i]) < std::abs(a[j]); });
      p.parity_flag = 0;
    }

    std::vector<int> keep(kList);
    std::vector<int> flip(kList);
    switch (kind) {
      case NodeKind::kRate0:
        for (FastPath& p : paths_) {
          for (int i = 0; i < size; ++i)
            if (p.alpha[depth][i] < 0) p.metric = add_metric(p.metric, -p.alpha[depth][i]);
          p.x.assign(size, 0);
        }
        break;

      case NodeKind::kLeaf:
      case NodeKind::kRate1:
        for (int t = 0; t < std::min(kList - 1, size); ++t) {
          for (size_t l = 0; l < paths_.size(); ++l) {
            const FastPath& p = paths_[l];
            keep[l] = p.metric;
            flip[l] = add_metric(p.metric, std::abs(p.alpha[depth][p.order[t]]));
          }
          split(keep, flip, [t](FastPath& p) { p.x[p.order[t]] ^= 1; });
        }
        break;

      case NodeKind::kRepetition:
        for (size_t l = 0; l < paths_.size(); ++l) {
          FastPath& p = paths_[l];
          int cost[2] = {0, 0};
          for (int i = 0; i < size; ++i) {
            int a = p.alpha[depth][i];
            if (a < 0) cost[0] += -a;
            if (a > 0) cost[1] += a;
          }
          int preferred = cost[1] < cost[0] ? 1 : 0;
          p.x.assign(size, static_cast<uint8_t>(preferred));
          keep[l] = add_metric(p.metric, cost[preferred]);
          flip[l] = add_metric(p.metric, cost[1 - preferred]);
        }
        split(keep, flip, [](FastPath& p) {
          for (uint8_t& bit : p.x) bit ^= 1;
        });
        break;

      case NodeKind::kSpc:
        for (FastPath& p : paths_) {
          int parity = 0;
          for (uint8_t bit : p.x) parity ^= bit;
          if (parity) {
            p.x[p.order[0]] ^= 1;
            p.metric = add_metric(p.metric, std::abs(p.alpha[depth][p.order[0]]));
          }
          p.parity_flag = parity;
        }
        for (int t = 1; t <= std::min(kList, size - 1); ++t) {
          for (size_t l = 0; l < paths_.size(); ++l) {
            const FastPath& p = paths_[l];
            int weakest = std::abs(p.alpha[depth][p.order[0]]);
            int chosen = std::abs(p.alpha[depth][p.order[t]]);
            keep[l] = p.metric;
            flip[l] = add_metric(p.metric, p.parity_flag ? chosen - weakest : chosen + weakest);
          }
          split(keep, flip, [t](FastPath& p) {
            p.x[p.order[t]] ^= 1;
            p.x[p.order[0]] ^= 1;
            p.parity_flag ^= 1;
          });
        }
        break;
    }

    // information bits u = x G_s
    for (FastPath& p : paths_) {
      std::vector<uint8_t> u = polar_transform(p.x);
      for (int i = 0; i < size; ++i)
        if (!frozen_[start + i]) p.bits.push_back(u[i]);
      p.beta[depth] = p.x;
    }
  }

  int code_length_;
  int n_log_ = 0;
  const std::vector<uint8_t>& frozen_;
  std::vector<FastPath> paths_;
};

}  // namespace

std::vector<Node> fsscl_nodes(const std::vector<uint8_t>& frozen) {
  std::vector<Node> nodes;
  collect_nodes(frozen, 0, static_cast<int>(frozen.size()), nodes);
  return nodes;
}

std::array<Path, kList> fsscl_decode(int code_length, const std::vector<int>& llrs,
                                     const std::vector<uint8_t>& frozen, int k) {
  FastDecoder decoder(code_length, llrs, frozen);
  std::vector<FastPath>& paths = decoder.run();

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

}  // namespace kpd
