#pragma once

#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"

namespace rx {

// retirement schedule shared by kb_rxsync and kb_out
constexpr uint64_t kDelay = 5850;
constexpr int kRetireNum = 19;
constexpr int kRetireDen = 10;
constexpr uint64_t kMarkLat = 16;
constexpr uint64_t kReadLat = 0;

inline uint64_t read_offset(int r) { return uint64_t(kRetireNum) * r / kRetireDen; }

inline int passed = 0;
inline int failed = 0;

// checks of one test, of which the first failures are printed
struct Log {
  std::string test;
  int shown = 10;
  int errors = 0;
  void check(bool ok, const char* format, ...) {
    if (ok) {
      ++passed;
      return;
    }
    ++failed;
    ++errors;
    if (errors > shown) return;
    char text[512];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    printf("  [%s] FAIL %s\n", test.c_str(), text);
  }

  // a hung test ends the run
  [[noreturn]] void watchdog(uint64_t cycle) {
    check(false, "watchdog: %" PRIu64 " cycles", cycle);
    printf("FAIL %s\n%d passed, %d failed\n", test.c_str(), passed, failed);
    exit(1);
  }
};

// One model in a context of its own with random initial state, and the log, cycle count,
// reset and random source of the testbench around it.
template <class Model>
class UnitBench {
 public:
  UnitBench(const std::string& name, uint64_t seed, uint64_t cycle_limit)
      : watchdog(cycle_limit), rng_(seed), context_(std::make_unique<VerilatedContext>()) {
    log.test = name;
    context_->fatalOnError(false);
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    top_ = std::make_unique<Model>(context_.get());
  }
  ~UnitBench() { top_->final(); }

  Log log;
  uint64_t cycle = 0;
  uint64_t watchdog;
  bool reset = true;

  bool assertion_failed() const { return assertion_failed_; }
  std::mt19937_64& rng() { return rng_; }

 protected:
  // the model at the start of a cycle, or the end of the run past the watchdog
  Model& begin_cycle() {
    if (cycle >= watchdog) log.watchdog(cycle);
    return *top_;
  }

  // rising edge, then the checker failures of the cycle
  void end_cycle() {
    top_->clk = 1;
    top_->eval();
    ++cycle;
    if (context_->gotError()) {
      assertion_failed_ = true;
      context_->gotError(false);
    }
  }

  // reset held for a number of steps of the testbench
  template <class Step>
  void hold_reset(int cycles, Step step) {
    reset = true;
    reset_start_ = cycle;
    for (int k = 0; k < cycles; ++k) step();
    reset = false;
  }

  std::mt19937_64 rng_;
  uint64_t reset_start_ = 0;

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Model> top_;
  bool assertion_failed_ = false;
};

struct Case {
  const char* name;
  void (*run)(uint64_t);
  uint64_t seed;
};

// +test=name runs the cases whose name contains it
inline int run_cases(int argc, char** argv, const std::vector<Case>& cases) {
  Verilated::commandArgs(argc, argv);
  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+test=", 6)) only = argv[i] + 6;
  }
  for (const Case& c : cases) {
    if (!only.empty() && only.find(c.name) == std::string::npos) continue;
    c.run(c.seed);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

}  // namespace rx
