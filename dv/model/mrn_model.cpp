// =============================================================================
// mrn_model.cpp
// Construction, encoder, rate recovery and list decoder
// =============================================================================

#include "mrn_model.h"

#include <algorithm>
#include <cstdlib>

#include "mrn_model_tables.h"

namespace mrn_model {

namespace {

// -----------------------------------------------------------------------------
// Small helpers
// -----------------------------------------------------------------------------
int ceil_log2(int value) {
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
}

int ceil_div(int numerator, int denominator) {
  return (numerator + denominator - 1) / denominator;
}

int popcount(int value) {
  int count = 0;
  for (; value != 0; value >>= 1) count += value & 1;
  return count;
}

int sat(int value, int low, int high) {
  return std::min(high, std::max(low, value));
}

int sat8(int value) { return sat(value, -127, 127); }

int hard(int llr) { return llr < 0 ? 1 : 0; }

uint32_t add_metric(uint32_t metric, long penalty) {
  long sum = static_cast<long>(metric) + penalty;
  return static_cast<uint32_t>(std::min<long>(sum, kMetricMax));
}

const int kSubblockPattern[32] = {0,  1,  2,  4,  3,  5,  6,  7,  8,  16, 9,
                                  17, 10, 18, 11, 19, 12, 20, 13, 21, 14, 22,
                                  15, 23, 24, 25, 26, 28, 27, 29, 30, 31};

// CRC polynomials without the leading term
uint32_t crc_poly(int crc_len) {
  switch (crc_len) {
    case 6:  return 0x21;
    case 11: return 0x621;
    default: return 0xB2B117;
  }
}

int crc_len_of(CodeFamily family, int a) {
  if (family == kUci) return a <= 19 ? 6 : 11;
  return 24;
}

}  // namespace

CodeFamily family_of(int op) {
  switch (op) {
    case kEncDci:
    case kDecDci: return kDci;
    case kEncBch: return kBch;
    case kEncUci:
    case kDecUci: return kUci;
    default:      return kNone;
  }
}

// -----------------------------------------------------------------------------
// Limits of the operations
// -----------------------------------------------------------------------------
bool code_limits_ok(int op, int a, int e) {
  CodeFamily family = family_of(op);
  if (family == kNone) return false;
  if (family == kBch) return a == 32 && e == 864;

  int k = a + crc_len_of(family, a);
  if (family == kDci) return a >= 12 && a <= 140 && e >= k && e <= kMaxE;

  int n_pc = a <= 19 ? 3 : 0;
  if (a < 12 || a > 1012) return false;
  if (e >= 1088 && a >= 360) return false;
  return e >= k + n_pc && e <= kMaxE;
}

// -----------------------------------------------------------------------------
// Subblock interleaver pattern J and channel interleaver
// -----------------------------------------------------------------------------
int subblock_index(int j, int n) {
  int group = n / 32;
  return kSubblockPattern[j / group] * group + j % group;
}

// Returns the source index e_k of every transmitted bit f_k
std::vector<int> channel_interleaver(int e) {
  int side = 0;
  while (side * (side + 1) / 2 < e) side++;

  std::vector<int> cell(side * side, -1);
  int k = 0;
  for (int row = 0; row < side; row++) {
    for (int col = 0; col < side - row; col++) {
      if (k < e) cell[row * side + col] = k;
      k++;
    }
  }

  std::vector<int> order;
  order.reserve(e);
  for (int col = 0; col < side; col++) {
    for (int row = 0; row < side - col; row++) {
      if (cell[row * side + col] >= 0) order.push_back(cell[row * side + col]);
    }
  }
  return order;
}

// -----------------------------------------------------------------------------
// CRC
// -----------------------------------------------------------------------------
uint32_t crc_register(const std::vector<uint8_t>& bits, int crc_len) {
  uint32_t poly = crc_poly(crc_len);
  uint32_t mask = (1u << crc_len) - 1;
  uint32_t reg = 0;
  for (uint8_t bit : bits) {
    uint32_t feedback = ((reg >> (crc_len - 1)) & 1u) ^ (bit & 1u);
    reg = (reg << 1) & mask;
    if (feedback) reg ^= poly;
  }
  return reg;
}

namespace {

std::vector<uint8_t> crc_message(const Code& code, const std::vector<uint8_t>& payload) {
  std::vector<uint8_t> message;
  if (code.family == kDci) message.assign(24, 1);
  message.insert(message.end(), payload.begin(), payload.begin() + code.a);
  return message;
}

uint32_t crc_mask(const Code& code, int rnti) {
  return code.family == kDci ? static_cast<uint32_t>(rnti & 0xFFFF) : 0u;
}

}  // namespace

std::vector<uint8_t> crc_attach(const Code& code, const std::vector<uint8_t>& payload, int rnti) {
  uint32_t reg = crc_register(crc_message(code, payload), code.crc_len) ^ crc_mask(code, rnti);
  std::vector<uint8_t> c(payload.begin(), payload.begin() + code.a);
  for (int i = 0; i < code.crc_len; i++) c.push_back((reg >> (code.crc_len - 1 - i)) & 1u);
  return c;
}

bool crc_passes(const Code& code, const std::vector<uint8_t>& c_bits, int rnti) {
  uint32_t reg = crc_register(crc_message(code, c_bits), code.crc_len) ^ crc_mask(code, rnti);
  for (int i = 0; i < code.crc_len; i++) {
    if (((reg >> (code.crc_len - 1 - i)) & 1u) != c_bits[code.a + i]) return false;
  }
  return true;
}

// -----------------------------------------------------------------------------
// Polar transform, x = u G_N, its own inverse
// -----------------------------------------------------------------------------
void polar_transform(std::vector<uint8_t>& bits) {
  int size = static_cast<int>(bits.size());
  for (int half = 1; half < size; half <<= 1) {
    for (int base = 0; base < size; base += 2 * half) {
      for (int i = base; i < base + half; i++) bits[i] ^= bits[i + half];
    }
  }
}

// -----------------------------------------------------------------------------
// Code construction
// -----------------------------------------------------------------------------
namespace {

void build_node_map(Code& code) {
  int n = code.n;
  int list_size = 1 << code.list_log2;
  code.node.assign(2 * kMaxN, kOther);

  for (int id = 1; id < n; id++) {
    int depth = 0;
    while ((2 << depth) <= id) depth++;
    int size = n >> depth;
    int base = (id - (1 << depth)) * size;

    int frozen = 0;
    int pc = 0;
    for (int i = base; i < base + size; i++) {
      frozen += code.frozen[i];
      pc += code.pc[i];
    }
    int info = size - frozen - pc;

    NodeType type = kOther;
    if (pc > 0) {
      type = kOther;
    } else if (frozen == size) {
      type = kRate0;
    } else if (size <= code.pe_per_path) {
      bool last_info = !code.frozen[base + size - 1];
      bool first_frozen = code.frozen[base];
      // A two-leaf node of one frozen and one information leaf is both a
      // repetition and a single-parity-check node. It is marked repetition.
      if (frozen == size - 1 && last_info) {
        type = kRep;
      } else if (list_size > 1 && info == size) {
        type = kRate1;
      } else if (list_size > 1 && frozen == 1 && first_frozen) {
        type = kSpc;
      }
    }
    code.node[id] = static_cast<uint8_t>(type);
  }
}

void build_crc_columns(Code& code) {
  code.crc_col.assign(code.k + 1, 0);
  if (code.family != kDci) return;

  std::vector<uint32_t> natural(code.k, 0);
  for (int j = 0; j < code.a; j++) {
    std::vector<uint8_t> single(code.a, 0);
    single[j] = 1;
    natural[j] = crc_register(single, 24);
  }
  for (int i = 0; i < 24; i++) natural[code.a + i] = 1u << (23 - i);

  for (int k = 0; k < code.k; k++) code.crc_col[k] = natural[code.ilv[k]];

  std::vector<uint8_t> ones(24 + code.a, 0);
  std::fill(ones.begin(), ones.begin() + 24, 1);
  code.crc_col[code.k] = crc_register(ones, 24);
}

}  // namespace

Code construct(int op, int a, int e, int list_log2, int pe_per_path) {
  Code code;
  code.family = family_of(op);
  code.a = a;
  code.e = e;
  code.list_log2 = list_log2;
  code.pe_per_path = pe_per_path;
  if (!code_limits_ok(op, a, e)) return code;

  code.crc_len = crc_len_of(code.family, a);
  code.k = a + code.crc_len;
  code.in_ilv = code.family != kUci;
  code.ch_ilv = code.family == kUci;
  int n_max = code.family == kUci ? 10 : 9;

  // Mother code length
  int k = code.k;
  int e_log = ceil_log2(e);
  int n1 = e_log;
  if (8 * e <= 9 * (1 << (e_log - 1)) && 16 * k < 9 * e) n1 = e_log - 1;
  int n2 = ceil_log2(8 * k);
  code.n_log = std::max(std::min(std::min(n1, n2), n_max), 5);
  code.n = 1 << code.n_log;
  int n = code.n;

  // Rate matching mode
  if (e >= n) {
    code.rm_mode = kRepeat;
  } else if (16 * k <= 7 * e) {
    code.rm_mode = kPuncture;
  } else {
    code.rm_mode = kShorten;
  }

  // Parity-check bits
  if (code.family == kUci && a <= 19) {
    code.n_pc = 3;
    code.n_pc_wm = (e - k + 3 > 192) ? 1 : 0;
  }

  // Pre-frozen set
  std::vector<uint8_t> pre_frozen(n, 0);
  if (code.rm_mode == kPuncture) {
    for (int j = 0; j < n - e; j++) pre_frozen[subblock_index(j, n)] = 1;
    int limit = (4 * e >= 3 * n) ? ceil_div(3 * n - 2 * e, 4) : ceil_div(9 * n - 4 * e, 16);
    for (int i = 0; i < limit; i++) pre_frozen[i] = 1;
  } else if (code.rm_mode == kShorten) {
    for (int j = e; j < n; j++) pre_frozen[subblock_index(j, n)] = 1;
  }

  // Information and PC set, most reliable first
  std::vector<int> chosen;
  for (int r = kMaxN - 1; r >= 0 && static_cast<int>(chosen.size()) < k + code.n_pc; r--) {
    int index = kReliability[r];
    if (index < n && !pre_frozen[index]) chosen.push_back(index);
  }
  if (static_cast<int>(chosen.size()) < k + code.n_pc) return code;

  code.frozen.assign(n, 1);
  code.pc.assign(n, 0);
  for (int index : chosen) code.frozen[index] = 0;

  int plain_pc = code.n_pc - code.n_pc_wm;
  for (int i = 0; i < plain_pc; i++) code.pc[chosen[chosen.size() - 1 - i]] = 1;
  if (code.n_pc_wm > 0) {
    int best = -1;
    for (int i = 0; i < k; i++) {
      if (best < 0 || popcount(chosen[i]) < popcount(best)) best = chosen[i];
    }
    code.pc[best] = 1;
  }

  for (int i = 0; i < n; i++) {
    if (!code.frozen[i] && !code.pc[i]) code.info_pos.push_back(i);
  }

  // Input interleaver
  code.ilv.resize(k);
  if (code.in_ilv) {
    int index = 0;
    for (int entry : kInterleaverMax) {
      if (entry >= 164 - k) code.ilv[index++] = entry - (164 - k);
    }
  } else {
    for (int i = 0; i < k; i++) code.ilv[i] = i;
  }

  build_node_map(code);
  build_crc_columns(code);
  code.valid = true;
  return code;
}

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------
EncodeTrace encode(const Code& code, const std::vector<uint8_t>& payload, int rnti) {
  EncodeTrace trace;
  int n = code.n;

  trace.c = crc_attach(code, payload, rnti);

  trace.c_ilv.resize(code.k);
  for (int i = 0; i < code.k; i++) trace.c_ilv[i] = trace.c[code.ilv[i]];

  // Data and PC bits with the cyclic parity register
  trace.u.assign(n, 0);
  uint8_t reg[5] = {0, 0, 0, 0, 0};
  int next = 0;
  for (int i = 0; i < n; i++) {
    uint8_t first = reg[0];
    reg[0] = reg[1];
    reg[1] = reg[2];
    reg[2] = reg[3];
    reg[3] = reg[4];
    reg[4] = first;
    if (code.frozen[i]) continue;
    if (code.pc[i]) {
      trace.u[i] = reg[0];
    } else {
      trace.u[i] = trace.c_ilv[next++];
      reg[0] ^= trace.u[i];
    }
  }

  trace.d = trace.u;
  polar_transform(trace.d);

  trace.y.resize(n);
  for (int j = 0; j < n; j++) trace.y[j] = trace.d[subblock_index(j, n)];

  trace.e.resize(code.e);
  for (int i = 0; i < code.e; i++) {
    if (code.rm_mode == kRepeat) {
      trace.e[i] = trace.y[i % n];
    } else if (code.rm_mode == kPuncture) {
      trace.e[i] = trace.y[i + n - code.e];
    } else {
      trace.e[i] = trace.y[i];
    }
  }

  if (code.ch_ilv) {
    std::vector<int> order = channel_interleaver(code.e);
    trace.f.resize(code.e);
    for (int i = 0; i < code.e; i++) trace.f[i] = trace.e[order[i]];
  } else {
    trace.f = trace.e;
  }
  return trace;
}

// -----------------------------------------------------------------------------
// Rate recovery and combining
// -----------------------------------------------------------------------------
std::vector<int> rate_recover(const Code& code, const std::vector<int>& llr, int llr_shift) {
  int n = code.n;
  int e = code.e;

  std::vector<int> scaled(e);
  for (int i = 0; i < e; i++) scaled[i] = sat(llr[i] >> llr_shift, -32, 31);

  std::vector<int> selected(e);
  if (code.ch_ilv) {
    std::vector<int> order = channel_interleaver(e);
    for (int i = 0; i < e; i++) selected[order[i]] = scaled[i];
  } else {
    selected = scaled;
  }

  std::vector<int> subblock(n, 0);
  if (code.rm_mode == kRepeat) {
    std::vector<long> sum(n, 0);
    for (int i = 0; i < e; i++) sum[i % n] += selected[i];
    for (int j = 0; j < n; j++) subblock[j] = static_cast<int>(std::min<long>(31, std::max<long>(-32, sum[j])));
  } else if (code.rm_mode == kPuncture) {
    for (int i = 0; i < e; i++) subblock[i + n - e] = selected[i];
  } else {
    for (int j = 0; j < n; j++) subblock[j] = j < e ? selected[j] : 31;
  }

  std::vector<int> mother(n, 0);
  for (int j = 0; j < n; j++) mother[subblock_index(j, n)] = subblock[j];
  return mother;
}

std::vector<int> combine(const std::vector<int>& stored, const std::vector<int>& recovered) {
  std::vector<int> sum(recovered.size());
  for (size_t i = 0; i < recovered.size(); i++) sum[i] = sat(stored[i] + recovered[i], -32, 31);
  return sum;
}

// -----------------------------------------------------------------------------
// List decoder
// -----------------------------------------------------------------------------
namespace {

struct Path {
  std::vector<std::vector<int>> alpha;      // node LLRs per depth
  std::vector<std::vector<uint8_t>> beta;   // node decisions per depth
  std::vector<uint8_t> u;
  uint8_t reg[5] = {0, 0, 0, 0, 0};
  uint32_t metric = 0;
  std::vector<uint8_t> work;                // special node decisions
  std::vector<int> order;                   // special node positions by reliability
};

struct Candidate {
  uint32_t metric;
  int parent;
  int bit;
};

class ListDecoder {
 public:
  ListDecoder(const Code& code, const std::vector<int>& mother)
      : code_(code), list_size_(1 << code.list_log2) {
    Path root;
    root.alpha.resize(code.n_log + 1);
    root.beta.resize(code.n_log + 1);
    for (int d = 0; d <= code.n_log; d++) {
      root.alpha[d].assign(code.n >> d, 0);
      root.beta[d].assign(code.n >> d, 0);
    }
    root.alpha[0].assign(mother.begin(), mother.begin() + code.n);
    root.u.assign(code.n, 0);
    paths_.push_back(root);
  }

  std::vector<Path>& run() {
    walk(1, 0);
    return paths_;
  }

  const std::vector<int>& fork_metrics() const { return fork_metrics_; }
  int last_fork() const { return last_fork_; }
  int forks() const { return forks_; }

 private:
  const Code& code_;
  int list_size_;
  std::vector<Path> paths_;

  // list after the latest fork step
  std::vector<int> fork_metrics_;
  int last_fork_ = -1;
  int node_base_ = 0;
  int forks_ = 0;

  // One list step: every path offers bit 0 and bit 1 at the given penalties
  template <typename Penalty, typename Apply>
  void fork(Penalty penalty, Apply apply) {
    std::vector<Candidate> candidates;
    for (int slot = 0; slot < static_cast<int>(paths_.size()); slot++) {
      for (int bit = 0; bit < 2; bit++) {
        candidates.push_back({add_metric(paths_[slot].metric, penalty(paths_[slot], bit)), slot, bit});
      }
    }
    std::sort(candidates.begin(), candidates.end(), [](const Candidate& x, const Candidate& y) {
      if (x.metric != y.metric) return x.metric < y.metric;
      if (x.parent != y.parent) return x.parent < y.parent;
      return x.bit < y.bit;
    });
    if (static_cast<int>(candidates.size()) > list_size_) candidates.resize(list_size_);

    std::vector<Path> next;
    next.reserve(candidates.size());
    for (const Candidate& candidate : candidates) {
      next.push_back(paths_[candidate.parent]);
      Path& path = next.back();
      apply(path, candidate.bit);
      path.metric = candidate.metric;
    }
    paths_.swap(next);

    fork_metrics_.clear();
    for (const Path& path : paths_) fork_metrics_.push_back(static_cast<int>(path.metric));
    last_fork_ = node_base_;
    forks_++;
  }

  // Parity register step for u index i of a path
  static void register_step(Path& path, bool info, uint8_t bit) {
    uint8_t first = path.reg[0];
    path.reg[0] = path.reg[1];
    path.reg[1] = path.reg[2];
    path.reg[2] = path.reg[3];
    path.reg[3] = path.reg[4];
    path.reg[4] = first;
    if (info) path.reg[0] ^= bit;
  }

  // Writes the node's u bits from its decisions and runs the parity register
  void finish_node(Path& path, int depth, int base) {
    int size = code_.n >> depth;
    std::vector<uint8_t> u_bits(path.beta[depth].begin(), path.beta[depth].begin() + size);
    polar_transform(u_bits);
    for (int i = 0; i < size; i++) {
      path.u[base + i] = u_bits[i];
      register_step(path, !code_.frozen[base + i], u_bits[i]);
    }
  }

  void leaf(int index) {
    int depth = code_.n_log;
    if (code_.frozen[index] || code_.pc[index]) {
      for (Path& path : paths_) {
        int a = path.alpha[depth][0];
        uint8_t bit = 0;
        if (code_.pc[index]) {
          register_step(path, false, 0);
          bit = path.reg[0];
        } else {
          register_step(path, false, 0);
        }
        if (bit != hard(a)) path.metric = add_metric(path.metric, std::abs(a));
        path.beta[depth][0] = bit;
        path.u[index] = bit;
      }
      return;
    }

    if (list_size_ == 1) {
      Path& path = paths_[0];
      uint8_t bit = static_cast<uint8_t>(hard(path.alpha[depth][0]));
      path.beta[depth][0] = bit;
      path.u[index] = bit;
      register_step(path, true, bit);
      return;
    }

    fork(
        [&](const Path& path, int bit) {
          int a = path.alpha[depth][0];
          return bit != hard(a) ? std::abs(a) : 0;
        },
        [&](Path& path, int bit) {
          path.beta[depth][0] = static_cast<uint8_t>(bit);
          path.u[index] = static_cast<uint8_t>(bit);
          register_step(path, true, static_cast<uint8_t>(bit));
        });
  }

  static long repetition_penalty(const std::vector<int>& a, int size, int bit) {
    long penalty = 0;
    for (int i = 0; i < size; i++) {
      if (hard(a[i]) != bit) penalty += std::abs(a[i]);
    }
    return penalty;
  }

  static void sort_positions(Path& path, const std::vector<int>& a, int size) {
    path.order.resize(size);
    for (int i = 0; i < size; i++) path.order[i] = i;
    std::stable_sort(path.order.begin(), path.order.end(),
                     [&](int x, int y) { return std::abs(a[x]) < std::abs(a[y]); });
  }

  void special(NodeType type, int depth, int base) {
    int size = code_.n >> depth;

    switch (type) {
      case kRate0:
        for (Path& path : paths_) {
          const std::vector<int>& a = path.alpha[depth];
          long penalty = 0;
          for (int i = 0; i < size; i++) {
            if (a[i] < 0) penalty += -a[i];
          }
          path.metric = add_metric(path.metric, penalty);
          std::fill(path.beta[depth].begin(), path.beta[depth].end(), 0);
        }
        break;

      case kRep:
        if (list_size_ == 1) {
          Path& path = paths_[0];
          std::vector<int> sum(path.alpha[depth].begin(), path.alpha[depth].begin() + size);
          for (int width = size / 2; width >= 1; width /= 2) {
            for (int i = 0; i < width; i++) sum[i] = sat8(sum[i] + sum[i + width]);
          }
          int bit = hard(sum[0]);
          path.metric = add_metric(path.metric, repetition_penalty(path.alpha[depth], size, bit));
          std::fill(path.beta[depth].begin(), path.beta[depth].end(), static_cast<uint8_t>(bit));
        } else {
          fork([&](const Path& path, int bit) { return repetition_penalty(path.alpha[depth], size, bit); },
               [&](Path& path, int bit) {
                 std::fill(path.beta[depth].begin(), path.beta[depth].end(), static_cast<uint8_t>(bit));
               });
        }
        break;

      case kRate1: {
        for (Path& path : paths_) {
          const std::vector<int>& a = path.alpha[depth];
          path.work.resize(size);
          for (int i = 0; i < size; i++) path.work[i] = static_cast<uint8_t>(hard(a[i]));
          sort_positions(path, a, size);
        }
        int steps = std::min(list_size_ - 1, size);
        for (int step = 0; step < steps; step++) {
          fork([&](const Path& path, int bit) { return bit ? std::abs(path.alpha[depth][path.order[step]]) : 0; },
               [&](Path& path, int bit) {
                 if (bit) path.work[path.order[step]] ^= 1;
               });
        }
        for (Path& path : paths_) std::copy(path.work.begin(), path.work.end(), path.beta[depth].begin());
        break;
      }

      case kSpc: {
        for (Path& path : paths_) {
          const std::vector<int>& a = path.alpha[depth];
          path.work.resize(size);
          uint8_t parity = 0;
          for (int i = 0; i < size; i++) {
            path.work[i] = static_cast<uint8_t>(hard(a[i]));
            parity ^= path.work[i];
          }
          sort_positions(path, a, size);
          if (parity) {
            path.work[path.order[0]] ^= 1;
            path.metric = add_metric(path.metric, std::abs(a[path.order[0]]));
          }
        }
        int steps = std::min(list_size_, size) - 1;
        for (int step = 1; step <= steps; step++) {
          fork(
              [&](const Path& path, int bit) -> long {
                if (!bit) return 0;
                const std::vector<int>& a = path.alpha[depth];
                int weakest = path.order[0];
                int position = path.order[step];
                bool weakest_flipped = path.work[weakest] != hard(a[weakest]);
                long weakest_change = weakest_flipped ? -std::abs(a[weakest]) : std::abs(a[weakest]);
                return std::abs(a[position]) + weakest_change;
              },
              [&](Path& path, int bit) {
                if (bit) {
                  path.work[path.order[step]] ^= 1;
                  path.work[path.order[0]] ^= 1;
                }
              });
        }
        for (Path& path : paths_) std::copy(path.work.begin(), path.work.end(), path.beta[depth].begin());
        break;
      }

      default:
        break;
    }

    for (Path& path : paths_) finish_node(path, depth, base);
  }

  void walk(int id, int depth) {
    int size = code_.n >> depth;
    int base = (id - (1 << depth)) * size;

    if (depth == code_.n_log) {
      node_base_ = base;
      leaf(base);
      return;
    }

    NodeType type = static_cast<NodeType>(code_.node[id]);
    if (type != kOther) {
      node_base_ = base;
      special(type, depth, base);
      return;
    }

    int half = size / 2;

    // Left child
    for (Path& path : paths_) {
      const std::vector<int>& a = path.alpha[depth];
      std::vector<int>& child = path.alpha[depth + 1];
      for (int i = 0; i < half; i++) {
        int magnitude = std::min(std::abs(a[i]), std::abs(a[i + half]));
        child[i] = ((a[i] < 0) != (a[i + half] < 0)) ? -magnitude : magnitude;
      }
    }
    walk(2 * id, depth + 1);

    // Right child
    for (Path& path : paths_) {
      const std::vector<int>& a = path.alpha[depth];
      std::vector<int>& child = path.alpha[depth + 1];
      std::copy(path.beta[depth + 1].begin(), path.beta[depth + 1].begin() + half, path.beta[depth].begin());
      for (int i = 0; i < half; i++) {
        child[i] = path.beta[depth][i] ? sat8(a[i + half] - a[i]) : sat8(a[i + half] + a[i]);
      }
    }
    walk(2 * id + 1, depth + 1);

    // Partial sums
    for (Path& path : paths_) {
      for (int i = 0; i < half; i++) {
        path.beta[depth][i] ^= path.beta[depth + 1][i];
        path.beta[depth][i + half] = path.beta[depth + 1][i];
      }
    }
  }
};

std::vector<uint8_t> c_bits_of(const Code& code, const std::vector<uint8_t>& u) {
  std::vector<uint8_t> c(code.k, 0);
  for (int i = 0; i < code.k; i++) c[code.ilv[i]] = u[code.info_pos[i]];
  return c;
}

}  // namespace

DecodeResult decode(const Code& code, const std::vector<int>& mother, int rnti) {
  DecodeResult result;
  ListDecoder decoder(code, mother);
  std::vector<Path>& paths = decoder.run();

  int best_pass = -1;
  int best_any = -1;
  for (int slot = 0; slot < static_cast<int>(paths.size()); slot++) {
    bool pass = crc_passes(code, c_bits_of(code, paths[slot].u), rnti);
    result.metrics.push_back(static_cast<int>(paths[slot].metric));
    result.passes.push_back(pass ? 1 : 0);
    if (best_any < 0 || paths[slot].metric < paths[best_any].metric) best_any = slot;
    if (pass && (best_pass < 0 || paths[slot].metric < paths[best_pass].metric)) best_pass = slot;
  }

  result.fork_metrics = decoder.fork_metrics();
  result.last_fork = decoder.last_fork();
  result.forks = decoder.forks();
  result.winner = best_pass >= 0 ? best_pass : best_any;
  result.status = best_pass >= 0 ? kOk : kCrcFail;
  result.metric = static_cast<int>(paths[result.winner].metric);
  result.u = paths[result.winner].u;
  std::vector<uint8_t> c = c_bits_of(code, result.u);
  result.payload.assign(c.begin(), c.begin() + code.a);
  return result;
}

}  // namespace mrn_model

namespace mrn_model {

// -----------------------------------------------------------------------------
// Builds and the ID register
// -----------------------------------------------------------------------------
bool build_of(int queues, Build* build) {
  Build large;
  large.queues = 16;
  large.engines = 2;
  large.max_list = 8;
  large.pe_per_path = 32;
  large.job_entries = 16;
  large.scrubber = true;
  large.triplicated = true;

  Build small;
  small.queues = 4;
  small.engines = 1;
  small.max_list = 4;
  small.pe_per_path = 16;
  small.job_entries = 8;
  small.scrubber = true;
  small.triplicated = false;

  if (queues == large.queues) *build = large;
  else if (queues == small.queues) *build = small;
  else return false;
  return true;
}

uint32_t id_of(const Build& build) {
  uint32_t id = static_cast<uint32_t>(build.queues) & 0xFFu;
  id |= (static_cast<uint32_t>(build.engines) & 0xFu) << 8;
  id |= (static_cast<uint32_t>(build.max_list) & 0xFu) << 12;
  id |= (static_cast<uint32_t>(build.pe_per_path) & 0xFFu) << 16;
  id |= (static_cast<uint32_t>(build.job_entries) & 0x3Fu) << 24;
  id |= (build.scrubber ? 1u : 0u) << 30;
  id |= (build.triplicated ? 1u : 0u) << 31;
  return id;
}

int ctx_error(uint32_t flips) {
  int weight = popcount(static_cast<int>(flips & ((1u << kCtxBits) - 1)));
  return weight >= kWorseError ? kWorseError : weight;
}

// -----------------------------------------------------------------------------
// Context store events
// -----------------------------------------------------------------------------
namespace {

constexpr uint32_t kCount16 = 0xFFFF;
constexpr uint32_t kCount32 = 0xFFFFFFFFu;

void count(uint32_t* counter, uint32_t limit) {
  if (*counter < limit) (*counter)++;
}

struct PendingRead {
  long cycle;
  int queue;
  ContextStore::Word word;
  bool cancelled;
};

}  // namespace

void ContextStore::reset(const Build& build) {
  build_ = build;
  order_ = 0;
  events_.clear();
}

void ContextStore::add(long cycle, Kind kind, int queue, uint32_t value) {
  Event event;
  event.cycle = cycle;
  event.kind = kind;
  event.queue = queue;
  event.value = value;
  event.order = order_++;
  events_.push_back(event);
}

void ContextStore::commit(int queue, uint16_t ctx, long access) {
  add(access + 1, kCommit, queue, ctx);
}

void ContextStore::inject(uint32_t mask, long access) {
  add(access, kInject, 0, mask & ((1u << kCtxBits) - 1));
}

void ContextStore::set_period(int period, long access) {
  add(access, kPeriod, 0, static_cast<uint32_t>(period) & 0xFFFFu);
}

void ContextStore::clear_scrub_count(long access) { add(access, kScrubClear, 0, 0); }

void ContextStore::clear_ecc_count(long access) { add(access, kEccClear, 0, 0); }

// The DOORBELL entry of a refused doorbell is offered in the cycle after its access.
void ContextStore::doorbell_refused(long access) { add(access + 1, kDoorbell, 0, 0); }

void ContextStore::upset(long cycle) {
  if (build_.triplicated) add(cycle + 2, kUpset, 0, 0);
}

void ContextStore::upset_ack(long access) { add(access + 1, kUpsetAck, 0, 0); }

void ContextStore::stat_clear(long access) { add(access, kStatClear, 0, 0); }

int ContextStore::capture(int queue, long cycle, uint16_t* ctx) {
  add(cycle, kCapture, queue, 0);
  std::vector<int> outcomes;
  View view = replay(cycle, &outcomes);
  *ctx = view.word[queue].data;
  return outcomes.empty() ? kNoError : outcomes.back();
}

// An APB read in cycle x sees the state after the end of cycle x - 1, and a
// commit that takes effect in cycle x.
ContextStore::View ContextStore::at(long cycle) const {
  View view = replay(cycle - 1, nullptr);
  for (const Event& event : events_) {
    if (event.kind != kCommit || event.cycle != cycle) continue;
    view.word[event.queue].data = static_cast<uint16_t>(event.value);
    view.word[event.queue].flips = view.inject;
    view.gen[event.queue]++;
  }
  return view;
}

// -----------------------------------------------------------------------------
// Replay of the events in cycle order
// -----------------------------------------------------------------------------
// Within a cycle the reads of the stored words come first, then at its end the
// counter clears, commits, register writes, scrubber outcomes and counts.
ContextStore::View ContextStore::replay(long until, std::vector<int>* outcomes) const {
  std::vector<Event> events = events_;
  std::stable_sort(events.begin(), events.end(), [](const Event& left, const Event& right) {
    return left.cycle != right.cycle ? left.cycle < right.cycle : left.order < right.order;
  });

  View view;
  std::vector<PendingRead> reads;
  std::vector<std::pair<long, int>> capture_counts;
  bool report_flag[16] = {};
  size_t next = 0;

  for (;;) {
    long cycle = -1;
    auto earliest = [&cycle](long candidate) {
      if (candidate >= 0 && (cycle < 0 || candidate < cycle)) cycle = candidate;
    };
    if (next < events.size()) earliest(events[next].cycle);
    earliest(view.next_read);
    for (const PendingRead& read : reads) earliest(read.cycle + 1);
    for (const auto& pending : capture_counts) earliest(pending.first);
    if (cycle < 0 || cycle > until) break;

    size_t last = next;
    while (last < events.size() && events[last].cycle == cycle) last++;

    // scrubber read and captures during the cycle
    if (view.next_read == cycle && view.period > 0) {
      reads.push_back({cycle, view.next_queue, view.word[view.next_queue], false});
      view.next_read += view.period;
      view.next_queue = (view.next_queue + 1) % build_.queues;
    }
    for (size_t i = next; i < last; i++) {
      const Event& event = events[i];
      if (event.kind != kCapture) continue;
      Word word = view.word[event.queue];
      for (size_t j = next; j < last; j++) {
        if (events[j].kind == kCommit && events[j].queue == event.queue) {
          word.data = static_cast<uint16_t>(events[j].value);
          word.flips = view.inject;
        }
      }
      int outcome = ctx_error(word.flips);
      if (outcomes != nullptr) outcomes->push_back(outcome);
      capture_counts.push_back({cycle + 1, outcome});
    }

    // counter clears
    for (size_t i = next; i < last; i++) {
      if (events[i].kind == kScrubClear) {
        view.scrub_single = 0;
        view.scrub_double = 0;
      }
      if (events[i].kind == kEccClear) {
        view.ecc_single = 0;
        view.ecc_double = 0;
      }
    }

    // commits, which cancel the scrubber reads of their word in this cycle and the last
    for (size_t i = next; i < last; i++) {
      const Event& event = events[i];
      if (event.kind != kCommit) continue;
      view.word[event.queue].data = static_cast<uint16_t>(event.value);
      view.word[event.queue].flips = view.inject;
      view.inject = 0;
      view.gen[event.queue]++;
      report_flag[event.queue] = false;
      for (PendingRead& read : reads)
        if (read.queue == event.queue && (read.cycle == cycle || read.cycle + 1 == cycle))
          read.cancelled = true;
    }

    // register writes
    for (size_t i = next; i < last; i++) {
      const Event& event = events[i];
      if (event.kind == kInject) view.inject = event.value;
      if (event.kind == kPeriod) {
        view.period = static_cast<int>(event.value);
        view.next_read = view.period > 0 ? cycle + view.period : -1;
        view.next_queue = 0;
      }
    }

    // scrubber outcomes of the reads of the last cycle
    for (auto read = reads.begin(); read != reads.end();) {
      if (read->cycle + 1 != cycle) {
        ++read;
        continue;
      }
      int outcome = ctx_error(read->word.flips);
      if (!read->cancelled && outcome == kSingleError) {
        view.word[read->queue].flips = 0;
        count(&view.scrub_single, kCount16);
      }
      if (!read->cancelled && outcome == kDoubleError && !report_flag[read->queue]) {
        bool doorbell = false;
        for (const Event& event : events)
          if (event.kind == kDoorbell && event.cycle == read->cycle + 2) doorbell = true;
        if (!doorbell) {
          view.reports.push_back({read->queue, read->cycle});
          count(&view.scrub_double, kCount16);
          report_flag[read->queue] = true;
        }
      }
      read = reads.erase(read);
    }

    // capture counts, then the upset registers
    for (auto pending = capture_counts.begin(); pending != capture_counts.end();) {
      if (pending->first != cycle) {
        ++pending;
        continue;
      }
      if (pending->second == kSingleError) count(&view.ecc_single, kCount16);
      if (pending->second >= kDoubleError) count(&view.ecc_double, kCount16);
      pending = capture_counts.erase(pending);
    }
    bool upset = false;
    for (size_t i = next; i < last; i++) {
      if (events[i].kind == kUpset) upset = true;
      if (events[i].kind == kUpsetAck) view.upset_status = false;
    }
    if (upset) {
      count(&view.stat_upset, kCount32);
      view.upset_status = true;
    }
    for (size_t i = next; i < last; i++)
      if (events[i].kind == kStatClear) view.stat_upset = 0;

    next = last;
  }
  return view;
}

}  // namespace mrn_model
