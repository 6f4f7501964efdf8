// Case file reader
#include "tb_case.h"

#include <fstream>
#include <sstream>

namespace tb {

int LlrBeat::llr(int i) const {
  int bit = 6 * i;
  uint64_t window = tdata[bit / 32];
  if (bit / 32 + 1 < 3) window |= static_cast<uint64_t>(tdata[bit / 32 + 1]) << 32;
  int value = static_cast<int>((window >> (bit % 32)) & 0x3F);
  if (value >= 32) value -= 64;
  return value < -31 ? -31 : value;
}

double Case::option(const std::string& key, double fallback) const {
  auto found = options.find(key);
  return found == options.end() ? fallback : std::stod(found->second);
}

namespace {

bool parse_hex96(const std::string& text, std::array<uint32_t, 3>& words) {
  if (text.size() != 24) return false;
  for (int w = 0; w < 3; ++w) words[w] = static_cast<uint32_t>(std::stoul(text.substr(16 - 8 * w, 8), nullptr, 16));
  return true;
}

std::vector<uint8_t> hex_bits(const std::string& text, int count) {
  std::vector<uint8_t> bits(count, 0);
  int position = 0;
  for (auto it = text.rbegin(); it != text.rend() && position < count; ++it) {
    int nibble = std::stoi(std::string(1, *it), nullptr, 16);
    for (int b = 0; b < 4 && position < count; ++b, ++position) bits[position] = (nibble >> b) & 1;
  }
  return bits;
}

}  // namespace

bool read_case(const std::string& path, Case& result, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  int number = 0;
  bool ended = false;
  bool next_async = false;
  while (std::getline(in, line)) {
    ++number;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string word;
    fields >> word;
    Event event;
    try {
      if (word == "case") {
        fields >> result.name;
        continue;
      } else if (word == "seed") {
        fields >> result.seed;
        continue;
      } else if (word == "option") {
        std::string key, value;
        fields >> key >> value;
        result.options[key] = value;
        continue;
      } else if (word == "apb") {
        std::string direction, address, data;
        fields >> direction >> address >> data;
        event.kind = direction == "w" ? EventKind::kApbWrite : EventKind::kApbRead;
        event.address = std::stoul(address, nullptr, 16);
        event.data = std::stoul(data, nullptr, 16);
        if (fields.fail()) throw std::invalid_argument("short line");
        std::string flag;
        while (fields >> flag) {
          if (flag.rfind("mask=", 0) == 0) {
            event.mask = std::stoul(flag.substr(5), nullptr, 16);
          } else if (flag.rfind("strb=", 0) == 0) {
            event.strobe = std::stoi(flag.substr(5), nullptr, 16);
          } else if (flag.rfind("cause=", 0) == 0) {
            event.model = ModelRead::kCause;
            event.cause = std::stoi(flag.substr(6));
          } else if (flag == "causes") {
            event.model = ModelRead::kCauseBits;
          } else if (flag == "level") {
            event.model = ModelRead::kResultLevel;
          } else if (flag == "err") {
            event.expect_error = true;
          } else if (flag == "check") {
            event.check_first_cycle = true;
          } else {
            throw std::invalid_argument(flag);
          }
        }
        fields.clear();
      } else if (word == "tick" || word == "tickd") {
        std::string mask;
        if (word == "tickd") {
          fields >> event.delay;
          event.async = true;
        }
        fields >> mask;
        event.kind = EventKind::kTick;
        event.tick_mask = std::stoi(mask, nullptr, 16);
        for (int n = 0; n < 4; ++n) {
          if (!((event.tick_mask >> n) & 1)) continue;
          int cell;
          fields >> cell;
          fields >> event.frame[cell] >> event.slot[cell] >> event.bwp[cell];
        }
      } else if (word == "async") {
        next_async = true;
        continue;
      } else if (word == "dci_hold") {
        fields >> event.cycles;
        event.kind = EventKind::kDciHold;
      } else if (word == "dci_release") {
        event.kind = EventKind::kDciRelease;
      } else if (word == "gap" || word == "drain" || word == "rst" || word == "dp_reset") {
        fields >> event.cycles;
        event.kind = word == "gap" ? EventKind::kGap
                     : word == "drain" ? EventKind::kDrain
                     : word == "rst"   ? EventKind::kReset
                                       : EventKind::kDpReset;
        if (fields.fail()) throw std::invalid_argument("short line");
        std::string flag;
        if (fields >> flag) {
          if (flag != "check") throw std::invalid_argument(flag);
          event.check_first_cycle = true;
        }
        fields.clear();
      } else if (word == "beat") {
        std::string tuser, tdata;
        int last;
        fields >> tuser >> tdata >> last;
        LlrBeat beat;
        beat.tuser = std::stoul(tuser, nullptr, 16);
        beat.last = last != 0;
        if (!parse_hex96(tdata, beat.tdata)) throw std::invalid_argument("tdata");
        if (!next_async && !result.events.empty() && result.events.back().kind == EventKind::kBeats) {
          result.events.back().beats.push_back(beat);
          continue;
        }
        event.kind = EventKind::kBeats;
        event.async = next_async;
        next_async = false;
        event.beats.push_back(beat);
      } else if (word == "dci") {
        ExpectedDci& d = event.dci;
        int noiseless;
        std::string payload;
        fields >> d.cell >> d.frame >> d.slot >> d.symbol >> d.set >> d.al_code >> d.cce >> d.rnti_type >> d.size >>
            noiseless >> payload;
        d.noiseless = noiseless != 0;
        d.required = noiseless == 1;
        d.payload = hex_bits(payload, d.size);
        event.kind = EventKind::kDci;
      } else if (word == "end") {
        ended = true;
        continue;
      } else {
        throw std::invalid_argument(word);
      }
      if (fields.fail()) throw std::invalid_argument("short line");
    } catch (const std::exception&) {
      error = path + ":" + std::to_string(number) + ": cannot parse '" + line + "'";
      return false;
    }
    result.events.push_back(event);
  }
  if (!ended) {
    error = path + ": no end line";
    return false;
  }
  return true;
}

}  // namespace tb
