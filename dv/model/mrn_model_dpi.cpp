// =============================================================================
// mrn_model_dpi.cpp
// DPI-C entry points of the transaction model
// =============================================================================

#include <cstring>
#include <vector>

#include "mrn_model.h"
#include "svdpi.h"

using namespace mrn_model;

namespace {

// -----------------------------------------------------------------------------
// Bit packing of the interface specification, section 9
// -----------------------------------------------------------------------------
std::vector<uint8_t> unpack_bits(const unsigned char* bytes, int count) {
  std::vector<uint8_t> bits(count);
  for (int i = 0; i < count; i++) bits[i] = (bytes[i / 8] >> (i % 8)) & 1u;
  return bits;
}

void pack_bits(const std::vector<uint8_t>& bits, unsigned char* bytes, int byte_count) {
  std::memset(bytes, 0, byte_count);
  for (size_t i = 0; i < bits.size(); i++) {
    if (bits[i]) bytes[i / 8] |= static_cast<unsigned char>(1u << (i % 8));
  }
}

std::vector<int> signed_bytes(const char* bytes, int count) {
  std::vector<int> values(count);
  for (int i = 0; i < count; i++) values[i] = static_cast<signed char>(bytes[i]);
  return values;
}

}  // namespace

extern "C" {

// -----------------------------------------------------------------------------
// Limits
// -----------------------------------------------------------------------------
int mrn_model_code_check(int op, int a_len, int e_len) {
  if (!code_limits_ok(op, a_len, e_len)) return 0;
  return construct(op, a_len, e_len, 0, 1).valid ? 1 : 0;
}

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------
void mrn_model_encode(int op, int a_len, int e_len, int rnti, const unsigned char* payload,
                      unsigned char* codeword) {
  std::memset(codeword, 0, 1024);
  Code code = construct(op, a_len, e_len, 0, 1);
  if (!code.valid) return;
  EncodeTrace trace = encode(code, unpack_bits(payload, a_len), rnti);
  pack_bits(trace.f, codeword, 1024);
}

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------
int mrn_model_decode_mother(int op, int a_len, int e_len, int rnti, int list_log2, int pe_per_path,
                            const char* mother, int* metric, unsigned char* payload) {
  std::memset(payload, 0, 1024);
  *metric = 0;
  Code code = construct(op, a_len, e_len, list_log2, pe_per_path);
  if (!code.valid) return kBadDesc;
  DecodeResult result = decode(code, signed_bytes(mother, code.n), rnti);
  *metric = result.metric;
  pack_bits(result.payload, payload, 1024);
  return result.status;
}

int mrn_model_decode(int op, int a_len, int e_len, int rnti, int list_log2, int pe_per_path,
                     int llr_shift, const char* llr, int comb_mode, const char* comb_in,
                     char* comb_out, int* metric, unsigned char* payload) {
  std::memset(comb_out, 0, 1024);
  std::memset(payload, 0, 1024);
  *metric = 0;
  Code code = construct(op, a_len, e_len, list_log2, pe_per_path);
  if (!code.valid) return kBadDesc;

  std::vector<int> mother = rate_recover(code, signed_bytes(llr, e_len), llr_shift);
  if (comb_mode != 0) {
    std::vector<int> stored(code.n, 0);
    if (comb_mode == 2) stored = signed_bytes(comb_in, code.n);
    mother = combine(stored, mother);
    for (int i = 0; i < code.n; i++) comb_out[i] = static_cast<char>(mother[i]);
  }

  DecodeResult result = decode(code, mother, rnti);
  *metric = result.metric;
  pack_bits(result.payload, payload, 1024);
  return result.status;
}

// Survivors of a decode without combining. Slot arrays hold L entries, and
// last_fork is the first u index of the node of the last fork step (-1 at L = 1).
int mrn_model_decode_list(int op, int a_len, int e_len, int rnti, int list_log2, int pe_per_path,
                          int llr_shift, const char* llr, int* slots, int* winner, int* metric,
                          int* metrics, int* fork_metrics, unsigned char* passes, int* last_fork,
                          unsigned char* payload) {
  std::memset(metrics, 0, sizeof(int) * 8);
  std::memset(fork_metrics, 0, sizeof(int) * 8);
  std::memset(passes, 0, 8);
  std::memset(payload, 0, 1024);
  *slots = 0;
  *winner = 0;
  *metric = 0;
  *last_fork = -1;
  Code code = construct(op, a_len, e_len, list_log2, pe_per_path);
  if (!code.valid) return kBadDesc;

  DecodeResult result = decode(code, rate_recover(code, signed_bytes(llr, e_len), llr_shift), rnti);
  *slots = static_cast<int>(result.metrics.size());
  *winner = result.winner;
  *metric = result.metric;
  *last_fork = result.last_fork;
  for (int slot = 0; slot < *slots && slot < 8; slot++) {
    metrics[slot] = result.metrics[slot];
    passes[slot] = result.passes[slot];
    if (slot < static_cast<int>(result.fork_metrics.size())) fork_metrics[slot] = result.fork_metrics[slot];
  }
  pack_bits(result.payload, payload, 1024);
  return result.status;
}

// -----------------------------------------------------------------------------
// Construction tables and rate recovery
// -----------------------------------------------------------------------------
void mrn_model_construct(int op, int a_len, int e_len, int list_log2, int pe_per_path, int* n_log,
                         int* k_len, int* rm_mode, int* n_pc, int* n_pc_wm, unsigned char* frozen,
                         unsigned char* pc, unsigned char* node, int* crc_col, int* ilv) {
  std::memset(frozen, 0, 1024);
  std::memset(pc, 0, 1024);
  std::memset(node, 0, 2048);
  std::memset(crc_col, 0, sizeof(int) * 1025);
  std::memset(ilv, 0, sizeof(int) * 164);
  *n_log = 0;
  *k_len = 0;
  *rm_mode = 0;
  *n_pc = 0;
  *n_pc_wm = 0;

  Code code = construct(op, a_len, e_len, list_log2, pe_per_path);
  if (!code.valid) return;
  *n_log = code.n_log;
  *k_len = code.k;
  *rm_mode = code.rm_mode;
  *n_pc = code.n_pc;
  *n_pc_wm = code.n_pc_wm;
  for (int i = 0; i < code.n; i++) {
    frozen[i] = code.frozen[i];
    pc[i] = code.pc[i];
  }
  for (int i = 0; i < 2 * code.n; i++) node[i] = code.node[i];
  if (code.family == kDci) {
    for (int i = 0; i <= code.k; i++) crc_col[i] = static_cast<int>(code.crc_col[i]);
  }
  if (code.in_ilv) {
    for (int i = 0; i < code.k; i++) ilv[i] = code.ilv[i];
  }
}

void mrn_model_rate_recover(int op, int a_len, int e_len, int llr_shift, const char* llr, char* mother) {
  std::memset(mother, 0, 1024);
  Code code = construct(op, a_len, e_len, 0, 1);
  if (!code.valid) return;
  std::vector<int> values = rate_recover(code, signed_bytes(llr, e_len), llr_shift);
  for (int i = 0; i < code.n; i++) mother[i] = static_cast<char>(values[i]);
}

}  // extern "C"
