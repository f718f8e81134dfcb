#pragma once

#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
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

// checks of one test; the first shown failures are printed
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

// the design under test in a context of its own, with random initial state
template <class Model>
class Dut {
 public:
  explicit Dut(uint64_t seed) : context_(std::make_unique<VerilatedContext>()) {
    context_->fatalOnError(false);
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    top_ = std::make_unique<Model>(context_.get());
  }
  ~Dut() { top_->final(); }

  Model& top() { return *top_; }

  // checker failures are collected after every cycle
  void collect_errors() {
    if (context_->gotError()) {
      assertion_failed_ = true;
      context_->gotError(false);
    }
  }
  bool assertion_failed() const { return assertion_failed_; }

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
