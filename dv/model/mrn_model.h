// =============================================================================
// mrn_model.h
// Bit-true transaction model of maroon-scl
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace mrn_model {

// -----------------------------------------------------------------------------
// Encodings shared with the RTL packages
// -----------------------------------------------------------------------------
enum Op { kEncDci = 1, kEncBch = 2, kEncUci = 3, kDecUci = 9, kDecDci = 10 };
enum Status { kOk = 0, kCrcFail = 1, kAborted = 2, kBadDesc = 3, kAxiErr = 4 };
enum RateMode { kRepeat = 0, kPuncture = 1, kShorten = 2 };
enum NodeType { kOther = 0, kRate0 = 1, kRate1 = 2, kRep = 3, kSpc = 4 };
enum CodeFamily { kDci, kBch, kUci, kNone };

constexpr int kMaxN       = 1024;
constexpr int kMaxE       = 8192;
constexpr int kMetricMax  = 65535;

CodeFamily family_of(int op);

// -----------------------------------------------------------------------------
// Code construction of one job
// -----------------------------------------------------------------------------
struct Code {
  bool valid = false;
  CodeFamily family = kNone;
  int a = 0;
  int e = 0;
  int k = 0;
  int crc_len = 0;
  int n_log = 0;
  int n = 0;
  int rm_mode = kRepeat;
  int n_pc = 0;
  int n_pc_wm = 0;
  bool in_ilv = false;
  bool ch_ilv = false;
  int list_log2 = 0;
  int pe_per_path = 0;
  std::vector<uint8_t> frozen;    // per u index
  std::vector<uint8_t> pc;        // per u index
  std::vector<int> info_pos;      // u indexes of the K data bits, ascending
  std::vector<int> ilv;           // interleaved bit k comes from bit ilv[k]
  std::vector<uint8_t> node;      // node type per heap id, 2N entries
  std::vector<uint32_t> crc_col;  // K columns in decoding order, then initial
};

bool code_limits_ok(int op, int a, int e);
Code construct(int op, int a, int e, int list_log2, int pe_per_path);

// -----------------------------------------------------------------------------
// Building blocks
// -----------------------------------------------------------------------------
int subblock_index(int j, int n);
std::vector<int> channel_interleaver(int e);
uint32_t crc_register(const std::vector<uint8_t>& bits, int crc_len);
std::vector<uint8_t> crc_attach(const Code& code, const std::vector<uint8_t>& payload, int rnti);
bool crc_passes(const Code& code, const std::vector<uint8_t>& c_bits, int rnti);
void polar_transform(std::vector<uint8_t>& bits);

// -----------------------------------------------------------------------------
// Encoder with every intermediate sequence kept
// -----------------------------------------------------------------------------
struct EncodeTrace {
  std::vector<uint8_t> c;      // payload and CRC
  std::vector<uint8_t> c_ilv;  // after the input interleaver
  std::vector<uint8_t> u;      // mother-code input with PC bits
  std::vector<uint8_t> d;      // after G_N
  std::vector<uint8_t> y;      // after the subblock interleaver
  std::vector<uint8_t> e;      // after bit selection
  std::vector<uint8_t> f;      // transmitted order
};

EncodeTrace encode(const Code& code, const std::vector<uint8_t>& payload, int rnti);

// -----------------------------------------------------------------------------
// Rate recovery, combining and decoding
// -----------------------------------------------------------------------------
std::vector<int> rate_recover(const Code& code, const std::vector<int>& llr, int llr_shift);
std::vector<int> combine(const std::vector<int>& stored, const std::vector<int>& recovered);

struct DecodeResult {
  int status = kCrcFail;
  int metric = 0;
  int winner = 0;
  std::vector<uint8_t> payload;  // A bits
  std::vector<uint8_t> u;        // winner's u vector
  std::vector<int> metrics;      // final metric per slot
  std::vector<uint8_t> passes;   // final CRC result per slot
  std::vector<int> fork_metrics; // metric per slot right after the last fork
  int last_fork = -1;            // first u index of the node of the last fork
  int forks = 0;
};

DecodeResult decode(const Code& code, const std::vector<int>& mother, int rnti);

}  // namespace mrn_model
