// =============================================================================
// mrn_model_cli.cpp
// Line-oriented front end of the model for scripts
// =============================================================================

#include <cstdio>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "mrn_model.h"

using namespace mrn_model;

namespace {

// -----------------------------------------------------------------------------
// Field formats: bit strings of 0 and 1, integer lists joined by commas
// -----------------------------------------------------------------------------
std::vector<uint8_t> parse_bits(const std::string& text) {
  std::vector<uint8_t> bits;
  for (char ch : text) bits.push_back(ch == '1' ? 1 : 0);
  return bits;
}

std::vector<int> parse_ints(const std::string& text) {
  std::vector<int> values;
  if (text == "-") return values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) values.push_back(std::stoi(item));
  return values;
}

std::string bits_text(const std::vector<uint8_t>& bits) {
  std::string text;
  for (uint8_t bit : bits) text.push_back(bit ? '1' : '0');
  return text.empty() ? "-" : text;
}

template <typename T>
std::string ints_text(const std::vector<T>& values) {
  std::string text;
  for (size_t i = 0; i < values.size(); i++) {
    if (i) text.push_back(',');
    text += std::to_string(values[i]);
  }
  return text.empty() ? "-" : text;
}

std::string header_text(const Code& code) {
  std::ostringstream out;
  out << "n_log=" << code.n_log << " k=" << code.k << " mode=" << code.rm_mode << " n_pc=" << code.n_pc
      << " n_pc_wm=" << code.n_pc_wm;
  return out.str();
}

// -----------------------------------------------------------------------------
// Commands
// -----------------------------------------------------------------------------
std::string run(const std::string& line) {
  std::istringstream in(line);
  std::string command;
  in >> command;
  int op = 0;
  int a = 0;
  int e = 0;
  in >> op >> a >> e;

  if (command == "check") {
    return code_limits_ok(op, a, e) && construct(op, a, e, 0, 1).valid ? "1" : "0";
  }

  if (command == "construct") {
    int list_log2 = 0;
    int pe_per_path = 0;
    in >> list_log2 >> pe_per_path;
    Code code = construct(op, a, e, list_log2, pe_per_path);
    if (!code.valid) return "invalid";
    std::vector<int> node(code.node.begin(), code.node.begin() + 2 * code.n);
    std::ostringstream out;
    out << header_text(code) << " frozen=" << bits_text(code.frozen) << " pc=" << bits_text(code.pc)
        << " node=" << ints_text(node) << " crc=" << ints_text(code.crc_col) << " ilv=" << ints_text(code.ilv);
    return out.str();
  }

  if (command == "encode") {
    int rnti = 0;
    std::string payload;
    in >> rnti >> payload;
    Code code = construct(op, a, e, 0, 1);
    if (!code.valid) return "invalid";
    EncodeTrace trace = encode(code, parse_bits(payload), rnti);
    std::ostringstream out;
    out << header_text(code) << " c=" << bits_text(trace.c) << " c_ilv=" << bits_text(trace.c_ilv)
        << " u=" << bits_text(trace.u) << " d=" << bits_text(trace.d) << " y=" << bits_text(trace.y)
        << " e=" << bits_text(trace.e) << " f=" << bits_text(trace.f);
    return out.str();
  }

  if (command == "rrec") {
    int shift = 0;
    std::string llr;
    in >> shift >> llr;
    Code code = construct(op, a, e, 0, 1);
    if (!code.valid) return "invalid";
    return ints_text(rate_recover(code, parse_ints(llr), shift));
  }

  if (command == "decode" || command == "mother") {
    int rnti = 0;
    int list_log2 = 0;
    int pe_per_path = 0;
    in >> rnti >> list_log2 >> pe_per_path;
    Code code = construct(op, a, e, list_log2, pe_per_path);

    std::vector<int> mother;
    std::vector<int> comb_out;
    if (command == "decode") {
      int shift = 0;
      int comb_mode = 0;
      std::string llr;
      std::string comb_in;
      in >> shift >> comb_mode >> llr >> comb_in;
      if (!code.valid) return "invalid";
      mother = rate_recover(code, parse_ints(llr), shift);
      if (comb_mode != 0) {
        std::vector<int> stored(code.n, 0);
        if (comb_mode == 2) stored = parse_ints(comb_in);
        mother = combine(stored, mother);
        comb_out = mother;
      }
    } else {
      std::string values;
      in >> values;
      if (!code.valid) return "invalid";
      mother = parse_ints(values);
    }

    DecodeResult result = decode(code, mother, rnti);
    std::ostringstream out;
    out << "status=" << result.status << " metric=" << result.metric << " winner=" << result.winner
        << " payload=" << bits_text(result.payload) << " u=" << bits_text(result.u)
        << " metrics=" << ints_text(result.metrics) << " passes=" << ints_text(result.passes)
        << " fork_metrics=" << ints_text(result.fork_metrics) << " last_fork=" << result.last_fork
        << " comb=" << ints_text(comb_out);
    return out.str();
  }

  return "error unknown command";
}

}  // namespace

int main() {
  std::ios::sync_with_stdio(false);
  std::string line;
  while (std::getline(std::cin, line)) {
    if (line.empty()) continue;
    std::cout << run(line) << '\n';
    std::cout.flush();
  }
  return 0;
}
