// Line-oriented front end to the reference model for Python testbenches
//
// One command a line on stdin, one answer line on stdout:
//   gold <c_init> <length>                       -> gold <bits>
//   recover <K> <E> <e_0> .. <e_E-1>             -> recover <N> <frozen bits> <y_0> .. <y_N-1>
//   dci <K> <A> <rnti> <type> <E> <e_0> ..       -> hit <path> <margin> <payload bits> <metrics..>
//                                                   or miss <metrics..>
//   scl <N> <K> <frozen bits> <llr_0> .. <llr_N-1> -> scl <metric> <bits> (eight pairs, best first)
//   fscl, fdci                                   -> as scl and dci, with the Fast-SSCL decoder
//   nodes <frozen bits>                          -> nodes <kind> <start> <size> .. (kind 0..4)
#include <iostream>
#include <sstream>
#include <string>

#include "kpd_model.h"

namespace {

std::string bit_string(const std::vector<uint8_t>& bits) {
  std::string text;
  for (uint8_t bit : bits) text.push_back(bit ? '1' : '0');
  return text.empty() ? "-" : text;
}

std::vector<int> read_values(std::istringstream& in, int count) {
  std::vector<int> values(count);
  for (int& value : values) in >> value;
  return values;
}

void run_dci(std::istringstream& in, bool fast) {
  int k, a, rnti, type, e;
  in >> k >> a >> rnti >> type >> e;
  std::vector<int> llrs = read_values(in, e);

  // one decode of one size and one RNTI
  kpd::Descriptor descriptor;
  descriptor.k = k;
  descriptor.size_mask = 1;
  descriptor.rnti_mask = 1 << type;
  descriptor.set_mask = 1;
  kpd::Snapshot snapshot;
  snapshot.words[4] = a | (0xFFu << 16);
  snapshot.words[8] = 0xFF;
  snapshot.words[32] = (rnti & 0xFFFF) | (type << 16) | (1u << 31);

  kpd::Recovered recovered = kpd::rate_recover(k, llrs);
  auto paths = fast ? kpd::fsscl_decode(recovered.n, recovered.llrs, recovered.frozen, k)
                    : kpd::scl_decode(recovered.n, recovered.llrs, recovered.frozen, k);
  kpd::Result result = kpd::crc_check(paths, descriptor, snapshot, 0);

  std::ostringstream out;
  if (result.hit)
    out << "hit " << result.path << " " << result.margin << " " << bit_string(result.payload);
  else
    out << "miss";
  for (const kpd::Path& path : paths) out << " " << path.metric;
  std::cout << out.str() << "\n";
}

}  // namespace

int main() {
  std::string line;
  while (std::getline(std::cin, line)) {
    std::istringstream in(line);
    std::string command;
    in >> command;
    if (command == "gold") {
      uint32_t c_init;
      int length;
      in >> c_init >> length;
      std::cout << "gold " << bit_string(kpd::gold_sequence(c_init, length)) << "\n";
    } else if (command == "recover") {
      int k, e;
      in >> k >> e;
      kpd::Recovered recovered = kpd::rate_recover(k, read_values(in, e));
      std::cout << "recover " << recovered.n << " " << bit_string(recovered.frozen);
      for (int llr : recovered.llrs) std::cout << " " << llr;
      std::cout << "\n";
    } else if (command == "scl" || command == "fscl") {
      int n, k;
      std::string frozen_text;
      in >> n >> k >> frozen_text;
      std::vector<uint8_t> frozen;
      for (char bit : frozen_text) frozen.push_back(bit == '1');
      std::vector<int> llrs = read_values(in, n);
      auto paths = command == "fscl" ? kpd::fsscl_decode(n, llrs, frozen, k) : kpd::scl_decode(n, llrs, frozen, k);
      std::cout << command;
      for (const kpd::Path& path : paths) std::cout << " " << path.metric << " " << bit_string(path.bits);
      std::cout << "\n";
    } else if (command == "nodes") {
      std::string frozen_text;
      in >> frozen_text;
      std::vector<uint8_t> frozen;
      for (char bit : frozen_text) frozen.push_back(bit == '1');
      std::cout << "nodes";
      for (const kpd::Node& node : kpd::fsscl_nodes(frozen))
        std::cout << " " << static_cast<int>(node.kind) << " " << node.start << " " << node.size;
      std::cout << "\n";
    } else if (command == "dci" || command == "fdci") {
      run_dci(in, command == "fdci");
    } else if (!command.empty()) {
      std::cout << "error unknown command " << command << "\n";
    }
    std::cout.flush();
  }
  return 0;
}
