#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <type_traits>
#include <vector>

#include "verilated.h"

#if T_ONE_PORT
#include "Vkb_ram_1p.h"
using Top = Vkb_ram_1p;
#else
#include "Vkb_ram_1r1w.h"
using Top = Vkb_ram_1r1w;
#endif

namespace {

constexpr int kWidth = T_WIDTH;
constexpr int kDepth = T_DEPTH;
constexpr int kWords = (kWidth + 31) / 32;

using Word = std::vector<uint32_t>;

template <typename T>
void put_word(T& signal, const Word& word) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t value = word[0];
    if (kWords > 1) value |= static_cast<uint64_t>(word[1]) << 32;
    signal = static_cast<T>(value);
  } else {
    for (int index = 0; index < kWords; index++) signal[index] = word[index];
  }
}

template <typename T>
Word get_word(const T& signal) {
  Word word(kWords, 0);
  if constexpr (std::is_integral<T>::value) {
    uint64_t value = static_cast<uint64_t>(signal);
    word[0] = static_cast<uint32_t>(value);
    if (kWords > 1) word[1] = static_cast<uint32_t>(value >> 32);
  } else {
    for (int index = 0; index < kWords; index++) word[index] = signal[index];
  }
  return word;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Top>(context.get());
  std::mt19937_64 rng(5);

  auto random_word = [&]() {
    Word word(kWords, 0);
    for (int index = 0; index < kWords; index++) word[index] = static_cast<uint32_t>(rng());
    if (kWidth % 32) word[kWords - 1] &= (1u << (kWidth % 32)) - 1;
    return word;
  };

  // contents start unknown, so every word is written once before it is checked
  std::vector<Word> model(kDepth);
  std::vector<bool> known(kDepth, false);
  bool expect = false;
  Word expected;
  long checked = 0;
  int errors = 0;

  for (long cycle = 0; cycle < 40L * kDepth + 2000; cycle++) {
    top->clk = 0;
    top->eval();
    if (expect) {
      if (get_word(top->rdata) != expected) {
        if (errors < 10) std::printf("  cycle %ld: read data mismatch\n", cycle);
        errors++;
      }
      checked++;
    }
    expect = false;

    int addr = static_cast<int>(rng() % kDepth);
    Word data = random_word();
#if T_ONE_PORT
    bool enable = rng() % 4 != 0;
    bool write = !known[addr] || rng() % 2;
    top->en = enable;
    top->we = write;
    top->addr = addr;
    put_word(top->wdata, data);
    if (enable && write) {
      model[addr] = data;
      known[addr] = true;
    } else if (enable) {
      expect = true;
      expected = model[addr];
    }
#else
    int read_addr = static_cast<int>(rng() % kDepth);
    if (rng() % 8 == 0) read_addr = addr;
    bool write = rng() % 3 != 0;
    bool read = known[read_addr] && rng() % 3 != 0;
    top->wen = write;
    top->waddr = addr;
    put_word(top->wdata, data);
    top->ren = read;
    top->raddr = read_addr;
    // a read of the word written in the same cycle returns the old word
    if (read) {
      expect = true;
      expected = model[read_addr];
    }
    if (write) {
      model[addr] = data;
      known[addr] = true;
    }
#endif
    top->clk = 1;
    top->eval();
  }
  top->final();
  std::printf("kb_ram %s %dx%d: %s, %ld reads checked\n", T_ONE_PORT ? "1p" : "1r1w", kDepth, kWidth,
              errors ? "FAIL" : "pass", checked);
  return errors ? 1 : 0;
}
