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

// -----------------------------------------------------------------------------
// Register block state of the one simulated block
// -----------------------------------------------------------------------------
ContextStore context_store;

// Register addresses of the interface specification, section 5
constexpr int kRegId          = 0x000;
constexpr int kRegEccInject   = 0x018;
constexpr int kRegEccCount    = 0x01C;
constexpr int kRegVersion     = 0x038;
constexpr int kRegScrubPeriod = 0x060;
constexpr int kRegScrubCount  = 0x064;
constexpr int kRegUpsetStatus = 0x068;
constexpr int kRegStatUpset   = 0xC4C;
constexpr int kQueueBase      = 0x400;
constexpr int kQueueStride    = 0x040;
constexpr int kQueueActiveCtx = 0x20;
constexpr int kQueueGen       = 0x24;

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

// -----------------------------------------------------------------------------
// Register block
// -----------------------------------------------------------------------------
// Returns 0 when the queue count names no build.
int mrn_model_csr_reset(int queues) {
  Build build;
  if (!build_of(queues, &build)) return 0;
  context_store.reset(build);
  return 1;
}

int mrn_model_csr_id(int queues) {
  Build build;
  return build_of(queues, &build) ? static_cast<int>(id_of(build)) : 0;
}

int mrn_model_csr_version() { return static_cast<int>(kVersion); }

void mrn_model_csr_commit(int queue, int ctx, int cycle) {
  context_store.commit(queue, static_cast<uint16_t>(ctx), cycle);
}

void mrn_model_csr_inject(int mask, int cycle) {
  context_store.inject(static_cast<uint32_t>(mask), cycle);
}

void mrn_model_csr_period(int period, int cycle) { context_store.set_period(period, cycle); }

void mrn_model_csr_scrub_clear(int cycle) { context_store.clear_scrub_count(cycle); }

void mrn_model_csr_ecc_clear(int cycle) { context_store.clear_ecc_count(cycle); }

void mrn_model_csr_doorbell_refused(int cycle) { context_store.doorbell_refused(cycle); }

void mrn_model_csr_upset(int cycle) { context_store.upset(cycle); }

void mrn_model_csr_upset_ack(int cycle) { context_store.upset_ack(cycle); }

void mrn_model_csr_stat_clear(int mask, int cycle) {
  if (mask & 0x8) context_store.stat_clear(cycle);
}

int mrn_model_csr_capture(int queue, int cycle, int* ctx) {
  uint16_t data = 0;
  int outcome = context_store.capture(queue, cycle, &data);
  *ctx = data;
  return outcome;
}

// Value of a register read whose access completes in the given cycle. Returns
// 0 for a register the model does not predict, and for ACTIVE_CTX of a word
// with an uncorrectable error.
int mrn_model_csr_read(int addr, int cycle, int* value) {
  const Build& build = context_store.build();
  *value = 0;
  if (build.queues == 0) return 0;
  if (addr == kRegId) {
    *value = static_cast<int>(id_of(build));
    return 1;
  }
  if (addr == kRegVersion) {
    *value = static_cast<int>(kVersion);
    return 1;
  }

  // statistics sample in the cycle before the access completes
  if (addr == kRegStatUpset) {
    *value = static_cast<int>(context_store.at(cycle - 1).stat_upset);
    return 1;
  }

  ContextStore::View view = context_store.at(cycle);
  switch (addr) {
    case kRegEccInject:
      *value = static_cast<int>(view.inject);
      return 1;
    case kRegEccCount:
      *value = static_cast<int>(view.ecc_single | (view.ecc_double << 16));
      return 1;
    case kRegScrubPeriod:
      *value = view.period;
      return 1;
    case kRegScrubCount:
      *value = static_cast<int>(view.scrub_single | (view.scrub_double << 16));
      return 1;
    case kRegUpsetStatus:
      *value = view.upset_status ? 1 : 0;
      return 1;
    default:
      break;
  }
  if (addr < kQueueBase || addr >= kQueueBase + kQueueStride * build.queues) return 0;
  int queue = (addr - kQueueBase) / kQueueStride;
  int offset = (addr - kQueueBase) % kQueueStride;
  if (offset == kQueueGen) {
    *value = view.gen[queue];
    return 1;
  }
  if (offset == kQueueActiveCtx && ctx_error(view.word[queue].flips) <= kSingleError) {
    *value = view.word[queue].data;
    return 1;
  }
  return 0;
}

// Scrubber reports whose SCRUB entry was offered in the given cycle or
// earlier. Gives the queue and read cycle of report index, and returns the count.
int mrn_model_csr_report(int cycle, int index, int* queue, int* read_cycle) {
  ContextStore::View view = context_store.at(cycle);
  std::vector<ScrubReport> offered;
  for (const ScrubReport& report : view.reports)
    if (report.read_cycle + 2 <= cycle) offered.push_back(report);
  *queue = 0;
  *read_cycle = 0;
  if (index >= 0 && index < static_cast<int>(offered.size())) {
    *queue = offered[index].queue;
    *read_cycle = static_cast<int>(offered[index].read_cycle);
  }
  return static_cast<int>(offered.size());
}

// Cycle of the first scrubber read of the queue in the given cycle or later,
// with the walk as it stands at the start of that cycle, or -1 when it is stopped.
int mrn_model_csr_next_read(int queue, int cycle) {
  ContextStore::View view = context_store.at(cycle);
  const Build& build = context_store.build();
  if (view.period <= 0 || view.next_read < 0 || build.queues == 0) return -1;
  long read = view.next_read;
  int read_queue = view.next_queue;
  for (int step = 0; step < build.queues + 1; step++) {
    if (read >= cycle && read_queue == queue) return static_cast<int>(read);
    read += view.period;
    read_queue = (read_queue + 1) % build.queues;
  }
  return -1;
}

}  // extern "C"
