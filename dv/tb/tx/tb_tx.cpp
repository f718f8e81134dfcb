#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vkb_tx_tb.h"
#include "kb_model.h"
#include "tx_bench.h"
#include "verilated.h"

namespace {

constexpr int kRows = kb::kRows;
constexpr int kInfo = kb::kInfo;
constexpr int kParity = kb::kParity;
constexpr int kWords = kb::kClientWords;
constexpr int kLineWidth = kb::kLineWidth;
constexpr uint64_t kBlockBits = kb::kBlockBits;
constexpr int kMessageBits = 2 * kRows - kParity;

// transmit rules checked here
constexpr uint64_t kPreload = 16;
constexpr uint64_t kPopToLine = 64;
constexpr int64_t kLineDelay = 12;
constexpr uint64_t kJustifyLevel = 8;
using tx::kResetCycles;

std::string cases_dir = "dv/tests/cases";

const kb::Code& code() {
  static const kb::Code instance;
  return instance;
}

// failure log of one test
struct Log {
  std::string test;
  int errors = 0;
  void fail(const char* format, ...) {
    ++errors;
    if (errors > 12) return;
    char text[512];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    printf("  [%s] FAIL %s\n", test.c_str(), text);
  }
};

template <std::size_t N>
void put_wide(VlWide<N>& port, const uint64_t* words, int bits) {
  for (int i = 0; i < N; ++i) port[i] = 0;
  for (int b = 0; b < bits; ++b) {
    if ((words[b >> 6] >> (b & 63)) & 1) port[b >> 5] |= 1u << (b & 31);
  }
}

kb::Word320 get_line(const VlWide<10>& port) {
  kb::Word320 word;
  for (int i = 0; i < 10; ++i) {
    word.w[i >> 1] |= uint64_t(port[i]) << (32 * (i & 1));
  }
  return word;
}

// client source
struct ClientConfig {
  enum Kind { kRandom, kRate } kind = kRandom;
  double valid_probability = 0.99;
  uint64_t num = 125;
  uint64_t den = 128;
  uint64_t start = 0;
  uint64_t stall_from = 0;
  uint64_t stall_to = 0;
};

class Client {
 public:
  Client(const ClientConfig& config, uint64_t seed) : config_(config), rng_(seed) {}

  // restart after reset; first_cycle offers a word at once
  void restart(uint64_t cycle, bool first_cycle) {
    holding_ = false;
    backlog_ = 0;
    acc_ = 0;
    start_ = cycle + config_.start;
    if (first_cycle) take_new();
  }
  void drop() {
    holding_ = false;
    backlog_ = 0;
  }

  void produce(uint64_t cycle) {
    bool stalled = cycle >= config_.stall_from && cycle < config_.stall_to;
    if (cycle < start_ || stalled) return;
    if (config_.kind == ClientConfig::kRate) {
      acc_ += config_.num;
      while (acc_ >= config_.den) {
        acc_ -= config_.den;
        ++backlog_;
      }
      if (!holding_ && backlog_) {
        --backlog_;
        take_new();
      }
    } else if (!holding_) {
      // the same draws on every compiler
      double coin = double(rng_() >> 11) * 0x1.0p-53;
      if (coin < config_.valid_probability) take_new();
    }
  }

  bool valid() const { return holding_; }
  const kb::Word256& word() const { return word_; }
  void accepted() { holding_ = false; }

 private:
  void take_new() {
    for (auto& w : word_.w) w = rng_();
    holding_ = true;
  }

  ClientConfig config_;
  std::mt19937_64 rng_;
  bool holding_ = false;
  uint64_t backlog_ = 0;
  uint64_t acc_ = 0;
  uint64_t start_ = 0;
  kb::Word256 word_;
};

struct LineWord {
  uint64_t cycle;
  kb::Word320 data;
};

struct Accepted {
  uint64_t cycle;
  kb::Word256 word;
};

// one run of the transmitter from enable to disable or reset
struct Session {
  uint64_t enable_cycle = 0;
  std::vector<uint64_t> starts;
  std::vector<uint64_t> justify_pulses;
  std::vector<Accepted> accepted;
  std::vector<uint64_t> pops;
  std::vector<uint64_t> fills;
  std::vector<LineWord> line;
};

// a header that left on the line, by the start of its block
struct HeaderSent {
  uint64_t start;
  int64_t lag;
  bool justify;
};

struct Totals {
  uint64_t blocks = 0;
  uint64_t justified = 0;
  std::vector<uint64_t> session_pulses;
  std::vector<HeaderSent> headers;
  uint64_t fills = 0;
  uint64_t cut_fills = 0;
  uint64_t words = 0;
  uint64_t max_pop_to_line = 0;
  int64_t line_delay = -1;
  int64_t min_level = INT64_MAX;
};

struct TestConfig {
  std::string name;
  uint64_t seed = 1;
  ClientConfig client;
  int blocks = 4;
  uint64_t reset_at = 0;
  uint64_t disable_at = 0;
  uint64_t disable_cycles = 0;
  bool expect_fills = false;
  bool expect_cut_fills = false;
  uint64_t min_justified = 0;
  bool first_transfer = false;
  bool quiet = false;
};

TestConfig traffic(const char* name, uint64_t seed, ClientConfig::Kind kind, int blocks) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.client.kind = kind;
  config.blocks = blocks;
  return config;
}

// 951.5 words per block interval, so blocks are justified once the fifo runs low
TestConfig slow_traffic(const char* name, uint64_t seed, int blocks) {
  TestConfig config = traffic(name, seed, ClientConfig::kRate, blocks);
  config.client.num = 9515;
  config.client.den = 9748;
  return config;
}

uint64_t count_before(const std::vector<uint64_t>& cycles, uint64_t t) {
  return std::lower_bound(cycles.begin(), cycles.end(), t) - cycles.begin();
}

uint64_t accepted_before(const std::vector<Accepted>& accepted, uint64_t t) {
  return std::lower_bound(accepted.begin(), accepted.end(), t,
                          [](const Accepted& a, uint64_t v) { return a.cycle < v; }) -
         accepted.begin();
}

// stream bit position of the first bit of client word n of block k
uint64_t word_position(uint64_t k, int n) {
  uint64_t info = kb::kOverhead + uint64_t(n) * kb::kClientWidth;
  return k * kBlockBits + (info / kInfo) * kRows + info % kInfo;
}

void check_session(Session& s, Log& log, Totals& totals) {
  totals.session_pulses.push_back(s.justify_pulses.size());
  if (s.starts.empty()) {
    if (!s.justify_pulses.empty()) log.fail("justification pulse without a block start");
    return;
  }

  // pacing
  if (s.starts[0] != s.enable_cycle + kPreload) {
    log.fail("first block start %" PRIu64 " cycles after enable, expected %" PRIu64,
             s.starts[0] - s.enable_cycle, kPreload);
  }
  for (size_t k = 0; k < s.starts.size(); ++k) {
    if (s.starts[k] - s.starts[0] != kb::Pacing::block_start(k)) {
      log.fail("block %zu starts at +%" PRIu64 ", expected +%" PRIu64, k,
               s.starts[k] - s.starts[0], kb::Pacing::block_start(k));
    }
  }

  // word steps in time order: pops and fills
  struct Step {
    uint64_t cycle;
    bool fill;
  };
  std::vector<Step> steps;
  steps.reserve(s.pops.size() + s.fills.size());
  for (uint64_t t : s.pops) steps.push_back({t, false});
  for (uint64_t t : s.fills) steps.push_back({t, true});
  std::sort(steps.begin(), steps.end(),
            [](const Step& a, const Step& b) { return a.cycle < b.cycle; });
  for (size_t i = 1; i < steps.size(); ++i) {
    if (steps[i].cycle == steps[i - 1].cycle) log.fail("two word steps in cycle %" PRIu64, steps[i].cycle);
  }
  auto level = [&](uint64_t t) {
    return int64_t(accepted_before(s.accepted, t)) - int64_t(count_before(s.pops, t));
  };

  kb::Transmitter reference(code());
  struct PopPlace {
    uint64_t cycle;
    uint64_t line_word;
  };
  std::vector<PopPlace> places;
  size_t step = 0;
  size_t popped = 0;
  size_t framed = 0;
  std::vector<bool> justified(s.starts.size(), false);
  for (size_t k = 0; k < s.starts.size(); ++k) {
    uint64_t start = s.starts[k];
    justified[k] = level(start) < int64_t(kJustifyLevel);
  }

  for (size_t k = 0; k < s.starts.size(); ++k) {
    uint64_t start = s.starts[k];
    uint64_t end = (k + 1 < s.starts.size()) ? s.starts[k + 1] : UINT64_MAX;
    int need = justified[k] ? kWords - 1 : kWords;
    if (steps.size() - step < size_t(need)) break;

    std::vector<kb::Word256> words(kWords);
    for (int n = 0; n < need; ++n, ++step) {
      const Step& e = steps[step];
      if (e.cycle <= start || e.cycle >= end) {
        log.fail("word %d of block %zu taken in cycle %" PRIu64 ", outside its block", n, k, e.cycle);
      }
      if (e.fill) {
        if (level(e.cycle) != 0) {
          log.fail("fill word %d of block %zu with %" PRId64 " words waiting", n, k, level(e.cycle));
        }
        ++totals.fills;
      } else {
        if (popped >= s.accepted.size() || s.accepted[popped].cycle >= e.cycle) {
          log.fail("word %d of block %zu popped before it was accepted", n, k);
          return;
        }
        totals.min_level = std::min(totals.min_level, level(e.cycle));
        words[n] = s.accepted[popped++].word;
        places.push_back({e.cycle, word_position(k, n) / kLineWidth});
      }
    }
    reference.send(words, justified[k]);
    if (justified[k]) ++totals.justified;
    ++framed;
  }

  // a fill word of a block cut short is counted as it is taken
  for (; step < steps.size(); ++step) {
    const Step& e = steps[step];
    if (framed >= s.starts.size() || e.cycle <= s.starts[framed]) {
      log.fail("word taken in cycle %" PRIu64 " outside a block", e.cycle);
    } else if (e.fill) {
      if (level(e.cycle) != 0) {
        log.fail("fill word of the cut block %zu with %" PRId64 " words waiting", framed, level(e.cycle));
      }
      ++totals.fills;
      ++totals.cut_fills;
    }
  }

  // line timing
  if (s.line.empty()) {
    if (!s.justify_pulses.empty()) log.fail("justification pulse with no line word sent");
    return;
  }
  int64_t delay = int64_t(s.line[0].cycle) - int64_t(s.starts[0]);
  totals.line_delay = delay;
  if (delay != kLineDelay) {
    log.fail("first line word %" PRId64 " cycles after the block start, expected %" PRId64, delay, kLineDelay);
  }
  for (size_t w = 0; w < s.line.size(); ++w) {
    uint64_t expected = s.starts[0] + delay + kb::Pacing::word_cycle(w);
    if (s.line[w].cycle != expected) {
      log.fail("line word %zu in cycle %" PRIu64 ", expected %" PRIu64, w, s.line[w].cycle, expected);
      break;
    }
  }

  // markers straight from the line
  auto line_bit = [&](uint64_t i) { return s.line[i / kLineWidth].data.bit(int(i % kLineWidth)); };
  uint64_t line_bits = s.line.size() * uint64_t(kLineWidth);

  // A justified block is reported in the cycle after the line word with the
  // last bit of its header, also when a disable cuts the block short later.
  std::vector<uint64_t> expected_pulses;
  for (uint64_t k = 0; k < s.starts.size() && (k * kBlockBits + kb::kOverhead) <= line_bits; ++k) {
    uint32_t header = 0;
    for (int b = 0; b < kb::kHeaderWidth; ++b) {
      if (line_bit(k * kBlockBits + kb::kMarkerWidth + b)) header |= 1u << b;
    }
    bool justify = (header >> kb::kJustifyBit) & 1;
    if ((header & 0xFFFF) != (k & 0xFFFF) || justify != justified[k]) {
      log.fail("block %" PRIu64 " header %05x, JUSTIFY %d expected", k, header, int(justified[k]));
    }
    uint64_t word = (k * kBlockBits + kb::kOverhead - 1) / kLineWidth;
    totals.headers.push_back({s.starts[k], int64_t(s.line[word].cycle) - int64_t(s.starts[k]), justify});
    if (justify) expected_pulses.push_back(s.line[word].cycle + 1);
  }
  if (s.justify_pulses != expected_pulses) {
    std::string got, want;
    for (uint64_t t : s.justify_pulses) got += " " + std::to_string(t);
    for (uint64_t t : expected_pulses) want += " " + std::to_string(t);
    log.fail("justification pulses in cycles%s, expected in%s", got.empty() ? " (none)" : got.c_str(),
             want.empty() ? " (none)" : want.c_str());
  }
  for (uint64_t k = 0; (k * kBlockBits + kb::kMarkerWidth) <= line_bits; ++k) {
    uint64_t marker = 0;
    for (int b = 0; b < kb::kMarkerWidth; ++b) {
      if (line_bit(k * kBlockBits + b)) marker |= uint64_t(1) << b;
    }
    if (marker != kb::kMarker) log.fail("block %" PRIu64 " marker %012" PRIx64, k, marker);
  }

  // bit for bit against the model transmitter
  uint64_t compared = std::min<uint64_t>(s.line.size(), reference.line_words());
  int shown = 0;
  for (uint64_t w = 0; w < compared; ++w) {
    if (s.line[w].data != reference.line_word(w)) {
      if (shown++ < 4) {
        log.fail("line word %" PRIu64 " (block %" PRIu64 ") differs from the model", w,
                 w * kLineWidth / kBlockBits);
      } else {
        ++log.errors;
      }
    }
  }
  totals.words += compared;
  totals.blocks += compared * kLineWidth / kBlockBits;

  // pop to line bound
  for (const PopPlace& p : places) {
    if (p.line_word >= s.line.size()) continue;
    uint64_t line_cycle = s.line[p.line_word].cycle;
    if (line_cycle <= p.cycle || line_cycle - p.cycle > kPopToLine) {
      log.fail("word popped in cycle %" PRIu64 " leaves in cycle %" PRIu64, p.cycle, line_cycle);
    }
    totals.max_pop_to_line = std::max(totals.max_pop_to_line, line_cycle - p.cycle);
  }
}

struct Dut {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vkb_tx_tb> top;
  explicit Dut(uint64_t seed) : context(tx::new_context(seed)) {
    top.reset(new Vkb_tx_tb(context.get()));
    top->clk = 0;
    top->rst_n = 0;
    top->tx_enable = 0;
    top->direct = 0;
    top->s_axis_tvalid = 0;
    top->direct_info_valid = 0;
    top->direct_block_start = 0;
    top->eval();
  }
  ~Dut() { top->final(); }
  void edge() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
  }
};

bool run_traffic(const TestConfig& config, Totals* result = nullptr) {
  Log log{config.name};
  Dut dut(config.seed);
  Vkb_tx_tb& top = *dut.top;
  Client client(config.client, config.seed * 7919 + 1);
  Totals totals;

  uint64_t settle = kPreload + 40;
  uint64_t last_restart = kResetCycles;
  if (config.reset_at) last_restart = std::max(last_restart, config.reset_at + kResetCycles);
  if (config.disable_at) last_restart = std::max(last_restart, config.disable_at + config.disable_cycles);
  uint64_t run_until = last_restart + settle + uint64_t(config.blocks + 1) * kb::kPaceLong + 40;
  uint64_t watchdog = run_until + 4 * kb::kPaceLong;

  Session session;
  bool open = false;
  bool was_reset = true;
  for (uint64_t cycle = 0;; ++cycle) {
    if (cycle > watchdog) {
      log.fail("watchdog at cycle %" PRIu64, cycle);
      break;
    }
    bool in_reset = cycle < kResetCycles ||
                    (config.reset_at && cycle >= config.reset_at && cycle < config.reset_at + kResetCycles);
    bool enabled = !(config.disable_at && cycle >= config.disable_at &&
                     cycle < config.disable_at + config.disable_cycles);
    bool active = !in_reset && enabled;

    // client side of reset and enable
    if (in_reset) {
      client.drop();
      was_reset = true;
    } else if (active && was_reset) {
      client.restart(cycle, config.first_transfer && cycle > kResetCycles);
      was_reset = false;
    }
    if (!in_reset) client.produce(cycle);

    top.rst_n = !in_reset;
    top.tx_enable = enabled;
    top.s_axis_tvalid = client.valid() && !in_reset;
    put_wide(top.s_axis_tdata, client.word().w.data(), kb::kClientWidth);
    top.eval();

    bool ready = top.s_axis_tready;
    bool line_valid = top.m_line_valid;
    if ((in_reset || !enabled) && (ready || line_valid)) {
      log.fail("port active in cycle %" PRIu64 " while %s", cycle, in_reset ? "in reset" : "disabled");
    }

    // pulses of the last active cycle still belong to the session
    if (open) {
      if (top.tx_underrun) session.fills.push_back(cycle - 1);
      if (top.tx_justify) session.justify_pulses.push_back(cycle);
    }
    if (open && !active) {
      check_session(session, log, totals);
      session = Session();
      open = false;
    }
    if (active && !open) {
      open = true;
      session.enable_cycle = cycle;
    }
    if (active) {
      if (top.s_axis_tvalid && ready) {
        session.accepted.push_back({cycle, client.word()});
        if (config.first_transfer && session.accepted.size() == 1 && cycle != session.enable_cycle &&
            session.enable_cycle > kResetCycles) {
          log.fail("first word after reset taken in cycle %" PRIu64 ", reset ended in %" PRIu64, cycle,
                   session.enable_cycle);
        }
        client.accepted();
      }
      if (top.fifo_pop) session.pops.push_back(cycle);
      if (top.tx_block_start) session.starts.push_back(cycle);
      if (line_valid) session.line.push_back({cycle, get_line(top.m_line_data)});
    }

    dut.edge();
    if (cycle >= run_until) break;
  }
  if (open) check_session(session, log, totals);

  if (totals.blocks < uint64_t(config.blocks)) {
    log.fail("%" PRIu64 " blocks checked, %d expected", totals.blocks, config.blocks);
  }
  if (config.expect_fills && totals.fills == 0) log.fail("no fill word with a stalled client");
  if (config.expect_cut_fills && totals.cut_fills == 0) log.fail("no fill word in a block cut short");
  if (!config.expect_fills && totals.fills) log.fail("%" PRIu64 " fill words", totals.fills);
  if (totals.justified < config.min_justified) {
    log.fail("%" PRIu64 " justified blocks, at least %" PRIu64 " expected", totals.justified,
             config.min_justified);
  }
  if (dut.context->errorCount()) log.fail("%d assertion failures", dut.context->errorCount());

  if (config.quiet && !log.errors) {
    if (result) *result = totals;
    return true;
  }
  printf("%-10s %s: %" PRIu64 " blocks, %" PRIu64 " words compared, %" PRIu64 " justified, %" PRIu64
         " fills, line delay %" PRId64 ", pop to line at most %" PRIu64 ", lowest level at a pop %" PRId64 "\n",
         config.name.c_str(), log.errors ? "FAIL" : "pass", totals.blocks, totals.words, totals.justified,
         totals.fills, totals.line_delay, totals.max_pop_to_line, totals.min_level);
  if (result) *result = totals;
  return log.errors == 0;
}

// Disables around the start of a justified block. A disable in cycle start + d
// cuts the block short, and the block is counted only when its header word,
// sent in cycle start + lag, left before the disable (d > lag). The offsets
// are taken once for a block whose header ends in the word that holds the
// block start and once for one whose header ends in the next word.
bool run_justify_disable() {
  Log log{"justify-disable"};
  TestConfig pilot = slow_traffic("justify-disable", 17, 16);
  pilot.client.start = kPreload - 10;
  pilot.quiet = true;
  Totals reference;
  if (!run_traffic(pilot, &reference)) {
    printf("%-10s FAIL: run without a disable\n", log.test.c_str());
    return false;
  }

  // first justified block past block 0 of each header lag
  std::vector<HeaderSent> chosen;
  std::vector<uint64_t> before;
  for (int64_t lag : {kLineDelay, kLineDelay + 1}) {
    uint64_t justified = 0;
    for (size_t k = 0; k < reference.headers.size(); ++k) {
      const HeaderSent& h = reference.headers[k];
      if (k > 0 && h.justify && h.lag == lag) {
        chosen.push_back(h);
        before.push_back(justified);
        break;
      }
      justified += h.justify;
    }
  }
  if (chosen.size() != 2) log.fail("no justified block with each header lag in %d blocks", pilot.blocks);

  int runs = 0;
  for (size_t i = 0; i < chosen.size(); ++i) {
    const HeaderSent& h = chosen[i];
    std::vector<int64_t> offsets = {-2, -1, 0, 1, 2, 3};
    for (int64_t d = h.lag - 3; d <= h.lag + 3; ++d) offsets.push_back(d);
    for (int64_t d : offsets) {
      for (uint64_t cycles : {uint64_t(1), uint64_t(40)}) {
        TestConfig config = pilot;
        config.disable_at = uint64_t(int64_t(h.start) + d);
        config.disable_cycles = cycles;
        config.blocks = 1;
        config.min_justified = 0;
        Totals totals;
        bool ok = run_traffic(config, &totals);
        ++runs;
        uint64_t expected = before[i] + (d > h.lag ? 1 : 0);
        uint64_t counted = totals.session_pulses.empty() ? 0 : totals.session_pulses[0];
        if (!ok) {
          log.fail("disable for %" PRIu64 " cycles at start %+" PRId64 " (header word at %+" PRId64 ") failed",
                   cycles, d, h.lag);
        } else if (counted != expected) {
          log.fail("disable for %" PRIu64 " cycles at start %+" PRId64 " (header word at %+" PRId64
                   "): %" PRIu64 " justified blocks counted before the disable, %" PRIu64 " expected",
                   cycles, d, h.lag, counted, expected);
        }
      }
    }
  }

  printf("%-10s %s: %d disables around justified blocks with header lags", log.test.c_str(),
         log.errors ? "FAIL" : "pass", runs);
  for (const HeaderSent& h : chosen) printf(" %" PRId64, h.lag);
  printf("\n");
  return log.errors == 0;
}

// encoder vectors, message bit of position j in bits[j]
struct EncoderVector {
  std::vector<uint8_t> bits;
  uint32_t parity = 0;
};

bool read_encoder_vectors(const std::string& path, std::vector<EncoderVector>* vectors, Log& log) {
  std::ifstream file(path);
  if (!file) {
    log.fail("cannot open %s", path.c_str());
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string message, parity;
    fields >> message >> parity;
    if (message.size() != kMessageBits / 4 || parity.size() != 8) {
      log.fail("malformed encoder vector: %.40s", line.c_str());
      return false;
    }
    EncoderVector v;
    v.bits.assign(2 * kRows, 0);
    for (size_t d = 0; d < message.size(); ++d) {
      int digit = std::stoi(message.substr(d, 1), nullptr, 16);
      for (int b = 0; b < 4; ++b) {
        int position = 2 * kRows - 1 - int(4 * d) - (3 - b);
        v.bits[position] = (digit >> b) & 1;
      }
    }
    v.parity = uint32_t(std::stoul(parity, nullptr, 16));
    vectors->push_back(std::move(v));
  }
  if (vectors->empty()) log.fail("no encoder vectors in %s", path.c_str());
  return !vectors->empty();
}

// rows straight into kb_enc: block 2i carries the left halves of batch i in
// its columns, block 2i + 1 the right halves in its rows
bool run_vectors() {
  Log log{"vectors"};
  std::vector<EncoderVector> vectors;
  if (!read_encoder_vectors(cases_dir + "/enc_vectors.txt", &vectors, log)) {
    printf("%-10s FAIL\n", log.test.c_str());
    return false;
  }

  int batches = int((vectors.size() + kInfo - 1) / kInfo);
  int blocks = 2 * batches + 1;
  std::vector<kb::Block> sent;
  for (int i = 0; i < blocks + 2; ++i) {
    kb::Block block(kRows);
    int batch = i / 2;
    for (int index = 0; index < kInfo && i < 2 * batches; ++index) {
      size_t vector = size_t(batch) * kInfo + index;
      if (vector >= vectors.size()) break;
      const std::vector<uint8_t>& bits = vectors[vector].bits;
      if (i % 2 == 0) {
        for (int r = 0; r < kRows; ++r) block.set(r, index, bits[2 * kRows - 1 - r]);
      } else {
        for (int c = 0; c < kInfo; ++c) block.set(index, c, bits[kRows - 1 - c]);
      }
    }
    sent.push_back(block);
  }

  // reference encoding of the same info bits
  std::vector<kb::Block> expected = sent;
  kb::StaircaseEncoder encoder(code());
  for (auto& block : expected) encoder.encode(&block);

  Dut dut(17);
  Vkb_tx_tb& top = *dut.top;
  const uint64_t first_start = 10;
  std::vector<LineWord> line;
  tx::RowSource source(kRows, sent.size(), first_start, kb::Pacing::block_start);
  uint64_t run_until = first_start + uint64_t(blocks) * kb::kPaceLong + 200;
  for (uint64_t cycle = 0; cycle < run_until; ++cycle) {
    top.rst_n = cycle >= kResetCycles;
    top.tx_enable = 1;
    top.direct = 1;
    top.direct_block_start = source.start(cycle);
    bool send = source.send(cycle);
    top.direct_info_valid = send;
    if (send) {
      put_wide(top.direct_info_data, sent[source.block()].row(source.row()), kInfo);
      top.direct_info_row = source.row();
    }
    top.eval();
    source.update(cycle, top.rst_n && top.direct_info_credit, send);
    if (top.m_line_valid) line.push_back({cycle, get_line(top.m_line_data)});
    dut.edge();
  }

  auto line_bit = [&](uint64_t i) { return line[i / kLineWidth].data.bit(int(i % kLineWidth)); };
  uint64_t checked_vectors = 0;
  uint64_t wrong_bits = 0;
  for (int i = 0; i < blocks; ++i) {
    if ((uint64_t(i) + 1) * kBlockBits > line.size() * uint64_t(kLineWidth)) {
      log.fail("line stopped in block %d", i);
      break;
    }
    for (int r = 0; r < kRows; ++r) {
      for (int c = 0; c < kRows; ++c) {
        bool bit = line_bit(uint64_t(i) * kBlockBits + uint64_t(r) * kRows + c);
        if (bit != expected[i].get(r, c)) ++wrong_bits;
      }
    }
    if (i % 2 == 1 && i < 2 * batches) {
      for (int r = 0; r < kInfo; ++r) {
        size_t index = size_t(i / 2) * kInfo + r;
        if (index >= vectors.size()) break;
        uint32_t parity = 0;
        for (int b = 0; b < kParity; ++b) {
          if (line_bit(uint64_t(i) * kBlockBits + uint64_t(r) * kRows + (kRows - 1 - b))) parity |= 1u << b;
        }
        if (parity != vectors[index].parity) {
          log.fail("vector %zu: parity %08x, expected %08x", index, parity, vectors[index].parity);
        }
        ++checked_vectors;
      }
    }
  }
  if (wrong_bits) log.fail("%" PRIu64 " line bits differ from the model encoder", wrong_bits);
  if (checked_vectors != vectors.size()) {
    log.fail("%" PRIu64 " of %zu vectors checked", checked_vectors, vectors.size());
  }
  if (dut.context->errorCount()) log.fail("%d assertion failures", dut.context->errorCount());
  printf("%-10s %s: %" PRIu64 " encoder vectors, %d blocks against the model encoder\n", log.test.c_str(),
         log.errors ? "FAIL" : "pass", checked_vectors, blocks);
  return log.errors == 0;
}

std::vector<TestConfig> short_tests() {
  std::vector<TestConfig> tests;
  tests.push_back(traffic("random", 11, ClientConfig::kRandom, 5));
  tests.push_back(traffic("constant", 12, ClientConfig::kRate, 5));

  // from a short preload, justified about every other block once the fifo has
  // drained below the threshold
  TestConfig slow = slow_traffic("slow", 13, 10);
  slow.client.start = kPreload - 10;
  slow.min_justified = 3;
  tests.push_back(slow);

  TestConfig stall = traffic("stall", 14, ClientConfig::kRate, 6);
  stall.client.stall_from = 1500;
  stall.client.stall_to = 3500;
  stall.expect_fills = true;
  tests.push_back(stall);

  // disable while the framer takes fill words for a stalled client
  TestConfig stall_disable = stall;
  stall_disable.name = "stall-disable";
  stall_disable.seed = 18;
  stall_disable.disable_at = 2300;
  stall_disable.disable_cycles = 40;
  stall_disable.expect_cut_fills = true;
  tests.push_back(stall_disable);

  TestConfig reset = traffic("reset", 15, ClientConfig::kRandom, 6);
  reset.client.valid_probability = 0.995;
  reset.reset_at = 2600;
  reset.first_transfer = true;
  tests.push_back(reset);

  TestConfig disable = traffic("disable", 16, ClientConfig::kRate, 6);
  disable.disable_at = 2300;
  disable.disable_cycles = 40;
  tests.push_back(disable);

  return tests;
}

std::vector<TestConfig> long_tests() {
  std::vector<TestConfig> tests;

  TestConfig constant = traffic("constant-long", 21, ClientConfig::kRate, 240);
  constant.min_justified = 1;
  tests.push_back(constant);

  TestConfig slow = slow_traffic("slow-long", 22, 100);
  slow.min_justified = 30;
  tests.push_back(slow);

  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  bool long_run = false;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--long") {
      long_run = true;
    } else if (arg.rfind("--cases=", 0) == 0) {
      cases_dir = arg.substr(8);
    }
  }

  int passed = 0;
  int failed = 0;
  auto tally = [&](bool ok) { ok ? ++passed : ++failed; };

  if (!long_run) tally(run_vectors());
  for (const TestConfig& test : long_run ? long_tests() : short_tests()) tally(run_traffic(test));
  if (!long_run) tally(run_justify_disable());

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
