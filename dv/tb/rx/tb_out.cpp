#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vkb_out.h"
#include "kb_model.h"
#include "rx_bench.h"

namespace {

using namespace rx;

// frame and output rules, at the size of the build
#ifndef TB_ROWS
#define TB_ROWS 510
#endif
constexpr int kRows = TB_ROWS;
constexpr int kInfo = kRows - kb::kParity;
constexpr int kOverhead = kb::kOverhead;
constexpr int kPayloadBits = kRows * kInfo - kOverhead;
constexpr int kWords = kPayloadBits / kb::kClientWidth;
static_assert(kPayloadBits % kb::kClientWidth == 0, "a block holds whole client words");
constexpr int kHeaderColumn = kb::kMarkerWidth;
constexpr int kHeaderWidth = kb::kHeaderWidth;
constexpr int kJustifyBit = kb::kJustifyBit;
constexpr int kBufferWords = 64;
constexpr int kPriming = 3;
constexpr int kSlots = 6;

// design constants: rows return from the window
constexpr uint64_t kRetLat = 2;
constexpr uint64_t kOutLat = 10;
// guard strobes lead the reads by the guard of 27 cycles plus the cycle kb_wmem registers them
constexpr uint64_t kLead = 28;
// a word that enters the buffer in cycle t can be presented from t + 3
constexpr uint64_t kEntryLat = 3;

// first client word after the marker word, from the row that completes it
const uint64_t kFirstWord = kDelay + read_offset(kb::first_word_row(kRows)) + kOutLat;

const kb::Code& code() {
  static const kb::Code instance;
  return instance;
}

// payload descrambling sequence: s(0..30) = 1, s(k) = s(k-31) ^ s(k-28), bit n uses s(n+31)
const std::vector<uint8_t>& descrambler() {
  static std::vector<uint8_t> seq;
  if (seq.empty()) {
    int n = kPayloadBits + 31;
    std::vector<uint8_t> s(n, 1);
    for (int k = 31; k < n; ++k) s[k] = s[k - 31] ^ s[k - 28];
    seq.assign(s.begin() + 31, s.end());
  }
  return seq;
}

// client words of a corrected block, from the frame layout
std::vector<kb::Word256> client_words(const kb::Block& block, uint32_t* header) {
  uint32_t h = 0;
  for (int b = 0; b < kHeaderWidth; ++b) h |= uint32_t(block.get(0, kHeaderColumn + b)) << b;
  *header = h;
  const auto& seq = descrambler();
  std::vector<kb::Word256> words(kWords);
  int n = 0;
  for (int r = 0; r < kRows; ++r) {
    for (int c = r == 0 ? kOverhead : 0; c < kInfo; ++c, ++n) {
      words[n / 256].set(n % 256, block.get(r, c) ^ seq[n]);
    }
  }
  if ((h >> kJustifyBit) & 1) words.pop_back();
  return words;
}

// marker, header and scrambled payload of a block after the frame layout, parity columns clear
kb::Block frame_block(const std::vector<kb::Word256>& words, bool justify, uint32_t sequence) {
  kb::Block block(kRows);
  for (int b = 0; b < kb::kMarkerWidth; ++b) block.set(0, b, (kb::kMarker >> b) & 1);
  uint32_t header = (sequence & 0xffff) | uint32_t(justify) << kJustifyBit;
  for (int b = 0; b < kHeaderWidth; ++b) block.set(0, kHeaderColumn + b, (header >> b) & 1);
  const auto& seq = descrambler();
  int n = 0;
  for (int r = 0; r < kRows; ++r) {
    for (int c = r == 0 ? kOverhead : 0; c < kInfo; ++c, ++n) {
      bool fill = justify && n / 256 == kWords - 1;
      block.set(r, c, (!fill && words[n / 256].bit(n % 256)) ^ seq[n]);
    }
  }
  return block;
}

struct Stored {
  kb::Block data{kRows};
  kb::Block flip{kRows};
  bool deliver = false;
  uint32_t header = 0;
  std::vector<kb::Word256> expected;
  std::vector<kb::Word256> sent;
  bool residual = false;
  uint64_t ones = 0;
  uint64_t zeros = 0;
  uint64_t marker_cycle = 0;
};

struct ClientWord {
  uint64_t cycle;
  kb::Word256 data;
  bool last;
  bool user;
};

class OutBench : public UnitBench<Vkb_out> {
 public:
  OutBench(const std::string& name, uint64_t seed) : UnitBench(name, seed, 100000), tx_(code()) {
    log.shown = 12;
  }

  uint16_t bp_limit = 64;
  std::function<bool(uint64_t)> ready = [](uint64_t) { return true; };
  std::vector<ClientWord> client;
  std::vector<int> backpressure;
  std::vector<int> tvalid;
  uint64_t ones = 0;
  uint64_t zeros = 0;
  uint64_t delivered = 0;
  std::vector<uint64_t> delivered_cycles;
  uint64_t priming = 0;
  uint64_t drops = 0;
  std::map<uint64_t, Stored> blocks;  // by global block number
  std::vector<uint32_t> headers_seen;

  // a new lock: the next blocks are numbered from 0 after it
  void lock() {
    episode_base_ = next_block_;
  }

  // block k after the current lock, with its marker word at cycle t
  void add_block(uint64_t t, bool justify, int errors, int wrong) {
    uint64_t n = next_block_++;
    uint64_t after_lock = n - episode_base_;
    Stored& s = blocks[n];
    std::vector<kb::Word256> words(kWords);
    for (auto& w : words) {
      for (auto& q : w.w) q = rng_();
    }
    // the model's transmitter frames the product size, and the bench framer, checked against
    // it there, every other size
    if (kRows == kb::kRows) {
      s.data = tx_.send(words, justify);
      kb::Block framed = frame_block(words, justify, uint32_t(tx_.blocks() - 1));
      for (int r = 0; r < kRows; ++r) {
        for (int c = 0; c < kInfo; ++c) framer_errors_ += framed.get(r, c) != s.data.get(r, c);
      }
    } else {
      s.data = frame_block(words, justify, uint32_t(framed_++));
      for (int r = 0; r < kRows; ++r) {
        for (int c = kInfo; c < kRows; ++c) s.data.set(r, c, rng_() & 1);
      }
    }
    if (justify) words.pop_back();
    s.sent = words;
    s.flip = kb::Block(kRows);
    for (int e = 0; e < errors; ++e) {
      int r = rng_() % kRows;
      int c = rng_() % kRows;
      s.data.flip(r, c);
      s.flip.flip(r, c);
    }
    for (int e = 0; e < wrong; ++e) s.flip.flip(rng_() % kRows, rng_() % kRows);
    s.residual = wrong > 0;
    kb::Block corrected(kRows);
    for (int r = 0; r < kRows; ++r) {
      for (int c = 0; c < kRows; ++c) {
        bool d = s.data.get(r, c);
        bool f = s.flip.get(r, c);
        corrected.set(r, c, d ^ f);
        if (f && d) ++s.ones;
        if (f && !d) ++s.zeros;
      }
    }
    s.expected = client_words(corrected, &s.header);
    s.deliver = after_lock >= kPriming;
    s.marker_cycle = t;
    marks_.push_back({t + kMarkLat, int(std::min<uint64_t>(after_lock, 3))});
    for (int r = 0; r < kRows; ++r) {
      reads_.push_back({t + kDelay + read_offset(r) + kReadLat, n, r, int(after_lock % kSlots)});
      guards_.push_back({t + kDelay + read_offset(r) + kReadLat - kLead, n, r, int(after_lock % kSlots)});
    }
  }

  void flush_at(uint64_t c) { flushes_.push_back(c); }

  void step() {
    auto& t = begin_cycle();
    t.rst_n = !reset;
    t.bp_limit = bp_limit;

    bool mark = !marks_.empty() && marks_.front().cycle == cycle && !reset;
    t.mark_valid = mark;
    t.mark_block = mark ? marks_.front().block : rng_() & 3;
    tvalid.push_back(0);
    backpressure.push_back(0);
    headers_seen.push_back(0);
    if (mark) marks_.pop_front();

    bool flush = !flushes_.empty() && flushes_.front() == cycle;
    if (flush) {
      flushes_.erase(flushes_.begin());
      flush_cycles_.push_back(cycle);
      // reads not yet issued are cancelled
      while (!reads_.empty() && reads_.back().cycle > cycle) reads_.pop_back();
      while (!guards_.empty() && guards_.back().cycle > cycle) guards_.pop_back();
      marks_.clear();
    }
    t.flush = flush;

    // window memory: rows return RET_LAT cycles after the read, garbage otherwise
    bool back = !returns_.empty() && returns_.front().cycle == cycle;
    for (int i = 0; i < int(t.ret_data.Words); ++i) {
      t.ret_data[i] = uint32_t(rng_());
      t.ret_flip[i] = uint32_t(rng_());
    }
    if (back) {
      const Read& rd = returns_.front();
      const Stored& s = blocks[rd.block];
      put_row(t.ret_data, s.data.row(rd.row));
      put_row(t.ret_flip, s.flip.row(rd.row));
      returns_.pop_front();
    }

    bool take = !reset && ready(cycle);
    t.m_axis_tready = take;
    t.clk = 0;
    t.eval();

    if (reset) {
      if (cycle > reset_start_) log.check(!t.m_axis_tvalid, "tvalid in reset at %" PRIu64, cycle);
    } else {
      sample(t, take);
    }

    end_cycle();
  }

  void apply_reset(int cycles) {
    hold_reset(cycles, [this] { step(); });
    reads_.clear();
    guards_.clear();
    returns_.clear();
    marks_.clear();
  }

  void run_until(uint64_t end) {
    while (cycle < end) step();
  }

  uint64_t unread() const { return reads_.size(); }
  uint64_t framer_errors() const { return framer_errors_; }
  uint64_t bad_reads() const { return bad_reads_; }
  const std::vector<uint64_t>& flush_cycles() const { return flush_cycles_; }

 private:
  struct Mark {
    uint64_t cycle;
    int block;
  };
  struct Read {
    uint64_t cycle;
    uint64_t block;
    int row;
    int slot;
  };

  template <std::size_t N>
  static void put_row(VlWide<N>& port, const uint64_t* bits) {
    for (std::size_t i = 0; i < N; ++i) port[i] = uint32_t(bits[i >> 1] >> (32 * (i & 1)));
    port[N - 1] &= uint32_t((uint64_t(1) << (kRows - (N - 1) * 32)) - 1);
  }

  // a strobe or its absence against the head of its schedule, which is taken when due or strobed
  bool strobe(std::deque<Read>& schedule, bool valid, unsigned slot, unsigned row, const char* what,
              Read* taken) {
    bool due = !schedule.empty() && schedule.front().cycle == cycle;
    if (valid) {
      bool ok = due && row == unsigned(schedule.front().row) &&
                slot == unsigned(schedule.front().slot);
      if (!ok && bad_reads_++ < 4) {
        printf("  [%s] %s at %" PRIu64 " slot %u row %u, expected %" PRIu64 " row %d\n",
               log.test.c_str(), what, cycle, slot, row,
               schedule.empty() ? 0 : schedule.front().cycle,
               schedule.empty() ? -1 : schedule.front().row);
      }
    } else if (due) {
      if (bad_reads_++ < 4) {
        printf("  [%s] no %s at %" PRIu64 " of row %d\n", log.test.c_str(), what, cycle,
               schedule.front().row);
      }
    }
    if (schedule.empty() || !(valid || due)) return false;
    *taken = schedule.front();
    schedule.pop_front();
    return true;
  }

  void sample(Vkb_out& t, bool take) {
    // guard strobes, kLead cycles ahead of the same schedule
    Read read;
    strobe(guards_, t.guard_valid, t.guard_slot, t.guard_row, "guard strobe", &read);

    // retirement reads against the schedule
    if (strobe(reads_, t.ret_valid, t.ret_slot, t.ret_row, "read", &read) && t.ret_valid) {
      returns_.push_back({cycle + kRetLat, read.block, read.row, 0});
    }

    if (t.m_axis_tvalid && take) {
      ClientWord w;
      w.cycle = cycle;
      for (int i = 0; i < 8; ++i) w.data.w[i >> 1] |= uint64_t(t.m_axis_tdata[i]) << (32 * (i & 1));
      w.last = t.m_axis_tlast;
      w.user = t.m_axis_tuser;
      client.push_back(w);
    }
    backpressure.back() = t.backpressure;
    tvalid.back() = t.m_axis_tvalid;
    ones += t.corr_ones;
    zeros += t.corr_zeros;
    delivered += t.block_delivered;
    if (t.block_delivered) delivered_cycles.push_back(cycle);
    priming += t.block_priming;
    drops += t.client_drop;
    headers_seen.back() = t.rx_header;
  }

  kb::Transmitter tx_;
  std::deque<Mark> marks_;
  std::deque<Read> reads_;
  std::deque<Read> guards_;
  std::deque<Read> returns_;
  std::vector<uint64_t> flushes_;
  std::vector<uint64_t> flush_cycles_;
  uint64_t next_block_ = 0;
  uint64_t episode_base_ = 0;
  uint64_t bad_reads_ = 0;
  uint64_t framer_errors_ = 0;
  uint64_t framed_ = 0;
};

// marker words at the transmit pacing 975, 975, 975, 975, 974
uint64_t pace(uint64_t k) { return k % 5 == 4 ? 974 : 975; }

// A new lock and count blocks after it, the first marker word lead cycles from now. Block
// justified (none when negative) carries the justification bit. The cycle after the last
// marker word is returned.
uint64_t lock_blocks(OutBench& bench, uint64_t lead, int count, int errors, int justified = -1) {
  bench.lock();
  uint64_t t = bench.cycle + lead;
  for (int k = 0; k < count; ++k) {
    bench.add_block(t, k == justified, errors, 0);
    t += pace(k);
  }
  return t;
}

// client words of one block, split from the stream by tlast
struct Delivery {
  std::vector<ClientWord> words;
};

std::vector<Delivery> split_blocks(const std::vector<ClientWord>& client) {
  std::vector<Delivery> out;
  Delivery cur;
  for (const ClientWord& w : client) {
    cur.words.push_back(w);
    if (w.last) {
      out.push_back(cur);
      cur.words.clear();
    }
  }
  if (!cur.words.empty()) out.push_back(cur);
  return out;
}

// every word of the block in order, and none with tuser when no_user is set
bool whole_block(const std::vector<ClientWord>& words, const std::vector<kb::Word256>& expected,
                 bool no_user) {
  bool same = words.size() == expected.size();
  for (size_t k = 0; same && k < words.size(); ++k) {
    same = words[k].data == expected[k] && !(no_user && words[k].user);
  }
  return same;
}

// the place of each client word in its block by content, -1 for a word the block does not hold
std::vector<int> word_places(const std::vector<ClientWord>& words,
                             const std::vector<kb::Word256>& expected) {
  std::vector<int> index;
  for (const ClientWord& w : words) {
    auto it = std::find(expected.begin(), expected.end(), w.data);
    index.push_back(it == expected.end() ? -1 : int(it - expected.begin()));
  }
  return index;
}

// every word found in the block, none with tuser and tlast on the last word only
bool known_words(const std::vector<ClientWord>& words, const std::vector<int>& index) {
  bool known = true;
  for (size_t k = 0; k < words.size(); ++k) {
    known = known && index[k] >= 0 && !words[k].user && words[k].last == (k + 1 == words.size());
  }
  return known;
}

// the alarm from the cycle after the (BP_LIMIT + 1)th stalled cycle to the end of the stall
bool alarm_timing(const OutBench& bench, uint64_t stall_from, uint64_t stall_to) {
  uint64_t first_stalled = stall_from;
  while (first_stalled < stall_to && !bench.tvalid[first_stalled]) ++first_stalled;
  bool alarm = true;
  for (uint64_t c = stall_from - 10; c < stall_to + 10; ++c) {
    bool want = c > first_stalled + bench.bp_limit && c <= stall_to;
    if (bench.backpressure[c] != want) {
      if (alarm) printf("    backpressure %d at cycle %" PRIu64 "\n", bench.backpressure[c], c);
      alarm = false;
    }
  }
  return alarm;
}

void finish(OutBench& bench) {
  if (bench.log.errors && getenv("OUT_TRACE")) {
    for (uint64_t f : bench.flush_cycles()) printf("    flush at %" PRIu64 "\n", f);
    for (const auto& b : bench.blocks) {
      printf("    block %" PRIu64 " marker %" PRIu64 " header %05x deliver %d\n", b.first,
             b.second.marker_cycle, b.second.header, b.second.deliver);
    }
    std::vector<Delivery> got = split_blocks(bench.client);
    for (const Delivery& d : got) {
      printf("    client block: %zu words from %" PRIu64 " to %" PRIu64 " user %d\n",
             d.words.size(), d.words.front().cycle, d.words.back().cycle, d.words.back().user);
    }
  }
  bench.log.check(!bench.assertion_failed(), "assertion failed in the checker");
  bench.log.check(bench.bad_reads() == 0, "%" PRIu64 " retirement reads off schedule",
                  bench.bad_reads());
  bench.log.check(bench.framer_errors() == 0, "bench framer differs from the model in %" PRIu64
                  " bits", bench.framer_errors());
  printf("%s %s\n", bench.log.errors ? "FAIL" : "PASS", bench.log.test.c_str());
}

// delivered blocks in order: words, tlast, latency, counts and header
void check_blocks(OutBench& bench, const std::vector<uint64_t>& numbers, bool timing,
                  bool exact_counts) {
  std::vector<Delivery> got = split_blocks(bench.client);
  bench.log.check(got.size() == numbers.size(), "%zu blocks delivered, expected %zu",
                  got.size(), numbers.size());
  uint64_t ones = 0;
  uint64_t zeros = 0;
  for (size_t i = 0; i < got.size() && i < numbers.size(); ++i) {
    const Stored& s = bench.blocks[numbers[i]];
    const auto& words = got[i].words;
    bool same = words.size() == s.expected.size();
    for (size_t k = 0; same && k < words.size(); ++k) {
      same = words[k].data == s.expected[k] && words[k].last == (k + 1 == words.size()) &&
             !words[k].user;
    }
    bench.log.check(same, "block %" PRIu64 ": %zu words, expected %zu, content %s",
                    numbers[i], words.size(), s.expected.size(), same ? "ok" : "wrong");
    if (!s.residual) {
      bench.log.check(s.expected == s.sent, "block %" PRIu64 ": reference descrambler", numbers[i]);
    }
    if (timing && !words.empty()) {
      uint64_t latency = words[0].cycle - s.marker_cycle;
      bench.log.check(latency == kFirstWord,
                      "block %" PRIu64 ": first word %" PRIu64 " cycles after the marker word",
                      numbers[i], latency);
    }
    ones += s.ones;
    zeros += s.zeros;
  }
  if (exact_counts) {
    bench.log.check(bench.ones == ones && bench.zeros == zeros,
                    "corrected ones %" PRIu64 " zeros %" PRIu64 ", expected %" PRIu64 " %" PRIu64,
                    bench.ones, bench.zeros, ones, zeros);
  }
}

// locked traffic with errors, justification and a ready client
void test_stream(uint64_t seed) {
  OutBench bench("stream", seed);
  bench.apply_reset(4);
  bench.lock();
  uint64_t t = bench.cycle + 20;
  const int blocks = 12;
  for (int k = 0; k < blocks; ++k) {
    bool justify = k == 3 || k == 6 || k == 7 || k == 11;
    bench.add_block(t, justify, 1000 + int(bench.rng()() % 200), k == 5 ? 30 : 0);
    t += pace(k);
  }
  uint64_t end = t + kDelay + 1100;
  while (bench.cycle < end) bench.step();
  std::vector<uint64_t> numbers;
  for (int k = kPriming; k < blocks; ++k) numbers.push_back(k);
  check_blocks(bench, numbers, true, true);
  bench.log.check(bench.delivered == blocks - kPriming && bench.priming == kPriming,
                  "delivered %" PRIu64 " priming %" PRIu64, bench.delivered, bench.priming);
  bench.log.check(bench.drops == 0, "%" PRIu64 " words dropped", bench.drops);
  bench.log.check(bench.unread() == 0, "%" PRIu64 " reads missing", bench.unread());
  bench.log.check(std::count(bench.backpressure.begin(), bench.backpressure.end(), 1) == 0,
                  "backpressure with a ready client");

  // header of each retired block once its row 0 is read, priming blocks included
  bool headers = true;
  for (int k = 0; k < blocks; ++k) {
    const Stored& s = bench.blocks[k];
    uint64_t c = s.marker_cycle + kDelay + 100;
    if (c < bench.headers_seen.size() && bench.headers_seen[c] != s.header) headers = false;
  }
  bench.log.check(headers, "RX_HEADER after each retired block");
  if (!headers) {
    for (int k = 0; k < blocks; ++k) {
      const Stored& s = bench.blocks[k];
      uint64_t c = s.marker_cycle + kDelay + 100;
      printf("    block %d header %05x seen %05x\n", k, s.header, bench.headers_seen[c]);
    }
  }
  finish(bench);
}

// random backpressure within the spare cycles of a block
void test_backpressure(uint64_t seed) {
  OutBench bench("backpressure", seed);
  bench.apply_reset(4);
  bench.lock();
  std::mt19937_64 client_rng(seed * 7);
  bench.ready = [&](uint64_t) { return client_rng() % 64 != 0; };
  uint64_t t = bench.cycle + 5;
  const int blocks = 10;
  for (int k = 0; k < blocks; ++k) {
    bench.add_block(t, k % 4 == 2, 800, 0);
    t += pace(k + 2);
  }
  bench.run_until(t + kDelay + 1200);
  std::vector<uint64_t> numbers;
  for (int k = kPriming; k < blocks; ++k) numbers.push_back(k);
  check_blocks(bench, numbers, false, true);
  bench.log.check(bench.drops == 0, "%" PRIu64 " words dropped", bench.drops);
  finish(bench);
}

// a long stall: backpressure alarm, 64 words held, the rest dropped and counted
void test_stall(uint64_t seed) {
  OutBench bench("stall", seed);
  bench.bp_limit = 100;
  bench.apply_reset(4);
  const int blocks = kPriming + 3;
  uint64_t t = lock_blocks(bench, 8, blocks, 500);
  // stall in the middle of the second delivered block, ending before its last word at any size
  const int first = kPriming;
  uint64_t stall_from = bench.blocks[first + 1].marker_cycle + kDelay + 300 * kRows / 510;
  uint64_t stall_to = stall_from + 400;
  bench.ready = [&](uint64_t c) { return c < stall_from || c >= stall_to; };
  bench.run_until(t + kDelay + 1200);

  std::vector<Delivery> got = split_blocks(bench.client);
  bench.log.check(got.size() == 3, "%zu blocks delivered", got.size());
  if (got.size() == 3) {
    // first delivered block complete and on time
    bench.log.check(whole_block(got[0].words, bench.blocks[first].expected, false),
                    "first delivered block before the stall");

    // second block: an ordered subset, with exactly 64 words held through the stall
    const Stored& b3 = bench.blocks[first + 1];
    std::vector<int> index = word_places(got[1].words, b3.expected);
    bool ordered = !index.empty() && index.back() == int(b3.expected.size()) - 1;
    for (size_t k = 1; ordered && k < index.size(); ++k) ordered = index[k] > index[k - 1];
    bench.log.check(ordered, "second block words out of order or unknown");
    size_t first_after = 0;
    while (first_after < got[1].words.size() && got[1].words[first_after].cycle < stall_to) {
      ++first_after;
    }
    size_t run = 0;
    while (first_after + run + 1 < index.size() &&
           index[first_after + run + 1] == index[first_after + run] + 1) {
      ++run;
    }
    bench.log.check(run + 1 == kBufferWords, "%zu words held through the stall", run + 1);
    uint64_t lost = b3.expected.size() - got[1].words.size();
    bench.log.check(bench.drops == lost && lost > 0,
                    "%" PRIu64 " drops counted, %" PRIu64 " words missing", bench.drops, lost);

    // third block complete again
    bench.log.check(whole_block(got[2].words, bench.blocks[first + 2].expected, false),
                    "third block after the stall");
  }

  bench.log.check(alarm_timing(bench, stall_from, stall_to), "backpressure alarm timing");
  finish(bench);
}

// stalls longer than the buffer: each stalled block keeps one prefix and one suffix
void test_long_stall(uint64_t seed) {
  OutBench bench("long_stall", seed);
  bench.bp_limit = 300;
  bench.apply_reset(4);
  const int delivered = 8;
  const int blocks = kPriming + delivered;
  uint64_t t = lock_blocks(bench, 12, blocks, 400);

  // 250 cycles in the 3rd delivered block, 600 in the 7th, measured from its first word
  struct Stall {
    uint64_t block;
    uint64_t from;
    uint64_t to;
  };
  std::vector<Stall> stalls;
  for (auto [index, start, length] : {std::array<uint64_t, 3>{2, 300, 250},
                                      std::array<uint64_t, 3>{6, 50, 600}}) {
    uint64_t n = kPriming + index;
    uint64_t from = bench.blocks[n].marker_cycle + kFirstWord + start;
    stalls.push_back({n, from, from + length});
  }
  bench.ready = [&](uint64_t c) {
    for (const Stall& s : stalls) {
      if (c >= s.from && c < s.to) return false;
    }
    return true;
  };
  bench.run_until(t + kDelay + 1300);

  std::vector<Delivery> got = split_blocks(bench.client);
  bench.log.check(got.size() == delivered, "%zu blocks delivered, expected %d", got.size(),
                  delivered);
  if (got.size() != delivered) {
    finish(bench);
    return;
  }

  // presentation offsets of a block that met a ready client and an empty buffer
  const Stored& reference = bench.blocks[kPriming];
  std::vector<uint64_t> offset;
  for (const ClientWord& w : got[0].words) offset.push_back(w.cycle - reference.marker_cycle);
  bench.log.check(offset.size() == size_t(kWords) && offset[0] == kFirstWord,
                  "reference block: %zu words, first at %" PRIu64, offset.size(),
                  offset.empty() ? 0 : offset[0]);

  uint64_t missing = 0;
  for (int i = 0; i < delivered; ++i) {
    uint64_t n = kPriming + i;
    const Stored& s = bench.blocks[n];
    const auto& words = got[i].words;
    const Stall* stall = nullptr;
    for (const Stall& st : stalls) {
      if (st.block == n) stall = &st;
    }
    if (!stall) {
      bench.log.check(whole_block(words, s.expected, false), "block %" PRIu64 " complete", n);
      continue;
    }

    // index of every kept word, by its content
    std::vector<int> index = word_places(words, s.expected);
    bool known = known_words(words, index);
    bench.log.check(known, "block %" PRIu64 ": unknown word, tuser or misplaced tlast", n);
    const int count = int(s.expected.size());
    missing += count - words.size();

    // exactly one prefix [0, a) and one suffix [b, count)
    int a = 0;
    while (a < int(index.size()) && index[a] == a) ++a;
    int b = a < int(index.size()) ? index[a] : count;
    bool shape = a > 0 && b > a && b < count;
    for (size_t k = a; shape && k < index.size(); ++k) shape = index[k] == b + int(k) - a;
    shape = shape && index.back() == count - 1;
    std::string kept;
    for (size_t k = 0; k < index.size(); ++k) {
      if (k == 0 || index[k] != index[k - 1] + 1) {
        if (k) kept += std::to_string(index[k - 1]) + " ";
        kept += std::to_string(index[k]) + "-";
      }
    }
    if (!index.empty()) kept += std::to_string(index.back());
    bench.log.check(shape, "block %" PRIu64 ": kept words %s, expected one prefix and one suffix",
                    n, kept.c_str());
    if (!shape) continue;

    // the prefix ends when 64 words wait, the presented one included
    uint64_t from = stall->from - s.marker_cycle;
    uint64_t to = stall->to - s.marker_cycle;
    int waiting = 0;
    while (waiting < count && offset[waiting] < from) ++waiting;
    bench.log.check(a == waiting + kBufferWords,
                    "block %" PRIu64 ": prefix ends at word %d, expected %d", n, a - 1,
                    waiting + kBufferWords - 1);

    // the held words leave back to back from the return, the suffix right behind them
    bool drained = true;
    for (int k = a - kBufferWords; k <= a && drained; ++k) {
      drained = words[k].cycle == stall->to + uint64_t(k - (a - kBufferWords));
    }
    bench.log.check(drained, "block %" PRIu64 ": held words and first kept word after the return",
                    n);

    // the suffix starts with a word that arrived after the return, and its
    // predecessor had arrived by then
    bench.log.check(offset[b] > to && offset[b - 1] <= to + kOutLat,
                    "block %" PRIu64 ": suffix starts at word %d, presented at %" PRIu64
                    " after the marker, return at %" PRIu64,
                    n, b, offset[b], to);
    printf("    block %" PRIu64 ": kept words %s\n", n, kept.c_str());
  }
  bench.log.check(bench.drops == missing, "%" PRIu64 " drops counted, %" PRIu64 " words missing",
                  bench.drops, missing);

  // the alarm only for the stall past BP_LIMIT
  for (const Stall& st : stalls) {
    bench.log.check(alarm_timing(bench, st.from, st.to),
                    "backpressure alarm timing, stall of %" PRIu64 " cycles", st.to - st.from);
  }
  finish(bench);
}

// flushes during delivery, during priming and between blocks; relock after each
void test_flush(uint64_t seed) {
  OutBench bench("flush", seed);
  bench.apply_reset(4);

  // lock 1: flush in the middle of the second delivered block
  const int p = kPriming;
  uint64_t t = lock_blocks(bench, 10, p + 4, 300, p + 1);
  uint64_t flush1 = bench.blocks[p + 1].marker_cycle + kDelay + 500;
  bench.flush_at(flush1);
  bench.run_until(flush1 + 50);
  size_t after1 = bench.client.size();
  bench.run_until(flush1 + 6000);
  bench.log.check(bench.client.size() == after1, "words after the close of a flushed block");

  // lock 2: flush during a priming block
  const int lock2 = p + 4;
  t = lock_blocks(bench, 10, 3, 300);
  uint64_t flush2 = bench.blocks[lock2].marker_cycle + kDelay + 400;
  bench.flush_at(flush2);
  bench.run_until(flush2 + 100);

  // lock 3: flush between delivered blocks
  const int lock3 = lock2 + 3;
  t = lock_blocks(bench, 10, p + 3, 300);
  // the third block after the priming blocks has started its reads but offered no word yet
  uint64_t flush3 = bench.blocks[lock3 + p + 2].marker_cycle + kDelay + 5;
  bench.flush_at(flush3);
  bench.run_until(flush3 + 100);

  // lock 4: flush with the buffer full, closing word waits for space
  const int lock4 = lock3 + p + 3;
  t = lock_blocks(bench, 10, p + 2, 300);
  uint64_t stall_from = bench.blocks[lock4 + p].marker_cycle + kDelay + 100;
  uint64_t flush4 = stall_from + 200;
  uint64_t stall_to = flush4 + 300;
  bench.ready = [&](uint64_t c) { return c < stall_from || c >= stall_to; };
  bench.flush_at(flush4);
  bench.run_until(stall_to + 200);

  // lock 5: normal delivery resumes with the same latency
  const int lock5 = lock4 + p + 2;
  bench.ready = [](uint64_t) { return true; };
  t = lock_blocks(bench, 10, p + 2, 300);
  bench.run_until(t + kDelay + 1100);

  // expected client blocks: the first two of lock 1 (the second cut), two of lock 3, the first
  // of lock 4 (cut while full) and two of lock 5
  std::vector<Delivery> got = split_blocks(bench.client);
  bench.log.check(got.size() == 7, "%zu client blocks", got.size());
  auto complete = [&](size_t i, uint64_t n, bool timing) {
    if (i >= got.size()) return;
    const Stored& s = bench.blocks[n];
    bench.log.check(whole_block(got[i].words, s.expected, true), "block %" PRIu64 " complete", n);
    if (timing && !got[i].words.empty()) {
      bench.log.check(got[i].words[0].cycle == s.marker_cycle + kFirstWord,
                      "block %" PRIu64 " latency %" PRIu64, n,
                      got[i].words[0].cycle - s.marker_cycle);
    }
  };
  auto cut = [&](size_t i, uint64_t n, const char* what, bool contiguous) {
    if (i >= got.size()) return;
    const Stored& s = bench.blocks[n];
    const auto& w = got[i].words;
    bool ok = w.size() >= 2 && w.back().last && w.back().user && w.back().data == kb::Word256();
    size_t k = 0;
    for (; ok && k + 1 < w.size(); ++k) {
      ok = !w[k].last && !w[k].user && (contiguous ? w[k].data == s.expected[k] : true);
    }
    bench.log.check(ok, "block %" PRIu64 " cut %s: %zu words then the closing word", n, what,
                    w.size() - 1);
  };
  complete(0, p, true);
  cut(1, p + 1, "in delivery", true);
  complete(2, lock3 + p, true);
  complete(3, lock3 + p + 1, true);
  cut(4, lock4 + p, "with the buffer full", true);
  if (got.size() > 4) {
    size_t held = 0;
    for (const ClientWord& w : got[4].words) held += w.cycle >= stall_to;
    bench.log.check(held == kBufferWords + 1, "%zu words after the stall, expected the %d held "
                    "and the closing word", held, kBufferWords);
  }
  complete(5, lock5 + p, true);
  complete(6, lock5 + p + 1, true);
  bench.log.check(bench.priming == uint64_t(p + 0 + p + p + p),
                  "%" PRIu64 " priming blocks counted", bench.priming);
  bench.log.check(bench.delivered == 1 + 2 + 2, "%" PRIu64 " blocks delivered", bench.delivered);
  finish(bench);
}

// a flush with the buffer full and the client stalled on through the relock: the closing word
// waits for the first free place, and the next delivered block is a packet of its own
void test_flush_full(uint64_t seed) {
  OutBench bench("flush_full", seed);
  bench.apply_reset(4);
  const int p = kPriming;
  uint64_t stall_from = ~0ull;
  uint64_t stall_to = ~0ull;
  bench.ready = [&](uint64_t c) { return c < stall_from || c >= stall_to; };

  // lock 1: the stall starts 100 words into the first delivered block and fills the buffer
  uint64_t t = lock_blocks(bench, 10, p + 2, 300);
  stall_from = bench.blocks[p].marker_cycle + kFirstWord + 100;
  const uint64_t flush = stall_from + 200;
  bench.flush_at(flush);
  bench.run_until(flush + 20);
  const uint64_t drops_before = bench.drops;

  // lock 2: the client returns 300 words into its first delivered block
  const uint64_t base = p + 2;
  t = lock_blocks(bench, 10, p + 2, 300, p + 1);
  stall_to = bench.blocks[base + p].marker_cycle + kFirstWord + 300;
  bench.run_until(t + kDelay + 1100);

  std::vector<Delivery> got = split_blocks(bench.client);
  bench.log.check(got.size() == 3, "%zu client blocks, expected 3", got.size());
  if (got.size() != 3) {
    finish(bench);
    return;
  }

  // the cut block: a prefix, the 64 held words and the closing word back to back from the return
  const Stored& cut = bench.blocks[p];
  const auto& w0 = got[0].words;
  bool prefix = w0.size() >= size_t(kBufferWords) + 2;
  for (size_t k = 0; prefix && k + 1 < w0.size(); ++k) {
    prefix = w0[k].data == cut.expected[k] && !w0[k].last && !w0[k].user;
  }
  bench.log.check(prefix, "cut block: %zu words, expected a prefix of the block", w0.size() - 1);
  bool closed = !w0.empty() && w0.back().last && w0.back().user && w0.back().data == kb::Word256();
  bench.log.check(closed, "cut block closed by a zero word with tlast and tuser");
  bool drained = prefix;
  for (int k = 0; drained && k <= kBufferWords; ++k) {
    drained = w0[w0.size() - 1 - kBufferWords + k].cycle == stall_to + uint64_t(k);
  }
  bench.log.check(drained, "held words and the closing word presented from the return, back to back");

  // the first delivered block of lock 2: one suffix of its words, in order, closed by its own tlast
  const Stored& next = bench.blocks[base + p];
  const auto& w1 = got[1].words;
  std::vector<int> index = word_places(w1, next.expected);
  bool suffix = known_words(w1, index) && !index.empty() && index.front() > 0 &&
                index.back() == int(next.expected.size()) - 1;
  for (size_t k = 1; suffix && k < index.size(); ++k) suffix = index[k] == index[k - 1] + 1;
  bench.log.check(suffix, "block %" PRIu64 ": %zu words from word %d, expected one suffix with "
                  "tlast on the last word only", base + p, w1.size(), index.empty() ? -1 : index[0]);
  bench.log.check(!w1.empty() && w1.front().cycle == stall_to + kBufferWords + 1,
                  "block %" PRIu64 ": first kept word presented right after the closing word",
                  base + p);
  bench.log.check(bench.drops - drops_before == next.expected.size() - w1.size(),
                  "%" PRIu64 " drops counted after the relock, %zu words missing",
                  bench.drops - drops_before, next.expected.size() - w1.size());

  // the block after it is whole, behind the backlog the stall left
  bench.log.check(whole_block(got[2].words, bench.blocks[base + p + 1].expected, true),
                  "block %" PRIu64 " complete", base + p + 1);
  bench.log.check(bench.delivered == 2 && bench.priming == uint64_t(2 * p),
                  "delivered %" PRIu64 " priming %" PRIu64 ", expected 2 and %d", bench.delivered,
                  bench.priming, 2 * p);
  finish(bench);
}

// flushes in every cycle around the last word of a block, and after a dropped last word: each
// client packet is one whole block or one prefix closed by the zero word
void test_flush_edges(uint64_t seed) {
  OutBench bench("flush_edges", seed);
  bench.watchdog = 400000;
  bench.apply_reset(4);
  const int p = kPriming;
  uint64_t stall_from = ~0ull;
  uint64_t stall_to = ~0ull;
  bench.ready = [&](uint64_t c) { return c < stall_from || c >= stall_to; };

  // one lock with one delivered block, flushed at a cycle given from its marker word
  std::vector<uint64_t> delivered_blocks;
  auto episode = [&](int64_t flush_after, uint64_t stall_after, uint64_t stall_length) {
    lock_blocks(bench, 10, p + 1, 300);
    uint64_t first = bench.blocks.rbegin()->first;
    delivered_blocks.push_back(first);
    const uint64_t marker = bench.blocks[first].marker_cycle;
    if (stall_length) {
      stall_from = marker + stall_after;
      stall_to = stall_from + stall_length;
    }
    uint64_t end = marker + kDelay + 1200;
    if (flush_after >= 0) {
      bench.flush_at(marker + uint64_t(flush_after));
      end = std::max(end, marker + uint64_t(flush_after) + 20);
    }
    end = std::max(end, stall_to == ~0ull ? 0 : stall_to + 100);
    bench.run_until(end);
  };

  // a clean block gives the cycle of its last word
  episode(-1, 0, 0);
  const Stored& reference = bench.blocks[delivered_blocks[0]];
  uint64_t last_offset = bench.client.empty() ? 0 : bench.client.back().cycle - reference.marker_cycle;
  bench.log.check(bench.client.size() == size_t(kWords), "reference block: %zu words",
                  bench.client.size());
  bench.flush_at(bench.cycle + 5);
  bench.run_until(bench.cycle + 20);

  // flushes from 12 cycles before the last word is presented to 2 cycles after it
  for (int64_t d = -12; d <= 2; ++d) {
    episode(int64_t(last_offset) + d, 0, 0);
    bench.flush_at(bench.cycle + 5);
    bench.run_until(bench.cycle + 20);
  }

  // a stall of 400 cycles from 200 before the last word drops it, and the flush comes while
  // the client is still stalled
  const uint64_t dropped_episode = delivered_blocks.size();
  episode(int64_t(last_offset) + 100, last_offset - 200, 400);
  bench.flush_at(bench.cycle + 5);
  bench.run_until(bench.cycle + 20);

  // a last clean block
  stall_from = ~0ull;
  stall_to = ~0ull;
  episode(-1, 0, 0);

  std::vector<Delivery> got = split_blocks(bench.client);
  bench.log.check(got.size() == delivered_blocks.size(), "%zu client packets, expected %zu",
                  got.size(), delivered_blocks.size());
  int closed = 0;
  for (size_t i = 0; i < got.size() && i < delivered_blocks.size(); ++i) {
    const Stored& s = bench.blocks[delivered_blocks[i]];
    const auto& w = got[i].words;
    bool whole = whole_block(w, s.expected, false) && !w.back().user;
    bool cut = w.size() >= 1 && w.back().last && w.back().user && w.back().data == kb::Word256();
    if (cut) {
      // kept words in order, from word 0, with the dropped run missing
      size_t next = 0;
      for (size_t k = 0; cut && k + 1 < w.size(); ++k) {
        while (next < s.expected.size() && s.expected[next] != w[k].data) ++next;
        cut = next < s.expected.size() && !w[k].last && !w[k].user;
        ++next;
      }
    }
    closed += cut;
    bench.log.check(whole || cut, "packet %zu (block %" PRIu64 "): %zu words, neither the whole "
                    "block nor its kept words closed by the zero word", i, delivered_blocks[i],
                    w.size());
  }
  if (got.size() > dropped_episode) {
    const auto& w = got[dropped_episode].words;
    bench.log.check(w.back().user && w.size() < size_t(kWords),
                    "block with its last word dropped is closed by the zero word");
  }
  printf("    %d of %zu packets closed by the zero word\n", closed, delivered_blocks.size());
  bench.log.check(closed > 1 && closed < int(delivered_blocks.size()) - 2,
                  "%d of %zu packets closed by the zero word", closed, delivered_blocks.size());
  finish(bench);
}

// reset in mid delivery, then a new lock
void test_reset(uint64_t seed) {
  OutBench bench("reset", seed);
  bench.apply_reset(4);
  const int blocks = kPriming + 2;
  uint64_t t = lock_blocks(bench, 10, blocks, 300);
  bench.run_until(bench.blocks[kPriming].marker_cycle + kDelay + 400);
  size_t before = bench.client.size();
  bench.apply_reset(3);
  t = lock_blocks(bench, 1, blocks, 300);
  bench.run_until(t + kDelay + 1100);
  std::vector<ClientWord> tail(bench.client.begin() + before, bench.client.end());
  std::vector<Delivery> got = split_blocks(tail);
  bench.log.check(got.size() == 2, "%zu blocks after reset", got.size());
  for (size_t i = 0; i < got.size() && i < 2; ++i) {
    const Stored& s = bench.blocks[blocks + kPriming + i];
    bench.log.check(whole_block(got[i].words, s.expected, false), "block %zu after reset",
                    kPriming + i);
    bench.log.check(!got[i].words.empty() &&
                        got[i].words[0].cycle == s.marker_cycle + kFirstWord,
                    "latency after reset");
  }
  finish(bench);
}

// cycles of block_delivered in [from, to)
std::vector<uint64_t> pulses(const OutBench& bench, uint64_t from, uint64_t to) {
  std::vector<uint64_t> seen;
  for (uint64_t c : bench.delivered_cycles) {
    if (c >= from && c < to) seen.push_back(c);
  }
  return seen;
}

std::string cycle_list(const std::vector<uint64_t>& cycles) {
  if (cycles.empty()) return "no cycle";
  std::string text;
  for (uint64_t c : cycles) text += (text.empty() ? "" : " ") + std::to_string(c);
  return text;
}

// A delivered block counts in the cycle after its last word enters the buffer. That cycle W is
// found from the presentation of the last word to a ready client behind an empty buffer. The
// last row of a full block completes its last two words, so the second to last enters in W - 1
// and the last waits to W. A justified block ends on a word of its own.
void test_block_count(uint64_t seed) {
  OutBench bench("block_count", seed);
  bench.apply_reset(4);
  const int p = kPriming;
  uint64_t t = lock_blocks(bench, 10, p + 3, 300, p + 1);
  bench.run_until(t + kDelay + 1100);

  std::vector<Delivery> got = split_blocks(bench.client);
  bench.log.check(got.size() == 3, "%zu client blocks, expected 3", got.size());
  for (size_t i = 0; i < got.size() && i < 3; ++i) {
    const uint64_t n = p + i;
    const Stored& s = bench.blocks[n];
    const auto& w = got[i].words;
    const bool justified = (s.header >> kJustifyBit) & 1;
    if (w.empty()) continue;
    bool whole = whole_block(w, s.expected, true) && w.front().cycle == s.marker_cycle + kFirstWord;
    bench.log.check(whole, "block %" PRIu64 ": %zu words from %" PRIu64 " cycles after the marker, "
                    "expected %zu from %" PRIu64, n, w.size(), w.front().cycle - s.marker_cycle,
                    s.expected.size(), kFirstWord);
    if (w.size() < 2) continue;

    const uint64_t last = w.back().cycle;
    const uint64_t entry = last - kEntryLat;
    if (!justified) {
      bench.log.check(w[w.size() - 2].cycle + 1 == last,
                      "block %" PRIu64 ": words %zu and %zu presented in %" PRIu64 " and %" PRIu64
                      ", expected back to back", n, w.size() - 2, w.size() - 1,
                      w[w.size() - 2].cycle, last);
    }
    const uint64_t from = i == 0 ? 0 : w.front().cycle;
    const uint64_t to = i + 1 < got.size() ? got[i + 1].words.front().cycle : bench.cycle;
    std::vector<uint64_t> seen = pulses(bench, from, to);
    bench.log.check(seen.size() == 1 && seen[0] == entry + 1,
                    "block %" PRIu64 " (%zu words, JUSTIFY %d, client ready): last word presented "
                    "in %" PRIu64 ", so it entered the buffer in W = %" PRIu64 ". block_delivered "
                    "expected in W + 1 = %" PRIu64 " only, seen in %s", n, w.size(), justified,
                    last, entry, entry + 1, cycle_list(seen).c_str());
  }
  bench.log.check(bench.delivered == 3 && bench.priming == uint64_t(p),
                  "delivered %" PRIu64 " priming %" PRIu64 ", expected 3 and %d", bench.delivered,
                  bench.priming, p);
  bench.log.check(bench.drops == 0, "%" PRIu64 " words dropped", bench.drops);
  finish(bench);
}

// A flush in each cycle from W - 2 to W + 2 of a full block, W the cycle in which its last word
// enters the buffer. The words that entered before the flush are kept. The block counts in W + 1
// when its last word entered, and never when the flush closed it with the zero word.
void test_block_count_flush(uint64_t seed) {
  OutBench bench("block_count_flush", seed);
  bench.watchdog = 200000;
  bench.apply_reset(4);
  const int p = kPriming;

  // one lock with one delivered block, flushed at a cycle given from its marker word, and a
  // flush after it to end the lock
  struct Episode {
    uint64_t marker;
    size_t words;
    size_t pulses;
  };
  auto episode = [&](int64_t flush_after) {
    Episode e{0, bench.client.size(), bench.delivered_cycles.size()};
    lock_blocks(bench, 10, p + 1, 300);
    e.marker = bench.blocks.rbegin()->second.marker_cycle;
    if (flush_after >= 0) bench.flush_at(e.marker + uint64_t(flush_after));
    bench.run_until(e.marker + kDelay + 1200);
    bench.flush_at(bench.cycle + 5);
    bench.run_until(bench.cycle + 20);
    return e;
  };

  // entry of every word of a clean block, relative to its marker word
  Episode clean = episode(-1);
  const Stored& reference = bench.blocks.rbegin()->second;
  std::vector<ClientWord> words(bench.client.begin() + clean.words, bench.client.end());
  bool whole = whole_block(words, reference.expected, true) && words.back().last;
  bench.log.check(whole, "reference block: %zu words, expected the %zu of the block", words.size(),
                  reference.expected.size());
  if (!whole) {
    finish(bench);
    return;
  }
  std::vector<uint64_t> entry;
  for (const ClientWord& w : words) entry.push_back(w.cycle - kEntryLat - clean.marker);
  const uint64_t last_entry = entry.back();
  const int count = int(entry.size());

  for (int d = -2; d <= 2; ++d) {
    const uint64_t flush_after = last_entry + d;
    Episode e = episode(int64_t(flush_after));
    const Stored& s = bench.blocks.rbegin()->second;
    const uint64_t flush = e.marker + flush_after;
    const uint64_t w_cycle = e.marker + last_entry;
    std::vector<ClientWord> got(bench.client.begin() + e.words, bench.client.end());

    // the words that entered before the flush, and the zero word when the last was not one
    int kept = 0;
    while (kept < count && entry[kept] < flush_after) ++kept;
    const bool closed = kept < count;
    bool ok = got.size() == size_t(kept + closed);
    for (int k = 0; ok && k < kept; ++k) {
      ok = got[k].data == s.expected[k] && !got[k].user && got[k].last == (k + 1 == count);
    }
    if (ok && closed) {
      const ClientWord& z = got.back();
      ok = z.data == kb::Word256() && z.last && z.user && z.cycle == flush + 1 + kEntryLat;
    }
    std::string want_words = closed ? ", then the zero word with tlast and tuser in " +
                                          std::to_string(flush + 1 + kEntryLat)
                                    : " with tlast on the last";
    std::string seen_words = std::to_string(got.size()) + " words";
    if (!got.empty()) {
      seen_words += std::string(", the last ") + (got.back().user ? "with" : "without") +
                    " tuser in " + std::to_string(got.back().cycle);
    }
    bench.log.check(ok, "flush in W %+d (cycle %" PRIu64 "), W = %" PRIu64 ": expected words 0 to "
                    "%d%s, seen %s", d, flush, w_cycle, kept - 1, want_words.c_str(),
                    seen_words.c_str());

    std::vector<uint64_t> seen(bench.delivered_cycles.begin() + e.pulses,
                               bench.delivered_cycles.end());
    std::vector<uint64_t> expected;
    if (!closed) expected.push_back(w_cycle + 1);
    std::string want_count = closed ? "in no cycle" : "in W + 1 = " + std::to_string(w_cycle + 1) +
                                                          " only";
    bench.log.check(seen == expected, "flush in W %+d (cycle %" PRIu64 "), last word due to "
                    "enter in W = %" PRIu64 ": %s. block_delivered expected %s, seen in %s", d,
                    flush, w_cycle, closed ? "the flush closed the block" : "the last word entered "
                    "before the flush", want_count.c_str(), cycle_list(seen).c_str());
  }
  bench.log.check(bench.drops == 0, "%" PRIu64 " words dropped", bench.drops);
  finish(bench);
}

}  // namespace

int main(int argc, char** argv) {
  return run_cases(argc, argv,
                   {
                       {"stream", test_stream, 21},     {"backpressure", test_backpressure, 22},
                       {"stall", test_stall, 23},       {"flush", test_flush, 24},
                       {"reset", test_reset, 25},       {"long_stall", test_long_stall, 26},
                       {"flush_full", test_flush_full, 27},  {"flush_edges", test_flush_edges, 28},
                       {"block_count", test_block_count, 29},
                       {"block_count_flush", test_block_count_flush, 30},
                   });
}
