#ifndef KB_MODEL_H
#define KB_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

namespace kb {

// frame and line constants of the product
constexpr int kRows = 510;
constexpr int kParity = 32;
constexpr int kInfo = 478;
constexpr int kMarkerWidth = 48;
constexpr int kHeaderWidth = 20;
constexpr int kOverhead = 68;
constexpr uint64_t kMarker = 0xF3A51C6E0B97ull;
constexpr int kBlockBits = kRows * kRows;
constexpr int kPayloadBits = 243712;
constexpr int kClientWords = 952;
constexpr int kClientWidth = 256;
constexpr int kLineWidth = 320;
constexpr int kJustifyBit = 16;
constexpr int kPaceLong = 975;
constexpr int kPaceShort = 974;
constexpr int kPacePeriod = 5;

struct Word256 {
  std::array<uint64_t, 4> w{};
  bool bit(int b) const { return (w[b >> 6] >> (b & 63)) & 1; }
  void set(int b, bool v) {
    uint64_t m = uint64_t(1) << (b & 63);
    w[b >> 6] = v ? (w[b >> 6] | m) : (w[b >> 6] & ~m);
  }
  bool operator==(const Word256& o) const { return w == o.w; }
  bool operator!=(const Word256& o) const { return w != o.w; }
};

struct Word320 {
  std::array<uint64_t, 5> w{};
  bool bit(int b) const { return (w[b >> 6] >> (b & 63)) & 1; }
  bool operator==(const Word320& o) const { return w == o.w; }
  bool operator!=(const Word320& o) const { return w != o.w; }
};

// GF(2^10), p(x) = x^10 + x^3 + 1, element bit b = coefficient of alpha^b
class Gf {
 public:
  static constexpr int kOrder = 1023;
  Gf();
  int exp(int e) const { return exp_[((e % kOrder) + kOrder) % kOrder]; }
  int log(int a) const { return log_[a]; }
  int mul(int a, int b) const {
    return (a && b) ? exp_[log_[a] + log_[b]] : 0;
  }
  int div(int a, int b) const {
    return a ? exp_[log_[a] + kOrder - log_[b]] : 0;
  }
  int square(int a) const { return mul(a, a); }
  int sqrt(int a) const { return a ? exp_[(log_[a] * 512) % kOrder] : 0; }

 private:
  std::vector<int> exp_;
  std::vector<int> log_;
};

struct Decode {
  enum Status { kClean = 0, kCorrected = 1, kRejected = 2 };
  int status = kClean;
  int count = 0;
  std::array<int, 3> pos{{0, 0, 0}};
};

// shortened, extended BCH code of length 2 ROWS with 32 check bits
class Code {
 public:
  explicit Code(int rows = kRows);
  int rows() const { return rows_; }
  int length() const { return 2 * rows_; }
  const Gf& gf() const { return gf_; }

  uint32_t h(int j) const { return h_[j]; }
  // x^j mod g(x), bit b = coefficient of x^b
  uint32_t remainder(int j) const { return remainder_[j]; }
  uint64_t generator() const { return generator_; }
  int generator_degree() const;

  // codeword row as a bit vector indexed by position
  uint32_t syndrome(const std::vector<uint8_t>& bits) const;
  uint32_t parity(const std::vector<uint8_t>& bits) const;

  // outcome of a syndrome with position limit, as the engines decide it
  Decode decode(uint32_t syndrome, int limit) const;
  // the same outcome by an exhaustive root search, for cross-checks
  Decode decode_search(uint32_t syndrome, int limit) const;

 private:
  int locator(uint32_t syndrome, int sigma[4]) const;
  Decode finish(uint32_t syndrome, int limit, const int* roots,
                int count) const;

  int rows_;
  Gf gf_;
  std::vector<uint32_t> h_;
  std::vector<uint32_t> remainder_;
  uint64_t generator_ = 0;
  std::vector<int> quadratic_root_;
  std::vector<std::array<int, 4>> cubic_roots_;
};

// one staircase block, column C of row r in bit C
class Block {
 public:
  explicit Block(int rows = kRows)
      : rows_(rows), words_((rows + 63) / 64), bits_(rows * words_, 0) {}
  int rows() const { return rows_; }
  int words() const { return words_; }
  bool get(int r, int c) const {
    return (bits_[r * words_ + (c >> 6)] >> (c & 63)) & 1;
  }
  void set(int r, int c, bool v) {
    uint64_t& w = bits_[r * words_ + (c >> 6)];
    uint64_t m = uint64_t(1) << (c & 63);
    w = v ? (w | m) : (w & ~m);
  }
  void flip(int r, int c) {
    bits_[r * words_ + (c >> 6)] ^= uint64_t(1) << (c & 63);
  }
  uint64_t* row(int r) { return &bits_[r * words_]; }
  const uint64_t* row(int r) const { return &bits_[r * words_]; }
  void clear() { std::fill(bits_.begin(), bits_.end(), 0); }
  bool operator==(const Block& o) const { return bits_ == o.bits_; }

 private:
  int rows_;
  int words_;
  std::vector<uint64_t> bits_;
};

// parity columns of each row from the previous block's columns
class StaircaseEncoder {
 public:
  explicit StaircaseEncoder(const Code& code);
  void encode(Block* block);
  void restart();

 private:
  const Code& code_;
  std::vector<uint32_t> left_;
};

// payload scrambler x^31 + x^28 + 1, restarted at every block
const std::vector<uint8_t>& scrambler_sequence();

// rx side helpers shared with testbenches
uint32_t block_header(const Block& block);
std::vector<Word256> block_client_words(const Block& block);
uint64_t payload_bit_errors(const Block& a, const Block& b);
uint64_t info_bit_errors(const Block& a, const Block& b);

// line pacing of the model: block starts and line word cycles
struct Pacing {
  static uint64_t block_start(uint64_t k);
  static uint64_t word_cycle(uint64_t w);
  static uint64_t bit_cycle(uint64_t bit) { return word_cycle(bit / kLineWidth); }
};

class Transmitter {
 public:
  explicit Transmitter(const Code& code);

  // frames, scrambles and encodes the next block from its client words
  // (word 951 is replaced by fill when justify is set)
  const Block& send(const std::vector<Word256>& words, bool justify);
  uint64_t blocks() const { return blocks_.size(); }
  const Block& block(uint64_t k) const { return blocks_[k]; }

  // the coded line stream
  bool stream_bit(uint64_t i) const;
  uint64_t line_words() const;
  Word320 line_word(uint64_t w) const;

 private:
  const Code& code_;
  StaircaseEncoder encoder_;
  std::vector<Block> blocks_;
};

// binary symmetric channel on raw 64-bit draws
class Channel {
 public:
  Channel(double p, uint64_t seed);
  uint64_t apply(Block* block);

 private:
  std::mt19937_64 rng_;
  uint64_t threshold_;
};

struct WindowConfig {
  int rows = kRows;
  int lanes = 16;
  int interval = 975;
  int floor = 2550;
  int delay = 5850;
  int guard = 27;  // cycles before its read from which a row counts as retired
  int retire_num = 19;
  int retire_den = 10;
  int k_read = 0;
  int k_out = 10;  // K_OUT of the first client word, K_READ included
  int decode_latency = 24;
  int priming = 3;
  int ingress_rows = 8;
  bool floor_only = true;
  bool skip_off = false;
  // the oldest of five active sets is closed while fewer than cut + backlog rows of the forming
  // block are still to come, at sizes where that stays below a quarter of a block. The model has
  // no result queue and takes the largest backlog, so it closes no later than the design.
  int leave_cut = 18;
  int leave_backlog = 63;
  bool check_invariants = false;
  bool keep_client_words = false;
};

// row of a block of the given size that holds the last bit of its first client word
int first_word_row(int rows);
// cycles from the marker word of a block to its first client word
uint64_t first_word_latency(const WindowConfig& config);

struct DeliveredBlock {
  uint64_t number = 0;
  Block bits;
  uint32_t header = 0;
  uint64_t corr_ones = 0;
  uint64_t corr_zeros = 0;
  std::vector<Word256> words;
};

struct SetLeave {
  uint64_t set = 0;
  uint64_t cycle = 0;
  int nonzero = 0;
};

struct WindowStats {
  uint64_t issues = 0;
  uint64_t clean = 0;
  uint64_t corrected = 0;
  uint64_t rejected = 0;
  uint64_t applied = 0;
  uint64_t flips = 0;
  uint64_t stale = 0;
  uint64_t retired = 0;
  uint64_t left = 0;
  uint64_t nonzero = 0;
  uint64_t priming = 0;
  uint64_t delivered = 0;
  uint64_t corr_ones = 0;
  uint64_t corr_zeros = 0;
  uint64_t rate_alarms = 0;
  uint64_t late_rows = 0;
  uint64_t invariant_errors = 0;
  std::vector<uint32_t> slots;
  std::vector<SetLeave> leaves;
};

// a validated result or a set activation, for traces; behaviour does not depend on it
struct TraceEvent {
  enum Kind { kApplied, kNotCorrected, kStale, kRetired, kLeft, kActivate };
  Kind kind = kApplied;
  uint64_t cycle = 0;
  uint64_t set = 0;  // set number after lock
  int row = 0;
  int limit = 0;
  Decode decode;
};

// receive window of one carrier, from the first block after lock
class Window {
 public:
  Window(const Code& code, const WindowConfig& config);

  // cycle of the line word holding marker bit 0 of the next block
  void marker(uint64_t cycle);
  // cycle the next row of the current block is complete on the line
  void row(uint64_t cycle, const uint64_t* bits);
  // runs every cycle before the given one
  void run_until(uint64_t cycle);
  uint64_t now() const { return now_; }
  uint64_t retire_done_cycle(uint64_t block) const;

  std::vector<DeliveredBlock> take_delivered();
  const WindowStats& stats() const { return stats_; }
  const WindowConfig& config() const { return config_; }
  bool check_syndromes();
  void set_trace(std::function<void(const TraceEvent&)> trace) { trace_ = std::move(trace); }

 private:
  struct Event {
    uint64_t cycle;
    bool marker;
    std::vector<uint64_t> bits;
  };
  struct Result {
    uint64_t due;
    int lane;
    int slot;
    uint64_t set;
    uint32_t gen;
    int row;
    int limit;
    Decode decode;
  };
  struct Stored {
    uint64_t number = UINT64_MAX;
    Block data;
    Block flips;
    Block out;
    std::vector<uint32_t> columns;
    uint64_t marker = 0;
    int arrived = 0;
    int read = 0;
    uint64_t corr_ones = 0;
    uint64_t corr_zeros = 0;
  };
  struct SetSlot {
    bool active = false;
    bool forming = false;
    uint64_t set = 0;
    uint32_t gen = 0;
    std::vector<uint32_t> syndrome;
    std::vector<uint8_t> changed;
  };
  struct SetFacts {
    bool active = false;
    uint64_t set = 0;
    uint32_t gen = 0;
  };

  void step(uint64_t t);
  void retire(uint64_t t);
  void activate(uint64_t t);
  void validate(uint64_t t);
  void write_row(uint64_t t);
  void issue(uint64_t t);

  Stored& stored(uint64_t block) { return blocks_[block % blocks_.size()]; }
  bool block_held(uint64_t block) const;
  bool set_in_window(uint64_t set) const;
  int slot_of(uint64_t set) const { return int(set % kSlots); }
  uint64_t read_cycle(uint64_t block, int r) const;
  int guard_rows(uint64_t block, uint64_t t) const;
  bool is_retired(uint64_t block, int r, uint64_t t) const;
  int limit_for(uint64_t set, int r, uint64_t t) const;
  void syndrome_write(int slot, int r, uint32_t delta);
  void set_bit(std::array<uint64_t, 4>* map, int p, bool v);
  bool get_bit(const std::array<uint64_t, 4>& map, int p) const;
  void finish_block(Stored* s);

  static constexpr int kSlots = 6;

  const Code& code_;
  WindowConfig config_;
  int rows_per_lane_;
  uint64_t now_ = 0;

  std::deque<Event> events_;
  uint64_t next_marker_ = 0;
  uint64_t arriving_ = 0;
  int arriving_rows_ = 0;
  std::deque<std::pair<uint64_t, int>> ingress_;
  std::deque<std::vector<uint64_t>> ingress_bits_;
  uint64_t written_block_ = 0;
  int written_rows_ = 0;

  std::vector<Stored> blocks_;
  std::array<SetSlot, kSlots> sets_;
  std::array<SetFacts, kSlots> judged_window_;
  uint64_t newest_active_ = 0;
  uint64_t activate_at_ = UINT64_MAX;
  uint64_t next_retire_ = 0;

  std::vector<std::array<uint64_t, 4>> dirty_;
  std::vector<std::array<uint64_t, 4>> inflight_;
  std::vector<std::array<uint64_t, 4>> exists_;
  std::vector<int> pointer_;
  std::deque<Result> results_;
  uint64_t interval_index_ = 0;
  uint32_t interval_issues_ = 0;

  std::vector<DeliveredBlock> delivered_;
  WindowStats stats_;
  std::function<void(const TraceEvent&)> trace_;
  void emit(TraceEvent::Kind kind, uint64_t t, const Result& res) {
    if (trace_) trace_(TraceEvent{kind, t, res.set, res.row, res.limit, res.decode});
  }
};

}  // namespace kb

#endif
