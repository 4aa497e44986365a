// =============================================================================
// fl_cascl.cpp
// Floating-point CA-SCL list decoder, min-sum
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <vector>

namespace {

// -----------------------------------------------------------------------------
// Path state
// -----------------------------------------------------------------------------
enum LeafKind : uint8_t { kFrozen = 0, kInfo = 1, kParity = 2 };

constexpr int kRegisterBits = 5;

struct Path {
  std::vector<std::vector<double>> alpha;
  std::vector<std::vector<uint8_t>> beta;
  std::vector<uint8_t> u;
  uint8_t reg[kRegisterBits];
  double metric;
};

struct Candidate {
  double metric;
  int parent;
  int bit;
};

double sign_of(double value) { return value > 0.0 ? 1.0 : (value < 0.0 ? -1.0 : 0.0); }

class Decoder {
 public:
  Decoder(int n_len, int list_size, const uint8_t* kind)
      : n_len_(n_len), list_size_(list_size), kind_(kind) {
    n_log_ = 0;
    while ((1 << n_log_) < n_len_) n_log_++;
  }

  void run(const double* mother) {
    Path root;
    root.alpha.resize(n_log_ + 1);
    root.beta.resize(n_log_ + 1);
    for (int d = 0; d <= n_log_; d++) {
      root.alpha[d].assign(n_len_ >> d, 0.0);
      root.beta[d].assign(n_len_ >> d, 0);
    }
    root.alpha[0].assign(mother, mother + n_len_);
    root.u.assign(n_len_, 0);
    std::memset(root.reg, 0, sizeof(root.reg));
    root.metric = 0.0;
    paths_.clear();
    paths_.push_back(std::move(root));
    node(0, 0);
  }

  const std::vector<Path>& paths() const { return paths_; }

 private:
  // ---------------------------------------------------------------------------
  // Leaf decisions and list pruning
  // ---------------------------------------------------------------------------
  void leaf(int index) {
    for (Path& p : paths_) {
      uint8_t first = p.reg[0];
      for (int i = 0; i < kRegisterBits - 1; i++) p.reg[i] = p.reg[i + 1];
      p.reg[kRegisterBits - 1] = first;
    }

    if (kind_[index] != kInfo) {
      for (Path& p : paths_) {
        double value = p.alpha[n_log_][0];
        uint8_t hard = value < 0.0 ? 1 : 0;
        uint8_t bit = kind_[index] == kParity ? p.reg[0] : 0;
        if (bit != hard) p.metric += std::fabs(value);
        p.u[index] = bit;
        p.beta[n_log_][0] = bit;
      }
      return;
    }

    int count = static_cast<int>(paths_.size());
    std::vector<Candidate> cand;
    cand.reserve(2 * count);
    for (int bit = 0; bit < 2; bit++) {
      for (int i = 0; i < count; i++) {
        double value = paths_[i].alpha[n_log_][0];
        int hard = value < 0.0 ? 1 : 0;
        cand.push_back({paths_[i].metric + (hard != bit ? std::fabs(value) : 0.0), i, bit});
      }
    }
    std::sort(cand.begin(), cand.end(), [](const Candidate& x, const Candidate& y) {
      if (x.metric != y.metric) return x.metric < y.metric;
      if (x.parent != y.parent) return x.parent < y.parent;
      return x.bit < y.bit;
    });
    int keep = std::min(list_size_, static_cast<int>(cand.size()));

    std::vector<Path> next;
    next.reserve(keep);
    for (int s = 0; s < keep; s++) {
      next.push_back(paths_[cand[s].parent]);
      Path& p = next.back();
      uint8_t bit = static_cast<uint8_t>(cand[s].bit);
      p.metric = cand[s].metric;
      p.reg[0] ^= bit;
      p.u[index] = bit;
      p.beta[n_log_][0] = bit;
    }
    paths_.swap(next);
  }

  // ---------------------------------------------------------------------------
  // Tree walk
  // ---------------------------------------------------------------------------
  void node(int depth, int low) {
    if (depth == n_log_) {
      leaf(low);
      return;
    }
    int half = (n_len_ >> depth) / 2;

    // Left child
    for (Path& p : paths_) {
      const double* a = p.alpha[depth].data();
      double* out = p.alpha[depth + 1].data();
      for (int i = 0; i < half; i++) {
        double upper = a[i];
        double lower = a[i + half];
        out[i] = sign_of(upper) * sign_of(lower) * std::min(std::fabs(upper), std::fabs(lower));
      }
    }
    node(depth + 1, low);

    // Right child
    for (Path& p : paths_) {
      std::copy(p.beta[depth + 1].begin(), p.beta[depth + 1].end(), p.beta[depth].begin());
      const double* a = p.alpha[depth].data();
      const uint8_t* left = p.beta[depth].data();
      double* out = p.alpha[depth + 1].data();
      for (int i = 0; i < half; i++) out[i] = a[i + half] + (1.0 - 2.0 * left[i]) * a[i];
    }
    node(depth + 1, low + half);

    // Partial sums
    for (Path& p : paths_) {
      uint8_t* b = p.beta[depth].data();
      const uint8_t* right = p.beta[depth + 1].data();
      for (int i = 0; i < half; i++) {
        b[i] ^= right[i];
        b[i + half] = right[i];
      }
    }
  }

  int n_len_;
  int n_log_;
  int list_size_;
  const uint8_t* kind_;
  std::vector<Path> paths_;
};

}  // namespace

// -----------------------------------------------------------------------------
// C entry point
// -----------------------------------------------------------------------------
// Returns the number of surviving paths and fills u (paths x n) and metric in
// slot order. kind holds 0 frozen, 1 information, 2 parity check per leaf.
extern "C" int fl_cascl_decode(int n_len, int list_size, const uint8_t* kind, const double* mother,
                               uint8_t* u_out, double* metric_out) {
  Decoder decoder(n_len, list_size, kind);
  decoder.run(mother);
  const std::vector<Path>& paths = decoder.paths();
  for (size_t s = 0; s < paths.size(); s++) {
    std::memcpy(u_out + s * n_len, paths[s].u.data(), n_len);
    metric_out[s] = paths[s].metric;
  }
  return static_cast<int>(paths.size());
}
