#include "kb_link.h"

#include <stdexcept>

namespace kb {

bool LinkResult::clean() const {
  for (const auto& b : blocks) {
    if (b.residual_info) return false;
  }
  return true;
}

LinkResult run_link(const Code& code, const LinkConfig& config) {
  const WindowConfig& wc = config.window;
  const uint64_t total =
      config.lock + wc.priming + config.delivered + config.trailing;

  // client data and transmitted blocks
  std::mt19937_64 data_rng(config.data_seed);
  Transmitter tx(code);
  std::vector<std::vector<Word256>> sent(total);
  for (uint64_t k = 0; k < total; ++k) {
    bool justify = config.justify && config.justify(k);
    sent[k].resize(justify ? kClientWords - 1 : kClientWords);
    for (auto& w : sent[k]) {
      for (auto& v : w.w) v = data_rng();
    }
    tx.send(sent[k], justify);
  }

  // channel and receive window
  WindowConfig window_config = wc;
  window_config.keep_client_words = true;
  Window window(code, window_config);
  if (config.trace) window.set_trace(config.trace);
  Channel channel(config.crossover, config.channel_seed);
  std::vector<uint64_t> injected(total, 0);
  std::vector<uint64_t> ones(total, 0);
  for (uint64_t k = 0; k < total; ++k) {
    Block received = tx.block(k);
    if (config.crossover > 0.0) channel.apply(&received);
    if (config.inject) config.inject(k, &received);
    for (int r = 0; r < kRows; ++r) {
      for (int w = 0; w < received.words(); ++w) {
        uint64_t error = received.row(r)[w] ^ tx.block(k).row(r)[w];
        injected[k] += __builtin_popcountll(error);
        ones[k] += __builtin_popcountll(error & received.row(r)[w]);
      }
    }
    if (k < config.lock) continue;
    uint64_t base = k * uint64_t(kBlockBits);
    window.marker(Pacing::bit_cycle(base));
    for (int r = 0; r < kRows; ++r) {
      window.row(Pacing::bit_cycle(base + uint64_t(kRows) * (r + 1) - 1),
                 received.row(r));
    }
  }

  const uint64_t last = config.lock + wc.priming + config.delivered - 1;
  const uint64_t end =
      Pacing::bit_cycle(last * uint64_t(kBlockBits)) + wc.delay +
      uint64_t(wc.retire_num) * (kRows - 1) / wc.retire_den + wc.k_read + 2;
  window.run_until(end);

  LinkResult result;
  result.cycles = end;
  for (auto& d : window.take_delivered()) {
    uint64_t k = config.lock + d.number;
    if (d.number >= uint64_t(wc.priming + config.delivered)) continue;
    const Block& truth = tx.block(k);
    LinkBlock b;
    b.number = d.number;
    b.injected = injected[k];
    b.residual_info = info_bit_errors(d.bits, truth);
    b.residual_payload = payload_bit_errors(d.bits, truth);
    b.corr_ones = d.corr_ones;
    b.corr_zeros = d.corr_zeros;
    b.ones_in_error = ones[k];
    b.zeros_in_error = injected[k] - ones[k];
    b.words_match = d.words == sent[k];
    for (const auto& leave : window.stats().leaves) {
      if (leave.set == d.number) b.nonzero_leaving = leave.nonzero;
    }
    result.blocks.push_back(b);
  }
  if (result.blocks.size() != size_t(config.delivered)) {
    throw std::logic_error("blocks missing at the end of the run");
  }
  result.stats = window.stats();
  return result;
}

}  // namespace kb
