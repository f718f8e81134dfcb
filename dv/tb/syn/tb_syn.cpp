#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vkb_syn.h"
#include "verilated.h"

#ifndef TB_ROWS
#error "TB_ROWS must match the ROWS parameter of the build"
#endif

namespace {

constexpr int kRows = TB_ROWS;
constexpr int kSlots = 6;
constexpr int kGenW = 4;
constexpr uint64_t kWatchdog = 400;

// gf(2^10) with p(x) = x^10 + x^3 + 1, written independently of the rtl tables
struct Field {
  int exp[1023];
  Field() {
    int value = 1;
    for (int e = 0; e < 1023; ++e) {
      exp[e] = value;
      value <<= 1;
      if (value & 0x400) value ^= 0x409;
    }
  }
  uint32_t column(int position) const {
    uint32_t s1 = exp[position % 1023];
    uint32_t s3 = exp[(3 * position) % 1023];
    uint32_t s5 = exp[(5 * position) % 1023];
    uint32_t parity = (position & 1) ? (1u << 31) : (1u << 30);
    return parity | (s5 << 20) | (s3 << 10) | s1;
  }
};

const Field field;

using Row = std::vector<uint8_t>;
using Block = std::vector<Row>;

struct Expected {
  int row;
  int slot;
  int gen;
  uint32_t delta;
};

template <typename T>
void put_row(T& port, const Row& bits) {
  port = 0;
  for (int c = 0; c < kRows; ++c)
    if (bits[c]) port |= static_cast<T>(1) << c;
}

template <std::size_t N>
void put_row(VlWide<N>& port, const Row& bits) {
  for (std::size_t w = 0; w < N; ++w) port[w] = 0;
  for (int c = 0; c < kRows; ++c)
    if (bits[c]) port[c / 32] |= 1u << (c % 32);
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    context_.randReset(2);
    top_ = new Vkb_syn(&context_);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->flush = 0;
    top_->row_valid = 0;
    top_->row_ready = 0;
    top_->row_block0 = 0;
    top_->row_index = 0;
    top_->win_forming = 0;
    top_->win_gen = 0;
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_n = 1;
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  // one lock episode: a flush, then blocks 0 .. count-1 after lock
  // valid_pct and ready_pct set the gaps; flush_at cuts the episode after that many rows
  void episode(int count, int valid_pct, int ready_pct, double density, long flush_at = -1) {
    flush();
    Block previous;
    long moved = 0;
    for (int n = 0; n < count; ++n) {
      Block block(kRows, Row(kRows, 0));
      for (auto& row : block) fill(row, density);
      std::vector<uint32_t> left(kRows, 0);
      if (n > 0) {
        for (int r = 0; r < kRows; ++r)
          for (int R = 0; R < kRows; ++R)
            if (previous[R][r]) left[r] ^= field.column(2 * kRows - 1 - R);
      }
      for (int r = 0; r < kRows; ++r) {
        if (flush_at >= 0 && moved == flush_at) {
          flush();
          return;
        }
        send(block[r], r, n == 0, valid_pct, ready_pct);
        ++moved;
        if (n > 0) {
          uint32_t right = 0;
          for (int c = 0; c < kRows; ++c)
            if (block[r][c]) right ^= field.column(kRows - 1 - c);
          expected_.push_back({r, moved_slot_, moved_gen_, left[r] ^ right});
        }
      }
      previous = block;
    }
    drain();
  }

  void flush() {
    top_->row_valid = 0;
    top_->flush = 1;
    tick();
    top_->flush = 0;
    expected_.clear();
    for (int i = 0; i < 2; ++i) tick();
  }

  void drain() {
    top_->row_valid = 0;
    uint64_t idle = 0;
    while (!expected_.empty() && idle < kWatchdog) {
      tick();
      ++idle;
    }
    if (!expected_.empty()) {
      ++errors_;
      std::printf("watchdog: %zu deltas missing\n", expected_.size());
      expected_.clear();
    }
    for (int i = 0; i < 4; ++i) tick();
  }

  long errors() const { return errors_; }
  long checked() const { return checked_; }
  void clear_counts() {
    errors_ = 0;
    checked_ = 0;
  }

 private:
  void fill(Row& row, double density) {
    std::bernoulli_distribution bit(density);
    for (auto& b : row) b = bit(rng_) ? 1 : 0;
  }

  bool chance(int pct) { return static_cast<int>(rng_() % 100) < pct; }

  void send(const Row& bits, int index, bool block0, int valid_pct, int ready_pct) {
    uint64_t waited = 0;
    while (!chance(valid_pct)) {
      top_->row_valid = 0;
      tick();
    }
    put_row(top_->row_data, bits);
    top_->row_index = index;
    top_->row_block0 = block0;
    top_->row_valid = 1;
    while (true) {
      top_->row_ready = chance(ready_pct);
      wiggle_window();
      if (top_->row_ready) {
        moved_slot_ = top_->win_forming;
        moved_gen_ = static_cast<int>((top_->win_gen >> (kGenW * moved_slot_)) & 0xf);
        tick();
        break;
      }
      tick();
      if (++waited > kWatchdog) {
        ++errors_;
        std::printf("watchdog: row %d never moved\n", index);
        break;
      }
    }
    top_->row_valid = 0;
    top_->row_ready = 0;
  }

  // the forming slot and generations change at random moments
  void wiggle_window() {
    if (chance(3)) top_->win_forming = rng_() % kSlots;
    if (chance(3)) top_->win_gen = rng_() & ((1u << (kSlots * kGenW)) - 1);
  }

  // outputs are sampled after the inputs of the cycle have settled, before the edge
  void tick() {
    top_->clk = 0;
    top_->eval();
    check();
    context_.timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_.timeInc(1);
    ++cycle_;
  }

  void check() {
    if (!top_->syn_valid) return;
    ++checked_;
    if (expected_.empty()) {
      ++errors_;
      std::printf("cycle %lu: unexpected delta for row %d\n", static_cast<unsigned long>(cycle_),
                  top_->syn_row);
      return;
    }
    Expected want = expected_.front();
    expected_.pop_front();
    bool last = want.row == kRows - 1;
    if (top_->syn_row != want.row || top_->syn_slot != want.slot || top_->syn_gen != want.gen ||
        top_->syn_delta != want.delta || top_->syn_last != last) {
      ++errors_;
      if (errors_ < 10)
        std::printf(
            "cycle %lu: row %d slot %d gen %d delta %08x last %d, expected row %d slot %d gen %d "
            "delta %08x last %d\n",
            static_cast<unsigned long>(cycle_), top_->syn_row, top_->syn_slot, top_->syn_gen,
            top_->syn_delta, top_->syn_last, want.row, want.slot, want.gen, want.delta, last);
    }
  }

  VerilatedContext context_;
  Vkb_syn* top_;
  std::mt19937 rng_;
  std::deque<Expected> expected_;
  int moved_slot_ = 0;
  int moved_gen_ = 0;
  uint64_t cycle_ = 0;
  long errors_ = 0;
  long checked_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(20261220u + kRows);
  int passed = 0;
  int failed = 0;

  auto run = [&](const char* name, auto body) {
    bench.clear_counts();
    body();
    bool ok = bench.errors() == 0 && bench.checked() > 0;
    std::printf("%-40s %s (%ld deltas)\n", name, ok ? "pass" : "FAIL", bench.checked());
    (ok ? passed : failed)++;
  };

  int blocks = kRows > 100 ? 4 : 12;
  run("back-to-back rows, dense", [&] { bench.episode(blocks, 100, 100, 0.5); });
  run("random gaps and backpressure", [&] { bench.episode(blocks, 60, 70, 0.5); });
  run("sparse errors", [&] { bench.episode(blocks, 90, 90, 0.01); });
  run("all-zero and all-one blocks", [&] {
    bench.episode(2, 100, 100, 0.0);
    bench.episode(3, 100, 100, 1.0);
  });
  run("flush in block 1, relock", [&] {
    bench.episode(3, 100, 80, 0.5, kRows + kRows / 2);
    bench.episode(blocks, 100, 100, 0.5);
  });
  run("flush in block 0, relock", [&] {
    bench.episode(2, 100, 100, 0.5, kRows / 3);
    bench.episode(3, 80, 100, 0.5);
  });
  run("flush right after a block, relock", [&] {
    bench.episode(3, 100, 100, 0.5, 2 * kRows);
    bench.episode(3, 100, 100, 0.5);
  });
  run("long run", [&] { bench.episode(3 * blocks, 85, 85, 0.3); });

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
