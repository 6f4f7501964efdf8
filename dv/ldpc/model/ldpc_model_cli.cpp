// ldpc_model: plays a .stim case through the model and prints the .exp records
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>

#include "ldpc_model.h"

using namespace ldpc;

namespace {

enum Thread { kSetup, kApb, kLlr, kBoth, kEnd };

struct Record {
  int line = 0;
  Thread thread = kSetup;
  std::vector<std::string> fields;
};

[[noreturn]] void fail(const std::string& message) {
  std::cerr << "ldpc_model: " << message << "\n";
  std::exit(2);
}

uint64_t parse_hex(const std::string& text, const Record& record) {
  if (text.empty() || text.size() > 16 || text.find_first_not_of("0123456789abcdefABCDEF") != std::string::npos)
    fail("line " + std::to_string(record.line) + ": bad hex field '" + text + "'");
  return std::stoull(text, nullptr, 16);
}

long parse_dec(const std::string& text, const Record& record) {
  if (text.empty() || text.find_first_not_of("0123456789") != std::string::npos)
    fail("line " + std::to_string(record.line) + ": bad decimal field '" + text + "'");
  return std::stol(text);
}

// 32 LLRs, LLR 31 in the leftmost two digits
std::array<int8_t, 32> parse_llrs(const std::string& text, const Record& record) {
  if (text.size() != 64 || text.find_first_not_of("0123456789abcdefABCDEF") != std::string::npos)
    fail("line " + std::to_string(record.line) + ": a word must have 64 hex digits");
  std::array<int8_t, 32> llrs;
  for (int l = 0; l < 32; ++l)
    llrs[l] = int8_t(std::stoul(text.substr(size_t(62 - 2 * l), 2), nullptr, 16));
  return llrs;
}

std::string word_text(const std::array<int8_t, 32>& llrs) {
  std::string text;
  char digits[3];
  for (int l = 31; l >= 0; --l) {
    std::snprintf(digits, sizeof digits, "%02x", unsigned(uint8_t(llrs[l])));
    text += digits;
  }
  return text;
}

void expect_fields(const Record& record, size_t count) {
  if (record.fields.size() != count)
    fail("line " + std::to_string(record.line) + ": '" + record.fields[0] + "' takes " +
         std::to_string(count - 1) + " fields");
}

std::vector<Record> read_stim(const std::string& path) {
  std::ifstream in(path);
  if (!in) fail("cannot open " + path);
  std::vector<Record> records;
  std::string line;
  int number = 0;
  bool ended = false;
  while (std::getline(in, line)) {
    ++number;
    auto hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream words(line);
    Record record;
    record.line = number;
    std::string word;
    while (words >> word) record.fields.push_back(word);
    if (record.fields.empty()) continue;
    if (ended) fail("line " + std::to_string(number) + ": record after 'end'");
    const std::string& kind = record.fields[0];
    if (kind == "set") {
      expect_fields(record, 3);
      static const std::set<std::string> keys = {
          "seed",         "rd_lat_min",   "rd_lat_max",    "wr_lat_min",    "wr_lat_max",    "ar_ready_pct",
          "aw_ready_pct", "w_ready_pct",  "tb_ready_pct",  "sts_ready_pct", "llr_valid_pct", "watchdog"};
      if (!keys.count(record.fields[1])) fail("line " + std::to_string(number) + ": unknown setting");
      parse_dec(record.fields[2], record);
    } else if (kind == "mem") {
      expect_fields(record, 3);
    } else if (kind == "rderr" || kind == "wrerr") {
      expect_fields(record, 2);
    } else if (kind == "apb") {
      if (record.fields.size() < 4) fail("line " + std::to_string(number) + ": short apb record");
      const std::string& op = record.fields[2];
      if (op == "W" || op == "R")
        expect_fields(record, 5);
      else if (op == "E")
        expect_fields(record, 4);
      else
        fail("line " + std::to_string(number) + ": apb access must be W, R or E");
      parse_dec(record.fields[1], record);
      record.thread = kApb;
    } else if (kind == "push" || kind == "pushfull") {
      expect_fields(record, 11);
      parse_dec(record.fields[1], record);
      record.thread = kApb;
    } else if (kind == "reset") {
      expect_fields(record, 2);
      parse_dec(record.fields[1], record);
      record.thread = kApb;
    } else if (kind == "beat") {
      expect_fields(record, 5);
      parse_dec(record.fields[1], record);
      record.thread = kLlr;
    } else if (kind == "waitsts") {
      // waitsts [apb|llr] n, both threads unless one is named
      if (record.fields.size() == 3 && (record.fields[1] == "apb" || record.fields[1] == "llr"))
        record.thread = record.fields[1] == "apb" ? kApb : kLlr;
      else if (record.fields.size() == 2)
        record.thread = kBoth;
      else
        fail("line " + std::to_string(number) + ": waitsts takes an optional thread and a count");
      parse_dec(record.fields.back(), record);
    } else if (kind == "end") {
      expect_fields(record, 1);
      record.thread = kEnd;
      ended = true;
    } else {
      fail("line " + std::to_string(number) + ": unknown record '" + kind + "'");
    }
    records.push_back(record);
  }
  if (!ended) fail(path + " has no 'end' record");
  return records;
}

std::string hex_text(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}

class Player {
 public:
  Player(const std::vector<Record>& records, Block& block) : records_(records), block_(block) {
    for (size_t k = 0; k < records.size(); ++k) {
      if (records[k].thread == kApb || records[k].thread == kBoth) apb_.push_back(k);
      if (records[k].thread == kLlr || records[k].thread == kBoth) llr_.push_back(k);
    }
  }

  void setup() {
    for (const Record& record : records_) {
      const std::string& kind = record.fields[0];
      if (kind == "mem") {
        uint64_t addr = parse_hex(record.fields[1], record);
        if (addr % 32) fail("line " + std::to_string(record.line) + ": memory address not a multiple of 32");
        block_.memory[addr] = parse_llrs(record.fields[2], record);
      } else if (kind == "rderr") {
        block_.read_errors.insert(parse_hex(record.fields[1], record));
      } else if (kind == "wrerr") {
        block_.write_errors.insert(parse_hex(record.fields[1], record));
      }
    }
  }

  void run() {
    for (;;) {
      std::vector<std::pair<int, bool>> next;
      if (apb_pos_ < apb_.size()) next.push_back({records_[apb_[apb_pos_]].line, true});
      if (llr_pos_ < llr_.size()) next.push_back({records_[llr_[llr_pos_]].line, false});
      std::sort(next.begin(), next.end());
      bool progress = false;
      for (auto& candidate : next) {
        progress = candidate.second ? step_apb() : step_llr();
        if (progress) break;
      }
      if (!progress) break;
    }
    if (apb_pos_ < apb_.size() || llr_pos_ < llr_.size()) {
      std::string where;
      if (apb_pos_ < apb_.size()) where += " APB thread at line " + std::to_string(records_[apb_[apb_pos_]].line);
      if (llr_pos_ < llr_.size()) where += " LLR thread at line " + std::to_string(records_[llr_[llr_pos_]].line);
      fail("the case cannot complete, stuck with" + where);
    }
  }

 private:
  bool waitsts(const Record& record) { return block_.statuses() >= parse_dec(record.fields.back(), record); }

  void push(const Record& record, bool expect_refused) {
    for (int k = 0; k < 8; ++k)
      block_.apb_write(0x020 + 4 * k, uint32_t(parse_hex(record.fields[3 + k], record)));
    if (int(parse_hex(record.fields[2], record) & 0xff) != int(parse_hex(record.fields[3], record) & 0xff))
      fail("line " + std::to_string(record.line) + ": push tag differs from JOB_DESC0's TAG");
    bool taken = block_.apb_write(0x040, 0);
    if (taken == expect_refused)
      fail("line " + std::to_string(record.line) + ": the model " + (taken ? "takes" : "refuses") +
           " this push");
  }

  bool step_apb() {
    const Record& record = records_[apb_[apb_pos_]];
    const std::string& kind = record.fields[0];
    const std::string at = "line " + std::to_string(record.line) + ": ";
    if (kind == "waitsts") {
      if (!waitsts(record)) return false;
    } else if (kind == "push" || kind == "pushfull") {
      push(record, kind == "pushfull");
    } else if (kind == "reset") {
      block_.reset();
      llr_offered_ = false;
      while (llr_pos_ < llr_.size() && records_[llr_[llr_pos_]].line < record.line) ++llr_pos_;
    } else {
      uint32_t addr = uint32_t(parse_hex(record.fields[3], record));
      const std::string& op = record.fields[2];
      if (op == "W") {
        if (!block_.apb_write(addr, uint32_t(parse_hex(record.fields[4], record))))
          fail(at + "the model answers this write with PSLVERR");
      } else if (op == "E") {
        if (block_.apb_write(addr, 0)) fail(at + "the model takes this write without PSLVERR");
      } else {
        uint32_t data;
        if (!block_.apb_read(addr, data)) fail(at + "the model answers this read with PSLVERR");
        if (record.fields[4] != "x" && data != parse_hex(record.fields[4], record))
          fail(at + "read of " + hex_text(addr, 3) + " gives " + hex_text(data, 8) + " in the model");
      }
    }
    ++apb_pos_;
    return true;
  }

  bool step_llr() {
    const Record& record = records_[llr_[llr_pos_]];
    const std::string& kind = record.fields[0];
    if (kind == "waitsts") {
      if (!waitsts(record)) return false;
      ++llr_pos_;
      return true;
    }
    if (!llr_offered_) {
      Beat beat;
      beat.tag = int(parse_hex(record.fields[2], record) & 0xff);
      long last = parse_dec(record.fields[3], record);
      if (last > 1) fail("line " + std::to_string(record.line) + ": last must be 0 or 1");
      beat.last = last == 1;
      beat.llr = parse_llrs(record.fields[4], record);
      llr_offered_ = true;
      block_.offer(beat);
      if (block_.front_pending()) return true;
    } else if (block_.front_pending()) {
      return false;
    }
    llr_offered_ = false;
    ++llr_pos_;
    return true;
  }

  const std::vector<Record>& records_;
  Block& block_;
  std::vector<size_t> apb_, llr_;
  size_t apb_pos_ = 0, llr_pos_ = 0;
  bool llr_offered_ = false;
};

// self-test queries, one a line on stdin
std::vector<int8_t> parse_bytes(const std::string& text) {
  std::vector<int8_t> values(text.size() / 2);
  for (size_t k = 0; k < values.size(); ++k) values[k] = int8_t(std::stoul(text.substr(2 * k, 2), nullptr, 16));
  return values;
}

Descriptor parse_desc(std::istringstream& in) {
  Descriptor desc;
  for (auto& word : desc.word) {
    std::string text;
    in >> text;
    word = uint32_t(std::stoul(text, nullptr, 16));
  }
  desc.max_iter = desc.desc_max_iter() ? desc.desc_max_iter() : 8;
  return desc;
}

std::string bits_text(const std::vector<uint8_t>& bits) {
  std::string text;
  for (uint8_t bit : bits) text += char('0' + bit);
  return text;
}

int query(const RowOrder& order) {
  std::string line;
  while (std::getline(std::cin, line)) {
    std::istringstream in(line);
    std::string command;
    if (!(in >> command)) continue;
    std::ostringstream out;
    if (command == "derive") {
      JobParams p = derive(parse_desc(in));
      if (p.error) {
        out << "err " << desc_error_name(p.error);
      } else {
        out << "ok L=" << p.L << " C=" << p.C << " Kp=" << p.Kp << " Zc=" << p.Zc << " ils=" << p.ils
            << " K=" << p.K << " F=" << p.F << " N=" << p.N << " Ncb=" << p.Ncb << " Ncbc=" << p.Ncbc
            << " Elo=" << p.Elo << " Ehi=" << p.Ehi << " k0=" << p.k0 << " k0c=" << p.k0c << " W=" << p.W
            << " Lc=" << p.Lc << " R=" << p.R << " stride=" << p.stride;
      }
    } else if (command == "recover" || command == "decodejob") {
      Descriptor desc = parse_desc(in);
      int r;
      std::string llr_text;
      in >> r >> llr_text;
      JobParams p = derive(desc);
      if (p.error) {
        out << "err " << desc_error_name(p.error);
      } else {
        std::vector<int8_t> llrs = parse_bytes(llr_text);
        std::vector<int> acc;
        accumulate_cb(p, r, llrs.data(), int(llrs.size()), acc);
        if (command == "recover") {
          out << "acc";
          for (int v : acc) out << ' ' << v;
        } else {
          std::vector<int8_t> buffer = combine_pass(p, acc, {});
          DecodeResult d = decode_cb(cb_params(p), buffer, order);
          out << "iters " << d.iterations << " bits " << bits_text(d.bits) << " buf ";
          for (int8_t v : buffer) out << hex_text(uint8_t(v), 2);
        }
      }
    } else if (command == "decode") {
      int bg, zc, kp, max_iter, et;
      std::string buffer_text;
      in >> bg >> zc >> kp >> max_iter >> et >> buffer_text;
      CbParams cb = cb_params_full(bg, zc, kp, max_iter, et != 0);
      std::vector<int8_t> buffer = parse_bytes(buffer_text);
      buffer.resize(size_t(cb.Lc) * 32, 0);
      DecodeResult d = decode_cb(cb, buffer, order);
      out << "iters " << d.iterations << " bits " << bits_text(d.bits);
    } else if (command == "decodecb") {
      // every field of the core's CB parameters, then Lc words of buffer
      CbParams cb;
      int et;
      std::string buffer_text;
      in >> cb.bg >> cb.Zc >> cb.ils >> cb.Kp >> cb.F >> cb.Ncbc >> cb.Lc >> cb.R >> cb.max_iter >> et >>
          buffer_text;
      cb.K = cb.Kp + cb.F;
      cb.et = et != 0;
      std::vector<int8_t> buffer = parse_bytes(buffer_text);
      if (!in || (cb.bg != 1 && cb.bg != 2) || cb.Zc < 2 || cb.Zc > 384 || cb.ils < 0 || cb.ils > 7 ||
          cb.K != (cb.bg == 1 ? 22 : 10) * cb.Zc || cb.R < 4 || cb.R > graph(cb.bg).rows || cb.max_iter < 1 ||
          buffer.size() != size_t(cb.Lc) * 32) {
        out << "err bad decodecb request";
      } else {
        DecodeResult d = decode_cb(cb, buffer, order);
        out << "iters " << d.iterations << " bits " << bits_text(d.bits);
      }
    } else if (command == "crc") {
      std::string poly, bits_in;
      in >> poly >> bits_in;
      std::vector<uint8_t> bits;
      for (char c : bits_in) bits.push_back(uint8_t(c == '1'));
      CrcPoly which = poly == "24a" ? kCrc24A : poly == "24b" ? kCrc24B : kCrc16;
      out << hex_text(crc_remainder(bits.data(), bits.size(), which), 6);
    } else {
      out << "unknown";
    }
    std::cout << out.str() << std::endl;
  }
  return 0;
}

void usage() {
  std::cerr << "usage: ldpc_model [--row-order FILE|natural] CASE.stim > CASE.exp\n"
               "       ldpc_model [--row-order FILE|natural] --query < requests\n";
  std::exit(2);
}

}  // namespace

int main(int argc, char** argv) {
  RowOrder order = natural_row_order();
  std::string stim_path;
  bool query_mode = false;
  for (int k = 1; k < argc; ++k) {
    std::string arg = argv[k];
    if (arg == "--row-order" && k + 1 < argc) {
      std::string path = argv[++k];
      std::string error;
      if (path != "natural" && !load_row_order(path, order, error)) fail(error);
    } else if (arg == "--query") {
      query_mode = true;
    } else if (!arg.empty() && arg[0] != '-' && stim_path.empty()) {
      stim_path = arg;
    } else {
      usage();
    }
  }
  if (query_mode) return query(order);
  if (stim_path.empty()) usage();

  std::vector<Record> records = read_stim(stim_path);
  Block block(order);
  Player player(records, block);
  player.setup();
  player.run();

  std::cout << "# expected outputs of " << stim_path << "\n";
  std::cout << "# row order " << order.source << ", perf values are decimal\n";
  for (const std::string& warning : block.warnings) std::cout << "# warning: " << warning << "\n";
  for (const std::string& record : block.records) std::cout << record << "\n";
  for (uint64_t addr : block.written)
    std::cout << "memw " << hex_text(addr, 10) << " " << word_text(block.memory[addr]) << "\n";
  static const uint32_t registers[] = {0x008, 0x00c, 0x010, 0x014, 0x018, 0x01c, 0x080, 0x084,
                                       0x088, 0x08c, 0x090, 0x094, 0x098, 0x09c};
  for (uint32_t addr : registers) std::cout << "reg " << hex_text(addr, 3) << " " << hex_text(block.reg(addr), 8) << "\n";
  for (const std::string& line : block.perf) std::cout << "perf " << line << "\n";
  for (const std::string& warning : block.warnings) std::cerr << "ldpc_model: warning: " << warning << "\n";
  return 0;
}
