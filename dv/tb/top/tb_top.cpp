#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <tuple>

#include "kb_link.h"
#include "kb_regs.h"
#include "sched_shadow.h"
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
// the floor-budget model with skipping off corrects every block at this rate (Skipping and the
// targets)
constexpr double kSkipOffBer = 2.75e-3;
constexpr int kDeliveredTarget = 64;
constexpr int kLanes = 16;

// marker word to first client word at the product size, by the rule of the model
const int64_t kLatency = int64_t(kb::first_word_latency(kb::WindowConfig()));
// cycles from the marker word of a block in LOCK to the cycle in which its boundary is confirmed
// and a receive setting applies
constexpr uint64_t kMarkLat = 16;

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
  return r.check(equal && values.front() == kLatency,
                 "%s: every delivered block has the latency %lld (%s)", what,
                 (long long)kLatency, list.c_str());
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
  const auto [injected, ones, noisy] = im->errors(first, delivered);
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

// The window is taken in the cycle after every window boundary, when every block of the window is
// complete, with the writes still queued in kb_supd and kb_wmem. The set that leaves is taken one
// cycle earlier, in the cycle of the boundary, with its left half as retirement read it.
class InvariantTracker {
 public:
  explicit InvariantTracker(std::unique_ptr<WindowView> view)
      : view_(std::move(view)),
        retired_(size_t(6) * kb::kRows * kWords),
        retired_seen_(size_t(6) * kb::kRows) {}

  // once per cycle, between clock edges
  void step() {
    const auto began = std::chrono::steady_clock::now();
    check_step();
    seconds += std::chrono::duration<double>(std::chrono::steady_clock::now() - began).count();
  }

  void check_step() {
    const int rows = kb::kRows;
    int slot = 0, row = 0;
    bool read = view_->retire_read(&slot, &row) && slot < 6 && row < rows;
    reads_ = {read ? slot * rows + row : -1, reads_[0], reads_[1]};
    if (reads_[2] >= 0) {
      view_->retired_row(&retired_[size_t(reads_[2]) * kWords]);
      retired_seen_[reads_[2]] = true;
    }

    if (after_leave_) {
      image_.reset(new WindowImage(*view_));
      copies += view_->copies_differ();
    }
    if (image_ && image_->fold(*view_)) {
      errors += window_errors(image_->view(), &sets);
      folded += image_->folded();
      image_.reset();
      ++seen;
    }

    if (view_->leaving() >= 0) {
      leaving_slot_ = view_->leaving();
      leaving_.reset(new WindowImage(*view_));
      ++leaves;
    }
    if (leaving_ && leaving_->fold(*view_)) {
      int first = ((leaving_slot_ + 5) % 6) * rows;
      auto begin = retired_seen_.begin() + first;
      if (std::count(begin, begin + rows, true) == rows &&
          leaving_->view().complete(leaving_slot_)) {
        ++leaving_sets;
        std::vector<uint64_t> half(retired_.begin() + size_t(first) * kWords,
                                   retired_.begin() + size_t(first + rows) * kWords);
        leaving_errors += set_errors(leaving_->view(), leaving_slot_, half);
      }
      std::fill(begin, begin + rows, false);
      folded += leaving_->folded();
      leaving_.reset();
    }

    after_leave_ = view_->leave();
  }

  void report(Results& r, uint64_t boundaries, const char* what) const {
    r.check(errors == 0 && sets >= boundaries,
            "%s: syndromes equal H times the stored bits at %llu boundaries (%llu sets, %llu rows "
            "differ)",
            what, (unsigned long long)seen, (unsigned long long)sets,
            (unsigned long long)errors);
    r.check(leaves > 0 && leaving_sets == leaves && leaving_errors == 0,
            "%s: syndromes of every leaving set equal H times its bits (%llu of %llu leaving sets, "
            "%llu rows differ)",
            what, (unsigned long long)leaving_sets, (unsigned long long)leaves,
            (unsigned long long)leaving_errors);
    r.check(copies == 0,
            "%s: both syndrome store copies agree at every boundary (%llu entries differ)", what,
            (unsigned long long)copies);
    r.note("%s: kb_supd writes held in kb_supd at the boundaries: %llu, %.1f s of checking",
           what, (unsigned long long)folded, seconds);
  }

  double seconds = 0.0;

  uint64_t seen = 0;
  uint64_t sets = 0;
  uint64_t errors = 0;
  uint64_t copies = 0;
  uint64_t folded = 0;
  uint64_t leaves = 0;
  uint64_t leaving_sets = 0;
  uint64_t leaving_errors = 0;

 private:
  static constexpr int kWords = (kb::kRows + 63) / 64;

  std::unique_ptr<WindowView> view_;
  bool after_leave_ = false;
  std::unique_ptr<WindowImage> image_;
  std::unique_ptr<WindowImage> leaving_;
  int leaving_slot_ = 0;

  // retired rows of every block slot, kept until the set whose left half they are has left
  std::vector<uint64_t> retired_;
  std::vector<bool> retired_seen_;
  std::array<int, 3> reads_{-1, -1, -1};
};

// an invariant tracker on the testbench view of every carrier's kb_wmem
bool track_all(Bench& b, Results& r, std::vector<std::unique_ptr<InvariantTracker>>* trackers) {
  for (int c = 0; c < kCarriers; ++c) {
    std::string missing;
    std::unique_ptr<WindowView> view = bind_window_view(b.top(), c, &missing);
    if (!r.check(view != nullptr, "carrier %d: testbench view of kb_wmem bound (missing: %s)", c,
                 missing.empty() ? "none" : missing.c_str())) {
      return false;
    }
    trackers->emplace_back(new InvariantTracker(std::move(view)));
  }
  return true;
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
  InvariantTracker tracker(std::move(view));

  // loopback at the target rate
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
  b.run_until(
      [&] {
        tracker.step();
        return tracker.seen >= boundaries;
      },
      (boundaries + 6) * kb::kPaceLong, "twelve window boundaries");
  tracker.report(r, boundaries, "carrier 0");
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

// four carriers

constexpr uint64_t kInterval = kb::kPaceLong;
constexpr uint64_t kFloor = 2550;
constexpr uint64_t kSpare = 5400;
constexpr uint64_t kSharedIntervals = 64;
constexpr int kFlipShare = 2;
constexpr uint64_t kFlipBank = 4;
constexpr int kRowsPerLane = 32;
// a ready codeword waits at most for every other position of its lane, each granted within one
// turn of the floor-group rotation
constexpr uint64_t kReadyWait = uint64_t(kCarriers) * 6 * kRowsPerLane;
// same-bit meetings that test-top-contention needs to see the lane order in
constexpr uint64_t kMeetingsShown = 20;
// cycles from the issue of a column codeword to the issue of the row that its flip makes
// correctable, as measured on the design. A change of the pipeline moves the meetings of
// test-top-contention, and the case then fails on too few of them.
constexpr int kMeetingLag = 22;
// carrier 0 of test-top-contention starts its line this much after the looped carriers, so that
// its sets become active between their busiest cycles and its scan seldom loses a grant
constexpr uint64_t kMeetingPhase = 650;

// one scheduling interval as kb_sched reports it to kb_stat and kb_supd sees it
struct IntervalRecord {
  uint64_t start = 0;
  uint64_t end = 0;
  bool complete = false;
  uint32_t active = 0;
  std::array<uint64_t, kCarriers> slots{};
  std::array<uint64_t, kCarriers> reported{};
  std::array<uint64_t, kCarriers> validated{};
  std::array<uint64_t, kCarriers> discarded{};
  std::array<uint64_t, kCarriers> credit_low{};
  std::array<uint64_t, kCarriers> flips{};
  // floor rule: ready work in every cycle, no flush, and the toggles of the credit-low cycles
  std::array<bool, kCarriers> ready{{true, true, true, true}};
  std::array<bool, kCarriers> flushed{};
  std::array<uint64_t, kCarriers> low_flips{};
  std::array<uint64_t, kCarriers> fewest_ready{{kNever, kNever, kNever, kNever}};
  std::array<uint64_t, kCarriers> applied{};
  std::array<uint64_t, kCarriers> positions{};
  // judged results whose set left between their grant and the window state of their judgment
  std::array<uint64_t, kCarriers> window_discards{};
};

// skipping mode of a carrier as the floor rule reads it
enum class Skip { kOn, kOff, kUnknown };

// ready codewords of one carrier and lane, as 192-position bitmaps
struct LaneMirror {
  std::array<uint64_t, 3> dirty{};
  std::array<uint64_t, 3> flight{};
  std::array<uint64_t, 3> set_now{};
};

// kb_sched slot increments, kb_supd issue, releases and credit, and the kb_wmem toggles of every
// carrier, read through VPI in every cycle
class PoolProbe {
 public:
  PoolProbe(Vkb_top* top, std::string* missing) {
    std::string base = std::string(top->name()) + ".kb_top.";
    auto at = [&](const std::string& name) { return Signal(base + name, missing); };
    slots_used_ = at("u_sched.slots_used");
    interval_start_ = at("u_sched.interval_start");
    interval_slots_ = at("u_sched.interval_slots");
    interval_active_ = at("u_sched.interval_active");
    iss_valid_ = at("u_supd.iss_valid");
    iss_carrier_ = at("u_supd.iss_carrier");
    iss_addr_ = at("u_supd.iss_addr");
    rel_valid_ = at("u_supd.rel_valid");
    rel_carrier_ = at("u_supd.rel_carrier");
    rel_addr_ = at("u_supd.rel_addr");
    rel_dirty_ = at("u_supd.rel_dirty");
    judged_valid_ = at("u_supd.judged_rel_valid");
    judged_addr_ = at("u_supd.judged_rel_addr");
    judged_dirty_ = at("u_supd.judged_rel_dirty");
    credit_ok_ = at("u_supd.credit_ok");
    res_valid_ = at("u_supd.res_valid");
    res_status_ = at("u_supd.res_status");
    res_count_ = at("u_supd.res_count");
    res_side_ = at("u_supd.res_side");
    for (int k = 0; k < 3; ++k) res_pos_[k] = at("u_supd.res_pos" + std::to_string(k));
    for (int c = 0; c < kCarriers; ++c) {
      std::string wmem = "g_carrier[" + std::to_string(c) + "].u_wmem.";
      ft_valid_[c] = at(wmem + "ft_valid");
      active_[c] = at(wmem + "u_ctrl.active_reg");
      epoch_[c] = at(wmem + "u_ctrl.epoch_reg");
      forming_[c] = at(wmem + "u_ctrl.forming_reg");
      leave_[c] = at(wmem + "win_leave");
      wr_valid_[c] = at(wmem + "wr_valid");
      wr_addr_[c] = at(wmem + "wr_addr");
      wr_nonzero_[c] = at(wmem + "wr_nonzero");
    }
    carrier_w_ = iss_carrier_.width() / kLanes;
    addr_w_ = iss_addr_.width() / kLanes;
    used_w_ = slots_used_.width() / kCarriers;
    count_w_ = interval_slots_.width() / kCarriers;
    side_w_ = res_side_.width() / kLanes;
    // positions whose row 16 q + lane exists, in every syndrome slot
    for (int l = 0; l < kLanes; ++l) {
      for (int p = 0; p < kSlots * kRowsPerLane; ++p) {
        if (kLanes * (p % kRowsPerLane) + l < kb::kRows) exists_[l][p >> 6] |= uint64_t(1) << (p & 63);
      }
    }
    skip.fill(Skip::kOn);
    for (auto& slots : left_at_) slots.fill(kNever);
  }

  // the bitmaps of kb_sched as the floor rule defines them, from the window state, the issues,
  // the releases and the syndrome write reports
  void mirror_window(uint64_t cycle) {
    for (int c = 0; c < kCarriers; ++c) {
      uint32_t active = uint32_t(active_[c].value());
      uint64_t epoch = epoch_[c].value();
      if (epoch != epoch_seen_[c]) {
        for (LaneMirror& m : mirror_[c]) m = LaneMirror();
        epoch_seen_[c] = epoch;
        current.flushed[c] = true;
        flushes[c].push_back(cycle);
      }
      uint32_t left = active_seen_[c] & ~active;
      for (int s = 0; s < kSlots; ++s) {
        if (!((left >> s) & 1)) continue;
        for (LaneMirror& m : mirror_[c]) {
          for (int q = 0; q < kRowsPerLane; ++q) clear_bit(&m.dirty, kRowsPerLane * s + q);
        }
      }
      active_seen_[c] = active;
      // the oldest set stops being active in the cycle of its leaving strobe
      window_[c] = active;
      if (leave_[c].value() && __builtin_popcount(active) == kSlots - 1) {
        int forming = int(forming_[c].value());
        for (int k = 1; k < kSlots; ++k) {
          int s = (forming + k) % kSlots;
          if ((active >> s) & 1) {
            window_[c] &= ~(1u << s);
            left_at_[c][s] = cycle;
            break;
          }
        }
      }
    }
  }

  // ready codewords at the start of the cycle, after the grants of the last cycle
  void mirror_ready() {
    for (int c = 0; c < kCarriers; ++c) {
      std::array<uint64_t, 3> slots{};
      for (int s = 0; s < kSlots; ++s) {
        if (!((window_[c] >> s) & 1)) continue;
        for (int q = 0; q < kRowsPerLane; ++q) set_bit(&slots, kRowsPerLane * s + q);
      }
      uint64_t fewest = kNever;
      for (int l = 0; l < kLanes; ++l) {
        const LaneMirror& m = mirror_[c][l];
        uint64_t count = 0;
        for (int w = 0; w < 3; ++w) {
          uint64_t wanted = skip[c] == Skip::kOff ? ~uint64_t(0) : m.dirty[w];
          count += __builtin_popcountll(wanted & slots[w] & exists_[l][w] & ~m.flight[w]);
        }
        if (skip[c] == Skip::kUnknown) count = 0;
        fewest = std::min(fewest, count);
      }
      ready_now_[c] = fewest;
    }
  }

  void sample(uint64_t cycle) {
    mirror_window(cycle);

    // issues of this cycle are the grants of the last one
    uint64_t issued = iss_valid_.value();
    if (issued) {
      std::vector<uint64_t> carriers = iss_carrier_.read();
      std::vector<uint64_t> addrs = iss_addr_.read();
      for (int l = 0; l < kLanes; ++l) {
        if (!((issued >> l) & 1)) continue;
        int c = int(Signal::field(carriers, l * carrier_w_, carrier_w_));
        uint32_t addr = uint32_t(Signal::field(addrs, l * addr_w_, addr_w_));
        LaneMirror& m = mirror_[c][l];
        set_bit(&m.flight, int(addr));
        issued_at_[c][l][addr] = cycle;
        issued_epoch_[c][l][addr] = epoch_seen_[c];
        ++lane_issues[c][l];
        // a set of a dirty bit in the grant cycle beats the grant's clear
        if (!get_bit(m.set_now, int(addr))) clear_bit(&m.dirty, int(addr));
        uint64_t key = (uint64_t(l) << addr_w_) | addr;
        if (c == traced) traced_issues.emplace(std::make_pair(l, addr), cycle);
        if (c == traced && key == ((uint64_t(watched.first) << addr_w_) | watched.second)) {
          watched_issues.push_back(cycle);
        }
        if (awaiting[c].empty()) continue;
        auto found = awaiting[c].find(key);
        if (found == awaiting[c].end()) continue;
        ++redecoded[c];
        redecode_wait[c] = std::max(redecode_wait[c], cycle - found->second);
        awaiting[c].erase(found);
      }
    }
    mirror_ready();
    time_ready(cycle);

    // slots decided in the last cycle of an interval arrive with its interval_start
    std::vector<uint64_t> used = slots_used_.read();
    for (int c = 0; c < kCarriers; ++c) {
      current.slots[c] += Signal::field(used, c * used_w_, used_w_);
      for (LaneMirror& m : mirror_[c]) m.set_now = {};
    }

    // releases on port 0 and on the judged port of every carrier: in flight ends, and the dirty
    // mark sets dirty while the slot is active
    uint64_t released = rel_valid_.value();
    uint64_t judged = judged_valid_.value();
    if (released || judged) {
      std::vector<uint64_t> carriers = rel_carrier_.read();
      std::vector<uint64_t> addrs = rel_addr_.read();
      std::vector<uint64_t> judged_addrs = judged_addr_.read();
      uint64_t dirty = rel_dirty_.value();
      uint64_t judged_dirty = judged_dirty_.value();
      std::array<uint64_t, kCarriers> now{};
      for (int slice = 0; slice < (kCarriers + 1) * kLanes; ++slice) {
        int l = slice % kLanes;
        int c;
        uint32_t addr;
        bool discard;
        if (slice < kLanes) {
          if (!((released >> slice) & 1)) continue;
          c = int(Signal::field(carriers, slice * carrier_w_, carrier_w_));
          addr = uint32_t(Signal::field(addrs, slice * addr_w_, addr_w_));
          discard = (dirty >> slice) & 1;
        } else {
          int index = slice - kLanes;
          if (!((judged >> index) & 1)) continue;
          c = index / kLanes;
          addr = uint32_t(Signal::field(judged_addrs, index * addr_w_, addr_w_));
          discard = (judged_dirty >> index) & 1;
        }
        LaneMirror& m = mirror_[c][l];
        clear_bit(&m.flight, int(addr));
        if (discard && ((active_seen_[c] >> (addr / kRowsPerLane)) & 1)) {
          set_bit(&m.set_now, int(addr));
        }
        if (slice < kLanes) continue;
        ++judged_releases[c];
        ++now[c];
        ++current.validated[c];
        // the judgment of cycle - 1 saw the window of cycle - 2, and the grant came in the cycle
        // before the issue event, so a leave strobe in between puts the set out of the window
        const uint64_t left = left_at_[c][addr / kRowsPerLane];
        const uint64_t issued_at = issued_at_[c][l][addr];
        if (issued_epoch_[c][l][addr] == epoch_seen_[c] && left != kNever && left + 1 >= issued_at &&
            left + 2 <= cycle) {
          ++current.window_discards[c];
          window_marked_dirty[c] += discard;
        }
        if (discard) {
          ++current.discarded[c];
          awaiting[c].emplace((uint64_t(l) << addr_w_) | addr, cycle);
        } else {
          ++current.applied[c];
        }
        if (c == traced) releases.push_back(Release{cycle, l, addr, discard});
      }
      for (int c = 0; c < kCarriers; ++c) most_validated[c] = std::max(most_validated[c], now[c]);
    }

    // syndrome write reports: a nonzero result sets dirty, a zero one clears it, and a set wins
    for (int c = 0; c < kCarriers; ++c) {
      uint64_t written = wr_valid_[c].value();
      if (!written) continue;
      std::vector<uint64_t> addrs = wr_addr_[c].read();
      uint64_t nonzero = wr_nonzero_[c].value();
      for (int l = 0; l < kLanes; ++l) {
        if (!((written >> l) & 1)) continue;
        int addr = int(Signal::field(addrs, l * addr_w_, addr_w_));
        LaneMirror& m = mirror_[c][l];
        if ((nonzero >> l) & 1) {
          set_bit(&m.set_now, addr);
        } else {
          clear_bit(&m.dirty, addr);
        }
      }
    }
    for (int c = 0; c < kCarriers; ++c) {
      for (LaneMirror& m : mirror_[c]) {
        for (int w = 0; w < 3; ++w) m.dirty[w] |= m.set_now[w];
      }
    }

    // corrected results of the traced carrier as the engines return them, with their positions.
    // The sideband is {carrier, epoch, slot, generation, q}.
    if (traced >= 0 && res_valid_.value()) {
      const uint64_t returned = res_valid_.value();
      std::vector<uint64_t> status = res_status_.read();
      std::vector<uint64_t> count = res_count_.read();
      std::vector<uint64_t> side = res_side_.read();
      std::array<std::vector<uint64_t>, 3> pos;
      for (int k = 0; k < 3; ++k) pos[k] = res_pos_[k].read();
      const int pos_w = res_pos_[0].width() / kLanes;
      for (int l = 0; l < kLanes; ++l) {
        if (!((returned >> l) & 1) || Signal::field(status, 2 * l, 2) != 1) continue;
        const uint64_t band = Signal::field(side, l * side_w_, side_w_);
        if (int(band >> (side_w_ - carrier_w_)) != traced) continue;
        const uint64_t q = band & (kRowsPerLane - 1);
        const uint64_t slot = (band >> (kQBits + kGenBits)) & ((1u << kSlotBits) - 1);
        Return e{cycle, l, uint32_t(kRowsPerLane * slot + q), {-1, -1, -1}};
        const int n = int(Signal::field(count, 2 * l, 2));
        for (int k = 0; k < n && k < 3; ++k) {
          e.pos[k] = int(Signal::field(pos[k], l * pos_w, pos_w));
        }
        returns.push_back(e);
      }
    }

    // corrected results as the engines return them, for the positions per result
    if (count_results) {
      uint64_t returned = res_valid_.value();
      if (returned) {
        std::vector<uint64_t> status = res_status_.read();
        std::vector<uint64_t> count = res_count_.read();
        std::vector<uint64_t> side = res_side_.read();
        for (int l = 0; l < kLanes; ++l) {
          if (!((returned >> l) & 1) || Signal::field(status, 2 * l, 2) != 1) continue;
          int c = int(Signal::field(side, l * side_w_ + side_w_ - carrier_w_, carrier_w_));
          ++corrected[c];
          corrected_positions[c] += Signal::field(count, 2 * l, 2);
        }
      }
    }

    // a discarded codeword whose set has left is not decoded again
    for (int c = 0; c < kCarriers; ++c) {
      if (awaiting[c].empty()) continue;
      uint64_t active = active_seen_[c];
      for (auto entry = awaiting[c].begin(); entry != awaiting[c].end();) {
        int slot = int((entry->first & ((uint64_t(1) << addr_w_) - 1)) / kRowsPerLane);
        if ((active >> slot) & 1) {
          ++entry;
        } else {
          ++left_window[c];
          entry = awaiting[c].erase(entry);
        }
      }
    }

    uint64_t credit = credit_ok_.value();
    for (int c = 0; c < kCarriers; ++c) {
      uint64_t flips = __builtin_popcountll(ft_valid_[c].value());
      current.flips[c] += flips;
      current.positions[c] += flips;
      if (!((credit >> c) & 1)) {
        ++current.credit_low[c];
        current.low_flips[c] += flips;
      }
      most_flips[c] = std::max(most_flips[c], flips);
    }

    if (interval_start_.value()) {
      std::vector<uint64_t> counts = interval_slots_.read();
      for (int c = 0; c < kCarriers; ++c) {
        current.reported[c] = Signal::field(counts, c * count_w_, count_w_);
      }
      current.active = uint32_t(interval_active_.value());
      current.end = cycle;
      intervals.push_back(current);
      current = IntervalRecord();
      current.start = cycle;
      current.complete = true;
      last_start = cycle;
    }

    // the readiness of the last cycle belongs to the interval of its grants' reads, this one
    for (int c = 0; c < kCarriers; ++c) {
      current.ready[c] = current.ready[c] && ready_before_[c] >= kReadyDepth;
      current.fewest_ready[c] = std::min(current.fewest_ready[c], ready_before_[c]);
      ready_before_[c] = ready_now_[c];
    }
  }

  // how long each ready codeword waits for its issue, counting only the cycles in which its
  // carrier holds credit_ok and still needs at least 32 slots for its floor. R is kept exactly
  // from the issue events, which are the reads of the grants of the last cycle, and a grant in the
  // last cycle of an interval is read in the next one, where R starts again at 2,550.
  void time_ready(uint64_t cycle) {
    const bool start_now = interval_start_.value() != 0;
    if (start_now) {
      read_in_interval_.fill(0);
      starts_seen_ = true;
    }
    const uint64_t issued = iss_valid_.value();
    if (issued) {
      std::vector<uint64_t> carriers = iss_carrier_.read();
      for (int l = 0; l < kLanes; ++l) {
        if (!((issued >> l) & 1)) continue;
        ++read_in_interval_[Signal::field(carriers, l * carrier_w_, carrier_w_)];
      }
    }
    const uint64_t since = start_now ? 0 : cycle - last_start;
    const bool next_starts = starts_seen_ && since + 1 == kInterval;
    const uint64_t credit = credit_ok_.value();
    for (int c = 0; c < kCarriers; ++c) {
      std::array<uint64_t, 3> in_window{};
      for (int s = 0; s < kSlots; ++s) {
        if (!((window_[c] >> s) & 1)) continue;
        for (int q = 0; q < kRowsPerLane; ++q) set_bit(&in_window, kRowsPerLane * s + q);
      }
      const uint64_t short_by =
          next_starts ? kFloor : kFloor - std::min<uint64_t>(kFloor, read_in_interval_[c]);
      const bool counted = starts_seen_ && ((credit >> c) & 1) && short_by >= 2 * kLanes;
      const bool known = skip[c] != Skip::kUnknown;
      for (int l = 0; l < kLanes; ++l) {
        const LaneMirror& m = mirror_[c][l];
        std::array<uint64_t, 3>& waiting = waiting_[c][l];
        for (int w = 0; w < 3; ++w) {
          const uint64_t wanted = skip[c] == Skip::kOff ? ~uint64_t(0) : m.dirty[w];
          const uint64_t ready = known ? in_window[w] & exists_[l][w] & wanted & ~m.flight[w] : 0;
          timed_issues[c] += __builtin_popcountll(waiting[w] & ~ready & m.flight[w]);
          for (uint64_t gone = waiting[w] & ~ready; gone; gone &= gone - 1) {
            wait_[c][l][64 * w + __builtin_ctzll(gone)] = 0;
          }
          waiting[w] = ready;
          if (!counted) continue;
          for (uint64_t bits = ready; bits; bits &= bits - 1) {
            const int p = 64 * w + __builtin_ctzll(bits);
            const uint64_t waited = ++wait_[c][l][p];
            if (waited > longest_wait[c]) {
              longest_wait[c] = waited;
              longest_wait_at[c] = "lane " + std::to_string(l) + " position " + std::to_string(p) +
                                   " in cycle " + std::to_string(cycle);
            }
            if (waited == kReadyWait + 1 && !late[c]++) {
              first_late[c] = "lane " + std::to_string(l) + " position " + std::to_string(p) +
                              " in cycle " + std::to_string(cycle);
            }
          }
        }
      }
      counted_cycles[c] += counted;
    }
  }

  // the next cycle with interval_start at or after the given one
  uint64_t next_start(uint64_t cycle) const {
    uint64_t start = last_start;
    while (start < cycle) start += kInterval;
    return start;
  }

  // discarded codewords not issued again within the given time
  uint64_t not_redecoded(int c, uint64_t now, uint64_t within) const {
    uint64_t count = 0;
    for (const auto& entry : awaiting[c]) count += entry.second + within < now;
    return count;
  }

  // corrected results of one carrier as they leave on release port 1
  struct Release {
    uint64_t cycle;
    int lane;
    uint32_t addr;
    bool discarded;
  };
  int traced = -1;
  std::vector<Release> releases;
  // corrected results of the traced carrier as the engines return them
  struct Return {
    uint64_t cycle;
    int lane;
    uint32_t addr;
    std::array<int, 3> pos;
  };
  std::vector<Return> returns;
  // issues of one codeword (lane, address) of the traced carrier
  std::pair<int, uint32_t> watched{-1, 0};
  std::vector<uint64_t> watched_issues;
  // issue cycles of every codeword (lane, address) of the traced carrier
  std::multimap<std::pair<int, uint32_t>, uint64_t> traced_issues;

  std::vector<IntervalRecord> intervals;
  IntervalRecord current;
  // cycles in which the epoch of each carrier's kb_wmem was seen to change
  std::array<std::vector<uint64_t>, kCarriers> flushes;
  // first cycle after the last reset, and the judged releases on port 1 by their carrier's offset
  // from the turn of the lane in their cycle
  std::array<uint64_t, kCarriers> judged_releases{};
  uint64_t last_start = 0;
  std::array<uint64_t, kCarriers> most_flips{};
  std::array<uint64_t, kCarriers> most_validated{};
  std::array<uint64_t, kCarriers> redecoded{};
  std::array<uint64_t, kCarriers> redecode_wait{};
  std::array<uint64_t, kCarriers> left_window{};
  std::array<std::multimap<uint64_t, uint64_t>, kCarriers> awaiting;
  std::array<Skip, kCarriers> skip;
  bool count_results = false;
  std::array<uint64_t, kCarriers> corrected{};
  std::array<uint64_t, kCarriers> corrected_positions{};
  // ready waits of every carrier, against the bound of Ranking
  std::array<uint64_t, kCarriers> longest_wait{};
  std::array<std::string, kCarriers> longest_wait_at{{"none", "none", "none", "none"}};
  std::array<uint64_t, kCarriers> timed_issues{};
  std::array<uint64_t, kCarriers> counted_cycles{};
  std::array<uint64_t, kCarriers> late{};
  std::array<std::string, kCarriers> first_late{{"none", "none", "none", "none"}};
  // window-rule discards that left with judged_rel_dirty set, and whether a case requires none
  std::array<uint64_t, kCarriers> window_marked_dirty{};
  bool no_window_discards = false;
  std::array<std::array<uint64_t, kLanes>, kCarriers> lane_issues{};

  // ready codewords each lane must hold for the floor to be owed (DEPTH + 1)
  static constexpr uint64_t kReadyDepth = 3;
  // fields of the engine sideband below the carrier and epoch
  static constexpr int kQBits = 5;
  static constexpr int kGenBits = 4;
  static constexpr int kSlotBits = 3;

 private:
  static constexpr int kSlots = 6;
  static void set_bit(std::array<uint64_t, 3>* map, int p) { (*map)[p >> 6] |= uint64_t(1) << (p & 63); }
  static void clear_bit(std::array<uint64_t, 3>* map, int p) {
    (*map)[p >> 6] &= ~(uint64_t(1) << (p & 63));
  }
  static bool get_bit(const std::array<uint64_t, 3>& map, int p) { return (map[p >> 6] >> (p & 63)) & 1; }

  Signal slots_used_;
  Signal interval_start_;
  Signal interval_slots_;
  Signal interval_active_;
  Signal iss_valid_;
  Signal iss_carrier_;
  Signal iss_addr_;
  Signal rel_valid_;
  Signal rel_carrier_;
  Signal rel_addr_;
  Signal rel_dirty_;
  Signal judged_valid_;
  Signal judged_addr_;
  Signal judged_dirty_;
  Signal credit_ok_;
  Signal res_valid_;
  Signal res_status_;
  Signal res_count_;
  Signal res_side_;
  std::array<Signal, 3> res_pos_;
  std::array<Signal, kCarriers> ft_valid_;
  std::array<Signal, kCarriers> active_;
  std::array<Signal, kCarriers> epoch_;
  std::array<Signal, kCarriers> forming_;
  std::array<Signal, kCarriers> leave_;
  std::array<Signal, kCarriers> wr_valid_;
  std::array<Signal, kCarriers> wr_addr_;
  std::array<Signal, kCarriers> wr_nonzero_;
  int carrier_w_ = 1;
  int addr_w_ = 1;
  int used_w_ = 1;
  int count_w_ = 1;
  int side_w_ = 1;

  std::array<std::array<uint64_t, 3>, kLanes> exists_{};
  std::array<std::array<LaneMirror, kLanes>, kCarriers> mirror_{};
  std::array<uint64_t, kCarriers> epoch_seen_{};
  std::array<uint32_t, kCarriers> active_seen_{};
  // last leaving strobe of each slot, and the issue cycle and epoch of every codeword
  std::array<std::array<uint64_t, kSlots>, kCarriers> left_at_{};
  std::array<std::array<std::array<uint64_t, kSlots * kRowsPerLane>, kLanes>, kCarriers> issued_at_{};
  std::array<std::array<std::array<uint64_t, kSlots * kRowsPerLane>, kLanes>, kCarriers> issued_epoch_{};
  std::array<uint32_t, kCarriers> window_{};
  std::array<uint64_t, kCarriers> ready_now_{};
  std::array<uint64_t, kCarriers> ready_before_{};
  std::array<std::array<std::array<uint64_t, kSlots * kRowsPerLane>, kLanes>, kCarriers> wait_{};
  std::array<std::array<std::array<uint64_t, 3>, kLanes>, kCarriers> waiting_{};
  std::array<uint64_t, kCarriers> read_in_interval_{};
  bool starts_seen_ = false;
};

std::unique_ptr<PoolProbe> attach_pool(Bench& b, Results& r) {
  std::string missing;
  std::unique_ptr<PoolProbe> pool(new PoolProbe(b.top(), &missing));
  if (!r.check(missing.empty(), "kb_sched and kb_supd ports bound through VPI (missing: %s)",
               missing.empty() ? "none" : missing.c_str())) {
    return nullptr;
  }
  PoolProbe* probe = pool.get();
  Vkb_top* top = b.top();
  b.probes.push_back([probe, top](uint64_t cycle) {
    if (top->rst_n) probe->sample(cycle);
  });
  return pool;
}

// skipping modes of the floor rule from the receive settings a case applies
void set_skip(PoolProbe* pool, const std::array<uint32_t, kCarriers>& rx_cfg) {
  for (int c = 0; c < kCarriers; ++c) {
    pool->skip[c] = (rx_cfg[c] & KB_RX_CFG_SKIP_OFF) ? Skip::kOff : Skip::kOn;
  }
}

// judged results that kb_supd discarded by the window rule outside flushes, per carrier and
// interval up to the given cycle, reported in every slot-counting case and required to be none
// where the case asks
bool check_window_discards(Results& r, const PoolProbe& pool, uint64_t to, const char* what) {
  bool all = true;
  for (int c = 0; c < kCarriers; ++c) {
    uint64_t total = 0;
    uint64_t intervals = 0;
    uint64_t with = 0;
    uint64_t most = 0;
    uint64_t first = kNever;
    for (const IntervalRecord& i : pool.intervals) {
      if (i.end > to) continue;
      ++intervals;
      total += i.window_discards[c];
      with += i.window_discards[c] != 0;
      most = std::max(most, i.window_discards[c]);
      if (i.window_discards[c] && first == kNever) first = i.start;
    }
    std::string text = std::string(what) + ": carrier " + std::to_string(c) + " has " +
                       std::to_string(total) +
                       " results discarded by the window rule outside flushes in " +
                       std::to_string(with) + " of " + std::to_string(intervals) +
                       " intervals (most " + std::to_string(most) +
                       " in one, first in the interval from cycle " +
                       (first == kNever ? std::string("none") : std::to_string(first)) + ", " +
                       std::to_string(pool.window_marked_dirty[c]) + " of the run marked dirty)";
    if (pool.no_window_discards) {
      all &= r.check(total == 0, "%s", text.c_str());
    } else {
      r.note("%s", text.c_str());
    }
  }
  return all;
}

// the floor rule of the specification, on every carrier in every completed interval that ends
// by the given cycle
bool check_floor_rule(Results& r, const PoolProbe& pool, uint64_t to, const char* what) {
  bool all = true;
  r.note("%s: judged releases on the carriers' own ports %llu, %llu, %llu and %llu", what,
         (unsigned long long)pool.judged_releases[0], (unsigned long long)pool.judged_releases[1],
         (unsigned long long)pool.judged_releases[2], (unsigned long long)pool.judged_releases[3]);
  all &= check_window_discards(r, pool, to, what);
  for (int c = 0; c < kCarriers; ++c) {
    uint64_t active = 0;
    uint64_t owed = 0;
    uint64_t met = 0;
    uint64_t held = 0;
    uint64_t broken = 0;
    uint64_t unreported = 0;
    uint64_t fewest = kNever;
    std::string first = "none";
    for (const IntervalRecord& i : pool.intervals) {
      if (!i.complete || i.end > to) continue;
      active += (i.active >> c) & 1;
      if (!i.ready[c] || i.flushed[c]) continue;
      ++owed;
      unreported += !((i.active >> c) & 1);
      fewest = std::min(fewest, i.slots[c]);
      if (i.slots[c] >= kFloor) {
        ++met;
        continue;
      }
      uint64_t missing = kFloor - i.slots[c];
      bool own_flips = kLanes * i.credit_low[c] >= missing &&
                       i.low_flips[c] + kFlipBank >= kFlipShare * i.credit_low[c];
      if (own_flips) {
        ++held;
        continue;
      }
      if (!broken++) {
        first = std::to_string(i.slots[c]) + " slots in the interval from cycle " +
                std::to_string(i.start) + ", fewest ready codewords in a lane " +
                std::to_string(i.fewest_ready[c]) + ", credit_ok low in " +
                std::to_string(i.credit_low[c]) + " cycles with " + std::to_string(i.low_flips[c]) +
                " toggles in them, " + std::to_string(i.flips[c]) + " toggles in the interval";
      }
    }
    const char* mode = pool.skip[c] == Skip::kOff ? "skipping off" : "skipping on";
    all &= r.check(broken == 0,
                   "%s: floor rule on carrier %d (%s): %llu intervals active, floor owed in %llu, "
                   "met in %llu, held by its own flips in %llu, broken in %llu (fewest slots where "
                   "owed %llu, first broken: %s)",
                   what, c, mode, (unsigned long long)active, (unsigned long long)owed,
                   (unsigned long long)met, (unsigned long long)held, (unsigned long long)broken,
                   (unsigned long long)(owed ? fewest : 0), first.c_str());
    if (unreported) {
      r.note("%s: carrier %d had ready work through %llu intervals that interval_active does not "
             "mark active",
             what, c, (unsigned long long)unreported);
    }
    all &= r.check(pool.late[c] == 0,
                   "%s: ready-codeword bound on carrier %d (%s): %llu issues timed over %llu "
                   "credited cycles at least 32 slots short of the floor, longest wait %llu of "
                   "%llu at %s, %llu waits past the bound (first at %s)",
                   what, c, mode, (unsigned long long)pool.timed_issues[c],
                   (unsigned long long)pool.counted_cycles[c],
                   (unsigned long long)pool.longest_wait[c], (unsigned long long)kReadyWait,
                   pool.longest_wait_at[c].c_str(), (unsigned long long)pool.late[c],
                   pool.first_late[c].c_str());
  }
  return all;
}

// slots of a carrier per interval between two cycles, for the report
void note_slots(Results& r, const PoolProbe& pool, int c, uint64_t from, uint64_t to,
                const char* what) {
  uint64_t fewest = kNever;
  uint64_t most = 0;
  uint64_t credit_low = 0;
  uint64_t counted = 0;
  for (const IntervalRecord& i : pool.intervals) {
    if (!i.complete || i.start < from || i.end > to) continue;
    ++counted;
    fewest = std::min(fewest, i.slots[c]);
    most = std::max(most, i.slots[c]);
    credit_low += i.credit_low[c];
  }
  r.note("%s: %llu to %llu slots in each of %llu intervals, credit_ok low in %llu of their cycles",
         what, (unsigned long long)(counted ? fewest : 0), (unsigned long long)most,
         (unsigned long long)counted, (unsigned long long)credit_low);
}

// the snapshot is taken in the cycle after the APB access phase, so the write starts two cycles
// before the cycle that should be captured
void snapshot_at(Bench& b, uint64_t cycle, uint32_t ctrl = KB_CTRL_SNAP) {
  b.run_until([&] { return b.cycle() + 2 >= cycle; }, cycle + 4 - b.cycle(), "snapshot cycle");
  b.write(KB_REG_CTRL, ctrl);
}

uint64_t read_slots(Bench& b, int c) {
  uint64_t low = b.read(KB_CARRIER_REG(c, KB_REG_SLOTS_LO));
  uint64_t high = b.read(KB_CARRIER_REG(c, KB_REG_SLOTS_HI));
  return low | (high << 32);
}

// client backpressure that stays inside the 23 spare cycles of a block interval
SinkConfig client_sink() {
  SinkConfig sink;
  sink.stall = 0.05;
  sink.budget = kb::kPaceLong - kb::kClientWords;
  return sink;
}

void loop_carrier(Bench& b, int c, const ImpairConfig& impair, uint64_t seed) {
  b.line[c].reset(new LoopbackSource(impair));
  b.loopback[c] = true;
  SourceConfig rate;
  rate.mode = SourceConfig::kRate;
  b.source[c].configure(rate, seed + 1);
  b.sink[c].configure(client_sink(), seed + 2);
}

// intact markers on random bits, so the carrier locks and every codeword stays dirty
ImpairConfig random_payload(uint64_t seed) {
  ImpairConfig config;
  config.seed = seed;
  auto rng = std::make_shared<std::mt19937_64>(seed);
  config.inject = [rng](uint64_t, kb::Block* m) {
    const uint64_t last_word = (uint64_t(1) << (kb::kRows % 64)) - 1;
    const uint64_t marker = (uint64_t(1) << kb::kMarkerWidth) - 1;
    for (int row = 0; row < kb::kRows; ++row) {
      for (int w = 0; w < m->words(); ++w) {
        uint64_t bits = (*rng)();
        if (w == m->words() - 1) bits &= last_word;
        if (row == 0 && w == 0) bits &= ~marker;
        m->row(row)[w] = bits;
      }
    }
  };
  return config;
}

// every receive setting is written before any applies, so all carriers apply at one interval
bool bring_up(Bench& b, const std::array<uint32_t, kCarriers>& rx_cfg, uint32_t tx_carriers) {
  for (int c = 0; c < kCarriers; ++c) {
    if (rx_cfg[c]) b.write(KB_CARRIER_REG(c, KB_REG_RX_CFG), rx_cfg[c]);
  }
  for (int c = 0; c < kCarriers; ++c) {
    if (rx_cfg[c] && !b.wait_applied(c, KB_PENDING_RX_CFG, kApplyBudget)) return false;
  }
  for (int c = 0; c < kCarriers; ++c) {
    if (rx_cfg[c] && !b.run_until([&] { return !(status(b, c) & KB_STATUS_CLEARING); },
                                  kApplyBudget, "syndrome store clear done")) {
      return false;
    }
  }
  for (int c = 0; c < kCarriers; ++c) {
    if ((tx_carriers >> c) & 1) b.write(KB_CARRIER_REG(c, KB_REG_TX_CFG), KB_TX_CFG_ENABLE);
  }
  for (int c = 0; c < kCarriers; ++c) {
    if (((tx_carriers >> c) & 1) && !b.wait_applied(c, KB_PENDING_TX_CFG, kApplyBudget)) {
      return false;
    }
  }
  return true;
}

uint64_t predicted_lock(const ImpairConfig& impair) {
  Impairment probe(impair);
  return predict_lock([&](uint64_t k) { return probe.marker_errors(k); }, 0, 40);
}

// counters of one carrier from a snapshot in the middle of a block, so that no block is counted
// on one side only while its words wait in the client buffer
struct Taken {
  Counters n;
  size_t delivered = 0;
};

bool take_delivered(Bench& b, int c, size_t blocks, uint64_t budget, Taken* taken,
                    uint64_t most = kb::kClientWords) {
  if (!b.run_until(
          [&] {
            return b.rx[c].blocks().size() >= blocks &&
                   b.rx[c].words_in_current() >= kb::kClientWords / 2 &&
                   b.rx[c].words_in_current() <= most;
          },
          budget, "delivered blocks")) {
    return false;
  }
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  taken->delivered = b.rx[c].blocks().size();
  taken->n = read_counters(b, c);
  return true;
}

// delivered blocks of a looped-back carrier against the words its client sent, with the
// corrected-bit counters against the errors the channel drew. A carrier with skipping off has no
// correction target, so with corrected false its residual errors and counters are only reported.
uint64_t check_looped(Bench& b, Results& r, int c, uint64_t lock, const Taken& taken,
                      size_t at_least, bool corrected = true) {
  std::string what = "carrier " + std::to_string(c);
  auto sent = [&](uint64_t k) { return sent_words(b.tx[c], k); };
  const Counters& n = taken.n;
  size_t delivered = taken.delivered;
  uint64_t first = first_delivered(r, b.rx[c], 0, lock + kPriming, sent);
  Impairment* im = b.line[c]->impairment();
  const auto [injected, ones, noisy] = im->errors(first, delivered);
  Delivery d = compare_delivered(b.rx[c], 0, delivered, [&](size_t j) { return sent(first + j); });
  if (corrected) {
    report_delivery(r, d, delivered, what.c_str());
  } else {
    r.check(d.blocks == delivered && d.size_errors == 0 && d.user == 0,
            "%s: %llu of %zu blocks delivered whole (%llu with a wrong word count, %llu with "
            "tuser)",
            what.c_str(), (unsigned long long)d.blocks, delivered,
            (unsigned long long)d.size_errors, (unsigned long long)d.user);
    r.note("%s: skipping off, %llu delivered blocks keep %llu residual bits", what.c_str(),
           (unsigned long long)d.bad_blocks, (unsigned long long)d.bad_bits);
  }
  r.check(delivered >= at_least, "%s: %zu blocks delivered (at least %zu)", what.c_str(),
          delivered, at_least);
  r.note("%s: lock at transmit block %llu, %llu delivered blocks carry %llu channel errors",
         what.c_str(), (unsigned long long)lock, (unsigned long long)noisy,
         (unsigned long long)injected);
  if (corrected) {
    r.check(n.corr_ones + n.corr_zeros == injected && n.corr_ones == ones,
            "%s: CORR_ONES %u and CORR_ZEROS %u equal the errors received as 1 and as 0 (%llu, "
            "%llu)",
            what.c_str(), n.corr_ones, n.corr_zeros, (unsigned long long)ones,
            (unsigned long long)(injected - ones));
  } else {
    r.note("%s: CORR_ONES %u and CORR_ZEROS %u, errors received as 1 and as 0 %llu and %llu, "
           "NONZERO %u",
           what.c_str(), n.corr_ones, n.corr_zeros, (unsigned long long)ones,
           (unsigned long long)(injected - ones), n.nonzero);
  }
  r.check((!corrected || n.nonzero == 0) && n.blocks == delivered && n.priming == kPriming,
          "%s: NONZERO %u, BLOCKS %u (expect %zu), PRIMING %u", what.c_str(), n.nonzero,
          n.blocks, delivered, n.priming);
  r.check(n.client_drop == 0 && n.lock_loss == 0 && n.tx_underrun == 0,
          "%s: CLIENT_DROP %u, LOCK_LOSS %u, TX_UNDERRUN %u all 0", what.c_str(), n.client_drop,
          n.lock_loss, n.tx_underrun);
  check_tx(b, r, c, first + delivered, what.c_str());
  return first;
}

bool run_delivered(Bench& b, uint32_t carriers, const std::array<size_t, kCarriers>& blocks,
                   uint64_t budget) {
  return b.run_until(
      [&] {
        for (int c = 0; c < kCarriers; ++c) {
          if (((carriers >> c) & 1) && b.rx[c].blocks().size() < blocks[c]) return false;
        }
        return true;
      },
      budget, "delivered blocks on every carrier");
}

void test_correct4(VerilatedContext* context, Results& r) {
  const uint64_t seeds[kCarriers] = {201, 202, 203, 204};
  std::array<ImpairConfig, kCarriers> impair;
  std::array<uint64_t, kCarriers> lock{};
  uint64_t latest = 0;
  for (int c = 0; c < kCarriers; ++c) {
    impair[c].ber = kTargetBer;
    impair[c].seed = seeds[c];
    lock[c] = predicted_lock(impair[c]);
    if (!r.check(lock[c] != kNever, "carrier %d: lock predicted at block %llu", c,
                 (unsigned long long)lock[c])) {
      return;
    }
    impair[c].error_last = lock[c] + kPriming + kDeliveredTarget;
    latest = std::max(latest, lock[c]);
  }
  const uint64_t span = latest + kPriming + kDeliveredTarget + 4;
  Bench b(context, &r, 1201, span * kb::kPaceLong + kDelay + 12000);
  for (int c = 0; c < kCarriers; ++c) loop_carrier(b, c, impair[c], seeds[c]);

  // syndromes against H times the stored bits at the window boundaries of the run
  std::vector<std::unique_ptr<InvariantTracker>> trackers;
  if (!track_all(b, r, &trackers)) return;
  b.after_edge.push_back([&] {
    if (!b.top()->rst_n) return;
    for (auto& t : trackers) t->step();
  });
  reset_and_identify(b, r);
  if (!bring_up(b, {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE},
                0xF)) {
    return;
  }

  // 65 blocks with errors on every carrier, then a snapshot in the middle of a clean block
  std::array<Taken, kCarriers> taken;
  for (int c = 0; c < kCarriers; ++c) {
    if (!take_delivered(b, c, kDeliveredTarget + 1, span * kb::kPaceLong + kDelay, &taken[c])) {
      return;
    }
  }
  for (int c = 0; c < kCarriers; ++c) {
    uint32_t state = status(b, c);
    check_looped(b, r, c, lock[c], taken[c], kDeliveredTarget + 1);
    r.check((state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_LOCK && (state & KB_STATUS_ACTIVE),
            "carrier %d: STATUS shows LOCK and active (0x%x)", c, state);
  }
  b.after_edge.clear();
  for (int c = 0; c < kCarriers; ++c) {
    r.check(trackers[c]->seen >= kDeliveredTarget,
            "carrier %d: %llu window boundaries checked (at least %d)", c,
            (unsigned long long)trackers[c]->seen, kDeliveredTarget);
    trackers[c]->report(r, kDeliveredTarget,
                        ("carrier " + std::to_string(c) + " window boundaries").c_str());
  }
  check_protocol(b, r);
}

// aggressors of the isolation cases: a mix of failures, all on random payload, or all on random
// payload with skipping off and weight 255 beside a carrier 0 of weight 0, which has skipping off
// or on, or skipping off at the rate its floor alone corrects
enum class Aggressors { kMixed, kRandom, kSaturated, kSaturatedSkipping, kFloor };

// carrier 0 at the target rate beside three aggressors
void run_isolation(VerilatedContext* context, Results& r, Aggressors kind) {
  const bool all_random = kind != Aggressors::kMixed;
  const bool saturating = kind != Aggressors::kMixed && kind != Aggressors::kRandom;
  const bool skipping = kind == Aggressors::kSaturatedSkipping;
  const bool exact = skipping || kind == Aggressors::kFloor;
  const uint64_t seed = 801;
  ImpairConfig impair;
  impair.ber = kind == Aggressors::kFloor ? kSkipOffBer : kTargetBer;
  impair.seed = seed;
  const uint64_t lock = predicted_lock(impair);
  if (!r.check(lock != kNever, "carrier 0: lock predicted at block %llu",
               (unsigned long long)lock)) {
    return;
  }
  impair.error_last = lock + kPriming + kDeliveredTarget;
  const uint64_t span = lock + kPriming + kDeliveredTarget + 4;
  Bench b(context, &r, seed, span * kb::kPaceLong + kDelay + 12000);
  loop_carrier(b, 0, impair, seed);
  // a client that takes every word, so the latency of every block can be checked
  b.sink[0].configure(SinkConfig(), seed + 2);

  StoppedSource* stopping = nullptr;
  for (int c = 1; c < kCarriers; ++c) {
    uint64_t s = seed + 10 * c;
    if (all_random || c == 1) {
      b.line[c].reset(new CodedSource(random_payload(s), s, 0, nullptr));
    } else if (c == 2) {
      // a slip of 7 bits every 8 blocks: lock, four bad markers, loss of lock, relock
      ImpairConfig slipping;
      slipping.seed = s;
      slipping.offset = 211;
      slipping.slip_every = 8;
      slipping.slip_bits = 7;
      b.line[c].reset(new CodedSource(slipping, s, 0, nullptr));
    } else {
      ImpairConfig clean;
      clean.seed = s;
      stopping = new StoppedSource(new CodedSource(clean, s, 0, nullptr), kNever);
      b.line[c].reset(stopping);
    }
    b.sink[c].configure(client_sink(), s + 2);
  }
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  pool->no_window_discards = true;
  reset_and_identify(b, r);
  const uint32_t saturated = KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF;
  const uint32_t aggressor = saturating ? saturated : KB_RX_CFG_ENABLE;
  const uint32_t victim = skipping ? KB_RX_CFG_ENABLE : saturated;
  const std::array<uint32_t, kCarriers> rx_cfg = {victim, aggressor, aggressor, aggressor};
  if (saturating) {
    b.write(KB_CARRIER_REG(0, KB_REG_WEIGHT), 0);
    for (int c = 1; c < kCarriers; ++c) b.write(KB_CARRIER_REG(c, KB_REG_WEIGHT), 255);
  }
  if (!bring_up(b, rx_cfg, 0x1)) return;
  set_skip(pool.get(), rx_cfg);

  // the floor is owed once the first set is active, a block interval after the marker of the
  // second block after lock
  Impairment* im = b.line[0]->impairment();
  if (!b.run_until([&] { return im->marker_cycle(lock + 2) != kNever; },
                   (lock + 4) * kb::kPaceLong + kApplyBudget, "second block after lock")) {
    return;
  }
  const uint64_t owed = im->marker_cycle(lock + 2) + kInterval;
  uint64_t cleared = pool->next_start(owed);
  snapshot_at(b, cleared, KB_CTRL_SNAP | KB_CTRL_SNAP_CLEAR);
  // the line phase against the scheduling interval, as kb_replay --offset takes it
  uint64_t phase = (im->marker_cycle(lock) + kInterval * kInterval - pool->last_start -
                    kb::Pacing::bit_cycle(lock * uint64_t(kb::kBlockBits))) %
                   kInterval;
  r.note("carrier 0: lock at transmit block %llu, line phase %llu cycles", (unsigned long long)lock,
         (unsigned long long)phase);
  if (stopping) stopping->stop_at(b.cycle() + 20 * kb::kPaceLong);

  Taken taken;
  if (!take_delivered(b, 0, kDeliveredTarget + 1, span * kb::kPaceLong + kDelay, &taken)) return;
  const Counters& n = taken.n;
  uint32_t slots_min = b.read(KB_CARRIER_REG(0, KB_REG_SLOTS_MIN));
  std::array<Counters, kCarriers> aggressors;
  for (int c = 1; c < kCarriers; ++c) aggressors[c] = read_counters(b, c);
  const uint64_t end = b.cycle();

  // carrier 0 delivers every block clean, at one latency
  auto sent = [&](uint64_t k) { return sent_words(b.tx[0], k); };
  uint64_t first = first_delivered(r, b.rx[0], 0, lock + kPriming, sent);
  size_t delivered = b.rx[0].blocks().size();
  Delivery d = compare_delivered(b.rx[0], 0, delivered, [&](size_t j) { return sent(first + j); });
  report_delivery(r, d, delivered, "carrier 0 beside the aggressors");
  r.check(delivered >= kDeliveredTarget + 1 && n.lock_loss == 0 && n.nonzero == 0 &&
              n.client_drop == 0,
          "carrier 0: %zu blocks delivered, LOCK_LOSS %u, NONZERO %u, CLIENT_DROP %u", delivered,
          n.lock_loss, n.nonzero, n.client_drop);
  check_latencies(r, latencies(b.rx[0], im, 0, first), "carrier 0 beside the aggressors");

  // exact counts with skipping on and at the skip-off rate, and with skipping on the floor through
  // the floor rule and the ready waits
  if (exact) {
    const Received e = im->errors(first, delivered);
    const uint64_t injected = e.injected;
    const uint64_t ones = e.ones;
    r.check(n.corr_ones + n.corr_zeros == injected && n.corr_ones == ones,
            "carrier 0: CORR_ONES %u and CORR_ZEROS %u equal the errors received as 1 and as 0 "
            "(%llu, %llu)",
            n.corr_ones, n.corr_zeros, (unsigned long long)ones,
            (unsigned long long)(injected - ones));
    r.check(n.blocks == delivered && n.priming == kPriming,
            "carrier 0: BLOCKS %u (expect %zu), PRIMING %u", n.blocks, delivered, n.priming);
  }
  if (skipping) {
    note_slots(r, *pool, 0, owed, end, "carrier 0 with skipping on");
    r.note("carrier 0: SLOTS_MIN %u", slots_min);
    r.check(pool->timed_issues[0] > 0,
            "carrier 0: %llu issues timed against the ready-codeword bound, longest wait %llu",
            (unsigned long long)pool->timed_issues[0], (unsigned long long)pool->longest_wait[0]);
  }

  if (kind == Aggressors::kFloor) note_slots(r, *pool, 0, owed, end, "carrier 0 with skipping off");

  // with skipping off, the floor in every completed interval from the slot increments
  uint64_t checked = 0;
  uint64_t short_intervals = 0;
  uint64_t fewest = kNever;
  uint64_t disagree = 0;
  std::string first_short = "none";
  for (const IntervalRecord& i : pool->intervals) {
    if (skipping || !i.complete || i.start < owed || i.end > end) continue;
    ++checked;
    fewest = std::min(fewest, i.slots[0]);
    disagree += i.slots[0] != i.reported[0];
    if (i.slots[0] < kFloor) {
      if (!short_intervals++) {
        first_short = std::to_string(i.slots[0]) + " slots in the interval from cycle " +
                      std::to_string(i.start) + ", " + std::to_string(i.credit_low[0]) +
                      " cycles without credit";
      }
    }
  }
  if (!skipping) {
    r.check(checked >= kDeliveredTarget && short_intervals == 0,
            "carrier 0: at least 2550 slots in each of %llu completed intervals from the slot "
            "increments (%llu short, fewest %llu, first %s)",
            (unsigned long long)checked, (unsigned long long)short_intervals,
            (unsigned long long)fewest, first_short.c_str());
    r.note("carrier 0: interval_slots differs from the summed increments in %llu intervals",
           (unsigned long long)disagree);
    r.check(slots_min >= kFloor,
            "carrier 0: SLOTS_MIN %u over the same intervals (at least 2550)", slots_min);
  }

  // the aggressors did what they were set up to do
  for (int c = 1; c < kCarriers; ++c) {
    uint32_t state = status(b, c);
    bool random = all_random || c == 1;
    if (random) {
      r.check(aggressors[c].uncorr > 0 && aggressors[c].lock_loss == 0,
              "carrier %d on random payload: locked throughout, UNCORR %u, SLOTS_MIN %u", c,
              aggressors[c].uncorr, b.read(KB_CARRIER_REG(c, KB_REG_SLOTS_MIN)));
    } else if (c == 2) {
      r.check(aggressors[c].lock_loss >= 2, "carrier 2 slipping: LOCK_LOSS %u (at least 2)",
              aggressors[c].lock_loss);
    } else {
      r.check(aggressors[c].lock_loss == 1 &&
                  (state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_HUNT,
              "carrier 3 line stopped: LOCK_LOSS %u, STATUS 0x%x", aggressors[c].lock_loss, state);
    }
  }
  check_floor_rule(r, *pool, end, "beside the aggressors");
  check_protocol(b, r);
}

// deficits of kb_sched, one 16-bit signed value per carrier
std::array<int, kCarriers> read_deficits(Bench& b, Results& r) {
  std::array<int, kCarriers> out{};
  std::string missing;
  Signal deficits(std::string(b.top()->name()) + ".kb_top.u_sched.u_arb.deficit_reg", &missing);
  if (!r.check(missing.empty(), "deficits of kb_sched readable (%s)", missing.c_str())) return out;
  uint64_t bits = deficits.read()[0];
  for (int c = 0; c < kCarriers; ++c) out[c] = int(int16_t(uint16_t(bits >> (16 * c))));
  return out;
}

// a clean line of coded data at an offset of its own, and a client within the spare cycles
void clean_line(Bench& b, int c, uint64_t seed) {
  ImpairConfig clean;
  clean.seed = seed + c;
  clean.offset = 97 * c;
  b.line[c].reset(new CodedSource(clean, seed + c, 0, nullptr));
  b.sink[c].configure(client_sink(), seed + 20 + c);
}

// every carrier saturated with skipping off at the given weights, with five active sets each
bool saturate(Bench& b, Results& r, PoolProbe* pool, const std::array<uint32_t, kCarriers>& w) {
  reset_and_identify(b, r);
  for (int c = 0; c < kCarriers; ++c) b.write(KB_CARRIER_REG(c, KB_REG_WEIGHT), w[c]);
  const uint32_t saturated = KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF;
  if (!bring_up(b, {saturated, saturated, saturated, saturated}, 0)) return false;
  set_skip(pool, {saturated, saturated, saturated, saturated});
  for (int c = 0; c < kCarriers; ++c) {
    if (!b.run_until([&] { return (status(b, c) & KB_STATUS_ACTIVE) != 0; },
                     6 * kb::kPaceLong, "carrier active")) {
      return false;
    }
  }
  b.run(7 * kb::kPaceLong);
  return true;
}

// spare slots under saturation against the programmed weights
void run_sharing(VerilatedContext* context, Results& r, const std::array<uint32_t, kCarriers>& w,
                 uint64_t seed) {
  Bench b(context, &r, seed, 120000);
  for (int c = 0; c < kCarriers; ++c) clean_line(b, c, seed);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  // spare slots of each carrier, and those taken in a lane where no other ranked carrier had a
  // head that passed the check
  std::string missing;
  std::string arb = std::string(b.top()->name()) + ".kb_top.u_sched.u_arb.";
  Signal grant(arb + "grant", &missing);
  Signal floor_lane(arb + "floor_lane", &missing);
  Signal head_ok(arb + "head_ok", &missing);
  Signal ranked(arb + "ranked", &missing);
  Signal deficit_lane(arb + "deficit_lane", &missing);
  Signal leave(std::string(b.top()->name()) + ".kb_top.u_sched.win_leave", &missing);
  if (!r.check(missing.empty(), "ranking of kb_sched readable (%s)", missing.c_str())) return;
  pool->no_window_discards = true;

  // with +trace the cycle-level model of kb_sched runs beside the unit and gives the candidate
  // queues, and every spare grant to a carrier of weight 0 is printed
  const char* trace_arg = context->commandArgsPlusMatch("trace");
  const bool trace = trace_arg && *trace_arg;
  std::unique_ptr<SchedShadow> shadow;
  if (trace) {
    const std::string sched = std::string(b.top()->name()) + ".kb_top.u_sched.";
    shadow.reset(new SchedShadow(sched, arb, &missing));
    if (!r.check(missing.empty(), "ports of kb_sched readable for its model (%s)", missing.c_str())) {
      return;
    }
    SchedShadow* model = shadow.get();
    Vkb_top* top = b.top();
    b.probes.push_back([model, top](uint64_t) { model->sample(!top->rst_n); });
  }

  std::array<uint64_t, kCarriers> spare_seen{};
  std::array<uint64_t, kCarriers> spare_alone{};
  std::array<uint64_t, kCarriers> alone_near_leave{};
  std::map<uint64_t, uint64_t> alone_at;
  // leaving strobes of the last four cycles, four bits a cycle, this cycle lowest
  uint64_t leaves = 0;
  uint64_t count_from = kNever;
  uint64_t count_to = kNever;
  b.probes.push_back([&](uint64_t cycle) {
    leaves = ((leaves << kCarriers) | leave.value()) & 0xFFFF;
    if (cycle < count_from || cycle >= count_to) return;
    uint64_t granted = grant.read()[0];
    uint64_t floors = floor_lane.read()[0];
    uint64_t offered = head_ok.read()[0];
    uint64_t ranks = ranked.read()[0];
    const uint64_t since = cycle - pool->last_start;
    for (int c = 0; c < kCarriers; ++c) {
      for (int l = 0; l < kLanes; ++l) {
        int index = c * kLanes + l;
        if (!((granted >> index) & 1) || ((floors >> index) & 1)) continue;
        ++spare_seen[c];
        bool rival = false;
        for (int o = 0; o < kCarriers; ++o) {
          if (o != c && ((ranks >> o) & 1) && ((offered >> (o * kLanes + l)) & 1)) rival = true;
        }
        if (!rival) {
          ++spare_alone[c];
          alone_near_leave[c] += leaves != 0;
          ++alone_at[since];
        }
        if (!trace || w[c]) continue;
        std::printf("trace spare grant to carrier %d (weight 0) in cycle %llu, interval cycle %llu, "
                    "lane %d, %s\n",
                    c, (unsigned long long)cycle, (unsigned long long)since, l,
                    rival ? "beside a ranked rival with a checked head" : "no rival with a checked head");
        const uint64_t deficits = deficit_lane.read()[0];
        const std::array<int, kCarriers> balance = read_deficits(b, r);
        for (int o = 0; o < kCarriers; ++o) {
          const SchedShadow::Lane& q = shadow->lanes[o][l];
          const int oldest = shadow->inputs().win_oldest[o];
          auto slot = [](int p) { return p < 0 ? std::string("-") : std::to_string(p / 32); };
          std::printf("trace   carrier %d weight %u: ranked %d, floor group %d, deficit group %d, "
                      "head passes %d, deficit %d; model: ranked %d, %d held (positions %d and %d, "
                      "slots %s and %s), head passes %d, pointer %d, oldest slot %d, active 0x%02x\n",
                      o, w[o], int((ranks >> o) & 1), int((floors >> (o * kLanes + l)) & 1),
                      int((deficits >> (o * kLanes + l)) & 1), int((offered >> (o * kLanes + l)) & 1),
                      balance[o], int(shadow->ranked[o]), q.queued, q.held[0], q.held[1],
                      slot(q.held[0]).c_str(), slot(q.held[1]).c_str(), int(q.head_ok), q.pointer,
                      oldest, shadow->inputs().win_active[o]);
        }
        std::printf("trace   win_leave of carriers 0 to 3 in cycles t-3, t-2, t-1 and t: %x %x %x %x; "
                    "model grant in the lane: carrier %d\n",
                    unsigned((leaves >> 12) & 0xF), unsigned((leaves >> 8) & 0xF),
                    unsigned((leaves >> 4) & 0xF), unsigned(leaves & 0xF), shadow->model_grant[l]);
      }
    }
  });
  if (!saturate(b, r, pool.get(), w)) return;

  uint64_t from = pool->next_start(b.cycle() + 8);
  uint64_t to = from + kSharedIntervals * kInterval;
  count_from = from;
  count_to = to;
  snapshot_at(b, from);
  std::array<uint64_t, kCarriers> before;
  for (int c = 0; c < kCarriers; ++c) before[c] = read_slots(b, c);
  snapshot_at(b, to);
  std::array<uint64_t, kCarriers> after;
  for (int c = 0; c < kCarriers; ++c) after[c] = read_slots(b, c);

  uint64_t weights = 0;
  for (uint32_t v : w) weights += v;
  std::array<uint64_t, kCarriers> summed{};
  std::array<uint64_t, kCarriers> credit_low{};
  uint64_t counted = 0;
  uint32_t active = 0xF;
  std::array<uint64_t, kCarriers> fewest;
  fewest.fill(kNever);
  for (const IntervalRecord& i : pool->intervals) {
    if (!i.complete || i.start < from || i.end > to) continue;
    ++counted;
    active &= i.active;
    for (int c = 0; c < kCarriers; ++c) {
      summed[c] += i.slots[c];
      credit_low[c] += i.credit_low[c];
      fewest[c] = std::min(fewest[c], i.slots[c]);
    }
  }
  r.check(counted == kSharedIntervals && active == 0xF,
          "%llu intervals between the snapshots, every carrier active in all (0x%x)",
          (unsigned long long)counted, active);
  uint64_t total = 0;
  for (int c = 0; c < kCarriers; ++c) {
    uint64_t slots = after[c] - before[c];
    total += slots;
    int64_t spare = int64_t(slots) - int64_t(kSharedIntervals * kFloor);
    double expect = double(kSharedIntervals * kSpare) * w[c] / double(weights);
    bool ok;
    double error = 0.0;
    if (w[c]) {
      error = (spare - expect) / expect;
      ok = std::abs(error) <= 0.05;
    } else {
      // under saturation a carrier of weight 0 gets exactly its floor in every interval
      uint64_t over = 0;
      uint64_t most = 0;
      for (const IntervalRecord& i : pool->intervals) {
        if (!i.complete || i.start < from || i.end > to) continue;
        over += i.slots[c] != kFloor;
        most = std::max(most, i.slots[c]);
      }
      ok = spare == 0 && over == 0;
      r.note("carrier %d weight 0: %llu of %llu intervals with other than 2550 slots, most %llu", c,
             (unsigned long long)over, (unsigned long long)counted, (unsigned long long)most);
    }
    r.check(ok,
            "carrier %d weight %u: %lld spare slots over 64 intervals, expected %.0f (%+.2f%%), "
            "fewest slots in an interval %llu",
            c, w[c], (long long)spare, expect, 100.0 * error, (unsigned long long)fewest[c]);
    r.check(fewest[c] >= kFloor, "carrier %d: floor met in every interval", c);
    r.note("carrier %d: %llu cycles without result credit in the 64 intervals", c,
           (unsigned long long)credit_low[c]);
    if (summed[c] != slots) {
      r.note("carrier %d: SLOTS moved by %llu, the increments of the same intervals sum to %llu", c,
             (unsigned long long)slots, (unsigned long long)summed[c]);
    }
  }
  r.note("slots used in 64 intervals: %llu of %llu", (unsigned long long)total,
         (unsigned long long)(kSharedIntervals * kInterval * kLanes));
  std::array<int, kCarriers> deficits = read_deficits(b, r);
  r.note("deficits at the last snapshot %d %d %d %d", deficits[0], deficits[1], deficits[2],
         deficits[3]);
  for (int c = 0; c < kCarriers; ++c) {
    r.note("carrier %d: %llu spare grants between the snapshots, %llu of them in a lane without "
           "another ranked carrier's checked head, %llu of those in a cycle with a leaving strobe "
           "of any carrier in it or the three before",
           c, (unsigned long long)spare_seen[c], (unsigned long long)spare_alone[c],
           (unsigned long long)alone_near_leave[c]);
  }
  if (!alone_at.empty()) {
    std::string cycles;
    for (const auto& at : alone_at) {
      cycles += " " + std::to_string(at.first) + ":" + std::to_string(at.second);
    }
    r.note("grants without another ranked carrier's checked head by interval cycle:%s", cycles.c_str());
  }
  if (shadow) {
    r.check(shadow->differing == 0,
            "model of kb_sched on the unit's ports: grants differ in %llu of %llu cycles (first in "
            "cycle %llu after reset)",
            (unsigned long long)shadow->differing, (unsigned long long)shadow->cycles,
            (unsigned long long)shadow->first_difference);
  }
  b.probes.pop_back();
  if (shadow) b.probes.pop_back();
  check_floor_rule(r, *pool, to, "saturated");
  check_protocol(b, r);
}

void test_latency4(VerilatedContext* context, Results& r) {
  const uint64_t seed = 1001;
  const uint64_t lock = 2;
  const uint64_t clean = 4;
  const uint64_t noisy = 5;
  const int offsets[kCarriers] = {2 * kb::kLineWidth + 137, 0, 1000, 5 * kb::kLineWidth + 3};
  // the latency holds while the client takes every word, so the sinks never stall here
  Bench b(context, &r, seed, 40000);
  reset_and_identify(b, r);
  if (!bring_up(b, {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE}, 0)) {
    return;
  }

  // clean blocks, then blocks at the target rate, with valid gaps and justified blocks
  std::array<CodedSource*, kCarriers> source;
  for (int c = 0; c < kCarriers; ++c) {
    ImpairConfig impair;
    impair.seed = seed + c;
    impair.offset = offsets[c];
    impair.ber = kTargetBer;
    impair.error_first = lock + kPriming + clean;
    impair.error_last = impair.error_first + noisy - 1;
    int phase = c;
    source[c] = new CodedSource(impair, seed + 10 + c, b.cycle() + 7 + 3 * c,
                                [phase](uint64_t k) { return (k + phase) % 3 == 1; });
    b.line[c].reset(source[c]);
    Impairment* im = source[c]->impairment();
    uint64_t predicted = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);
    r.check(predicted == lock, "carrier %d: lock predicted at block %llu", c,
            (unsigned long long)predicted);
  }

  const size_t delivered = clean + noisy + 1;
  std::array<size_t, kCarriers> blocks;
  blocks.fill(delivered);
  if (!run_delivered(b, 0xF, blocks, (lock + kPriming + delivered + 8) * kb::kPaceLong + kDelay)) {
    return;
  }
  for (int c = 0; c < kCarriers; ++c) {
    std::string what = "carrier " + std::to_string(c);
    uint64_t first = first_delivered(r, b.rx[c], 0, lock + kPriming,
                                     [&](uint64_t k) { return source[c]->words(k); });
    Delivery d = compare_delivered(b.rx[c], 0, delivered,
                                   [&](size_t j) { return source[c]->words(first + j); });
    report_delivery(r, d, delivered, what.c_str());
    std::vector<int64_t> all = latencies(b.rx[c], source[c]->impairment(), 0, first);
    std::vector<int64_t> light(all.begin(), all.begin() + std::min<size_t>(clean, all.size()));
    std::vector<int64_t> loaded(all.begin() + std::min<size_t>(clean, all.size()), all.end());
    check_latencies(r, light, (what + ", clean blocks").c_str());
    check_latencies(r, loaded, (what + ", blocks at 4.0e-3").c_str());
    check_latencies(r, all, (what + ", all delivered blocks").c_str());
  }
  check_protocol(b, r);
}

void test_syndrome_invariant4(VerilatedContext* context, Results& r) {
  const uint64_t seed = 1101;
  Bench b(context, &r, seed, 40000);
  std::vector<std::unique_ptr<InvariantTracker>> trackers;
  if (!track_all(b, r, &trackers)) return;
  for (int c = 0; c < kCarriers; ++c) {
    ImpairConfig impair;
    impair.ber = kTargetBer;
    impair.seed = seed + c;
    loop_carrier(b, c, impair, seed + 10 * c);
  }
  reset_and_identify(b, r);
  if (!bring_up(b, {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE},
                0xF)) {
    return;
  }
  const uint64_t boundaries = 12;
  b.run_until(
      [&] {
        bool done = true;
        for (auto& t : trackers) {
          t->step();
          done &= t->seen >= boundaries;
        }
        return done;
      },
      (boundaries + 7) * kb::kPaceLong, "twelve window boundaries on every carrier");
  for (int c = 0; c < kCarriers; ++c) {
    trackers[c]->report(r, boundaries, ("carrier " + std::to_string(c)).c_str());
  }
  check_protocol(b, r);
}

// carrier 2 stops in the middle of a delivered block while the others run at the target rate
void test_line_stop(VerilatedContext* context, Results& r) {
  const uint64_t seed = 1301;
  const int stopped = 2;
  std::array<uint64_t, kCarriers> lock{};
  Bench b(context, &r, seed, 60000);
  for (int c = 0; c < kCarriers; ++c) {
    if (c == stopped) continue;
    ImpairConfig impair;
    impair.ber = kTargetBer;
    impair.seed = seed + c;
    lock[c] = predicted_lock(impair);
    impair.error_last = lock[c] + kPriming + 6;
    loop_carrier(b, c, impair, seed + 10 * c);
  }
  b.sink[stopped].configure(client_sink(), seed + 40);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  reset_and_identify(b, r);
  b.write(KB_REG_IRQ_ENABLE, KB_ALARM_BIT(stopped, KB_ALARM_LINE_STOP));
  if (!bring_up(b, {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE},
                0xF & ~(1u << stopped))) {
    return;
  }
  ImpairConfig impair;
  impair.ber = kTargetBer;
  impair.seed = seed + stopped;
  impair.offset = 1000;
  auto* coded = new CodedSource(impair, seed + 50, b.cycle() + 16, nullptr);
  auto* line = new StoppedSource(coded, kNever);
  b.line[stopped].reset(line);
  Impairment* im = coded->impairment();
  lock[stopped] = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);

  // 63 cycles without a complete row in the third delivered block are no line stop
  RxMonitor& rx = b.rx[stopped];
  if (!b.run_until([&] { return rx.blocks().size() >= 2 && rx.words_in_current() >= 400; },
                   (lock[stopped] + kPriming + 6) * kb::kPaceLong + kDelay,
                   "carrier 2 in its third delivered block")) {
    return;
  }
  const uint64_t short_gap = coded->pause_rows(b.cycle(), 63);
  b.run_until([&] { return b.cycle() > short_gap + 200; }, 400, "the short gap");
  uint32_t gap_status = b.read(KB_REG_IRQ_STATUS);
  uint32_t gap_state = status(b, stopped);
  r.check(!(gap_status & KB_ALARM_BIT(stopped, KB_ALARM_LINE_STOP)) &&
              (gap_state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_LOCK,
          "carrier 2: 63 cycles without a row after cycle %llu are no line stop (IRQ_STATUS "
          "0x%08x, STATUS 0x%x)",
          (unsigned long long)short_gap, gap_status, gap_state);

  // 64 cycles without a complete row with 400 words of the fourth delivered block out are a
  // line stop, although the line comes back after them. It stops for good before its next
  // marker, so the carrier stays in HUNT.
  if (!b.run_until([&] { return rx.blocks().size() >= 3 && rx.words_in_current() >= 400; },
                   4 * kb::kPaceLong, "carrier 2 in its fourth delivered block")) {
    return;
  }
  const uint64_t stop = coded->pause_rows(b.cycle(), 64) + 1;
  const uint64_t resumed = stop + 64;
  line->stop_at(resumed + 100);
  size_t words_before = rx.words_in_current();
  uint64_t markers_before = 0;
  while (im->marker_cycle(markers_before) != kNever) ++markers_before;
  if (!b.run_until([&] { return rx.blocks().size() >= 4; }, 2 * kb::kPaceLong,
                   "the cut block closed")) {
    return;
  }
  const uint64_t closed = b.cycle();
  b.run(16);
  b.quiet |= 1u << stopped;

  // the cut block is a clean prefix closed by one zero word with tlast and tuser
  uint64_t first = first_delivered(r, rx, 0, lock[stopped] + kPriming,
                                   [&](uint64_t k) { return coded->words(k); });
  Delivery d = compare_delivered(rx, 0, 3, [&](size_t j) { return coded->words(first + j); });
  report_delivery(r, d, 3, "carrier 2 before the stop");
  uint64_t owed = im->marker_cycle(lock[stopped] + 2) + kInterval;
  uint64_t fewest = kNever;
  uint64_t most = 0;
  uint64_t credit_low = 0;
  uint64_t counted = 0;
  for (const IntervalRecord& i : pool->intervals) {
    if (!i.complete || i.start < owed || i.end > stop) continue;
    ++counted;
    fewest = std::min(fewest, i.slots[stopped]);
    most = std::max(most, i.slots[stopped]);
    credit_low += i.credit_low[stopped];
  }
  r.note("carrier 2 before the stop: %llu to %llu slots in each of %llu intervals, credit_ok low "
         "in %llu of their cycles",
         (unsigned long long)fewest, (unsigned long long)most, (unsigned long long)counted,
         (unsigned long long)credit_low);
  const RxBlock& cut = rx.blocks()[3];
  std::vector<Word256> expect = coded->words(first + 3);
  size_t kept = cut.words.empty() ? 0 : cut.words.size() - 1;
  std::vector<Word256> prefix(cut.words.begin(), cut.words.begin() + kept);
  std::vector<Word256> want(expect.begin(), expect.begin() + std::min(kept, expect.size()));
  bool zero = !cut.words.empty() && cut.words.back() == Word256();
  r.check(cut.user && zero && kept >= words_before && kept < expect.size() &&
              bit_errors(prefix, want) == 0,
          "carrier 2: the cut block has %zu clean words (%zu before the stop) and a zero word with "
          "tlast and tuser (tuser %d, zero %d), closed %llu cycles after the stop",
          kept, words_before, cut.user, zero, (unsigned long long)(closed - stop));

  uint32_t irq_status = b.read(KB_REG_IRQ_STATUS);
  uint32_t state = status(b, stopped);
  uint64_t markers_after = 0;
  while (im->marker_cycle(markers_after) != kNever) ++markers_after;
  r.check(markers_after == markers_before,
          "carrier 2: no marker sent in the 100 cycles of line after the 64-cycle gap (%llu "
          "markers before, %llu after)",
          (unsigned long long)markers_before, (unsigned long long)markers_after);
  r.check((irq_status & KB_ALARM_BIT(stopped, KB_ALARM_LINE_STOP)) && b.top()->irq,
          "LINE_STOP of carrier 2 raised irq after 64 cycles without a row from cycle %llu "
          "(IRQ_STATUS 0x%08x)",
          (unsigned long long)stop, irq_status);
  if (!pool->flushes[stopped].empty()) {
    r.note("carrier 2: epoch of kb_wmem changed in cycle %llu, %lld cycles after the 64th cycle "
           "without a row",
           (unsigned long long)pool->flushes[stopped][0],
           (long long)(pool->flushes[stopped][0] - (stop + 63)));
  }
  r.check((state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_HUNT && !(state & KB_STATUS_ACTIVE),
          "carrier 2 back in HUNT and inactive (STATUS 0x%x)", state);
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters stop_counts = read_counters(b, stopped);
  r.check(stop_counts.lock_loss == 1 && stop_counts.blocks == 3,
          "carrier 2: LOCK_LOSS %u (expect 1), BLOCKS %u (expect 3)", stop_counts.lock_loss,
          stop_counts.blocks);

  // a disable written while unlocked applies at the start of the next interval
  uint64_t quiet_from = pool->next_start(b.cycle()) + 100;
  b.run_until([&] { return b.cycle() >= quiet_from; }, 2 * kInterval, "interval start");
  uint32_t interval = b.read(KB_REG_INTERVAL);
  b.write(KB_CARRIER_REG(stopped, KB_REG_RX_CFG), 0);
  const uint64_t boundary = pool->next_start(b.cycle());
  bool pending = b.read(KB_CARRIER_REG(stopped, KB_REG_PENDING)) & KB_PENDING_RX_CFG;
  bool early = false;
  while (b.read(KB_CARRIER_REG(stopped, KB_REG_PENDING)) & KB_PENDING_RX_CFG) {
    if (b.cycle() > boundary + 8) break;
  }
  uint64_t applied = b.cycle();
  early = applied < boundary;
  uint32_t later = b.read(KB_REG_INTERVAL);
  r.check(pending && !early && applied <= boundary + 8 && later == interval + 1,
          "carrier 2 disable pending until the next interval (pending %d, applied at cycle %llu, "
          "interval starts %llu, INTERVAL %u then %u)",
          pending, (unsigned long long)applied, (unsigned long long)boundary, interval, later);

  // the other carriers deliver clean and undisturbed
  std::array<Taken, kCarriers> taken;
  for (int c = 0; c < kCarriers; ++c) {
    if (c != stopped && !take_delivered(b, c, 8, 8 * kb::kPaceLong, &taken[c])) return;
  }
  // the disable flushes the carrier once more
  stop_counts = read_counters(b, stopped);
  r.check(stop_counts.lock_loss == 2 && stop_counts.blocks == 3,
          "carrier 2 after the disable: LOCK_LOSS %u (expect 2), BLOCKS %u (expect 3)",
          stop_counts.lock_loss, stop_counts.blocks);
  r.check(rx.blocks().size() == 4 && rx.words_in_current() == 0,
          "carrier 2: nothing delivered after the cut block (%zu blocks, %llu words)",
          rx.blocks().size(), (unsigned long long)rx.words_in_current());
  for (int c = 0; c < kCarriers; ++c) {
    if (c == stopped) continue;
    check_looped(b, r, c, lock[c], taken[c], 8);
  }
  check_floor_rule(r, *pool, b.cycle(), "line stop");
  check_quiet(b, r);
  check_protocol(b, r);
}

// one carrier at the target rate with skipping off: result rate, credit and floor
void test_rate(VerilatedContext* context, Results& r) {
  const uint64_t seed = 1401;
  ImpairConfig impair;
  impair.ber = kTargetBer;
  impair.seed = seed;
  const uint64_t lock = predicted_lock(impair);
  if (!r.check(lock != kNever, "lock predicted at block %llu", (unsigned long long)lock)) return;
  impair.error_last = lock + kPriming + kDeliveredTarget;
  const uint64_t span = lock + kPriming + kDeliveredTarget + 4;
  Bench b(context, &r, seed, span * kb::kPaceLong + kDelay + 12000);
  idle_carriers(b, seed);
  loop_carrier(b, 0, impair, seed);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  reset_and_identify(b, r);
  if (!bring_up(b, {KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF, 0, 0, 0}, 0x1)) return;
  set_skip(pool.get(), {KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF, 0, 0, 0});

  Impairment* im = b.line[0]->impairment();
  if (!b.run_until([&] { return im->marker_cycle(lock + 2) != kNever; },
                   (lock + 4) * kb::kPaceLong + kApplyBudget, "second block after lock")) {
    return;
  }
  const uint64_t owed = im->marker_cycle(lock + 2) + kInterval;
  Taken taken;
  if (!take_delivered(b, 0, kDeliveredTarget + 1, span * kb::kPaceLong + kDelay, &taken)) return;
  const Counters& n = taken.n;
  const uint64_t end = b.cycle();

  uint64_t intervals = 0;
  uint64_t validated = 0;
  uint64_t discarded = 0;
  uint64_t credit_low = 0;
  uint64_t flips = 0;
  uint64_t fewest = kNever;
  uint64_t lost = 0;
  uint64_t busiest = 0;
  std::string first_lost = "none";
  for (const IntervalRecord& i : pool->intervals) {
    if (!i.complete || i.start < owed || i.end > end) continue;
    ++intervals;
    validated += i.validated[0];
    discarded += i.discarded[0];
    credit_low += i.credit_low[0];
    flips += i.flips[0];
    busiest = std::max(busiest, i.flips[0]);
    fewest = std::min(fewest, i.slots[0]);
    bool within_share = i.flips[0] <= uint64_t(kFlipShare) * kInterval;
    if (i.slots[0] < kFloor && within_share) {
      if (!lost++) {
        first_lost = std::to_string(i.slots[0]) + " slots, " + std::to_string(i.validated[0]) +
                     " validated results, " + std::to_string(i.credit_low[0]) +
                     " cycles without credit, " + std::to_string(i.flips[0]) +
                     " flips in the interval from cycle " + std::to_string(i.start);
      }
    }
  }
  double cycles = double(intervals * kInterval);
  r.note("%llu intervals: %.3f validated results per cycle (at most %llu in one cycle), %llu "
         "discarded, %llu cycles without result credit, %.3f flip toggles per cycle (at most %llu "
         "in one cycle, %llu in one interval), fewest slots in an interval %llu",
         (unsigned long long)intervals, validated / cycles,
         (unsigned long long)pool->most_validated[0], (unsigned long long)discarded,
         (unsigned long long)credit_low, flips / cycles, (unsigned long long)pool->most_flips[0],
         (unsigned long long)busiest, (unsigned long long)fewest);
  r.check(pool->most_validated[0] <= 4,
          "at most four results of the carrier judged in one cycle (%llu)",
          (unsigned long long)pool->most_validated[0]);
  r.check(intervals >= kDeliveredTarget && lost == 0,
          "no floor slot lost while the flips stay within 2 per cycle (%llu of %llu intervals "
          "short, first %s)",
          (unsigned long long)lost, (unsigned long long)intervals, first_lost.c_str());

  auto sent = [&](uint64_t k) { return sent_words(b.tx[0], k); };
  uint64_t first = first_delivered(r, b.rx[0], 0, lock + kPriming, sent);
  size_t delivered = b.rx[0].blocks().size();
  Delivery d = compare_delivered(b.rx[0], 0, delivered, [&](size_t j) { return sent(first + j); });
  report_delivery(r, d, delivered, "skipping off at 4.0e-3");
  r.check(n.lock_loss == 0 && n.nonzero == 0, "LOCK_LOSS %u, NONZERO %u", n.lock_loss,
          n.nonzero);
  check_floor_rule(r, *pool, end, "rate");
  check_quiet(b, r);
  check_protocol(b, r);
}

// errors received in the delivered blocks of a coded source, and those left as received
struct Residue {
  uint64_t injected = 0;
  uint64_t ones = 0;
  uint64_t left = 0;
  uint64_t left_ones = 0;
};

// delivered blocks of carrier 0 against the received blocks with only the bits of a mask left
// uncorrected
Delivery compare_residue(const RxMonitor& rx, CodedSource* source, uint64_t first, size_t count,
                         const std::function<void(uint64_t, kb::Block*)>& mask,
                         Residue* residue) {
  Impairment* im = source->impairment();
  return compare_delivered(rx, 0, count, [&](size_t j) {
    uint64_t k = first + j;
    residue->injected += im->injected(k);
    residue->ones += im->ones(k);
    kb::Block received = source->block(k);
    kb::Block m(kb::kRows);
    mask(k, &m);
    for (int row = 0; row < kb::kRows; ++row) {
      for (int col = 0; col < kb::kRows; ++col) {
        if (!m.get(row, col)) continue;
        ++residue->left;
        residue->left_ones += !received.get(row, col);
        received.flip(row, col);
      }
    }
    return kb::block_client_words(received);
  });
}

// five errors in the right half of one row whose syndrome decodes to three positions, one of them
// in rows 0 to 15 of the left half, so the decode is a miscorrection into retired rows
std::vector<int> retired_miscorrection(uint64_t seed, kb::Decode* wrong) {
  const int length = 2 * kb::kRows;
  const int guard = 16;
  std::mt19937_64 rng(seed);
  for (int trial = 0; trial < 2000000; ++trial) {
    std::vector<int> columns;
    while (columns.size() < 5) {
      int column = int(rng() % kb::kRows);
      if (std::find(columns.begin(), columns.end(), column) == columns.end()) {
        columns.push_back(column);
      }
    }
    uint32_t syndrome = 0;
    for (int column : columns) syndrome ^= code().h(kb::kRows - 1 - column);
    kb::Decode d = code().decode(syndrome, length);
    if (d.status != kb::Decode::kCorrected) continue;
    bool retired = false;
    for (int i = 0; i < d.count; ++i) retired |= d.pos[i] >= length - guard;
    if (!retired || code().decode(syndrome, length - guard).status != kb::Decode::kRejected) {
      continue;
    }
    *wrong = d;
    return columns;
  }
  return {};
}

// poll PENDING after a write of a shadow register until its bit clears
struct Apply {
  bool pending = false;
  uint64_t last_pending = 0;
  uint64_t cleared = kNever;
};

Apply poll_pending(Bench& b, int c, uint32_t mask, uint64_t budget) {
  Apply a;
  a.pending = b.read(KB_CARRIER_REG(c, KB_REG_PENDING)) & mask;
  a.last_pending = b.cycle();
  uint64_t end = b.cycle() + budget;
  while (b.cycle() < end) {
    if (!(b.read(KB_CARRIER_REG(c, KB_REG_PENDING)) & mask)) {
      a.cleared = b.cycle();
      break;
    }
    a.last_pending = b.cycle();
  }
  return a;
}

// Rows of four errors whose columns hold one error each, laid out so that the row and column
// codewords through a bit are issued in one cycle. The columns fill every row q of lanes 6, 7
// and 8, so that the column codewords of the next set are issued in order of q, one per lane and
// cycle, once that set is active. A meeting row has one column at rank a and three at rank
// a + lag. The first makes it correctable, and the row is issued lag cycles later, with the
// three. The other columns go four at a time, in four ranks, to rows that clear as they apply.
std::vector<std::pair<int, int>> meeting_rows(int lag) {
  const int y_lanes[3] = {6, 7, 8};
  const int x_lanes[6] = {0, 9, 2, 11, 4, 13};
  const int filler_lanes[6] = {1, 3, 5, 10, 12, 14};
  const int ranks = kRowsPerLane;
  auto column = [&](int rank, int y) { return kLanes * rank + y_lanes[y]; };
  std::vector<std::pair<int, int>> bits;
  std::vector<std::vector<bool>> used(ranks, std::vector<bool>(3, false));
  for (int a = 0; a + lag < ranks; ++a) {
    int row = kLanes * (a / 6) + x_lanes[a % 6];
    bits.emplace_back(row, column(a, a % 3));
    used[a][a % 3] = true;
    for (int y = 0; y < 3; ++y) {
      bits.emplace_back(row, column(a + lag, y));
      used[a + lag][y] = true;
    }
  }
  // every fourth free column, in order of rank, so that a row's columns lie in four ranks
  std::vector<int> free;
  for (int rank = 0; rank < ranks; ++rank) {
    for (int y = 0; y < 3; ++y) {
      if (!used[rank][y]) free.push_back(column(rank, y));
    }
  }
  const int fillers = int(free.size()) / 4;
  for (int f = 0; f < fillers; ++f) {
    int row = kLanes * (f / 6) + filler_lanes[f % 6];
    for (int k = 0; k < 4; ++k) bits.emplace_back(row, free[f + k * fillers]);
  }
  return bits;
}

// carrier 0 with injected patterns, the others at the target rate
void test_contention(VerilatedContext* context, Results& r) {
  // +seed=N replaces the seed of the case's channels and data
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint64_t seed =
      seed_arg && *seed_arg ? std::strtoull(std::strchr(seed_arg, '=') + 1, nullptr, 10) : 1501;
  r.note("seed %llu", (unsigned long long)seed);
  const uint64_t lock = 2;

  // block 1 after lock: a miscorrection into the guarded rows of block 0, which retires first
  const int wrong_row = 77;
  kb::Decode wrong;
  std::vector<int> wrong_columns = retired_miscorrection(seed, &wrong);
  if (!r.check(!wrong_columns.empty(), "five errors found whose decode points into rows 0 to 15 "
                                       "of the left half (positions %d %d %d)",
               wrong.pos[0], wrong.pos[1], wrong.pos[2])) {
    return;
  }

  // blocks 4 and 5 after lock: the 4 x 4 stall of the stall case
  const int stall_rows[4] = {100, 117, 300, 455};
  const int stall_left[2] = {40, 201};
  const int stall_right[2] = {250, 389};
  auto stall = [=](uint64_t k, kb::Block* m) {
    for (int row : stall_rows) {
      if (k == lock + 4) {
        for (int e : stall_left) m->flip(e, row);
      }
      if (k == lock + 5) {
        for (int g : stall_right) m->flip(row, g);
      }
    }
  };

  // blocks 6, 8, 10 and 12 after lock: rows of four errors that meet their columns
  const std::vector<uint64_t> meeting_blocks = {6, 8, 10, 12};
  const std::vector<std::pair<int, int>> meeting = meeting_rows(kMeetingLag);
  auto crossings = [=](uint64_t k, kb::Block* m) {
    if (std::count(meeting_blocks.begin(), meeting_blocks.end(), k - lock) == 0) return;
    for (const auto& bit : meeting) m->flip(bit.first, bit.second);
  };
  auto inject = [=](uint64_t k, kb::Block* m) {
    if (k == lock + 1) {
      for (int column : wrong_columns) m->flip(wrong_row, column);
    }
    stall(k, m);
    crossings(k, m);
  };

  // lane and address of row r of the set in syndrome slot s
  auto codeword = [](int slot, int row) {
    return std::make_pair(row % kLanes, uint32_t(kRowsPerLane * slot + row / kLanes));
  };

  // the model decides what stays uncorrected
  const size_t delivered = 10;
  kb::LinkConfig link;
  link.lock = lock;
  link.delivered = int(delivered);
  link.inject = inject;
  kb::LinkResult model = kb::run_link(code(), link);
  uint64_t model_residual = 0;
  for (const kb::LinkBlock& block : model.blocks) model_residual += block.residual_info;
  r.note("model: %llu codewords nonzero on leaving, %llu information bits left in error",
         (unsigned long long)model.stats.nonzero, (unsigned long long)model_residual);

  Bench b(context, &r, seed, 40000);
  std::array<uint64_t, kCarriers> locks{};
  for (int c = 1; c < kCarriers; ++c) {
    ImpairConfig impair;
    impair.ber = kTargetBer;
    impair.seed = seed + c;
    locks[c] = predicted_lock(impair);
    impair.error_last = locks[c] + kPriming + delivered - 2;
    loop_carrier(b, c, impair, seed + 10 * c);
  }
  b.sink[0].configure(client_sink(), seed + 2);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  pool->traced = 0;
  pool->watched = codeword(1, wrong_row);
  reset_and_identify(b, r);
  const std::array<uint32_t, kCarriers> rx_cfg = {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE,
                                                  KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE};
  if (!bring_up(b, rx_cfg, 0xE)) return;
  set_skip(pool.get(), rx_cfg);
  ImpairConfig impair;
  impair.seed = seed;
  impair.inject = inject;
  impair.offset = 1000;
  auto* source = new CodedSource(impair, seed + 1, b.cycle() + 16 + kMeetingPhase, nullptr);
  b.line[0].reset(source);
  Impairment* im = source->impairment();
  uint64_t predicted = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);
  r.check(predicted == lock, "carrier 0: lock predicted at block %llu",
          (unsigned long long)predicted);

  const uint64_t budget = (lock + kPriming + delivered + 8) * kb::kPaceLong + kDelay;

  // skipping off once the last planted set has cleared, so that carrier 0 is owed its floor in
  // the intervals that remain
  const uint64_t cleared = lock + meeting_blocks.back() + 2;
  if (!b.run_until(
          [&] {
            uint64_t marker = im->marker_cycle(cleared);
            return marker != kNever && b.cycle() >= marker + 300;
          },
          budget, "carrier 0: the last planted set decoded")) {
    return;
  }
  b.write(KB_CARRIER_REG(0, KB_REG_RX_CFG), KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF);
  pool->skip[0] = Skip::kUnknown;
  Apply skip_off = poll_pending(b, 0, KB_PENDING_RX_CFG, 2 * kb::kPaceLong);
  pool->skip[0] = Skip::kOff;
  r.check(skip_off.pending && skip_off.cleared != kNever,
          "carrier 0: skipping off applied at cycle %llu, after the last planted set",
          (unsigned long long)skip_off.cleared);

  std::array<Taken, kCarriers> taken;
  for (int c = 0; c < kCarriers; ++c) {
    if (!take_delivered(b, c, delivered, budget, &taken[c])) return;
  }
  const Counters& n = taken[0].n;
  const uint64_t end = b.cycle();

  // the stall stays as received, everything else is corrected, each bit once
  uint64_t first = first_delivered(r, b.rx[0], 0, lock + kPriming,
                                   [&](uint64_t k) { return source->words(k); });
  size_t got = taken[0].delivered;
  Residue e;
  Delivery d = compare_residue(b.rx[0], source, first, got, stall, &e);
  report_delivery(r, d, got, "carrier 0: stall left as received, every other error corrected");
  r.check(n.corr_ones + n.corr_zeros == e.injected - e.left && n.corr_ones == e.ones - e.left_ones,
          "carrier 0: CORR_ONES %u and CORR_ZEROS %u equal the corrected errors (%llu and %llu)",
          n.corr_ones, n.corr_zeros, (unsigned long long)(e.ones - e.left_ones),
          (unsigned long long)(e.injected - e.left - e.ones + e.left_ones));
  r.check(n.nonzero == model.stats.nonzero && n.nonzero == 8,
          "carrier 0: NONZERO %u equals the model (%llu) and the 8 stalled codewords", n.nonzero,
          (unsigned long long)model.stats.nonzero);
  r.check(n.uncorr >= 8 && n.lock_loss == 0, "carrier 0: UNCORR %u (at least 8), LOCK_LOSS %u",
          n.uncorr, n.lock_loss);

  // A codeword is a lane, an address and the set after lock that held its slot then. Set j holds
  // slot j mod 6 from the marker of block j, when its slot starts forming, to the marker of block
  // j + 6, after it has left.
  using Codeword = std::tuple<int, uint32_t, int>;
  auto set_at = [&](uint32_t addr, uint64_t cycle) {
    const int slot = int(addr / kRowsPerLane);
    for (int j = slot; j < 64; j += 6) {
      if (cycle >= im->marker_cycle(lock + j) && cycle < im->marker_cycle(lock + j + 6)) return j;
    }
    return -1;
  };
  auto codeword_of = [&](int set, int row) {
    const auto lane_addr = codeword(set % 6, row);
    return Codeword{lane_addr.first, lane_addr.second, set};
  };

  // every planted bit with its row codeword (set k) and column codeword (set k + 1)
  struct Crossing {
    uint64_t block;
    int row;
    int column;
    Codeword row_cw;
    Codeword column_cw;
  };
  std::vector<Crossing> bits;
  for (uint64_t k : meeting_blocks) {
    for (const auto& bit : meeting) {
      bits.push_back(Crossing{k, bit.first, bit.second, codeword_of(int(k), bit.first),
                              codeword_of(int(k) + 1, bit.second)});
    }
  }
  auto describe = [](const Crossing& bit) {
    return "bit (" + std::to_string(bit.row) + ", " + std::to_string(bit.column) + ") of block " +
           std::to_string(bit.block) + " after lock";
  };

  // issues, engine results and releases of carrier 0 by codeword
  std::multimap<Codeword, const PoolProbe::Release*> by_codeword;
  for (const PoolProbe::Release& e : pool->releases) {
    by_codeword.emplace(Codeword{e.lane, e.addr, set_at(e.addr, e.cycle)}, &e);
  }
  std::multimap<Codeword, const PoolProbe::Return*> returns_of;
  std::multimap<uint64_t, const PoolProbe::Return*> returned;
  for (const PoolProbe::Return& e : pool->returns) {
    returns_of.emplace(Codeword{e.lane, e.addr, set_at(e.addr, e.cycle)}, &e);
    returned.emplace(e.cycle, &e);
  }
  std::multimap<Codeword, uint64_t> issues_of;
  for (const auto& e : pool->traced_issues) {
    issues_of.emplace(Codeword{e.first.first, e.first.second, set_at(e.first.second, e.second)},
                      e.second);
  }
  auto release_after = [&](const Codeword& cw, uint64_t cycle) -> const PoolProbe::Release* {
    const PoolProbe::Release* found = nullptr;
    auto range = by_codeword.equal_range(cw);
    for (auto e = range.first; e != range.second; ++e) {
      if (e->second->cycle >= cycle && (!found || e->second->cycle < found->cycle)) {
        found = e->second;
      }
    }
    return found;
  };
  // the first issue of a codeword after a cycle, kNever when none
  auto issue_after = [&](const Codeword& cw, uint64_t cycle) {
    uint64_t first = kNever;
    auto range = issues_of.equal_range(cw);
    for (auto e = range.first; e != range.second; ++e) {
      if (e->second > cycle) first = std::min(first, e->second);
    }
    return first;
  };
  auto holds = [](const PoolProbe::Return& e, int position) {
    return e.pos[0] == position || e.pos[1] == position || e.pos[2] == position;
  };
  auto outcome = [](const PoolProbe::Release* rel) {
    return std::string(rel ? (rel->discarded ? "discarded" : "applied") : "unreleased");
  };

  // the row and column codewords through each planted bit as they leave kb_supd
  uint64_t same_cycle = 0;
  uint64_t same_cycle_discarded = 0;
  uint64_t near = 0;
  for (const Crossing& bit : bits) {
    auto rows = by_codeword.equal_range(bit.row_cw);
    auto columns = by_codeword.equal_range(bit.column_cw);
    for (auto row = rows.first; row != rows.second; ++row) {
      for (auto column = columns.first; column != columns.second; ++column) {
        uint64_t row_cycle = row->second->cycle;
        uint64_t column_cycle = column->second->cycle;
        uint64_t apart =
            row_cycle > column_cycle ? row_cycle - column_cycle : column_cycle - row_cycle;
        if (apart == 0) {
          ++same_cycle;
          same_cycle_discarded += row->second->discarded != column->second->discarded;
        } else if (apart <= 16) {
          ++near;
        }
      }
    }
  }

  // Both codewords through one bit returned corrected in the same cycle, each with that bit, are
  // judged in lane order. The one in the lower lane is applied, and the other is discarded,
  // because the crossing delta of the first reached its syndrome after its issue, and it is
  // issued again. The lower one is itself discarded instead when a result earlier in the order,
  // returned after its issue, was applied with a flip that crosses into it, and such a meeting
  // does not show the order.
  uint64_t meetings = 0;
  uint64_t meetings_stale = 0;
  uint64_t meetings_lower_row = 0;
  uint64_t outcome_wrong = 0;
  std::map<uint64_t, uint64_t> shown_in_block;
  uint64_t reissue_wait = 0;
  std::string first_wrong = "none";
  for (const Crossing& bit : bits) {
    const int row_position = kb::kRows - 1 - bit.column;
    const int column_position = 2 * kb::kRows - 1 - bit.row;
    auto row_returns = returns_of.equal_range(bit.row_cw);
    for (auto it = row_returns.first; it != row_returns.second; ++it) {
      const PoolProbe::Return& e = *it->second;
      if (!holds(e, row_position)) continue;
      auto same = returned.equal_range(e.cycle);
      for (auto o = same.first; o != same.second; ++o) {
        const PoolProbe::Return& f = *o->second;
        if (Codeword{f.lane, f.addr, set_at(f.addr, f.cycle)} != bit.column_cw ||
            !holds(f, column_position)) {
          continue;
        }
        ++meetings;
        const bool row_first = e.lane < f.lane;
        const Codeword& early_cw = row_first ? bit.row_cw : bit.column_cw;
        const Codeword& late_cw = row_first ? bit.column_cw : bit.row_cw;
        const int early_lane = std::get<0>(early_cw);
        const int late_lane = std::get<0>(late_cw);
        const PoolProbe::Release* early_rel = release_after(early_cw, e.cycle);
        const PoolProbe::Release* late_rel = release_after(late_cw, e.cycle);

        // the issue of the lower-lane result, and an applied result earlier in the order that
        // returned after it with a flip crossing into its codeword
        uint64_t issued = 0;
        auto issues = issues_of.equal_range(early_cw);
        for (auto i = issues.first; i != issues.second; ++i) {
          if (i->second <= e.cycle) issued = std::max(issued, i->second);
        }
        const int source_set = row_first ? int(bit.block) + 1 : int(bit.block);
        const int crossing = row_first ? column_position : row_position;
        std::string stale_by;
        for (const PoolProbe::Return& g : pool->returns) {
          const bool before = g.cycle < e.cycle || (g.cycle == e.cycle && g.lane < early_lane);
          if (!before || g.cycle < issued || set_at(g.addr, g.cycle) != source_set ||
              !holds(g, crossing)) {
            continue;
          }
          const PoolProbe::Release* rel =
              release_after(Codeword{g.lane, g.addr, source_set}, g.cycle);
          if (!rel || rel->discarded) continue;
          stale_by = "lane " + std::to_string(g.lane) + " address " + std::to_string(g.addr) +
                     " returned in cycle " + std::to_string(g.cycle) + " and applied in cycle " +
                     std::to_string(rel->cycle) + ", after the issue in cycle " +
                     std::to_string(issued);
        }
        if (!stale_by.empty()) {
          ++meetings_stale;
          if (early_rel && early_rel->discarded) {
            r.note("carrier 0: meeting at %s in cycle %llu: lane %d discarded, stale by the "
                   "crossing result of %s, lane %d %s",
                   describe(bit).c_str(), (unsigned long long)e.cycle, early_lane,
                   stale_by.c_str(), late_lane, outcome(late_rel).c_str());
            continue;
          }
        } else if (early_rel && late_rel && !early_rel->discarded && late_rel->discarded &&
                   issue_after(late_cw, late_rel->cycle) - late_rel->cycle <= kInterval) {
          meetings_lower_row += row_first;
          ++shown_in_block[bit.block];
          reissue_wait =
              std::max(reissue_wait, issue_after(late_cw, late_rel->cycle) - late_rel->cycle);
          continue;
        }
        if (!outcome_wrong++) {
          first_wrong = describe(bit) + ", returned in cycle " + std::to_string(e.cycle) +
                        ": lane " + std::to_string(early_lane) + " " + outcome(early_rel) +
                        ", lane " + std::to_string(late_lane) + " " + outcome(late_rel) +
                        (late_rel && issue_after(late_cw, late_rel->cycle) - late_rel->cycle <=
                                         kInterval
                             ? ""
                             : ", the discarded one not issued again within an interval");
        }
      }
    }
  }

  // Over the whole run every planted bit is flipped by exactly one applied result, whichever of
  // its two codewords returned first, and every other corrected result holding it is discarded.
  uint64_t bits_wrong = 0;
  uint64_t holders = 0;
  std::string first_bit = "none";
  for (const Crossing& bit : bits) {
    const int row_position = kb::kRows - 1 - bit.column;
    const int column_position = 2 * kb::kRows - 1 - bit.row;
    uint64_t applied = 0;
    uint64_t held = 0;
    for (const auto* cw : {&bit.row_cw, &bit.column_cw}) {
      const int position = cw == &bit.row_cw ? row_position : column_position;
      auto range = returns_of.equal_range(*cw);
      for (auto it = range.first; it != range.second; ++it) {
        if (!holds(*it->second, position)) continue;
        ++held;
        const PoolProbe::Release* rel = release_after(*cw, it->second->cycle);
        applied += rel && !rel->discarded;
      }
    }
    holders += held;
    if (applied != 1 && !bits_wrong++) {
      first_bit = describe(bit) + ": " + std::to_string(applied) + " applied of " +
                  std::to_string(held);
    }
  }
  r.check(bits_wrong == 0,
          "carrier 0: each of the %zu planted bits of the four-error rows flipped by exactly one "
          "applied result (%llu corrected results held them, %llu bits otherwise, first: %s)",
          bits.size(), (unsigned long long)holders, (unsigned long long)bits_wrong,
          first_bit.c_str());
  const uint64_t shown = meetings - meetings_stale - outcome_wrong;
  std::string per_block;
  for (uint64_t k : meeting_blocks) {
    per_block += (per_block.empty() ? "" : ", ") + std::to_string(shown_in_block[k]) +
                 " in block " + std::to_string(k);
  }
  r.check(shown >= kMeetingsShown && outcome_wrong == 0,
          "carrier 0: both codewords through one bit returned corrected in one cycle %llu times, "
          "%llu of them showing the lane order (at least %llu: %s, %llu with the row codeword in "
          "the lower lane) and %llu with the lower lane stale by an earlier crossing. The lower "
          "lane applied and the other discarded and issued again within an interval (at most "
          "%llu cycles later), or the stale lower lane discarded, in every one (%llu otherwise, "
          "first: %s)",
          (unsigned long long)meetings, (unsigned long long)shown,
          (unsigned long long)kMeetingsShown, per_block.c_str(),
          (unsigned long long)meetings_lower_row, (unsigned long long)meetings_stale,
          (unsigned long long)reissue_wait, (unsigned long long)outcome_wrong,
          first_wrong.c_str());

  // the row with the five errors, from the activation of set 1 until set 2 becomes active with
  // the marker of block 3 after lock. Rows 0 to 15 of block 0 count as retired only from 27
  // cycles before their reads, long after this, so the miscorrection is applied once, which
  // zeroes the row's syndrome, and block 0 is a priming block that is never delivered.
  uint64_t wrong_applied = 0;
  uint64_t wrong_discarded = 0;
  auto wrong_codeword = by_codeword.equal_range(codeword_of(1, wrong_row));
  for (auto e = wrong_codeword.first; e != wrong_codeword.second; ++e) {
    if (e->second->cycle >= im->marker_cycle(lock + 3)) continue;
    ++(e->second->discarded ? wrong_discarded : wrong_applied);
  }
  uint64_t wrong_issues = std::count_if(
      pool->watched_issues.begin(), pool->watched_issues.end(),
      [&](uint64_t cycle) { return cycle < im->marker_cycle(lock + 3); });
  r.check(wrong_issues > 0 && wrong_applied == 1 && wrong_discarded == 0,
          "carrier 0: the miscorrection of set 1 row %d into rows 0 to 15 of block 0, which are "
          "not yet retired, is applied exactly once in %llu decodes before set 2 is active "
          "(%llu applied, %llu discarded)",
          wrong_row, (unsigned long long)wrong_issues, (unsigned long long)wrong_applied,
          (unsigned long long)wrong_discarded);
  r.note("carrier 0: planted bits whose two codewords left kb_supd in one cycle "
         "%llu (one applied and one discarded in %llu), within 16 cycles %llu",
         (unsigned long long)same_cycle, (unsigned long long)same_cycle_discarded,
         (unsigned long long)near);

  // stale results discarded and their codewords decoded again
  for (int c = 0; c < kCarriers; ++c) {
    uint64_t discarded = 0;
    for (const IntervalRecord& i : pool->intervals) discarded += i.discarded[c];
    discarded += pool->current.discarded[c];
    uint64_t left = pool->not_redecoded(c, end, kInterval);
    bool shown = c != 0 || discarded > 0;
    r.check(shown && left == 0,
            "carrier %d: %llu corrected results discarded, %llu of them decoded again (at most "
            "%llu cycles later), %llu with their set gone first, %llu not decoded again within an "
            "interval",
            c, (unsigned long long)discarded, (unsigned long long)pool->redecoded[c],
            (unsigned long long)pool->redecode_wait[c], (unsigned long long)pool->left_window[c],
            (unsigned long long)left);
  }
  for (int c = 1; c < kCarriers; ++c) check_looped(b, r, c, locks[c], taken[c], delivered);
  check_floor_rule(r, *pool, end, "contention");
  check_protocol(b, r);
}

// in-service cases

// client that takes every word, so that every block keeps the fixed latency
void always_ready(Bench& b, int c, uint64_t seed) { b.sink[c].configure(SinkConfig(), seed); }

// carrier c looped back at the target rate with errors through the given number of delivered
// blocks and a client that is always ready, and the block at which it locks
uint64_t loop_ready(Bench& b, int c, uint64_t seed, size_t delivered) {
  ImpairConfig impair;
  impair.ber = kTargetBer;
  impair.seed = seed + c;
  const uint64_t lock = predicted_lock(impair);
  impair.error_last = lock + kPriming + delivered - 1;
  loop_carrier(b, c, impair, seed + 10 * c);
  always_ready(b, c, seed + 20 + c);
  return lock;
}

size_t first_block_after(const RxMonitor& rx, uint64_t cycle) {
  size_t index = 0;
  while (index < rx.blocks().size() && rx.blocks()[index].first_cycle < cycle) ++index;
  return index;
}

// fewest slots of a carrier in the completed intervals between two cycles while it was active
uint64_t floor_check(Results& r, const PoolProbe& pool, int c, uint64_t from, uint64_t to,
                     const char* what) {
  uint64_t checked = 0;
  uint64_t short_intervals = 0;
  uint64_t fewest = kNever;
  std::string first_short = "none";
  for (const IntervalRecord& i : pool.intervals) {
    if (!i.complete || i.start < from || i.end > to || !((i.active >> c) & 1)) continue;
    ++checked;
    fewest = std::min(fewest, i.slots[c]);
    if (i.slots[c] < kFloor && !short_intervals++) {
      first_short = std::to_string(i.slots[c]) + " slots from cycle " + std::to_string(i.start) +
                    ", " + std::to_string(i.credit_low[c]) + " cycles without credit";
    }
  }
  r.check(checked > 0 && short_intervals == 0,
          "%s: at least 2550 slots in each of %llu completed intervals while active (%llu short, "
          "fewest %llu, first %s)",
          what, (unsigned long long)checked, (unsigned long long)short_intervals,
          (unsigned long long)fewest, first_short.c_str());
  return fewest;
}

// delivered blocks of a carrier from index on, named by transmit block from first on
bool check_span(Results& r, const RxMonitor& rx, size_t index, size_t count, uint64_t first,
                const std::function<std::vector<Word256>(uint64_t)>& words, const char* what) {
  Delivery d = compare_delivered(rx, index, count, [&](size_t j) { return words(first + j); });
  report_delivery(r, d, count, what);
  return d.bad_blocks == 0;
}

// a block cut by a flush: a clean prefix of its words, closed by one zero word with tlast and tuser
bool check_cut(Results& r, const RxBlock& cut, const std::vector<Word256>& expect,
               const char* what) {
  size_t kept = cut.words.empty() ? 0 : cut.words.size() - 1;
  std::vector<Word256> prefix(cut.words.begin(), cut.words.begin() + kept);
  std::vector<Word256> want(expect.begin(), expect.begin() + std::min(kept, expect.size()));
  bool zero = !cut.words.empty() && cut.words.back() == Word256();
  return r.check(cut.user && zero && kept < expect.size() && bit_errors(prefix, want) == 0,
                 "%s: the block cut by the flush has %zu clean words and a zero word with tlast "
                 "and tuser (tuser %d, zero %d)",
                 what, kept, cut.user, zero);
}

// four marker bits in twelve, so every compare of these markers sees 12 differing bits
void corrupt_marker(kb::Block* m) {
  for (int b = 0; b < kb::kMarkerWidth; b += 4) m->flip(0, b);
}

// residual payload bits of delivered blocks as block after lock, row and column
void print_residual(const RxMonitor& rx, size_t count, uint64_t first, uint64_t lock,
                    const std::function<std::vector<Word256>(uint64_t)>& words, const char* label) {
  const int first_row = kb::kInfo - kb::kOverhead;
  for (size_t j = 0; j < count && j < rx.blocks().size(); ++j) {
    std::vector<Word256> want = words(first + j);
    const std::vector<Word256>& got = rx.blocks()[j].words;
    for (size_t i = 0; i < std::min(got.size(), want.size()); ++i) {
      for (int bit = 0; bit < kb::kClientWidth; ++bit) {
        if (got[i].bit(bit) == want[i].bit(bit)) continue;
        int n = int(i) * kb::kClientWidth + bit;
        int row = n < first_row ? 0 : 1 + (n - first_row) / kb::kInfo;
        int col = n < first_row ? kb::kOverhead + n : (n - first_row) % kb::kInfo;
        std::printf("trace%s residual block %llu row %d col %d\n", label,
                    (unsigned long long)(first + j - lock), row, col);
      }
    }
  }
}

class ResultTrace;
std::shared_ptr<ResultTrace> trace_carrier(Bench& b, Results& r, int c, uint64_t lock);

// Loss of lock at the fourth bad marker of each run, with E the cycle of the line word that holds
// the last marker bit. APB accesses are at least two cycles apart, so each run reads one side of
// the cycles of the loss, and the runs together read both sides of each.
enum LolRead { kLolSnap, kLolState, kLolAlarm, kLolIrqStatus };
struct LolAccess {
  LolRead what;
  uint64_t offset;
};
const std::vector<std::vector<LolAccess>> kLolSchedule = {
    {{kLolSnap, 4}, {kLolState, 6}, {kLolIrqStatus, 8}},
    {{kLolSnap, 5}, {kLolIrqStatus, 7}, {kLolState, 9}},
    {{kLolState, 5}, {kLolIrqStatus, 7}},
    {{kLolAlarm, 6}, {kLolIrqStatus, 8}},
    {{kLolAlarm, 5}, {kLolIrqStatus, 7}},
    {{kLolIrqStatus, 6}, {kLolState, 8}},
};

void check_lol_cycles(Bench& b, Results& r, CodedSource& source, uint64_t start,
                      const std::vector<uint64_t>& runs, const std::vector<uint64_t>& flushes) {
  const int relocking = 0;
  const uint64_t flush_at = 6;
  const uint32_t lol = KB_ALARM_BIT(relocking, KB_ALARM_LOL);

  auto irq = std::make_shared<std::vector<uint8_t>>();
  b.probes.push_back([&b, irq](uint64_t cycle) {
    if (irq->size() <= cycle) irq->resize(cycle + 1, 0);
    (*irq)[cycle] = b.top()->irq;
  });
  Impairment* im = source.impairment();
  auto word_cycle = [&](uint64_t k, int bit) {
    const uint64_t position = uint64_t(im->offset()) + k * kBlockBits + uint64_t(bit);
    return start + kb::Pacing::word_cycle(position / kb::kLineWidth);
  };

  uint32_t losses = 0;
  for (size_t pass = 0; pass < runs.size() && pass < kLolSchedule.size(); ++pass) {
    const uint64_t first = runs[pass];
    const uint64_t third = source.marker_word_cycle(first + 2);
    const uint64_t fourth = source.marker_word_cycle(first + 3);
    const uint64_t end = word_cycle(first + 3, kb::kMarkerWidth - 1);
    if (pass) b.write(KB_REG_IRQ_STATUS, lol);

    // the third bad marker keeps the lock
    if (!b.run_until([&] { return b.cycle() + 1 >= third + kMarkLat + 1; }, third + kMarkLat,
                     "third bad marker")) {
      return;
    }
    uint32_t third_irq = b.read(KB_REG_IRQ_STATUS);
    uint32_t third_state = status(b, relocking);
    r.check(!(third_irq & lol) && (third_state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_LOCK,
            "carrier 0 run %zu: still locked after the third bad marker (IRQ_STATUS 0x%08x, "
            "STATUS 0x%x read from cycle %llu)",
            pass + 1, third_irq, third_state, (unsigned long long)(third + kMarkLat + 1));

    // accesses around the loss
    std::string seen;
    uint64_t snapped = 0;
    bool timed = true;
    bool expected = true;
    for (const LolAccess& a : kLolSchedule[pass]) {
      const uint64_t access = end + a.offset;
      if (!b.run_until([&] { return b.cycle() + 1 >= access; }, 2 * kInterval, "loss of lock")) {
        return;
      }
      timed &= b.cycle() + 1 == access;
      if (a.what == kLolSnap) {
        b.write(KB_REG_CTRL, KB_CTRL_SNAP);
        snapped = a.offset + 1;
        continue;
      }
      char line[96];
      if (a.what == kLolState) {
        uint32_t state = status(b, relocking) & KB_STATUS_RX_STATE_MASK;
        const uint32_t expect =
            a.offset >= flush_at ? uint32_t(KB_RX_STATE_HUNT) : uint32_t(KB_RX_STATE_LOCK);
        expected &= state == expect;
        std::snprintf(line, sizeof line, " receive state %u (expect %u) in an access in E + %llu,",
                      state, expect, (unsigned long long)a.offset);
      } else if (a.what == kLolAlarm) {
        uint32_t value = b.read(KB_REG_ALARM);
        const bool expect = a.offset >= flush_at;
        expected &= bool(value & lol) == expect;
        std::snprintf(line, sizeof line, " ALARM.LOL %d (expect %d) in an access in E + %llu,",
                      int(bool(value & lol)), int(expect), (unsigned long long)a.offset);
      } else {
        uint32_t value = b.read(KB_REG_IRQ_STATUS);
        const bool expect = a.offset >= flush_at + 1;
        expected &= bool(value & lol) == expect;
        std::snprintf(line, sizeof line, " LOL %d (expect %d) in an access in E + %llu,",
                      int(bool(value & lol)), int(expect), (unsigned long long)a.offset);
      }
      seen += line;
    }

    // the snapshot is read after the timed accesses
    if (snapped) {
      uint32_t count = b.read(KB_CARRIER_REG(relocking, KB_REG_LOCK_LOSS));
      const uint32_t expect = losses + (snapped >= flush_at ? 1 : 0);
      expected &= count == expect;
      char line[96];
      std::snprintf(line, sizeof line, " LOCK_LOSS %u (expect %u) in a snapshot of E + %llu,",
                    count, expect, (unsigned long long)snapped);
      seen += line;
    }
    ++losses;

    const bool irq_low = irq->size() > end + flush_at && !(*irq)[end + flush_at];
    const bool irq_high = irq->size() > end + flush_at + 1 && (*irq)[end + flush_at + 1];
    const bool epoch = flushes.size() == losses && flushes.back() == end + flush_at + 1;
    const std::string flushed = flushes.empty() ? "none" : std::to_string(flushes.back());
    r.check(timed && expected && irq_low && irq_high && epoch &&
                word_cycle(first + 3, 0) == fourth && im->marker_cycle(first + 3) == fourth,
            "carrier 0 run %zu: loss of lock at the fourth bad marker, marker word in cycle %llu "
            "(seen %llu), last marker bit in E = %llu:%s irq low in E + 6 %d and high in E + 7 "
            "%d, flush %u of kb_wmem seen from cycle %s (expect E + 7), accesses in their cycles "
            "%d",
            pass + 1, (unsigned long long)fourth,
            (unsigned long long)im->marker_cycle(first + 3), (unsigned long long)end,
            seen.c_str(), int(irq_low), int(irq_high), losses, flushed.c_str(), int(timed));
  }
}

// carrier 0 loses lock on four bad markers and relocks, while carriers 1 to 3 run at the target
// rate. Carriers 1 and 2 keep skipping on, so the correction target covers their blocks, and
// carrier 3 has skipping off and takes every spare slot, so the pool runs full.
void test_relock(VerilatedContext* context, Results& r, bool lol_cycle) {
  const uint64_t seed = 1601;
  const int relocking = 0;
  const uint64_t bad_first = 11;
  const size_t after = 3;
  const size_t others = 20;

  // the others carry errors through every block they deliver before the final snapshot, and
  // relock-lol runs six losses
  Bench b(context, &r, seed, lol_cycle ? 120000 : 60000);
  std::array<uint64_t, kCarriers> lock{};
  for (int c = 1; c < kCarriers; ++c) lock[c] = loop_ready(b, c, seed, others);
  always_ready(b, relocking, seed + 20);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  const char* trace_arg = context->commandArgsPlusMatch("trace");
  const bool trace = trace_arg && *trace_arg;
  std::vector<std::shared_ptr<ResultTrace>> tracers;
  for (int c = 1; trace && c < kCarriers; ++c) {
    tracers.push_back(trace_carrier(b, r, c, lock[c]));
    if (!tracers.back()) return;
  }
  reset_and_identify(b, r);
  b.write(KB_REG_IRQ_ENABLE, KB_ALARM_BIT(relocking, KB_ALARM_LOL));
  const std::array<uint32_t, kCarriers> rx_cfg = {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE,
                                                  KB_RX_CFG_ENABLE,
                                                  KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF};
  if (!bring_up(b, rx_cfg, 0xE)) return;
  set_skip(pool.get(), rx_cfg);

  ImpairConfig impair;
  impair.ber = kTargetBer;
  impair.seed = seed;
  impair.offset = 1000;
  auto bad = std::make_shared<std::vector<uint64_t>>();
  impair.inject = [bad](uint64_t k, kb::Block* m) {
    if (std::count(bad->begin(), bad->end(), k)) corrupt_marker(m);
  };
  Impairment probe(impair);
  auto marker = [&](uint64_t k) { return probe.marker_errors(k); };
  lock[relocking] = predict_lock(marker, 0, 20);

  // relock-lol repeats the loss after each relock, so that every cycle of the loss is observed
  // from both sides. Every second run ends on a marker split across two line words.
  auto split = [&](uint64_t k) {
    const uint64_t position = uint64_t(impair.offset) + k * kBlockBits;
    return position % kb::kLineWidth + kb::kMarkerWidth > uint64_t(kb::kLineWidth);
  };
  std::vector<uint64_t> runs{bad_first};
  std::vector<uint64_t> relocks;
  bool bad_only = lock[relocking] + kPriming + 3 < bad_first;
  for (uint64_t k = lock[relocking]; bad_only && k < bad_first; ++k) {
    bad_only &= probe.marker_errors(k) <= kMarkerTolerance;
  }
  const size_t losses = lol_cycle ? kLolSchedule.size() : 1;
  for (size_t pass = 0; pass < losses; ++pass) {
    const uint64_t first = runs.back();
    for (uint64_t k = first; k < first + 4; ++k) bad->push_back(k);
    for (uint64_t k = first; bad_only && k < first + 4; ++k) {
      bad_only &= probe.marker_errors(k) > kMarkerTolerance;
    }
    relocks.push_back(predict_lock(marker, first + 4, first + 40));
    if (relocks.back() == kNever || pass + 1 == losses) break;
    uint64_t next = relocks.back() + 1;
    while (pass % 2 == 0 && !split(next + 3)) {
      bad_only &= probe.marker_errors(next++) <= kMarkerTolerance;
    }
    runs.push_back(next);
  }
  const uint64_t relock = relocks.back();
  if (!r.check(bad_only && relock != kNever && relocks.size() == losses,
               "carrier 0: lock at block %llu, markers of %zu %s of four blocks from block %llu "
               "bad and no other, last relock predicted at block %llu",
               (unsigned long long)lock[relocking], losses, losses == 1 ? "run" : "runs",
               (unsigned long long)bad_first,
               (unsigned long long)relock)) {
    return;
  }
  if (!lol_cycle) impair.error_last = relock + kPriming + after - 1;
  const uint64_t start = b.cycle() + 16;
  auto* source = new CodedSource(impair, seed + 50, start, nullptr);
  b.line[relocking].reset(source);
  Impairment* im = source->impairment();
  if (lol_cycle) {
    check_lol_cycles(b, r, *source, start, runs, pool->flushes[relocking]);
    return;
  }

  // The third bad marker keeps the lock. The loss of lock at the fourth falls after its marker
  // word is taken and, in IRQ_STATUS and STATUS, shows by the boundary that MARK_LAT confirms.
  // relock-lol checks its exact cycles.
  const uint64_t third = source->marker_word_cycle(bad_first + 2);
  const uint64_t fourth = source->marker_word_cycle(bad_first + 3);
  b.run_until([&] { return b.cycle() + 1 >= third + kMarkLat + 1; }, fourth, "third bad marker");
  uint32_t third_irq = b.read(KB_REG_IRQ_STATUS);
  uint32_t third_state = status(b, relocking);
  const uint64_t snapped = fourth - 1;
  b.run_until([&] { return b.cycle() + 2 >= snapped; }, 2 * kInterval, "fourth bad marker");
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  b.run_until([&] { return b.cycle() >= fourth + kMarkLat; }, 2 * kInterval, "its boundary");
  const uint64_t lol_read = b.cycle() + 1;
  uint32_t fourth_irq = b.read(KB_REG_IRQ_STATUS);
  const uint64_t state_read = b.cycle() + 1;
  uint32_t fourth_state = status(b, relocking);
  uint32_t losses_before = b.read(KB_CARRIER_REG(relocking, KB_REG_LOCK_LOSS));
  const uint32_t lol = KB_ALARM_BIT(relocking, KB_ALARM_LOL);
  r.check(im->marker_cycle(bad_first + 2) == third && im->marker_cycle(bad_first + 3) == fourth,
          "carrier 0: marker words of the third and fourth bad markers in cycles %llu and %llu "
          "(seen %llu and %llu)",
          (unsigned long long)third, (unsigned long long)fourth,
          (unsigned long long)im->marker_cycle(bad_first + 2),
          (unsigned long long)im->marker_cycle(bad_first + 3));
  r.check(!(third_irq & lol) && (third_state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_LOCK,
          "carrier 0: still locked after the third bad marker (IRQ_STATUS 0x%08x, STATUS 0x%x "
          "read from cycle %llu)",
          third_irq, third_state, (unsigned long long)(third + kMarkLat + 1));
  const std::string flushed =
      pool->flushes[relocking].empty() ? "none" : std::to_string(pool->flushes[relocking][0]);
  r.check(losses_before == 0 && lol_read == fourth + kMarkLat + 1 && (fourth_irq & lol) &&
              state_read == fourth + kMarkLat + 3 &&
              (fourth_state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_HUNT,
          "carrier 0: loss of lock at the fourth bad marker, after the marker word and by cycle "
          "%llu (marker word %llu plus MARK_LAT): LOCK_LOSS %u in a snapshot of cycle %llu, "
          "IRQ_STATUS 0x%08x read in cycle %llu, STATUS 0x%x read in cycle %llu, epoch of kb_wmem "
          "changed in cycle %s",
          (unsigned long long)(fourth + kMarkLat),
          (unsigned long long)fourth, losses_before, (unsigned long long)snapped, fourth_irq,
          (unsigned long long)lol_read, fourth_state, (unsigned long long)state_read,
          flushed.c_str());

  // three delivered blocks after the relock
  RxMonitor& rx = b.rx[relocking];
  uint64_t budget = (relock + kPriming + after + 10) * kb::kPaceLong + kDelay;
  if (!b.run_until([&] { return im->marker_cycle(relock) != kNever; }, budget, "relock marker")) {
    return;
  }
  const uint64_t relock_cycle = im->marker_cycle(relock);
  const uint64_t lost_cycle = im->marker_cycle(bad_first + 3);
  if (!b.run_until(
          [&] {
            size_t index = first_block_after(rx, relock_cycle);
            return rx.blocks().size() >= index + after && rx.words_in_current() >= 100;
          },
          budget, "three delivered blocks after the relock")) {
    return;
  }
  const uint64_t end = b.cycle();
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters n = read_counters(b, relocking);
  uint32_t irq_status = b.read(KB_REG_IRQ_STATUS);
  uint32_t state = status(b, relocking);

  // before the loss: clean blocks at the fixed latency, then at most one block cut by the flush
  auto words = [&](uint64_t k) { return source->words(k); };
  size_t index = first_block_after(rx, relock_cycle);
  size_t whole = 0;
  size_t cut = 0;
  for (size_t j = 0; j < index; ++j) {
    if (rx.blocks()[j].user) {
      ++cut;
    } else if (!cut) {
      ++whole;
    }
  }
  uint64_t first = first_delivered(r, rx, 0, lock[relocking] + kPriming, words);
  r.check(whole >= 3 && cut <= 1 && whole + cut == index,
          "carrier 0: %zu whole blocks delivered before the loss, then %zu cut by the flush",
          whole, cut);
  check_span(r, rx, 0, whole, first, words, "carrier 0 before the loss");
  if (cut) check_cut(r, rx.blocks()[whole], words(first + whole), "carrier 0");
  std::vector<int64_t> lat = latencies(rx, im, 0, first);
  lat.resize(std::min(lat.size(), whole));

  // after the relock: three priming blocks, then clean blocks at the same latency
  uint64_t again = first_delivered(r, rx, index, relock + kPriming, words);
  check_span(r, rx, index, after, again, words, "carrier 0 after the relock");
  std::vector<int64_t> later = latencies(rx, im, index, again);
  later.resize(std::min(later.size(), after));
  lat.insert(lat.end(), later.begin(), later.end());
  check_latencies(r, lat, "carrier 0 before the loss and after the relock");
  r.check(n.lock_loss == 1 && n.priming == 2 * kPriming && n.nonzero == 0,
          "carrier 0: LOCK_LOSS %u (expect 1), PRIMING %u (expect 6), NONZERO %u", n.lock_loss,
          n.priming, n.nonzero);
  r.check((irq_status & KB_ALARM_BIT(relocking, KB_ALARM_LOL)) && b.top()->irq,
          "carrier 0: LOL raised irq (IRQ_STATUS 0x%08x)", irq_status);
  r.check((state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_LOCK && (state & KB_STATUS_ACTIVE),
          "carrier 0: STATUS shows LOCK and active after the relock (0x%x)", state);
  note_slots(r, *pool, relocking, relock_cycle + 2 * kInterval, end, "carrier 0 after the relock");
  r.note("carrier 0: loss of lock at cycle %llu, relock marker at cycle %llu",
         (unsigned long long)lost_cycle, (unsigned long long)relock_cycle);

  // the others: clean with skipping on, one latency, and the floor in every interval for the
  // saturated carrier
  std::array<Taken, kCarriers> taken;
  for (int c = 1; c < kCarriers; ++c) {
    if (!take_delivered(b, c, others, 8 * kb::kPaceLong, &taken[c])) return;
  }
  for (int c = 1; c < kCarriers; ++c) {
    std::string what = "carrier " + std::to_string(c);
    const bool saturated = (rx_cfg[c] & KB_RX_CFG_SKIP_OFF) != 0;
    uint64_t head = check_looped(b, r, c, lock[c], taken[c], others, !saturated);
    if (trace) {
      std::string label = " c" + std::to_string(c);
      print_residual(b.rx[c], taken[c].delivered, head, lock[c],
                     [&](uint64_t k) { return sent_words(b.tx[c], k); }, label.c_str());
    }
    Impairment* own = b.line[c]->impairment();
    check_latencies(r, latencies(b.rx[c], own, 0, head), what.c_str());
    uint64_t owed = own->marker_cycle(lock[c] + 2) + kInterval;
    if (saturated) floor_check(r, *pool, c, owed, b.cycle(), what.c_str());
  }
  check_floor_rule(r, *pool, b.cycle(), "relock");
  check_protocol(b, r);
}

// spare slots of every carrier over the intervals between two snapshots, against the weights
void check_shares(Results& r, const std::array<uint64_t, kCarriers>& slots, uint64_t intervals,
                  const std::array<uint32_t, kCarriers>& w, const char* what) {
  uint64_t weights = 0;
  for (uint32_t v : w) weights += v;
  for (int c = 0; c < kCarriers; ++c) {
    int64_t spare = int64_t(slots[c]) - int64_t(intervals * kFloor);
    double expect = double(intervals * kSpare) * w[c] / double(weights);
    double error = (spare - expect) / expect;
    r.check(std::abs(error) <= 0.05,
            "%s: carrier %d weight %u has %lld spare slots over %llu intervals, expected %.0f "
            "(%+.2f%%)",
            what, c, w[c], (long long)spare, (unsigned long long)intervals, expect,
            100.0 * error);
  }
}

// one carrier's weight changes in service under saturation, and only the spare shares move
void test_weights_in_service(VerilatedContext* context, Results& r) {
  const uint64_t seed = 1701;
  const std::array<uint32_t, kCarriers> before = {1, 2, 5, 8};
  const int changed = 1;
  const uint32_t weight = 16;
  const uint64_t span = 24;
  std::array<uint32_t, kCarriers> after = before;
  after[changed] = weight;

  Bench b(context, &r, seed, 120000);
  for (int c = 0; c < kCarriers; ++c) clean_line(b, c, seed);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  if (!saturate(b, r, pool.get(), before)) return;

  // shares under the first weights
  std::array<uint64_t, kCarriers> start_slots;
  std::array<uint64_t, kCarriers> change_slots;
  std::array<uint64_t, kCarriers> end_slots;
  const uint64_t from = pool->next_start(b.cycle() + 8);
  snapshot_at(b, from);
  for (int c = 0; c < kCarriers; ++c) start_slots[c] = read_slots(b, c);
  const uint64_t to = from + span * kInterval;
  snapshot_at(b, to);
  for (int c = 0; c < kCarriers; ++c) change_slots[c] = read_slots(b, c);

  // the new weight is written in the middle of an interval and waits for the next start
  b.run_until([&] { return b.cycle() >= to + kInterval / 2; }, kInterval, "middle of an interval");
  b.write(KB_CARRIER_REG(changed, KB_REG_WEIGHT), weight);
  const uint64_t boundary = pool->next_start(b.cycle());
  bool pending = b.read(KB_CARRIER_REG(changed, KB_REG_PENDING)) & KB_PENDING_WEIGHT;
  uint64_t last_pending = b.cycle();
  while (b.read(KB_CARRIER_REG(changed, KB_REG_PENDING)) & KB_PENDING_WEIGHT) {
    last_pending = b.cycle();
    if (b.cycle() > boundary + 8) break;
  }
  const uint64_t applied = b.cycle();
  uint32_t readback = b.read(KB_CARRIER_REG(changed, KB_REG_WEIGHT));
  r.check(pending && last_pending + 8 >= boundary && applied >= boundary &&
              applied <= boundary + 8 && readback == weight,
          "carrier %d: WEIGHT %u pending until the interval start at cycle %llu (last seen "
          "pending at %llu, clear at %llu, reads %u)",
          changed, weight, (unsigned long long)boundary, (unsigned long long)last_pending,
          (unsigned long long)applied, readback);
  const uint64_t settled = pool->next_start(b.cycle() + 8);
  snapshot_at(b, settled);
  std::array<uint64_t, kCarriers> settled_slots;
  for (int c = 0; c < kCarriers; ++c) settled_slots[c] = read_slots(b, c);
  const uint64_t stop = settled + span * kInterval;
  snapshot_at(b, stop);
  for (int c = 0; c < kCarriers; ++c) end_slots[c] = read_slots(b, c);

  std::array<uint64_t, kCarriers> first_share;
  std::array<uint64_t, kCarriers> second_share;
  for (int c = 0; c < kCarriers; ++c) {
    first_share[c] = change_slots[c] - start_slots[c];
    second_share[c] = end_slots[c] - settled_slots[c];
  }
  check_shares(r, first_share, span, before, "weights 1, 2, 5, 8");
  check_shares(r, second_share, span, after, "weights 1, 16, 5, 8");

  // the interval that starts with the apply already follows the new weights, and the one before
  // it the old ones
  for (const IntervalRecord& i : pool->intervals) {
    if (i.complete && i.end == boundary) {
      r.note("interval before the apply: slots %llu %llu %llu %llu",
             (unsigned long long)i.slots[0], (unsigned long long)i.slots[1],
             (unsigned long long)i.slots[2], (unsigned long long)i.slots[3]);
    }
    if (i.complete && i.start == boundary) {
      r.note("interval from the apply: slots %llu %llu %llu %llu",
             (unsigned long long)i.slots[0], (unsigned long long)i.slots[1],
             (unsigned long long)i.slots[2], (unsigned long long)i.slots[3]);
    }
  }
  for (int c = 0; c < kCarriers; ++c) {
    std::string what = "carrier " + std::to_string(c);
    floor_check(r, *pool, c, from, stop, what.c_str());
  }
  check_floor_rule(r, *pool, stop, "weights in service");
  check_protocol(b, r);
}

// Carrier 0 keeps light work below its floor (the target rate with skipping on) beside three
// saturated carriers of the same weight, then becomes saturated itself. The refills it banked
// below its floor are capped at four, so the spare slots of the next 64 intervals still follow
// the weights.
void test_sharing_after_light(VerilatedContext* context, Results& r) {
  const uint64_t seed = 1901;
  const std::array<uint32_t, kCarriers> w = {255, 255, 255, 255};
  const uint64_t light = 34;
  ImpairConfig impair;
  impair.ber = kTargetBer;
  impair.seed = seed;
  const uint64_t lock = predicted_lock(impair);
  if (!r.check(lock != kNever, "carrier 0: lock predicted at block %llu",
               (unsigned long long)lock)) {
    return;
  }
  impair.error_last = lock + kPriming + light;
  const uint64_t span = lock + kPriming + light + kSharedIntervals + 12;
  Bench b(context, &r, seed, span * kb::kPaceLong + kDelay + 12000);
  loop_carrier(b, 0, impair, seed);
  b.sink[0].configure(SinkConfig(), seed + 2);
  for (int c = 1; c < kCarriers; ++c) clean_line(b, c, seed);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  reset_and_identify(b, r);
  for (int c = 0; c < kCarriers; ++c) b.write(KB_CARRIER_REG(c, KB_REG_WEIGHT), w[c]);
  const uint32_t saturated = KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF;
  const std::array<uint32_t, kCarriers> rx_cfg = {KB_RX_CFG_ENABLE, saturated, saturated,
                                                   saturated};
  if (!bring_up(b, rx_cfg, 0x1)) return;
  set_skip(pool.get(), rx_cfg);

  // light work until the errors stop, then skipping off on carrier 0
  const uint64_t quiet = (lock + kPriming + light) * kb::kPaceLong;
  if (!b.run_until([&] { return b.cycle() >= quiet; }, quiet + kDelay, "end of the light work")) {
    return;
  }
  std::array<int, kCarriers> banked = read_deficits(b, r);
  uint64_t light_most = 0;
  uint64_t light_intervals = 0;
  for (const IntervalRecord& i : pool->intervals) {
    if (!i.complete || !(i.active & 1) || i.start < 8 * kb::kPaceLong) continue;
    ++light_intervals;
    light_most = std::max(light_most, i.slots[0]);
  }
  r.check(light_intervals >= 20 && light_most < kFloor,
          "carrier 0 below its floor in all of %llu intervals of light work (at most %llu slots)",
          (unsigned long long)light_intervals, (unsigned long long)light_most);
  // M is 1 for weights of 255, so a refill raises no deficit above 4 x 255
  r.check(banked[0] <= 4 * int(w[0]),
          "carrier 0 banked a deficit of %d at the end of the light work, cap %d", banked[0],
          4 * int(w[0]));
  b.write(KB_CARRIER_REG(0, KB_REG_RX_CFG), saturated);
  pool->skip[0] = Skip::kUnknown;
  Apply on = poll_pending(b, 0, KB_PENDING_RX_CFG, 2 * kb::kPaceLong);
  pool->skip[0] = Skip::kOff;
  r.check(on.pending && on.cleared != kNever, "carrier 0: skipping off applied at cycle %llu",
          (unsigned long long)on.cleared);
  b.run(2 * kInterval);

  const uint64_t from = pool->next_start(b.cycle() + 8);
  snapshot_at(b, from);
  std::array<uint64_t, kCarriers> before;
  for (int c = 0; c < kCarriers; ++c) before[c] = read_slots(b, c);
  const uint64_t to = from + kSharedIntervals * kInterval;
  snapshot_at(b, to);
  std::array<uint64_t, kCarriers> shares;
  for (int c = 0; c < kCarriers; ++c) shares[c] = read_slots(b, c) - before[c];
  check_shares(r, shares, kSharedIntervals, w, "after the light work");
  std::array<int, kCarriers> end = read_deficits(b, r);
  r.note("deficits at the end of the light work %d %d %d %d, at the last snapshot %d %d %d %d",
         banked[0], banked[1], banked[2], banked[3], end[0], end[1], end[2], end[3]);
  check_floor_rule(r, *pool, to, "after the light work");
  check_protocol(b, r);
}

// errors of lanes 0 to 7 only. Every row r with r mod 16 below 8 (row 0 aside, which holds the
// marker) takes its errors in columns c with c mod 16 below 8, so every codeword that holds an
// error lies in lanes 0 to 7, as row r of its own set and as row c of the next. Blocks alternate
// between two errors in every such row and column and one, so every such codeword of a set holds
// three errors and decodes in one step, and no miscorrection reaches another lane.
std::function<void(uint64_t, kb::Block*)> half_lane_errors(uint64_t seed, uint64_t first,
                                                           uint64_t last) {
  return [=](uint64_t k, kb::Block* m) {
    if (k < first || k > last) return;
    const int count = kRowsPerLane * kLanes / 2 - 1;
    auto index = [](int h) { return kLanes * (h / (kLanes / 2)) + h % (kLanes / 2); };
    std::vector<int> column(count);
    for (int h = 0; h < count; ++h) column[h] = h + 1;
    std::mt19937_64 rng(seed * 1000003 + k);
    std::shuffle(column.begin(), column.end(), rng);
    const bool two = (k - first) % 2 == 0;
    for (int h = 0; h < count; ++h) {
      m->flip(index(h + 1), index(column[h]));
      if (two) m->flip(index(h + 1), index(column[(h + 1) % count]));
    }
  };
}

// carrier 1 of weight 255 with work in lanes 0 to 7 only beside three saturated carriers of
// weight 1, then saturated too (design review finding 41)
void test_sharing_half_lanes(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2301;
  const std::array<uint32_t, kCarriers> w = {1, 255, 1, 1};
  const uint64_t half = 16;
  ImpairConfig work;
  work.seed = seed + 1;
  work.offset = 97;
  const uint64_t lock = predicted_lock(work);
  if (!r.check(lock != kNever, "carrier 1: lock predicted at block %llu",
               (unsigned long long)lock)) {
    return;
  }
  work.inject = half_lane_errors(seed + 1, lock + 1, lock + half + 8);
  const uint64_t span = lock + half + kSharedIntervals + 12;
  Bench b(context, &r, seed, span * kb::kPaceLong + 12000);
  for (int c = 0; c < kCarriers; ++c) {
    if (c != 1) clean_line(b, c, seed);
  }
  b.line[1].reset(new CodedSource(work, seed + 1, 0, nullptr));
  b.sink[1].configure(client_sink(), seed + 21);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  reset_and_identify(b, r);
  for (int c = 0; c < kCarriers; ++c) b.write(KB_CARRIER_REG(c, KB_REG_WEIGHT), w[c]);
  const uint32_t saturated = KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF;
  const std::array<uint32_t, kCarriers> rx_cfg = {saturated, KB_RX_CFG_ENABLE, saturated,
                                                   saturated};
  if (!bring_up(b, rx_cfg, 0)) return;
  set_skip(pool.get(), rx_cfg);

  // the half-lane work runs for 16 intervals from the first set of carrier 1
  Impairment* im = b.line[1]->impairment();
  if (!b.run_until([&] { return im->marker_cycle(lock + 2) != kNever; },
                   (lock + 4) * kb::kPaceLong + kApplyBudget, "second block after lock")) {
    return;
  }
  const uint64_t from = pool->next_start(im->marker_cycle(lock + 2) + kInterval);
  const uint64_t until = from + half * kInterval;
  b.run_until([&] { return b.cycle() >= from; }, from + 2, "start of the half-lane work");
  const std::array<uint64_t, kLanes> lanes_before = pool->lane_issues[1];
  b.run_until([&] { return b.cycle() >= until; }, until - b.cycle() + 2, "end of the half-lane work");
  uint64_t low = 0;
  uint64_t high = 0;
  for (int l = 0; l < kLanes; ++l) {
    (l < kLanes / 2 ? low : high) += pool->lane_issues[1][l] - lanes_before[l];
  }
  r.check(low > 0 && high == 0,
          "carrier 1: %llu issues in lanes 0 to 7 and %llu in lanes 8 to 15 over the %llu intervals "
          "of half-lane work",
          (unsigned long long)low, (unsigned long long)high, (unsigned long long)half);
  note_slots(r, *pool, 1, from, until, "carrier 1 in the half-lane work");
  uint64_t reached = 0;
  for (const IntervalRecord& i : pool->intervals) {
    if (i.complete && i.start >= from && i.end <= until) reached += i.slots[1] >= kFloor;
  }
  r.note("carrier 1 reached its floor in %llu of the %llu intervals of half-lane work",
         (unsigned long long)reached, (unsigned long long)half);
  const std::array<int, kCarriers> entered = read_deficits(b, r);

  // then skipping off on carrier 1, and the spare slots of the 64 intervals from the next start
  b.write(KB_CARRIER_REG(1, KB_REG_RX_CFG), saturated);
  pool->skip[1] = Skip::kUnknown;
  Apply on = poll_pending(b, 1, KB_PENDING_RX_CFG, 2 * kb::kPaceLong);
  pool->skip[1] = Skip::kOff;
  r.check(on.pending && on.cleared != kNever, "carrier 1: skipping off applied at cycle %llu",
          (unsigned long long)on.cleared);
  const uint64_t measured = pool->next_start(b.cycle() + 8);
  const std::array<int, kCarriers> applied = read_deficits(b, r);
  snapshot_at(b, measured);
  std::array<uint64_t, kCarriers> before;
  for (int c = 0; c < kCarriers; ++c) before[c] = read_slots(b, c);
  const uint64_t to = measured + kSharedIntervals * kInterval;
  snapshot_at(b, to);
  std::array<uint64_t, kCarriers> shares;
  for (int c = 0; c < kCarriers; ++c) shares[c] = read_slots(b, c) - before[c];
  check_shares(r, shares, kSharedIntervals, w, "after the half-lane work");
  const std::array<int, kCarriers> end = read_deficits(b, r);
  r.note("deficits at the end of the half-lane work %d %d %d %d, at the apply %d %d %d %d, at the "
         "last snapshot %d %d %d %d",
         entered[0], entered[1], entered[2], entered[3], applied[0], applied[1], applied[2],
         applied[3], end[0], end[1], end[2], end[3]);
  check_floor_rule(r, *pool, to, "after the half-lane work");
  check_protocol(b, r);
}

// the first marker of a line taken at or after a cycle
uint64_t next_marker(Impairment* im, uint64_t cycle, uint64_t* block) {
  for (uint64_t k = 0; k < 200; ++k) {
    uint64_t at = im->marker_cycle(k);
    if (at != kNever && at >= cycle) {
      *block = k;
      return at;
    }
  }
  return kNever;
}

// A receive setting written in access cycle w while locked applies at the end of cycle T + 16 of
// the first marker word T with T + 16 > w, so PENDING reads set in access cycle T + 16 and clear
// from T + 17. One APB read can follow another only two cycles later, so the case reads PENDING
// in access cycles T + 17 - early and T + 17 - early + 2, and takes early as 1 for one change and
// 2 for the other; the two changes together pin the cycle.
struct MarkerApply {
  uint64_t block = 0;
  uint64_t marker = kNever;
  bool set_after_write = false;
  bool set_before = false;
  bool clear_after = false;
};

MarkerApply marker_apply(Bench& b, int c, Impairment* im, uint64_t written, uint64_t early) {
  MarkerApply a;
  a.set_after_write = b.read(KB_CARRIER_REG(c, KB_REG_PENDING)) & KB_PENDING_RX_CFG;
  const uint64_t from = written + 1 > kMarkLat ? written + 1 - kMarkLat : 0;
  if (!b.run_until([&] { return next_marker(im, from, &a.block) != kNever; }, 2 * kInterval,
                   "marker after the RX_CFG write")) {
    return a;
  }
  a.marker = next_marker(im, from, &a.block);
  const uint64_t apply = a.marker + kMarkLat + 1;
  auto read_at = [&](uint64_t access) {
    b.run_until([&] { return b.cycle() + 1 >= access; }, access, "PENDING read cycle");
    return b.cycle() + 1 == access &&
           (b.read(KB_CARRIER_REG(c, KB_REG_PENDING)) & KB_PENDING_RX_CFG);
  };
  if (b.cycle() + 1 > apply - early) return a;
  a.set_before = read_at(apply - early);
  a.clear_after = !read_at(apply - early + 2) && b.cycle() == apply - early + 3;
  return a;
}

// carrier 1 on a clean line is reconfigured while the others run at the target rate
void test_rx_reconfig(VerilatedContext* context, Results& r) {
  const uint64_t seed = 1801;
  const int moved = 1;
  const size_t others = 22;
  Bench b(context, &r, seed, 60000);
  std::array<uint64_t, kCarriers> lock{};
  for (int c = 0; c < kCarriers; ++c) {
    if (c != moved) lock[c] = loop_ready(b, c, seed, others);
  }
  always_ready(b, moved, seed + 20);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  reset_and_identify(b, r);
  if (!bring_up(b, {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE},
                0xF & ~(1u << moved))) {
    return;
  }
  ImpairConfig clean;
  clean.seed = seed + moved;
  clean.offset = 500;
  auto* source = new CodedSource(clean, seed + 50, b.cycle() + 16, nullptr);
  b.line[moved].reset(source);
  Impairment* im = source->impairment();
  lock[moved] = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);
  RxMonitor& rx = b.rx[moved];
  auto words = [&](uint64_t k) { return source->words(k); };
  std::string what = "carrier " + std::to_string(moved);

  // SKIP_OFF written in the middle of a block applies at the next marker
  if (!b.run_until([&] { return rx.blocks().size() >= 2 && rx.words_in_current() >= 400; },
                   (lock[moved] + kPriming + 4) * kb::kPaceLong + kDelay,
                   "two delivered blocks on carrier 1")) {
    return;
  }
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF);
  const uint64_t written = b.cycle();
  pool->skip[moved] = Skip::kUnknown;
  MarkerApply skip = marker_apply(b, moved, im, written - 1, 1);
  pool->skip[moved] = Skip::kOff;
  r.check(skip.set_after_write && skip.marker != kNever && skip.set_before && skip.clear_after,
          "%s: SKIP_OFF pending in cycle %llu and applied from cycle %llu, 17 after the marker "
          "word of block %llu (pending after the write %d, in cycle %llu %d, in cycle %llu %d)",
          what.c_str(), (unsigned long long)(skip.marker + kMarkLat),
          (unsigned long long)(skip.marker + kMarkLat + 1), (unsigned long long)skip.block,
          skip.set_after_write, (unsigned long long)(skip.marker + kMarkLat), skip.set_before,
          (unsigned long long)(skip.marker + kMarkLat + 2), !skip.clear_after);

  // a clean line needs few decodes with skipping on and gets the whole floor with it off
  const uint64_t skip_from = pool->next_start(b.cycle() + kInterval);
  b.run_until([&] { return b.cycle() > skip_from + 2 * kInterval + 8; }, 5 * kInterval,
              "two intervals with skipping off");
  uint64_t skipped = kNever;
  uint64_t full = kNever;
  for (const IntervalRecord& i : pool->intervals) {
    if (!i.complete) continue;
    if (i.end <= written && (i.active >> moved) & 1) skipped = i.slots[moved];
    if (i.start == skip_from) full = i.slots[moved];
  }
  r.check(skipped < kFloor && full != kNever && full >= kFloor,
          "%s: %llu slots in the last interval with skipping on, %llu with it off (at least "
          "2550)",
          what.c_str(), (unsigned long long)skipped, (unsigned long long)full);
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  uint32_t losses = b.read(KB_CARRIER_REG(moved, KB_REG_LOCK_LOSS));
  r.check(losses == 0 && (status(b, moved) & KB_STATUS_ACTIVE),
          "%s: the SKIP_OFF change flushes nothing (LOCK_LOSS %u)", what.c_str(), losses);

  // a disable while locked applies at the next marker and flushes carrier 1 alone
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), 0);
  const uint64_t disabled = b.cycle();
  MarkerApply off = marker_apply(b, moved, im, disabled - 1, 2);
  r.check(off.set_after_write && off.marker != kNever && off.set_before && off.clear_after,
          "%s: the disable pending in cycle %llu and applied from cycle %llu, 17 after the marker "
          "word of block %llu (pending after the write %d, in cycle %llu %d, in cycle %llu %d)",
          what.c_str(), (unsigned long long)(off.marker + kMarkLat - 1),
          (unsigned long long)(off.marker + kMarkLat + 1), (unsigned long long)off.block,
          off.set_after_write, (unsigned long long)(off.marker + kMarkLat - 1), off.set_before,
          (unsigned long long)(off.marker + kMarkLat + 1), !off.clear_after);
  b.run(2 * kInterval);
  size_t before = rx.blocks().size();
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  uint32_t state = status(b, moved);
  losses = b.read(KB_CARRIER_REG(moved, KB_REG_LOCK_LOSS));
  r.check((state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_HUNT && !(state & KB_STATUS_ACTIVE) &&
              losses == 1 && rx.words_in_current() == 0,
          "%s: disabled in HUNT (STATUS 0x%x), LOCK_LOSS %u (expect 1), no open block", what.c_str(),
          state, losses);
  size_t whole = 0;
  size_t cut = 0;
  for (size_t j = 0; j < before; ++j) (rx.blocks()[j].user ? cut : whole) += 1;
  uint64_t first = first_delivered(r, rx, 0, lock[moved] + kPriming, words);
  r.check(cut <= 1 && (!cut || rx.blocks()[before - 1].user),
          "%s: %zu whole blocks before the disable, %zu cut by the flush as the last", what.c_str(),
          whole, cut);
  check_span(r, rx, 0, whole, first, words, (what + " before the disable").c_str());
  if (cut) check_cut(r, rx.blocks()[before - 1], words(first + whole), what.c_str());

  // the enable applies at the next interval start, and the carrier locks again
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), KB_RX_CFG_ENABLE);
  const uint64_t start = pool->next_start(b.cycle());
  pool->skip[moved] = Skip::kUnknown;
  Apply on = poll_pending(b, moved, KB_PENDING_RX_CFG, 2 * kInterval);
  pool->skip[moved] = Skip::kOn;
  r.check(on.pending && on.last_pending + 8 >= start && on.cleared >= start &&
              on.cleared <= start + 8,
          "%s: the enable pending until the interval start at cycle %llu (last seen pending at "
          "%llu, clear at %llu)",
          what.c_str(), (unsigned long long)start, (unsigned long long)on.last_pending,
          (unsigned long long)on.cleared);
  // the marker search runs while the syndrome store is cleared, and only rows wait for the clear
  uint64_t hunt = 0;
  if (!b.run_until([&] { return next_marker(im, start, &hunt) != kNever; }, 2 * kInterval,
                   "first marker after the enable")) {
    return;
  }
  const uint64_t relock = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, hunt,
                                       hunt + 20);
  if (!b.run_until([&] { return rx.blocks().size() >= before + 2; },
                   (relock - hunt + kPriming + 6) * kb::kPaceLong + kDelay,
                   "two delivered blocks after the enable")) {
    return;
  }
  uint64_t again = first_delivered(r, rx, before, relock + kPriming, words);
  check_span(r, rx, before, 2, again, words, (what + " after the enable").c_str());
  std::vector<int64_t> lat = latencies(rx, im, 0, first);
  lat.resize(std::min(lat.size(), whole));
  std::vector<int64_t> later = latencies(rx, im, before, again);
  lat.insert(lat.end(), later.begin(), later.end());
  check_latencies(r, lat, (what + " before the disable and after the enable").c_str());

  // the others never notice; each snapshot is taken before the last 64 words of a block can be
  // in the client buffer (888 words less a margin for the cycles of the write), where BLOCKS
  // counts the whole blocks the client has taken
  const uint64_t middle = 880;
  std::array<Taken, kCarriers> taken;
  for (int c = 0; c < kCarriers; ++c) {
    if (c != moved && !take_delivered(b, c, others, 8 * kb::kPaceLong, &taken[c], middle)) return;
  }
  for (int c = 0; c < kCarriers; ++c) {
    if (c == moved) continue;
    uint64_t head = check_looped(b, r, c, lock[c], taken[c], others);
    check_latencies(r, latencies(b.rx[c], b.line[c]->impairment(), 0, head),
                    ("carrier " + std::to_string(c)).c_str());
  }
  check_floor_rule(r, *pool, b.cycle(), "rx reconfig");
  check_protocol(b, r);
}

// reset in the cycle a set of carrier 0 becomes active, with all four carriers at the target rate,
// then relock from whatever the syndrome RAMs hold
void test_reset_relock(VerilatedContext* context, Results& r) {
  const uint64_t seed = 1901;
  const size_t delivered = 3;
  Bench b(context, &r, seed, 60000);
  std::string missing;
  Signal leave(std::string(b.top()->name()) + ".kb_top.g_carrier[0].u_wmem.win_leave", &missing);
  Signal interval(std::string(b.top()->name()) + ".kb_top.u_sched.interval_start", &missing);
  if (!r.check(missing.empty(), "win_leave and interval_start bound through VPI (missing: %s)",
               missing.empty() ? "none" : missing.c_str())) {
    return;
  }
  // the first interval start from a given cycle on
  uint64_t watch_from = kNever;
  uint64_t next_start = kNever;
  Vkb_top* top = b.top();
  b.probes.push_back([&, top](uint64_t cycle) {
    if (top->rst_n && next_start == kNever && cycle >= watch_from && interval.value()) {
      next_start = cycle;
    }
  });
  std::array<ImpairConfig, kCarriers> impair;
  for (int c = 0; c < kCarriers; ++c) {
    impair[c].ber = kTargetBer;
    impair[c].seed = seed + c;
    loop_carrier(b, c, impair[c], seed + 10 * c);
  }
  reset_and_identify(b, r);
  const uint32_t all[kCarriers] = {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE,
                                   KB_RX_CFG_ENABLE};
  if (!bring_up(b, {all[0], all[1], all[2], all[3]}, 0xF)) return;

  // the set of block 4 after lock becomes active
  uint64_t leaves = 0;
  if (!b.run_until(
          [&] {
            if (!leave.value()) return false;
            return ++leaves == 4;
          },
          12 * kb::kPaceLong, "fourth set activation of carrier 0")) {
    return;
  }
  const uint64_t hit = b.cycle();
  b.quiet = 0xF;
  b.reset(kResetCycles);

  // an RX_CFG write in the first cycle after reset applies at the next interval start after its
  // access cycle
  watch_from = b.cycle() + 2;
  b.write(KB_CARRIER_REG(0, KB_REG_RX_CFG), KB_RX_CFG_ENABLE);
  bool error = b.apb.slverr;
  uint32_t readback = b.read(KB_CARRIER_REG(0, KB_REG_RX_CFG));
  uint32_t pending = b.read(KB_CARRIER_REG(0, KB_REG_PENDING));
  r.check(!error && readback == KB_RX_CFG_ENABLE && (pending & KB_PENDING_RX_CFG),
          "RX_CFG write started in the first cycle after reset is taken (reads 0x%x, PENDING "
          "0x%x)",
          readback, pending);
  r.check(b.reset_violation.count == 0, "outputs low in every reset cycle (%llu, first %s)",
          (unsigned long long)b.reset_violation.count,
          b.reset_violation.count ? b.reset_violation.what.c_str() : "none");
  r.note("reset at cycle %llu, in the cycle of the fourth set activation of carrier 0",
         (unsigned long long)hit);

  // every carrier relocks on a fresh loopback
  std::array<uint64_t, kCarriers> lock{};
  for (int c = 0; c < kCarriers; ++c) {
    impair[c].seed = seed + 100 + c;
    lock[c] = predicted_lock(impair[c]);
    impair[c].error_last = lock[c] + kPriming + delivered - 1;
    loop_carrier(b, c, impair[c], seed + 100 + 10 * c);
    always_ready(b, c, seed + 120 + c);
  }
  b.quiet = 0;
  for (int c = 1; c < kCarriers; ++c) b.write(KB_CARRIER_REG(c, KB_REG_RX_CFG), all[c]);
  Apply first = poll_pending(b, 0, KB_PENDING_RX_CFG, 2 * kInterval);
  r.check(first.pending && next_start != kNever && first.last_pending + 8 >= next_start &&
              first.cleared >= next_start && first.cleared <= next_start + 8,
          "RX_CFG of carrier 0 pending until the first interval start after reset at cycle %llu "
          "(last seen pending at %llu, clear at %llu)",
          (unsigned long long)next_start, (unsigned long long)first.last_pending,
          (unsigned long long)first.cleared);
  for (int c = 0; c < kCarriers; ++c) {
    if (!b.wait_applied(c, KB_PENDING_RX_CFG, kApplyBudget)) return;
  }
  for (int c = 0; c < kCarriers; ++c) {
    if (!b.run_until([&] { return !(status(b, c) & KB_STATUS_CLEARING); }, kApplyBudget,
                     "syndrome store clear done")) {
      return;
    }
  }
  if (!bring_up(b, {0, 0, 0, 0}, 0xF)) return;
  std::array<Taken, kCarriers> taken;
  for (int c = 0; c < kCarriers; ++c) {
    if (!take_delivered(b, c, delivered, 14 * kb::kPaceLong + kDelay, &taken[c])) return;
  }
  for (int c = 0; c < kCarriers; ++c) {
    uint64_t head = check_looped(b, r, c, lock[c], taken[c], delivered);
    check_latencies(r, latencies(b.rx[c], b.line[c]->impairment(), 0, head),
                    ("carrier " + std::to_string(c) + " after the reset").c_str());
  }
  check_protocol(b, r);
}

// Five errors in row r of block n that decode to a pattern in rows 0 to 15 of block n - 1, a sixth
// error (x) in the same row that keeps the decode rejected, and a chain that frees x only when set
// n + 4 becomes active, after block n - 1 has become the retiring block. The five bits stay stuck
// through a 5 x 3 stall with block n + 1.
struct RetiredPattern {
  int row = 0;
  std::vector<int> columns;
  int late = 0;
  kb::Decode wrong;
  std::vector<int> stall;
  std::vector<int> chain[3];
  std::vector<std::array<int, 3>> bits;
};

bool retired_pattern(uint64_t seed, RetiredPattern* p) {
  const int length = 2 * kb::kRows;
  const int guard = 16;
  const int info = kb::kRows - 32;
  std::mt19937_64 rng(seed);
  std::vector<bool> used(kb::kRows, false);
  auto pick = [&](int low, int high) {
    for (;;) {
      int v = low + int(rng() % uint64_t(high - low));
      if (!used[v]) {
        used[v] = true;
        return v;
      }
    }
  };
  for (int trial = 0; trial < 2000000; ++trial) {
    std::fill(used.begin(), used.end(), false);
    std::vector<int> columns;
    for (int i = 0; i < 5; ++i) columns.push_back(pick(kb::kMarkerWidth, info));
    uint32_t syndrome = 0;
    uint32_t left = 0;
    for (int column : columns) {
      syndrome ^= code().h(kb::kRows - 1 - column);
      left ^= code().h(length - 1 - column);
    }
    kb::Decode d = code().decode(syndrome, length);
    if (d.status != kb::Decode::kCorrected) continue;
    bool retired = false;
    for (int i = 0; i < d.count; ++i) retired |= d.pos[i] >= length - guard;
    if (!retired || code().decode(syndrome, length - guard).status != kb::Decode::kRejected ||
        code().decode(left, length).status != kb::Decode::kRejected) {
      continue;
    }
    int late = pick(kb::kMarkerWidth, info);
    if (code().decode(syndrome ^ code().h(kb::kRows - 1 - late), length).status !=
        kb::Decode::kRejected) {
      continue;
    }
    p->columns = columns;
    p->late = late;
    p->wrong = d;
    break;
  }
  if (p->columns.empty()) return false;

  // rows of block n + 1 and later blocks are drawn apart from each other and from the columns
  std::fill(used.begin(), used.end(), false);
  used[0] = true;
  for (int column : p->columns) used[column] = true;
  used[p->late] = true;
  p->row = pick(kb::kMarkerWidth, info);
  // bits as {block after n, row, column}
  for (int column : p->columns) p->bits.push_back({0, p->row, column});
  p->bits.push_back({0, p->row, p->late});
  for (int j = 0; j < 3; ++j) p->stall.push_back(pick(kb::kMarkerWidth, info));
  for (int column : p->columns) {
    for (int d : p->stall) p->bits.push_back({1, column, d});
  }
  std::vector<int> rows = {p->late};
  for (int level = 0; level < 3; ++level) {
    std::vector<int> next;
    for (int row : rows) {
      for (int k = 0; k < 3; ++k) {
        int column = pick(kb::kMarkerWidth, info);
        p->bits.push_back({level + 1, row, column});
        next.push_back(column);
      }
    }
    p->chain[level] = next;
    rows = next;
  }
  return true;
}

// engine results, judging and flip toggles of one carrier, printed with +trace; cycles are
// given from the marker word of the first block after lock, and blocks are numbered after lock
class ResultTrace {
 public:
  ResultTrace(Vkb_top* top, int carrier, std::string* missing) : carrier_(carrier) {
    std::string base = std::string(top->name()) + ".kb_top.";
    std::string supd = base + "u_supd.";
    std::string path = supd + "g_carrier[" + std::to_string(carrier) + "].u_carrier.";
    std::string wmem = base + "g_carrier[" + std::to_string(carrier) + "].u_wmem.";
    res_valid_ = Signal(supd + "res_valid", missing);
    res_status_ = Signal(supd + "res_status", missing);
    res_count_ = Signal(supd + "res_count", missing);
    res_pos_[0] = Signal(supd + "res_pos0", missing);
    res_pos_[1] = Signal(supd + "res_pos1", missing);
    res_pos_[2] = Signal(supd + "res_pos2", missing);
    res_side_ = Signal(supd + "res_side", missing);
    iss_valid_ = Signal(supd + "iss_valid", missing);
    iss_carrier_ = Signal(supd + "iss_carrier", missing);
    iss_addr_ = Signal(supd + "iss_addr", missing);
    judged_ = Signal(path + "judged", missing);
    applied_ = Signal(path + "applied", missing);
    in_window_ = Signal(path + "in_window", missing);
    cand_valid_ = Signal(path + "cand_valid_reg", missing);
    cand_stale_ = Signal(path + "cand_stale_reg", missing);
    cand_entry_ = Signal(path + "cand_entry_reg", missing);
    ft_valid_ = Signal(wmem + "ft_valid", missing);
    ft_row_ = Signal(wmem + "ft_row", missing);
    ft_col_ = Signal(wmem + "ft_col", missing);
    ft_gen_ = Signal(wmem + "ft_gen", missing);
    win_gen_ = Signal(wmem + "win_gen", missing);
    win_forming_ = Signal(wmem + "win_forming", missing);
    win_retire_slot_ = Signal(wmem + "win_retire_slot", missing);
    win_retire_ng_ = Signal(wmem + "win_retire_ng", missing);
    ret_valid_ = Signal(wmem + "ret_valid", missing);
    ret_slot_ = Signal(wmem + "ret_slot", missing);
    ret_row_ = Signal(wmem + "ret_row", missing);
    if (!missing->empty()) return;
    side_w_ = res_side_.width() / kLanes;
    carrier_w_ = iss_carrier_.width() / kLanes;
    addr_w_ = iss_addr_.width() / kLanes;
    entry_w_ = cand_entry_.width() / kJudge;
  }

  // block number after lock in a block slot at a cycle, from the marker cycles
  std::function<int64_t(int, uint64_t)> block_of;
  // cycle from which times are printed
  uint64_t origin = 0;
  // printed after "trace" on every line, to tell carriers apart
  std::string label;
  // retirement reads of these blocks after lock are printed for rows below the given count
  std::map<int64_t, int> reads;

  void sample(uint64_t cycle) {
    int64_t t = int64_t(cycle) - int64_t(origin);
    uint64_t forming = win_forming_.value();
    std::vector<uint64_t> gens = win_gen_.read();

    uint64_t issued = iss_valid_.value();
    if (issued) {
      std::vector<uint64_t> carriers = iss_carrier_.read();
      std::vector<uint64_t> addrs = iss_addr_.read();
      for (int l = 0; l < kLanes; ++l) {
        if (!((issued >> l) & 1)) continue;
        if (int(Signal::field(carriers, l * carrier_w_, carrier_w_)) != carrier_) continue;
        uint32_t addr = uint32_t(Signal::field(addrs, l * addr_w_, addr_w_));
        int slot = int(addr / kRowsPerLane);
        std::printf("trace%s t=%lld issue set %lld row %d (slot %d gen %llu)\n", label.c_str(),
                    (long long)t,
                    (long long)block_of(slot, cycle), int(addr % kRowsPerLane) * kLanes + l,
                    slot, (unsigned long long)Signal::field(gens, slot * 4, 4));
      }
    }

    uint64_t valid = res_valid_.value();
    if (valid) {
      std::vector<uint64_t> status = res_status_.read();
      std::vector<uint64_t> count = res_count_.read();
      std::vector<uint64_t> side = res_side_.read();
      std::array<std::vector<uint64_t>, 3> pos;
      for (int k = 0; k < 3; ++k) pos[k] = res_pos_[k].read();
      for (int l = 0; l < kLanes; ++l) {
        if (!((valid >> l) & 1)) continue;
        uint64_t v = Signal::field(side, l * side_w_, side_w_);
        int q = int(v & 31);
        int gen = int((v >> 5) & 15);
        int slot = int((v >> 9) & 7);
        int c = int(v >> 16);
        int st = int(Signal::field(status, 2 * l, 2));
        if (c != carrier_ || st == 0) continue;
        int n = int(Signal::field(count, 2 * l, 2));
        std::printf("trace%s t=%lld result set %lld row %d (slot %d gen %d) %s", label.c_str(),
                    (long long)t,
                    (long long)block_of(slot, cycle), q * kLanes + l, slot, gen,
                    st == 1 ? "corrected at" : "rejected");
        for (int k = 0; k < n && st == 1; ++k) {
          std::printf(" %llu", (unsigned long long)Signal::field(pos[k], l * 10, 10));
        }
        std::printf("\n");
      }
    }

    uint64_t judged = judged_.value();
    if (judged) {
      uint64_t applied = applied_.value();
      uint64_t window = in_window_.value();
      uint64_t stale = cand_stale_.value();
      std::vector<uint64_t> entries = cand_entry_.read();
      for (int i = 0; i < kJudge; ++i) {
        if (!((judged >> i) & 1)) continue;
        uint64_t e = Signal::field(entries, i * entry_w_, entry_w_);
        int lane = int(e & 15);
        int q = int((e >> 4) & 31);
        int slot = int((e >> 9) & 7);
        int gen = int((e >> 12) & 15);
        int n = int((e >> 16) & 3);
        std::printf("trace%s t=%lld judge set %lld row %d (slot %d gen %d) %s%s%s, retiring slot "
                    "%llu ng %llu, positions",
                    label.c_str(), (long long)t, (long long)block_of(slot, cycle),
                    q * kLanes + lane, slot, gen,
                    ((applied >> i) & 1) ? "applied" : "discarded",
                    ((stale >> i) & 1) ? " stale" : "", ((window >> i) & 1) ? "" : " out",
                    (unsigned long long)win_retire_slot_.value(),
                    (unsigned long long)win_retire_ng_.value());
        for (int k = 0; k < n; ++k) std::printf(" %llu", (unsigned long long)((e >> (18 + 10 * k)) & 1023));
        std::printf("\n");
      }
    }

    uint64_t toggles = ft_valid_.value();
    if (toggles) {
      std::vector<uint64_t> rows = ft_row_.read();
      std::vector<uint64_t> cols = ft_col_.read();
      std::vector<uint64_t> gen = ft_gen_.read();
      for (int k = 0; k < 24; ++k) {
        if (!((toggles >> k) & 1)) continue;
        int slot = k / 4;
        uint64_t g = Signal::field(gen, 4 * k, 4);
        int64_t block = block_of(slot, cycle);
        // the forming slot still holds the retiring block until its rows are rewritten
        if (uint64_t(slot) == forming && g != Signal::field(gens, slot * 4, 4)) block -= 6;
        std::printf("trace%s t=%lld toggle block %lld row %llu col %llu (slot %d gen %llu)\n",
                    label.c_str(), (long long)t, (long long)block,
                    (unsigned long long)Signal::field(rows, 9 * k, 9),
                    (unsigned long long)Signal::field(cols, 9 * k, 9), slot, (unsigned long long)g);
      }
    }

    if (ret_valid_.value()) {
      int slot = int(ret_slot_.value());
      int row = int(ret_row_.value());
      int64_t block = block_of(slot, cycle) - 6;
      auto found = reads.find(block);
      if (found != reads.end() && row < found->second) {
        std::printf("trace%s t=%lld read block %lld row %d\n", label.c_str(), (long long)t,
                    (long long)block, row);
      }
    }
  }

 private:
  static constexpr int kJudge = 4;
  int carrier_;
  Signal res_valid_, res_status_, res_count_, res_side_;
  std::array<Signal, 3> res_pos_;
  Signal iss_valid_, iss_carrier_, iss_addr_;
  Signal judged_, applied_, in_window_, cand_valid_, cand_stale_, cand_entry_;
  Signal ft_valid_, ft_row_, ft_col_, ft_gen_;
  Signal win_gen_, win_forming_, win_retire_slot_, win_retire_ng_;
  Signal ret_valid_, ret_slot_, ret_row_;
  int side_w_ = 1;
  int carrier_w_ = 1;
  int addr_w_ = 1;
  int entry_w_ = 1;
};

// results, judgments, toggles and early retirement reads of a looped carrier, printed with +trace
std::shared_ptr<ResultTrace> trace_carrier(Bench& b, Results& r, int c, uint64_t lock) {
  std::string missing;
  std::shared_ptr<ResultTrace> tracer(new ResultTrace(b.top(), c, &missing));
  if (!r.check(missing.empty(), "trace signals of carrier %d bound through VPI (missing: %s)", c,
               missing.empty() ? "none" : missing.c_str())) {
    return nullptr;
  }
  Impairment* im = b.line[c]->impairment();
  tracer->label = " c" + std::to_string(c);
  tracer->block_of = [im, lock](int slot, uint64_t cycle) {
    int64_t block = -1;
    for (uint64_t k = uint64_t(slot); k < 64; k += 6) {
      if (im->marker_cycle(lock + k) <= cycle) block = int64_t(k);
    }
    return block;
  };
  for (int64_t k = 3; k <= 5; ++k) tracer->reads[k] = kb::kRows;
  ResultTrace* t = tracer.get();
  Vkb_top* top = b.top();
  b.probes.push_back([t, top, im, lock](uint64_t cycle) {
    if (im->marker_cycle(lock) <= cycle) t->origin = im->marker_cycle(lock);
    if (top->rst_n) t->sample(cycle);
  });
  return tracer;
}

// the miscorrection of a row of set 5 after lock into the retired rows of block 4, a delivered block
void test_miscorrection_retired(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2001;
  const uint64_t lock = 2;
  const uint64_t n = 5;
  RetiredPattern p;
  bool found = retired_pattern(seed, &p);
  if (!r.check(found,
               "pattern found: row %d of block %llu after lock, decode at %d %d %d, late column "
               "%d",
               p.row, (unsigned long long)n, p.wrong.pos[0], p.wrong.pos[1], p.wrong.pos[2],
               p.late)) {
    return;
  }
  auto inject = [=](uint64_t k, kb::Block* m) {
    for (const auto& bit : p.bits) {
      if (k == lock + n + uint64_t(bit[0])) m->flip(bit[1], bit[2]);
    }
  };
  // the five bits of row r and the 15 of the stall stay, everything else is corrected; the first
  // level of the chain lies in block n + 1 too, in row x, and is corrected
  auto stays = [=](const std::array<int, 3>& bit) {
    return (bit[0] == 0 && bit[2] != p.late) || (bit[0] == 1 && bit[1] != p.late);
  };
  auto stuck = [=](uint64_t k, kb::Block* m) {
    for (const auto& bit : p.bits) {
      if (stays(bit) && k == lock + n + uint64_t(bit[0])) m->flip(bit[1], bit[2]);
    }
  };
  std::array<uint64_t, 2> kept{};
  for (const auto& bit : p.bits) {
    if (stays(bit)) ++kept[bit[0]];
  }

  const size_t delivered = 9;
  const char* trace_arg = context->commandArgsPlusMatch("trace");
  const bool trace = trace_arg && *trace_arg;
  kb::LinkConfig link;
  link.lock = lock;
  link.delivered = int(delivered);
  link.inject = inject;
  if (trace) {
    const uint64_t origin = kb::Pacing::bit_cycle(lock * uint64_t(kb::kBlockBits));
    const int rows = kb::kRows;
    link.trace = [origin, rows](const kb::TraceEvent& e) {
      static const char* const kinds[] = {"applied", "not corrected", "stale", "retired", "left",
                                          "activate"};
      std::printf("model t=%lld %s set %llu", (long long)(int64_t(e.cycle) - int64_t(origin)),
                  kinds[e.kind], (unsigned long long)e.set);
      if (e.kind != kb::TraceEvent::kActivate) {
        std::printf(" row %d limit %d", e.row, e.limit);
        for (int k = 0; k < e.decode.count; ++k) {
          int j = e.decode.pos[k];
          if (j < rows) {
            std::printf(" %d(block %llu row %d col %d)", j, (unsigned long long)e.set, e.row,
                        rows - 1 - j);
          } else {
            std::printf(" %d(block %llu row %d col %d)", j, (unsigned long long)(e.set - 1),
                        2 * rows - 1 - j, e.row);
          }
        }
      }
      std::printf("\n");
    };
  }
  kb::LinkResult model = kb::run_link(code(), link);
  std::vector<uint64_t> residual(kPriming + delivered, 0);
  for (const kb::LinkBlock& block : model.blocks) {
    if (block.number < residual.size()) residual[block.number] = block.residual_info;
  }
  r.check(residual[n - 1] == 0 && residual[n] == 5 && residual[n + 1] == 15 &&
              model.stats.nonzero == 9 && kept[0] == residual[n] && kept[1] == residual[n + 1],
          "model: block %llu clean, %llu and %llu residual bits in blocks %llu and %llu, %llu "
          "codewords nonzero on leaving (expect 0, 5, 15 and 9), and the same bits left in the "
          "expected payload (%llu and %llu)",
          (unsigned long long)(n - 1), (unsigned long long)residual[n],
          (unsigned long long)residual[n + 1], (unsigned long long)n,
          (unsigned long long)(n + 1), (unsigned long long)model.stats.nonzero,
          (unsigned long long)kept[0], (unsigned long long)kept[1]);

  Bench b(context, &r, seed, 40000);
  idle_carriers(b, seed);
  always_ready(b, 0, seed + 2);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  pool->traced = 0;
  pool->watched = std::make_pair(p.row % kLanes, uint32_t(kRowsPerLane * (n % 6) + p.row / kLanes));
  reset_and_identify(b, r);
  if (!bring_up_rx(b, 0)) return;
  ImpairConfig impair;
  impair.seed = seed;
  impair.inject = inject;
  impair.offset = 1000;
  auto* source = new CodedSource(impair, seed + 1, b.cycle() + 16, nullptr);
  b.line[0].reset(source);
  b.quiet = 0xE;
  Impairment* im = source->impairment();
  uint64_t predicted = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, 0, 20);
  r.check(predicted == lock, "lock predicted at block %llu", (unsigned long long)predicted);
  std::unique_ptr<ResultTrace> tracer;
  if (trace) {
    std::string missing;
    tracer.reset(new ResultTrace(b.top(), 0, &missing));
    if (!r.check(missing.empty(), "trace signals bound through VPI (missing: %s)",
                 missing.empty() ? "none" : missing.c_str())) {
      return;
    }
    tracer->block_of = [im, lock](int slot, uint64_t cycle) {
      int64_t block = -1;
      for (uint64_t k = uint64_t(slot); k < 64; k += 6) {
        if (im->marker_cycle(lock + k) <= cycle) block = int64_t(k);
      }
      return block;
    };
    for (int64_t k = 4; k <= 7; ++k) tracer->reads[k] = 24;
    ResultTrace* t = tracer.get();
    Vkb_top* top = b.top();
    b.probes.push_back([t, top, im, lock](uint64_t cycle) {
      // times count from the marker of the first block after lock once it was taken
      if (im->marker_cycle(lock) <= cycle) t->origin = im->marker_cycle(lock);
      if (top->rst_n) t->sample(cycle);
    });
  }

  Taken taken;
  if (!take_delivered(b, 0, delivered, (lock + kPriming + delivered + 8) * kb::kPaceLong + kDelay,
                      &taken)) {
    return;
  }
  const Counters& c = taken.n;

  // delivered blocks equal the received bits with only the stuck ones left
  uint64_t first = first_delivered(r, b.rx[0], 0, lock + kPriming,
                                   [&](uint64_t k) { return source->words(k); });
  Residue e;
  Delivery d = compare_residue(b.rx[0], source, first, taken.delivered, stuck, &e);
  report_delivery(r, d, taken.delivered,
                  "block 4 after lock untouched, only the stuck bits of blocks 5 and 6 left");
  r.check(c.corr_ones + c.corr_zeros == e.injected - e.left && c.corr_ones == e.ones - e.left_ones,
          "CORR_ONES %u and CORR_ZEROS %u equal the corrected errors (%llu and %llu)",
          c.corr_ones, c.corr_zeros, (unsigned long long)(e.ones - e.left_ones),
          (unsigned long long)(e.injected - e.left - e.ones + e.left_ones));
  r.check(c.nonzero == model.stats.nonzero, "NONZERO %u equals the model (%llu)", c.nonzero,
          (unsigned long long)model.stats.nonzero);

  // row r of set n is decoded while block n - 1 retires, and never leaves with a correction
  const uint64_t retiring = im->marker_cycle(lock + n - 1) + kDelay;
  const uint64_t gone = im->marker_cycle(lock + n + 6);
  uint64_t late_issues = 0;
  for (uint64_t cycle : pool->watched_issues) late_issues += cycle >= retiring && cycle < gone;
  uint64_t corrected = 0;
  for (const PoolProbe::Release& e : pool->releases) {
    if (e.lane == pool->watched.first && e.addr == pool->watched.second && e.cycle < gone) {
      ++corrected;
    }
  }
  r.check(late_issues > 0 && corrected == 0,
          "row %d of set %llu: %llu decodes while block %llu retires, no corrected result of it "
          "left kb_supd (%llu)",
          p.row, (unsigned long long)n, (unsigned long long)late_issues,
          (unsigned long long)(n - 1), (unsigned long long)corrected);
  check_quiet(b, r);
  check_protocol(b, r);
}

// three errors in every row of the blocks from one after lock to a last block, in distinct
// columns and clear of the marker and header, so that every correction flips three bits
std::function<void(uint64_t, kb::Block*)> three_per_row(uint64_t seed, uint64_t first,
                                                        uint64_t last) {
  return [=](uint64_t k, kb::Block* m) {
    if (k < first || k > last) return;
    std::mt19937_64 rng(seed * 1000003 + k);
    for (int row = 0; row < kb::kRows; ++row) {
      int low = row ? 0 : kb::kOverhead;
      int columns[3];
      for (int i = 0; i < 3; ++i) {
        bool fresh;
        do {
          columns[i] = low + int(rng() % uint64_t(kb::kRows - low));
          fresh = true;
          for (int j = 0; j < i; ++j) fresh &= columns[j] != columns[i];
        } while (!fresh);
        m->flip(row, columns[i]);
      }
    }
  };
}

// delivered blocks of a coded source against its words, with the corrected-bit counters against
// the errors the line carried
void check_source(Results& r, Bench& b, int c, CodedSource* source, uint64_t lock,
                  const Taken& taken, size_t at_least, const char* what) {
  const Counters& n = taken.n;
  uint64_t first = first_delivered(r, b.rx[c], 0, lock + kPriming,
                                   [&](uint64_t k) { return source->words(k); });
  Impairment* im = source->impairment();
  const Received e = im->errors(first, taken.delivered);
  const uint64_t injected = e.injected;
  const uint64_t ones = e.ones;
  Delivery d = compare_delivered(b.rx[c], 0, taken.delivered,
                                 [&](size_t j) { return source->words(first + j); });
  report_delivery(r, d, taken.delivered, what);
  r.check(taken.delivered >= at_least && n.nonzero == 0 && n.lock_loss == 0 &&
              n.blocks == taken.delivered && n.priming == kPriming,
          "%s: %zu blocks delivered (at least %zu), BLOCKS %u, PRIMING %u, NONZERO %u, LOCK_LOSS "
          "%u",
          what, taken.delivered, at_least, n.blocks, n.priming, n.nonzero, n.lock_loss);
  r.check(n.corr_ones + n.corr_zeros == injected && n.corr_ones == ones,
          "%s: CORR_ONES %u and CORR_ZEROS %u equal the errors received as 1 and as 0 (%llu, "
          "%llu)",
          what, n.corr_ones, n.corr_zeros, (unsigned long long)ones,
          (unsigned long long)(injected - ones));
}

// carrier 0 corrects three bits per result at the rate of a block of such rows per interval,
// with skipping off, beside three aggressors whose random payload streams miscorrections
void test_three_flip_victim(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2101;
  const size_t delivered = 20;
  Bench b(context, &r, seed, 80000);
  for (int c = 1; c < kCarriers; ++c) {
    uint64_t s = seed + 10 * c;
    b.line[c].reset(new CodedSource(random_payload(s), s, 0, nullptr));
    b.sink[c].configure(client_sink(), s + 2);
  }
  always_ready(b, 0, seed + 2);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  pool->count_results = true;
  reset_and_identify(b, r);
  const uint32_t saturated = KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF;
  const std::array<uint32_t, kCarriers> rx_cfg = {saturated, saturated, saturated, saturated};
  if (!bring_up(b, rx_cfg, 0)) return;
  set_skip(pool.get(), rx_cfg);

  ImpairConfig impair;
  impair.seed = seed;
  impair.offset = 700;
  const uint64_t lock = predicted_lock(impair);
  if (!r.check(lock != kNever, "carrier 0: lock predicted at block %llu",
               (unsigned long long)lock)) {
    return;
  }
  const uint64_t last = lock + kPriming + delivered - 1;
  impair.inject = three_per_row(seed, lock + 1, last);
  auto* source = new CodedSource(impair, seed + 1, b.cycle() + 16, nullptr);
  b.line[0].reset(source);
  Impairment* im = source->impairment();

  // the model corrects the same rows with the floor budget alone
  kb::LinkConfig link;
  link.lock = lock;
  link.delivered = int(delivered);
  link.inject = impair.inject;
  link.window.skip_off = true;
  kb::LinkResult model = kb::run_link(code(), link);
  uint64_t model_residual = 0;
  for (const kb::LinkBlock& block : model.blocks) model_residual += block.residual_info;
  r.check(model_residual == 0 && model.stats.nonzero == 0,
          "model: %zu blocks with three errors in every row delivered with %llu residual bits, "
          "NONZERO %llu, %.2f flips per applied result",
          model.blocks.size(), (unsigned long long)model_residual,
          (unsigned long long)model.stats.nonzero,
          model.stats.applied ? double(model.stats.flips) / double(model.stats.applied) : 0.0);

  const uint64_t budget = (lock + kPriming + delivered + 8) * kb::kPaceLong + kDelay;
  if (!b.run_until([&] { return im->marker_cycle(lock + 2) != kNever; }, budget,
                   "second block after lock")) {
    return;
  }
  const uint64_t owed = im->marker_cycle(lock + 2) + kInterval;
  Taken taken;
  if (!take_delivered(b, 0, delivered, budget, &taken)) return;
  const uint64_t end = b.cycle();

  check_source(r, b, 0, source, lock, taken, delivered, "carrier 0 with three errors per row");
  check_latencies(r, latencies(b.rx[0], im, 0, lock + kPriming), "carrier 0");

  // flips per cycle and per result while the rows are corrected
  const uint64_t errors_from = im->marker_cycle(lock + 2);
  const uint64_t errors_to = im->marker_cycle(last + 1);
  std::array<uint64_t, kCarriers> flips{};
  std::array<uint64_t, kCarriers> applied{};
  std::array<uint64_t, kCarriers> credit_low{};
  uint64_t counted = 0;
  uint64_t busiest = 0;
  for (const IntervalRecord& i : pool->intervals) {
    if (!i.complete || i.start < errors_from || i.end > errors_to) continue;
    ++counted;
    busiest = std::max(busiest, i.flips[0]);
    for (int c = 0; c < kCarriers; ++c) {
      flips[c] += i.flips[c];
      applied[c] += i.applied[c];
      credit_low[c] += i.credit_low[c];
    }
  }
  double cycles = double(counted * kInterval);
  r.note("carrier 0 over %llu intervals: %.3f flips per cycle (at most %llu in an interval, %llu "
         "in one cycle), %.3f flips per applied result, %.3f positions per corrected result "
         "returned, credit_ok low in %llu cycles",
         (unsigned long long)counted, counted ? flips[0] / cycles : 0.0,
         (unsigned long long)busiest, (unsigned long long)pool->most_flips[0],
         applied[0] ? double(flips[0]) / double(applied[0]) : 0.0,
         pool->corrected[0] ? double(pool->corrected_positions[0]) / double(pool->corrected[0])
                            : 0.0,
         (unsigned long long)credit_low[0]);
  for (int c = 1; c < kCarriers; ++c) {
    r.note("aggressor %d: %.3f flips per cycle, %.3f flips per applied result", c,
           counted ? flips[c] / cycles : 0.0,
           applied[c] ? double(flips[c]) / double(applied[c]) : 0.0);
  }
  r.check(counted > 0 && applied[0] > 0 && 2 * flips[0] > 5 * applied[0],
          "carrier 0: the corrections are mostly three-flip results (%llu flips in %llu applied "
          "results)",
          (unsigned long long)flips[0], (unsigned long long)applied[0]);
  floor_check(r, *pool, 0, owed, end, "carrier 0 with three-flip results");
  check_floor_rule(r, *pool, end, "three-flip victim");
  check_protocol(b, r);
}

// errors packed into the first and last rows of consecutive blocks on every carrier. Rows 1 to 15
// and 494 to 509 hold two errors in columns 0 to 15 and one in the parity columns 494 to 509, so
// each set corrects them as it becomes active and its crossing deltas reach rows 0 to 15 and 494
// to 509 of the forming set while those rows arrive.
std::function<void(uint64_t, kb::Block*)> boundary_rows(uint64_t seed, uint64_t first,
                                                        uint64_t last) {
  return [=](uint64_t k, kb::Block* m) {
    if (k < first || k > last) return;
    std::mt19937_64 rng(seed * 1000003 + k);
    const int edge = 16;
    for (int row = 1; row < kb::kRows; ++row) {
      if (row >= edge && row < kb::kRows - edge) continue;
      int a = int(rng() % edge);
      int c;
      do {
        c = int(rng() % edge);
      } while (c == a);
      m->flip(row, a);
      m->flip(row, c);
      m->flip(row, kb::kRows - edge + int(rng() % edge));
    }
  };
}

void test_guard_boundary(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2201;
  const size_t delivered = 12;
  const int offsets[kCarriers] = {0, 1000, 2 * kb::kLineWidth + 77, 5 * kb::kLineWidth + 301};
  Bench b(context, &r, seed, 60000);
  for (int c = 0; c < kCarriers; ++c) always_ready(b, c, seed + 20 + c);
  std::unique_ptr<PoolProbe> pool = attach_pool(b, r);
  if (!pool) return;
  reset_and_identify(b, r);
  const std::array<uint32_t, kCarriers> rx_cfg = {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE,
                                                  KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE};
  if (!bring_up(b, rx_cfg, 0)) return;
  set_skip(pool.get(), rx_cfg);

  std::array<CodedSource*, kCarriers> source{};
  std::array<uint64_t, kCarriers> lock{};
  for (int c = 0; c < kCarriers; ++c) {
    ImpairConfig impair;
    impair.seed = seed + c;
    impair.offset = offsets[c];
    lock[c] = predicted_lock(impair);
    if (!r.check(lock[c] != kNever, "carrier %d: lock predicted at block %llu", c,
                 (unsigned long long)lock[c])) {
      return;
    }
    impair.inject = boundary_rows(seed + c, lock[c] + 1, lock[c] + kPriming + delivered - 1);

    // the model corrects every packed row in time, with the same retirement and guard
    kb::LinkConfig link;
    link.lock = lock[c];
    link.delivered = int(delivered);
    link.inject = impair.inject;
    kb::LinkResult model = kb::run_link(code(), link);
    uint64_t residual = 0;
    uint64_t corrected = 0;
    uint64_t injected = 0;
    for (const kb::LinkBlock& block : model.blocks) {
      if (block.number < kPriming) continue;
      residual += block.residual_info;
      corrected += block.corr_ones + block.corr_zeros;
      injected += block.injected;
    }
    r.check(residual == 0 && corrected == injected && model.stats.nonzero == 0,
            "carrier %d model: %llu residual bits, %llu of %llu injected errors corrected in the "
            "delivered blocks, NONZERO %llu",
            c, (unsigned long long)residual, (unsigned long long)corrected,
            (unsigned long long)injected, (unsigned long long)model.stats.nonzero);
    source[c] = new CodedSource(impair, seed + 10 + c, b.cycle() + 16 + 5 * c, nullptr);
    b.line[c].reset(source[c]);
  }

  const uint64_t budget = (lock[0] + kPriming + delivered + 10) * kb::kPaceLong + kDelay;
  std::array<Taken, kCarriers> taken;
  for (int c = 0; c < kCarriers; ++c) {
    if (!take_delivered(b, c, delivered, budget, &taken[c])) return;
  }
  const uint64_t end = b.cycle();
  for (int c = 0; c < kCarriers; ++c) {
    std::string what = "carrier " + std::to_string(c);
    check_source(r, b, c, source[c], lock[c], taken[c], delivered, what.c_str());
    check_latencies(r, latencies(b.rx[c], source[c]->impairment(), 0, lock[c] + kPriming),
                    what.c_str());
  }
  check_floor_rule(r, *pool, end, "guard boundary");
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
    {"bp-limit", test_bp_limit},
    {"tx-underrun", test_tx_underrun},
    {"uncorr-irq", test_uncorr_irq},
    {"snapshot", test_snapshot},
    {"tx-disable", test_tx_disable},
    {"rate-100g", test_rate_100g},
    {"reset-traffic", test_reset_traffic},
    {"carrier-disable", test_carrier_disable},
    {"flush-full", test_flush_full},
    {"latency", test_latency},
    {"correct4", test_correct4},
    {"isolation", [](VerilatedContext* c, Results& r) { run_isolation(c, r, Aggressors::kMixed); }},
    {"isolation-random",
     [](VerilatedContext* c, Results& r) { run_isolation(c, r, Aggressors::kRandom); }},
    {"isolation-saturated",
     [](VerilatedContext* c, Results& r) { run_isolation(c, r, Aggressors::kSaturated); }},
    {"isolation-saturated-skip",
     [](VerilatedContext* c, Results& r) {
       run_isolation(c, r, Aggressors::kSaturatedSkipping);
     }},
    {"isolation-floor",
     [](VerilatedContext* c, Results& r) { run_isolation(c, r, Aggressors::kFloor); }},
    {"sharing", [](VerilatedContext* c, Results& r) { run_sharing(c, r, {1, 2, 5, 8}, 901); }},
    {"sharing-extreme",
     [](VerilatedContext* c, Results& r) { run_sharing(c, r, {0, 255, 8, 32}, 951); }},
    {"sharing-weights-1-255",
     [](VerilatedContext* c, Results& r) { run_sharing(c, r, {1, 255, 1, 255}, 971); }},
    {"contention", test_contention},
    {"syndrome-invariant4", test_syndrome_invariant4},
    {"latency4", test_latency4},
    {"line-stop", test_line_stop},
    {"rate", test_rate},
    {"relock", [](VerilatedContext* c, Results& r) { test_relock(c, r, false); }},
    {"relock-lol", [](VerilatedContext* c, Results& r) { test_relock(c, r, true); }},
    {"weights-in-service", test_weights_in_service},
    {"sharing-after-light", test_sharing_after_light},
    {"sharing-half-lanes", test_sharing_half_lanes},
    {"rx-reconfig", test_rx_reconfig},
    {"reset-relock", test_reset_relock},
    {"miscorrection-retired", test_miscorrection_retired},
    {"three-flip-victim", test_three_flip_victim},
    {"guard-boundary", test_guard_boundary},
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
