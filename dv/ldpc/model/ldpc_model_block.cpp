// registers, job FIFO, packet pairing, combining, HARQ memory and output
#include <algorithm>
#include <cstdio>

#include "ldpc_model.h"

namespace ldpc {

namespace {

enum Register : uint32_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00c,
  kRegIrqStatus = 0x010,
  kRegIrqEnable = 0x014,
  kRegMaxIter = 0x018,
  kRegAxiAttr = 0x01c,
  kRegJobDesc0 = 0x020,
  kRegJobDesc7 = 0x03c,
  kRegJobPush = 0x040,
  kRegCounters = 0x080,
  kRegCountersEnd = 0x09c,
};

enum Counter { kJobs, kTbCrcFail, kCbCrcFail, kDescErrors, kFraming, kAxiErrors, kPushRejects, kIterations };

enum StatusBit : uint64_t {
  kStsTbCrcFail = 1ull << 8,
  kStsDescError = 1ull << 9,
  kStsMissing = 1ull << 10,
  kStsShort = 1ull << 11,
  kStsLong = 1ull << 12,
  kStsReadError = 1ull << 13,
  kStsWriteError = 1ull << 14,
  kStsDecoded = 1ull << 15,
};

enum IrqBit : uint32_t {
  kIrqJobDone = 1u << 0,
  kIrqDescError = 1u << 1,
  kIrqFraming = 1u << 2,
  kIrqAxiError = 1u << 3,
  kIrqCrcFail = 1u << 4,
  kIrqPushReject = 1u << 5,
};

constexpr uint32_t kIdValue = 0x4b4c4450;
constexpr uint32_t kVersionValue = 0x00010000;

void saturating_add(uint32_t& counter, uint64_t amount) {
  uint64_t sum = uint64_t(counter) + amount;
  counter = sum > 0xffffffffull ? 0xffffffffu : uint32_t(sum);
}

std::string hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

Block::Block(const RowOrder& order) : order_(order) {}

void Block::reset() {
  fifo_.clear();
  held_valid_ = false;
  bound_valid_ = false;
  front_valid_ = false;
  enable_ = false;
  irq_status_ = 0;
  irq_enable_ = 0;
  max_iter_ = 8;
  axi_attr_ = 0;
  staging_.fill(0);
  std::fill(std::begin(counter_), std::end(counter_), 0);
  records.push_back("reset");
}

uint32_t Block::reg(uint32_t addr) const {
  uint32_t data = 0;
  const_cast<Block*>(this)->apb_read(addr, data);
  return data;
}

bool Block::apb_read(uint32_t addr, uint32_t& data) {
  addr &= 0xffc;
  data = 0;
  switch (addr) {
    case kRegId:
      data = kIdValue;
      return true;
    case kRegVersion:
      data = kVersionValue;
      return true;
    case kRegCtrl:
      data = enable_ ? 1 : 0;
      return true;
    case kRegStatus: {
      bool busy = !fifo_.empty() || held_valid_ || bound_valid_;
      data = (busy ? 1u : 0u) | (uint32_t(fifo_.size()) << 8);
      return true;
    }
    case kRegIrqStatus:
      data = irq_status_;
      return true;
    case kRegIrqEnable:
      data = irq_enable_;
      return true;
    case kRegMaxIter:
      data = max_iter_;
      return true;
    case kRegAxiAttr:
      data = axi_attr_;
      return true;
    case kRegJobPush:
      return true;
    default:
      break;
  }
  if (addr >= kRegJobDesc0 && addr <= kRegJobDesc7) {
    data = staging_[(addr - kRegJobDesc0) / 4];
    return true;
  }
  if (addr >= kRegCounters && addr <= kRegCountersEnd) {
    data = counter_[(addr - kRegCounters) / 4];
    return true;
  }
  return false;
}

bool Block::apb_write(uint32_t addr, uint32_t data) {
  addr &= 0xffc;
  switch (addr) {
    case kRegCtrl:
      enable_ = data & 1;
      if (data & 2) std::fill(std::begin(counter_), std::end(counter_), 0);
      settle();
      return true;
    case kRegIrqStatus:
      irq_status_ &= ~(data & 0x3f);
      return true;
    case kRegIrqEnable:
      irq_enable_ = data & 0x3f;
      return true;
    case kRegMaxIter:
      max_iter_ = (data & 0x3f) == 0 ? 1 : data & 0x3f;
      return true;
    case kRegAxiAttr:
      axi_attr_ = data & 0x7f;
      return true;
    case kRegJobPush: {
      if (fifo_.size() >= kFifoDepth) {
        saturating_add(counter_[kPushRejects], 1);
        irq_status_ |= kIrqPushReject;
        return false;
      }
      Job job;
      std::copy(staging_.begin(), staging_.end(), job.desc.word.begin());
      job.desc.max_iter = job.desc.desc_max_iter() ? job.desc.desc_max_iter() : int(max_iter_);
      job.desc.cache = axi_attr_ & 0xf;
      job.desc.prot = (axi_attr_ >> 4) & 7;
      job.index = pushes_++;
      fifo_.push_back(job);
      settle();
      return true;
    }
    default:
      break;
  }
  if (addr >= kRegJobDesc0 && addr <= kRegJobDesc7) {
    staging_[(addr - kRegJobDesc0) / 4] = data;
    return true;
  }
  return false;
}

void Block::offer(const Beat& beat) {
  front_ = beat;
  front_valid_ = true;
  settle();
}

void Block::settle() {
  while (step_job_unit() || step_rx()) {
  }
}

bool Block::step_job_unit() {
  if (!held_valid_ && enable_ && !fifo_.empty()) {
    held_ = fifo_.front();
    fifo_.pop_front();
    held_.params = derive(held_.desc);
    held_valid_ = true;
    return true;
  }
  if (!held_valid_ || bound_valid_ || !front_valid_) return false;
  if (front_.tag == held_.desc.tag()) {
    bound_ = Bound();
    bound_.job = held_;
    bound_.drop = held_.params.error != kDescOk;
    bound_valid_ = true;
    held_valid_ = false;
    return true;
  }
  bool queued = std::any_of(fifo_.begin(), fifo_.end(),
                            [&](const Job& job) { return job.desc.tag() == front_.tag; });
  if (queued) {
    post_status(held_, kStsMissing, 0, 0, held_.desc.stored_len(), 0);
    held_valid_ = false;
    return true;
  }
  return false;
}

bool Block::step_rx() {
  if (!bound_valid_ || !front_valid_) return false;
  if (front_.tag != bound_.job.desc.tag()) {
    end_packet();
    return true;
  }
  front_valid_ = false;
  if (bound_.drop || bound_.g_reached) {
    if (front_.last) end_packet();
    return true;
  }
  int g = bound_.job.params.g;
  int take = std::min<int>(kBeatLlrs, g - int(bound_.llrs.size()));
  bound_.llrs.insert(bound_.llrs.end(), front_.llr.begin(), front_.llr.begin() + take);
  if (int(bound_.llrs.size()) == g) {
    bound_.g_reached = true;
    if (!front_.last) bound_.long_packet = true;
  }
  if (front_.last) end_packet();
  return true;
}

void Block::end_packet() {
  bound_valid_ = false;
  const Job& job = bound_.job;
  if (bound_.drop) {
    post_status(job, kStsDescError, 0, 0, job.desc.stored_len(), 0);
    return;
  }
  finish_decoded(job, bound_.llrs, !bound_.g_reached, bound_.long_packet);
}

std::array<int8_t, kWordLlrs> Block::read_word(uint64_t addr) {
  auto found = memory.find(addr);
  if (found == memory.end()) {
    warnings.push_back("read of uninitialised word " + hex(addr, 10) + ", taken as zero");
    return std::array<int8_t, kWordLlrs>{};
  }
  return found->second;
}

void Block::finish_decoded(const Job& job, const std::vector<int8_t>& llrs, bool short_packet,
                           bool long_packet) {
  const JobParams& p = job.params;
  const CbParams cb = cb_params(p);
  bool read_error = false, write_error = false;
  int cb_fails = 0, iterations = 0;
  int64_t circulants = 0;
  std::vector<uint8_t> tb_bits;
  tb_bits.reserve(p.B);
  std::vector<int> acc;
  int64_t offset = 0;
  const int available = int(llrs.size());

  for (int r = 0; r < p.C; ++r) {
    int e = p.E(r);
    int cb_available = int(std::max<int64_t>(0, std::min<int64_t>(e, available - offset)));
    accumulate_cb(p, r, llrs.data() + std::min<int64_t>(offset, available), cb_available, acc);
    offset += e;
    uint64_t cb_base = p.base + uint64_t(r) * p.stride;

    // stored words
    std::vector<int8_t> stored(size_t(p.old) * kWordLlrs, 0);
    for (int first = 0; first < p.old; first += kBurstWords) {
      int beats = std::min(kBurstWords, p.old - first);
      uint64_t addr = cb_base + uint64_t(first) * 32;
      records.push_back("rd " + std::to_string(job.index) + " " + hex(addr, 10) + " " + std::to_string(beats));
      if (read_errors.count(addr)) {
        read_error = true;
        continue;
      }
      for (int k = 0; k < beats; ++k) {
        auto word = read_word(addr + 32ull * k);
        std::copy(word.begin(), word.end(), stored.begin() + size_t(first + k) * kWordLlrs);
      }
    }

    std::vector<int8_t> buffer = combine_pass(p, acc, stored);

    // combined words
    if (p.write_back) {
      for (int first = 0; first < p.Lc; first += kBurstWords) {
        int beats = std::min(kBurstWords, p.Lc - first);
        uint64_t addr = cb_base + uint64_t(first) * 32;
        records.push_back("wr " + std::to_string(job.index) + " " + hex(addr, 10) + " " + std::to_string(beats));
        if (write_errors.count(addr)) {
          write_error = true;
          continue;
        }
        for (int k = 0; k < beats; ++k) {
          std::array<int8_t, kWordLlrs> word;
          std::copy_n(buffer.begin() + size_t(first + k) * kWordLlrs, kWordLlrs, word.begin());
          memory[addr + 32ull * k] = word;
          written.insert(addr + 32ull * k);
        }
      }
    }

    DecodeResult decoded = decode_cb(cb, buffer, order_);
    iterations += decoded.iterations;
    circulants += decoded.circulants;
    if (r == 0)
      perf.push_back("job" + std::to_string(job.index) + "_circulants_per_iteration " +
                     std::to_string(decoded.circulants_per_iteration));
    if (p.C > 1) {
      if (crc_remainder(decoded.bits.data(), decoded.bits.size(), kCrc24B) != 0) ++cb_fails;
      tb_bits.insert(tb_bits.end(), decoded.bits.begin(), decoded.bits.end() - 24);
    } else {
      tb_bits = decoded.bits;
    }
  }

  bool tb_fail = crc_remainder(tb_bits.data(), tb_bits.size(), p.crc24a ? kCrc24A : kCrc16) != 0;
  std::string bytes;
  for (int k = 0; k < p.tbs / 8; ++k) {
    int value = 0;
    for (int b = 0; b < 8; ++b) value = (value << 1) | tb_bits[size_t(8 * k + b)];
    bytes += hex(value, 2);
  }
  records.push_back("tb " + hex(job.desc.tag(), 2) + " " + std::to_string(p.tbs / 8) + " " + bytes);

  perf.push_back("job" + std::to_string(job.index) + "_rows " + std::to_string(p.R));
  perf.push_back("job" + std::to_string(job.index) + "_iterations " + std::to_string(iterations));
  perf.push_back("job" + std::to_string(job.index) + "_circulants " + std::to_string(circulants));

  uint64_t flags = kStsDecoded;
  if (tb_fail) flags |= kStsTbCrcFail;
  if (short_packet) flags |= kStsShort;
  if (long_packet) flags |= kStsLong;
  if (read_error) flags |= kStsReadError;
  if (write_error) flags |= kStsWriteError;
  post_status(job, flags, p.C, cb_fails, p.status_stored_len(), iterations);
}

void Block::post_status(const Job& job, uint64_t flags, int cbs, int cb_fails, int stored_len, int iterations) {
  uint64_t word = uint64_t(job.desc.tag()) | flags | (uint64_t(cbs & 0x1ff) << 16) |
                  (uint64_t(cb_fails & 0x1ff) << 25) | (uint64_t(stored_len & 0x3ff) << 34) |
                  (uint64_t(iterations & 0xffff) << 44);
  records.push_back("sts " + hex(word, 16));
  ++statuses_;

  bool framing = flags & (kStsMissing | kStsShort | kStsLong);
  bool axi = flags & (kStsReadError | kStsWriteError);
  saturating_add(counter_[kJobs], 1);
  if (flags & kStsTbCrcFail) saturating_add(counter_[kTbCrcFail], 1);
  saturating_add(counter_[kCbCrcFail], uint64_t(cb_fails));
  if (flags & kStsDescError) saturating_add(counter_[kDescErrors], 1);
  if (framing) saturating_add(counter_[kFraming], 1);
  if (axi) saturating_add(counter_[kAxiErrors], 1);
  saturating_add(counter_[kIterations], uint64_t(iterations));

  irq_status_ |= kIrqJobDone;
  if (flags & kStsDescError) irq_status_ |= kIrqDescError;
  if (framing) irq_status_ |= kIrqFraming;
  if (axi) irq_status_ |= kIrqAxiError;
  if (flags & kStsTbCrcFail) irq_status_ |= kIrqCrcFail;
}

}  // namespace ldpc
