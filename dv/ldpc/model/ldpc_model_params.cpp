// job derivation, base graphs, row order, CRCs and rate recovery
#include <algorithm>
#include <fstream>
#include <sstream>

#include "ldpc_model.h"

namespace ldpc {

namespace {

struct GraphEntry {
  int row;
  int col;
  int shift[8];
};

#include "ldpc_model_graphs.inc"

Graph build_graph(int bg) {
  Graph g;
  g.rows = bg == 1 ? 46 : 42;
  g.cols = bg == 1 ? 68 : 52;
  g.kg = bg == 1 ? 22 : 10;
  g.row_edges.resize(g.rows);
  const GraphEntry* entries = bg == 1 ? kBg1Entries : kBg2Entries;
  int count = bg == 1 ? kBg1EntryCount : kBg2EntryCount;
  for (int k = 0; k < count; ++k) {
    Edge edge;
    edge.col = entries[k].col;
    std::copy(entries[k].shift, entries[k].shift + 8, edge.shift);
    g.row_edges[entries[k].row].push_back(edge);
  }
  return g;
}

int ceil_div(int64_t a, int64_t b) { return int((a + b - 1) / b); }

}  // namespace

const char* desc_error_name(int error) {
  static const char* names[] = {"ok",  "tbs", "qm",   "nl",   "segments",
                                "g",   "ncb", "emax", "base", "stored_len"};
  return error >= 0 && error <= kErrStoredLen ? names[error] : "?";
}

const Graph& graph(int bg) {
  static const Graph bg1 = build_graph(1);
  static const Graph bg2 = build_graph(2);
  return bg == 1 ? bg1 : bg2;
}

const std::vector<int>& lifting_sizes() {
  static const std::vector<int> sizes = [] {
    std::vector<int> list;
    for (int a : {2, 3, 5, 7, 9, 11, 13, 15})
      for (int z = a; z <= 384; z *= 2) list.push_back(z);
    std::sort(list.begin(), list.end());
    return list;
  }();
  return sizes;
}

int lifting_index(int Zc) {
  static const int bases[] = {2, 3, 5, 7, 9, 11, 13, 15};
  if (Zc <= 0) return -1;
  if ((Zc & (Zc - 1)) == 0) return 0;
  int a = Zc;
  while (a % 2 == 0) a /= 2;
  for (int i = 1; i < 8; ++i)
    if (bases[i] == a) return i;
  return -1;
}

int rows_for(int bg, int Zc, int Kp, int F, int Ncbc, int Lc) {
  int q = std::min(32 * Lc, Ncbc) - 1;
  int p = q < Kp - 2 * Zc ? q : q + F;
  int c = p / Zc + 2;
  int R = bg == 1 ? std::max(4, c - 21) : std::max(4, c - 9);
  return std::min(R, bg == 1 ? 46 : 42);
}

JobParams derive(const Descriptor& desc) {
  JobParams j;
  j.bg = desc.bg();
  j.tbs = desc.tbs();
  j.g = desc.g();
  j.qm = desc.qm();
  j.nl = desc.nl();
  j.rv = desc.rv();
  j.tbs_lbrm = desc.tbs_lbrm();
  j.et = desc.et();
  j.combine = desc.combine();
  j.write_back = desc.write_back();
  j.base = desc.base();
  j.stored_len = desc.stored_len();
  j.max_iter = desc.max_iter;

  if (j.tbs < 24 || j.tbs > kTbsMax || j.tbs % 8 != 0) {
    j.error = kErrTbs;
    return j;
  }
  if (j.qm != 2 && j.qm != 4 && j.qm != 6 && j.qm != 8) {
    j.error = kErrQm;
    return j;
  }
  if (j.nl < 1 || j.nl > 4) {
    j.error = kErrNl;
    return j;
  }

  // segmentation
  j.L = j.tbs > 3824 ? 24 : 16;
  j.crc24a = j.tbs > 3824;
  j.B = j.tbs + j.L;
  int kcb = j.bg == 1 ? 8448 : 3840;
  j.C = j.B <= kcb ? 1 : ceil_div(j.B, kcb - 24);
  j.Bp = j.C > 1 ? j.B + 24 * j.C : j.B;
  if (j.Bp % j.C != 0) {
    j.error = kErrSegments;
    return j;
  }
  j.Kp = j.Bp / j.C;
  if (j.bg == 1)
    j.Kb = 22;
  else
    j.Kb = j.B > 640 ? 10 : j.B > 560 ? 9 : j.B > 192 ? 8 : 6;
  j.Zc = 0;
  for (int z : lifting_sizes())
    if (j.Kb * z >= j.Kp) {
      j.Zc = z;
      break;
    }
  j.ils = lifting_index(j.Zc);
  j.K = (j.bg == 1 ? 22 : 10) * j.Zc;
  j.F = j.K - j.Kp;
  j.N = (j.bg == 1 ? 66 : 50) * j.Zc;

  // E values
  int layer_bits = j.nl * j.qm;
  if (j.g % layer_bits != 0) {
    j.error = kErrG;
    return j;
  }
  j.Q = j.g / layer_bits;
  if (j.Q < j.C) {
    j.error = kErrG;
    return j;
  }

  // circular buffer
  j.Ncb = j.tbs_lbrm == 0 ? j.N : std::min<int64_t>(j.N, (3LL * j.tbs_lbrm) / (2LL * j.C));
  if (j.Ncb < j.K - 2 * j.Zc) {
    j.error = kErrNcb;
    return j;
  }
  j.Ncbc = j.Ncb - j.F;
  j.Elo = layer_bits * (j.Q / j.C);
  j.Ehi = layer_bits * ceil_div(j.Q, j.C);
  if (int64_t(j.Ehi) > 16LL * j.Ncbc) {
    j.error = kErrEmax;
    return j;
  }
  if (j.base % 512 != 0) {
    j.error = kErrBase;
    return j;
  }
  j.W = ceil_div(j.Ncbc, 32);
  if (j.combine && j.stored_len > j.W) {
    j.error = kErrStoredLen;
    return j;
  }

  static const int m1[] = {0, 17, 33, 56};
  static const int m2[] = {0, 13, 25, 43};
  int m = j.bg == 1 ? m1[j.rv] : m2[j.rv];
  j.k0 = int((int64_t(m) * j.Ncb) / j.N) * j.Zc;
  j.k0c = j.k0 - std::min(j.F, std::max(0, j.k0 - (j.Kp - 2 * j.Zc)));
  j.old = j.combine ? j.stored_len : 0;
  j.Lc = std::min(j.W, std::max(j.old, ceil_div(int64_t(j.k0c) + j.Ehi, 32)));
  j.R = rows_for(j.bg, j.Zc, j.Kp, j.F, j.Ncbc, j.Lc);
  j.stride = ceil_div(j.W, 16) * 512;
  return j;
}

CbParams cb_params(const JobParams& job) {
  CbParams cb;
  cb.bg = job.bg;
  cb.Zc = job.Zc;
  cb.ils = job.ils;
  cb.Kp = job.Kp;
  cb.K = job.K;
  cb.F = job.F;
  cb.Ncbc = job.Ncbc;
  cb.Lc = job.Lc;
  cb.R = job.R;
  cb.max_iter = job.max_iter;
  cb.et = job.et;
  return cb;
}

CbParams cb_params_full(int bg, int Zc, int Kp, int max_iter, bool et) {
  CbParams cb;
  cb.bg = bg;
  cb.Zc = Zc;
  cb.ils = lifting_index(Zc);
  cb.Kp = Kp;
  cb.K = (bg == 1 ? 22 : 10) * Zc;
  cb.F = cb.K - Kp;
  cb.Ncbc = (bg == 1 ? 66 : 50) * Zc - cb.F;
  cb.Lc = ceil_div(cb.Ncbc, 32);
  cb.R = rows_for(bg, Zc, Kp, cb.F, cb.Ncbc, cb.Lc);
  cb.max_iter = max_iter;
  cb.et = et;
  return cb;
}

RowOrder natural_row_order() {
  RowOrder order;
  for (int i = 0; i < 46; ++i) order.bg1.push_back(i);
  for (int i = 0; i < 42; ++i) order.bg2.push_back(i);
  return order;
}

bool load_row_order(const std::string& path, RowOrder& order, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot open " + path;
    return false;
  }
  RowOrder loaded;
  bool seen1 = false, seen2 = false;
  std::string line;
  while (std::getline(in, line)) {
    auto hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream fields(line);
    std::string key;
    if (!(fields >> key)) continue;
    std::vector<int>* rows = nullptr;
    if (key == "bg1:") {
      rows = &loaded.bg1;
      seen1 = true;
    } else if (key == "bg2:") {
      rows = &loaded.bg2;
      seen2 = true;
    } else {
      error = "unexpected line in " + path + ": " + line;
      return false;
    }
    rows->clear();
    int row;
    while (fields >> row) rows->push_back(row);
    if (!fields.eof()) {
      error = "unparsed field in " + path + ": " + line;
      return false;
    }
  }
  if (!seen1 || !seen2) {
    error = path + " lacks a bg1 or bg2 line";
    return false;
  }
  for (int bg : {1, 2}) {
    const std::vector<int>& rows = loaded.of(bg);
    int count = bg == 1 ? 46 : 42;
    std::vector<int> sorted = rows;
    std::sort(sorted.begin(), sorted.end());
    bool permutation = int(sorted.size()) == count;
    for (int i = 0; permutation && i < count; ++i) permutation = sorted[i] == i;
    if (!permutation) {
      error = path + ": bg" + std::to_string(bg) + " order is not a permutation of the rows";
      return false;
    }
    for (int i = 0; i < 4; ++i)
      if (rows[i] != i) {
        error = path + ": bg" + std::to_string(bg) + " order does not start with rows 0 to 3";
        return false;
      }
  }
  loaded.source = path;
  order = loaded;
  return true;
}

uint32_t crc_remainder(const uint8_t* bits, size_t count, CrcPoly poly) {
  uint32_t gen;
  int width;
  switch (poly) {
    case kCrc24A:
      gen = 0x864cfb;
      width = 24;
      break;
    case kCrc24B:
      gen = 0x800063;
      width = 24;
      break;
    default:
      gen = 0x1021;
      width = 16;
      break;
  }
  uint32_t mask = (1u << width) - 1;
  uint32_t reg = 0;
  for (size_t k = 0; k < count; ++k) {
    uint32_t top = (reg >> (width - 1)) & 1;
    reg = (reg << 1) & mask;
    if (top ^ (bits[k] & 1)) reg ^= gen;
  }
  return reg;
}

void accumulate_cb(const JobParams& job, int r, const int8_t* llrs, int available, std::vector<int>& acc) {
  acc.assign(job.Ncbc, 0);
  int e = job.E(r);
  int count = std::min(e, std::max(0, available));
  int starts[8];
  for (int i = 0; i < job.qm; ++i) starts[i] = job.start(r, i);
  for (int t = 0; t < count; ++t) {
    int i = t % job.qm;
    int64_t q = (int64_t(starts[i]) + t / job.qm) % job.Ncbc;
    acc[q] += llrs[t];
  }
}

std::vector<int8_t> combine_pass(const JobParams& job, const std::vector<int>& acc,
                                 const std::vector<int8_t>& stored) {
  std::vector<int8_t> out(size_t(job.Lc) * kWordLlrs, 0);
  for (int w = 0; w < job.Lc; ++w)
    for (int l = 0; l < kWordLlrs; ++l) {
      int q = w * kWordLlrs + l;
      if (q >= job.Ncbc) continue;
      int sum = acc[q] + (w < job.old ? stored[q] : 0);
      out[q] = int8_t(std::clamp(sum, -kLlrMax, kLlrMax));
    }
  return out;
}

}  // namespace ldpc
