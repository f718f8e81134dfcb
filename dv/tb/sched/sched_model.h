#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

// KB_PRIMING_BLOCKS
constexpr int kPriming = 3;

struct SchedConfig {
  int carriers;
  int lanes;
  int rows;
  int interval;
  int floor;
  int rpl;        // rows per lane bank, a power of two
  int positions;  // 6 rpl
  int deficit_min;
};

// inputs of one cycle, as seen by the scheduler
struct SchedInputs {
  std::vector<uint8_t> flush, enable, lock, skip_off, credit_ok;
  std::vector<int> weight;
  std::vector<int> win_active;  // bit mask of six slots
  std::vector<int> win_oldest;
  std::vector<uint8_t> win_leave;
  // write reports [c][l]
  std::vector<std::vector<uint8_t>> wr_valid, wr_nonzero;
  std::vector<std::vector<int>> wr_addr;
  // releases [port][l]
  std::vector<std::vector<uint8_t>> rel_valid, rel_dirty;
  std::vector<std::vector<int>> rel_carrier, rel_addr;

  void size(const SchedConfig& k) {
    int c = k.carriers, l = k.lanes;
    flush.assign(c, 0);
    enable.assign(c, 0);
    lock.assign(c, 0);
    skip_off.assign(c, 0);
    credit_ok.assign(c, 0);
    weight.assign(c, 0);
    win_active.assign(c, 0);
    win_oldest.assign(c, 0);
    win_leave.assign(c, 0);
    wr_valid.assign(c, std::vector<uint8_t>(l, 0));
    wr_nonzero.assign(c, std::vector<uint8_t>(l, 0));
    wr_addr.assign(c, std::vector<int>(l, 0));
    rel_valid.assign(2, std::vector<uint8_t>(l, 0));
    rel_dirty.assign(2, std::vector<uint8_t>(l, 0));
    rel_carrier.assign(2, std::vector<int>(l, 0));
    rel_addr.assign(2, std::vector<int>(l, 0));
  }
};

// what the scheduler decides in one cycle
struct SchedDecision {
  std::vector<int> carrier;  // per lane, -1 when the lane is idle
  std::vector<int> addr;
  std::vector<int> issued;          // per carrier
  bool interval_end = false;
  std::vector<int> interval_slots;  // per carrier, valid with interval_end
  std::vector<uint8_t> interval_active;
  std::vector<int> leave_nonzero;  // per carrier, nonzero codewords of the leaving set
};

class SchedModel {
 public:
  explicit SchedModel(const SchedConfig& k) : k_(k) { reset(); }

  void reset() {
    int c = k_.carriers, l = k_.lanes, p = k_.positions;
    dirty_.assign(c, std::vector<std::vector<uint8_t>>(l, std::vector<uint8_t>(p, 0)));
    inflight_ = dirty_;
    nonzero_ = dirty_;
    pointer_.assign(c, std::vector<int>(l, 0));
    count_.assign(c, 0);
    deficit_.assign(c, 0);
    whole_.assign(c, 1);
    left_sets_.assign(c, 0);
    rotate_ = 0;
    cycle_ = 0;
  }

  bool exists(int lane, int position) const {
    return k_.lanes * (position % k_.rpl) + lane < k_.rows;
  }

  static int popcount6(int mask) {
    int n = 0;
    for (int s = 0; s < 6; ++s) n += (mask >> s) & 1;
    return n;
  }

  bool leaving(const SchedInputs& in, int c) const {
    return in.win_leave[c] && !in.flush[c] && popcount6(in.win_active[c]) == 5;
  }

  int slot_active(const SchedInputs& in, int c) const {
    int mask = in.win_active[c];
    if (leaving(in, c)) mask &= ~(1 << in.win_oldest[c]);
    return mask;
  }

  bool ready(int mask, bool skip_off, int c, int l, int p) const {
    return exists(l, p) && ((mask >> (p / k_.rpl)) & 1) && !inflight_[c][l][p] &&
           (dirty_[c][l][p] || skip_off);
  }

  // first ready position at or after the pointer, or -1
  int scan(int mask, bool skip_off, int c, int l) const {
    for (int step = 0; step < k_.positions; ++step) {
      int p = (pointer_[c][l] + step) % k_.positions;
      if (ready(mask, skip_off, c, l, p)) return p;
    }
    return -1;
  }

  bool active(const SchedInputs& in, int c) const { return in.enable[c] && in.lock[c]; }
  bool ranked(const SchedInputs& in, int c) const {
    return active(in, c) && in.credit_ok[c] && !in.flush[c];
  }
  bool below_floor(int c) const { return count_[c] < k_.floor; }

  // the ranking of the cycle, best first; unranked carriers are left out
  std::vector<int> ranking(const SchedInputs& in) const {
    std::vector<int> floor_group, rest;
    for (int i = 0; i < k_.carriers; ++i) {
      int c = (rotate_ + i) % k_.carriers;
      if (!ranked(in, c)) continue;
      if (below_floor(c)) floor_group.push_back(c);
    }
    for (int c = 0; c < k_.carriers; ++c)
      if (ranked(in, c) && !below_floor(c)) rest.push_back(c);
    std::stable_sort(rest.begin(), rest.end(), [&](int a, int b) {
      bool wa = in.weight[a] != 0, wb = in.weight[b] != 0;
      if (wa != wb) return wa;
      return deficit_[a] > deficit_[b];
    });
    floor_group.insert(floor_group.end(), rest.begin(), rest.end());
    return floor_group;
  }

  // decisions of the cycle from the state at its start; write reports and
  // releases of the cycle play no part in them
  SchedDecision decide(const SchedInputs& in, std::vector<std::vector<int>>* picks = nullptr) const {
    int C = k_.carriers, L = k_.lanes;
    SchedDecision d;
    d.carrier.assign(L, -1);
    d.addr.assign(L, 0);
    d.issued.assign(C, 0);
    d.leave_nonzero.assign(C, 0);

    std::vector<std::vector<int>> pick(C, std::vector<int>(L, -1));
    for (int c = 0; c < C; ++c) {
      int mask = slot_active(in, c);
      for (int l = 0; l < L; ++l) pick[c][l] = scan(mask, in.skip_off[c], c, l);
    }

    std::vector<int> order = ranking(in);
    for (int l = 0; l < L; ++l) {
      for (int c : order) {
        if (pick[c][l] >= 0) {
          d.carrier[l] = c;
          d.addr[l] = pick[c][l];
          d.issued[c]++;
          break;
        }
      }
    }
    if (picks) *picks = pick;
    return d;
  }

  // decisions of the cycle; the state moves to the next cycle
  SchedDecision step(const SchedInputs& in) {
    int C = k_.carriers, L = k_.lanes, P = k_.positions;
    std::vector<std::vector<int>> pick;
    SchedDecision d = decide(in, &pick);
    std::vector<int> masks(C, 0);
    for (int c = 0; c < C; ++c) masks[c] = slot_active(in, c);

    // deficits, judged on the state at the start of the cycle
    std::vector<uint8_t> eligible(C, 0);
    bool replenish = true;
    for (int c = 0; c < C; ++c) {
      bool has_ready = false;
      for (int l = 0; l < L; ++l) has_ready = has_ready || pick[c][l] >= 0;
      eligible[c] = ranked(in, c) && !below_floor(c) && has_ready;
      if (eligible[c] && deficit_[c] > 0) replenish = false;
    }
    // the refill is scaled by the smallest power of two that brings the
    // eligible weights to at least one slot per lane
    int weight_sum = 0;
    for (int c = 0; c < C; ++c)
      if (eligible[c]) weight_sum += in.weight[c];
    int scale = 1;
    while (weight_sum > 0 && weight_sum * scale < L) scale *= 2;
    for (int c = 0; c < C; ++c) {
      if (!active(in, c)) {
        deficit_[c] = 0;
        continue;
      }
      int spare = below_floor(c) ? 0 : d.issued[c];
      int next = deficit_[c] - spare + ((replenish && eligible[c]) ? in.weight[c] * scale : 0);
      deficit_[c] = std::max(next, k_.deficit_min);
    }

    // interval accounting
    d.interval_end = cycle_ == k_.interval - 1;
    d.interval_slots.assign(C, 0);
    d.interval_active.assign(C, 0);
    for (int c = 0; c < C; ++c) {
      int total = count_[c] + d.issued[c];
      if (d.interval_end) {
        d.interval_slots[c] = total;
        d.interval_active[c] = whole_[c] && active(in, c);
        whole_[c] = 1;
        count_[c] = 0;
      } else {
        whole_[c] = whole_[c] && active(in, c);
        count_[c] = total;
      }
    }
    cycle_ = d.interval_end ? 0 : cycle_ + 1;
    rotate_ = (rotate_ + 1) % C;

    // bitmaps
    for (int c = 0; c < C; ++c) {
      if (in.flush[c]) {
        left_sets_[c] = 0;
        for (int l = 0; l < L; ++l) {
          std::fill(dirty_[c][l].begin(), dirty_[c][l].end(), 0);
          std::fill(inflight_[c][l].begin(), inflight_[c][l].end(), 0);
          std::fill(nonzero_[c][l].begin(), nonzero_[c][l].end(), 0);
          pointer_[c][l] = 0;
        }
        continue;
      }
      int active_mask = masks[c];
      bool leave = leaving(in, c);
      int drop_slot = in.win_oldest[c];
      // sets 1 to kPriming after lock hold a priming block and are not counted
      if (leave && left_sets_[c] >= kPriming) {
        for (int l = 0; l < L; ++l)
          for (int q = 0; q < k_.rpl; ++q)
            d.leave_nonzero[c] += nonzero_[c][l][drop_slot * k_.rpl + q];
      }
      if (leave) left_sets_[c] = std::min(left_sets_[c] + 1, kPriming);
      for (int l = 0; l < L; ++l) {
        std::vector<uint8_t> set(P, 0), clear(P, 0), release(P, 0);
        if (in.wr_valid[c][l] && in.wr_addr[c][l] < P) {
          int a = in.wr_addr[c][l];
          (in.wr_nonzero[c][l] ? set : clear)[a] = 1;
          nonzero_[c][l][a] = in.wr_nonzero[c][l];
        }
        for (int port = 0; port < 2; ++port) {
          if (!in.rel_valid[port][l] || in.rel_carrier[port][l] != c) continue;
          int a = in.rel_addr[port][l];
          if (a >= P) continue;
          release[a] = 1;
          if (in.rel_dirty[port][l] && ((active_mask >> (a / k_.rpl)) & 1)) set[a] = 1;
        }
        int issued = d.carrier[l] == c ? d.addr[l] : -1;
        if (issued >= 0) clear[issued] = 1;
        for (int p = 0; p < P; ++p) {
          if (set[p])
            dirty_[c][l][p] = 1;
          else if (clear[p])
            dirty_[c][l][p] = 0;
          if (release[p]) inflight_[c][l][p] = 0;
          if (leave && p / k_.rpl == drop_slot) {
            dirty_[c][l][p] = 0;
            nonzero_[c][l][p] = 0;
          }
        }
        if (issued >= 0) {
          inflight_[c][l][issued] = 1;
          pointer_[c][l] = (issued + 1) % P;
        }
      }
    }
    return d;
  }

  int deficit(int c) const { return deficit_[c]; }
  int count(int c) const { return count_[c]; }
  bool inflight(int c, int l, int p) const { return inflight_[c][l][p]; }
  bool dirty(int c, int l, int p) const { return dirty_[c][l][p]; }
  int pointer(int c, int l) const { return pointer_[c][l]; }
  const SchedConfig& config() const { return k_; }

 private:
  SchedConfig k_;
  std::vector<std::vector<std::vector<uint8_t>>> dirty_, inflight_, nonzero_;
  std::vector<std::vector<int>> pointer_;
  std::vector<int> count_, deficit_;
  std::vector<uint8_t> whole_;
  std::vector<int> left_sets_;
  int rotate_ = 0;
  int cycle_ = 0;
};
