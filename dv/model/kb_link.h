#ifndef KB_LINK_H
#define KB_LINK_H

#include <cstdint>
#include <functional>
#include <vector>

#include "kb_model.h"

namespace kb {

// one carrier end to end: client data, transmitter, channel, window
struct LinkConfig {
  double crossover = 0.0;
  uint64_t channel_seed = 1;
  uint64_t data_seed = 0x4B42;
  uint64_t lock = 0;
  int delivered = 8;
  int trailing = 6;
  WindowConfig window;
  std::function<bool(uint64_t)> justify;
  std::function<void(uint64_t, Block*)> inject;
  // result and activation events of the window, off when empty
  std::function<void(const TraceEvent&)> trace;
};

struct LinkBlock {
  uint64_t number = 0;
  uint64_t injected = 0;
  uint64_t residual_info = 0;
  uint64_t residual_payload = 0;
  uint64_t corr_ones = 0;
  uint64_t corr_zeros = 0;
  uint64_t ones_in_error = 0;
  uint64_t zeros_in_error = 0;
  int nonzero_leaving = -1;
  bool words_match = true;
};

struct LinkResult {
  std::vector<LinkBlock> blocks;
  WindowStats stats;
  uint64_t cycles = 0;
  bool clean() const;
};

LinkResult run_link(const Code& code, const LinkConfig& config);

}  // namespace kb

#endif
