#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "kb_link.h"
#include "kb_regs.h"
#include "top_bench.h"
#include "window_view.h"

namespace top {

namespace {

constexpr int kResetCycles = 4;
constexpr uint64_t kPace = kb::kPaceLong;
constexpr uint64_t kInterval = kb::kPaceLong;
constexpr uint64_t kApplyBudget = 3 * kPace;
constexpr uint64_t kDelay = 5850;
const int64_t kLatency = int64_t(kb::first_word_latency(kb::WindowConfig()));
constexpr uint64_t kPriming = 3;
constexpr double kTargetBer = 4.0e-3;
constexpr uint64_t kStartLag = 16;
// a setting applied at a strobe (block start, interval start) acts from the next cycle
constexpr uint64_t kApplyLag = 1;
// row r of a block is read at T + 5850 + floor(19 r / 10) + K_READ
constexpr uint64_t kRowRead[2] = {19, 10};

const std::array<uint32_t, kCarriers> kAllEnabled = {KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE,
                                                     KB_RX_CFG_ENABLE, KB_RX_CFG_ENABLE};

struct Counters {
  uint32_t corr_ones = 0;
  uint32_t corr_zeros = 0;
  uint32_t uncorr = 0;
  uint32_t nonzero = 0;
  uint64_t slots = 0;
  uint32_t slots_min = 0;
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
  n.slots = b.read(KB_CARRIER_REG(c, KB_REG_SLOTS_LO));
  n.slots |= uint64_t(b.read(KB_CARRIER_REG(c, KB_REG_SLOTS_HI))) << 32;
  n.slots_min = b.read(KB_CARRIER_REG(c, KB_REG_SLOTS_MIN));
  n.blocks = b.read(KB_CARRIER_REG(c, KB_REG_BLOCKS));
  n.priming = b.read(KB_CARRIER_REG(c, KB_REG_PRIMING));
  n.client_drop = b.read(KB_CARRIER_REG(c, KB_REG_CLIENT_DROP));
  n.tx_underrun = b.read(KB_CARRIER_REG(c, KB_REG_TX_UNDERRUN));
  n.tx_justify = b.read(KB_CARRIER_REG(c, KB_REG_TX_JUSTIFY));
  n.lock_loss = b.read(KB_CARRIER_REG(c, KB_REG_LOCK_LOSS));
  return n;
}

std::string name(int c) { return "carrier " + std::to_string(c); }

void check_tally(Results& r, const Tally& tally, const std::string& what) {
  r.check(tally.count == 0, "%s (%llu violations, first %s)", what.c_str(),
          (unsigned long long)tally.count, tally.count ? tally.what.c_str() : "none");
}

uint32_t status(Bench& b, int c) { return b.read(KB_CARRIER_REG(c, KB_REG_STATUS)); }

bool clear_done(Bench& b, int c) {
  return b.run_until([&] { return !(status(b, c) & KB_STATUS_CLEARING); }, kApplyBudget,
                     "syndrome store clear done");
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
    if (rx_cfg[c] && !clear_done(b, c)) return false;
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

// looped back, a client at 100 Gb/s in and a client that is always ready out
void loop_carrier(Bench& b, int c, const ImpairConfig& impair, uint64_t seed) {
  b.line[c].reset(new LoopbackSource(impair));
  b.loopback[c] = true;
  SourceConfig rate;
  rate.mode = SourceConfig::kRate;
  b.source[c].configure(rate, seed + 1);
  b.sink[c].configure(SinkConfig(), seed + 2);
}

ImpairConfig target_channel(uint64_t seed) {
  ImpairConfig impair;
  impair.ber = kTargetBer;
  impair.seed = seed;
  return impair;
}

uint64_t predicted_lock(const ImpairConfig& impair) {
  Impairment probe(impair);
  return predict_lock([&](uint64_t k) { return probe.marker_errors(k); }, 0, 40);
}

std::vector<Word256> sent_words(const TxMonitor& t, uint64_t k) {
  return k < t.blocks_framed() ? t.block_words(k) : std::vector<Word256>();
}

// the block the lock rules name, or the nearest block that the design delivered instead
uint64_t first_delivered(Results& r, const RxMonitor& rx, size_t index, uint64_t expect,
                         const std::function<std::vector<Word256>(uint64_t)>& words,
                         const std::string& what) {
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
  r.check(found == expect, "%s: first delivered block is transmit block %llu (delivered %llu)",
          what.c_str(), (unsigned long long)expect, (unsigned long long)found);
  return found;
}

// marker word to first client word of each delivered block from index on
std::vector<int64_t> latencies(const RxMonitor& rx, Impairment* impair, size_t index,
                               uint64_t first_block, size_t count) {
  std::vector<int64_t> out;
  for (size_t j = index; j < rx.blocks().size() && j < index + count; ++j) {
    uint64_t marker = impair->marker_cycle(first_block + (j - index));
    uint64_t first = rx.blocks()[j].first_cycle;
    out.push_back(marker == kNever ? -1 : int64_t(first) - int64_t(marker));
  }
  return out;
}

std::string list(const std::vector<int64_t>& values) {
  std::string text;
  for (size_t i = 0; i < values.size() && i < 24; ++i) {
    text += (i ? " " : "") + std::to_string(values[i]);
  }
  return text;
}

bool check_latencies(Results& r, const std::vector<int64_t>& values, const std::string& what) {
  bool fixed = !values.empty();
  for (int64_t v : values) fixed &= v == kLatency;
  return r.check(fixed, "%s: %zu delivered blocks, each at the latency %lld (%s)", what.c_str(),
                 values.size(), (long long)kLatency, list(values).c_str());
}

// delivered blocks from index on against expected words
uint64_t check_blocks(Results& r, const RxMonitor& rx, size_t index, size_t count,
                      const std::function<std::vector<Word256>(size_t)>& expect,
                      const std::string& what) {
  uint64_t bad = 0;
  uint64_t bits = 0;
  uint64_t user = 0;
  uint64_t size = 0;
  size_t seen = 0;
  for (size_t j = 0; j < count && index + j < rx.blocks().size(); ++j, ++seen) {
    const RxBlock& got = rx.blocks()[index + j];
    std::vector<Word256> want = expect(j);
    uint64_t errors = bit_errors(got.words, want);
    bad += errors != 0;
    bits += errors;
    user += got.user;
    size += got.words.size() != want.size();
  }
  r.check(seen == count && bad == 0 && user == 0 && size == 0,
          "%s: %zu of %zu blocks delivered clean (%llu with %llu residual bits, %llu with a wrong "
          "word count, %llu with tuser)",
          what.c_str(), seen, count, (unsigned long long)bad, (unsigned long long)bits,
          (unsigned long long)size, (unsigned long long)user);
  return bad + user + size + (count - seen);
}

void check_tx(Results& r, const TxMonitor& t, uint64_t blocks, const std::string& what) {
  r.check(t.mismatch.count == 0 && t.sequence_errors() == 0 && t.blocks_checked() >= blocks,
          "%s: transmit line equals the model encoder over %llu blocks (%llu words differ, first "
          "%s, %llu sequence errors)",
          what.c_str(), (unsigned long long)t.blocks_checked(),
          (unsigned long long)t.mismatch.count, t.mismatch.count ? t.mismatch.what.c_str() : "none",
          (unsigned long long)t.sequence_errors());
  check_tally(r, t.pacing, what + ": every line word on its paced cycle");
  check_tally(r, t.justification, what + ": JUSTIFY exactly when fewer than 8 words wait");
}

// a snapshot in the middle of a delivered block, so that no block is counted on one side only
bool take_delivered(Bench& b, int c, size_t blocks, uint64_t budget, Counters* n,
                    size_t* delivered) {
  if (!b.run_until(
          [&] {
            return b.rx[c].blocks().size() >= blocks &&
                   b.rx[c].words_in_current() >= kb::kClientWords / 2;
          },
          budget, "delivered blocks before the snapshot")) {
    return false;
  }
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  *delivered = b.rx[c].blocks().size();
  *n = read_counters(b, c);
  return true;
}

// a looped-back carrier that nothing disturbed: clean blocks at the fixed latency, corrected-bit
// counters equal to the channel errors, no alarm count
void check_clean(Bench& b, Results& r, int c, uint64_t lock, const Counters& n,
                 size_t delivered, size_t at_least) {
  std::string what = name(c);
  auto sent = [&](uint64_t k) { return sent_words(b.tx[c], k); };
  uint64_t first = first_delivered(r, b.rx[c], 0, lock + kPriming, sent, what);
  check_blocks(r, b.rx[c], 0, delivered, [&](size_t j) { return sent(first + j); }, what);
  Impairment* im = b.line[c]->impairment();
  const Received e = im->errors(first, delivered);
  const uint64_t injected = e.injected;
  const uint64_t ones = e.ones;
  r.check(delivered >= at_least, "%s: %zu blocks delivered (at least %zu)", what.c_str(),
          delivered, at_least);
  r.check(n.corr_ones == ones && n.corr_zeros == injected - ones,
          "%s: CORR_ONES %u and CORR_ZEROS %u equal the errors received as 1 and as 0 (%llu, "
          "%llu)",
          what.c_str(), n.corr_ones, n.corr_zeros, (unsigned long long)ones,
          (unsigned long long)(injected - ones));
  r.check(n.nonzero == 0 && n.blocks == delivered && n.priming == kPriming,
          "%s: NONZERO %u, BLOCKS %u (expect %zu), PRIMING %u", what.c_str(), n.nonzero, n.blocks,
          delivered, n.priming);
  r.check(n.client_drop == 0 && n.lock_loss == 0 && n.tx_underrun == 0,
          "%s: CLIENT_DROP %u, LOCK_LOSS %u, TX_UNDERRUN %u all 0", what.c_str(), n.client_drop,
          n.lock_loss, n.tx_underrun);
  check_latencies(r, latencies(b.rx[c], im, 0, first, delivered), what);
  check_tx(r, b.tx[c], first + delivered, what);
}

// the carriers in the mask, after the case, each with a snapshot of its own
void check_others(Bench& b, Results& r, uint32_t carriers,
                  const std::array<uint64_t, kCarriers>& lock, size_t at_least) {
  std::array<Counters, kCarriers> n;
  std::array<size_t, kCarriers> delivered{};
  for (int c = 0; c < kCarriers; ++c) {
    if (((carriers >> c) & 1) &&
        !take_delivered(b, c, at_least, (at_least + 12) * kPace + kDelay, &n[c], &delivered[c])) {
      return;
    }
  }
  for (int c = 0; c < kCarriers; ++c) {
    if ((carriers >> c) & 1) check_clean(b, r, c, lock[c], n[c], delivered[c], at_least);
  }
}

void check_protocol(Bench& b, Results& r) {
  uint64_t axis = 0;
  for (int c = 0; c < kCarriers; ++c) axis += b.rx[c].protocol.count;
  r.check(axis == 0, "m_axis held while waiting for ready (%llu violations)",
          (unsigned long long)axis);
  r.check(b.apb.wait_states.count == 0, "APB transfers complete without wait states (%llu)",
          (unsigned long long)b.apb.wait_states.count);
}

// four looped-back carriers at the target rate, errors through the given number of delivered
// blocks
std::array<uint64_t, kCarriers> loop_all(Bench& b, uint64_t seed, size_t delivered) {
  std::array<uint64_t, kCarriers> lock{};
  for (int c = 0; c < kCarriers; ++c) {
    ImpairConfig impair = target_channel(seed + c);
    lock[c] = predicted_lock(impair);
    impair.error_last = lock[c] + kPriming + delivered - 1;
    loop_carrier(b, c, impair, seed + 10 * c);
  }
  return lock;
}

// the counts that kb_sched and kb_supd hand to kb_stat, and the irq line, in every cycle
class CountProbe {
 public:
  CountProbe(Bench& b, Results& r) : bench_(b) {
    std::string base = std::string(b.top()->name()) + ".kb_top.";
    slots_used_ = Signal(base + "u_sched.slots_used", &missing_);
    interval_start_ = Signal(base + "u_sched.interval_start", &missing_);
    interval_slots_ = Signal(base + "u_sched.interval_slots", &missing_);
    interval_active_ = Signal(base + "u_sched.interval_active", &missing_);
    rejected_ = Signal(base + "u_supd.rejected", &missing_);
    for (int c = 0; c < kCarriers; ++c) {
      std::string wmem = base + "g_carrier[" + std::to_string(c) + "].u_wmem.";
      leave_[c] = Signal(wmem + "win_leave", &missing_);
      epoch_[c] = Signal(wmem + "u_ctrl.epoch_reg", &missing_);
    }
    ok = r.check(missing_.empty(), "kb_sched, kb_supd and kb_wmem signals bound through VPI "
                 "(missing: %s)", missing_.empty() ? "none" : missing_.c_str());
    if (!ok) return;
    used_w_ = slots_used_.width() / kCarriers;
    count_w_ = interval_slots_.width() / kCarriers;
    rejected_w_ = rejected_.width() / kCarriers;
    b.probes.push_back([this](uint64_t cycle) { sample(cycle); });
  }

  struct Interval {
    uint64_t end = 0;
    uint32_t active = 0;
    std::array<uint64_t, kCarriers> slots{};
  };

  // totals through the given cycle, events of that cycle included
  uint64_t slots_through(int c, uint64_t cycle) const { return at(slots_, c, cycle); }
  uint64_t rejected_through(int c, uint64_t cycle) const { return at(rejected_sum_, c, cycle); }
  // fewest slots of a completed interval while active, ending in (from, to]
  uint64_t fewest(int c, uint64_t from, uint64_t to) const {
    uint64_t least = 0xFFFFFFFFull;
    for (const Interval& i : intervals) {
      if (i.end > from && i.end <= to && ((i.active >> c) & 1)) least = std::min(least, i.slots[c]);
    }
    return least;
  }
  uint64_t next_start(uint64_t cycle) const {
    uint64_t start = last_start;
    while (start < cycle) start += kInterval;
    return start;
  }

  bool ok = false;
  std::vector<Interval> intervals;
  uint64_t last_start = 0;
  std::array<std::vector<uint64_t>, kCarriers> leaves;
  std::array<std::vector<uint64_t>, kCarriers> flushes;
  std::vector<uint64_t> irq_rises;
  std::vector<uint64_t> irq_falls;

 private:
  static uint64_t at(const std::array<std::vector<uint64_t>, kCarriers>& sums, int c,
                     uint64_t cycle) {
    const std::vector<uint64_t>& v = sums[c];
    if (v.empty()) return 0;
    return cycle < v.size() ? v[cycle] : v.back();
  }

  void sample(uint64_t cycle) {
    Vkb_top* top = bench_.top();
    bool irq = top->irq;
    if (irq && !irq_) irq_rises.push_back(cycle);
    if (!irq && irq_) irq_falls.push_back(cycle);
    irq_ = irq;
    std::vector<uint64_t> used = slots_used_.read();
    std::vector<uint64_t> rejected = rejected_.read();
    for (int c = 0; c < kCarriers; ++c) {
      uint64_t slots = slots_[c].empty() ? 0 : slots_[c].back();
      uint64_t rejects = rejected_sum_[c].empty() ? 0 : rejected_sum_[c].back();
      if (top->rst_n) {
        slots += Signal::field(used, c * used_w_, used_w_);
        rejects += Signal::field(rejected, c * rejected_w_, rejected_w_);
      } else {
        slots = 0;
        rejects = 0;
      }
      slots_[c].resize(cycle, slots_[c].empty() ? 0 : slots_[c].back());
      rejected_sum_[c].resize(cycle, rejected_sum_[c].empty() ? 0 : rejected_sum_[c].back());
      slots_[c].push_back(slots);
      rejected_sum_[c].push_back(rejects);
      if (top->rst_n && leave_[c].value()) leaves[c].push_back(cycle);
      uint64_t epoch = epoch_[c].value();
      if (top->rst_n && epoch != epoch_last_[c] && cycle) flushes[c].push_back(cycle);
      epoch_last_[c] = epoch;
    }
    if (top->rst_n && interval_start_.value()) {
      std::vector<uint64_t> counts = interval_slots_.read();
      Interval i;
      i.end = cycle;
      i.active = uint32_t(interval_active_.value());
      for (int c = 0; c < kCarriers; ++c) {
        i.slots[c] = Signal::field(counts, c * count_w_, count_w_);
      }
      intervals.push_back(i);
      last_start = cycle;
    }
  }

  Bench& bench_;
  std::string missing_;
  Signal slots_used_;
  Signal interval_start_;
  Signal interval_slots_;
  Signal interval_active_;
  Signal rejected_;
  std::array<Signal, kCarriers> leave_;
  std::array<Signal, kCarriers> epoch_;
  std::array<uint64_t, kCarriers> epoch_last_{};
  std::array<std::vector<uint64_t>, kCarriers> slots_;
  std::array<std::vector<uint64_t>, kCarriers> rejected_sum_;
  int used_w_ = 1;
  int count_w_ = 1;
  int rejected_w_ = 1;
  bool irq_ = false;
};

// a snapshot taken in the given cycle: the write starts two cycles before it
void snapshot_at(Bench& b, uint64_t cycle, uint32_t ctrl) {
  b.run_until([&] { return b.cycle() + 2 >= cycle; }, cycle + 4 - b.cycle(), "snapshot cycle");
  b.write(KB_REG_CTRL, ctrl);
}

uint64_t block_start(const TxMonitor& t, uint64_t k) {
  return t.first_cycle() - kLineDelay + kb::Pacing::block_start(k);
}

size_t first_block_after(const RxMonitor& rx, uint64_t cycle) {
  size_t index = 0;
  while (index < rx.blocks().size() && rx.blocks()[index].first_cycle < cycle) ++index;
  return index;
}

// a delivered block whose middle words were dropped: the words kept are a prefix and a suffix of
// the block in order
struct Gap {
  bool ok = false;
  size_t at = 0;
  size_t dropped = 0;
  std::string runs;
};

// the words of a block that were kept, as runs of word numbers
std::string kept_runs(const RxBlock& got, const std::vector<Word256>& want) {
  std::map<uint64_t, size_t> index;
  for (size_t i = 0; i < want.size(); ++i) index[want[i].w[0]] = i;
  std::string text;
  int64_t start = -2;
  int64_t last = -2;
  auto close = [&] {
    if (start < 0) return;
    text += (text.empty() ? "" : ", ") + std::to_string(start) + "-" + std::to_string(last);
  };
  for (const Word256& w : got.words) {
    auto found = index.find(w.w[0]);
    int64_t i = found == index.end() ? -1 : int64_t(found->second);
    if (i >= 0 && i == last + 1) {
      last = i;
      continue;
    }
    close();
    start = i;
    last = i;
    if (i < 0) text += (text.empty() ? "" : ", ") + std::string("foreign");
  }
  close();
  return text;
}

Gap find_gap(const RxBlock& got, const std::vector<Word256>& want) {
  Gap g;
  if (got.words.size() > want.size() || got.words.empty()) return g;
  g.dropped = want.size() - got.words.size();
  while (g.at < got.words.size() && got.words[g.at] == want[g.at]) ++g.at;
  g.ok = true;
  for (size_t i = g.at; i < got.words.size(); ++i) g.ok &= got.words[i] == want[i + g.dropped];
  g.runs = kept_runs(got, want);
  return g;
}

}  // namespace

// client backpressure on carrier 1 below and beyond its programmed BP_LIMIT
void test_bp_limit(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2101;
  const int held = 1;
  const uint32_t limit = 300;
  const uint64_t short_stall = 250;
  const uint64_t long_stall = 600;
  const size_t delivered = 16;
  Bench b(context, &r, seed, 60000);
  std::array<uint64_t, kCarriers> lock = loop_all(b, seed, delivered);
  CountProbe probe(b, r);
  if (!probe.ok) return;

  // consecutive cycles of m_axis_tvalid without m_axis_tready on the held carrier
  uint64_t waiting = 0;
  uint64_t longest = 0;
  std::vector<uint64_t> wait_first;
  Vkb_top* top = b.top();
  b.probes.push_back([&, top](uint64_t cycle) {
    bool valid = (top->m_axis_tvalid >> held) & 1;
    bool ready = (top->m_axis_tready >> held) & 1;
    if (valid && !ready) {
      if (!waiting++) wait_first.push_back(cycle);
      longest = std::max(longest, waiting);
    } else {
      waiting = 0;
    }
  });

  b.reset(kResetCycles);
  b.write(KB_REG_IRQ_ENABLE, KB_ALARM_BIT(held, KB_ALARM_BACKPRESSURE));
  b.write(KB_CARRIER_REG(held, KB_REG_BP_LIMIT), limit);
  uint32_t pending = b.read(KB_CARRIER_REG(held, KB_REG_PENDING));
  if (!bring_up(b, kAllEnabled, 0xF)) return;
  r.check((pending & KB_PENDING_BP_LIMIT) && !b.read(KB_CARRIER_REG(held, KB_REG_PENDING)) &&
              b.read(KB_CARRIER_REG(held, KB_REG_BP_LIMIT)) == limit,
          "BP_LIMIT %u pending after the write and applied with RX_CFG", limit);
  RxMonitor& rx = b.rx[held];

  // a stall shorter than the limit drops words but raises no BACKPRESSURE
  if (!b.run_until([&] { return rx.blocks().size() >= 2 && rx.words_in_current() >= 300; },
                   (lock[held] + kPriming + 4) * kPace + kDelay, "third delivered block")) {
    return;
  }
  const size_t short_block = rx.blocks().size();
  const uint64_t short_from = b.cycle();
  b.sink[held].hold(short_from, short_from + short_stall);
  b.run(short_stall / 2);
  uint32_t alarm_short = b.read(KB_REG_ALARM);
  b.run_until([&] { return b.cycle() >= short_from + short_stall + 50; }, short_stall + 60,
              "end of the short stall");
  uint32_t irq_short = b.read(KB_REG_IRQ_STATUS);
  const uint64_t longest_short = longest;
  r.check(!(alarm_short & KB_ALARM_BIT(held, KB_ALARM_BACKPRESSURE)) &&
              !(irq_short & KB_ALARM_BIT(held, KB_ALARM_BACKPRESSURE)) &&
              (irq_short & KB_ALARM_BIT(held, KB_ALARM_DROP)) && probe.irq_rises.empty(),
          "stall of %llu cycles (valid waited at most %llu, limit %u): no BACKPRESSURE, DROP set, "
          "irq low (ALARM 0x%08x, IRQ_STATUS 0x%08x)",
          (unsigned long long)short_stall, (unsigned long long)longest_short, limit, alarm_short,
          irq_short);

  // a stall beyond the limit
  if (!b.run_until([&] { return rx.blocks().size() >= 6 && rx.words_in_current() >= 50; },
                   6 * kPace, "seventh delivered block")) {
    return;
  }
  const size_t long_block = rx.blocks().size();
  const uint64_t long_from = b.cycle();
  const size_t waits_before = wait_first.size();
  b.sink[held].hold(long_from, long_from + long_stall);
  b.run(limit - 100);
  uint32_t alarm_before = b.read(KB_REG_ALARM);
  b.run_until([&] { return b.cycle() >= long_from + limit + 60; }, limit + 80, "past the limit");
  uint32_t alarm_during = b.read(KB_REG_ALARM);
  b.run_until([&] { return b.cycle() >= long_from + long_stall + 60; }, long_stall,
              "end of the long stall");
  uint32_t alarm_after = b.read(KB_REG_ALARM);
  uint32_t irq_long = b.read(KB_REG_IRQ_STATUS);
  bool irq_high = top->irq;
  uint64_t valid_from = wait_first.size() > waits_before ? wait_first[waits_before] : kNever;
  uint64_t rise = probe.irq_rises.empty() ? kNever : probe.irq_rises.front();
  r.check(valid_from != kNever && rise != kNever && rise > valid_from + limit - 1,
          "BACKPRESSURE raises irq %lld cycles after valid has waited %u cycles (valid waiting "
          "from cycle %llu, irq at %llu)",
          (long long)(rise - (valid_from + limit)), limit, (unsigned long long)valid_from,
          (unsigned long long)rise);
  const uint32_t bp = KB_ALARM_BIT(held, KB_ALARM_BACKPRESSURE);
  r.check(!(alarm_before & bp) && (alarm_during & bp) && !(alarm_after & bp),
          "ALARM.BACKPRESSURE clear before the limit, set past it, clear after the client "
          "returns (0x%08x 0x%08x 0x%08x)",
          alarm_before, alarm_during, alarm_after);
  r.check((irq_long & bp) && (irq_long & KB_ALARM_BIT(held, KB_ALARM_DROP)) && irq_high,
          "IRQ_STATUS keeps BACKPRESSURE and DROP and irq stays high (0x%08x)", irq_long);
  r.check(!(irq_long & (KB_ALARM_BIT(held, KB_ALARM_LOL) | KB_ALARM_BIT(held, KB_ALARM_RATE) |
                        KB_ALARM_BIT(held, KB_ALARM_LINE_STOP))),
          "the line of carrier 1 never stalls: no LOL, RATE or LINE_STOP (0x%08x)", irq_long);
  b.write(KB_REG_IRQ_STATUS, bp);
  b.run(2);
  r.check(!top->irq, "irq low after BACKPRESSURE is written with 1");

  // every word either delivered in order or dropped and counted
  Counters n;
  size_t count = 0;
  if (!take_delivered(b, held, delivered, (delivered + 12) * kPace, &n, &count)) return;
  auto sent = [&](uint64_t k) { return sent_words(b.tx[held], k); };
  uint64_t first = first_delivered(r, rx, 0, lock[held] + kPriming, sent, name(held));
  size_t total = 0;
  for (size_t j : {short_block, long_block}) {
    Gap g = find_gap(rx.blocks()[j], sent(first + j));
    r.check(g.ok && g.dropped > 0 && !rx.blocks()[j].user,
            "delivered block %zu: %zu words kept as one prefix and one suffix in order, %zu "
            "dropped between (words kept: %s)",
            j, rx.blocks()[j].words.size(), g.dropped, g.runs.c_str());
    total += g.dropped;
  }
  r.check(n.client_drop == total, "CLIENT_DROP %u equals the words missing on the client port (%zu)",
          n.client_drop, total);
  size_t clean = 0;
  for (size_t j = 0; j < count; ++j) {
    if (j == short_block || j == long_block) continue;
    clean += bit_errors(rx.blocks()[j].words, sent(first + j)) == 0 && !rx.blocks()[j].user;
  }
  r.check(clean == count - 2, "carrier 1: the other %zu delivered blocks clean (%zu)", count - 2,
          clean);
  Impairment* im = b.line[held]->impairment();
  const Received e = im->errors(first, count);
  const uint64_t injected = e.injected;
  const uint64_t ones = e.ones;
  r.check(n.corr_ones == ones && n.corr_zeros == injected - ones && n.blocks == count &&
              n.lock_loss == 0 && n.nonzero == 0,
          "carrier 1: CORR_ONES %u CORR_ZEROS %u (expect %llu %llu), BLOCKS %u (expect %zu), "
          "LOCK_LOSS %u, NONZERO %u",
          n.corr_ones, n.corr_zeros, (unsigned long long)ones,
          (unsigned long long)(injected - ones), n.blocks, count, n.lock_loss, n.nonzero);

  // fixed latency before the first stall, and again once the buffer has drained
  std::vector<int64_t> lat = latencies(rx, im, 0, first, count);
  std::vector<int64_t> before(lat.begin(), lat.begin() + short_block + 1);
  check_latencies(r, before, "carrier 1 up to the first stall");
  size_t settled = long_block + 1;
  while (settled < lat.size() && lat[settled] != kLatency) ++settled;
  std::vector<int64_t> after(lat.begin() + std::min(settled, lat.size()), lat.end());
  r.check(settled <= long_block + 4 && !after.empty(),
          "carrier 1: latency back to %lld at delivered block %zu, %zu after the long stall (%s)",
          (long long)kLatency, settled, settled - long_block,
          list(std::vector<int64_t>(lat.begin() + long_block, lat.end())).c_str());
  check_latencies(r, after, "carrier 1 after the buffer drained");
  check_tx(r, b.tx[held], first + count, name(held));
  check_others(b, r, 0xF & ~(1u << held), lock, delivered);
  check_protocol(b, r);
}

// the client of carrier 2 stops across a transmit block start
void test_tx_underrun(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2201;
  const int starved = 2;
  const uint64_t gap = 300;
  const size_t delivered = 16;
  Bench b(context, &r, seed, 60000);
  std::array<uint64_t, kCarriers> lock = loop_all(b, seed, delivered);
  b.reset(kResetCycles);
  b.write(KB_REG_IRQ_ENABLE, KB_ALARM_BIT(starved, KB_ALARM_UNDERRUN));
  if (!bring_up(b, kAllEnabled, 0xF)) return;
  RxMonitor& rx = b.rx[starved];
  TxMonitor& tx = b.tx[starved];
  if (!b.run_until([&] { return rx.blocks().size() >= 2; },
                   (lock[starved] + kPriming + 4) * kPace + kDelay, "two delivered blocks")) {
    return;
  }

  // the gap is centred on a block start, so that block starts with an empty FIFO
  uint64_t k = 0;
  while (block_start(tx, k) < b.cycle() + gap) ++k;
  const uint64_t start = block_start(tx, k);
  b.run_until([&] { return b.cycle() >= start - gap / 2; }, 2 * kPace, "gap start");
  const uint64_t gap_from = b.cycle();
  b.source[starved].configure(SourceConfig(), seed + 90);
  b.run(gap);
  bool irq = b.top()->irq;
  SourceConfig full;
  full.mode = SourceConfig::kFull;
  b.source[starved].configure(full, seed + 91);
  r.note("client of carrier 2 stops from cycle %llu to %llu, block %llu starts at %llu",
         (unsigned long long)gap_from, (unsigned long long)(gap_from + gap),
         (unsigned long long)k, (unsigned long long)start);
  r.check(irq, "UNDERRUN raises irq during the gap");
  r.check(tx.mismatch.count == 0 || tx.mismatch.first >= gap_from,
          "transmit line equals the model up to the gap (first difference at cycle %lld)",
          tx.mismatch.count ? (long long)tx.mismatch.first : -1ll);

  // delivered stream: the accepted words in order with fill words between
  Counters n;
  size_t count = 0;
  const size_t need = size_t(k - lock[starved] - kPriming + 2);
  if (!take_delivered(b, starved, std::max(need, delivered), (need + delivered + 12) * kPace,
                      &n, &count)) {
    return;
  }
  uint32_t irq_status = b.read(KB_REG_IRQ_STATUS);
  auto sent = [&](uint64_t j) { return sent_words(tx, j); };
  uint64_t first = first_delivered(r, rx, 0, lock[starved] + kPriming, sent, name(starved));
  size_t index = 0;
  for (uint64_t j = 0; j < first; ++j) index += tx.block_words(j).size();
  const std::vector<Word256>& accepted = tx.accepted_words();
  uint64_t fill = 0;
  uint64_t foreign = 0;
  uint64_t runs = 0;
  bool last_fill = false;
  std::vector<size_t> sizes;
  for (size_t j = 0; j < count; ++j) {
    sizes.push_back(rx.blocks()[j].words.size());
    for (const Word256& w : rx.blocks()[j].words) {
      if (index < accepted.size() && w == accepted[index]) {
        ++index;
        last_fill = false;
      } else if (w == Word256()) {
        ++fill;
        runs += !last_fill;
        last_fill = true;
      } else {
        ++foreign;
      }
    }
  }
  r.check(foreign == 0 && fill > 0,
          "carrier 2: every delivered word is the next accepted word or a fill word (%llu fill "
          "words in %llu runs, %llu others)",
          (unsigned long long)fill, (unsigned long long)runs, (unsigned long long)foreign);
  r.check(n.tx_underrun == fill, "TX_UNDERRUN %u equals the fill words delivered (%llu)",
          n.tx_underrun, (unsigned long long)fill);
  const size_t gap_block = size_t(k - first);
  r.check(gap_block < sizes.size() && sizes[gap_block] == kb::kClientWords - 1,
          "block %llu, started with an empty FIFO, is justified (%zu words delivered)",
          (unsigned long long)k, gap_block < sizes.size() ? sizes[gap_block] : 0);
  r.check(n.tx_justify == tx.justified(),
          "TX_JUSTIFY %u equals the justified headers sent (%llu)", n.tx_justify,
          (unsigned long long)tx.justified());
  r.check(irq_status & KB_ALARM_BIT(starved, KB_ALARM_UNDERRUN),
          "IRQ_STATUS holds UNDERRUN of carrier 2 (0x%08x)", irq_status);

  // the receive side of carrier 2 sees an ordinary line
  Impairment* im = b.line[starved]->impairment();
  const Received e = im->errors(first, count);
  const uint64_t injected = e.injected;
  const uint64_t ones = e.ones;
  r.check(n.corr_ones == ones && n.corr_zeros == injected - ones && n.blocks == count &&
              n.lock_loss == 0 && n.client_drop == 0,
          "carrier 2: CORR_ONES %u CORR_ZEROS %u (expect %llu %llu), BLOCKS %u (expect %zu), "
          "LOCK_LOSS %u, CLIENT_DROP %u",
          n.corr_ones, n.corr_zeros, (unsigned long long)ones,
          (unsigned long long)(injected - ones), n.blocks, count, n.lock_loss, n.client_drop);
  check_latencies(r, latencies(rx, im, 0, first, count), name(starved));
  check_others(b, r, 0xF & ~(1u << starved), lock, delivered);
  check_protocol(b, r);
}

// a 4 x 4 stall on carrier 0 drives UNCORR through IRQ_STATUS, IRQ_ENABLE and irq
void test_uncorr_irq(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2301;
  const int stalled = 0;
  const uint64_t i = 4;
  const int rows[4] = {100, 117, 300, 455};
  const int left[2] = {40, 201};
  const int right[2] = {250, 389};
  const size_t delivered = 14;
  ImpairConfig impair;
  impair.seed = seed;
  impair.offset = 1000;
  Impairment look(impair);
  const uint64_t lock0 = predict_lock([&](uint64_t k) { return look.marker_errors(k); }, 0, 20);
  impair.inject = [=](uint64_t k, kb::Block* m) {
    for (int row : rows) {
      if (k == lock0 + i) {
        for (int e : left) m->flip(e, row);
      }
      if (k == lock0 + i + 1) {
        for (int g : right) m->flip(row, g);
      }
    }
  };

  // the model gives the codewords left nonzero per set and the rejected decodes
  kb::LinkConfig link;
  link.lock = lock0;
  link.delivered = 10;
  link.inject = impair.inject;
  kb::LinkResult model = kb::run_link(view_code(), link);
  std::array<uint64_t, 16> nonzero_after{};
  for (const kb::SetLeave& leave : model.stats.leaves) {
    for (uint64_t s = leave.set; s < nonzero_after.size(); ++s) {
      nonzero_after[s] += leave.set >= 4 ? leave.nonzero : 0;
    }
  }
  r.note("model: nonzero after sets 4, 5 and 6 leave: %llu %llu %llu, %llu rejected decodes",
         (unsigned long long)nonzero_after[4], (unsigned long long)nonzero_after[5],
         (unsigned long long)nonzero_after[6], (unsigned long long)model.stats.rejected);

  Bench b(context, &r, seed, 60000);
  std::array<uint64_t, kCarriers> lock = loop_all(b, seed, delivered);
  b.sink[stalled].configure(SinkConfig(), seed + 5);
  CountProbe probe(b, r);
  if (!probe.ok) return;
  b.reset(kResetCycles);
  if (!bring_up(b, kAllEnabled, 0xE)) return;
  auto* source = new CodedSource(impair, seed + 1, b.cycle() + kStartLag, nullptr);
  b.line[stalled].reset(source);
  b.loopback[stalled] = false;
  lock[stalled] = lock0;
  Vkb_top* top = b.top();
  const uint32_t uncorr = KB_ALARM_BIT(stalled, KB_ALARM_UNCORR);
  std::vector<uint64_t>& leaves = probe.leaves[stalled];

  // set 4 leaves when set 9 becomes active, with IRQ_ENABLE still clear
  if (!b.run_until([&] { return leaves.size() >= 8; }, (lock0 + 12) * kPace, "set 8 active")) {
    return;
  }
  b.run(100);
  uint32_t early = b.read(KB_REG_IRQ_STATUS);
  if (!b.run_until([&] { return leaves.size() >= 9; }, 2 * kPace, "set 9 active")) return;
  b.run(200);
  uint32_t set_status = b.read(KB_REG_IRQ_STATUS);
  bool irq_masked = top->irq;
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  uint32_t nonzero = b.read(KB_CARRIER_REG(stalled, KB_REG_NONZERO));
  uint32_t rejected = b.read(KB_CARRIER_REG(stalled, KB_REG_UNCORR));
  r.check(!(early & uncorr) && (set_status & uncorr) && !irq_masked && probe.irq_rises.empty(),
          "UNCORR of carrier 0 set when set 4 leaves, not before, irq low while not enabled "
          "(IRQ_STATUS 0x%08x then 0x%08x)",
          early, set_status);
  r.check(nonzero == nonzero_after[4] && rejected == model.stats.rejected,
          "after set 4 leaves: NONZERO %u (model %llu), UNCORR %u (model %llu)", nonzero,
          (unsigned long long)nonzero_after[4], rejected,
          (unsigned long long)model.stats.rejected);

  // enable, clear other bits, clear the bit itself
  b.write(KB_REG_IRQ_ENABLE, uncorr);
  b.run(1);
  bool enabled_irq = top->irq;
  b.write(KB_REG_IRQ_STATUS, ~uncorr);
  b.run(1);
  uint32_t only = b.read(KB_REG_IRQ_STATUS);
  bool still = top->irq;
  b.write(KB_REG_IRQ_STATUS, uncorr);
  b.run(1);
  uint32_t cleared = b.read(KB_REG_IRQ_STATUS);
  bool low = !top->irq;
  r.check(enabled_irq && still && only == uncorr && !(cleared & uncorr) && low,
          "irq follows IRQ_ENABLE, a W1C of the other bits keeps UNCORR (0x%08x), a W1C of UNCORR "
          "clears it and irq (0x%08x)",
          only, cleared);

  // set 5 leaves with UNCORR enabled
  const size_t rises = probe.irq_rises.size();
  if (!b.run_until([&] { return leaves.size() >= 10; }, 2 * kPace, "set 10 active")) return;
  const uint64_t leave5 = leaves[9];
  b.run(200);
  uint64_t rise = probe.irq_rises.size() > rises ? probe.irq_rises[rises] : kNever;
  r.check(rise != kNever && rise >= leave5,
          "set 5 leaves at cycle %llu and irq rises %lld cycles later", (unsigned long long)leave5,
          rise == kNever ? -1ll : (long long)(rise - leave5));
  b.write(KB_REG_IRQ_ENABLE, 0);
  b.run(1);
  bool masked = !top->irq;
  uint32_t kept = b.read(KB_REG_IRQ_STATUS);
  b.write(KB_REG_IRQ_ENABLE, uncorr);
  b.run(1);
  bool again = top->irq;
  r.check(masked && (kept & uncorr) && again,
          "IRQ_ENABLE cleared drops irq and keeps IRQ_STATUS (0x%08x), set again raises irq", kept);
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  nonzero = b.read(KB_CARRIER_REG(stalled, KB_REG_NONZERO));
  r.check(nonzero == nonzero_after[5], "after set 5 leaves: NONZERO %u (model %llu)", nonzero,
          (unsigned long long)nonzero_after[5]);
  b.write(KB_REG_IRQ_STATUS, uncorr);

  // set 6 leaves: the last two codewords of the stall
  if (!b.run_until([&] { return leaves.size() >= 11; }, 2 * kPace, "set 11 active")) return;
  b.run(200);
  uint32_t last = b.read(KB_REG_IRQ_STATUS);
  r.check((last & uncorr) && top->irq, "set 6 leaves: UNCORR set again (0x%08x) and irq high",
          last);

  // the stall blocks stay as received, every other block is clean
  const size_t count = 8;
  if (!b.run_until(
          [&] {
            return b.rx[stalled].blocks().size() >= count &&
                   b.rx[stalled].words_in_current() >= kb::kClientWords / 2;
          },
          6 * kPace, "eight delivered blocks on carrier 0")) {
    return;
  }
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters n = read_counters(b, stalled);
  Impairment* im = source->impairment();
  uint64_t first = first_delivered(r, b.rx[stalled], 0, lock0 + kPriming,
                                   [&](uint64_t k) { return source->words(k); }, name(stalled));
  check_blocks(
      r, b.rx[stalled], 0, count,
      [&](size_t j) {
        uint64_t k = first + j;
        kb::Block received = source->block(k);
        const kb::Block& m = im->mask(k);
        for (int row = 0; row < kb::kRows; ++row) {
          for (int w = 0; w < received.words(); ++w) received.row(row)[w] ^= m.row(row)[w];
        }
        return kb::block_client_words(received);
      },
      "carrier 0, stall blocks as received");
  r.check(n.nonzero == nonzero_after[6] && n.nonzero == 8 && n.uncorr == model.stats.rejected &&
              n.corr_ones == 0 && n.corr_zeros == 0,
          "carrier 0: NONZERO %u (model %llu), UNCORR %u (model %llu), nothing corrected (%u %u)",
          n.nonzero, (unsigned long long)nonzero_after[6], n.uncorr,
          (unsigned long long)model.stats.rejected, n.corr_ones, n.corr_zeros);
  check_latencies(r, latencies(b.rx[stalled], im, 0, first, count), name(stalled));
  check_others(b, r, 0xE, lock, delivered);
  check_protocol(b, r);
}

// snapshots of every counter of every carrier in chosen cycles, with and without SNAP_CLEAR
void test_snapshot(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2401;
  const size_t delivered = 14;
  // channel errors in rows 0 to 399 only, so no counted correction retires near a snapshot
  const int error_rows = 400;
  Bench b(context, &r, seed, 60000);
  std::array<uint64_t, kCarriers> lock{};
  for (int c = 0; c < kCarriers; ++c) {
    ImpairConfig impair = target_channel(seed + c);
    impair.inject = [](uint64_t, kb::Block* m) {
      for (int row = error_rows; row < kb::kRows; ++row) {
        for (int w = 0; w < m->words(); ++w) m->row(row)[w] = 0;
      }
    };
    lock[c] = predicted_lock(impair);
    loop_carrier(b, c, impair, seed + 10 * c);
  }
  CountProbe probe(b, r);
  if (!probe.ok) return;
  b.reset(kResetCycles);
  if (!bring_up(b, kAllEnabled, 0xF)) return;

  // the counts the model gives for (from, to]: corrections of rows read by then, blocks whose
  // last row was read, justified headers whose last word left the cycle before
  auto expect = [&](int c, uint64_t from, uint64_t to) {
    Counters n;
    Impairment* im = b.line[c]->impairment();
    const uint64_t first = lock[c] + kPriming;
    const uint64_t rows_done = kDelay + (kRowRead[0] * (error_rows - 1)) / kRowRead[1] + 60;
    const uint64_t block_done = kDelay + (kRowRead[0] * (kb::kRows - 1)) / kRowRead[1] + 60;
    for (uint64_t k = lock[c]; k < lock[c] + 60; ++k) {
      uint64_t marker = im->marker_cycle(k);
      if (marker == kNever) break;
      bool rows_in = marker + rows_done > from && marker + rows_done <= to;
      bool block_in = marker + block_done > from && marker + block_done <= to;
      if (k >= first && rows_in) {
        n.corr_ones += im->ones(k);
        n.corr_zeros += im->injected(k) - im->ones(k);
      }
      if (block_in) (k >= first ? n.blocks : n.priming) += 1;
    }
    const TxMonitor& t = b.tx[c];
    const std::vector<uint32_t>& headers = t.header_values();
    for (size_t k = 0; k < headers.size(); ++k) {
      uint64_t word = (k * kBlockBits + kb::kMarkerWidth + kb::kHeaderWidth - 1) / kb::kLineWidth;
      uint64_t counted = t.line_cycles()[word] + 1;
      if (((headers[k] >> kb::kJustifyBit) & 1) && counted > from && counted <= to) {
        ++n.tx_justify;
      }
    }
    n.slots = probe.slots_through(c, to) - probe.slots_through(c, from);
    n.uncorr = uint32_t(probe.rejected_through(c, to) - probe.rejected_through(c, from));
    n.slots_min = uint32_t(probe.fewest(c, from, to));
    return n;
  };

  // snapshot cycles in the row 450 to 490 span of a delivered block of carrier 0, away from an
  // interval start
  auto quiet_cycle = [&](size_t block) {
    Impairment* im = b.line[0]->impairment();
    const uint64_t k = lock[0] + kPriming + block;
    b.run_until([&] { return im->marker_cycle(k) != kNever; }, (k + 4) * kPace, "marker");
    uint64_t marker = im->marker_cycle(k);
    uint64_t at = marker + kDelay + (kRowRead[0] * 470) / kRowRead[1];
    while (probe.next_start(at - 12) <= at + 12) at -= 25;
    return at;
  };
  auto compare = [&](const char* what, uint64_t from, uint64_t to) {
    for (int c = 0; c < kCarriers; ++c) {
      Counters n = read_counters(b, c);
      Counters e = expect(c, from, to);
      r.check(n.corr_ones == e.corr_ones && n.corr_zeros == e.corr_zeros && n.blocks == e.blocks &&
                  n.priming == e.priming && n.tx_justify == e.tx_justify,
              "%s, carrier %d: CORR_ONES %u CORR_ZEROS %u BLOCKS %u PRIMING %u TX_JUSTIFY %u "
              "(model %u %u %u %u %u)",
              what, c, n.corr_ones, n.corr_zeros, n.blocks, n.priming, n.tx_justify, e.corr_ones,
              e.corr_zeros, e.blocks, e.priming, e.tx_justify);
      r.check(n.slots == e.slots && n.uncorr == e.uncorr && n.slots_min == e.slots_min,
              "%s, carrier %d: SLOTS %llu UNCORR %u SLOTS_MIN %u (increments to kb_stat %llu %u, "
              "fewest %u)",
              what, c, (unsigned long long)n.slots, n.uncorr, n.slots_min,
              (unsigned long long)e.slots, e.uncorr, e.slots_min);
      r.check(n.nonzero == 0 && n.client_drop == 0 && n.tx_underrun == 0 && n.lock_loss == 0,
              "%s, carrier %d: NONZERO %u CLIENT_DROP %u TX_UNDERRUN %u LOCK_LOSS %u all 0", what,
              c, n.nonzero, n.client_drop, n.tx_underrun, n.lock_loss);
    }
  };

  const uint64_t s1 = quiet_cycle(4);
  snapshot_at(b, s1, KB_CTRL_SNAP);
  r.check(b.read(KB_REG_CTRL) == 0, "CTRL reads 0 after a snapshot without SNAP_CLEAR");
  compare("snapshot 1", 0, s1);
  const uint64_t s2 = quiet_cycle(7);
  snapshot_at(b, s2, KB_CTRL_SNAP | KB_CTRL_SNAP_CLEAR);
  uint32_t ctrl = b.read(KB_REG_CTRL);
  r.check(ctrl == KB_CTRL_SNAP_CLEAR, "CTRL reads 0x%x after SNAP with SNAP_CLEAR (expect 0x%x)",
          ctrl, KB_CTRL_SNAP_CLEAR);
  compare("snapshot 2 with SNAP_CLEAR", 0, s2);
  const uint64_t s3 = quiet_cycle(10);
  snapshot_at(b, s3, KB_CTRL_SNAP);
  compare("snapshot 3 after the clear", s2, s3);
  const uint64_t s4 = quiet_cycle(12);
  snapshot_at(b, s4, KB_CTRL_SNAP);
  compare("snapshot 4, no clear at snapshot 3", s2, s4);
  r.note("snapshots at cycles %llu, %llu, %llu and %llu", (unsigned long long)s1,
         (unsigned long long)s2, (unsigned long long)s3, (unsigned long long)s4);

  // the same run delivers clean at the fixed latency
  for (int c = 0; c < kCarriers; ++c) {
    std::string what = name(c);
    auto sent = [&](uint64_t k) { return sent_words(b.tx[c], k); };
    uint64_t first = first_delivered(r, b.rx[c], 0, lock[c] + kPriming, sent, what);
    size_t count = std::min(b.rx[c].blocks().size(), delivered);
    check_blocks(r, b.rx[c], 0, count, [&](size_t j) { return sent(first + j); }, what);
    check_latencies(r, latencies(b.rx[c], b.line[c]->impairment(), 0, first, count), what);
    check_tx(r, b.tx[c], first + count, what);
  }
  check_protocol(b, r);
}

// carrier 3 disables its transmitter in service and enables it again
void test_tx_disable(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2501;
  const int moved = 3;
  const size_t delivered = 20;
  const size_t after = 3;
  Bench b(context, &r, seed, 70000);
  std::array<uint64_t, kCarriers> lock = loop_all(b, seed, delivered);
  {
    // errors end two delivered blocks after lock on the carrier that stops
    ImpairConfig impair = target_channel(seed + moved);
    impair.error_last = lock[moved] + kPriming + 1;
    loop_carrier(b, moved, impair, seed + 10 * moved);
  }
  CountProbe probe(b, r);
  if (!probe.ok) return;
  Vkb_top* top = b.top();
  b.reset(kResetCycles);
  if (!bring_up(b, kAllEnabled, 0xF)) return;
  RxMonitor& rx = b.rx[moved];
  TxMonitor& tx = b.tx[moved];
  if (!b.run_until([&] { return rx.blocks().size() >= 3 && rx.words_in_current() >= 200; },
                   (lock[moved] + kPriming + 5) * kPace + kDelay, "three delivered blocks")) {
    return;
  }

  // the disable applies in the cycle after the next transmit block start
  b.write(KB_CARRIER_REG(moved, KB_REG_TX_CFG), 0);
  const uint64_t written = b.cycle();
  uint64_t k = 0;
  while (block_start(tx, k) < written) ++k;
  const uint64_t start = block_start(tx, k);
  const uint64_t off = start + 1;
  uint32_t pending = b.read(KB_CARRIER_REG(moved, KB_REG_PENDING));
  uint64_t ready_late = 0;
  uint64_t line_late = 0;
  uint64_t quiet_until = kNever;
  uint64_t ready_again = kNever;
  b.probes.push_back([&, top](uint64_t cycle) {
    if (cycle < off) return;
    bool ready = (top->s_axis_tready >> moved) & 1;
    if (cycle >= quiet_until) {
      if (ready && ready_again == kNever) ready_again = cycle;
      return;
    }
    ready_late += ready;
    line_late += (top->m_line_valid >> moved) & 1;
  });
  b.run_until([&] { return b.cycle() >= off; }, 2 * kPace, "disable applied");

  // first cycle after the disable: the enable is written and a word waits on s_axis
  b.write(KB_CARRIER_REG(moved, KB_REG_TX_CFG), KB_TX_CFG_ENABLE);
  bool write_error = b.apb.slverr;
  const bool holding = b.source[moved].valid();
  const Word256 offered = b.source[moved].word();
  uint32_t state = status(b, moved);
  r.check((pending & KB_PENDING_TX_CFG) && !write_error && !(state & KB_STATUS_TX_RUNNING),
          "carrier 3: disable pending after the write, TX_CFG written in the first cycle after it "
          "applied, STATUS 0x%x shows the transmitter stopped",
          state);
  const uint64_t sent_blocks = tx.blocks_checked();
  const uint64_t justified_before = tx.justified();
  const uint64_t headers_before = tx.headers();
  Tally mismatch_before = tx.mismatch;
  Tally pacing_before = tx.pacing;
  uint64_t last_word = tx.line_cycles().empty() ? kNever : tx.line_cycles().back();
  r.check(mismatch_before.count == 0 && pacing_before.count == 0 && last_word <= start &&
              headers_before == k,
          "carrier 3: %llu blocks sent as the model paces them, last line word at cycle %llu, "
          "block %llu starts at %llu and sends no header (%llu headers)",
          (unsigned long long)sent_blocks, (unsigned long long)last_word, (unsigned long long)k,
          (unsigned long long)start, (unsigned long long)headers_before);

  // a fresh line toward the receiver and a fresh transmitter model for the restart
  std::unique_ptr<LineSource> old_line = std::move(b.line[moved]);
  Impairment* old_im = old_line->impairment();
  ImpairConfig fresh = target_channel(seed + 70);
  const uint64_t relock = predicted_lock(fresh);
  fresh.error_last = relock + kPriming + after - 1;
  b.line[moved].reset(new LoopbackSource(fresh));
  std::vector<std::vector<Word256>> old_framed;
  for (uint64_t j = 0; j < tx.blocks_framed(); ++j) old_framed.push_back(tx.block_words(j));
  tx.restart();

  // the enable applies at the end of the first cycle of the next interval and acts from the
  // cycle after it, the first block starts 16 cycles later
  const uint64_t interval = probe.next_start(b.cycle());
  quiet_until = interval + kApplyLag;
  if (!b.run_until([&] { return tx.active(); }, 3 * kInterval, "first line word after enable")) {
    return;
  }
  const int64_t first_word = int64_t(tx.first_cycle()) - int64_t(interval);
  const int64_t expect_word = int64_t(kApplyLag + kStartLag + kLineDelay);
  r.check(first_word == expect_word,
          "carrier 3: first line word %lld cycles after the interval start at %llu (expect %lld)",
          (long long)first_word, (unsigned long long)interval, (long long)expect_word);
  r.check(ready_late == 0 && line_late == 0,
          "carrier 3: s_axis_tready and m_line_valid low from the cycle after the block start "
          "through the first cycle of the interval (%llu and %llu cycles high)",
          (unsigned long long)ready_late, (unsigned long long)line_late);
  r.check(ready_again == interval + kApplyLag,
          "carrier 3: s_axis_tready rises %lld cycles after the interval start (expect %llu)",
          ready_again == kNever ? -1LL : (long long)(ready_again - interval),
          (unsigned long long)kApplyLag);
  r.check(holding && !tx.accepted_words().empty() && tx.accepted_words().front() == offered,
          "carrier 3: the word waiting in the first cycle after the disable is the first taken "
          "after the enable");

  // the receiver of carrier 3 loses the line, then relocks on the new transmission
  if (!b.run_until(
          [&] {
            return rx.blocks().size() >= first_block_after(rx, interval) + after &&
                   rx.words_in_current() >= kb::kClientWords / 2;
          },
                   (relock + kPriming + after + 8) * kPace + kDelay,
                   "delivered blocks after the restart")) {
    return;
  }
  const size_t index = first_block_after(rx, interval);
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters n = read_counters(b, moved);
  uint32_t irq_status = b.read(KB_REG_IRQ_STATUS);
  size_t whole = 0;
  size_t cut = 0;
  for (size_t j = 0; j < index; ++j) (rx.blocks()[j].user ? cut : whole) += 1;
  auto old_words = [&](uint64_t j) {
    return j < old_framed.size() ? old_framed[j] : std::vector<Word256>();
  };
  uint64_t first = first_delivered(r, rx, 0, lock[moved] + kPriming, old_words, "carrier 3");
  check_blocks(r, rx, 0, whole, [&](size_t j) { return old_words(first + j); },
               "carrier 3 before the disable");
  r.check(cut <= 1, "carrier 3: %zu whole blocks before the line stopped, %zu cut", whole, cut);
  auto new_words = [&](uint64_t j) { return sent_words(tx, j); };
  uint64_t again = first_delivered(r, rx, index, relock + kPriming, new_words, "carrier 3");
  check_blocks(r, rx, index, after, [&](size_t j) { return new_words(again + j); },
               "carrier 3 after the enable");
  std::vector<int64_t> lat = latencies(rx, old_im, 0, first, whole);
  std::vector<int64_t> later = latencies(rx, b.line[moved]->impairment(), index, again, after);
  lat.insert(lat.end(), later.begin(), later.end());
  check_latencies(r, lat, "carrier 3 before the disable and after the enable");
  Impairment* im = b.line[moved]->impairment();
  uint64_t injected = 0;
  uint64_t ones = 0;
  for (uint64_t j = first; j < first + whole; ++j) {
    injected += old_im->injected(j);
    ones += old_im->ones(j);
  }
  for (uint64_t j = again; j < again + (rx.blocks().size() - index); ++j) {
    injected += im->injected(j);
    ones += im->ones(j);
  }
  r.check(n.corr_ones == ones && n.corr_zeros == injected - ones && n.lock_loss == 1 &&
              n.priming == 2 * kPriming,
          "carrier 3: CORR_ONES %u CORR_ZEROS %u (expect %llu %llu), LOCK_LOSS %u (expect 1), "
          "PRIMING %u (expect 6)",
          n.corr_ones, n.corr_zeros, (unsigned long long)ones,
          (unsigned long long)(injected - ones), n.lock_loss, n.priming);
  r.check(n.tx_justify == justified_before + tx.justified(),
          "carrier 3: TX_JUSTIFY %u counts the headers sent before and after (%llu + %llu), not "
          "the cut block",
          n.tx_justify, (unsigned long long)justified_before, (unsigned long long)tx.justified());
  r.check(irq_status & KB_ALARM_BIT(moved, KB_ALARM_LINE_STOP),
          "carrier 3: LINE_STOP in IRQ_STATUS after the line stopped (0x%08x)", irq_status);
  check_tx(r, tx, again + after, "carrier 3 after the enable");
  check_others(b, r, 0x7, lock, delivered);
  check_protocol(b, r);
}

// clients at exactly 100 Gb/s on all four carriers
void test_rate_100g(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2601;
  const size_t delivered = 30;
  Bench b(context, &r, seed, 60000);
  std::array<uint64_t, kCarriers> lock = loop_all(b, seed, delivered);
  b.reset(kResetCycles);
  if (!bring_up(b, kAllEnabled, 0xF)) return;

  // 125 words in 128 cycles is 100 Gb/s, counted once the transmitters run
  std::array<uint64_t, kCarriers> produced{};
  std::array<uint64_t, kCarriers> accumulated{};
  std::array<int64_t, kCarriers> most_behind{};
  std::array<uint64_t, kCarriers> longest{};
  std::array<uint64_t, kCarriers> waiting{};
  std::array<size_t, kCarriers> base{};
  for (int c = 0; c < kCarriers; ++c) base[c] = b.tx[c].accepted_words().size();
  Vkb_top* top = b.top();
  b.probes.push_back([&, top](uint64_t) {
    for (int c = 0; c < kCarriers; ++c) {
      accumulated[c] += 125;
      while (accumulated[c] >= 128) {
        accumulated[c] -= 128;
        ++produced[c];
      }
      int64_t taken = int64_t(b.tx[c].accepted_words().size() - base[c]);
      most_behind[c] = std::max(most_behind[c], int64_t(produced[c]) - taken);
      bool held = b.source[c].valid() && !((top->s_axis_tready >> c) & 1);
      waiting[c] = held ? waiting[c] + 1 : 0;
      longest[c] = std::max(longest[c], waiting[c]);
    }
  });

  std::array<Counters, kCarriers> n;
  std::array<size_t, kCarriers> count{};
  for (int c = 0; c < kCarriers; ++c) {
    if (!take_delivered(b, c, delivered, (delivered + 12) * kPace + kDelay, &n[c], &count[c])) {
      return;
    }
  }
  for (int c = 0; c < kCarriers; ++c) {
    std::string what = name(c);
    r.check(most_behind[c] <= 16,
            "%s: the client is at most %lld words behind 100 Gb/s (its own 16-word queue), "
            "longest wait for s_axis_tready %llu cycles",
            what.c_str(), (long long)most_behind[c], (unsigned long long)longest[c]);
    check_clean(b, r, c, lock[c], n[c], count[c], delivered);
    uint64_t words = 0;
    for (size_t j = 0; j < count[c]; ++j) words += b.rx[c].blocks()[j].words.size();
    r.check(b.tx[c].justified() == 0,
            "%s: %llu words delivered in %zu blocks, %llu of %llu headers justified (none, "
            "because the client starts with a full queue)",
            what.c_str(), (unsigned long long)words, count[c],
            (unsigned long long)b.tx[c].justified(), (unsigned long long)b.tx[c].headers());
  }
  check_protocol(b, r);
}

// the block reset in mid-traffic, then a register access and a client word on every carrier in
// the first cycle after it
void test_reset_traffic(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2701;
  const size_t delivered = 3;
  Bench b(context, &r, seed, 60000);
  loop_all(b, seed, 6);
  b.reset(kResetCycles);
  b.write(KB_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  if (!bring_up(b, kAllEnabled, 0xF)) return;
  std::mt19937_64 rng(seed);
  const uint64_t words = 100 + rng() % 700;
  if (!b.run_until(
          [&] {
            for (int c = 0; c < kCarriers; ++c) {
              if (b.rx[c].blocks().size() < 3 || b.rx[c].words_in_current() < words) return false;
            }
            return true;
          },
          14 * kPace + kDelay, "three delivered blocks on every carrier")) {
    return;
  }
  r.check(b.top()->irq, "irq high before the reset (LOCK alarms enabled)");
  r.note("reset with %llu words of the fourth delivered block out", (unsigned long long)words);

  // reset with an APB access held on the bus and traffic on every port
  b.apb_in_reset = true;
  b.quiet = 0xF;
  b.reset(kResetCycles + 2);
  b.apb_in_reset = false;
  std::array<Word256, kCarriers> offered;
  std::array<uint64_t, kCarriers> lock{};
  for (int c = 0; c < kCarriers; ++c) {
    ImpairConfig impair = target_channel(seed + 100 + c);
    lock[c] = predicted_lock(impair);
    impair.error_last = lock[c] + kPriming + delivered - 1;
    loop_carrier(b, c, impair, seed + 100 + 10 * c);
    b.source[c].restart(true);
    offered[c] = b.source[c].word();
  }
  const size_t before = b.rx[0].blocks().size();
  std::array<size_t, kCarriers> held{};
  for (int c = 0; c < kCarriers; ++c) held[c] = b.rx[c].blocks().size();
  uint32_t id = b.read(KB_REG_ID);
  r.check(id == KB_ID_VALUE && !b.apb.slverr, "APB read in the first cycle after reset: 0x%08x",
          id);
  check_tally(r, b.reset_violation, "s_axis_tready, m_axis_tvalid, m_line_valid, pready, irq low "
              "in reset");

  // every register at its reset value, every counter zero
  struct Expect {
    uint32_t offset;
    uint32_t value;
    uint32_t mask;
    const char* name;
  };
  const uint32_t all = 0xFFFFFFFFu;
  const uint32_t state = KB_STATUS_RX_STATE_MASK | KB_STATUS_ACTIVE | KB_STATUS_TX_RUNNING;
  const Expect carrier_regs[] = {{KB_REG_RX_CFG, KB_RX_CFG_RESET, all, "RX_CFG"},
                                 {KB_REG_TX_CFG, KB_TX_CFG_RESET, all, "TX_CFG"},
                                 {KB_REG_WEIGHT, KB_WEIGHT_RESET, all, "WEIGHT"},
                                 {KB_REG_BP_LIMIT, KB_BP_LIMIT_RESET, all, "BP_LIMIT"},
                                 {KB_REG_PENDING, 0, all, "PENDING"},
                                 {KB_REG_STATUS, KB_RX_STATE_HUNT, state, "STATUS"},
                                 {KB_REG_RX_HEADER, 0, all, "RX_HEADER"}};
  uint64_t wrong = 0;
  std::string first_wrong = "none";
  auto expect = [&](uint32_t addr, uint32_t value, uint32_t mask, const std::string& what) {
    uint32_t v = b.read(addr) & mask;
    if (v != value && !wrong++) first_wrong = what + " reads 0x" + std::to_string(v);
  };
  expect(KB_REG_CTRL, 0, all, "CTRL");
  expect(KB_REG_IRQ_STATUS, 0, all, "IRQ_STATUS");
  expect(KB_REG_IRQ_ENABLE, 0, all, "IRQ_ENABLE");
  expect(KB_REG_ALARM, 0, all, "ALARM");
  expect(KB_REG_INTERVAL, 0, all, "INTERVAL");
  for (int c = 0; c < kCarriers; ++c) {
    for (const Expect& e : carrier_regs) {
      expect(KB_CARRIER_REG(c, e.offset), e.value, e.mask, name(c) + " " + e.name);
    }
  }
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  for (int c = 0; c < kCarriers; ++c) {
    for (uint32_t offset = KB_REG_CORR_ONES; offset <= KB_REG_LOCK_LOSS; offset += 4) {
      uint32_t value = offset == KB_REG_SLOTS_MIN ? KB_SLOTS_MIN_EMPTY : 0;
      expect(KB_CARRIER_REG(c, offset), value, all, name(c) + " counter 0x" + std::to_string(offset));
    }
  }
  r.check(wrong == 0 && !b.top()->irq,
          "every register at its reset value after the reset (%llu differ, first %s), irq low",
          (unsigned long long)wrong, first_wrong.c_str());

  // every carrier relocks, and the word offered in the first cycle is the first one taken
  b.quiet = 0;
  if (!bring_up(b, kAllEnabled, 0xF)) return;
  for (int c = 0; c < kCarriers; ++c) {
    r.check(!b.tx[c].accepted_words().empty() && b.tx[c].accepted_words().front() == offered[c],
            "%s: the client word offered in the first cycle after reset is the first taken",
            name(c).c_str());
  }
  std::array<Counters, kCarriers> n;
  std::array<size_t, kCarriers> count{};
  for (int c = 0; c < kCarriers; ++c) {
    if (!b.run_until(
            [&] {
              return b.rx[c].blocks().size() >= held[c] + delivered &&
                     b.rx[c].words_in_current() >= kb::kClientWords / 2;
            },
            14 * kPace + kDelay, "delivered blocks after the reset")) {
      return;
    }
  }
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  for (int c = 0; c < kCarriers; ++c) {
    n[c] = read_counters(b, c);
    std::string what = name(c) + " after the reset";
    auto sent = [&](uint64_t k) { return sent_words(b.tx[c], k); };
    uint64_t first = first_delivered(r, b.rx[c], held[c], lock[c] + kPriming, sent, what);
    count[c] = b.rx[c].blocks().size() - held[c];
    check_blocks(r, b.rx[c], held[c], count[c], [&](size_t j) { return sent(first + j); }, what);
    Impairment* im = b.line[c]->impairment();
    const Received e = im->errors(first, count[c]);
    const uint64_t injected = e.injected;
    const uint64_t ones = e.ones;
    r.check(n[c].corr_ones == ones && n[c].corr_zeros == injected - ones &&
                n[c].blocks == count[c] && n[c].priming == kPriming && n[c].lock_loss == 0,
            "%s: CORR_ONES %u CORR_ZEROS %u (expect %llu %llu), BLOCKS %u (expect %zu), PRIMING "
            "%u, LOCK_LOSS %u",
            what.c_str(), n[c].corr_ones, n[c].corr_zeros, (unsigned long long)ones,
            (unsigned long long)(injected - ones), n[c].blocks, count[c], n[c].priming,
            n[c].lock_loss);
    check_latencies(r, latencies(b.rx[c], im, held[c], first, count[c]), what);
    check_tx(r, b.tx[c], first + count[c], what);
  }
  r.note("blocks delivered before the reset on carrier 0: %zu", before);
  check_protocol(b, r);
}

// the receive side of carrier 1 is disabled twice in mid-traffic. The first disable gives the
// delay from the marker to the flush, so that the second can be followed by a write in the first
// cycle after its flush.
void test_carrier_disable(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2801;
  const int moved = 1;
  const size_t delivered = 30;
  const size_t after = 3;
  Bench b(context, &r, seed, 90000);
  std::array<uint64_t, kCarriers> lock = loop_all(b, seed, delivered);
  {
    // channel errors end with the second delivered block on the carrier that is disabled
    ImpairConfig impair = target_channel(seed + moved);
    impair.error_last = lock[moved] + kPriming + 1;
    loop_carrier(b, moved, impair, seed + 10 * moved);
  }
  CountProbe probe(b, r);
  if (!probe.ok) return;
  b.reset(kResetCycles);
  if (!bring_up(b, kAllEnabled, 0xF)) return;
  RxMonitor& rx = b.rx[moved];
  TxMonitor& tx = b.tx[moved];
  Impairment* im = b.line[moved]->impairment();
  std::vector<uint64_t>& flushes = probe.flushes[moved];

  // markers arrive on the transmit pacing plus a fixed loop delay
  auto marker_of = [&](uint64_t k) {
    return tx.first_cycle() + kb::Pacing::word_cycle(k * kBlockBits / kb::kLineWidth);
  };
  auto first_marker = [&](uint64_t cycle, uint64_t* block) {
    const int64_t loop = int64_t(im->marker_cycle(0)) - int64_t(marker_of(0));
    uint64_t k = 0;
    while (int64_t(marker_of(k)) + loop < int64_t(cycle)) ++k;
    *block = k;
    return uint64_t(int64_t(marker_of(k)) + loop);
  };
  // the enable applies at the next interval start and the carrier relocks
  auto relock_after = [&](uint64_t flushed, size_t blocks, uint64_t* relock, uint64_t* applied) {
    const uint64_t interval = probe.next_start(flushed);
    if (!b.wait_applied(moved, KB_PENDING_RX_CFG, 2 * kInterval)) return false;
    *applied = b.cycle();
    r.check(*applied >= interval && *applied <= interval + 8,
            "carrier 1: the enable applies at the interval start at cycle %llu (PENDING clear "
            "seen at %llu)",
            (unsigned long long)interval, (unsigned long long)*applied);
    uint64_t hunt = 0;
    first_marker(interval, &hunt);
    *relock = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, hunt, hunt + 20);
    const size_t before = rx.blocks().size();
    return b.run_until(
        [&] {
          return rx.blocks().size() >= before + blocks &&
                 rx.words_in_current() >= kb::kClientWords / 2;
        },
        (*relock - hunt + kPriming + blocks + 6) * kPace + kDelay, "delivered blocks after relock");
  };

  // first disable: the delay from the marker to the flush
  if (!b.run_until([&] { return rx.blocks().size() >= 3 && rx.words_in_current() >= 300; },
                   (lock[moved] + kPriming + 5) * kPace + kDelay, "three delivered blocks")) {
    return;
  }
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), 0);
  uint64_t block = 0;
  const uint64_t marker1 = first_marker(b.cycle(), &block);
  const size_t base1 = flushes.size();
  if (!b.run_until([&] { return flushes.size() > base1; }, 2 * kPace, "first flush")) return;
  const uint64_t flush1 = flushes[base1];
  const int64_t delay = int64_t(flush1) - int64_t(marker1);
  r.check(delay >= 0 && flush1 < im->marker_cycle(block + 1),
          "carrier 1: the first disable flushes %lld cycles after the marker of block %llu",
          (long long)delay, (unsigned long long)block);
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), KB_RX_CFG_ENABLE);
  uint64_t relock1 = 0;
  uint64_t applied = 0;
  if (!relock_after(flush1, 2, &relock1, &applied)) return;

  // second disable, and the enable written in the first cycle after its flush
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), 0);
  const uint64_t marker2 = first_marker(b.cycle(), &block);
  const size_t base2 = flushes.size();
  const uint64_t target = marker2 + uint64_t(delay);
  b.run_until([&] { return b.cycle() >= target; }, 2 * kPace, "second flush cycle");
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), KB_RX_CFG_ENABLE);
  bool write_error = b.apb.slverr;
  uint32_t state = status(b, moved);
  uint32_t pending = b.read(KB_CARRIER_REG(moved, KB_REG_PENDING));
  uint32_t readback = b.read(KB_CARRIER_REG(moved, KB_REG_RX_CFG));
  const uint64_t flush2 = flushes.size() > base2 ? flushes[base2] : kNever;
  r.check(flush2 == target && !write_error && readback == KB_RX_CFG_ENABLE &&
              (pending & KB_PENDING_RX_CFG),
          "carrier 1: RX_CFG written with its setup phase in cycle %llu, the first cycle of the "
          "second flush (%lld), is taken and pending (0x%x)",
          (unsigned long long)target, flush2 == kNever ? -1ll : (long long)flush2, pending);
  r.check((state & KB_STATUS_RX_STATE_MASK) == KB_RX_STATE_HUNT && !(state & KB_STATUS_ACTIVE) &&
              (state & KB_STATUS_CLEARING),
          "carrier 1: STATUS 0x%x after the flush shows HUNT, inactive and clearing", state);
  uint64_t relock2 = 0;
  if (!relock_after(flush2 == kNever ? b.cycle() : flush2, after, &relock2, &applied)) return;
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters n = read_counters(b, moved);

  // whole blocks, each flush closing at most the block in delivery, clean blocks after relock
  auto sent = [&](uint64_t k) { return sent_words(tx, k); };
  struct Span {
    size_t from;
    size_t to;
    uint64_t first;
  };
  const size_t first_end = first_block_after(rx, flush1);
  const size_t second_end = first_block_after(rx, flush2);
  std::vector<Span> spans = {{0, first_end, lock[moved] + kPriming},
                             {first_end, second_end, relock1 + kPriming},
                             {second_end, rx.blocks().size(), relock2 + kPriming}};
  std::vector<int64_t> lat;
  size_t closed = 0;
  size_t cuts = 0;
  for (const Span& span : spans) {
    size_t whole = 0;
    while (span.from + whole < span.to && !rx.blocks()[span.from + whole].user) ++whole;
    if (span.to > span.from + whole) {
      ++cuts;
      const RxBlock& cut = rx.blocks()[span.to - 1];
      closed += span.to == span.from + whole + 1 && cut.words.back() == Word256();
    }
    uint64_t first = first_delivered(r, rx, span.from, span.first, sent, "carrier 1");
    check_blocks(r, rx, span.from, whole, [&](size_t j) { return sent(first + j); },
                 "carrier 1 between flushes");
    std::vector<int64_t> part = latencies(rx, im, span.from, first, whole);
    lat.insert(lat.end(), part.begin(), part.end());
  }
  r.check(cuts <= 2 && closed == cuts,
          "carrier 1: %zu blocks cut by the flushes, each the last before its flush and closed by "
          "a zero word with tlast and tuser",
          cuts);
  check_latencies(r, lat, "carrier 1 across both disables");
  const Received e = im->errors(lock[moved] + kPriming, 2);
  const uint64_t injected = e.injected;
  const uint64_t ones = e.ones;
  r.check(n.corr_ones == ones && n.corr_zeros == injected - ones && n.lock_loss == 2 &&
              n.priming == 3 * kPriming && n.nonzero == 0,
          "carrier 1: CORR_ONES %u CORR_ZEROS %u (expect %llu %llu), LOCK_LOSS %u (expect 2), "
          "PRIMING %u (expect 9), NONZERO %u",
          n.corr_ones, n.corr_zeros, (unsigned long long)ones,
          (unsigned long long)(injected - ones), n.lock_loss, n.priming, n.nonzero);

  // the transmit side of carrier 1 never noticed
  check_tx(r, tx, relock2 + kPriming + after, "carrier 1 transmitter");
  check_others(b, r, 0xF & ~(1u << moved), lock, delivered);
  check_protocol(b, r);
}


// the client of carrier 1 stalls until its buffer is full, the receive direction is disabled and
// enabled again, and the client returns only in the first delivered block after the relock
void test_flush_full(VerilatedContext* context, Results& r) {
  const uint64_t seed = 2901;
  const int moved = 1;
  const size_t delivered = 24;
  const uint64_t kept_after = 300;
  Bench b(context, &r, seed, 90000);
  std::array<uint64_t, kCarriers> lock = loop_all(b, seed, delivered);
  CountProbe probe(b, r);
  if (!probe.ok) return;
  b.reset(kResetCycles);
  if (!bring_up(b, kAllEnabled, 0xF)) return;
  RxMonitor& rx = b.rx[moved];
  TxMonitor& tx = b.tx[moved];
  Impairment* im = b.line[moved]->impairment();
  std::vector<uint64_t>& flushes = probe.flushes[moved];
  auto sent = [&](uint64_t k) { return sent_words(tx, k); };

  // the stall starts 300 words into the fourth delivered block and the disable follows it
  if (!b.run_until([&] { return rx.blocks().size() >= 3 && rx.words_in_current() >= 300; },
                   (lock[moved] + kPriming + 5) * kPace + kDelay, "three delivered blocks")) {
    return;
  }
  const size_t cut_index = rx.blocks().size();
  const uint64_t stall_from = b.cycle();
  b.sink[moved].hold(stall_from, kNever);
  b.run(200);
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), 0);
  const size_t base = flushes.size();
  if (!b.run_until([&] { return flushes.size() > base; }, 2 * kPace, "flush")) return;
  const uint64_t flush = flushes[base];
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  const uint32_t drops_at_flush = b.read(KB_CARRIER_REG(moved, KB_REG_CLIENT_DROP));
  b.write(KB_CARRIER_REG(moved, KB_REG_RX_CFG), KB_RX_CFG_ENABLE);
  if (!b.wait_applied(moved, KB_PENDING_RX_CFG, 2 * kInterval)) return;

  // the lock rules give the relock block, and the client returns 300 words into the first
  // block delivered after it, markers arriving on the transmit pacing plus a fixed loop delay
  const uint64_t interval = probe.next_start(flush);
  auto marker_of = [&](uint64_t k) {
    const int64_t loop = int64_t(im->marker_cycle(0)) -
                         int64_t(tx.first_cycle() + kb::Pacing::word_cycle(0));
    return uint64_t(int64_t(tx.first_cycle() +
                            kb::Pacing::word_cycle(k * kBlockBits / kb::kLineWidth)) +
                    loop);
  };
  uint64_t hunt = 0;
  while (marker_of(hunt) < interval) ++hunt;
  const uint64_t relock = predict_lock([&](uint64_t k) { return im->marker_errors(k); }, hunt,
                                       hunt + 20);
  const uint64_t first_after = relock + kPriming;
  const uint64_t stall_to = marker_of(first_after) + uint64_t(kLatency) + kept_after;
  b.sink[moved].hold(stall_from, stall_to);
  r.check(rx.blocks().size() == cut_index,
          "carrier 1: no packet ends while the client is stalled (%zu, expect %zu)",
          rx.blocks().size(), cut_index);
  if (!b.run_until([&] { return rx.blocks().size() >= cut_index + 4; },
                   stall_to - b.cycle() + 4 * kPace, "packets after the return")) {
    return;
  }

  // the cut block: its kept words, then the zero word with tlast and tuser
  const std::vector<Word256> cut_sent = sent(lock[moved] + kPriming + cut_index);
  const RxBlock& cut = rx.blocks()[cut_index];
  bool prefix = cut.words.size() >= 2 && cut.words.size() <= cut_sent.size();
  for (size_t i = 0; prefix && i + 1 < cut.words.size(); ++i) prefix = cut.words[i] == cut_sent[i];
  r.check(prefix && cut.user && cut.words.back() == Word256(),
          "carrier 1: the block cut by the flush is %zu kept words and the closing zero word with "
          "tlast and tuser (words kept: %s)",
          cut.words.size() - 1, kept_runs(cut, cut_sent).c_str());

  // the first block after the relock is a packet of its own, its words from the return on
  const std::vector<Word256> next_sent = sent(first_after);
  const RxBlock& next = rx.blocks()[cut_index + 1];
  bool suffix = !next.user && !next.words.empty() && next.words.size() < next_sent.size();
  const size_t skipped = next_sent.size() - std::min(next.words.size(), next_sent.size());
  for (size_t i = 0; suffix && i < next.words.size(); ++i) {
    suffix = next.words[i] == next_sent[skipped + i];
  }
  r.check(suffix, "carrier 1: transmit block %llu after the relock is one packet of its last %zu "
          "words, tlast on its own last word (words kept: %s)",
          (unsigned long long)first_after, next.words.size(), kept_runs(next, next_sent).c_str());

  // then whole blocks again
  uint64_t first = first_delivered(r, rx, cut_index + 2, first_after + 1, sent, "carrier 1");
  check_blocks(r, rx, cut_index + 2, 2, [&](size_t j) { return sent(first + j); },
               "carrier 1 after the return");
  b.write(KB_REG_CTRL, KB_CTRL_SNAP);
  Counters n = read_counters(b, moved);
  r.check(n.client_drop - drops_at_flush == skipped && n.lock_loss == 1,
          "carrier 1: CLIENT_DROP grows by %u after the flush (expect %zu, the words missing from "
          "the first block after the relock), LOCK_LOSS %u (expect 1)",
          n.client_drop - drops_at_flush, skipped, n.lock_loss);

  check_others(b, r, 0xF & ~(1u << moved), lock, delivered);
  check_protocol(b, r);
}

}  // namespace top
