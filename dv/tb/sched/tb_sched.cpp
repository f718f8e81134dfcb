#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vkb_sched.h"
#include "sched_model.h"
#include "verilated.h"

#if !defined(TB_CARRIERS) || !defined(TB_LANES) || !defined(TB_ROWS) || !defined(TB_INTERVAL) || \
    !defined(TB_FLOOR)
#error "the build must give the size of the scheduler"
#endif

namespace {

constexpr int kCarriers = TB_CARRIERS;
constexpr int kLanes = TB_LANES;
constexpr int kRows = TB_ROWS;
constexpr int kInterval = TB_INTERVAL;
constexpr int kFloor = TB_FLOOR;
constexpr int kReadLatency = 2;
constexpr int kDepth = 2;
constexpr int kSlots = 6;
constexpr int kGenW = 4;
constexpr int kEpochW = 4;
constexpr int kSlotW = 3;
constexpr int kPosW = 10;
constexpr int kRowW = 9;
constexpr int kSynW = 32;
constexpr int kWeightW = 8;
const int kCost = slot_cost(TB_CARRIERS);
// the lowest lane deficit, two slots of debt
const int kDeficitMin = -2 * kCost;
// the largest lane deficit, CARRIERS refills of 255 COST
const int kDeficitMax = kCarriers * 255 * kCost;
constexpr int kWatchdog = 64;
// KB_BACKLOG_W
constexpr int kBacklogW = 6;
constexpr int kBacklogMax = (1 << kBacklogW) - 1;

constexpr int clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

constexpr int kCarrierW = kCarriers > 1 ? clog2(kCarriers) : 1;
constexpr int kQW = clog2((kRows + kLanes - 1) / kLanes);
constexpr int kRpl = 1 << kQW;
constexpr int kAddrW = kSlotW + kQW;
constexpr int kPositions = kSlots * kRpl;
constexpr int kSideW = kCarrierW + kEpochW + kGenW + kAddrW;
constexpr int kCountW = clog2(kLanes * kInterval + 1);
constexpr int kUsedW = clog2(kLanes + 1);
constexpr int kNonzeroW = clog2(kRows + 1);

// bit fields of verilated ports of any width
uint64_t mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
uint64_t get(const T& port, int lsb, int width) {
  return (static_cast<uint64_t>(port) >> lsb) & mask(width);
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void put(T& port, int lsb, int width, uint64_t value) {
  uint64_t word = static_cast<uint64_t>(port);
  word = (word & ~(mask(width) << lsb)) | ((value & mask(width)) << lsb);
  port = static_cast<T>(word);
}

// wide ports a word at a time
template <std::size_t N>
uint64_t get(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width;) {
    int index = lsb + b;
    int shift = index % 32;
    int take = std::min(32 - shift, width - b);
    value |= ((static_cast<uint64_t>(port[index / 32]) >> shift) & mask(take)) << b;
    b += take;
  }
  return value;
}

template <std::size_t N>
void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width;) {
    int index = lsb + b;
    int shift = index % 32;
    int take = std::min(32 - shift, width - b);
    uint32_t field = static_cast<uint32_t>(mask(take) << shift);
    uint32_t bits = static_cast<uint32_t>(((value >> b) & mask(take)) << shift);
    port[index / 32] = (port[index / 32] & ~field) | bits;
    b += take;
  }
}

// one carrier's window, in the manner of kb_wmem
struct Window {
  int active = 0;
  int forming = 1;
  int oldest = 1;
  int gen[kSlots] = {0, 0, 0, 0, 0, 0};
  int epoch = 0;
  int retire_slot = 0;
  int retire_ng = 0;
  int blocks = 0;

  void restart() {
    active = 0;
    forming = 1;
    oldest = 1;
    epoch = (epoch + 1) % (1 << kEpochW);
    retire_slot = 0;
    retire_ng = 0;
    blocks = 0;
  }

  // the forming set becomes active; from a full window the oldest leaves
  void advance() {
    bool full = SchedModel::popcount6(active) == 5;
    int leaving = oldest;
    active |= 1 << forming;
    if (full) {
      active &= ~(1 << leaving);
      oldest = (leaving + 1) % kSlots;
      forming = leaving;
    } else {
      forming = (forming + 1) % kSlots;
    }
    gen[forming] = (gen[forming] + 1) % (1 << kGenW);
    ++blocks;
  }

  // a full window at once, for the saturation tests
  void fill() {
    active = 0x3e;
    oldest = 1;
    forming = 0;
  }
};

struct Pending {
  uint64_t due;
  int carrier;
  int lane;
  int addr;
  bool dirty;
};

struct Request {
  uint64_t due;
  int lane;
  int carrier;
  int addr;
  int epoch;
  int gen;
};

struct Profile {
  int wr_pct = 20;        // chance of a write report per carrier, lane and cycle
  int nonzero_pct = 60;   // chance that a report is nonzero
  int collide_pct = 20;   // chance that a report aims at this cycle's issue
  int dirty_pct = 20;     // chance that a release sets dirty
  int latency_min = 3;    // issue to release
  int latency_max = 20;
  int credit_drop_pct = 1;
  int credit_back_pct = 10;
  int flush_per_100k = 0;
  int block_min = kRows;
  int block_max = 3 * kRows;
  int fast_rows_pct = 50;  // blocks whose rows come one per cycle just before the notice
  int backlog_step_pct = 20;  // chance of a step of the judging backlog per cycle
  bool leaves = true;
  bool saturate = false;  // skip off on every carrier
  int weight_change_pct = 10;
};

// +model runs the cycle model alone, without the RTL or any compare
bool model_only = false;

class Bench {
 public:
  Bench(uint32_t seed, const SchedConfig& config)
      : rng_(seed), row_rng_(seed ^ 0x5eedu), config_(config), model_(config) {
    context_.randReset(2);
    top_ = new Vkb_sched(&context_);
    in_.size(config_);
    windows_.assign(kCarriers, Window());
    lock_timer_.assign(kCarriers, 0);
    block_timer_.assign(kCarriers, 0);
    block_length_.assign(kCarriers, 0);
    block_fast_.assign(kCarriers, 0);
    last_row_.assign(kCarriers, 0);
    leave_due_.assign(kCarriers, 0);
    completed_.assign(kCarriers, std::vector<int>());
    completed_active_.assign(kCarriers, std::vector<int>());
    leave_expected_.assign(kCarriers, 0);
    reset();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  void reset() {
    top_->rst_n = 0;
    drive();
    for (int i = 0; i < 3; ++i) clock();
    top_->rst_n = 1;
    model_.reset();
    cycle_ = 0;
    pending_.clear();
    expect_reads_.clear();
  }

  // carrier set-up
  void bring_up(int c, bool skip_off, int weight) {
    in_.enable[c] = 1;
    in_.lock[c] = 1;
    in_.skip_off[c] = skip_off;
    in_.credit_ok[c] = 1;
    in_.weight[c] = weight;
  }
  void set_weight(int c, int weight) { in_.weight[c] = weight; }
  void fill_window(int c) { windows_[c].fill(); }

  void run(uint64_t cycles, const Profile& profile) {
    for (uint64_t i = 0; i < cycles; ++i) cycle(profile);
  }

  long errors() const { return errors_; }
  long dropped() const { return dropped_; }
  long dropped_stale() const { return dropped_stale_; }
  // lowest and highest lane deficit of a weighted carrier since the last clear of the counts
  int deficit_low() const { return deficit_low_; }
  int deficit_high() const { return deficit_high_; }
  using Hook = std::function<void(uint64_t, SchedInputs&, std::vector<Window>&)>;
  using TrafficHook = std::function<void(uint64_t, SchedInputs&)>;
  void set_hook(Hook hook) { hook_ = hook; }
  void set_traffic_hook(TrafficHook hook) { traffic_hook_ = hook; }
  const SchedModel& model() const { return model_; }
  uint64_t now() const { return cycle_; }
  long issues() const { return issues_; }
  void clear_counts() {
    deficit_low_ = 0;
    deficit_high_ = 0;
    errors_ = 0;
    issues_ = 0;
    for (auto& list : completed_) list.clear();
    for (auto& list : completed_active_) list.clear();
  }
  const std::vector<int>& completed(int c) const { return completed_[c]; }
  const std::vector<int>& completed_active(int c) const { return completed_active_[c]; }

 private:
  bool chance(int pct) { return static_cast<int>(rng_() % 100) < pct; }
  bool chance_per_mille(int value) { return static_cast<int>(rng_() % 1000) < value; }
  int uniform(int low, int high) { return low + static_cast<int>(rng_() % (high - low + 1)); }

  // carrier, window and credit inputs of the cycle
  void carrier_inputs(const Profile& profile) {
    for (int c = 0; c < kCarriers; ++c) {
      in_.flush[c] = 0;
      in_.win_leave[c] = 0;
      in_.win_leave_next[c] = 0;
      in_.syn_valid[c] = 0;
      Window& w = windows_[c];
      // the judging backlog of the carrier walks between empty and saturated
      if (static_cast<int>(row_rng_() % 100) < profile.backlog_step_pct) {
        int step = 1 + static_cast<int>(row_rng_() % 4);
        if (row_rng_() % 2) step = -step;
        in_.result_backlog[c] = std::min(kBacklogMax, std::max(0, in_.result_backlog[c] + step));
      }
      if (profile.flush_per_100k && in_.enable[c] &&
          static_cast<int>(rng_() % 100000) < profile.flush_per_100k) {
        in_.flush[c] = 1;
        in_.lock[c] = 0;
        leave_due_[c] = 0;
        // relock only after every release of the old epoch has come back
        lock_timer_[c] = profile.latency_max + 40 + uniform(0, 4 * kRows);
        continue;
      }
      if (!in_.lock[c] && in_.enable[c] && lock_timer_[c] > 0 && --lock_timer_[c] == 0) {
        in_.lock[c] = 1;
        start_block(c, profile);
      }
      // kb_wmem announces every activation one cycle ahead
      if (profile.leaves && in_.lock[c]) {
        in_.win_leave[c] = leave_due_[c];
        if (block_timer_[c] <= 0) start_block(c, profile);
        if (--block_timer_[c] == 0) in_.win_leave_next[c] = 1;
        row_delta(c);
      }
      leave_due_[c] = in_.win_leave_next[c];
      // the retiring block is mostly the left half of the oldest set
      if (chance(5)) {
        int pick = uniform(0, 3);
        w.retire_slot = pick == 0 ? uniform(0, kSlots - 1) : (w.oldest + (pick == 1 ? 0 : kSlots - 1)) % kSlots;
        w.retire_ng = uniform(0, kRows);
      }
      if (!profile.saturate) {
        if (in_.credit_ok[c] && chance_per_mille(10 * profile.credit_drop_pct)) in_.credit_ok[c] = 0;
        if (!in_.credit_ok[c] && chance(profile.credit_back_pct)) in_.credit_ok[c] = 1;
      }
      in_.win_active[c] = w.active;
      in_.win_oldest[c] = w.oldest;
      in_.win_epoch[c] = w.epoch;
      for (int slot = 0; slot < kSlots; ++slot) in_.win_gen[c][slot] = w.gen[slot];
    }
  }

  void start_block(int c, const Profile& profile) {
    block_timer_[c] = uniform(profile.block_min, profile.block_max);
    block_length_[c] = block_timer_[c];
    block_fast_[c] = static_cast<int>(row_rng_() % 100) < profile.fast_rows_pct;
    last_row_[c] = -1;
  }

  // The kb_syn delta of the forming block's rows, in order and at most one
  // per cycle, the last one in the cycle of the notice. A fast block sends
  // its rows one per cycle in its last cycles, the others spread them over
  // the block.
  void row_delta(int c) {
    int left = block_timer_[c];
    int due = block_fast_[c] ? kRows - 1 - left
                             : kRows - 1 - static_cast<int>(static_cast<long>(left) * kRows / block_length_[c]);
    if (due <= last_row_[c] || last_row_[c] == kRows - 1) return;
    in_.syn_valid[c] = 1;
    in_.syn_row[c] = ++last_row_[c];
  }

  // write reports and releases of the cycle, some aimed at this cycle's issues
  void traffic_inputs(const Profile& profile, const std::vector<int>& issue_carrier,
                      const std::vector<int>& issue_addr) {
    for (int c = 0; c < kCarriers; ++c) {
      for (int l = 0; l < kLanes; ++l) {
        in_.wr_valid[c][l] = 0;
        if (!chance(profile.wr_pct)) continue;
        int addr;
        if (issue_carrier[l] == c && chance(profile.collide_pct)) {
          addr = issue_addr[l];
        } else {
          do {
            addr = static_cast<int>(rng_() % kPositions);
          } while (!model_.exists(l, addr));
        }
        in_.wr_valid[c][l] = 1;
        in_.wr_addr[c][l] = addr;
        in_.wr_nonzero[c][l] = chance(profile.nonzero_pct);
      }
    }
    for (int l = 0; l < kLanes; ++l) {
      in_.rel_valid[l] = 0;
      for (int c = 0; c < kCarriers; ++c) in_.judged_valid[c][l] = 0;
    }
    // a due release takes port 0 of its lane or the judged port of its carrier and lane, either
    // one when both are free
    std::deque<Pending> later;
    for (const Pending& p : pending_) {
      if (p.due > cycle_) {
        later.push_back(p);
        continue;
      }
      bool shared_free = !in_.rel_valid[p.lane];
      bool own_free = !in_.judged_valid[p.carrier][p.lane];
      if (!shared_free && !own_free) {
        later.push_back(p);
        continue;
      }
      if (own_free && (!shared_free || chance(50))) {
        in_.judged_valid[p.carrier][p.lane] = 1;
        in_.judged_addr[p.carrier][p.lane] = p.addr;
        in_.judged_dirty[p.carrier][p.lane] = p.dirty;
      } else {
        in_.rel_valid[p.lane] = 1;
        in_.rel_carrier[p.lane] = p.carrier;
        in_.rel_addr[p.lane] = p.addr;
        in_.rel_dirty[p.lane] = p.dirty;
      }
    }
    pending_.swap(later);
  }

  void drive() {
    for (int c = 0; c < kCarriers; ++c) {
      put(top_->flush, c, 1, in_.flush[c]);
      put(top_->rx_enable, c, 1, in_.enable[c]);
      put(top_->rx_lock, c, 1, in_.lock[c]);
      put(top_->skip_off, c, 1, in_.skip_off[c]);
      put(top_->credit_ok, c, 1, in_.credit_ok[c]);
      put(top_->weight, c * kWeightW, kWeightW, in_.weight[c]);
      const Window& w = windows_[c];
      put(top_->win_epoch, c * kEpochW, kEpochW, w.epoch);
      for (int s = 0; s < kSlots; ++s) put(top_->win_gen, (c * kSlots + s) * kGenW, kGenW, w.gen[s]);
      put(top_->win_active, c * kSlots, kSlots, in_.win_active[c]);
      put(top_->win_oldest, c * kSlotW, kSlotW, in_.win_oldest[c]);
      put(top_->win_retire_slot, c * kSlotW, kSlotW, w.retire_slot);
      put(top_->win_retire_ng, c * (kRowW + 1), kRowW + 1, w.retire_ng);
      put(top_->win_leave, c, 1, in_.win_leave[c]);
      put(top_->win_leave_next, c, 1, in_.win_leave_next[c]);
      put(top_->syn_valid, c, 1, in_.syn_valid[c]);
      put(top_->syn_row, c * kRowW, kRowW, in_.syn_row[c]);
      put(top_->result_backlog, c * kBacklogW, kBacklogW, in_.result_backlog[c]);
      for (int l = 0; l < kLanes; ++l) {
        int index = c * kLanes + l;
        put(top_->wr_valid, index, 1, in_.wr_valid[c][l]);
        put(top_->wr_addr, index * kAddrW, kAddrW, in_.wr_addr[c][l]);
        put(top_->wr_nonzero, index, 1, in_.wr_nonzero[c][l]);
      }
    }
    for (int l = 0; l < kLanes; ++l) {
      put(top_->rel_valid, l, 1, in_.rel_valid[l]);
      put(top_->rel_carrier, l * kCarrierW, kCarrierW, in_.rel_carrier[l]);
      put(top_->rel_addr, l * kAddrW, kAddrW, in_.rel_addr[l]);
      put(top_->rel_dirty, l, 1, in_.rel_dirty[l]);
      for (int c = 0; c < kCarriers; ++c) {
        int index = c * kLanes + l;
        put(top_->judged_rel_valid, index, 1, in_.judged_valid[c][l]);
        put(top_->judged_rel_addr, index * kAddrW, kAddrW, in_.judged_addr[c][l]);
        put(top_->judged_rel_dirty, index, 1, in_.judged_dirty[c][l]);
      }
    }
    // syndrome store: data for the reads issued RD_LAT cycles ago
    for (int index = 0; index < kCarriers * kLanes; ++index)
      put(top_->rd_data, index * kSynW, kSynW, 0xdead0000u + index);
    for (const auto& read : expect_reads_) {
      if (read.due != cycle_) continue;
      put(top_->rd_data, (read.carrier * kLanes + read.lane) * kSynW, kSynW, syndrome(read));
    }
  }

  static uint32_t syndrome(const Request& r) {
    return static_cast<uint32_t>(0x9e3779b9u * (r.due + 1) ^ (r.carrier << 24) ^ (r.lane << 16) ^
                                 (r.addr << 4));
  }

  void clock() {
    top_->clk = 0;
    top_->eval();
    context_.timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_.timeInc(1);
  }

  void fail(const char* what) {
    ++errors_;
    if (errors_ <= 12)
      std::printf("cycle %lu: %s\n", static_cast<unsigned long>(cycle_), what);
  }

  void cycle(const Profile& profile) {
    carrier_inputs(profile);

    // the decisions of a cycle depend only on state and carrier inputs, so
    // the traffic can be aimed at them
    if (hook_) hook_(cycle_, in_, windows_);
    for (int c = 0; c < kCarriers; ++c) {
      in_.win_active[c] = windows_[c].active;
      in_.win_oldest[c] = windows_[c].oldest;
      in_.win_epoch[c] = windows_[c].epoch;
      for (int slot = 0; slot < kSlots; ++slot) in_.win_gen[c][slot] = windows_[c].gen[slot];
    }
    SchedDecision planned = model_.decide(in_);
    traffic_inputs(profile, planned.carrier, planned.addr);
    if (traffic_hook_) traffic_hook_(cycle_, in_);

    if (!model_only) {
      drive();
      top_->clk = 0;
      top_->eval();
      compare_outputs();

      // watchdog: ready work must not wait long for a read
      bool reading = false;
      for (int index = 0; index < kCarriers * kLanes; ++index) reading = reading || get(top_->rd_valid, index, 1);
      bool waiting = false;
      for (int c : planned.carrier) waiting = waiting || c >= 0;
      waited_ = (waiting && !reading) ? waited_ + 1 : 0;
      if (waited_ == kWatchdog) fail("watchdog: ready work without reads");
    }

    SchedDecision d = model_.step(in_);
    if (d.carrier != planned.carrier || d.addr != planned.addr) fail("model decisions depend on traffic");
    dropped_ += d.dropped;
    dropped_stale_ += d.dropped_stale;
    expect(d);
    for (int c = 0; c < kCarriers; ++c) {
      if (in_.weight[c] == 0) continue;
      deficit_low_ = std::min(deficit_low_, model_.deficit_low(c));
      deficit_high_ = std::max(deficit_high_, model_.deficit_high(c));
    }

    if (!model_only) {
      top_->clk = 1;
      top_->eval();
      context_.timeInc(2);
    }
    ++cycle_;

    // the window moves after the strobe, and empties after a flush, as in kb_wmem
    for (int c = 0; c < kCarriers; ++c) {
      if (in_.flush[c])
        windows_[c].restart();
      else if (in_.win_leave[c])
        windows_[c].advance();
    }
  }

  // expected outputs of the decisions made in this cycle
  struct Outputs {
    std::vector<int> read_carrier, read_addr;
    std::vector<int> used;
    bool interval_start = false;
    std::vector<int> slots;
    std::vector<uint8_t> whole;
  };

  void expect(const SchedDecision& d) {
    Outputs next;
    next.read_carrier = d.carrier;
    next.read_addr = d.addr;
    next.used = d.used;
    next.interval_start = d.interval_end;
    next.slots = d.interval_slots;
    next.whole = d.interval_active;
    next_ = next;
    have_next_ = true;
    // An interval is counted in the cycle that ends it, so a clear of the
    // counts at an interval boundary leaves out the interval before it.
    if (d.interval_end) {
      for (int c = 0; c < kCarriers; ++c) {
        completed_[c].push_back(d.interval_slots[c]);
        completed_active_[c].push_back(d.interval_active[c]);
      }
    }
    for (int l = 0; l < kLanes; ++l) {
      int c = d.carrier[l];
      if (c < 0) continue;
      ++issues_;
      Request r;
      r.due = cycle_ + 1 + kReadLatency;
      r.lane = l;
      r.carrier = c;
      r.addr = d.addr[l];
      r.epoch = d.epoch[l];
      r.gen = d.gen[l];
      if (r.epoch != windows_[c].epoch || r.gen != windows_[c].gen[d.addr[l] / kRpl] ||
          !((in_.win_active[c] >> (d.addr[l] / kRpl)) & 1))
        fail("grant of a candidate from an old epoch, generation or set");
      expect_reads_.push_back(r);
      int latency = uniform(profile_latency_min_, profile_latency_max_);
      pending_.push_back({cycle_ + 1 + static_cast<uint64_t>(latency), c, l, d.addr[l],
                          chance(profile_dirty_pct_)});
    }
    for (int c = 0; c < kCarriers; ++c)
      if (d.leave_nonzero[c]) leave_queue_.push_back({cycle_ + 3, c, d.leave_nonzero[c]});
  }

  void compare_outputs() {
    char text[200];
    // reads and issue events of the previous cycle's decisions
    if (have_next_) {
      for (int l = 0; l < kLanes; ++l) {
        int c = next_.read_carrier[l];
        for (int k = 0; k < kCarriers; ++k) {
          int valid = static_cast<int>(get(top_->rd_valid, k * kLanes + l, 1));
          if (valid != (k == c)) {
            std::snprintf(text, sizeof text, "lane %d carrier %d rd_valid %d, expected %d", l, k, valid,
                          k == c);
            fail(text);
          }
        }
        int iss = static_cast<int>(get(top_->iss_valid, l, 1));
        if (iss != (c >= 0)) fail("iss_valid");
        if (c < 0) continue;
        int addr = static_cast<int>(get(top_->rd_addr, (c * kLanes + l) * kAddrW, kAddrW));
        if (addr != next_.read_addr[l]) {
          std::snprintf(text, sizeof text, "lane %d carrier %d rd_addr %d, expected %d", l, c, addr,
                        next_.read_addr[l]);
          fail(text);
        }
        if (static_cast<int>(get(top_->iss_carrier, l * kCarrierW, kCarrierW)) != c ||
            static_cast<int>(get(top_->iss_addr, l * kAddrW, kAddrW)) != next_.read_addr[l])
          fail("issue event fields");
      }
      for (int c = 0; c < kCarriers; ++c) {
        if (static_cast<int>(get(top_->slots_used, c * kUsedW, kUsedW)) != next_.used[c])
          fail("slots_used");
      }
      int start = static_cast<int>(get(top_->interval_start, 0, 1));
      if (start != next_.interval_start) fail("interval_start");
      if (next_.interval_start) {
        for (int c = 0; c < kCarriers; ++c) {
          int slots = static_cast<int>(get(top_->interval_slots, c * kCountW, kCountW));
          int whole = static_cast<int>(get(top_->interval_active, c, 1));
          if (slots != next_.slots[c] || whole != next_.whole[c]) {
            std::snprintf(text, sizeof text, "carrier %d interval slots %d active %d, expected %d %d",
                          c, slots, whole, next_.slots[c], next_.whole[c]);
            fail(text);
          }
        }
      }
    }

    // engine requests
    std::vector<int> want(kLanes, -1);
    std::deque<Request> keep;
    for (std::size_t i = 0; i < expect_reads_.size(); ++i) {
      if (expect_reads_[i].due + 1 == cycle_) want[expect_reads_[i].lane] = static_cast<int>(i);
    }
    for (int l = 0; l < kLanes; ++l) {
      int valid = static_cast<int>(get(top_->eng_valid, l, 1));
      if (valid != (want[l] >= 0)) {
        std::snprintf(text, sizeof text, "lane %d eng_valid %d", l, valid);
        fail(text);
        continue;
      }
      if (want[l] < 0) continue;
      const Request& r = expect_reads_[want[l]];
      uint32_t syn = static_cast<uint32_t>(get(top_->eng_syndrome, l * kSynW, kSynW));
      int limit = static_cast<int>(get(top_->eng_limit, l * kPosW, kPosW));
      uint64_t side = get(top_->eng_side, l * kSideW, kSideW);
      int slot = r.addr / kRpl;
      int row = kLanes * (r.addr % kRpl) + r.lane;
      int retire = limit_slot_[r.carrier];
      int ng = limit_ng_[r.carrier];
      int want_limit = 2 * kRows;
      if (slot == (retire + 1) % kSlots)
        want_limit = 2 * kRows - ng;
      else if (slot == retire)
        want_limit = row < ng ? 0 : kRows;
      uint64_t want_side = static_cast<uint64_t>(r.carrier);
      want_side = (want_side << kEpochW) | static_cast<uint64_t>(r.epoch);
      want_side = (want_side << kSlotW) | static_cast<uint64_t>(slot);
      want_side = (want_side << kGenW) | static_cast<uint64_t>(r.gen);
      want_side = (want_side << kQW) | static_cast<uint64_t>(r.addr % kRpl);
      if (syn != syndrome(r) || limit != want_limit || side != want_side) {
        std::snprintf(text, sizeof text, "lane %d engine request %08x %d %lx, expected %08x %d %lx", l,
                      syn, limit, static_cast<unsigned long>(side), syndrome(r), want_limit,
                      static_cast<unsigned long>(want_side));
        fail(text);
      }
    }
    for (const Request& r : expect_reads_)
      if (r.due + 1 > cycle_) keep.push_back(r);
    expect_reads_.swap(keep);
    // the limit is judged in the cycle the syndrome returns
    for (int c = 0; c < kCarriers; ++c) {
      limit_slot_[c] = windows_[c].retire_slot;
      limit_ng_[c] = windows_[c].retire_ng;
    }

    // nonzero count of leaving sets
    std::vector<int> nonzero(kCarriers, 0);
    std::deque<LeaveCount> rest;
    for (const LeaveCount& e : leave_queue_) {
      if (e.due == cycle_)
        nonzero[e.carrier] += e.count;
      else
        rest.push_back(e);
    }
    leave_queue_.swap(rest);
    for (int c = 0; c < kCarriers; ++c) {
      int seen = static_cast<int>(get(top_->leave_nonzero, c * kNonzeroW, kNonzeroW));
      if (seen != nonzero[c]) {
        std::snprintf(text, sizeof text, "carrier %d leave_nonzero %d, expected %d", c, seen,
                      nonzero[c]);
        fail(text);
      }
    }
  }

 public:
  void set_release(const Profile& profile) {
    profile_latency_min_ = profile.latency_min;
    profile_latency_max_ = profile.latency_max;
    profile_dirty_pct_ = profile.dirty_pct;
  }
  void idle_carrier(int c) {
    in_.enable[c] = 0;
    in_.lock[c] = 0;
  }

 private:
  struct LeaveCount {
    uint64_t due;
    int carrier;
    int count;
  };

  VerilatedContext context_;
  Vkb_sched* top_;
  std::mt19937 rng_;
  // rows and the judging backlog draw from their own generator, so the traffic of
  // a seed does not depend on them
  std::mt19937 row_rng_;
  SchedConfig config_;
  SchedModel model_;
  SchedInputs in_;
  std::vector<Window> windows_;
  std::vector<int> lock_timer_, block_timer_, block_length_, last_row_;
  std::vector<uint8_t> block_fast_;
  std::vector<uint8_t> leave_due_;
  std::deque<Pending> pending_;
  std::deque<Request> expect_reads_;
  std::deque<LeaveCount> leave_queue_;
  std::vector<std::vector<int>> completed_, completed_active_;
  std::vector<int> leave_expected_;
  int limit_slot_[kCarriers] = {};
  int limit_ng_[kCarriers] = {};
  Outputs next_;
  bool have_next_ = false;
  uint64_t cycle_ = 0;
  int waited_ = 0;
  long errors_ = 0;
  long issues_ = 0;
  long dropped_ = 0;
  long dropped_stale_ = 0;
  int deficit_low_ = 0;
  int deficit_high_ = 0;
  Hook hook_;
  TrafficHook traffic_hook_;
  int profile_latency_min_ = 3;
  int profile_latency_max_ = 20;
  int profile_dirty_pct_ = 20;
};

SchedConfig make_config() {
  SchedConfig k;
  k.carriers = kCarriers;
  k.lanes = kLanes;
  k.rows = kRows;
  k.interval = kInterval;
  k.floor = kFloor;
  k.rpl = kRpl;
  k.positions = kPositions;
  k.depth = kDepth;
  k.deficit_min = kDeficitMin;
  k.backlog_max = kBacklogMax;
  return k;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // +case= runs only the sharing checks whose name holds one of its
  // '|'-separated parts, +skip= leaves those out
  std::string only;
  std::string skip;
  for (int i = 1; i < argc; ++i) {
    std::string arg(argv[i]);
    if (arg.rfind("+case=", 0) == 0) only = arg.substr(6);
    if (arg.rfind("+skip=", 0) == 0) skip = arg.substr(6);
    if (arg == "+model") model_only = true;
  }
  auto matches = [](const std::string& name, const std::string& list) {
    std::size_t from = 0;
    while (from <= list.size()) {
      std::size_t to = list.find('|', from);
      if (to == std::string::npos) to = list.size();
      if (to > from && name.find(list.substr(from, to - from)) != std::string::npos) return true;
      from = to + 1;
    }
    return false;
  };
  int passed = 0;
  int failed = 0;
  auto report = [&](const std::string& name, bool ok, const std::string& note) {
    std::printf("%-48s %s %s\n", name.c_str(), ok ? "pass" : "FAIL", note.c_str());
    (ok ? passed : failed)++;
  };

  auto selected = [&](const std::string& name) {
    return (only.empty() || matches(name, only)) && (skip.empty() || !matches(name, skip));
  };

  // Spare slots over 64 intervals against the weights, as shares of what the
  // listed carriers took together, or with whole_pool of every spare slot of
  // the 64 intervals, of which a carrier of weight 0 must take none.
  // carriers held below their shares by their own lack of credit, which may
  // not exceed their shares by more than 5%
  std::vector<int> throttled;
  auto measure_shares = [&](Bench& bench, const Profile& profile, const std::string& name,
                            const std::vector<int>& carriers, const std::vector<int>& weights, bool whole_pool,
                            const std::function<bool(std::string&)>& extra) {
    bench.clear_counts();
    bench.run(64 * kInterval, profile);
    std::vector<long> taken(kCarriers, 0);
    long pool = 0;
    int sum = 0;
    for (int c : carriers) {
      for (int slots : bench.completed(c)) taken[c] += slots - kFloor;
      pool += taken[c];
      sum += weights[c];
    }
    if (whole_pool) pool = 64L * (kLanes * kInterval - kCarriers * kFloor);
    bool ok = bench.errors() == 0 && bench.completed(carriers.front()).size() == 64;
    std::string note = "(";
    for (int c : carriers) {
      const char* space = c == carriers.front() ? "" : " ";
      char part[64];
      if (weights[c] == 0) {
        ok = ok && taken[c] == 0;
        std::snprintf(part, sizeof part, "%s%ld", space, taken[c]);
      } else {
        double expected = static_cast<double>(pool) * weights[c] / sum;
        double error = (taken[c] - expected) / expected;
        bool held = std::find(throttled.begin(), throttled.end(), c) != throttled.end();
        ok = ok && (held ? error : std::fabs(error)) <= 0.05;
        std::snprintf(part, sizeof part, "%s%+.2f%%", space, 100.0 * error);
      }
      note += part;
    }
    char range[96];
    std::snprintf(range, sizeof range, " lane deficits %.2f to %.2f slots", bench.deficit_low() / double(kCost),
                  bench.deficit_high() / double(kCost));
    note += range;
    note += ")";
    if (extra && !extra(note)) ok = false;
    report(name, ok, note);
  };

  const SchedConfig config = make_config();
  uint32_t seed = 20261220u + kCarriers * 1000 + kLanes * 100 + kRows;
  bool full = kRows > 100;
  uint64_t intervals = full ? 12 : 200;

  if (!only.empty()) goto sharing;

  // random traffic with credits, flushes and leaving sets
  {
    Bench bench(seed, config);
    Profile profile;
    profile.flush_per_100k = full ? 20 : 400;
    bench.set_release(profile);
    for (int c = 0; c < kCarriers; ++c) {
      bench.bring_up(c, c == kCarriers - 1, 1 + 3 * c);
      bench.fill_window(c);
    }
    bench.run(intervals * kInterval, profile);
    report("random traffic against the model", bench.errors() == 0 && bench.issues() > 0,
           "(" + std::to_string(bench.issues()) + " issues)");
  }

  // dense collisions of sets and clears on the issued codewords
  {
    Bench bench(seed + 1, config);
    Profile profile;
    profile.wr_pct = 60;
    profile.collide_pct = 70;
    profile.dirty_pct = 60;
    profile.latency_min = 1;
    profile.latency_max = 4;
    bench.set_release(profile);
    for (int c = 0; c < kCarriers; ++c) {
      bench.bring_up(c, false, 5);
      bench.fill_window(c);
    }
    bench.run(intervals * kInterval / 2, profile);
    report("set and clear in one cycle", bench.errors() == 0 && bench.issues() > 0,
           "(" + std::to_string(bench.issues()) + " issues)");
  }

  // floor under contention: every carrier saturated
  {
    Bench bench(seed + 2, config);
    Profile profile;
    profile.saturate = true;
    profile.leaves = true;
    profile.block_min = kInterval - 2;
    profile.block_max = kInterval + 2;
    profile.wr_pct = 10;
    profile.latency_min = 2;
    profile.latency_max = full ? 12 : 5;
    bench.set_release(profile);
    int weights[4] = {1, 200, 7, 40};
    for (int c = 0; c < kCarriers; ++c) {
      bench.bring_up(c, true, weights[c % 4]);
      bench.fill_window(c);
    }
    bench.run(kInterval, profile);
    bench.clear_counts();
    bench.run((full ? 8 : 64) * kInterval, profile);
    int worst = 1 << 30;
    bool ok = bench.errors() == 0;
    for (int c = 0; c < kCarriers; ++c) {
      for (std::size_t i = 0; i < bench.completed(c).size(); ++i) {
        if (!bench.completed_active(c)[i]) continue;
        worst = std::min(worst, bench.completed(c)[i]);
      }
    }
    ok = ok && worst >= kFloor;
    report("floor met in every interval under contention", ok,
           "(fewest " + std::to_string(worst) + ", floor " + std::to_string(kFloor) + ")");
  }

  // floor of a carrier that joins a saturated pool
  {
    Bench bench(seed + 3, config);
    Profile profile;
    profile.saturate = true;
    profile.leaves = false;
    profile.latency_min = 2;
    profile.latency_max = full ? 12 : 5;
    bench.set_release(profile);
    for (int c = 1; c < kCarriers; ++c) {
      bench.bring_up(c, true, 255);
      bench.fill_window(c);
    }
    bench.fill_window(0);
    bench.run(kInterval + kInterval / 3, profile);
    bench.bring_up(0, true, 1);
    bench.clear_counts();
    bench.run(4 * kInterval, profile);
    const auto& slots = bench.completed(0);
    bool ok = bench.errors() == 0 && slots.size() >= 3 && !bench.completed_active(0)[0];
    for (std::size_t i = 1; i < slots.size(); ++i) ok = ok && slots[i] >= kFloor;
    report("floor within one interval of joining", ok,
           "(first whole interval " + std::to_string(slots.size() > 1 ? slots[1] : -1) + ")");
  }

  // weight 0 takes spare slots only when nobody else can
  {
    Bench bench(seed + 4, config);
    Profile profile;
    profile.saturate = true;
    profile.leaves = false;
    profile.latency_min = 2;
    profile.latency_max = full ? 12 : 5;
    bench.set_release(profile);
    for (int c = 0; c < kCarriers; ++c) {
      bench.bring_up(c, true, c == 0 ? 0 : 3);
      bench.fill_window(c);
    }
    bench.run(kInterval, profile);
    bench.clear_counts();
    bench.run(6 * kInterval, profile);
    int most = 0;
    int fewest = 1 << 30;
    for (int slots : bench.completed(0)) {
      most = std::max(most, slots);
      fewest = std::min(fewest, slots);
    }
    bool ok = bench.errors() == 0 && !bench.completed(0).empty() && fewest == kFloor && most == kFloor;
    report("weight 0 gets only the floor under saturation", ok,
           "(fewest " + std::to_string(fewest) + ", most " + std::to_string(most) + ")");
  }

  // Candidates are held while their carrier has no credit and their set
  // leaves. They are removed in the cycle before the strobe, so none is left
  // to be dropped or granted once the slot is active again under a new
  // generation and the credit returns.
  {
    Bench bench(seed + 6, config);
    Profile profile;
    profile.wr_pct = 0;
    profile.leaves = false;
    profile.credit_drop_pct = 0;
    profile.credit_back_pct = 0;
    profile.latency_min = 2;
    profile.latency_max = 6;
    bench.set_release(profile);
    for (int c = 0; c < kCarriers; ++c) {
      bench.bring_up(c, false, 3);
      bench.fill_window(c);
    }
    const uint64_t kCreditOff = 4, kFirstLeave = 30, kSecondLeave = 60, kCreditOn = 90;
    bench.set_hook([&](uint64_t cycle, SchedInputs& in, std::vector<Window>&) {
      in.credit_ok[0] = cycle < kCreditOff || cycle >= kCreditOn;
      in.win_leave_next[0] = cycle + 1 == kFirstLeave || cycle + 1 == kSecondLeave;
      in.win_leave[0] = cycle == kFirstLeave || cycle == kSecondLeave;
    });
    // dirty codewords of carrier 0 in the oldest slot only, once its credit is gone
    bench.set_traffic_hook([&](uint64_t cycle, SchedInputs& in) {
      for (int l = 0; l < kLanes; ++l) in.wr_valid[0][l] = 0;
      if (cycle >= kCreditOff + 2 && cycle < kCreditOff + 2 + kRpl) {
        int q = static_cast<int>(cycle - kCreditOff - 2);
        for (int l = 0; l < kLanes; ++l) {
          if (kLanes * q + l >= kRows) continue;
          in.wr_valid[0][l] = 1;
          in.wr_addr[0][l] = kRpl + q;
          in.wr_nonzero[0][l] = 1;
        }
      }
    });
    auto held_in_slot = [&](int slot) {
      long count = 0;
      for (int l = 0; l < kLanes; ++l)
        for (int q = 0; q < kRpl; ++q) count += bench.model().held(0, l, slot * kRpl + q);
      return count;
    };
    bench.run(kFirstLeave - 1, profile);
    long queued = 0;
    for (int l = 0; l < kLanes; ++l) queued += bench.model().queued(0, l);
    long held = held_in_slot(1);
    bench.run(1, profile);
    long left = held_in_slot(1);
    for (int l = 0; l < kLanes; ++l) left += bench.model().queued(0, l);
    bench.run(kCreditOn - kFirstLeave + 40, profile);
    bool ok = bench.errors() == 0 && held > 0 && held == queued && left == 0 && bench.dropped_stale() == 0;
    report("candidate held across a set leave is dropped", ok,
           "(" + std::to_string(held) + " held in the leaving set, " + std::to_string(left) +
               " left after its notice, " + std::to_string(bench.dropped_stale()) + " dropped for a new generation)");
  }

  // candidates held across a flush and relock never reach an engine
  {
    Bench bench(seed + 7, config);
    Profile profile;
    profile.wr_pct = 0;
    profile.leaves = false;
    profile.credit_drop_pct = 0;
    profile.credit_back_pct = 0;
    profile.latency_min = 2;
    profile.latency_max = 6;
    bench.set_release(profile);
    for (int c = 0; c < kCarriers; ++c) {
      bench.bring_up(c, false, 3);
      bench.fill_window(c);
    }
    const uint64_t kCreditOff = 4, kFlush = 30, kRelock = 40, kCreditOn = 60;
    bench.set_hook([&](uint64_t cycle, SchedInputs& in, std::vector<Window>& windows) {
      in.credit_ok[0] = cycle < kCreditOff || cycle >= kCreditOn;
      if (cycle == kFlush) {
        in.flush[0] = 1;
        in.lock[0] = 0;
      }
      if (cycle == kRelock) {
        in.lock[0] = 1;
        windows[0].fill();
      }
    });
    bench.set_traffic_hook([&](uint64_t cycle, SchedInputs& in) {
      for (int l = 0; l < kLanes; ++l) in.wr_valid[0][l] = 0;
      if (cycle >= kCreditOff + 2 && cycle < kCreditOff + 2 + kRpl) {
        int q = static_cast<int>(cycle - kCreditOff - 2);
        for (int l = 0; l < kLanes; ++l) {
          if (kLanes * q + l >= kRows) continue;
          in.wr_valid[0][l] = 1;
          in.wr_addr[0][l] = 2 * kRpl + q;
          in.wr_nonzero[0][l] = 1;
        }
      }
    });
    bench.run(kFlush, profile);
    long held = 0;
    for (int l = 0; l < kLanes; ++l) held += bench.model().queued(0, l);
    bench.run(kCreditOn - kFlush + 40, profile);
    long after = 0;
    for (int l = 0; l < kLanes; ++l) after += bench.model().queued(0, l);
    bool ok = bench.errors() == 0 && held > 0 && after == 0;
    report("candidate held across a flush is never granted", ok,
           "(" + std::to_string(held) + " held before the flush)");
  }

  // Carrier 0 has no credit, so its queues freeze on the first two positions
  // of the oldest slot. The credit returns in the cycle before that slot
  // leaves, and every lane must hold a checked head in the strobe cycle. A
  // later leave is announced and then cancelled by a flush.
  {
    Bench bench(seed + 8, config);
    Profile profile;
    profile.wr_pct = 0;
    profile.leaves = false;
    profile.credit_drop_pct = 0;
    profile.credit_back_pct = 0;
    profile.latency_min = 2;
    profile.latency_max = 6;
    bench.set_release(profile);
    for (int c = 0; c < kCarriers; ++c) {
      bench.bring_up(c, true, 3);
      bench.fill_window(c);
    }
    const uint64_t kNotice = 20, kCancelled = 60, kRelock = 70;
    bench.set_hook([&](uint64_t cycle, SchedInputs& in, std::vector<Window>& windows) {
      in.credit_ok[0] = cycle >= kNotice;
      in.win_leave_next[0] = cycle == kNotice || cycle == kCancelled;
      in.win_leave[0] = cycle == kNotice + 1;
      if (cycle == kCancelled + 1) {
        in.flush[0] = 1;
        in.lock[0] = 0;
      }
      if (cycle == kRelock) {
        in.lock[0] = 1;
        windows[0].fill();
      }
    });
    int frozen = 0;
    int checked = 0;
    int emptied = 0;
    bench.set_traffic_hook([&](uint64_t cycle, SchedInputs& in) {
      const SchedModel& model = bench.model();
      for (int l = 0; l < kLanes; ++l) {
        if (cycle == kNotice) {
          int oldest = 0;
          for (int q = 0; q < kRpl; ++q) oldest += model.held(0, l, kRpl + q);
          frozen += model.queued(0, l) == kDepth && oldest == kDepth;
        }
        if (cycle == kNotice + 1) checked += model.ranked(in, 0) && model.head_ok(in, 0, l);
        if (cycle == kCancelled + 2) emptied += model.queued(0, l) == 0;
      }
    });
    bench.run(kRelock + 40, profile);
    bool ok = bench.errors() == 0 && frozen == kLanes && checked == kLanes && emptied == kLanes;
    report("frozen queue in the oldest slot, then a leave", ok,
           "(" + std::to_string(frozen) + " lanes frozen in the oldest slot, " + std::to_string(checked) +
               " with a checked head in the strobe cycle, " + std::to_string(emptied) +
               " emptied by the flush after a notice)");
  }

  // Carrier 0 keeps SKIP_OFF and has no credit from before a flush until
  // long after its relock. kb_wmem shows the old window in the flush cycle,
  // and no position of it may be taken with the old epoch, which would stay
  // at the head while the carrier is not ranked.
  {
    Bench bench(seed + 9, config);
    Profile profile;
    profile.wr_pct = 0;
    profile.leaves = false;
    profile.credit_drop_pct = 0;
    profile.credit_back_pct = 0;
    profile.latency_min = 2;
    profile.latency_max = 6;
    bench.set_release(profile);
    for (int c = 0; c < kCarriers; ++c) {
      bench.bring_up(c, true, 3);
      bench.fill_window(c);
    }
    const uint64_t kCreditOff = 4, kFlush = 30, kRelock = 40, kCreditOn = 90;
    bench.set_hook([&](uint64_t cycle, SchedInputs& in, std::vector<Window>& windows) {
      in.credit_ok[0] = cycle < kCreditOff || cycle >= kCreditOn;
      if (cycle == kFlush) {
        in.flush[0] = 1;
        in.lock[0] = 0;
      }
      if (cycle == kRelock) {
        in.lock[0] = 1;
        windows[0].fill();
      }
    });
    long checked = 0;
    bench.set_traffic_hook([&](uint64_t cycle, SchedInputs& in) {
      if (cycle < kRelock + 4 || cycle >= kCreditOn) return;
      for (int l = 0; l < kLanes; ++l) checked += bench.model().head_ok(in, 0, l);
    });
    bench.run(kCreditOn + 40, profile);
    long owed = static_cast<long>(kCreditOn - kRelock - 4) * kLanes;
    bool ok = bench.errors() == 0 && checked == owed;
    report("unranked through a flush and relock", ok,
           "(" + std::to_string(checked) + " of " + std::to_string(owed) +
               " lane-cycles with a checked head while unranked after the relock)");
  }

  // sharing of spare slots by weight over 64 intervals
sharing:

  if (kCarriers == 4) {
    int sets[3][4] = {{1, 2, 3, 4}, {10, 255, 60, 31}, {0, 255, 255, 255}};
    for (auto& set : sets) {
      std::vector<int> weights(set, set + 4);
      std::string name = "weights " + std::to_string(weights[0]) + ":" + std::to_string(weights[1]) +
                         ":" + std::to_string(weights[2]) + ":" + std::to_string(weights[3]) +
                         " within 5%";
      if (!selected(name)) continue;
      Bench bench(seed + 5 + weights[1], config);
      Profile profile;
      profile.saturate = true;
      profile.leaves = false;
      profile.latency_min = 2;
      profile.latency_max = full ? 12 : 5;
      bench.set_release(profile);
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, true, weights[c]);
        bench.fill_window(c);
      }
      bench.run(kInterval, profile);
      measure_shares(bench, profile, name, {0, 1, 2, 3}, weights, true, nullptr);
    }
  }

  // Refill cases at four carriers. Carrier 0 keeps work below its floor
  // through write reports aimed at it while the others are saturated.
  if (kCarriers == 4) {
    std::mt19937 aim(seed + 11);
    // one nonzero write report per listed lane and cycle, at a random row of an active set
    auto light_reports = [&](SchedInputs& in, int c, const std::vector<int>& lanes) {
      for (int l = 0; l < kLanes; ++l) in.wr_valid[c][l] = 0;
      for (int l : lanes) {
        int addr;
        do {
          addr = kRpl + static_cast<int>(aim() % (5 * kRpl));
        } while (kLanes * (addr % kRpl) + l >= kRows);
        in.wr_valid[c][l] = 1;
        in.wr_addr[c][l] = addr;
        in.wr_nonzero[c][l] = 1;
      }
    };
    Profile profile;
    profile.saturate = true;
    profile.leaves = false;
    profile.wr_pct = 0;
    profile.latency_min = 2;
    profile.latency_max = full ? 12 : 5;

    // A weight-255 carrier below its floor with work in two lanes must not
    // set M for the saturated carriers of weights 1, 2 and 4.
    std::string name = "weights 255:1:2:4, carrier 0 below its floor";
    if (selected(name)) {
      Bench bench(seed + 21, config);
      bench.set_release(profile);
      std::vector<int> weights = {255, 1, 2, 4};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, c != 0, weights[c]);
        bench.fill_window(c);
      }
      int low = 0;
      int high = 0;
      bench.set_traffic_hook([&](uint64_t, SchedInputs& in) {
        light_reports(in, 0, {0, 1});
        for (int c = 0; c < kCarriers; ++c) {
          low = std::min(low, bench.model().deficit_low(c));
          high = std::max(high, bench.model().deficit_high(c));
        }
      });
      bench.run(kInterval, profile);
      measure_shares(bench, profile, name + " within 5%", {1, 2, 3}, weights, false, [&](std::string& note) {
        int most = 0;
        for (int slots : bench.completed(0)) most = std::max(most, slots);
        note += " carrier 0 at most " + std::to_string(most) + ", deficits " + std::to_string(low) + " to " +
                std::to_string(high);
        return most < kFloor && low > kDeficitMin;
      });
    }

    // A carrier with light work below its floor for 32 intervals banks at
    // most CARRIERS slots of refills in a lane, and once saturated the spare slots of
    // the next 64 intervals still follow the weights.
    name = "refill cap, carrier 0 light for 32 intervals";
    if (selected(name)) {
      Bench bench(seed + 22, config);
      bench.set_release(profile);
      std::vector<int> weights = {4, 4, 4, 4};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, c != 0, weights[c]);
        bench.fill_window(c);
      }
      bool light = true;
      int banked = 0;
      bench.set_traffic_hook([&](uint64_t, SchedInputs& in) {
        if (light) {
          light_reports(in, 0, {static_cast<int>(aim() % kLanes)});
          banked = std::max(banked, bench.model().deficit_high(0));
        }
      });
      bench.run(32 * kInterval, profile);
      int most = 0;
      for (int slots : bench.completed(0)) most = std::max(most, slots);
      light = false;
      bench.bring_up(0, true, weights[0]);
      bench.run(kInterval, profile);
      // a refill raises no lane deficit above CARRIERS slots
      int cap = kCarriers * kCost;
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, [&](std::string& note) {
        note += " light at most " + std::to_string(most) + " slots, banked " + std::to_string(banked) + " of " +
                std::to_string(cap);
        return most < kFloor && banked <= cap;
      });
    }

    // Carrier 3 is active without work for one interval and then saturated.
    name = "weights 1:2:3:4, carrier 3 idle for an interval";
    if (selected(name)) {
      Bench bench(seed + 23, config);
      bench.set_release(profile);
      std::vector<int> weights = {1, 2, 3, 4};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, true, weights[c]);
        bench.fill_window(c);
      }
      bench.run(4 * kInterval, profile);
      bench.bring_up(3, false, weights[3]);
      bench.run(kInterval, profile);
      bench.bring_up(3, true, weights[3]);
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, nullptr);
    }

    // The weights change at an interval boundary after 8 intervals of
    // saturation. A deficit earned at the old weight must not be paid out at
    // the new one.
    name = "weights 255:1:255:1 changed to 1:255:1:255";
    if (selected(name)) {
      Bench bench(seed + 24, config);
      bench.set_release(profile);
      std::vector<int> before = {255, 1, 255, 1};
      std::vector<int> weights = {1, 255, 1, 255};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, true, before[c]);
        bench.fill_window(c);
      }
      bench.run(8 * kInterval, profile);
      for (int c = 0; c < kCarriers; ++c) bench.set_weight(c, weights[c]);
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, nullptr);
    }

    // A saturated carrier of weight 0 takes the spare slots that the others,
    // with work in two lanes each, leave. It owes nothing for them once its
    // weight becomes 1 and every carrier is saturated.
    name = "weight 0 with spare slots, then 1:255:255:255";
    if (selected(name)) {
      Bench bench(seed + 25, config);
      bench.set_release(profile);
      std::vector<int> weights = {1, 255, 255, 255};
      bench.bring_up(0, true, 0);
      for (int c = 1; c < kCarriers; ++c) bench.bring_up(c, false, weights[c]);
      for (int c = 0; c < kCarriers; ++c) bench.fill_window(c);
      bool light = true;
      int lowest = 0;
      int highest = 0;
      bench.set_traffic_hook([&](uint64_t, SchedInputs& in) {
        if (!light) return;
        for (int c = 1; c < kCarriers; ++c) light_reports(in, c, {0, 1});
        lowest = std::min(lowest, bench.model().deficit_low(0));
        highest = std::max(highest, bench.model().deficit_high(0));
      });
      bench.run(8 * kInterval, profile);
      light = false;
      for (int c = 0; c < kCarriers; ++c) bench.bring_up(c, true, weights[c]);
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, [&](std::string& note) {
        note += " weight-0 deficit " + std::to_string(lowest) + " to " + std::to_string(highest);
        return lowest == 0 && highest == 0;
      });
    }

    // Carrier 0 of weight 255 has work in lanes 0 and 1 for 8 intervals and
    // is then saturated. Refills taken below the floor must not be spent
    // ahead of the others.
    name = "weights 255:1:2:4, carrier 0 in two lanes, then saturated";
    if (selected(name)) {
      Bench bench(seed + 26, config);
      bench.set_release(profile);
      std::vector<int> weights = {255, 1, 2, 4};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, c != 0, weights[c]);
        bench.fill_window(c);
      }
      bool light = true;
      bench.set_traffic_hook([&](uint64_t, SchedInputs& in) {
        if (light) light_reports(in, 0, {0, 1});
      });
      bench.run(8 * kInterval, profile);
      light = false;
      bench.bring_up(0, true, weights[0]);
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, nullptr);
    }

    // Carrier 1 of weight 255 holds credit in one cycle of 8 for 8 intervals
    // and is then saturated. A carrier throttled by its own flips throttles
    // only itself, also afterwards.
    name = "weights 1:255:1:1, carrier 1 credited one cycle in 8";
    if (selected(name)) {
      Bench bench(seed + 27, config);
      bench.set_release(profile);
      std::vector<int> weights = {1, 255, 1, 1};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, true, weights[c]);
        bench.fill_window(c);
      }
      const uint64_t kThrottled = 8 * kInterval;
      bench.set_hook([&](uint64_t cycle, SchedInputs& in, std::vector<Window>&) {
        in.credit_ok[1] = cycle >= kThrottled || cycle % 8 == 0;
      });
      bench.run(kThrottled, profile);
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, nullptr);
    }

    // Carrier 1 of weight 255 has work in lanes 0 to 7 only for 16 intervals
    // and is then saturated. The weight-1 carriers meanwhile take the spare
    // slots of lanes 8 to 15 and are charged for them, and that debt must not
    // hold them below their shares afterwards.
    name = "weights 1:255:1:1, carrier 1 in lanes 0 to 7";
    if (selected(name)) {
      Bench bench(seed + 29, config);
      bench.set_release(profile);
      std::vector<int> weights = {1, 255, 1, 1};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, c != 1, weights[c]);
        bench.fill_window(c);
      }
      bool light = true;
      int lowest = 0;
      bench.set_traffic_hook([&](uint64_t, SchedInputs& in) {
        if (!light) return;
        light_reports(in, 1, {0, 1, 2, 3, 4, 5, 6, 7});
        for (int c : {0, 2, 3}) lowest = std::min(lowest, bench.model().deficit_low(c));
      });
      bench.run(16 * kInterval, profile);
      light = false;
      std::string owed;
      for (int c : {0, 2, 3})
        owed += (owed.empty() ? "" : " ") + std::to_string(bench.model().deficit_low(c)) + ".." +
                std::to_string(bench.model().deficit_high(c));
      bench.bring_up(1, true, weights[1]);
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, [&](std::string& note) {
        note += " weight-1 deficits " + owed + " when saturated, lowest " + std::to_string(lowest);
        return true;
      });
    }

    // Carrier 0 of weight 1 is saturated but without credit in one cycle of
    // N. A cycle without credit must not pay its debt: the carriers that
    // always have credit stay within 5% of their shares and the throttled
    // carrier gets no more than its share.
    for (int period : {8, 975}) {
      name = "weights 1:255:255:255, carrier 0 without credit one cycle in " + std::to_string(period);
      if (!selected(name)) continue;
      Bench bench(seed + 30 + period, config);
      bench.set_release(profile);
      std::vector<int> weights = {1, 255, 255, 255};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, true, weights[c]);
        bench.fill_window(c);
      }
      bench.set_hook([&](uint64_t cycle, SchedInputs& in, std::vector<Window>&) {
        in.credit_ok[0] = cycle % period != 0;
      });
      bench.run(2 * kInterval, profile);
      throttled = {0};
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, nullptr);
      throttled.clear();
    }

    // Carrier 0 of weight 255 with one report per lane in every second cycle
    // banks refills in its floor group while the carriers of weights 1, 255
    // and 255 beside it are eligible, for 8 intervals, and is then
    // saturated. The weight-1 carrier must still get its share afterwards.
    name = "weights 255:1:255:255, carrier 0 light, then saturated";
    if (selected(name)) {
      Bench bench(seed + 31, config);
      bench.set_release(profile);
      std::vector<int> weights = {255, 1, 255, 255};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, c != 0, weights[c]);
        bench.fill_window(c);
      }
      bool light = true;
      int banked = 0;
      std::vector<int> all_lanes;
      for (int l = 0; l < kLanes; ++l) all_lanes.push_back(l);
      bench.set_traffic_hook([&](uint64_t cycle, SchedInputs& in) {
        if (!light) return;
        light_reports(in, 0, cycle % 2 == 0 ? all_lanes : std::vector<int>());
        banked = std::max(banked, bench.model().deficit_high(0));
      });
      bench.run(8 * kInterval, profile);
      light = false;
      bench.bring_up(0, true, weights[0]);
      measure_shares(bench, profile, name + " within 5%", {0, 1, 2, 3}, weights, false, [&](std::string& note) {
        char text[64];
        std::snprintf(text, sizeof text, " carrier 0 banked %.2f slots in a lane", banked / double(kCost));
        note += text;
        return true;
      });
    }

    // A carrier of weight 255 in the floor group beside a carrier of weight
    // 1 alone eligible banks CARRIERS refills of 1,024 W in a lane, and its
    // ranking key, the deficit plus the refill, then passes the largest
    // deficit. The RTL must order it as the model does.
    name = "weight 255 banked beside weight 1, largest keys";
    if (selected(name)) {
      Bench bench(seed + 32, config);
      bench.set_release(profile);
      bench.bring_up(0, false, 255);
      bench.bring_up(1, true, 1);
      bench.fill_window(0);
      bench.fill_window(1);
      std::vector<int> all_lanes;
      for (int l = 0; l < kLanes; ++l) all_lanes.push_back(l);
      long largest = 0;
      long decided = 0;
      bench.set_traffic_hook([&](uint64_t cycle, SchedInputs& in) {
        light_reports(in, 0, cycle % 3 == 0 ? all_lanes : std::vector<int>());
        for (int l = 0; l < kLanes; ++l) {
          long key = static_cast<long>(bench.model().deficit(0, l)) + bench.model().refill(0, l);
          largest = std::max(largest, key);
          if (key >= kDeficitMax && bench.model().queued(0, l) && !bench.model().floor_lane(0, l)) ++decided;
        }
      });
      bench.run(4 * kInterval, profile);
      bool ok = bench.errors() == 0 && decided > 0;
      report(name, ok,
             "(largest key " + std::to_string(largest) + ", " + std::to_string(decided) +
                 " lane-cycles with a key past the largest deficit and a candidate outside the floor group)");
    }

    // Four saturated carriers whose oldest set leaves once per interval, in
    // the same interval cycle for all. A carrier with many ready codewords in
    // a lane must hold a checked head there in every cycle, leave or not. The
    // rows of each block come one per cycle before its notice, and the
    // judging backlog walks from 0 to 63. Where the cutoff is built, no grant
    // of a leaving set may come within 16 + W cycles of its leave, W the
    // backlog two cycles before the grant. Where it is not, no carrier is
    // ever closing.
    name = "saturated carriers keep a checked head across a set leave";
    if (selected(name)) {
      Bench bench(seed + 28, config);
      Profile leaving = profile;
      leaving.leaves = true;
      leaving.block_min = kInterval;
      leaving.block_max = kInterval;
      leaving.fast_rows_pct = 100;
      leaving.backlog_step_pct = 50;
      leaving.latency_min = full ? 12 : 3;
      leaving.latency_max = full ? 14 : 5;
      bench.set_release(leaving);
      std::vector<int> weights = {1, 255, 1, 255};
      for (int c = 0; c < kCarriers; ++c) {
        bench.bring_up(c, true, weights[c]);
        bench.fill_window(c);
      }
      bench.run(2 * kInterval, leaving);
      long lost = 0;
      long leaves = 0;
      std::vector<long> near(4, 0);
      std::vector<uint64_t> left(kCarriers, 0);
      const bool cutoff = bench.model().cutoff();
      std::vector<long> last_grant(kCarriers, -1);
      std::vector<int> grant_backlog(kCarriers, 0);
      std::vector<std::deque<int>> backlog(kCarriers);
      long timed = 0, inside = 0, late = 0, closing = 0, slack = -1;
      bench.set_traffic_hook([&](uint64_t cycle, SchedInputs& in) {
        SchedDecision d = bench.model().decide(in);
        for (int c = 0; c < kCarriers; ++c) {
          if (in.win_leave[c]) {
            ++leaves;
            left[c] = cycle;
          }
          for (int l = 0; l < kLanes; ++l) {
            if (bench.model().head_ok(in, c, l)) continue;
            ++lost;
            if (left[c] && cycle - left[c] < 4) ++near[cycle - left[c]];
          }
          // the last grant of the oldest set before its leave
          backlog[c].push_back(in.result_backlog[c]);
          if (backlog[c].size() > 3) backlog[c].pop_front();
          closing += bench.model().closing(c);
          for (int l = 0; l < kLanes; ++l) {
            if (d.carrier[l] != c || d.addr[l] / kRpl != in.win_oldest[c]) continue;
            last_grant[c] = static_cast<long>(cycle);
            grant_backlog[c] = backlog[c].front();
          }
          if (!bench.model().leaving(in, c) || last_grant[c] < 0) continue;
          ++timed;
          long lead = static_cast<long>(cycle) - last_grant[c];
          long over = lead - (16 + grant_backlog[c]);
          inside += over < 0;
          late += lead < 16;
          if (slack < 0 || over < slack) slack = over;
          last_grant[c] = -1;
        }
      });
      bench.run(16 * kInterval, leaving);
      bool ok = bench.errors() == 0 && lost == 0 && timed > 0 && (cutoff ? inside == 0 : closing == 0);
      std::string cut = cutoff ? std::to_string(inside) + " of " + std::to_string(timed) +
                                     " timed leaves with a grant of the leaving set inside 16 + W, the last at least " +
                                     std::to_string(slack) + " cycles ahead of it"
                               : "cutoff not built, " + std::to_string(late) + " of " + std::to_string(timed) +
                                     " timed leaves with a grant of the leaving set in its last 16 cycles";
      report(name, ok,
             "(" + std::to_string(lost) + " lane-cycles without a checked head, " +
                 std::to_string(near[0] + near[1] + near[2] + near[3]) + " of them in the four cycles from a leave, " +
                 std::to_string(near[0]) + " " + std::to_string(near[1]) + " " + std::to_string(near[2]) + " " +
                 std::to_string(near[3]) + " from L to L + 3, " + std::to_string(leaves) + " leaves, " + cut + ")");
    }
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
