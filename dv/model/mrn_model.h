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

// -----------------------------------------------------------------------------
// Register block: identification and the context store
// -----------------------------------------------------------------------------
struct Build {
  int queues = 0;
  int engines = 0;
  int max_list = 0;
  int pe_per_path = 0;
  int job_entries = 0;
  bool scrubber = false;
  bool triplicated = false;
};

constexpr uint32_t kVersion = 0x0102;
constexpr int kCtxBits      = 22;

enum CtxError { kNoError = 0, kSingleError = 1, kDoubleError = 2, kWorseError = 3 };

bool build_of(int queues, Build* build);
uint32_t id_of(const Build& build);
int ctx_error(uint32_t flips);

// A scrubber read of a double error that was reported. The SCRUB entry is
// offered in cycle read_cycle + 2.
struct ScrubReport {
  int queue = 0;
  long read_cycle = 0;
};

// Active context words, generations, ECC_COUNT, the scrubber and the upset
// registers. A write is given the cycle in which its APB access completed, a
// capture the cycle in which it takes the word and an upset the cycle in
// which the copies differ. Events may arrive out of order, so every query
// replays them from reset. A stored word is kept as its data and the bits
// flipped against its clean code word, because that is all the outcome of a
// SECDED check depends on.
class ContextStore {
 public:
  struct Word {
    uint16_t data = 0;
    uint32_t flips = 0;
  };

  struct View {
    Word word[16];
    uint16_t gen[16] = {};
    uint32_t ecc_single = 0;
    uint32_t ecc_double = 0;
    uint32_t scrub_single = 0;
    uint32_t scrub_double = 0;
    uint32_t inject = 0;
    int period = 0;
    uint32_t stat_upset = 0;
    bool upset_status = false;
    std::vector<ScrubReport> reports;
    long next_read = -1;
    int next_queue = 0;
  };

  void reset(const Build& build);
  const Build& build() const { return build_; }

  void commit(int queue, uint16_t ctx, long access);
  void inject(uint32_t mask, long access);
  void set_period(int period, long access);
  void clear_scrub_count(long access);
  void clear_ecc_count(long access);
  void doorbell_refused(long access);
  void upset(long cycle);
  void upset_ack(long access);
  void stat_clear(long access);
  int capture(int queue, long cycle, uint16_t* ctx);

  // State that an APB read completing in cycle x returns
  View at(long cycle) const;

 private:
  enum Kind {
    kCommit,
    kInject,
    kPeriod,
    kScrubClear,
    kEccClear,
    kDoorbell,
    kCapture,
    kUpset,
    kUpsetAck,
    kStatClear
  };
  struct Event {
    long cycle = 0;  // acts at the end of this cycle, a capture during it
    Kind kind = kCommit;
    int queue = 0;
    uint32_t value = 0;
    long order = 0;
  };

  View replay(long until, std::vector<int>* outcomes) const;

  void add(long cycle, Kind kind, int queue, uint32_t value);

  Build build_;
  long order_ = 0;
  std::vector<Event> events_;
};

}  // namespace mrn_model
