#pragma once

#include <cstddef>
#include <cstdint>
#include <memory>

#include "verilated.h"

namespace tx {

constexpr int kCredits = 7;
constexpr uint64_t kResetCycles = 4;

// random initial state, and checker failures are counted rather than fatal
inline std::unique_ptr<VerilatedContext> new_context(uint64_t seed) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->fatalOnError(false);
  context->errorLimit(1000000);
  context->randReset(2);
  context->randSeed(int(seed));
  return context;
}

// Rows of whole blocks straight into kb_enc, held to its credits. The first row of a
// block goes after its block start and two cycles or more after the row before it.
// With tight set, the last row of a block waits for the next block start.
class RowSource {
 public:
  RowSource(int rows, size_t blocks, uint64_t first_start, uint64_t (*block_start)(uint64_t),
            bool tight = false)
      : rows_(rows),
        blocks_(blocks),
        first_start_(first_start),
        block_start_(block_start),
        tight_(tight) {}

  // a block start in this cycle
  bool start(uint64_t cycle) {
    bool start = cycle >= first_start_ && cycle - first_start_ == block_start_(started_);
    if (start) ++started_;
    return start;
  }

  bool send(uint64_t cycle) const {
    return next_block_ < blocks_ && next_block_ < started_ && credits_ > 0 &&
           (next_row_ > 0 ||
            (cycle > first_start_ + block_start_(next_block_) && cycle >= last_send_ + 2)) &&
           (!tight_ || next_row_ != rows_ - 1 ||
            cycle >= first_start_ + block_start_(next_block_ + 1));
  }

  size_t block() const { return next_block_; }
  int row() const { return next_row_; }

  // after the cycle is evaluated: a credit returned and the row sent, if any
  void update(uint64_t cycle, bool credit, bool sent) {
    if (credit) ++credits_;
    if (!sent) return;
    last_send_ = cycle;
    --credits_;
    if (++next_row_ == rows_) {
      next_row_ = 0;
      ++next_block_;
    }
  }

 private:
  int rows_;
  size_t blocks_;
  uint64_t first_start_;
  uint64_t (*block_start_)(uint64_t);
  bool tight_;
  int credits_ = kCredits;
  size_t next_block_ = 0;
  int next_row_ = 0;
  uint64_t started_ = 0;
  uint64_t last_send_ = 0;
};

}  // namespace tx
