#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "kb_link.h"
#include "kb_regs.h"
#include "top_bench.h"
#include "window_view.h"
#include "verilated_vpi.h"

using namespace top;

namespace {

constexpr int kResetCycles = 4;
constexpr uint64_t kApplyBudget = 3 * kb::kPaceLong;
constexpr uint64_t kDelay = 5850;
constexpr uint64_t kPriming = 3;
constexpr double kTargetBer = 4.0e-3;
constexpr int kDeliveredTarget = 64;
constexpr int kLanes = 16;

constexpr int64_t kOut = 10;

const kb::Code& code() {
  static const kb::Code instance;
  return instance;
}

struct Counters {
  uint32_t corr_ones = 0;
  uint32_t corr_zeros = 0;
  uint32_t uncorr = 0;
  uint32_t nonzero = 0;
  uint32_t blocks = 0;
  uint32_t priming = 0;
  uint32_t client_drop = 0;
  uint32_t tx_underrun = 0;
  uint32_t tx_justify = 0;
  uint32_t lock_loss = 0;
};

Counters read_counters(Bench& b, int c) {
  Counters n;
  n.corr_ones = b.read(KB_CARRIER_REG(c, KB_REG_CORR_ONES));
  n.corr_zeros = b.read(KB_CARRIER_REG(c, KB_REG_CORR_ZEROS));
  n.uncorr = b.read(KB_CARRIER_REG(c, KB_REG_UNCORR));
  n.nonzero = b.read(KB_CARRIER_REG(c, KB_REG_NONZERO));
  n.blocks = b.read(KB_CARRIER_REG(c, KB_REG_BLOCKS));
  n.priming = b.read(KB_CARRIER_REG(c, KB_REG_PRIMING));
  n.client_drop = b.read(KB_CARRIER_REG(c, KB_REG_CLIENT_DROP));
  n.tx_underrun = b.read(KB_CARRIER_REG(c, KB_REG_TX_UNDERRUN));
  n.tx_justify = b.read(KB_CARRIER_REG(c, KB_REG_TX_JUSTIFY));
  n.lock_loss = b.read(KB_CARRIER_REG(c, KB_REG_LOCK_LOSS));
  return n;
}

// carriers 1 to 3 stay disabled and must stay quiet under any line and client traffic
void idle_carriers(Bench& b, uint64_t seed) {
  b.line[1].reset(new RandomSource(seed + 11, 0));
  ImpairConfig misaligned;
  misaligned.seed = seed + 12;
  misaligned.offset = 101;
  misaligned.slip_every = 2;
  misaligned.slip_bits = 7;
  b.line[2].reset(new CodedSource(misaligned, seed + 12, 0, nullptr));
  ImpairConfig noisy;
  noisy.seed = seed + 13;
  noisy.ber = 1.0e-3;
  b.line[3].reset(new CodedSource(noisy, seed + 13, 0, nullptr));
  SourceConfig full;
  full.mode = SourceConfig::kFull;
  SinkConfig stalls;
  stalls.stall = 0.05;
  for (int c = 1; c < kCarriers; ++c) {
    b.source[c].configure(full, seed + 20 + c);
    b.sink[c].configure(stalls, seed + 30 + c);
  }
  b.quiet = 0xE;
}

void check_tally(Results& r, const Tally& tally, const char* what) {
  r.check(tally.count == 0, "%s (%llu violations, first %s)", what,
          (unsigned long long)tally.count, tally.count ? tally.what.c_str() : "none");
}

void check_quiet(Bench& b, Results& r) {
  check_tally(r, b.quiet_violation, "disabled carriers quiet");
}

void check_protocol(Bench& b, Results& r) {
  uint64_t axis = 0;
  for (int c = 0; c < kCarriers; ++c) axis += b.rx[c].protocol.count;
  r.check(axis == 0, "m_axis held while waiting for ready (%llu violations)",
          (unsigned long long)axis);
  r.check(b.apb.wait_states.count == 0, "APB transfers complete without wait states (%llu)",
          (unsigned long long)b.apb.wait_states.count);
}

void check_tx(Bench& b, Results& r, int c, uint64_t blocks, const char* what) {
  const TxMonitor& t = b.tx[c];
  r.check(t.mismatch.count == 0 && t.sequence_errors() == 0 && t.blocks_checked() >= blocks,
          "%s: line stream matches the model encoder bit for bit over %llu blocks (%llu bits, "
          "%llu words differ, first %s, sequence errors %llu)",
          what, (unsigned long long)t.blocks_checked(), (unsigned long long)t.bits_checked(),
          (unsigned long long)t.mismatch.count,
          t.mismatch.count ? t.mismatch.what.c_str() : "none",
          (unsigned long long)t.sequence_errors());
  std::string pacing = std::string(what) + ": every line word on the cycle its block pacing gives";
  check_tally(r, t.pacing, pacing.c_str());
  std::string justify =
      std::string(what) + ": JUSTIFY set exactly when fewer than 8 words wait at the block start";
  check_tally(r, t.justification, justify.c_str());
}

void reset_and_identify(Bench& b, Results& r) {
  b.reset(kResetCycles);
  uint32_t id = b.read(KB_REG_ID);
  r.check(id == KB_ID_VALUE && !b.apb.slverr, "ID reads 0x%08x after reset (expect 0x%08x)", id,
          KB_ID_VALUE);
  uint32_t param = b.read(KB_REG_PARAM);
  uint32_t expect = (uint32_t(kCarriers) << KB_PARAM_CARRIERS_SHIFT) |
                    (uint32_t(kLanes) << KB_PARAM_LANES_SHIFT) |
                    (uint32_t(kb::kRows) << KB_PARAM_ROWS_SHIFT);
  r.check(param == expect, "PARAM reads 0x%08x (expect 0x%08x)", param, expect);
}

uint32_t status(Bench& b, int c) { return b.read(KB_CARRIER_REG(c, KB_REG_STATUS)); }

bool wait_tx_stopped(Bench& b, int c) {
  return b.run_until([&] { return !(status(b, c) & KB_STATUS_TX_RUNNING); }, kApplyBudget,
                     "transmitter stopped");
}

bool bring_up_rx(Bench& b, int c) {
  b.write(KB_CARRIER_REG(c, KB_REG_RX_CFG), KB_RX_CFG_ENABLE);
  if (!b.wait_applied(c, KB_PENDING_RX_CFG, kApplyBudget)) return false;
  return b.run_until([&] { return !(status(b, c) & KB_STATUS_CLEARING); }, kApplyBudget,
                     "syndrome store clear done");
}

bool bring_up_tx(Bench& b, int c) {
  b.write(KB_CARRIER_REG(c, KB_REG_TX_CFG), KB_TX_CFG_ENABLE);
  return b.wait_applied(c, KB_PENDING_TX_CFG, kApplyBudget);
}

// delivered blocks against expected client words
struct Delivery {
  uint64_t blocks = 0;
  uint64_t bad_blocks = 0;
  uint64_t bad_bits = 0;
  uint64_t size_errors = 0;
  uint64_t user = 0;
  uint64_t first_bad = kNever;
};

Delivery compare_delivered(const RxMonitor& rx, size_t first_index, size_t count,
                           const std::function<std::vector<Word256>(size_t)>& expect) {
  Delivery d;
  for (size_t j = 0; j < count && first_index + j < rx.blocks().size(); ++j) {
    const RxBlock& got = rx.blocks()[first_index + j];
    std::vector<Word256> want = expect(j);
    uint64_t errors = bit_errors(got.words, want);
    ++d.blocks;
    d.size_errors += got.words.size() != want.size();
    d.user += got.user;
    if (errors) {
      ++d.bad_blocks;
      d.bad_bits += errors;
      if (d.first_bad == kNever) d.first_bad = j;
    }
  }
  return d;
}

void report_delivery(Results& r, const Delivery& d, size_t count, const char* what) {
  r.check(d.blocks == count, "%s: %llu of %zu blocks delivered", what,
          (unsigned long long)d.blocks, count);
  r.check(d.bad_blocks == 0 && d.size_errors == 0 && d.user == 0,
          "%s: delivered payload equals the expected payload (%llu blocks with %llu residual "
          "bits, first at delivered block %lld, %llu with a wrong word count, %llu with tuser)",
          what, (unsigned long long)d.bad_blocks, (unsigned long long)d.bad_bits,
          d.first_bad == kNever ? -1ll : (long long)d.first_bad,
          (unsigned long long)d.size_errors, (unsigned long long)d.user);
}

std::vector<Word256> sent_words(const TxMonitor& t, uint64_t k) {
  return k < t.blocks_framed() ? t.block_words(k) : std::vector<Word256>();
}

// the lock rules fix the first delivered block. When the design delivers a nearby block instead,
// that is counted once here and the later checks follow the block it delivered.
uint64_t first_delivered(Results& r, const RxMonitor& rx, size_t index, uint64_t expect,
                         const std::function<std::vector<Word256>(uint64_t)>& words) {
  uint64_t found = expect;
  if (index < rx.blocks().size()) {
    uint64_t best = kNever;
    for (uint64_t k = expect > 2 ? expect - 2 : 0; k <= expect + 3; ++k) {
      uint64_t errors = bit_errors(rx.blocks()[index].words, words(k));
      if (errors < best) {
        best = errors;
        found = k;
      }
    }
  }
  r.check(found == expect,
          "first delivered block is transmit block %llu as the lock rules give (delivered: %llu)",
          (unsigned long long)expect, (unsigned long long)found);
  return found;
}

// marker word to first client word, for delivered blocks from first_index on
std::vector<int64_t> latencies(const RxMonitor& rx, Impairment* impair, size_t first_index,
                               uint64_t first_block) {
  std::vector<int64_t> out;
  for (size_t j = first_index; j < rx.blocks().size(); ++j) {
    uint64_t marker = impair->marker_cycle(first_block + (j - first_index));
    uint64_t first = rx.blocks()[j].first_cycle;
    out.push_back(marker == kNever ? -1 : int64_t(first) - int64_t(marker));
  }
  return out;
}

bool check_latencies(Results& r, const std::vector<int64_t>& values, const char* what) {
  bool equal = !values.empty();
  for (int64_t v : values) equal &= v == values.front() && v >= 0;
  std::string list;
  for (size_t i = 0; i < values.size() && i < 16; ++i) {
    list += (i ? " " : "") + std::to_string(values[i]);
  }
  int64_t constant = values.empty() ? -1 : values.front() - int64_t(kDelay);
  return r.check(equal && constant == kOut,
                 "%s: every delivered block has the latency 5850 + K_OUT with K_OUT %lld (%s)",
                 what, (long long)kOut, list.c_str());
}

// tests

void test_tx_match(VerilatedContext* context, Results& r) {
  Bench b(context, &r, 101, 50000);
  idle_carriers(b, 101);
  b.quiet = 0xF;
  reset_and_identify(b, r);

  // full-rate client, FIFO never below the justification level
  SourceConfig full;
  full.mode = SourceConfig::kFull;
  b.source[0].configure(full, 102);
  b.write(KB_CARRIER_REG(0, KB_REG_TX_CFG), KB_TX_CFG_ENABLE);
  b.quiet = 0xE;
  if (!b.wait_applied(0, KB_PENDING_TX_CFG, kApplyBudget)) return;
  const uint64_t blocks = 6;
  b.run_until([&] { return b.tx[0].blocks_checked() >= blocks; }, (blocks + 2) * kb::kPaceLong,
              "six transmit blocks");
  r.check(b.tx[0].justified() == 0, "full-rate client: no block justified (%llu)",
          (unsigned long long)b.tx[0].justified());

  // disable: the line and the client port go quiet at once
  b.write(KB_CARRIER_REG(0, KB_REG_TX_CFG), 0);
  if (!b.wait_applied(0, KB_PENDING_TX_CFG, kApplyBudget)) return;
  wait_tx_stopped(b, 0);
  b.quiet = 0xF;
  b.run(kb::kPaceLong);
  check_tx(b, r, 0, blocks, "full-rate client");

  // restart with a client at 99.925 Gb/s that buffers no more than two words of its own, so the
  // FIFO drains below the justification level
  b.tx[0].restart();
  SourceConfig slow;
  slow.mode = SourceConfig::kRate;
  slow.num = 3997;
  slow.den = 4096;
  slow.backlog = 2;
  b.source[0].configure(slow, 103);
  b.write(KB_CARRIER_REG(0, KB_REG_TX_CFG), KB_TX_CFG_ENABLE);
  b.quiet = 0xE;
  if (!b.wait_applied(0, KB_PENDING_TX_CFG, kApplyBudget)) return;
  const uint64_t slow_blocks = 24;
  b.run_until([&] { return b.tx[0].blocks_checked() >= slow_blocks; },
              (slow_blocks + 2) * kb::kPaceLong, "24 transmit blocks after the restart");
  b.write(KB_CARRIER_REG(0, KB_REG_TX_CFG), 0);
  b.wait_applied(0, KB_PENDING_TX_CFG, kApplyBudget);
  wait_tx_stopped(b, 0);
  b.quiet = 0xF;
  b.run(kb::kLineWidth);
  check_tx(b, r, 0, slow_blocks, "99.925 Gb/s client after a restart");
  uint64_t justified = b.tx[0].justified();
  r.check(justified > 0, "99.925 Gb/s client: %llu of %llu blocks justified",
          (unsigned long long)justified, (unsigned long long)b.tx[0].headers());
  r.note("blocks decided by a word taken in the cycle of the block start: %llu as if it had not "
         "arrived, %llu as if it had",
         (unsigned long long)b.tx[0].start_word_left_out(),
         (unsigned long long)b.tx[0].start_word_counted());

  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters n = read_counters(b, 0);
  r.check(n.tx_underrun == 0, "TX_UNDERRUN 0 (%u)", n.tx_underrun);
  r.check(n.tx_justify == justified, "TX_JUSTIFY %u equals the justified blocks on the line (%llu)",
          n.tx_justify, (unsigned long long)justified);
  check_quiet(b, r);
  check_protocol(b, r);
}

void run_correct(VerilatedContext* context, Results& r, uint64_t seed) {
  ImpairConfig impair;
  impair.ber = kTargetBer;
  impair.seed = seed;

  // the lock block follows from the marker errors the channel will draw
  Impairment probe(impair);
  uint64_t lock = predict_lock([&](uint64_t k) { return probe.marker_errors(k); }, 0, 40);
  if (!r.check(lock != kNever, "lock predicted from the marker errors (block %llu)",
               (unsigned long long)lock)) {
    return;
  }
  // errors up to one block past the target, so a late lock still delivers 64 blocks with errors
  const uint64_t last = lock + kPriming + kDeliveredTarget;
  impair.error_last = last;

  Bench b(context, &r, seed, (last + 12) * kb::kPaceLong + kDelay + 8000);
  idle_carriers(b, seed);
  b.line[0].reset(new LoopbackSource(impair));
  b.loopback[0] = true;
  SourceConfig rate;
  rate.mode = SourceConfig::kRate;
  b.source[0].configure(rate, seed + 1);
  SinkConfig sink;
  sink.stall = 0.02;
  sink.budget = 16;
  b.sink[0].configure(sink, seed + 2);
  reset_and_identify(b, r);

  auto start = std::chrono::steady_clock::now();
  if (!bring_up_rx(b, 0) || !bring_up_tx(b, 0)) return;

  // snapshot in the middle of a clean block, when every block with errors has retired
  const size_t delivered = kDeliveredTarget + 1;
  b.run_until(
      [&] {
        return b.rx[0].blocks().size() >= delivered &&
               b.rx[0].words_in_current() >= kb::kClientWords / 2;
      },
      (last - lock + 14) * kb::kPaceLong + kDelay, "65 delivered blocks");
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters n = read_counters(b, 0);
  uint32_t locked = status(b, 0);
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  auto sent = [&](uint64_t k) { return sent_words(b.tx[0], k); };
  uint64_t first = first_delivered(r, b.rx[0], 0, lock + kPriming, sent);
  Impairment* im = b.line[0]->impairment();
  uint64_t injected = 0;
  uint64_t ones = 0;
  uint64_t noisy = 0;
  for (uint64_t k = first; k < first + delivered; ++k) {
    injected += im->injected(k);
    ones += im->ones(k);
    noisy += im->injected(k) != 0;
  }
  r.note("lock predicted at transmit block %llu, %llu errors injected into the delivered blocks",
         (unsigned long long)lock, (unsigned long long)injected);

  Delivery d = compare_delivered(b.rx[0], 0, delivered, [&](size_t j) { return sent(first + j); });
  r.check(noisy >= uint64_t(kDeliveredTarget), "%llu delivered blocks carry channel errors",
          (unsigned long long)noisy);
  report_delivery(r, d, delivered, "blocks at 4.0e-3");
  check_tx(b, r, 0, last + 1, "loopback transmit");

  r.check(n.corr_ones + n.corr_zeros == injected,
          "CORR_ONES + CORR_ZEROS = %u + %u equals the injected errors %llu", n.corr_ones,
          n.corr_zeros, (unsigned long long)injected);
  r.check(n.corr_ones == ones, "CORR_ONES %u equals the errors received as 1 (%llu)",
          n.corr_ones, (unsigned long long)ones);
  r.check(n.nonzero == 0, "NONZERO 0 (%u)", n.nonzero);
  r.check(n.blocks == delivered, "BLOCKS %u (expect %zu)", n.blocks, delivered);
  r.check(n.priming == kPriming, "PRIMING %u (expect %llu)", n.priming, (unsigned long long)kPriming);
  r.check(n.client_drop == 0 && n.lock_loss == 0 && n.tx_underrun == 0,
          "CLIENT_DROP %u, LOCK_LOSS %u, TX_UNDERRUN %u all 0", n.client_drop, n.lock_loss,
          n.tx_underrun);
  r.check((locked & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_LOCK && (locked & KB_STATUS_ACTIVE),
          "STATUS shows LOCK and active (0x%x)", locked);
  for (int c = 1; c < kCarriers; ++c) {
    uint32_t blocks = b.read(KB_CARRIER_REG(c, KB_REG_BLOCKS));
    uint32_t loss = b.read(KB_CARRIER_REG(c, KB_REG_LOCK_LOSS));
    r.check(blocks == 0 && loss == 0, "carrier %d disabled: BLOCKS %u LOCK_LOSS %u", c, blocks,
            loss);
  }
  check_quiet(b, r);
  check_protocol(b, r);
  r.note("run time %.1f s for %llu cycles (%.0f cycles/s)", seconds,
         (unsigned long long)b.cycle(), b.cycle() / seconds);
}

void test_stall(VerilatedContext* context, Results& r) {
  const uint64_t seed = 301;
  const uint64_t lock = 2;
  const uint64_t i = 4;
  const int rows[4] = {100, 117, 300, 455};
  const int left[2] = {40, 201};
  const int right[2] = {250, 389};
  auto inject = [=](uint64_t k, kb::Block* m) {
    for (int row : rows) {
      if (k == lock + i) {
        for (int e : left) m->flip(e, row);
      }
      if (k == lock + i + 1) {
        for (int g : right) m->flip(row, g);
      }
    }
  };
  auto justify = [](uint64_t k) { return k % 5 == 3; };

  // the model decides the counts
  kb::LinkConfig link;
  link.lock = lock;
  link.delivered = 8;
  link.inject = inject;
  link.justify = justify;
  kb::LinkResult model = kb::run_link(code(), link);
  r.note("model: %llu codewords nonzero on leaving, %llu rejected decodes",
         (unsigned long long)model.stats.nonzero, (unsigned long long)model.stats.rejected);

  Bench b(context, &r, seed, 40000);
  idle_carriers(b, seed);
  ImpairConfig impair;
  impair.seed = seed;
  impair.inject = inject;
  // the receiver starts on a running line, with random bits ahead of the first marker
  impair.offset = 1000;
  SinkConfig ready;
  b.sink[0].configure(ready, seed + 2);
  reset_and_identify(b, r);
  b.write(KB_REG_IRQ_ENABLE, KB_ALARM_BIT(0, KB_ALARM_UNCORR));
  if (!bring_up_rx(b, 0)) return;
  auto* source = new CodedSource(impair, seed + 1, b.cycle() + 16, justify);
  b.line[0].reset(source);
  b.quiet = 0xE;

  Impairment* im = source->impairment();
  uint64_t predicted = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);
  r.check(predicted == lock, "lock predicted at block %llu", (unsigned long long)predicted);
  const size_t delivered = 6;
  b.run_until(
      [&] {
        return b.rx[0].blocks().size() >= delivered &&
               b.rx[0].words_in_current() >= kb::kClientWords / 2;
      },
      (lock + kPriming + delivered + 8) * kb::kPaceLong + kDelay, "six delivered blocks");
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters n = read_counters(b, 0);
  uint32_t irq_status = b.read(KB_REG_IRQ_STATUS);
  bool irq = b.top()->irq;

  uint64_t first = first_delivered(r, b.rx[0], 0, lock + kPriming,
                                   [&](uint64_t k) { return source->words(k); });
  Delivery d = compare_delivered(b.rx[0], 0, delivered, [&](size_t j) {
    uint64_t k = first + j;
    kb::Block received = source->block(k);
    const kb::Block& m = im->mask(k);
    for (int row = 0; row < kb::kRows; ++row) {
      for (int w = 0; w < received.words(); ++w) received.row(row)[w] ^= m.row(row)[w];
    }
    return kb::block_client_words(received);
  });
  report_delivery(r, d, delivered, "stall blocks left as received, later blocks clean");
  r.check(n.nonzero == model.stats.nonzero && n.nonzero == 8,
          "NONZERO %u equals the model (%llu) and the 8 stalled codewords", n.nonzero,
          (unsigned long long)model.stats.nonzero);
  r.check(n.uncorr == model.stats.rejected, "UNCORR %u equals the model's rejected decodes (%llu)",
          n.uncorr, (unsigned long long)model.stats.rejected);
  r.check(n.corr_ones == 0 && n.corr_zeros == 0, "no bit corrected (CORR_ONES %u CORR_ZEROS %u)",
          n.corr_ones, n.corr_zeros);
  r.check(n.blocks == delivered && n.priming == kPriming, "BLOCKS %u PRIMING %u", n.blocks,
          n.priming);
  r.check((irq_status & KB_ALARM_BIT(0, KB_ALARM_UNCORR)) && irq,
          "UNCORR alarm of carrier 0 raised irq (IRQ_STATUS 0x%08x, irq %d)", irq_status, irq);
  b.write(KB_REG_IRQ_STATUS, KB_ALARM_BIT(0, KB_ALARM_UNCORR));
  b.run(4);
  r.check(!b.top()->irq, "irq low after the UNCORR bit is written with 1");
  check_quiet(b, r);
  check_protocol(b, r);
}

void test_syndrome_invariant(VerilatedContext* context, Results& r) {
  const uint64_t seed = 401;
  Bench b(context, &r, seed, 40000);
  std::string missing;
  std::unique_ptr<WindowView> view = bind_window_view(b.top(), 0, &missing);
  if (!r.check(view != nullptr, "testbench view of kb_wmem bound through VPI (missing: %s)",
               missing.empty() ? "none" : missing.c_str())) {
    return;
  }

  // loopback at the target rate. The window is taken in the cycle after every window boundary,
  // when every block of the window is complete, with the writes still queued in kb_supd and
  // kb_wmem. The set that leaves is taken one cycle earlier, in the cycle of the boundary, with
  // its left half as retirement read it.
  ImpairConfig impair;
  impair.ber = kTargetBer;
  impair.seed = seed;
  idle_carriers(b, seed);
  b.line[0].reset(new LoopbackSource(impair));
  b.loopback[0] = true;
  SourceConfig rate;
  rate.mode = SourceConfig::kRate;
  b.source[0].configure(rate, seed + 1);
  reset_and_identify(b, r);
  if (!bring_up_rx(b, 0) || !bring_up_tx(b, 0)) return;
  const uint64_t boundaries = 12;
  uint64_t seen = 0;
  uint64_t sets = 0;
  uint64_t errors = 0;
  uint64_t copies = 0;
  uint64_t folded = 0;
  uint64_t leaves = 0;
  uint64_t leaving_sets = 0;
  uint64_t leaving_errors = 0;
  bool after_leave = false;
  std::unique_ptr<WindowImage> image;
  std::unique_ptr<WindowImage> leaving;
  int leaving_slot = 0;

  // retired rows of every block slot, kept until the set whose left half they are has left
  const int rows = kb::kRows;
  const int words = (rows + 63) / 64;
  std::vector<uint64_t> retired(size_t(6) * rows * words);
  std::vector<bool> retired_seen(size_t(6) * rows);
  std::array<int, 3> reads{-1, -1, -1};

  b.run_until(
      [&] {
        int slot = 0, row = 0;
        bool read = view->retire_read(&slot, &row) && slot < 6 && row < rows;
        reads = {read ? slot * rows + row : -1, reads[0], reads[1]};
        if (reads[2] >= 0) {
          view->retired_row(&retired[size_t(reads[2]) * words]);
          retired_seen[reads[2]] = true;
        }

        if (after_leave) {
          image.reset(new WindowImage(*view));
          copies += view->copies_differ();
        }
        if (image && image->fold(*view)) {
          errors += window_errors(image->view(), &sets);
          folded += image->folded();
          image.reset();
          ++seen;
        }

        if (view->leaving() >= 0) {
          leaving_slot = view->leaving();
          leaving.reset(new WindowImage(*view));
          ++leaves;
        }
        if (leaving && leaving->fold(*view)) {
          int first = ((leaving_slot + 5) % 6) * rows;
          auto begin = retired_seen.begin() + first;
          if (std::count(begin, begin + rows, true) == rows &&
              leaving->view().complete(leaving_slot)) {
            ++leaving_sets;
            std::vector<uint64_t> half(retired.begin() + size_t(first) * words,
                                       retired.begin() + size_t(first + rows) * words);
            leaving_errors += set_errors(leaving->view(), leaving_slot, half);
          }
          std::fill(begin, begin + rows, false);
          folded += leaving->folded();
          leaving.reset();
        }

        after_leave = view->leave();
        return seen >= boundaries;
      },
      (boundaries + 6) * kb::kPaceLong, "twelve window boundaries");
  r.check(errors == 0 && sets >= boundaries,
          "syndromes equal H times the stored bits at %llu boundaries (%llu sets, %llu rows "
          "differ)",
          (unsigned long long)seen, (unsigned long long)sets, (unsigned long long)errors);
  r.check(leaves > 0 && leaving_sets == leaves && leaving_errors == 0,
          "syndromes of every leaving set equal H times its bits (%llu of %llu leaving sets, "
          "%llu rows differ)",
          (unsigned long long)leaving_sets, (unsigned long long)leaves,
          (unsigned long long)leaving_errors);
  r.check(copies == 0, "both syndrome store copies agree at every boundary (%llu entries differ)",
          (unsigned long long)copies);
  r.note("kb_supd writes held in kb_supd at the boundaries: %llu",
         (unsigned long long)folded);
  check_protocol(b, r);
}

void test_reset(VerilatedContext* context, Results& r) {
  const uint64_t seed = 501;
  Bench b(context, &r, seed, 60000);
  idle_carriers(b, seed);
  b.line[0].reset(new LoopbackSource(ImpairConfig()));
  b.loopback[0] = true;
  SourceConfig rate;
  rate.mode = SourceConfig::kRate;
  b.source[0].configure(rate, seed + 1);
  reset_and_identify(b, r);

  // traffic up to the middle of the third delivered block
  b.write(KB_REG_IRQ_ENABLE, KB_ALARM_BIT(0, KB_ALARM_LOCK));
  if (!bring_up_rx(b, 0) || !bring_up_tx(b, 0)) return;
  b.run_until(
      [&] { return b.rx[0].blocks().size() >= 2 && b.rx[0].words_in_current() >= 300; },
      12 * kb::kPaceLong + kDelay, "two delivered blocks before the reset");
  Impairment* im = b.line[0]->impairment();
  uint64_t lock = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);
  auto sent = [&](uint64_t k) { return sent_words(b.tx[0], k); };
  uint64_t first = first_delivered(r, b.rx[0], 0, lock + kPriming, sent);
  std::vector<int64_t> before = latencies(b.rx[0], im, 0, first);
  Delivery d = compare_delivered(b.rx[0], 0, 2, [&](size_t j) { return sent(first + j); });
  report_delivery(r, d, 2, "before the reset");
  check_tx(b, r, 0, first + 2, "before the reset");
  r.check(b.top()->irq, "LOCK alarm drives irq before the reset");

  // reset in mid-traffic with an access held on the APB
  b.apb_in_reset = true;
  b.quiet = 0xF;
  b.reset(kResetCycles + 1);
  b.apb_in_reset = false;
  b.line[0].reset(new LoopbackSource(ImpairConfig()));
  size_t delivered_before = b.rx[0].blocks().size();

  // first cycle after reset: APB setup phase and a client word on offer
  b.source[0].restart(true);
  Word256 offered = b.source[0].word();
  uint32_t id = b.read(KB_REG_ID);
  r.check(id == KB_ID_VALUE && !b.apb.slverr,
          "APB read started in the first cycle after reset: 0x%08x", id);
  r.check(b.reset_violation.count == 0, "outputs low in every reset cycle (%llu cycles, first %s)",
          (unsigned long long)b.reset_violation.count,
          b.reset_violation.count ? b.reset_violation.what.c_str() : "none");

  // every register at its reset value
  struct Expect {
    uint32_t addr;
    uint32_t value;
    uint32_t mask;
    const char* name;
  };
  const uint32_t all_bits = 0xFFFFFFFFu;
  const uint32_t state = KB_STATUS_RX_STATE_MASK | KB_STATUS_ACTIVE | KB_STATUS_TX_RUNNING;
  const Expect expects[] = {
      {KB_CARRIER_REG(0, KB_REG_RX_CFG), KB_RX_CFG_RESET, all_bits, "RX_CFG"},
      {KB_CARRIER_REG(0, KB_REG_TX_CFG), KB_TX_CFG_RESET, all_bits, "TX_CFG"},
      {KB_CARRIER_REG(0, KB_REG_WEIGHT), KB_WEIGHT_RESET, all_bits, "WEIGHT"},
      {KB_CARRIER_REG(0, KB_REG_BP_LIMIT), KB_BP_LIMIT_RESET, all_bits, "BP_LIMIT"},
      {KB_CARRIER_REG(0, KB_REG_PENDING), 0, all_bits, "PENDING"},
      {KB_CARRIER_REG(0, KB_REG_STATUS), KB_RX_STATE_HUNT, state, "STATUS"},
      {KB_REG_IRQ_STATUS, 0, all_bits, "IRQ_STATUS"},
      {KB_REG_IRQ_ENABLE, 0, all_bits, "IRQ_ENABLE"},
      {KB_CARRIER_REG(0, KB_REG_BLOCKS), 0, all_bits, "BLOCKS"},
      {KB_CARRIER_REG(0, KB_REG_PRIMING), 0, all_bits, "PRIMING"},
      {KB_CARRIER_REG(0, KB_REG_CORR_ONES), 0, all_bits, "CORR_ONES"}};
  for (const Expect& e : expects) {
    uint32_t v = b.read(e.addr);
    r.check((v & e.mask) == e.value, "%s reads 0x%x after reset (expect 0x%x)", e.name, v & e.mask,
            e.value);
  }
  r.check(!b.top()->irq, "irq low after reset");

  // the word offered in the first cycle is the first one taken
  if (!bring_up_rx(b, 0)) return;
  r.check(b.tx[0].accepted_words().empty(), "no client word taken while the transmitter is off");
  b.quiet = 0xE;
  if (!bring_up_tx(b, 0)) return;
  b.run_until(
      [&] { return b.rx[0].blocks().size() >= delivered_before + 3; },
      12 * kb::kPaceLong + kDelay, "three delivered blocks after the reset");
  const auto& accepted = b.tx[0].accepted_words();
  r.check(!accepted.empty() && accepted.front() == offered,
          "the client word offered in the first cycle after reset is the first word taken");
  im = b.line[0]->impairment();
  lock = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);
  first = first_delivered(r, b.rx[0], delivered_before, lock + kPriming, sent);
  d = compare_delivered(b.rx[0], delivered_before, 3, [&](size_t j) { return sent(first + j); });
  report_delivery(r, d, 3, "after the reset");
  check_tx(b, r, 0, first + 3, "after the reset");
  std::vector<int64_t> after = latencies(b.rx[0], im, delivered_before, first);
  std::vector<int64_t> all = before;
  all.insert(all.end(), after.begin(), after.end());
  check_latencies(r, all, "before and after the reset");

  // second reset: a write in the first cycle after it
  b.quiet = 0xF;
  b.reset(kResetCycles);
  b.write(KB_REG_IRQ_ENABLE, KB_ALARM_BIT(2, KB_ALARM_LOL));
  bool write_error = b.apb.slverr;
  uint32_t enable = b.read(KB_REG_IRQ_ENABLE);
  r.check(!write_error && enable == KB_ALARM_BIT(2, KB_ALARM_LOL),
          "APB write started in the first cycle after reset takes effect (0x%08x)", enable);
  r.check(b.reset_violation.count == 0, "outputs low in every cycle of both resets");
  check_quiet(b, r);
  check_protocol(b, r);
}

void test_latency(VerilatedContext* context, Results& r) {
  const uint64_t seed = 601;
  ImpairConfig impair;
  impair.seed = seed;
  // two words of random bits, then the stream 137 bits into a word
  impair.offset = 2 * kb::kLineWidth + 137;
  impair.ber = kTargetBer;
  const uint64_t lock = 2;
  const uint64_t clean = 4;
  const uint64_t noisy = 6;
  impair.error_first = lock + kPriming + clean;
  impair.error_last = impair.error_first + noisy - 1;
  auto justify = [](uint64_t k) { return k % 3 == 1; };

  Bench b(context, &r, seed, 40000);
  idle_carriers(b, seed);
  reset_and_identify(b, r);
  if (!bring_up_rx(b, 0)) return;
  auto* source = new CodedSource(impair, seed + 1, b.cycle() + 7, justify);
  b.line[0].reset(source);
  b.quiet = 0xE;
  Impairment* im = source->impairment();
  uint64_t predicted = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);
  r.check(predicted == lock, "lock predicted at block %llu", (unsigned long long)predicted);

  const size_t delivered = clean + noisy + 1;
  b.run_until([&] { return b.rx[0].blocks().size() >= delivered; },
              (lock + kPriming + delivered + 8) * kb::kPaceLong + kDelay,
              "eleven delivered blocks");
  uint64_t first = first_delivered(r, b.rx[0], 0, lock + kPriming,
                                   [&](uint64_t k) { return source->words(k); });
  Delivery d = compare_delivered(b.rx[0], 0, delivered,
                                 [&](size_t j) { return source->words(first + j); });
  report_delivery(r, d, delivered, "misaligned line, valid gaps, justified blocks");

  std::vector<int64_t> all = latencies(b.rx[0], im, 0, first);
  std::vector<int64_t> light(all.begin(), all.begin() + std::min<size_t>(clean, all.size()));
  std::vector<int64_t> loaded(all.begin() + std::min<size_t>(clean, all.size()), all.end());
  check_latencies(r, light, "clean blocks");
  check_latencies(r, loaded, "blocks at 4.0e-3");
  check_latencies(r, all, "all delivered blocks");
  check_quiet(b, r);
  check_protocol(b, r);
}

struct Test {
  const char* name;
  void (*run)(VerilatedContext*, Results&);
};

const Test kTests[] = {
    {"tx-match", test_tx_match},
    {"correct", [](VerilatedContext* c, Results& r) { run_correct(c, r, 201); }},
    {"correct-202", [](VerilatedContext* c, Results& r) { run_correct(c, r, 202); }},
    {"correct-203", [](VerilatedContext* c, Results& r) { run_correct(c, r, 203); }},
    {"stall", test_stall},
    {"syndrome-invariant", test_syndrome_invariant},
    {"reset", test_reset},
    {"latency", test_latency},
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // an assertion ends the test through the bench, so the summary line still prints
  context->fatalOnError(false);
  std::string name;
  const char* arg = context->commandArgsPlusMatch("test=");
  if (arg && *arg) name = std::strchr(arg, '=') + 1;

  Results results(name.empty() ? "top" : name);
  const Test* test = nullptr;
  for (const Test& t : kTests) {
    if (name == t.name) test = &t;
  }
  if (!test) {
    results.check(false, "unknown test '%s' (give +test=NAME)", name.c_str());
  } else {
    auto start = std::chrono::steady_clock::now();
    try {
      test->run(context.get(), results);
    } catch (const Abort& e) {
      results.note("stopped: %s", e.what());
    }
    double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    results.note("%s took %.1f s", name.c_str(), seconds);
  }
  std::printf("%d passed, %d failed\n", results.passed(), results.failed());
  return results.failed() ? 1 : 0;
}
