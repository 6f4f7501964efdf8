// Descriptor, configuration, snapshot and result fields
#include <cstdio>
#include <sstream>

#include "kpd_model.h"

namespace kpd {

namespace {

uint64_t field(uint64_t word, int high, int low) {
  return (word >> low) & ((uint64_t{1} << (high - low + 1)) - 1);
}

void put(uint64_t& word, int high, int low, uint64_t value) {
  uint64_t mask = ((uint64_t{1} << (high - low + 1)) - 1) << low;
  word = (word & ~mask) | ((value << low) & mask);
}

int code_to_size(int code) {
  static const int sizes[4] = {2, 3, 6, 0};
  return sizes[code & 3];
}

}  // namespace

// descriptor
uint64_t Descriptor::pack() const {
  uint64_t word = 0;
  put(word, 1, 0, coreset);
  put(word, 5, 2, first_symbol);
  put(word, 9, 6, last_symbol);
  put(word, 17, 10, first_cce);
  put(word, 20, 18, al_code);
  put(word, 28, 21, k);
  put(word, 32, 29, size_mask);
  put(word, 33, 33, scrambled);
  put(word, 34, 34, special);
  put(word, 42, 35, rnti_mask);
  put(word, 52, 43, set_mask);
  return word;
}

Descriptor Descriptor::unpack(uint64_t word) {
  Descriptor d;
  d.coreset = field(word, 1, 0);
  d.first_symbol = field(word, 5, 2);
  d.last_symbol = field(word, 9, 6);
  d.first_cce = field(word, 17, 10);
  d.al_code = field(word, 20, 18);
  d.k = field(word, 28, 21);
  d.size_mask = field(word, 32, 29);
  d.scrambled = field(word, 33, 33);
  d.special = field(word, 34, 34);
  d.rnti_mask = field(word, 42, 35);
  d.set_mask = field(word, 52, 43);
  return d;
}

std::string to_string(const Descriptor& d) {
  std::ostringstream text;
  text << "coreset " << d.coreset << " sym " << d.first_symbol << "-" << d.last_symbol << " cce "
       << d.first_cce << " L " << d.aggregation() << " K " << d.k << " sizes 0x" << std::hex
       << d.size_mask << " scr " << d.scrambled << " special " << d.special << " rnti 0x"
       << d.rnti_mask << " sets 0x" << d.set_mask << std::dec;
  return text.str();
}

// configuration RAM
BwpConfig CellConfig::bwp(int b) const {
  uint32_t w = words[0x00 + b];
  return BwpConfig{static_cast<int>(w & 7), ((w >> 31) & 1) != 0};
}

int CellConfig::cell_id() const { return words[0x04] & 0x3FF; }

SizeConfig CellConfig::size(int s) const {
  uint32_t w = words[0x08 + s];
  return SizeConfig{static_cast<int>(w & 0xFF), ((w >> 8) & 1) != 0,
                    static_cast<int>((w >> 16) & 0xFF)};
}

RntiConfig CellConfig::rnti(int r) const {
  uint32_t w = words[0x10 + r];
  return RntiConfig{static_cast<int>(w & 0xFFFF), static_cast<int>((w >> 16) & 7),
                    ((w >> 31) & 1) != 0};
}

CoresetConfig CellConfig::coreset(int k) const {
  const uint32_t* w = &words[0x20 + 6 * k];
  CoresetConfig c;
  c.bitmap = uint64_t{w[0]} | (uint64_t{w[1] & 0x1FFF} << 32);
  c.rb_offset = field(w[1], 24, 16);
  c.duration = field(w[1], 27, 26);
  c.interleaved = field(w[1], 28, 28);
  c.valid = field(w[1], 31, 31);
  c.bundle_code = field(w[2], 1, 0);
  c.interleaver_code = field(w[2], 3, 2);
  c.shift_index = field(w[2], 16, 8);
  c.qcl_id = field(w[2], 22, 20);
  c.qcl_valid = field(w[2], 23, 23);
  c.dmrs_id = field(w[3], 15, 0);
  c.dmrs_valid = field(w[3], 16, 16);
  c.hash_a = field(w[4], 15, 0);
  c.hash_seed = field(w[4], 31, 16);
  c.hash_d = field(w[5], 16, 0);
  return c;
}

SetConfig CellConfig::set(int s) const {
  const uint32_t* w = &words[0x68 + 3 * s];
  SetConfig c;
  c.periodicity = field(w[0], 11, 0);
  c.offset = field(w[0], 23, 12);
  c.coreset = field(w[0], 25, 24);
  c.css = field(w[0], 28, 28);
  c.enable = field(w[0], 31, 31);
  c.duration = field(w[1], 11, 0);
  c.symbol_bitmap = field(w[1], 25, 12);
  c.size_mask = field(w[1], 29, 26);
  for (int i = 0; i < 5; ++i) c.candidates[i] = field(w[2], 4 * i + 3, 4 * i);
  c.rnti_mask = field(w[2], 27, 20);
  return c;
}

// CORESET geometry
int CoresetGeometry::bundle_size() const { return interleaved ? code_to_size(bundle_code) : 6; }

int CoresetGeometry::interleaver_size() const { return code_to_size(interleaver_code); }

bool coreset_usable(const CoresetConfig& c) {
  if (!c.valid || c.bitmap == 0 || c.duration == 0) return false;
  int highest = 63 - __builtin_clzll(c.bitmap);
  if (c.rb_offset + 6 * highest + 5 > 274) return false;
  if (!c.interleaved) return true;
  int bundle = code_to_size(c.bundle_code);
  int rows = code_to_size(c.interleaver_code);
  if (bundle == 0 || rows == 0) return false;
  bool bundle_ok = c.duration == 3 ? (bundle == 3 || bundle == 6) : (bundle == 2 || bundle == 6);
  if (!bundle_ok) return false;
  int n_reg = 6 * __builtin_popcountll(c.bitmap) * c.duration;
  return n_reg % (bundle * rows) == 0;
}

CoresetGeometry coreset_geometry(const CoresetConfig& c, int cell_id) {
  CoresetGeometry g;
  g.bitmap = c.bitmap;
  g.rb_offset = c.rb_offset;
  g.duration = c.duration;
  g.interleaved = c.interleaved;
  g.bundle_code = c.interleaved ? c.bundle_code : 2;
  g.interleaver_code = c.interleaved ? c.interleaver_code : 0;
  g.n_id = c.dmrs_valid ? c.dmrs_id : cell_id;
  int n_reg = 6 * __builtin_popcountll(c.bitmap) * c.duration;
  g.n_cce = n_reg / 6;
  g.bundles = n_reg / g.bundle_size();
  if (c.interleaved) {
    g.shift = c.shift_index % g.bundles;
    g.columns = n_reg / (g.bundle_size() * g.interleaver_size());
  }
  return g;
}

// snapshot
SizeConfig Snapshot::size(int s) const {
  uint32_t w = words[4 + s];
  return SizeConfig{static_cast<int>(w & 0xFF), ((w >> 8) & 1) != 0,
                    static_cast<int>((w >> 16) & 0xFF)};
}

RntiConfig Snapshot::rnti(int r) const {
  uint32_t w = words[32 + r];
  return RntiConfig{static_cast<int>(w & 0xFFFF), static_cast<int>((w >> 16) & 7),
                    ((w >> 31) & 1) != 0};
}

CoresetGeometry Snapshot::coreset(int k) const {
  const uint32_t* w = &words[20 + 4 * k];
  CoresetGeometry g;
  g.bitmap = uint64_t{w[0]} | (uint64_t{w[1] & 0x1FFF} << 32);
  g.rb_offset = field(w[1], 24, 16);
  g.duration = field(w[1], 27, 26);
  g.interleaved = field(w[1], 28, 28);
  g.shift = field(w[2], 8, 0);
  g.bundles = field(w[2], 17, 9);
  g.columns = field(w[2], 26, 18);
  g.bundle_code = field(w[2], 28, 27);
  g.interleaver_code = field(w[2], 30, 29);
  g.n_id = field(w[3], 15, 0);
  g.n_cce = field(w[3], 23, 16);
  return g;
}

void Snapshot::set_coreset(int k, const CoresetGeometry& g) {
  uint64_t w0 = 0, w1 = 0, w2 = 0, w3 = 0;
  put(w0, 31, 0, g.bitmap & 0xFFFFFFFFu);
  put(w1, 12, 0, g.bitmap >> 32);
  put(w1, 24, 16, g.rb_offset);
  put(w1, 27, 26, g.duration);
  put(w1, 28, 28, g.interleaved);
  put(w2, 8, 0, g.shift);
  put(w2, 17, 9, g.bundles);
  put(w2, 26, 18, g.columns);
  put(w2, 28, 27, g.bundle_code);
  put(w2, 30, 29, g.interleaver_code);
  put(w3, 15, 0, g.n_id);
  put(w3, 23, 16, g.n_cce);
  words[20 + 4 * k] = w0;
  words[21 + 4 * k] = w1;
  words[22 + 4 * k] = w2;
  words[23 + 4 * k] = w3;
}

// result beats
std::array<uint64_t, 4> Result::pack() const {
  std::array<uint64_t, 4> beats{};
  uint64_t& h = beats[0];
  put(h, 1, 0, cell);
  put(h, 11, 2, frame);
  put(h, 18, 12, slot);
  put(h, 22, 19, symbol);
  put(h, 28, 23, set);
  put(h, 31, 29, al_code);
  put(h, 39, 32, first_cce);
  put(h, 42, 40, rnti_type);
  put(h, 50, 43, size);
  put(h, 62, 51, static_cast<uint64_t>(margin) & 0xFFF);
  for (size_t i = 0; i < payload.size() && i < 192; ++i)
    if (payload[i]) beats[1 + i / 64] |= uint64_t{1} << (i % 64);
  return beats;
}

Result Result::unpack(const std::array<uint64_t, 4>& beats) {
  Result r;
  uint64_t h = beats[0];
  r.hit = true;
  r.cell = field(h, 1, 0);
  r.frame = field(h, 11, 2);
  r.slot = field(h, 18, 12);
  r.symbol = field(h, 22, 19);
  r.set = field(h, 28, 23);
  r.al_code = field(h, 31, 29);
  r.first_cce = field(h, 39, 32);
  r.rnti_type = field(h, 42, 40);
  r.size = field(h, 50, 43);
  int margin = field(h, 62, 51);
  r.margin = margin >= 2048 ? margin - 4096 : margin;
  r.payload.resize(r.size);
  for (int i = 0; i < r.size; ++i) r.payload[i] = (beats[1 + i / 64] >> (i % 64)) & 1;
  return r;
}

}  // namespace kpd
