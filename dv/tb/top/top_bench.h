#ifndef TOP_BENCH_H
#define TOP_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vkb_top.h"
#include "kb_model.h"
#include "verilated.h"

namespace top {

constexpr int kCarriers = 4;
constexpr uint64_t kNever = UINT64_MAX;
constexpr uint64_t kBlockBits = kb::kBlockBits;
constexpr int kMarkerTolerance = 6;
constexpr uint64_t kJustifyLevel = 8;
// a line word leaves this many cycles after the pacing of its block start
constexpr uint64_t kLineDelay = 12;

// thrown to end a test early, after its failure is counted
struct Abort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

using kb::Word256;
using kb::Word320;

// pass and fail counts of one test
class Results {
 public:
  explicit Results(const std::string& test) : test_(test) {}
  bool check(bool ok, const char* format, ...);
  void note(const char* format, ...);
  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  std::string test_;
  int passed_ = 0;
  int failed_ = 0;
};

// a violation seen in many cycles, checked once at the end
struct Tally {
  uint64_t count = 0;
  uint64_t first = kNever;
  std::string what;
  void add(uint64_t cycle, const std::string& text) {
    if (!count++) {
      first = cycle;
      what = text;
    }
  }
};

// line impairments between a coded stream and s_line
struct ImpairConfig {
  double ber = 0.0;
  uint64_t seed = 1;
  uint64_t error_first = 0;
  uint64_t error_last = kNever;
  int offset = 0;
  uint64_t slip_every = 0;
  int slip_bits = 0;
  std::function<void(uint64_t, kb::Block*)> inject;
};

// errors in a run of blocks: all of them, those received as 1, and the blocks with any
struct Received {
  uint64_t injected = 0;
  uint64_t ones = 0;
  uint64_t noisy = 0;
};

class Impairment {
 public:
  explicit Impairment(const ImpairConfig& config);

  // 320 coded stream bits in, 320 line bits out
  void feed(const Word320& coded);
  bool ready() const { return pending_.size() >= uint64_t(kb::kLineWidth); }
  Word320 take(uint64_t cycle);

  const kb::Block& mask(uint64_t block);
  uint64_t injected(uint64_t block) { return count_(block).injected; }
  uint64_t ones(uint64_t block) { return count_(block).ones; }
  Received errors(uint64_t first, uint64_t count);
  int marker_errors(uint64_t block) { return count_(block).marker; }
  uint64_t marker_cycle(uint64_t block) const;
  int offset() const { return config_.offset; }

 private:
  struct Count {
    uint64_t injected = 0;
    uint64_t ones = 0;
    int marker = 0;
  };
  Count& count_(uint64_t block);

  ImpairConfig config_;
  kb::Channel channel_;
  std::mt19937_64 garbage_;
  std::vector<kb::Block> masks_;
  std::vector<Count> counts_;
  std::deque<uint8_t> pending_;
  std::deque<std::pair<uint64_t, uint64_t>> marks_;
  std::vector<uint64_t> marker_cycles_;
  uint64_t in_ = 0;
  uint64_t pushed_ = 0;
  uint64_t out_ = 0;
  int skip_ = 0;
};

// DSP models

class LineSource {
 public:
  virtual ~LineSource() = default;
  virtual bool next(uint64_t cycle, Word320* word) = 0;
  virtual void capture(const Word320&) {}
  virtual Impairment* impairment() { return nullptr; }
};

// coded data of the model transmitter, paced at the nominal rate
class CodedSource : public LineSource {
 public:
  CodedSource(const ImpairConfig& impair, uint64_t data_seed, uint64_t start,
              std::function<bool(uint64_t)> justify);
  bool next(uint64_t cycle, Word320* word) override;
  Impairment* impairment() override { return &impair_; }

  const kb::Block& block(uint64_t k);
  const std::vector<Word256>& words(uint64_t k);

  // holds valid low after the first word from the given cycle on that completes a row, so that
  // exactly the given number of cycles pass without a complete row, and returns that word's cycle
  uint64_t pause_rows(uint64_t from, uint64_t rowless);
  // cycle of the line word that holds bit 0 of the marker of a block, with no pause ahead of it
  uint64_t marker_word_cycle(uint64_t block) const {
    return paced((uint64_t(impair_.offset()) + block * kBlockBits) / kb::kLineWidth);
  }

 private:
  void generate(uint64_t blocks);
  bool ends_row(uint64_t word) const;
  uint64_t paced(uint64_t word) const;

  Impairment impair_;
  std::mt19937_64 data_;
  uint64_t start_;
  std::function<bool(uint64_t)> justify_;
  kb::Transmitter tx_;
  std::vector<std::vector<Word256>> sent_;
  uint64_t fed_ = 0;
  uint64_t words_ = 0;
  uint64_t pause_from_ = kNever;
  uint64_t pause_cycles_ = 0;
  uint64_t shift_ = 0;
};

// the transmit line of a carrier looped back through the channel
class LoopbackSource : public LineSource {
 public:
  explicit LoopbackSource(const ImpairConfig& impair) : impair_(impair) {}
  bool next(uint64_t cycle, Word320* word) override;
  void capture(const Word320& word) override { queue_.push_back(word); }
  Impairment* impairment() override { return &impair_; }

 private:
  Impairment impair_;
  std::deque<Word320> queue_;
};

// another source whose line stops sending valid from a given cycle on
class StoppedSource : public LineSource {
 public:
  StoppedSource(LineSource* inner, uint64_t stop) : inner_(inner), stop_(stop) {}
  bool next(uint64_t cycle, Word320* word) override {
    return cycle < stop_ && inner_->next(cycle, word);
  }
  Impairment* impairment() override { return inner_->impairment(); }
  void stop_at(uint64_t cycle) { stop_ = cycle; }

 private:
  std::unique_ptr<LineSource> inner_;
  uint64_t stop_;
};

// random bits at the nominal rate
class RandomSource : public LineSource {
 public:
  RandomSource(uint64_t seed, uint64_t start) : rng_(seed), start_(start) {}
  bool next(uint64_t cycle, Word320* word) override;

 private:
  std::mt19937_64 rng_;
  uint64_t start_;
  uint64_t words_ = 0;
};

// client models

struct SourceConfig {
  enum Mode { kOff, kFull, kRate, kRandom } mode = kOff;
  uint64_t num = 125;
  uint64_t den = 128;
  uint64_t backlog = 16;
  double probability = 0.9;
};

class ClientSource {
 public:
  void configure(const SourceConfig& config, uint64_t seed);
  void restart(bool offer_now);
  void produce();
  bool valid() const { return holding_; }
  const Word256& word() const { return word_; }
  void accepted() { holding_ = false; }

 private:
  void take_new();

  SourceConfig config_;
  std::mt19937_64 rng_{1};
  bool holding_ = false;
  uint64_t acc_ = 0;
  uint64_t backlog_ = 0;
  Word256 word_;
};

struct SinkConfig {
  double stall = 0.0;
  uint64_t budget = 16;
  uint64_t period = kb::kPaceLong;
};

class ClientSink {
 public:
  void configure(const SinkConfig& config, uint64_t seed);
  bool ready(uint64_t cycle);
  // not ready in the cycles from first to before end
  void hold(uint64_t first, uint64_t end) {
    hold_first_ = first;
    hold_end_ = end;
  }

 private:
  SinkConfig config_;
  uint64_t hold_first_ = kNever;
  uint64_t hold_end_ = 0;
  std::mt19937_64 rng_{1};
  uint64_t window_ = kNever;
  uint64_t used_ = 0;
  int burst_ = 0;
};

// receive client output of one carrier
struct RxBlock {
  std::vector<Word256> words;
  bool user = false;
  uint64_t first_cycle = kNever;
};

class RxMonitor {
 public:
  void sample(uint64_t cycle, bool valid, bool ready, const Word256& data, bool last,
              bool user);
  void restart();
  const std::vector<RxBlock>& blocks() const { return blocks_; }
  uint64_t words_in_current() const { return current_.words.size(); }
  Tally protocol;

 private:
  std::vector<RxBlock> blocks_;
  RxBlock current_;
  bool held_ = false;
  Word256 held_data_;
  bool held_last_ = false;
  bool held_user_ = false;
};

// transmit line of one carrier against the model transmitter
class TxMonitor {
 public:
  void restart();
  void accepted(const Word256& word, uint64_t cycle) {
    accepted_.push_back(word);
    accepted_cycles_.push_back(cycle);
  }
  void line(uint64_t cycle, const Word320& word);
  void update();

  bool active() const { return active_; }
  uint64_t first_cycle() const { return first_cycle_; }
  uint64_t blocks_checked() const { return checked_ / kBlockBits; }
  uint64_t bits_checked() const { return checked_; }
  uint64_t justified() const { return justified_; }
  uint64_t headers() const { return headers_.size(); }
  const std::vector<uint32_t>& header_values() const { return headers_; }
  // blocks where a word taken in the cycle of the block start decides JUSTIFY, by the count the
  // design followed
  uint64_t start_word_left_out() const { return left_out_; }
  uint64_t start_word_counted() const { return counted_; }
  uint64_t sequence_errors() const { return sequence_errors_; }
  const std::vector<Word256>& block_words(uint64_t k) const { return words_.at(k); }
  uint64_t blocks_framed() const { return words_.size(); }
  const std::vector<uint64_t>& line_cycles() const { return cycles_; }
  const std::vector<Word256>& accepted_words() const { return accepted_; }
  Tally mismatch;
  Tally pacing;
  Tally justification;

 private:
  bool stream_bit(uint64_t i) const {
    return line_[i / kb::kLineWidth].bit(int(i % kb::kLineWidth));
  }

  bool active_ = false;
  std::unique_ptr<kb::Transmitter> model_;
  std::vector<Word256> accepted_;
  std::vector<uint64_t> accepted_cycles_;
  uint64_t used_ = 0;
  std::vector<Word320> line_;
  std::vector<uint64_t> cycles_;
  std::vector<std::vector<Word256>> words_;
  std::vector<uint32_t> headers_;
  uint64_t checked_ = 0;
  uint64_t first_cycle_ = kNever;
  uint64_t justified_ = 0;
  uint64_t left_out_ = 0;
  uint64_t counted_ = 0;
  uint64_t sequence_errors_ = 0;
};

// APB4 requester
class ApbHost {
 public:
  struct Op {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t strb = 0xF;
  };
  void start(const Op& op);
  bool busy() const { return state_ != kIdle; }
  void drive(Vkb_top* top, std::mt19937_64& rng);
  void sample(Vkb_top* top, uint64_t cycle);
  void restart() { state_ = kIdle; }

  uint32_t rdata = 0;
  bool slverr = false;
  Tally wait_states;

 private:
  enum State { kIdle, kSetup, kAccess } state_ = kIdle;
  Op op_;
  int waited_ = 0;
};

// the top with every model around it
class Bench {
 public:
  Bench(VerilatedContext* context, Results* results, uint64_t seed, uint64_t limit);
  ~Bench();

  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t budget, const char* what);
  void reset(int cycles);
  uint64_t cycle() const { return cycle_; }

  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  bool wait_applied(int carrier, uint32_t mask, uint64_t budget);

  Vkb_top* top() { return top_.get(); }

  std::array<std::unique_ptr<LineSource>, kCarriers> line;
  std::array<ClientSource, kCarriers> source;
  std::array<ClientSink, kCarriers> sink;
  std::array<RxMonitor, kCarriers> rx;
  std::array<TxMonitor, kCarriers> tx;
  std::array<bool, kCarriers> loopback{};
  ApbHost apb;

  // called in every cycle after the ports are sampled, with the design settled before the edge
  std::vector<std::function<void(uint64_t)>> probes;
  // called in every cycle after the clock edge, with the registers of the next cycle
  std::vector<std::function<void()>> after_edge;

  // carriers whose outputs must stay low
  uint32_t quiet = 0;
  Tally quiet_violation;
  Tally reset_violation;
  // hold an APB access on the bus while rst_n is low
  bool apb_in_reset = false;

 private:
  void drive();
  void sample();

  std::unique_ptr<Vkb_top> top_;
  Results* results_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t limit_;
  bool rst_n_ = false;
  bool aborted_ = false;
};

// the lock rules of the specification on the marker error counts
uint64_t predict_lock(const std::function<int(uint64_t)>& marker_errors, uint64_t first,
                      uint64_t last);

uint64_t bit_errors(const std::vector<Word256>& a, const std::vector<Word256>& b);

// control and client cases of tb_top_ctrl.cpp
void test_bp_limit(VerilatedContext* context, Results& r);
void test_tx_underrun(VerilatedContext* context, Results& r);
void test_uncorr_irq(VerilatedContext* context, Results& r);
void test_snapshot(VerilatedContext* context, Results& r);
void test_tx_disable(VerilatedContext* context, Results& r);
void test_rate_100g(VerilatedContext* context, Results& r);
void test_reset_traffic(VerilatedContext* context, Results& r);
void test_carrier_disable(VerilatedContext* context, Results& r);
void test_flush_full(VerilatedContext* context, Results& r);

}  // namespace top

#endif
