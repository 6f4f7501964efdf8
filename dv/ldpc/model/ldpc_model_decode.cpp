// layered normalized min-sum decoder, bit for bit
#include <algorithm>
#include <cstdlib>

#include "ldpc_model.h"

namespace ldpc {

namespace {

constexpr int kMaxDegree = 32;

inline int saturate_app(int x) { return std::clamp(x, -kAppMax, kAppMax); }

}  // namespace

DecodeResult decode_cb(const CbParams& cb, const std::vector<int8_t>& buffer, const RowOrder& order) {
  const Graph& g = graph(cb.bg);
  const int zc = cb.Zc;
  const int columns = g.kg + cb.R;
  const int filler_lo = cb.Kp - 2 * zc;
  const int filler_hi = cb.K - 2 * zc;
  const int loaded = std::min(cb.Ncbc, 32 * cb.Lc);

  // loading
  std::vector<int16_t> app(size_t(columns) * zc, 0);
  for (int c = 0; c < columns; ++c)
    for (int l = 0; l < zc; ++l) {
      int n = c * zc + l;
      if (n < 2 * zc) continue;
      int p = n - 2 * zc;
      int16_t value;
      if (p >= filler_lo && p < filler_hi) {
        value = kAppMax;
      } else {
        int q = p < filler_lo ? p : p - cb.F;
        value = q >= loaded ? 0 : buffer[q];
      }
      app[size_t(c) * zc + l] = value;
    }

  // per row and lane check-node state
  const int rows = g.rows;
  std::vector<uint8_t> written(rows, 0);
  std::vector<std::vector<uint8_t>> n1(rows), n2(rows), position(rows), product(rows), signs(rows);
  std::vector<int> schedule;
  for (int row : order.of(cb.bg))
    if (row < cb.R) schedule.push_back(row);
  int per_iteration = 0;
  for (int row : schedule) {
    int degree = int(g.row_edges[row].size());
    per_iteration += degree;
    n1[row].assign(zc, 0);
    n2[row].assign(zc, 0);
    position[row].assign(zc, 0);
    product[row].assign(zc, 0);
    signs[row].assign(size_t(degree) * zc, 0);
  }

  DecodeResult result;
  result.circulants_per_iteration = per_iteration;
  int offset[kMaxDegree], lane_of[kMaxDegree], a[kMaxDegree], v[kMaxDegree];
  uint8_t sign_new[kMaxDegree];

  for (int iteration = 1; iteration <= cb.max_iter; ++iteration) {
    bool changed = false;
    bool unsatisfied = false;
    for (int row : schedule) {
      const std::vector<Edge>& edges = g.row_edges[row];
      const int degree = int(edges.size());
      for (int e = 0; e < degree; ++e) {
        offset[e] = edges[e].col * zc;
        lane_of[e] = edges[e].shift[cb.ils] % zc;
      }
      uint8_t* row_n1 = n1[row].data();
      uint8_t* row_n2 = n2[row].data();
      uint8_t* row_pos = position[row].data();
      uint8_t* row_sp = product[row].data();
      uint8_t* row_signs = signs[row].data();
      const bool valid = written[row];

      for (int l = 0; l < zc; ++l) {
        int min1 = kMagMax + 1, min2 = kMagMax + 1, min_pos = 0;
        uint8_t sp = 0, hard_xor = 0;
        for (int e = 0; e < degree; ++e) {
          int x = app[offset[e] + lane_of[e]];
          a[e] = x;
          int c_old = 0;
          if (valid) {
            int m = e == row_pos[l] ? row_n2[l] : row_n1[l];
            c_old = (row_sp[l] ^ row_signs[e * zc + l]) ? -m : m;
          }
          int ve = saturate_app(x - c_old);
          v[e] = ve;
          int mag = std::min(std::abs(ve), kMagMax);
          if (mag < min1) {
            min2 = min1;
            min1 = mag;
            min_pos = e;
          } else if (mag < min2) {
            min2 = mag;
          }
          sign_new[e] = ve < 0;
          sp ^= sign_new[e];
          hard_xor ^= uint8_t(x < 0);
        }
        int norm1 = (3 * min1) / 4;
        int norm2 = (3 * min2) / 4;
        for (int e = 0; e < degree; ++e) {
          int m = e == min_pos ? norm2 : norm1;
          int c_new = (sp ^ sign_new[e]) ? -m : m;
          int updated = saturate_app(v[e] + c_new);
          app[offset[e] + lane_of[e]] = int16_t(updated);
          if ((updated < 0) != (a[e] < 0)) changed = true;
          row_signs[e * zc + l] = sign_new[e];
        }
        if (hard_xor) unsatisfied = true;
        row_n1[l] = uint8_t(norm1);
        row_n2[l] = uint8_t(norm2);
        row_pos[l] = uint8_t(min_pos);
        row_sp[l] = sp;
        for (int e = 0; e < degree; ++e)
          if (++lane_of[e] == zc) lane_of[e] = 0;
      }
      written[row] = 1;
    }
    result.iterations = iteration;
    result.circulants += per_iteration;
    if (cb.et && !changed && !unsatisfied) break;
  }

  result.bits.resize(cb.Kp);
  for (int n = 0; n < cb.Kp; ++n) result.bits[n] = app[n] < 0;
  return result;
}

}  // namespace ldpc
