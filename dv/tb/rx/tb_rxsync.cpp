#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vkb_rxsync.h"
#include "rx_bench.h"

namespace {

using namespace rx;

// frame and receive rules
constexpr int kRows = 510;
constexpr int kLineWidth = 320;
constexpr uint64_t kBlockBits = uint64_t(kRows) * kRows;
constexpr uint64_t kMarker = 0xF3A51C6E0B97ull;
constexpr int kMarkerWidth = 48;
constexpr int kTolerance = 6;
constexpr int kLockGood = 2;
constexpr int kLockBad = 4;
constexpr int kRowTimeout = 64;
constexpr int kClearCycles = 192;
// the window takes the first row of a block this many cycles after the last of the one before
constexpr uint64_t kActivationGap = 5;

// a row completes two cycles after the line word that holds its last bit
constexpr uint64_t kRowLatency = 2;

enum Cause { kLol = 0, kRate = 1, kLineStop = 2, kDisable = 3 };
const char* cause_name(int c) {
  static const char* names[] = {"LOL", "RATE", "LINE_STOP", "DISABLE"};
  return names[c & 3];
}

// the received bit stream; bit b of line word w is stream bit 320 w + b
class Stream {
 public:
  uint64_t bits() const { return bits_; }
  bool bit(uint64_t i) const { return (data_[i >> 6] >> (i & 63)) & 1; }
  void append(uint64_t value, int count) {
    for (int k = 0; k < count; ++k) push((value >> k) & 1);
  }
  void random(uint64_t count, std::mt19937_64& rng) {
    while (count && (bits_ & 63)) {
      push(rng() & 1);
      --count;
    }
    while (count >= 64) {
      data_.push_back(rng());
      bits_ += 64;
      count -= 64;
    }
    while (count) {
      push(rng() & 1);
      --count;
    }
  }
  // a block: marker with some bits inverted, then random content
  uint64_t block(int errors, std::mt19937_64& rng) {
    uint64_t start = bits_;
    uint64_t flips = 0;
    while (__builtin_popcountll(flips) < errors) flips |= uint64_t(1) << (rng() % kMarkerWidth);
    append(kMarker ^ flips, kMarkerWidth);
    random(kBlockBits - kMarkerWidth, rng);
    return start;
  }
  uint64_t words() const { return bits_ / kLineWidth; }
  void word(uint64_t w, uint32_t* out) const {
    for (int i = 0; i < 10; ++i) out[i] = 0;
    uint64_t base = w * kLineWidth;
    for (int b = 0; b < kLineWidth; ++b) {
      if (bit(base + b)) out[b >> 5] |= 1u << (b & 31);
    }
  }

 private:
  void push(bool v) {
    if ((bits_ & 63) == 0) data_.push_back(0);
    if (v) data_.back() |= uint64_t(1) << (bits_ & 63);
    ++bits_;
  }
  std::vector<uint64_t> data_;
  uint64_t bits_ = 0;
};

// line pacing
struct LineConfig {
  enum Mode { kNominal, kFull, kRandom };
  explicit LineConfig(Mode line_mode = kNominal) : mode(line_mode) {}
  Mode mode;
  double probability = 0.8;
  double burst_probability = 0.0;
  int burst_max = 0;
};

class Line {
 public:
  Line(const Stream* stream, const LineConfig& config, uint64_t seed)
      : stream_(stream), config_(config), rng_(seed) {}

  // decides this cycle's word; false once the stream is used up
  bool next(uint64_t cycle, uint32_t* data, uint64_t* index) {
    if (hold_until_ > cycle) return false;
    bool valid = false;
    switch (config_.mode) {
      case LineConfig::kFull:
        valid = true;
        break;
      case LineConfig::kNominal:
        // 260,100 bits per 974.8 cycles
        acc_ += 1300500;
        if (acc_ >= 1559680) {
          acc_ -= 1559680;
          valid = true;
        }
        break;
      case LineConfig::kRandom: {
        std::uniform_real_distribution<double> coin(0.0, 1.0);
        if (config_.burst_probability > 0 && coin(rng_) < config_.burst_probability) {
          hold_until_ = cycle + 1 + rng_() % config_.burst_max;
          return false;
        }
        valid = coin(rng_) < config_.probability;
        break;
      }
    }
    if (!valid || next_word_ >= stream_->words()) return false;
    stream_->word(next_word_, data);
    *index = next_word_;
    word_cycle_.push_back(cycle);
    ++next_word_;
    return true;
  }
  void pause(uint64_t until) { hold_until_ = until; }
  uint64_t words_sent() const { return next_word_; }
  bool done() const { return next_word_ >= stream_->words(); }
  uint64_t cycle_of_word(uint64_t w) const { return w < word_cycle_.size() ? word_cycle_[w] : UINT64_MAX; }
  uint64_t cycle_of_bit(uint64_t b) const { return cycle_of_word(b / kLineWidth); }

 private:
  const Stream* stream_;
  LineConfig config_;
  std::mt19937_64 rng_;
  uint64_t acc_ = 0;
  uint64_t next_word_ = 0;
  uint64_t hold_until_ = 0;
  std::vector<uint64_t> word_cycle_;
};

struct Row {
  uint64_t cycle;
  int index;
  bool block0;
  std::array<uint32_t, 16> data;
};

struct Event {
  uint64_t cycle;
  int value;
};

// expected lock episodes from the marker rules
struct Episode {
  int lock_marker = -1;
  int end_marker = -1;  // marker whose compare ends it (loss of lock)
};

std::vector<Episode> expected_episodes(const std::vector<int>& errors, int first = 0) {
  std::vector<Episode> out;
  enum { kHunt, kConfirm, kLock } state = kHunt;
  int good = 0;
  int bad = 0;
  for (int k = first; k < int(errors.size()); ++k) {
    int e = errors[k];
    switch (state) {
      case kHunt:
        if (e == 0) {
          state = kConfirm;
          good = 0;
        }
        break;
      case kConfirm:
        if (e <= kTolerance) {
          if (++good == kLockGood) {
            state = kLock;
            bad = 0;
            Episode ep;
            ep.lock_marker = k;
            out.push_back(ep);
          }
        } else {
          state = kHunt;
        }
        break;
      case kLock:
        if (e <= kTolerance) {
          bad = 0;
        } else if (++bad == kLockBad) {
          out.back().end_marker = k;
          state = kHunt;
        }
        break;
    }
  }
  return out;
}

class Bench : public UnitBench<Vkb_rxsync> {
 public:
  Bench(const std::string& name, uint64_t seed) : UnitBench(name, seed, 200000) {}

  bool enable = false;
  bool random_ready = true;
  bool clearing_pulses = false;
  std::vector<Row> rows;
  std::vector<Event> marks;
  std::vector<Event> flushes;
  std::vector<Event> locks;
  bool state_left_hunt = false;

  // marker timing for the retirement model: stream position of each marker
  const Line* line = nullptr;
  std::vector<uint64_t> marker_positions;
  std::vector<int> lock_markers;  // lock marker of each expected episode

  void run(uint64_t cycles, const std::function<void()>& each = nullptr) {
    for (uint64_t k = 0; k < cycles; ++k) {
      if (each) each();
      step();
    }
  }

  void set_line(Line* l) { driver_ = l; line = l; }

  void step() {
    auto& t = begin_cycle();
    t.rst_n = !reset;
    t.rx_enable = enable && !reset;
    uint32_t data[10];
    uint64_t index = 0;
    bool valid = false;
    if (!reset && driver_) valid = driver_->next(cycle, data, &index);
    t.s_line_valid = valid;
    if (valid) {
      for (int i = 0; i < 10; ++i) t.s_line_data[i] = data[i];
    } else {
      for (int i = 0; i < 10; ++i) t.s_line_data[i] = uint32_t(rng_());
    }
    bool clearing = cycle < clear_until_;
    if (clearing_pulses && !clearing && (rng_() % 400) == 0) pulse_until_ = cycle + 1 + rng_() % 4;
    t.win_clearing = clearing || cycle < pulse_until_;
    t.row_ready = 0;
    t.clk = 0;
    t.eval();

    bool ready = window_ready();
    t.row_ready = ready;
    t.eval();

    if (reset && cycle > reset_start_ + 1) {
      log.check(!t.row_valid && !t.mark_valid && !t.flush && !t.lock_event,
                "outputs active in reset at cycle %" PRIu64, cycle);
    }
    // registers hold random values until the first reset edge
    bool live = !reset;
    if (live && t.rx_state != 0) state_left_hunt = true;
    if (live && t.row_valid && t.row_ready) {
      Row row;
      row.cycle = cycle;
      row.index = t.row_index;
      row.block0 = t.row_block0;
      for (int i = 0; i < 16; ++i) row.data[i] = t.row_data[i];
      rows.push_back(row);
      ++episode_rows_;
      after_row(row);
    }
    if (live && t.mark_valid) marks.push_back({cycle, int(t.mark_block)});
    if (live && t.lock_event) {
      locks.push_back({cycle, 0});
      episode_rows_ = 0;
      episode_ = int(locks.size()) - 1;
    }
    if (live && t.flush) {
      flushes.push_back({cycle, int(t.flush_cause)});
      clear_until_ = cycle + 1 + kClearCycles;
      episode_ = -1;
    }
    end_cycle();
  }

  void apply_reset(int cycles) {
    hold_reset(cycles, [this] { step(); });
    clear_until_ = cycle + kClearCycles;
    episode_ = -1;
  }

  uint64_t marker_cycle(int k) const { return line->cycle_of_bit(marker_positions[k]); }

  // retirement reads of the block six before the arriving one gate its rows
  bool window_ready() {
    if (random_ready && (rng_() % 10) == 0) return false;
    if (cycle < block_gap_until_) return false;
    if (episode_ < 0 || episode_ >= int(lock_markers.size())) return true;
    uint64_t row = episode_rows_;
    uint64_t block = row / kRows;
    int r = int(row % kRows);
    if (block < 6) return true;
    int old_marker = lock_markers[episode_] + int(block) - 6;
    uint64_t read = marker_cycle(old_marker) + kDelay + read_offset(r) + kReadLat;
    return cycle > read;
  }

  // a block other than block 0 holds the next row back until its set is active
  void after_row(const Row& row) {
    if (row.index == kRows - 1 && !row.block0) block_gap_until_ = row.cycle + kActivationGap;
  }

  bool row_matches(const Row& row, const Stream& stream, uint64_t start) const {
    for (int b = 0; b < kRows; ++b) {
      bool got = (row.data[b >> 5] >> (b & 31)) & 1;
      if (got != stream.bit(start + b)) return false;
    }
    return true;
  }

 private:
  Line* driver_ = nullptr;
  uint64_t clear_until_ = 0;
  uint64_t pulse_until_ = 0;
  uint64_t block_gap_until_ = 0;
  uint64_t episode_rows_ = 0;
  int episode_ = -1;
};

// rows, marks and lock of one episode against the stream
void check_episode(Bench& bench, const Stream& stream, int episode, int lock_marker,
                   uint64_t end_cycle, bool all_rows_until, uint64_t expect_rows,
                   uint64_t timed_rows = 0) {
  Log& log = bench.log;
  uint64_t lock_cycle = bench.locks.size() > size_t(episode) ? bench.locks[episode].cycle : 0;
  uint64_t t0 = bench.marker_cycle(lock_marker);
  log.check(bench.locks.size() > size_t(episode), "episode %d: no lock", episode);
  if (bench.locks.size() <= size_t(episode)) return;
  log.check(lock_cycle > t0 + 5 && lock_cycle <= t0 + kMarkLat,
            "episode %d: lock at cycle %" PRIu64 ", marker %d word at %" PRIu64, episode,
            lock_cycle, lock_marker, t0);

  // marks: every marker from the lock marker until the end
  std::vector<Event> expect;
  for (int k = lock_marker;; ++k) {
    // the boundary is kept past the last block of the stream
    uint64_t t = bench.line->cycle_of_bit(bench.marker_positions[lock_marker] +
                                          uint64_t(k - lock_marker) * kBlockBits);
    if (t == UINT64_MAX || t + kMarkLat >= end_cycle) break;
    expect.push_back({t + kMarkLat, std::min(k - lock_marker, 3)});
  }
  std::vector<Event> got;
  for (const Event& m : bench.marks) {
    if (m.cycle > t0 && m.cycle < end_cycle) got.push_back(m);
  }
  bool same = got.size() == expect.size();
  for (size_t i = 0; same && i < got.size(); ++i) {
    same = got[i].cycle == expect[i].cycle && got[i].value == expect[i].value;
  }
  log.check(same, "episode %d: %zu marks, expected %zu (first expected at %" PRIu64 ")", episode,
            got.size(), expect.size(), expect.empty() ? 0 : expect[0].cycle);
  if (!same) {
    for (size_t i = 0; i < std::max(got.size(), expect.size()) && i < 4; ++i) {
      printf("    mark %zu: got %" PRIu64 "/%d expected %" PRIu64 "/%d\n", i,
             i < got.size() ? got[i].cycle : 0, i < got.size() ? got[i].value : -1,
             i < expect.size() ? expect[i].cycle : 0, i < expect.size() ? expect[i].value : -1);
    }
  }

  // rows: the stream from the lock marker, in order
  uint64_t start = bench.marker_positions[lock_marker];
  uint64_t count = 0;
  int bad = 0;
  int late = 0;
  uint64_t due = lock_cycle;
  for (const Row& row : bench.rows) {
    if (row.cycle <= lock_cycle - 1 || row.cycle >= end_cycle) continue;
    // with a ready window, each row moves as soon as it is complete and the earlier ones have gone
    if (count < timed_rows) {
      uint64_t complete = bench.line->cycle_of_bit(start + (count + 1) * kRows - 1);
      due = std::max(std::max(due, complete + kRowLatency + 1), lock_cycle);
      if (row.cycle != due && late++ < 3) {
        printf("    row %" PRIu64 " moved at %" PRIu64 ", due at %" PRIu64 "\n", count, row.cycle,
               due);
      }
      ++due;
    }
    uint64_t block = count / kRows;
    int r = int(count % kRows);
    bool ok = row.index == r && row.block0 == (block == 0) &&
              bench.row_matches(row, stream, start + count * kRows);
    if (!ok && bad++ < 3) {
      printf("    row %" PRIu64 " (block %" PRIu64 " row %d) at cycle %" PRIu64
             ": index %d block0 %d data %s\n",
             count, block, r, row.cycle, row.index, row.block0,
             bench.row_matches(row, stream, start + count * kRows) ? "ok" : "wrong");
    }
    ++count;
  }
  log.check(bad == 0, "episode %d: %d of %" PRIu64 " rows wrong", episode, bad, count);
  log.check(late == 0, "episode %d: %d rows not moved when due", episode, late);
  if (all_rows_until) {
    log.check(count == expect_rows, "episode %d: %" PRIu64 " rows, expected %" PRIu64, episode,
              count, expect_rows);
  } else {
    log.check(count >= expect_rows, "episode %d: %" PRIu64 " rows, expected at least %" PRIu64,
              episode, count, expect_rows);
  }
}

void check_flushes(Bench& bench, const std::vector<int>& causes) {
  std::string got;
  std::string want;
  for (const Event& f : bench.flushes) got += std::string(cause_name(f.value)) + " ";
  for (int c : causes) want += std::string(cause_name(c)) + " ";
  bench.log.check(got == want, "flushes [%s], expected [%s]", got.c_str(), want.c_str());
}

// rows that complete on the line from a marker to the end of the stream
uint64_t complete_rows(const Stream& stream, uint64_t start) {
  return (stream.words() * kLineWidth - start) / kRows;
}

// the cycle after which no row completes on the line
uint64_t last_row_word_cycle(const Bench& bench, const Stream& stream, int lock_marker) {
  uint64_t start = bench.marker_positions[lock_marker];
  uint64_t rows = (stream.words() * kLineWidth - start) / kRows;
  uint64_t last_bit = start + rows * kRows - 1;
  return bench.line->cycle_of_bit(last_bit);
}

// the flush follows the 64th cycle without a row
void check_line_stop(Bench& bench, const Stream& stream, int lock_marker, uint64_t stop) {
  uint64_t last = last_row_word_cycle(bench, stream, lock_marker);
  bench.log.check(stop == last + kRowLatency + kRowTimeout + 1,
                  "line stop flush %" PRIu64 " cycles after the last row word", stop - last);
}

// random lead bits, one block per marker error count and one line word of random tail
void marked_stream(Bench& bench, Stream& stream, uint64_t lead, const std::vector<int>& errors) {
  stream.random(lead, bench.rng());
  for (int e : errors) bench.marker_positions.push_back(stream.block(e, bench.rng()));
  stream.random(kLineWidth, bench.rng());
}

void clean_stream(Bench& bench, Stream& stream, uint64_t lead, int blocks) {
  marked_stream(bench, stream, lead, std::vector<int>(blocks, 0));
}

// out of reset and enabled, with the line connected
void start(Bench& bench, Line& line) {
  bench.set_line(&line);
  bench.apply_reset(4);
  bench.enable = true;
}

// the whole stream, or up to a cycle limit, then tail cycles
void send_all(Bench& bench, const Line& line, uint64_t tail, uint64_t limit = UINT64_MAX) {
  while (!line.done() && bench.cycle < limit) bench.step();
  bench.run(tail);
}

// the episode ended by a line stop after the last row of the stream, and the cycle of that flush
uint64_t check_stream_end(Bench& bench, const Stream& stream, int lock_marker) {
  check_flushes(bench, {kLineStop});
  uint64_t stop = bench.flushes.empty() ? bench.cycle : bench.flushes[0].cycle;
  check_episode(bench, stream, 0, lock_marker, stop, true,
                complete_rows(stream, bench.marker_positions[lock_marker]));
  return stop;
}

void finish(Bench& bench) {
  if (bench.log.errors && getenv("RX_TRACE")) {
    for (const Event& e : bench.locks) printf("    lock at %" PRIu64 "\n", e.cycle);
    for (const Event& e : bench.flushes) printf("    flush %s at %" PRIu64 "\n", cause_name(e.value), e.cycle);
    for (size_t i = 0; i < bench.marks.size() && i < 20; ++i) printf("    mark %d at %" PRIu64 "\n", bench.marks[i].value, bench.marks[i].cycle);
    for (size_t k = 0; k < bench.marker_positions.size(); ++k) printf("    marker %zu at bit %" PRIu64 " word cycle %" PRIu64 "\n", k, bench.marker_positions[k], bench.marker_cycle(int(k)));
    printf("    rows %zu, cycle %" PRIu64 "\n", bench.rows.size(), bench.cycle);
  }
  bench.log.check(!bench.assertion_failed(), "assertion failed in the checker");
  printf("%s %s\n", bench.log.errors ? "FAIL" : "PASS", bench.log.test.c_str());
}

// a long locked run at the nominal rate, ending in a line stop
void test_nominal(uint64_t seed) {
  Bench bench("nominal", seed);
  Stream stream;
  const int blocks = 14;
  clean_stream(bench, stream, 4000 + seed % 977, blocks);
  Line line(&stream, LineConfig(LineConfig::kNominal), seed);
  bench.lock_markers = {2};
  start(bench, line);
  uint64_t limit = bench.cycle + blocks * 1000 + 2000;
  send_all(bench, line, 200, limit);
  bench.log.check(bench.cycle < limit, "watchdog: stream not sent");

  check_line_stop(bench, stream, 2, check_stream_end(bench, stream, 2));
  finish(bench);
}

// lock at every bit offset of the marker within a word
void test_offsets(uint64_t seed) {
  Bench bench("offsets", seed);
  bench.watchdog = 1200000;
  bench.random_ready = false;
  bench.apply_reset(4);
  int bad_offsets = 0;
  for (int offset = 0; offset < kLineWidth; ++offset) {
    Stream stream;
    stream.random(2 * kLineWidth + offset, bench.rng());
    std::vector<uint64_t> positions;
    for (int k = 0; k < 2; ++k) positions.push_back(stream.block(0, bench.rng()));
    positions.push_back(stream.bits());
    stream.append(kMarker, kMarkerWidth);
    stream.random(12 * kRows + kLineWidth, bench.rng());
    LineConfig config;
    config.mode = offset % 3 == 0 ? LineConfig::kNominal
                                  : offset % 3 == 1 ? LineConfig::kFull : LineConfig::kRandom;
    config.probability = 0.85;
    config.burst_probability = 0.01;
    config.burst_max = 6;
    Line line(&stream, config, seed + offset);
    size_t rows_before = bench.rows.size();
    size_t marks_before = bench.marks.size();
    size_t locks_before = bench.locks.size();
    size_t flushes_before = bench.flushes.size();
    bench.set_line(&line);
    bench.marker_positions = positions;
    bench.lock_markers.assign(bench.locks.size(), 0);
    bench.lock_markers.push_back(2);
    bench.enable = true;
    uint64_t limit = bench.cycle + 3 * 1000 + 200;
    while (!line.done() && bench.cycle < limit) bench.step();
    bench.run(kRowLatency + 2);

    // lock, mark of block 0 and the first rows
    bool ok = bench.locks.size() == locks_before + 1;
    uint64_t t2 = bench.marker_cycle(2);
    ok = ok && bench.marks.size() == marks_before + 1 &&
         bench.marks.back().cycle == t2 + kMarkLat && bench.marks.back().value == 0;
    size_t rows = bench.rows.size() - rows_before;
    ok = ok && rows >= 10 && bench.flushes.size() == flushes_before;
    uint64_t due = bench.locks.empty() ? 0 : bench.locks.back().cycle;
    for (size_t i = 0; ok && i < rows; ++i) {
      const Row& row = bench.rows[rows_before + i];
      uint64_t complete = line.cycle_of_bit(positions[2] + (i + 1) * kRows - 1);
      due = std::max(due, complete + kRowLatency + 1);
      ok = row.index == int(i) && row.block0 && row.cycle == due &&
           bench.row_matches(row, stream, positions[2] + i * kRows);
      ++due;
    }

    // disable flushes in the next cycle
    bench.enable = false;
    uint64_t off = bench.cycle;
    bench.step();
    bench.set_line(nullptr);
    bench.step();
    ok = ok && bench.flushes.size() == flushes_before + 1 &&
         bench.flushes.back().cycle == off + 1 && bench.flushes.back().value == kDisable;
    if (!ok && bad_offsets++ < 4) {
      printf("  [offsets] offset %d: locks %zu marks %zu rows %zu flushes %zu\n", offset,
             bench.locks.size() - locks_before, bench.marks.size() - marks_before, rows,
             bench.flushes.size() - flushes_before);
    }
    bench.log.check(ok, "offset %d", offset);
  }
  finish(bench);
}

// marker errors in every state
void test_marker_errors(uint64_t seed) {
  Bench bench("marker_errors", seed);
  Stream stream;
  std::vector<int> errors = {1, 0, 6, 7, 0, 3, 6, 7, 10, 48, 0, 7, 7, 20, 7, 0, 0, 0, 0, 0};
  marked_stream(bench, stream, 3000, errors);
  std::vector<Episode> episodes = expected_episodes(errors);
  bench.log.check(episodes.size() == 2 && episodes[0].lock_marker == 6 &&
                      episodes[0].end_marker == 14 && episodes[1].lock_marker == 17,
                  "marker model");
  Line line(&stream, LineConfig(LineConfig::kNominal), seed);
  for (const Episode& e : episodes) bench.lock_markers.push_back(e.lock_marker);
  start(bench, line);
  send_all(bench, line, 200, bench.cycle + errors.size() * 1000 + 2000);

  check_flushes(bench, {kLol, kLineStop});
  if (bench.flushes.size() == 2) {
    uint64_t lol = bench.flushes[0].cycle;
    uint64_t t14 = bench.marker_cycle(14);
    bench.log.check(lol > t14 && lol < t14 + kMarkLat,
                    "loss of lock %" PRIu64 " cycles after the fourth bad marker word", lol - t14);
    check_episode(bench, stream, 0, 6, lol, false, 7 * kRows);
    check_episode(bench, stream, 1, 17, bench.flushes[1].cycle, true,
                  complete_rows(stream, bench.marker_positions[17]));
    check_line_stop(bench, stream, 17, bench.flushes[1].cycle);
  }
  finish(bench);
}

// random bits never lock
void test_random(uint64_t seed) {
  Bench bench("random", seed);
  Stream stream;
  stream.random(8 * kBlockBits, bench.rng());
  Line line(&stream, LineConfig(LineConfig::kFull), seed);
  start(bench, line);
  send_all(bench, line, 100);
  bench.log.check(!bench.state_left_hunt, "left HUNT on random bits");
  bench.log.check(bench.rows.empty() && bench.marks.empty() && bench.locks.empty() &&
                      bench.flushes.empty(),
                  "rows %zu marks %zu locks %zu flushes %zu on random bits", bench.rows.size(),
                  bench.marks.size(), bench.locks.size(), bench.flushes.size());
  finish(bench);
}

// a line faster than the transmit pacing fills the ingress buffer
void test_fast(uint64_t seed) {
  Bench bench("fast_line", seed);
  Stream stream;
  clean_stream(bench, stream, 2000, 10);
  Line line(&stream, LineConfig(LineConfig::kFull), seed);
  bench.lock_markers = {2};
  bench.random_ready = false;
  start(bench, line);
  send_all(bench, line, 200);
  check_flushes(bench, {kRate});
  if (!bench.flushes.empty()) {
    uint64_t rate = bench.flushes[0].cycle;
    bench.log.check(rate > bench.marker_cycle(8) && rate < bench.marker_cycle(9),
                    "rate alarm at %" PRIu64 ", block 6 marker at %" PRIu64, rate,
                    bench.marker_cycle(8));
    check_episode(bench, stream, 0, 2, rate, false, 6 * kRows, kRows);
  }
  finish(bench);
}

// a slow line with gaps, and clear pulses from the window
void test_gaps(uint64_t seed) {
  Bench bench("gaps", seed);
  Stream stream;
  clean_stream(bench, stream, 1500, 10);
  LineConfig config(LineConfig::kRandom);
  config.probability = 0.78;
  config.burst_probability = 0.004;
  config.burst_max = 10;
  Line line(&stream, config, seed);
  bench.lock_markers = {2};
  bench.clearing_pulses = true;
  start(bench, line);
  send_all(bench, line, 200);
  check_line_stop(bench, stream, 2, check_stream_end(bench, stream, 2));
  finish(bench);
}

// a lock decision that misses its mark slot: the marker word of the third marker
// ends in the next word, which comes 20 cycles late
void test_deadline(uint64_t seed) {
  Bench bench("deadline", seed);
  Stream stream;
  clean_stream(bench, stream, 2 * kLineWidth + 100, 7);
  Line line(&stream, LineConfig(LineConfig::kNominal), seed);
  start(bench, line);
  uint64_t split_word = bench.marker_positions[2] / kLineWidth;
  bench.log.check(bench.marker_positions[2] % kLineWidth >= kLineWidth - kMarkerWidth + 1,
                  "third marker does not span two words");
  bench.lock_markers = {4};
  bool paused = false;
  while (!line.done()) {
    bench.step();
    if (!paused && line.words_sent() == split_word + 1) {
      line.pause(bench.cycle + 20);
      paused = true;
    }
  }
  bench.run(200);
  check_stream_end(bench, stream, 4);
  finish(bench);
}

// receive disable and reset in lock, then relock
void test_disable_reset(uint64_t seed) {
  Bench bench("disable_reset", seed);
  Stream stream;
  clean_stream(bench, stream, 2500, 14);
  Line line(&stream, LineConfig(LineConfig::kNominal), seed);
  // lock at 2, disable in block 4, relock at 7, reset in block 8, relock at 11
  bench.lock_markers = {2, 7, 11};
  start(bench, line);
  uint64_t disable_cycle = 0;
  uint64_t reset_cycle = 0;
  while (!line.done()) {
    bench.step();
    uint64_t t4 = bench.marker_cycle(4);
    uint64_t t8 = bench.marker_cycle(8);
    if (!disable_cycle && t4 != UINT64_MAX && bench.cycle == t4 + 400) {
      disable_cycle = bench.cycle;
      bench.enable = false;
      bench.step();
      bench.enable = true;
    }
    if (!reset_cycle && t8 != UINT64_MAX && bench.cycle == t8 + 300) {
      reset_cycle = bench.cycle;
      bench.enable = false;
      bench.apply_reset(3);
      bench.enable = true;
    }
  }
  bench.run(200);
  check_flushes(bench, {kDisable, kLineStop});
  if (bench.flushes.size() == 2) {
    bench.log.check(bench.flushes[0].cycle == disable_cycle + 1,
                    "disable flush at %" PRIu64 ", disabled at %" PRIu64,
                    bench.flushes[0].cycle, disable_cycle);
    check_episode(bench, stream, 0, 2, disable_cycle + 1, false, 2 * kRows);
    check_episode(bench, stream, 1, 7, reset_cycle, false, kRows);
    check_episode(bench, stream, 2, 11, bench.flushes[1].cycle, true,
                  complete_rows(stream, bench.marker_positions[11]));
  }
  finish(bench);
}

}  // namespace

int main(int argc, char** argv) {
  return run_cases(argc, argv,
                   {
                       {"nominal", test_nominal, 11},
                       {"offsets", test_offsets, 12},
                       {"marker_errors", test_marker_errors, 13},
                       {"random", test_random, 14},
                       {"fast_line", test_fast, 15},
                       {"gaps", test_gaps, 16},
                       {"deadline", test_deadline, 17},
                       {"disable_reset", test_disable_reset, 18},
                   });
}
