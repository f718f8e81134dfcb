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

// testbench view of one carrier's window store, sampled after a clock edge. syndrome and flip
// include the deltas and toggles that kb_wmem has accepted and not yet written to its RAMs.
struct DeltaWrite {
  int slot = 0;
  int row = 0;
  uint32_t delta = 0;
  // the generation is the current one of a slot in the window, so kb_wmem will apply it
  bool current = false;
  // the delta is for the set that left the forming slot at the last boundary, so kb_wmem drops it
  bool left = false;
};

struct ToggleWrite {
  int block_slot = 0;
  int row = 0;
  int col = 0;
};

struct WindowView {
  std::function<bool()> leave;
  // slot of the set that leaves in this cycle, or -1
  std::function<int()> leaving;
  std::function<uint32_t()> active;
  std::function<bool(int block_slot)> complete;
  std::function<uint32_t(int slot, int row)> syndrome;
  std::function<void(int block_slot, int row, uint64_t* bits)> data;
  std::function<void(int block_slot, int row, uint64_t* bits)> flip;

  // retirement read made in this cycle, and the row (data XOR flip) it returns RET_LAT cycles
  // later
  std::function<bool(int* block_slot, int* row)> retire_read;
  std::function<void(uint64_t* bits)> retired_row;

  // kb_supd writes: bit j of a reservation is the write j cycles on, bit 0 the one on the
  // kb_wmem ports in this cycle
  int ahead = 0;
  std::function<uint32_t(int lane)> delta_reserved;
  std::function<uint32_t(int bank)> toggle_reserved;
  std::function<bool(int lane, DeltaWrite*)> delta_write;
  std::function<bool(int bank, ToggleWrite*)> toggle_write;

  // entries whose two syndrome store copies differ
  std::function<uint64_t()> copies_differ;
};

// one public signal or memory of the design, read through VPI
class Signal {
 public:
  Signal() = default;
  Signal(const std::string& name, std::string* missing) {
    handle_ = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
    if (!handle_) {
      if (missing->empty()) *missing = name;
      return;
    }
    int type = vpi_get(vpiType, handle_);
    memory_ = type == vpiMemory || type == vpiRegArray;
    if (memory_) {
      vpiHandle first = vpi_handle_by_index(handle_, 0);
      width_ = first ? vpi_get(vpiSize, first) : 0;
      if (first) vpi_release_handle(first);
    } else {
      width_ = vpi_get(vpiSize, handle_);
    }
  }

  int width() const { return width_; }

  // the whole vector, or word index of a memory, LSB first in 64-bit words
  std::vector<uint64_t> read(int index = -1) const {
    std::vector<uint64_t> out((width_ + 63) / 64);
    vpiHandle handle = memory_ ? vpi_handle_by_index(handle_, index) : handle_;
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(handle, &value);
    for (int i = 0; i < (width_ + 31) / 32; ++i) {
      out[i / 2] |= uint64_t(uint32_t(value.value.vector[i].aval)) << (32 * (i & 1));
    }
    if (memory_) vpi_release_handle(handle);
    return out;
  }

  uint64_t value() const { return field(read(), 0, width_ < 64 ? width_ : 64); }

  static uint64_t field(const std::vector<uint64_t>& bits, int lsb, int width) {
    uint64_t out = 0;
    for (int b = 0; b < width; ++b) {
      out |= ((bits[(lsb + b) >> 6] >> ((lsb + b) & 63)) & 1) << b;
    }
    return out;
  }

 private:
  vpiHandle handle_ = nullptr;
  bool memory_ = false;
  int width_ = 0;
};

// kb_wmem of one carrier at full size, with the names and layout given in doc/wmem.rst
class WmemProbe {
 public:
  static constexpr int kBlockSlots = 6;
  static constexpr int kFlipBanks = 4 * kBlockSlots;
  static constexpr int kRowWidth = 9;
  static constexpr int kSynWidth = 32;
  static constexpr int kGenWidth = 4;
  static constexpr int kEpochWidth = 4;
  static constexpr int kFlipAddrWidth = 7;
  static constexpr int kRowsPerLane = 32;
  static constexpr int kAddrWidth = 8;

  WmemProbe(const std::string& top, int carrier, std::string* missing) {
    std::string wmem = top + ".kb_top.g_carrier[" + std::to_string(carrier) + "].u_wmem";
    std::string supd =
        top + ".kb_top.u_supd.g_carrier[" + std::to_string(carrier) + "].u_carrier.u_bank";
    auto at = [&](const std::string& name) { return Signal(name, missing); };
    std::string ctrl = wmem + ".u_ctrl.";
    epoch_ = at(ctrl + "epoch_reg");
    gen_ = at(ctrl + "gen_reg");
    active_ = at(ctrl + "active_reg");
    forming_ = at(ctrl + "forming_reg");
    clearing_ = at(ctrl + "clearing_reg");
    blocks_ = at(ctrl + "blocks_reg");
    arrive_slot_ = at(ctrl + "arrive_slot_reg");
    last_valid_ = at(ctrl + "clear_row_valid_reg");
    last_slot_ = at(ctrl + "clear_row_slot_reg");
    last_phase_ = at(ctrl + "clear_row_phase_reg");
    last_addr_ = at(ctrl + "clear_row_addr_reg");
    leave_ = at(wmem + ".win_leave");
    ret_valid_ = at(wmem + ".ret_valid");
    ret_slot_ = at(wmem + ".ret_slot");
    ret_row_ = at(wmem + ".ret_row");
    ret_data_ = at(wmem + ".ret_data");
    ret_flip_ = at(wmem + ".ret_flip");
    sd_valid_ = at(wmem + ".sd_valid");
    sd_addr_ = at(wmem + ".sd_addr");
    sd_gen_ = at(wmem + ".sd_gen");
    sd_delta_ = at(wmem + ".sd_delta");
    ft_valid_ = at(wmem + ".ft_valid");
    ft_row_ = at(wmem + ".ft_row");
    ft_col_ = at(wmem + ".ft_col");
    for (int s = 0; s < kBlockSlots; ++s) {
      data_[s] = at(wmem + ".g_data[" + std::to_string(s) + "].u_ram.mem");
    }
    for (int k = 0; k < kFlipBanks; ++k) {
      std::string bank = wmem + ".g_flip[" + std::to_string(k) + "].u_bank.";
      FlipBank& f = flip_[k];
      f.ram = at(bank + "u_ram.mem");
      f.queue_valid = at(bank + "queue_valid_reg");
      f.queue_live = at(bank + "queue_live_reg");
      f.queue_addr = at(bank + "queue_addr_reg");
      f.queue_col = at(bank + "queue_col_reg");
      f.modify_valid = at(bank + "modify_valid_reg");
      f.modify_addr = at(bank + "modify_addr_reg");
      f.modify_col = at(bank + "modify_col_reg");
      f.zero_valid = at(bank + "zero_valid_reg");
      f.reserved = at(supd + ".g_flip[" + std::to_string(k) + "].pending_reg");
    }
    for (int l = 0; l < kLanes; ++l) {
      std::string bank = wmem + ".g_lane[" + std::to_string(l) + "].u_bank.";
      LaneBank& b = lane_[l];
      b.update = at(bank + "u_update_ram.mem");
      b.issue = at(bank + "u_issue_ram.mem");
      b.queue_valid = at(bank + "queue_valid_reg");
      b.queue_live = at(bank + "queue_live_reg");
      b.queue_addr = at(bank + "queue_addr_reg");
      b.queue_gen = at(bank + "queue_gen_reg");
      b.queue_delta = at(bank + "queue_delta_reg");
      b.modify_valid = at(bank + "modify_valid_reg");
      b.modify_addr = at(bank + "modify_addr_reg");
      b.modify_gen = at(bank + "modify_gen_reg");
      b.modify_delta = at(bank + "modify_delta_reg");
      b.reserved = at(supd + ".g_lane[" + std::to_string(l) + "].pending_reg");
    }
  }

  bool leave() const { return leave_.value(); }
  uint32_t active() const { return uint32_t(active_.value()); }
  int ahead() const { return lane_[0].reserved.width(); }

  int leaving() const {
    int slot = (int(forming_.value()) + 1) % kBlockSlots;
    return leave() && ((active() >> slot) & 1) ? slot : -1;
  }

  // every row of one block is in the data plane and the flip plane of the slot
  bool complete(int block_slot) const {
    int blocks = int(blocks_.value());
    if (blocks == 0 || (blocks < kBlockSlots && block_slot >= blocks)) return false;
    if (block_slot != int(arrive_slot_.value())) return true;
    int phase = int(last_phase_.value());
    int last = 4 * int(last_addr_.value()) + phase;
    return int(last_slot_.value()) == block_slot && last == kb::kRows - 1 &&
           !last_valid_.value() && !flip_[4 * block_slot + phase].zero_valid.value();
  }

  // the entry with its tag checked, and the deltas accepted for it that are not written yet
  uint32_t syndrome(int slot, int row) const {
    const LaneBank& b = lane_[row % kLanes];
    int addr = slot * kRowsPerLane + row / kLanes;
    std::vector<uint64_t> entry = b.update.read(addr);
    uint32_t value = 0;
    if (Signal::field(entry, kSynWidth, kGenWidth) == generation(slot) &&
        Signal::field(entry, kSynWidth + kGenWidth, kEpochWidth) == epoch_.value()) {
      value = uint32_t(Signal::field(entry, 0, kSynWidth));
    }
    if (b.modify_valid.value() && int(b.modify_addr.value()) == addr &&
        current(slot, b.modify_gen.value())) {
      value ^= uint32_t(b.modify_delta.value());
    }
    std::vector<uint64_t> queue_addr = b.queue_addr.read();
    std::vector<uint64_t> queue_gen = b.queue_gen.read();
    std::vector<uint64_t> queue_delta = b.queue_delta.read();
    uint64_t queued = b.queue_valid.value() & b.queue_live.value();
    for (int e = 0; e < b.queue_valid.width(); ++e) {
      if (((queued >> e) & 1) &&
          int(Signal::field(queue_addr, e * kAddrWidth, kAddrWidth)) == addr &&
          current(slot, Signal::field(queue_gen, e * kGenWidth, kGenWidth))) {
        value ^= uint32_t(Signal::field(queue_delta, e * kSynWidth, kSynWidth));
      }
    }
    return value;
  }

  void data(int block_slot, int row, uint64_t* bits) const {
    std::vector<uint64_t> word = data_[block_slot].read(row);
    std::copy(word.begin(), word.end(), bits);
  }

  // the flip row with the toggles queued or in the write stage of its bank
  void flip(int block_slot, int row, uint64_t* bits) const {
    const FlipBank& f = flip_[4 * block_slot + row % 4];
    int addr = row / 4;
    std::vector<uint64_t> word = f.ram.read(addr);
    auto toggle = [&](int col) { word[col >> 6] ^= uint64_t(1) << (col & 63); };
    if (f.modify_valid.value() && int(f.modify_addr.value()) == addr) {
      toggle(int(f.modify_col.value()));
    }
    std::vector<uint64_t> queue_addr = f.queue_addr.read();
    std::vector<uint64_t> queue_col = f.queue_col.read();
    uint64_t queued = f.queue_valid.value() & f.queue_live.value();
    for (int e = 0; e < f.queue_valid.width(); ++e) {
      if (((queued >> e) & 1) &&
          int(Signal::field(queue_addr, e * kFlipAddrWidth, kFlipAddrWidth)) == addr) {
        toggle(int(Signal::field(queue_col, e * kRowWidth, kRowWidth)));
      }
    }
    std::copy(word.begin(), word.end(), bits);
  }

  bool retire_read(int* block_slot, int* row) const {
    *block_slot = int(ret_slot_.value());
    *row = int(ret_row_.value());
    return ret_valid_.value();
  }

  void retired_row(uint64_t* bits) const {
    std::vector<uint64_t> data = ret_data_.read();
    std::vector<uint64_t> flip = ret_flip_.read();
    for (size_t w = 0; w < data.size(); ++w) bits[w] = data[w] ^ flip[w];
  }

  uint32_t delta_reserved(int lane) const { return uint32_t(lane_[lane].reserved.value()); }
  uint32_t toggle_reserved(int bank) const { return uint32_t(flip_[bank].reserved.value()); }

  bool delta_write(int lane, DeltaWrite* write) const {
    if (!((sd_valid_.value() >> lane) & 1)) return false;
    int addr = int(Signal::field(sd_addr_.read(), lane * kAddrWidth, kAddrWidth));
    write->slot = addr / kRowsPerLane;
    write->row = (addr % kRowsPerLane) * kLanes + lane;
    write->delta = uint32_t(Signal::field(sd_delta_.read(), lane * kSynWidth, kSynWidth));
    uint64_t gen = Signal::field(sd_gen_.read(), lane * kGenWidth, kGenWidth);
    write->current = write->slot < kBlockSlots && current(write->slot, gen);
    write->left = write->slot == int(forming_.value()) &&
                  ((gen + 1) & ((1u << kGenWidth) - 1)) == generation(write->slot);
    return true;
  }

  bool toggle_write(int bank, ToggleWrite* write) const {
    if (!((ft_valid_.value() >> bank) & 1)) return false;
    write->block_slot = bank / 4;
    write->row = int(Signal::field(ft_row_.read(), bank * kRowWidth, kRowWidth));
    write->col = int(Signal::field(ft_col_.read(), bank * kRowWidth, kRowWidth));
    return true;
  }

  uint64_t copies_differ() const {
    uint64_t differ = 0;
    for (const LaneBank& b : lane_) {
      for (int addr = 0; addr < kBlockSlots * kRowsPerLane; ++addr) {
        differ += b.update.read(addr) != b.issue.read(addr);
      }
    }
    return differ;
  }

 private:
  struct FlipBank {
    Signal ram, queue_valid, queue_live, queue_addr, queue_col;
    Signal modify_valid, modify_addr, modify_col, zero_valid, reserved;
  };
  struct LaneBank {
    Signal update, issue, queue_valid, queue_live, queue_addr, queue_gen, queue_delta;
    Signal modify_valid, modify_addr, modify_gen, modify_delta, reserved;
  };

  uint64_t generation(int slot) const {
    return Signal::field(gen_.read(), slot * kGenWidth, kGenWidth);
  }

  // a delta of this generation is applied to the slot
  bool current(int slot, uint64_t gen) const {
    uint32_t window = active() | (1u << forming_.value());
    return gen == generation(slot) && ((window >> slot) & 1) && !clearing_.value();
  }

  Signal epoch_, gen_, active_, forming_, clearing_, blocks_, arrive_slot_;
  Signal last_valid_, last_slot_, last_phase_, last_addr_, leave_;
  Signal ret_valid_, ret_slot_, ret_row_, ret_data_, ret_flip_;
  Signal sd_valid_, sd_addr_, sd_gen_, sd_delta_, ft_valid_, ft_row_, ft_col_;
  std::array<Signal, kBlockSlots> data_;
  std::array<FlipBank, kFlipBanks> flip_;
  std::array<LaneBank, kLanes> lane_;
};

// missing gets the first name of doc/wmem.rst that the model does not have
std::unique_ptr<WindowView> bind_window_view(Vkb_top* top, int carrier, std::string* missing) {
  auto probe = std::make_shared<WmemProbe>(top->name(), carrier, missing);
  if (!missing->empty()) return nullptr;
  std::unique_ptr<WindowView> view(new WindowView);
  view->leave = [probe] { return probe->leave(); };
  view->leaving = [probe] { return probe->leaving(); };
  view->active = [probe] { return probe->active(); };
  view->complete = [probe](int s) { return probe->complete(s); };
  view->syndrome = [probe](int s, int row) { return probe->syndrome(s, row); };
  view->data = [probe](int s, int row, uint64_t* bits) { probe->data(s, row, bits); };
  view->flip = [probe](int s, int row, uint64_t* bits) { probe->flip(s, row, bits); };
  view->retire_read = [probe](int* s, int* row) { return probe->retire_read(s, row); };
  view->retired_row = [probe](uint64_t* bits) { probe->retired_row(bits); };
  view->ahead = probe->ahead();
  view->delta_reserved = [probe](int lane) { return probe->delta_reserved(lane); };
  view->toggle_reserved = [probe](int bank) { return probe->toggle_reserved(bank); };
  view->delta_write = [probe](int lane, DeltaWrite* w) { return probe->delta_write(lane, w); };
  view->toggle_write = [probe](int bank, ToggleWrite* w) { return probe->toggle_write(bank, w); };
  view->copies_differ = [probe] { return probe->copies_differ(); };
  return view;
}

// rows of set s that differ from H times its bits, with its right half in block slot s and its
// left half given as rows of data XOR flip
uint64_t set_errors(const WindowView& view, int s, const std::vector<uint64_t>& left) {
  const int rows = kb::kRows;
  const int words = (rows + 63) / 64;
  uint64_t errors = 0;
  std::vector<uint64_t> data(words), flip(words);
  for (int row = 0; row < rows; ++row) {
    uint32_t expect = 0;
    for (int big = 0; big < rows; ++big) {
      if ((left[size_t(big) * words + (row >> 6)] >> (row & 63)) & 1) {
        expect ^= code().h(2 * rows - 1 - big);
      }
    }
    view.data(s, row, data.data());
    view.flip(s, row, flip.data());
    for (int col = 0; col < rows; ++col) {
      if (((data[col >> 6] ^ flip[col >> 6]) >> (col & 63)) & 1) {
        expect ^= code().h(rows - 1 - col);
      }
    }
    errors += view.syndrome(s, row) != expect;
  }
  return errors;
}

// set s is held in syndrome slot s and its left half in the block slot before s. A set whose
// left block is already being overwritten by the next arrival is skipped.
uint64_t window_errors(const WindowView& view, uint64_t* sets) {
  const int rows = kb::kRows;
  const int words = (rows + 63) / 64;
  const int slots = 6;
  uint64_t errors = 0;
  uint32_t active = view.active();
  for (int s = 0; s < slots; ++s) {
    int left_slot = (s + slots - 1) % slots;
    if (!((active >> s) & 1) || !view.complete(s) || !view.complete(left_slot)) continue;
    ++*sets;
    std::vector<uint64_t> left(size_t(rows) * words);
    std::vector<uint64_t> data(words), flip(words);
    for (int row = 0; row < rows; ++row) {
      view.data(left_slot, row, data.data());
      view.flip(left_slot, row, flip.data());
      for (int w = 0; w < words; ++w) left[size_t(row) * words + w] = data[w] ^ flip[w];
    }
    errors += set_errors(view, s, left);
  }
  return errors;
}

// the window at one instant, completed with the kb_supd writes reserved by then as they reach
// kb_wmem in the following cycles. Writes reserved later belong to results validated after the
// instant and are left out, so every correction is in the image whole or not at all.
class WindowImage {
 public:
  // leaving: slot of the set that leaves at the instant, or -1
  WindowImage(const WindowView& live, int leaving)
      : active_(live.active()),
        leaving_(leaving),
        ahead_(live.ahead),
        syndromes_(size_t(kSlots) * kb::kRows),
        data_(size_t(kSlots) * kb::kRows * kWords),
        flip_(size_t(kSlots) * kb::kRows * kWords) {
    for (int s = 0; s < kSlots; ++s) {
      complete_[s] = live.complete(s);
      for (int row = 0; row < kb::kRows; ++row) {
        syndromes_[index(s, row)] = live.syndrome(s, row);
        live.data(s, row, &data_[index(s, row) * kWords]);
        live.flip(s, row, &flip_[index(s, row) * kWords]);
      }
    }
    for (int lane = 0; lane < kLanes; ++lane) delta_reserved_[lane] = live.delta_reserved(lane);
    for (int bank = 0; bank < kBanks; ++bank) toggle_reserved_[bank] = live.toggle_reserved(bank);
  }

  // called once a cycle from the instant on, true once every reserved write is folded in. The
  // deltas for the leaving set are folded in although kb_wmem drops them, so that a correction
  // validated before the instant counts whole.
  bool fold(const WindowView& live) {
    for (int lane = 0; lane < kLanes; ++lane) {
      DeltaWrite write;
      if (((delta_reserved_[lane] >> age_) & 1) && live.delta_write(lane, &write) &&
          (write.current || (write.left && write.slot == leaving_)) && write.row < kb::kRows) {
        syndromes_[index(write.slot, write.row)] ^= write.delta;
        ++folded_;
      }
    }
    for (int bank = 0; bank < kBanks; ++bank) {
      ToggleWrite write;
      if (((toggle_reserved_[bank] >> age_) & 1) && live.toggle_write(bank, &write) &&
          write.row < kb::kRows && write.col < kb::kRows) {
        flip_[index(write.block_slot, write.row) * kWords + (write.col >> 6)] ^=
            uint64_t(1) << (write.col & 63);
        ++folded_;
      }
    }
    return ++age_ == ahead_;
  }

  uint64_t folded() const { return folded_; }

  WindowView view() const {
    WindowView v;
    v.leave = [] { return false; };
    v.active = [this] { return active_; };
    v.complete = [this](int s) { return complete_[s]; };
    v.syndrome = [this](int s, int row) { return syndromes_[index(s, row)]; };
    v.data = [this](int s, int row, uint64_t* bits) {
      std::copy_n(&data_[index(s, row) * kWords], kWords, bits);
    };
    v.flip = [this](int s, int row, uint64_t* bits) {
      std::copy_n(&flip_[index(s, row) * kWords], kWords, bits);
    };
    return v;
  }

 private:
  static constexpr int kSlots = 6;
  static constexpr int kBanks = 4 * kSlots;
  static constexpr int kWords = (kb::kRows + 63) / 64;

  static size_t index(int slot, int row) { return size_t(slot) * kb::kRows + row; }

  uint32_t active_;
  int leaving_;
  int ahead_;
  int age_ = 0;
  std::array<bool, kSlots> complete_{};
  std::vector<uint32_t> syndromes_;
  std::vector<uint64_t> data_;
  std::vector<uint64_t> flip_;
  std::array<uint32_t, kLanes> delta_reserved_{};
  std::array<uint32_t, kBanks> toggle_reserved_{};
  uint64_t folded_ = 0;
};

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
  // when every block of the window is complete, and compared once the writes reserved by
  // kb_supd at that instant have reached kb_wmem. The set that leaves is taken one cycle
  // earlier, in the cycle of the boundary, with its left half as retirement read it.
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
          image.reset(new WindowImage(*view, -1));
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
          leaving.reset(new WindowImage(*view, leaving_slot));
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
  r.note("kb_supd writes reserved at the boundaries and folded in: %llu",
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
