#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vkb_wmem.h"
#include "verilated.h"

#ifndef T_ROWS
#define T_ROWS 64
#endif
#ifndef T_LANES
#define T_LANES 16
#endif
#ifndef T_SD_CREDITS
#define T_SD_CREDITS 6
#endif
#ifndef T_FT_CREDITS
#define T_FT_CREDITS 6
#endif
#ifndef T_SCALE
#define T_SCALE 1
#endif

namespace {

constexpr int kRows = T_ROWS;
constexpr int kLanes = T_LANES;
constexpr int kSdCredits = T_SD_CREDITS;
constexpr int kFtCredits = T_FT_CREDITS;
constexpr int kSlots = 6;
constexpr int kFlipBanks = 24;
constexpr int kSlotW = 3;
constexpr int kRowW = 9;
constexpr int kSynW = 32;
constexpr int kGenW = 4;

constexpr int clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

constexpr int kQW = clog2((kRows + kLanes - 1) / kLanes);
constexpr int kRpl = 1 << kQW;
constexpr int kAddrW = kSlotW + kQW;
constexpr int kDepth = kSlots * kRpl;
constexpr int kClears = kSlots * kRpl;
constexpr int kWords = (kRows + 31) / 32;

// timing promised by the unit
constexpr int kRetLat = 2;
constexpr int kRdLat = 2;
constexpr int kLft = 2 * kFtCredits + 1 + kFtCredits % 2;
// kb_supd offers a validated toggle at most this many cycles after validation
constexpr int kSLat = 7;
// a row counts as retired from kGuard cycles before its read, one cycle after its guard strobe
constexpr int kGuard = 1 + kSLat + 19;
constexpr int kLead = kGuard + 1;
// toggles of the guard carry case aim at these rows of the next block
constexpr int kCarryRows = 26;

// mock kb_syn latency from row move to delta
constexpr int kSynLat = 3;

// bit access on verilated ports of any width
template <typename T>
void put_bits(T& signal, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    uint64_t word = static_cast<uint64_t>(signal);
    word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
    signal = static_cast<T>(word);
  } else {
    for (int index = 0; index < width; index++) {
      int bit = lsb + index;
      uint32_t& word = signal[bit / 32];
      if ((value >> index) & 1) {
        word |= 1u << (bit % 32);
      } else {
        word &= ~(1u << (bit % 32));
      }
    }
  }
}

template <typename T>
uint64_t get_bits(const T& signal, int lsb, int width) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    return (static_cast<uint64_t>(signal) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (int index = 0; index < width; index++) {
      int bit = lsb + index;
      value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << index;
    }
    return value;
  }
}

using Row = std::vector<uint32_t>;

Row zero_row() { return Row(kWords, 0); }

template <typename T>
void put_row(T& signal, const Row& row) {
  for (int word = 0; word < kWords; word++) {
    int width = std::min(32, kRows - 32 * word);
    put_bits(signal, 32 * word, width, row[word]);
  }
}

template <typename T>
Row get_row(const T& signal) {
  Row row = zero_row();
  for (int word = 0; word < kWords; word++) {
    int width = std::min(32, kRows - 32 * word);
    row[word] = static_cast<uint32_t>(get_bits(signal, 32 * word, width));
  }
  return row;
}

struct Knobs {
  const char* name = "random";
  uint64_t seed = 1;
  long cycles = 20000;
  double p_row = 0.7;         // a new row is offered
  double p_sd = 0.3;          // a lane sends a delta
  double p_ft = 0.5;          // toggle attempts per cycle (times four)
  double p_rd = 0.3;          // a lane issues a read
  double p_stale = 0.05;      // a delta carries a stale generation or slot
  double p_merge = 0.3;       // a delta meets the kb_syn delta of the cycle
  double p_focus = 0.0;       // deltas and reads aim at one entry per lane
  double p_toggle_run = 0.0;  // toggles repeat one row in consecutive cycles
  double p_arrival_bank = 0.0;  // toggles aim at the bank of the next arriving row
  double p_leave_delta = 0.0;   // deltas to the leaving slot in the cycle of the leave
  int retire_delay = 4;         // cycles from the completion of block b + 5 to the reads of block b
  int retire_pace = 0;          // 0: floor(19 r / 10), 1: random 1 to 3 cycles, 2: every cycle
  std::vector<int> read_gaps;   // idle cycles between the reads of two blocks, in turn
  std::vector<long> flushes;    // cycles of a flush
  double p_flush = 0.0;         // random flush per cycle
  bool zero_reads = false;      // no deltas at all, every read returns zero
  int quiet_period = 700;
  int quiet_length = 24;
  bool guard_fill = false;      // one flip bank kept full of toggles just outside the guard
  bool next_block_fill = false;  // toggles of the first rows of the next block near the end of a block's reads
                                 // and through the read gap
  int drain_lane = -1;          // lane read every cycle and sent a delta whenever it has credit
  double p_stale_toggle = 0.0;  // toggles into rewritten rows, which kb_wmem must drop
  bool explicit_only = false;   // run only when named with +test=
};

struct PendingToggle {
  long cycle;
  int bank;
  int row;
  int col;
  int gen;
};

struct SynEvent {
  long cycle;
  int row;
  int slot;
  int gen;
  uint32_t delta;
  bool last;
};

struct Expect {
  long cycle;
  int lane;
  uint32_t value;
  int entry;
};

struct RetExpect {
  long cycle;
  Row data;
  Row flip;
};

struct ReadEvent {
  long cycle;
  int block;
  int row;
};

class Bench {
 public:
  Bench(VerilatedContext* context, Vkb_wmem* top) : context_(context), top_(top) {}

  bool run(const Knobs& knobs);

 private:
  VerilatedContext* context_;
  Vkb_wmem* top_;
  Knobs knobs_;
  std::mt19937_64 rng_;
  long cycle_ = 0;
  int errors_ = 0;
  long moves_ = 0;
  long last_move_ = 0;
  long deltas_ = 0;
  long reads_checked_ = 0;
  long rets_checked_ = 0;
  long toggles_ = 0;
  long quiet_checks_ = 0;
  long leaves_ = 0;
  long flushes_ = 0;
  long guard_toggles_ = 0;
  long stale_toggles_ = 0;
  long drain_deltas_ = 0;
  long drain_cycles_ = 0;
  std::deque<PendingToggle> guard_queue_;

  // window model
  int epoch_ = 0;
  int gen_[kSlots] = {};
  int forming_set_ = 1;
  int clear_left_ = 0;
  bool wait_activate_ = false;
  long expect_leave_ = -1;

  // blocks
  int source_block_ = 0;
  int source_row_ = 0;
  bool pending_ = false;
  Row pending_data_;
  int last_complete_ = -1;
  std::map<int, long> done_cycle_;
  std::map<int, int> reads_;

  // guard sequence of kb_out, and the reads that follow it kLead cycles later
  int ret_block_ = 0;
  int ret_row_ = 0;
  long ret_next_ = -1;
  long ret_start_ = -1;
  long guard_last_ = -1;
  int gap_index_ = 0;
  int guard_strobe_block_ = -1;
  int guard_strobe_row_ = 0;
  int guard_block_ = 0;
  int guard_ng_ = 0;
  std::deque<ReadEvent> read_plan_;
  int ret_read_block_ = -1;
  int ret_read_rows_ = 0;
  std::map<int, int> gap_seen_;
  long carry_cycles_ = 0;
  long carry_idle_ = 0;

  // planes
  std::vector<Row> data_[kSlots];
  std::vector<Row> flip_[kSlots];

  // syndrome store
  uint32_t syndrome_[kLanes][kDepth] = {};
  bool reported_[kLanes][kDepth] = {};
  bool report_nonzero_[kLanes][kDepth] = {};
  long last_delta_ = 0;

  // stimulus state
  std::deque<SynEvent> syn_queue_;
  std::deque<Expect> read_expect_;
  std::deque<RetExpect> ret_expect_;
  int sd_credits_[kLanes] = {};
  int ft_credits_[kFlipBanks] = {};
  int focus_q_[kLanes] = {};
  int run_bank_ = -1;
  int run_row_ = 0;
  int run_left_ = 0;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int pick(int count) { return static_cast<int>(rng_() % static_cast<uint64_t>(count)); }
  uint32_t random32() { return static_cast<uint32_t>(rng_()); }

  void fail(const char* what, long detail = 0, long more = 0) {
    if (errors_ < 20) {
      std::printf("  cycle %ld: %s (%ld, %ld)\n", cycle_, what, detail, more);
    }
    errors_++;
  }

  bool clearing() const { return clear_left_ > 0; }
  int slot_of_set(int set) const { return set % kSlots; }
  int oldest_set() const { return std::max(1, forming_set_ - 5); }

  unsigned active_mask() const {
    unsigned mask = 0;
    for (int set = std::max(1, forming_set_ - 5); set < forming_set_; set++) {
      mask |= 1u << slot_of_set(set);
    }
    return mask;
  }

  bool in_window(int slot) const {
    return ((active_mask() >> slot) & 1) || slot == slot_of_set(forming_set_);
  }

  bool delta_current(int slot, int gen, bool flush) const {
    return !clearing() && !flush && slot < kSlots && in_window(slot) && gen == gen_[slot];
  }

  int row_of(int lane, int q) const { return q * kLanes + lane; }

  // no rows or deltas at the end of each quiet period, while the reads sweep the store
  bool in_quiet_period() const {
    return (cycle_ % knobs_.quiet_period) >= knobs_.quiet_period - knobs_.quiet_length;
  }

  // stamp of a toggle: the forming slot still holds the retiring block of the set that left
  int block_gen(int slot) const {
    return slot == slot_of_set(forming_set_) ? (gen_[slot] + 15) % 16 : gen_[slot];
  }
  // the guard as kb_wmem shows it in this cycle
  bool retired(int block, int row) const {
    return block < guard_block_ || (block == guard_block_ && row < guard_ng_);
  }
  int reads_of(int block) const {
    auto found = reads_.find(block);
    return found == reads_.end() ? 0 : found->second;
  }

  Row random_row() {
    Row row = zero_row();
    for (int word = 0; word < kWords; word++) row[word] = random32();
    if (kRows % 32) row[kWords - 1] &= (1u << (kRows % 32)) - 1;
    return row;
  }

  void restart_window();
  void reset_model();
  void reset_dut();
  void zero_slot(int slot);
  void step();
  void drive_rows();
  void drive_retirement();
  void drive_syn(bool flush, int& syn_lane, int& syn_addr);
  void drive_deltas(bool flush, int syn_lane, int syn_addr);
  void drive_toggles();
  void put_toggle(int bank, int row, int col, int gen);
  void drive_reads();
  void check_outputs(bool flush);
  void quiet_check();
};

// the window, the arriving and retiring blocks and the syndrome store as they are after a flush
void Bench::restart_window() {
  forming_set_ = 1;
  clear_left_ = kClears;
  wait_activate_ = false;
  expect_leave_ = -1;
  source_block_ = 0;
  source_row_ = 0;
  pending_ = false;
  last_complete_ = -1;
  done_cycle_.clear();
  reads_.clear();
  ret_block_ = 0;
  ret_next_ = -1;
  guard_last_ = -1;
  guard_block_ = 0;
  guard_ng_ = 0;
  read_plan_.clear();
  run_left_ = 0;
  guard_queue_.clear();
  for (int slot = 0; slot < kSlots; slot++) zero_slot(slot);
}

void Bench::reset_model() {
  epoch_ = 0;
  for (int slot = 0; slot < kSlots; slot++) gen_[slot] = 0;
  restart_window();
  ret_row_ = 0;
  ret_start_ = -1;
  gap_index_ = 0;
  for (int slot = 0; slot < kSlots; slot++) {
    data_[slot].assign(kRows, zero_row());
    flip_[slot].assign(kRows, zero_row());
  }
  for (int lane = 0; lane < kLanes; lane++) {
    sd_credits_[lane] = kSdCredits;
    focus_q_[lane] = 0;
  }
  for (int bank = 0; bank < kFlipBanks; bank++) ft_credits_[bank] = kFtCredits;
  syn_queue_.clear();
  read_expect_.clear();
  ret_expect_.clear();
}

void Bench::zero_slot(int slot) {
  for (int lane = 0; lane < kLanes; lane++) {
    for (int q = 0; q < kRpl; q++) {
      int entry = slot * kRpl + q;
      syndrome_[lane][entry] = 0;
      reported_[lane][entry] = false;
      report_nonzero_[lane][entry] = false;
    }
  }
}

void Bench::reset_dut() {
  top_->rst_n = 0;
  top_->flush = 0;
  top_->row_valid = 0;
  top_->ret_valid = 0;
  top_->guard_valid = 0;
  top_->syn_valid = 0;
  put_bits(top_->sd_valid, 0, kLanes, 0);
  put_bits(top_->ft_valid, 0, kFlipBanks, 0);
  put_bits(top_->rd_valid, 0, kLanes, 0);
  for (int index = 0; index < 3; index++) {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }
  top_->rst_n = 1;
}

void Bench::drive_rows() {
  bool quiet = in_quiet_period();
  if (!pending_ && !quiet && uniform() < knobs_.p_row) {
    pending_ = true;
    pending_data_ = random_row();
  }
  top_->row_valid = pending_;
  put_row(top_->row_data, pending_ ? pending_data_ : zero_row());
  top_->row_index = source_row_;
  top_->row_block0 = source_block_ == 0;
}

void Bench::drive_retirement() {
  // guard strobes
  top_->guard_valid = 0;
  guard_strobe_block_ = -1;
  if (ret_next_ < 0) {
    auto found = done_cycle_.find(ret_block_ + 5);
    bool gapped = !knobs_.read_gaps.empty() && guard_last_ >= 0;
    if (gapped) found = done_cycle_.find(ret_block_ + 4);
    if (found != done_cycle_.end()) {
      ret_start_ = std::max(found->second + knobs_.retire_delay, cycle_);
      if (gapped) {
        int gap = knobs_.read_gaps[gap_index_ % knobs_.read_gaps.size()];
        ret_start_ = std::max(ret_start_, guard_last_ + 1 + gap);
      }
      ret_next_ = ret_start_;
      ret_row_ = 0;
    }
  }
  if (ret_next_ >= 0 && cycle_ >= ret_next_) {
    if (ret_row_ == 0 && guard_last_ >= 0) {
      gap_seen_[static_cast<int>(cycle_ - guard_last_ - 1)]++;
      gap_index_++;
    }
    top_->guard_valid = 1;
    top_->guard_slot = ret_block_ % kSlots;
    top_->guard_row = ret_row_;
    guard_strobe_block_ = ret_block_;
    guard_strobe_row_ = ret_row_;
    read_plan_.push_back({cycle_ + kLead, ret_block_, ret_row_});
    ret_row_++;
    if (ret_row_ == kRows) {
      ret_block_++;
      ret_next_ = -1;
      guard_last_ = cycle_;
    } else if (knobs_.retire_pace == 0) {
      ret_next_ = ret_start_ + (19L * ret_row_) / 10;
    } else if (knobs_.retire_pace == 1) {
      ret_next_ = cycle_ + 1 + pick(3);
    } else {
      ret_next_ = cycle_ + 1;
    }
  }

  // reads
  top_->ret_valid = 0;
  ret_read_block_ = -1;
  if (!read_plan_.empty() && read_plan_.front().cycle == cycle_) {
    ReadEvent read = read_plan_.front();
    read_plan_.pop_front();
    int slot = read.block % kSlots;
    top_->ret_valid = 1;
    top_->ret_slot = slot;
    top_->ret_row = read.row;
    ret_expect_.push_back({cycle_ + kRetLat, data_[slot][read.row], flip_[slot][read.row]});
    ret_read_block_ = read.block;
    ret_read_rows_ = read.row + 1;
  }
}

void Bench::drive_syn(bool flush, int& syn_lane, int& syn_addr) {
  top_->syn_valid = 0;
  syn_lane = -1;
  syn_addr = -1;
  if (syn_queue_.empty() || syn_queue_.front().cycle != cycle_) return;
  SynEvent event = syn_queue_.front();
  syn_queue_.pop_front();
  top_->syn_valid = 1;
  top_->syn_row = event.row;
  top_->syn_slot = event.slot;
  top_->syn_gen = event.gen;
  top_->syn_delta = event.delta;
  top_->syn_last = event.last;
  int lane = event.row % kLanes;
  int entry = event.slot * kRpl + event.row / kLanes;
  if (delta_current(event.slot, event.gen, flush)) {
    syndrome_[lane][entry] ^= event.delta;
    last_delta_ = cycle_;
    deltas_++;
    syn_lane = lane;
    syn_addr = entry;
    if (event.last) expect_leave_ = cycle_ + 1;
  }
}

void Bench::drive_deltas(bool flush, int syn_lane, int syn_addr) {
  bool quiet = in_quiet_period();
  bool leave_now = expect_leave_ == cycle_;
  for (int lane = 0; lane < kLanes; lane++) {
    sd_credits_[lane] += static_cast<int>(get_bits(top_->sd_credit, lane, 1));
    put_bits(top_->sd_valid, lane, 1, 0);
    bool drain = lane == knobs_.drain_lane;
    if (drain && !quiet && !clearing() && active_mask()) drain_cycles_++;
    if (knobs_.zero_reads || quiet || sd_credits_[lane] == 0) continue;
    bool leave_delta = leave_now && uniform() < knobs_.p_leave_delta;
    if (!leave_delta && !drain && uniform() >= knobs_.p_sd) continue;

    int slot = -1;
    int q = 0;
    int gen = 0;
    if (lane == syn_lane && uniform() < knobs_.p_merge) {
      slot = syn_addr / kRpl;
      q = syn_addr % kRpl;
      gen = gen_[slot];
    } else {
      std::vector<int> open;
      for (int index = 0; index < kSlots; index++) {
        if (in_window(index)) open.push_back(index);
      }
      slot = leave_delta ? slot_of_set(oldest_set()) : open[pick(static_cast<int>(open.size()))];
      q = pick(kRpl);
      if (uniform() < knobs_.p_focus) q = focus_q_[lane];
      gen = gen_[slot];
      if (uniform() < knobs_.p_stale) {
        if (uniform() < 0.5) {
          // an older generation; kb_supd never holds a newer one
          gen = (gen + 15 - pick(4)) % 16;
        } else {
          slot = pick(kSlots);
          gen = gen_[slot];
        }
      }
    }
    if (row_of(lane, q) >= kRows) continue;
    int entry = slot * kRpl + q;
    uint32_t delta = random32();
    put_bits(top_->sd_valid, lane, 1, 1);
    put_bits(top_->sd_addr, lane * kAddrW, kAddrW, entry);
    put_bits(top_->sd_gen, lane * kGenW, kGenW, gen);
    put_bits(top_->sd_delta, lane * kSynW, kSynW, delta);
    sd_credits_[lane]--;
    if (delta_current(slot, gen, flush)) {
      syndrome_[lane][entry] ^= delta;
      last_delta_ = cycle_;
      deltas_++;
    }
    if (drain && !clearing() && active_mask()) drain_deltas_++;
  }
}

void Bench::put_toggle(int bank, int row, int col, int gen) {
  put_bits(top_->ft_valid, bank, 1, 1);
  put_bits(top_->ft_row, bank * kRowW, kRowW, row);
  put_bits(top_->ft_col, bank * kRowW, kRowW, col);
  put_bits(top_->ft_gen, bank * kGenW, kGenW, gen);
}

void Bench::drive_toggles() {
  bool used[kFlipBanks] = {};
  for (int bank = 0; bank < kFlipBanks; bank++) {
    ft_credits_[bank] += static_cast<int>(get_bits(top_->ft_credit, bank, 1));
  }
  put_bits(top_->ft_valid, 0, kFlipBanks, 0);

  // blocks of active sets, in rows the guard has not reached
  int first = std::max(1, forming_set_ - 5) - 1;
  int arriving = forming_set_;
  auto legal_row = [&](int block, int row) {
    if (forming_set_ < 2 || block < first || block >= arriving || row >= kRows) return false;
    return !retired(block, row);
  };

  auto send = [&](int block, int row) {
    int slot = block % kSlots;
    int bank = slot * 4 + row % 4;
    if (used[bank] || ft_credits_[bank] == 0) return false;
    int col = pick(kRows);
    used[bank] = true;
    ft_credits_[bank]--;
    put_toggle(bank, row, col, block_gen(slot));
    if (!clearing() && !top_->flush) {
      flip_[slot][row][col / 32] ^= 1u << (col % 32);
      toggles_++;
    }
    return true;
  };

  // dropped toggles while the store clears
  if (clearing()) {
    if (uniform() < knobs_.p_ft) {
      int bank = pick(kFlipBanks);
      int row = (bank % 4) + 4 * pick(std::max(1, kRows / 4));
      if (row < kRows && !used[bank] && ft_credits_[bank] > 0) {
        used[bank] = true;
        ft_credits_[bank]--;
        int col = pick(kRows);
        int gen = pick(16);
        put_toggle(bank, row, col, gen);
      }
    }
    return;
  }
  if (forming_set_ < 2) return;

  // toggles validated kSLat cycles ago against the guard of that cycle
  while (!guard_queue_.empty() && guard_queue_.front().cycle == cycle_) {
    PendingToggle toggle = guard_queue_.front();
    guard_queue_.pop_front();
    int slot = toggle.bank / 4;
    used[toggle.bank] = true;
    put_toggle(toggle.bank, toggle.row, toggle.col, toggle.gen);
    flip_[slot][toggle.row][toggle.col / 32] ^= 1u << (toggle.col % 32);
    toggles_++;
    guard_toggles_++;
  }

  // one bank of the guard block filled with toggles of the first rows past the guard
  if (knobs_.guard_fill && ret_next_ >= 0 && guard_block_ == ret_block_) {
    int block = guard_block_;
    int slot = block % kSlots;
    int bank = slot * 4 + (block / kSlots) % 4;
    int row = guard_ng_ + ((bank % 4) - guard_ng_ % 4 + 4) % 4;
    if (row < kRows && ft_credits_[bank] > 0) {
      ft_credits_[bank]--;
      guard_queue_.push_back({cycle_ + kSLat, bank, row, pick(kRows), block_gen(slot)});
    }
  }

  // the first rows of the next block, validated in every cycle from the last rows of a block's
  // reads through the read gap until the guard has passed them
  int next = guard_ng_ < kCarryRows ? guard_block_ : guard_block_ + 1;
  bool carry_window = knobs_.next_block_fill && next >= 1 && next < arriving &&
                      reads_of(next - 1) + 34 >= kRows && !retired(next, kCarryRows - 1);
  if (carry_window) {
    int slot = next % kSlots;
    int edge[4];
    for (int phase = 0; phase < 4; phase++) {
      int row = (guard_block_ == next ? guard_ng_ : 0);
      row += (phase - row % 4 + 4) % 4;
      edge[phase] = row < kCarryRows ? row : -1;
    }
    // the lowest open row first, then any other bank with room to spare
    int sent = 0;
    for (int pass = 0; pass < 2; pass++) {
      int best = -1;
      for (int phase = 0; phase < 4; phase++) {
        int bank = slot * 4 + phase;
        if (edge[phase] < 0 || ft_credits_[bank] <= (pass ? 2 : 0)) continue;
        if (best < 0 || edge[phase] < edge[best]) best = phase;
      }
      if (best < 0) continue;
      int bank = slot * 4 + best;
      ft_credits_[bank]--;
      guard_queue_.push_back({cycle_ + kSLat, bank, edge[best], pick(kRows), block_gen(slot)});
      edge[best] = -1;
      sent++;
    }
    carry_cycles_++;
    if (sent == 0) carry_idle_++;
  }

  // toggles stamped for the retiring block into rows the arriving block has rewritten
  if (knobs_.p_stale_toggle > 0 && source_block_ >= kSlots && source_row_ > 0 &&
      uniform() < knobs_.p_stale_toggle) {
    int slot = source_block_ % kSlots;
    int row = pick(source_row_);
    int bank = slot * 4 + row % 4;
    if (!used[bank] && ft_credits_[bank] > 0) {
      used[bank] = true;
      ft_credits_[bank]--;
      put_toggle(bank, row, pick(kRows), (gen_[slot] + 15) % 16);
      stale_toggles_++;
    }
  }

  // one row toggled in consecutive cycles
  if (run_left_ > 0) {
    int block = run_bank_;
    if (legal_row(block, run_row_)) send(block, run_row_);
    run_left_--;
  } else if (uniform() < knobs_.p_toggle_run) {
    run_bank_ = first + pick(arriving - first);
    run_row_ = pick(kRows);
    run_left_ = 2 + pick(6);
  }

  for (int attempt = 0; attempt < 4; attempt++) {
    if (uniform() >= knobs_.p_ft) continue;
    int block = first + pick(arriving - first);
    int row = pick(kRows);
    if (last_complete_ >= 5 && uniform() < knobs_.p_arrival_bank) {
      // same bank as the next arriving row, in the retiring block
      block = last_complete_ - 5;
      int next_row = pending_ ? source_row_ : (source_row_ % kRows);
      row = next_row % 4 + 4 * pick(std::max(1, kRows / 4));
    }
    if (legal_row(block, row)) send(block, row);
  }
}

void Bench::drive_reads() {
  bool quiet = in_quiet_period();
  unsigned active = active_mask();
  for (int lane = 0; lane < kLanes; lane++) {
    put_bits(top_->rd_valid, lane, 1, 0);
    bool sweep = quiet && active;
    bool drain = lane == knobs_.drain_lane && active;
    if (!sweep && !drain && uniform() >= knobs_.p_rd) continue;
    int slot = pick(kSlots);
    if (active && uniform() < 0.9) {
      do {
        slot = pick(kSlots);
      } while (!((active >> slot) & 1));
    }
    int q = pick(kRpl);
    if (uniform() < knobs_.p_focus) q = focus_q_[lane];
    if (sweep) {
      int index = static_cast<int>(cycle_ % (kSlots * kRpl));
      slot = index / kRpl;
      q = index % kRpl;
    }
    if (row_of(lane, q) >= kRows) continue;
    put_bits(top_->rd_valid, lane, 1, 1);
    put_bits(top_->rd_addr, lane * kAddrW, kAddrW, slot * kRpl + q);
  }
}

void Bench::check_outputs(bool flush) {
  // window state
  if (top_->win_epoch != static_cast<unsigned>(epoch_ % 16)) fail("win_epoch", top_->win_epoch, epoch_);
  for (int slot = 0; slot < kSlots; slot++) {
    if (get_bits(top_->win_gen, slot * kGenW, kGenW) != static_cast<uint64_t>(gen_[slot] % 16)) {
      fail("win_gen", slot, gen_[slot]);
    }
  }
  if (top_->win_active != active_mask()) fail("win_active", top_->win_active, active_mask());
  if (top_->win_forming != static_cast<unsigned>(slot_of_set(forming_set_))) {
    fail("win_forming", top_->win_forming, forming_set_);
  }
  if (top_->win_oldest != static_cast<unsigned>(slot_of_set(oldest_set()))) {
    fail("win_oldest", top_->win_oldest, oldest_set());
  }
  if (top_->win_clearing != clearing()) fail("win_clearing", top_->win_clearing, clear_left_);
  // the guard block and its rows counted as retired, from the strobes up to the cycle before
  if (top_->win_retire_slot != static_cast<unsigned>(guard_block_ % kSlots)) {
    fail("win_retire_slot", top_->win_retire_slot, guard_block_);
  }
  if (top_->win_retire_ng != static_cast<unsigned>(guard_ng_)) fail("win_retire_ng", top_->win_retire_ng, guard_ng_);
  bool leave = expect_leave_ == cycle_ && !flush;
  if (top_->win_leave != leave) fail("win_leave", top_->win_leave, leave);

  // row gating
  if (pending_) {
    int block = source_block_;
    bool read_done = block < 6 || reads_of(block - 6) > source_row_;
    // the data plane bank of the row parity is busy with a retirement read
    bool bank_busy = top_->ret_valid && static_cast<int>(top_->ret_slot) == block % kSlots &&
                     (top_->ret_row & 1) == (source_row_ & 1);
    bool ready = !clearing() && !wait_activate_ && read_done && !bank_busy;
    if (top_->row_ready != ready) fail("row_ready", top_->row_ready, ready);
  } else if (clearing() && top_->row_ready) {
    fail("row_ready while clearing");
  }

  // issue reads
  while (!read_expect_.empty() && read_expect_.front().cycle == cycle_) {
    Expect expect = read_expect_.front();
    read_expect_.pop_front();
    uint32_t value = static_cast<uint32_t>(get_bits(top_->rd_data, expect.lane * kSynW, kSynW));
    if (value != expect.value) fail("rd_data", expect.lane, expect.entry);
    reads_checked_++;
  }

  // retirement reads
  while (!ret_expect_.empty() && ret_expect_.front().cycle == cycle_) {
    RetExpect expect = ret_expect_.front();
    ret_expect_.pop_front();
    if (get_row(top_->ret_data) != expect.data) fail("ret_data");
    if (get_row(top_->ret_flip) != expect.flip) fail("ret_flip");
    rets_checked_++;
  }

  // write reports
  for (int lane = 0; lane < kLanes; lane++) {
    if (!get_bits(top_->wr_valid, lane, 1)) continue;
    int entry = static_cast<int>(get_bits(top_->wr_addr, lane * kAddrW, kAddrW));
    int slot = entry / kRpl;
    if (slot >= kSlots || row_of(lane, entry % kRpl) >= kRows) {
      fail("wr_addr out of range", lane, entry);
      continue;
    }
    if (!in_window(slot) || clearing()) fail("write outside the window", lane, entry);
    reported_[lane][entry] = true;
    report_nonzero_[lane][entry] = get_bits(top_->wr_nonzero, lane, 1);
  }
}

void Bench::quiet_check() {
  if (cycle_ - last_delta_ < 8 || clearing()) return;
  quiet_checks_++;
  // every queue has drained while the issue reads of the quiet period ran
  for (int lane = 0; lane < kLanes; lane++) {
    if (sd_credits_[lane] != kSdCredits) fail("delta credits not returned", lane, sd_credits_[lane]);
  }
  for (int slot = 0; slot < kSlots; slot++) {
    if (!in_window(slot)) continue;
    for (int lane = 0; lane < kLanes; lane++) {
      for (int q = 0; q < kRpl; q++) {
        if (row_of(lane, q) >= kRows) continue;
        int entry = slot * kRpl + q;
        bool nonzero = syndrome_[lane][entry] != 0;
        bool shown = reported_[lane][entry] && report_nonzero_[lane][entry];
        if (nonzero != shown) fail("last write report", lane, entry);
      }
    }
  }
}

void Bench::step() {
  bool flush = false;
  for (long at : knobs_.flushes) flush |= at == cycle_;
  if (knobs_.p_flush > 0 && uniform() < knobs_.p_flush) flush = true;
  top_->flush = flush;

  int syn_lane = -1;
  int syn_addr = -1;
  drive_rows();
  drive_retirement();
  drive_syn(flush, syn_lane, syn_addr);
  drive_deltas(flush, syn_lane, syn_addr);
  drive_toggles();
  drive_reads();

  top_->clk = 0;
  top_->eval();
  check_outputs(flush);

  // issue read expectations include the deltas of this cycle
  unsigned active = active_mask();
  bool leave = expect_leave_ == cycle_ && !flush;
  for (int lane = 0; lane < kLanes; lane++) {
    if (!get_bits(top_->rd_valid, lane, 1)) continue;
    int entry = static_cast<int>(get_bits(top_->rd_addr, lane * kAddrW, kAddrW));
    int slot = entry / kRpl;
    if (knobs_.zero_reads && !flush) {
      read_expect_.push_back({cycle_ + kRdLat, lane, 0, entry});
    } else if (((active >> slot) & 1) && !clearing() && !flush && !leave) {
      read_expect_.push_back({cycle_ + kRdLat, lane, syndrome_[lane][entry], entry});
    }
  }

  // reads and guard strobes count from the next cycle
  if (ret_read_block_ >= 0) reads_[ret_read_block_] = ret_read_rows_;
  if (guard_strobe_block_ >= 0) {
    guard_block_ = guard_strobe_block_;
    guard_ng_ = guard_strobe_row_ + 1;
    if (guard_ng_ == kRows) {
      guard_block_++;
      guard_ng_ = 0;
    }
  }

  // arriving row
  if (pending_ && top_->row_ready) {
    int block = source_block_;
    int slot = block % kSlots;
    data_[slot][source_row_] = pending_data_;
    flip_[slot][source_row_] = zero_row();
    moves_++;
    last_move_ = cycle_;
    if (block >= 1) {
      syn_queue_.push_back({cycle_ + kSynLat, source_row_, top_->win_forming,
                            static_cast<int>(get_bits(top_->win_gen, top_->win_forming * kGenW, kGenW)),
                            random32(), source_row_ == kRows - 1});
    }
    pending_ = false;
    source_row_++;
    if (source_row_ == kRows) {
      done_cycle_[block] = cycle_;
      last_complete_ = block;
      if (block >= 1) wait_activate_ = true;
      source_row_ = 0;
      source_block_++;
    }
  }

  // window transitions
  if (clear_left_ > 0) clear_left_--;
  if (leave) {
    leaves_++;
    forming_set_++;
    int slot = slot_of_set(forming_set_);
    gen_[slot] = (gen_[slot] + 1) % 16;
    zero_slot(slot);
    wait_activate_ = false;
  }
  if (flush) {
    flushes_++;
    epoch_++;
    gen_[1] = (gen_[1] + 1) % 16;
    for (const PendingToggle& toggle : guard_queue_) ft_credits_[toggle.bank]++;
    restart_window();
  }
  if (expect_leave_ >= 0 && expect_leave_ <= cycle_) expect_leave_ = -1;

  bool quiet_end = (cycle_ % knobs_.quiet_period) == knobs_.quiet_period - 1;
  if (quiet_end) quiet_check();
  if (knobs_.p_focus > 0 && cycle_ % 64 == 0) {
    for (int lane = 0; lane < kLanes; lane++) focus_q_[lane] = pick(kRpl);
  }

  top_->clk = 1;
  top_->eval();
  cycle_++;
}

bool Bench::run(const Knobs& knobs) {
  knobs_ = knobs;
  rng_.seed(knobs.seed);
  cycle_ = 0;
  errors_ = 0;
  moves_ = deltas_ = reads_checked_ = rets_checked_ = toggles_ = quiet_checks_ = leaves_ = flushes_ = 0;
  guard_toggles_ = stale_toggles_ = drain_deltas_ = drain_cycles_ = 0;
  carry_cycles_ = carry_idle_ = 0;
  gap_seen_.clear();
  last_move_ = 0;
  last_delta_ = 0;
  int assertions = context_->errorCount();
  reset_model();
  reset_dut();

  // watchdog: rows must keep moving while they are offered
  const long stall_limit = 4000 + 40L * kRows;
  while (cycle_ < knobs_.cycles) {
    step();
    if (context_->gotFinish()) {
      fail("simulation finished early");
      break;
    }
    if (pending_ && cycle_ - last_move_ > stall_limit) {
      fail("watchdog: no row moved", last_move_);
      break;
    }
  }
  if (knobs_.p_row > 0 && moves_ < kRows) fail("too little traffic", moves_);
  if ((knobs_.guard_fill || knobs_.next_block_fill) && guard_toggles_ < 4L * kRows) {
    fail("too few toggles at the guard", guard_toggles_);
  }
  if (knobs_.p_stale_toggle > 0 && stale_toggles_ < kRows) fail("too few stale toggles", stale_toggles_);
  // every gap asked for, several times, and a toggle validated in every cycle around it
  for (int gap : knobs_.read_gaps) {
    if (gap_seen_[gap] < 3) fail("read gap not seen three times", gap, gap_seen_[gap]);
  }
  if (knobs_.next_block_fill && (carry_cycles_ < 3L * kGuard || carry_idle_ > 0)) {
    fail("cycles of the carry window without a toggle", carry_idle_, carry_cycles_);
  }
  // the lane read every cycle must still take about one delta a cycle
  if (knobs_.drain_lane >= 0 && 10 * drain_deltas_ < 9 * drain_cycles_) {
    fail("deltas of the lane read every cycle did not drain", drain_deltas_, drain_cycles_);
  }
  int assertion_failures = context_->errorCount() - assertions;
  if (assertion_failures) fail("assertion failures", assertion_failures);

  std::printf("%-14s %s  rows %ld, deltas %ld, reads %ld, retired %ld, toggles %ld, leaves %ld, flushes %ld, quiet %ld",
              knobs_.name, errors_ ? "FAIL" : "pass", moves_, deltas_, reads_checked_, rets_checked_, toggles_,
              leaves_, flushes_, quiet_checks_);
  if (knobs_.guard_fill || knobs_.next_block_fill) std::printf(", at the guard %ld", guard_toggles_);
  if (knobs_.next_block_fill) std::printf(", carry cycles %ld", carry_cycles_);
  if (!knobs_.read_gaps.empty()) {
    std::printf(", gaps");
    for (const auto& seen : gap_seen_) std::printf(" %d:%d", seen.first, seen.second);
  }
  if (knobs_.p_stale_toggle > 0) std::printf(", stale %ld", stale_toggles_);
  if (knobs_.drain_lane >= 0) std::printf(", drained %ld of %ld cycles", drain_deltas_, drain_cycles_);
  std::printf("\n");
  return errors_ == 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);
  auto top = std::make_unique<Vkb_wmem>(context.get());
  Bench bench(context.get(), top.get());

  // +test=name,name selects tests
  std::string only;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.rfind("+test=", 0) == 0) only = "," + arg.substr(6) + ",";
  }

  const long block = static_cast<long>(kRows) * 2 + 40;
  const long run = 14 * block * T_SCALE;
  const std::vector<Knobs> tests = {
      {.name = "clear", .seed = 11, .cycles = 4 * block,
       .p_row = 0.0, .p_rd = 0.8, .flushes = {2 * block, 2 * block + kClears / 2}, .zero_reads = true},
      {.name = "back_to_back", .seed = 12, .cycles = run,
       .p_sd = 0.9, .p_rd = 0.9, .p_stale = 0.0, .p_focus = 0.9},
      {.name = "syn_merge", .seed = 13, .cycles = run,
       .p_row = 1.0, .p_sd = 0.5, .p_merge = 1.0, .retire_delay = 0, .retire_pace = 2},
      {.name = "stale", .seed = 14, .cycles = run,
       .p_sd = 0.5, .p_stale = 0.4, .p_leave_delta = 1.0},
      {.name = "read_race", .seed = 15, .cycles = run,
       .p_sd = 1.0, .p_rd = 1.0, .p_focus = 0.5},
      {.name = "toggle_run", .seed = 16, .cycles = run,
       .p_ft = 0.9, .p_toggle_run = 0.3, .retire_pace = 2},
      {.name = "arrival_race", .seed = 17, .cycles = run,
       .p_row = 1.0, .p_ft = 1.0, .p_arrival_bank = 0.8, .retire_pace = 1},
      {.name = "gating", .seed = 18, .cycles = 16 * block * T_SCALE,
       .p_row = 1.0, .retire_delay = 3 * kRows, .retire_pace = 1},
      {.name = "flush", .seed = 19, .cycles = 30 * block * T_SCALE,
       .p_sd = 0.6, .p_ft = 0.8, .p_rd = 0.6, .flushes = {9 * block, 9 * block + kClears / 2, 20 * block}},
      {.name = "random", .seed = 20, .cycles = 60 * block * T_SCALE,
       .p_toggle_run = 0.05, .p_arrival_bank = 0.2, .p_leave_delta = 0.3, .retire_pace = 1,
       .flushes = {15 * block, 33 * block + 7, 47 * block + 3}, .p_flush = 1.0 / (12.0 * block)},

      // one flip bank of the guard block kept full of toggles just outside the guard
      {.name = "guard_edge", .seed = 21, .cycles = run,
       .p_row = 1.0, .p_ft = 0.3, .retire_delay = 0, .guard_fill = true},
      // lane 0 read for issue in every cycle while its deltas drain
      {.name = "issue_drain", .seed = 22, .cycles = run,
       .p_stale = 0.0, .p_merge = 0.0, .drain_lane = 0},
      // rows 0 to 25 of the next block through read gaps of 0, 20 and 200 cycles
      {.name = "guard_carry", .seed = 24, .cycles = 24 * block * T_SCALE,
       .p_row = 1.0, .p_ft = 0.3, .read_gaps = {0, 20, 200}, .next_block_fill = true, .explicit_only = true},
      // needs +stale_toggles, which lets kb_wmem_chk expect the drops
      {.name = "stale_toggle", .seed = 23, .cycles = run,
       .p_row = 1.0, .p_stale_toggle = 0.5, .explicit_only = true},
  };

  int passed = 0;
  int failed = 0;
  for (const Knobs& knobs : tests) {
    if (only.empty() && knobs.explicit_only) continue;
    if (!only.empty() && only.find(std::string(",") + knobs.name + ",") == std::string::npos) continue;
    if (bench.run(knobs)) {
      passed++;
    } else {
      failed++;
    }
  }
  top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
