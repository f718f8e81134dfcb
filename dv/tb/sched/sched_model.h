#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <vector>

// KB_PRIMING_BLOCKS
constexpr int kPriming = 3;

// rows of the leave cutoff besides the judging backlog: the trip from a grant
// to its judgment (14), the registered decision (2) and the results ahead in
// its own return cycle (2)
constexpr int kCut = 18;

struct SchedConfig {
  int carriers;
  int lanes;
  int rows;
  int interval;
  int floor;
  int rpl;        // rows per lane bank, a power of two
  int positions;  // 6 rpl
  int depth;      // held candidates per carrier and lane
  int deficit_min;
  int backlog_max;  // largest judging backlog that kb_supd shows
};

// price of one spare slot in deficit units: the power of two at or above
// CARRIERS times the largest weight
inline int slot_cost(int carriers) {
  int cost = 1;
  while (cost < carriers * 255) cost *= 2;
  return cost;
}

// inputs of one cycle, as seen by the scheduler
struct SchedInputs {
  std::vector<uint8_t> flush, enable, lock, skip_off, credit_ok;
  std::vector<int> weight;
  std::vector<int> win_active;  // bit mask of six slots
  std::vector<int> win_oldest;
  std::vector<uint8_t> win_leave, win_leave_next;
  std::vector<int> win_epoch;
  // kb_syn delta of the forming block, and the judging backlog of kb_supd
  std::vector<uint8_t> syn_valid;
  std::vector<int> syn_row, result_backlog;
  std::vector<std::vector<int>> win_gen;  // [c][slot]
  // write reports [c][l]
  std::vector<std::vector<uint8_t>> wr_valid, wr_nonzero;
  std::vector<std::vector<int>> wr_addr;
  // releases on port 0 [l], with their carrier
  std::vector<uint8_t> rel_valid, rel_dirty;
  std::vector<int> rel_carrier, rel_addr;
  // judged releases on port 1 [c][l]
  std::vector<std::vector<uint8_t>> judged_valid, judged_dirty;
  std::vector<std::vector<int>> judged_addr;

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
    win_leave_next.assign(c, 0);
    win_epoch.assign(c, 0);
    syn_valid.assign(c, 0);
    syn_row.assign(c, 0);
    result_backlog.assign(c, 0);
    win_gen.assign(c, std::vector<int>(6, 0));
    wr_valid.assign(c, std::vector<uint8_t>(l, 0));
    wr_nonzero.assign(c, std::vector<uint8_t>(l, 0));
    wr_addr.assign(c, std::vector<int>(l, 0));
    rel_valid.assign(l, 0);
    rel_dirty.assign(l, 0);
    rel_carrier.assign(l, 0);
    rel_addr.assign(l, 0);
    judged_valid.assign(c, std::vector<uint8_t>(l, 0));
    judged_dirty.assign(c, std::vector<uint8_t>(l, 0));
    judged_addr.assign(c, std::vector<int>(l, 0));
  }
};

// a held candidate with the window stamps it was found under
struct Candidate {
  int addr;
  int epoch;
  int gen;
};

// what the scheduler decides in one cycle, and the accounting outputs that
// leave in the next cycle
struct SchedDecision {
  std::vector<int> carrier;  // per lane, -1 when the lane is idle
  std::vector<int> addr;
  std::vector<int> epoch;  // stamps of the granted candidate
  std::vector<int> gen;
  std::vector<int> used;  // per carrier, slots of the grants of the previous cycle
  bool interval_end = false;
  std::vector<int> interval_slots;  // per carrier, valid with interval_end
  std::vector<uint8_t> interval_active;
  std::vector<int> leave_nonzero;  // per carrier, nonzero codewords of the leaving set
  int dropped_stale = 0;           // heads dropped for a changed epoch or generation
  int dropped = 0;                 // heads dropped for any reason
};

class SchedModel {
 public:
  explicit SchedModel(const SchedConfig& k) : k_(k) { reset(); }

  void reset() {
    int c = k_.carriers, l = k_.lanes, p = k_.positions;
    dirty_.assign(c, std::vector<std::vector<uint8_t>>(l, std::vector<uint8_t>(p, 0)));
    inflight_ = dirty_;
    held_ = dirty_;
    nonzero_ = dirty_;
    view_ = dirty_;
    pointer_.assign(c, std::vector<int>(l, 0));
    queue_.assign(c, std::vector<std::deque<Candidate>>(l));
    scan_active_.assign(c, 0);
    scan_skip_.assign(c, 0);
    search_epoch_.assign(c, 0);
    search_gen_.assign(c, std::vector<int>(6, 0));
    stamp_epoch_.assign(c, 0);
    stamp_gen_.assign(c, std::vector<int>(6, 0));
    count_.assign(c, 0);
    remaining_.assign(c, k_.floor);
    deficit_.assign(c, std::vector<int>(l, 0));
    whole_.assign(c, 1);
    left_sets_.assign(c, 0);
    rotation_.assign(c, std::vector<uint8_t>(c, 0));
    heavier_.assign(l, std::vector<std::vector<uint8_t>>(c, std::vector<uint8_t>(c, 0)));
    backlog_.assign(c, std::vector<uint8_t>(l, 0));
    eligible_.assign(c, std::vector<uint8_t>(l, 0));
    refill_.assign(c, std::vector<int>(l, 0));
    last_weight_.assign(c, 0);
    grant_.assign(c, std::vector<uint8_t>(l, 0));
    rows_.assign(c, 0);
    closing_.assign(c, 0);
    closed_.assign(c, 0);
    rotate_ = 0;
    cycle_ = 0;
    slots_ = p / k_.rpl;
    slot_of_.resize(p);
    for (int q = 0; q < p; ++q) slot_of_[q] = q / k_.rpl;
    present_.assign(l, std::vector<uint8_t>(p, 0));
    for (int lane = 0; lane < l; ++lane)
      for (int q = 0; q < p; ++q) present_[lane][q] = exists(lane, q);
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

  // the oldest set leaves in the next cycle, unless the carrier is flushed then
  bool departing(const SchedInputs& in, int c) const {
    return in.win_leave_next[c] && !in.flush[c] && popcount6(in.win_active[c]) == 5;
  }

  int slot_active(const SchedInputs& in, int c) const {
    int mask = in.win_active[c];
    if (leaving(in, c)) mask &= ~(1 << in.win_oldest[c]);
    return mask;
  }

  // the cutoff is used only where its largest value stays below a quarter of
  // a block
  bool cutoff() const { return 4 * (kCut + k_.backlog_max) < k_.rows; }

  // the oldest slot is treated as in a notice cycle
  bool sparing(const SchedInputs& in, int c) const { return departing(in, c) || closing_[c]; }

  // slots whose codewords can be ready: a closed set is not
  int ready_slots(const SchedInputs& in, int c) const {
    int mask = slot_active(in, c);
    if (closed_[c]) mask &= ~(1 << in.win_oldest[c]);
    return mask;
  }

  bool active(const SchedInputs& in, int c) const { return in.enable[c] && in.lock[c]; }
  bool ranked(const SchedInputs& in, int c) const {
    return active(in, c) && in.credit_ok[c] && !in.flush[c];
  }

  // ready by the bitmaps and the window of this cycle
  bool ready(int mask, bool skip_off, int c, int l, int p) const {
    return present_[l][p] && ((mask >> slot_of_[p]) & 1) && !inflight_[c][l][p] &&
           (dirty_[c][l][p] || skip_off);
  }

  // open to the scan: ready by the window of the previous cycle, not flushed
  // then, and not held
  bool open(int c, int l, int p) const {
    return present_[l][p] && ((scan_active_[c] >> slot_of_[p]) & 1) && !inflight_[c][l][p] &&
           !held_[c][l][p] && (dirty_[c][l][p] || scan_skip_[c]);
  }

  // first position at or after the pointer, or -1, of those open in the
  // previous cycle and not taken in it, outside a slot about to leave (-1 for
  // none)
  int scan(int c, int l, int skipped_slot) const {
    const uint8_t* view = view_[c][l].data();
    int pointer = pointer_[c][l];
    for (int p = pointer; p < k_.positions; ++p)
      if (view[p] && slot_of_[p] != skipped_slot) return p;
    for (int p = 0; p < pointer; ++p)
      if (view[p] && slot_of_[p] != skipped_slot) return p;
    return -1;
  }

  bool work(const SchedInputs& in, int c, int l) const {
    int mask = ready_slots(in, c);
    bool skip_off = in.skip_off[c];
    const uint8_t* present = present_[l].data();
    const uint8_t* inflight = inflight_[c][l].data();
    const uint8_t* dirty = dirty_[c][l].data();
    for (int slot = 0; slot < slots_; ++slot) {
      if (!((mask >> slot) & 1)) continue;
      for (int p = slot * k_.rpl; p < (slot + 1) * k_.rpl; ++p)
        if (present[p] && !inflight[p] && (dirty[p] || skip_off)) return true;
    }
    return false;
  }

  // head check: stamps still current, set active and codeword still ready
  bool head_current(const SchedInputs& in, int c, int l) const {
    const Candidate& head = queue_[c][l].front();
    return head.epoch == in.win_epoch[c] && head.gen == in.win_gen[c][head.addr / k_.rpl];
  }
  bool head_ready(const SchedInputs& in, int c, int l) const {
    const Candidate& head = queue_[c][l].front();
    return ((slot_active(in, c) >> (head.addr / k_.rpl)) & 1) &&
           (dirty_[c][l][head.addr] || in.skip_off[c]);
  }
  bool head_ok(const SchedInputs& in, int c, int l) const {
    return !queue_[c][l].empty() && head_current(in, c, l) && head_ready(in, c, l);
  }

  // Lanes in which a carrier ranks in the floor group: its first lanes with a
  // held candidate, as many as its floor has left.
  bool floor_lane(int c, int l) const {
    if (queue_[c][l].empty()) return false;
    int earlier = 0;
    for (int lane = 0; lane < l; ++lane) earlier += !queue_[c][lane].empty();
    return earlier < remaining_[c];
  }

  int cost() const { return slot_cost(k_.carriers); }
  // a refill raises a deficit to at most CARRIERS refills
  int cap(int c, int l) const { return k_.carriers * refill_[c][l]; }

  // a refill is due in a lane when a carrier was eligible there in the
  // previous cycle and every such carrier holds a deficit of zero or less
  bool refill_due(int l) const {
    bool any = false;
    for (int c = 0; c < k_.carriers; ++c) {
      if (!eligible_[c][l]) continue;
      any = true;
      if (deficit_[c][l] > 0) return false;
    }
    return any;
  }

  // what the refill of this cycle adds: the refill register, cut so that the
  // deficit rises to at most the cap and never falls
  int refill_added(int c, int l) const {
    if (!refill_due(l) || !backlog_[c][l]) return 0;
    return std::max(0, std::min(refill_[c][l], cap(c, l) - deficit_[c][l]));
  }

  // Lanes in which a carrier outside the floor group ranks in the deficit
  // group: a nonzero weight, a held candidate, and a deficit that is
  // positive once the refill of this cycle is added.
  bool deficit_lane(const SchedInputs& in, int c, int l) const {
    if (queue_[c][l].empty() || floor_lane(c, l) || in.weight[c] == 0) return false;
    return deficit_[c][l] + refill_added(c, l) > 0;
  }

  // 2 for the floor group of the lane, 1 for the deficit group, 0 for the rest
  int group(const SchedInputs& in, int c, int l) const {
    if (floor_lane(c, l)) return 2;
    return deficit_lane(in, c, l) ? 1 : 0;
  }

  // pairwise orders formed in this cycle for the next: the rotation of the
  // floor group, and for the others per lane weight, then the deficit with
  // the refill register added
  void order(const SchedInputs& in, std::vector<std::vector<uint8_t>>& rotation,
             std::vector<std::vector<std::vector<uint8_t>>>& heavier) const {
    int C = k_.carriers, L = k_.lanes;
    rotation.assign(C, std::vector<uint8_t>(C, 0));
    heavier.assign(L, std::vector<std::vector<uint8_t>>(C, std::vector<uint8_t>(C, 0)));
    for (int a = 0; a < C; ++a) {
      for (int b = 0; b < C; ++b) {
        if (a == b) continue;
        int ra = (a - rotate_ + C) % C, rb = (b - rotate_ + C) % C;
        rotation[a][b] = ra < rb;
        bool wa = in.weight[a] != 0, wb = in.weight[b] != 0;
        for (int l = 0; l < L; ++l) {
          int ka = deficit_[a][l] + refill_[a][l], kb = deficit_[b][l] + refill_[b][l];
          if (wa != wb)
            heavier[l][a][b] = wa;
          else if (ka != kb)
            heavier[l][a][b] = ka > kb;
          else
            heavier[l][a][b] = a < b;
        }
      }
    }
  }

  // grants of the cycle from the state at its start; write reports and
  // releases of the cycle play no part in them
  SchedDecision decide(const SchedInputs& in) const {
    int C = k_.carriers, L = k_.lanes;
    SchedDecision d;
    d.carrier.assign(L, -1);
    d.addr.assign(L, 0);
    d.epoch.assign(L, 0);
    d.gen.assign(L, 0);
    d.leave_nonzero.assign(C, 0);
    // carrier o ranks above carrier c in lane l by its group, then by the
    // rotation in the floor group and by the lane's deficit order otherwise
    std::vector<uint8_t> ok(C, 0);
    std::vector<int> groups(C, 0);
    for (int l = 0; l < L; ++l) {
      for (int c = 0; c < C; ++c) {
        ok[c] = ranked(in, c) && head_ok(in, c, l);
        groups[c] = ok[c] ? group(in, c, l) : 0;
      }
      for (int c = 0; c < C; ++c) {
        if (!ok[c]) continue;
        bool passed = false;
        for (int o = 0; o < C && !passed; ++o) {
          if (o == c || !ok[o]) continue;
          if (groups[o] != groups[c])
            passed = groups[o] > groups[c];
          else
            passed = groups[c] == 2 ? rotation_[o][c] : heavier_[l][o][c];
        }
        if (passed) continue;
        const Candidate& head = queue_[c][l].front();
        d.carrier[l] = c;
        d.addr[l] = head.addr;
        d.epoch[l] = head.epoch;
        d.gen[l] = head.gen;
      }
    }
    return d;
  }

  // decisions of the cycle; the state moves to the next cycle
  SchedDecision step(const SchedInputs& in) {
    int C = k_.carriers, L = k_.lanes, P = k_.positions;
    SchedDecision d = decide(in);
    std::vector<int> masks(C, 0);
    for (int c = 0; c < C; ++c) masks[c] = slot_active(in, c);

    // floor grants of this cycle, and the spare slots, which are charged in
    // the lane and cycle of their grant
    std::vector<int> floor_used(C, 0);
    std::vector<std::vector<uint8_t>> spare(C, std::vector<uint8_t>(L, 0));
    for (int l = 0; l < L; ++l) {
      int g = d.carrier[l];
      if (g < 0) continue;
      if (floor_lane(g, l))
        ++floor_used[g];
      else
        spare[g][l] = 1;
    }

    // ranking for the next cycle, formed in buffers kept from cycle to cycle
    order(in, rotation_next_, heavier_next_);
    // per lane, the carriers past their floor decide when a refill is due and
    // set its size, and every carrier with work in the lane takes it
    std::vector<std::vector<uint8_t>> backlog(C, std::vector<uint8_t>(L, 0)), eligible = backlog;
    std::vector<std::vector<int>> refill(C, std::vector<int>(L, 0));
    for (int l = 0; l < L; ++l) {
      int weight_sum = 0;
      for (int c = 0; c < C; ++c) {
        backlog[c][l] = ranked(in, c) && work(in, c, l);
        eligible[c][l] = backlog[c][l] && remaining_[c] == 0;
        if (eligible[c][l]) weight_sum += in.weight[c];
      }
      int scale = 1;
      while (weight_sum > 0 && weight_sum * scale < cost()) scale *= 2;
      for (int c = 0; c < C; ++c) refill[c][l] = in.weight[c] * scale;
    }

    // accounting
    std::vector<int> issued(C, 0);
    for (int c = 0; c < C; ++c)
      for (int l = 0; l < L; ++l) issued[c] += grant_[c][l];
    d.used = issued;
    d.interval_end = cycle_ == k_.interval - 1;
    d.interval_slots.assign(C, 0);
    d.interval_active.assign(C, 0);
    std::vector<std::vector<int>> deficit_next(C, std::vector<int>(L, 0));
    for (int c = 0; c < C; ++c) {
      bool restart = in.weight[c] == 0 || in.weight[c] != last_weight_[c];
      // no positive deficit leaves an interval that ended short of the floor
      bool short_of_floor = cycle_ == k_.interval - 2 && remaining_[c] - floor_used[c] > 0;
      for (int l = 0; l < L; ++l) {
        // a carrier without credit holds its lane deficits, so that a cycle
        // without credit neither pays its debt nor drops its credit
        int next = deficit_[c][l];
        if (ranked(in, c)) next = std::max(next + refill_added(c, l) - (spare[c][l] ? cost() : 0), k_.deficit_min);
        if (short_of_floor) next = std::min(next, 0);
        // no work in the lane, a new weight or weight 0 start from zero
        if (restart || !active(in, c) || (ranked(in, c) && !backlog[c][l])) next = 0;
        deficit_next[c][l] = next;
      }
      // grants of the last cycle of an interval are read in the next one
      remaining_[c] = cycle_ == k_.interval - 2 ? k_.floor : remaining_[c] - floor_used[c];
      int total = count_[c] + issued[c];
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
    deficit_ = deficit_next;
    cycle_ = d.interval_end ? 0 : cycle_ + 1;
    rotate_ = (rotate_ + 1) % C;
    rotation_.swap(rotation_next_);
    heavier_.swap(heavier_next_);
    backlog_ = backlog;
    eligible_ = eligible;
    refill_ = refill;
    last_weight_ = in.weight;
    for (int c = 0; c < C; ++c)
      for (int l = 0; l < L; ++l) grant_[c][l] = d.carrier[l] == c;

    // candidates, bitmaps and pointers
    for (int c = 0; c < C; ++c) {
      bool rank = ranked(in, c);
      int leave_slot = leaving(in, c) ? in.win_oldest[c] : -1;
      int depart_slot = sparing(in, c) ? in.win_oldest[c] : -1;
      std::vector<int> found(L, -1);
      std::vector<int> head(L, -1);
      std::vector<uint8_t> pop(L, 0);
      for (int l = 0; l < L; ++l) {
        if (!queue_[c][l].empty()) {
          head[l] = queue_[c][l].front().addr;
          bool granted = d.carrier[l] == c;
          bool drop = rank && !head_ok(in, c, l);
          if (drop) {
            ++d.dropped;
            if (!head_current(in, c, l)) ++d.dropped_stale;
          }
          pop[l] = granted || drop;
        }
        // in the cycle before a leave only the candidates outside the oldest
        // slot count for the room of the queue
        int staying = 0;
        for (const Candidate& held : queue_[c][l]) staying += held.addr / k_.rpl != depart_slot;
        if (staying < k_.depth) found[l] = scan(c, l, depart_slot);
        // what the scan may take in the next cycle; a position of the oldest
        // set is not open in the cycle before its leave nor in the strobe cycle
        int open_slots = scan_active_[c];
        if (leave_slot >= 0) open_slots &= ~(1 << leave_slot);
        if (depart_slot >= 0) open_slots &= ~(1 << depart_slot);
        const uint8_t* present = present_[l].data();
        const uint8_t* inflight = inflight_[c][l].data();
        const uint8_t* held = held_[c][l].data();
        const uint8_t* dirty = dirty_[c][l].data();
        uint8_t* view = view_[c][l].data();
        uint8_t skip = scan_skip_[c] != 0;
        // the bitmaps hold 0 or 1, so the terms combine bit by bit
        for (int slot = 0; slot < slots_; ++slot) {
          int first = slot * k_.rpl, last = first + k_.rpl;
          if (!((open_slots >> slot) & 1)) {
            std::fill(view + first, view + last, 0);
            continue;
          }
          for (int p = first; p < last; ++p)
            view[p] = present[p] & (inflight[p] ^ 1) & (held[p] ^ 1) & (dirty[p] | skip);
        }
        if (found[l] >= 0) view[found[l]] = 0;
      }

      if (in.flush[c]) {
        left_sets_[c] = 0;
        for (int l = 0; l < L; ++l) {
          std::fill(dirty_[c][l].begin(), dirty_[c][l].end(), 0);
          std::fill(inflight_[c][l].begin(), inflight_[c][l].end(), 0);
          std::fill(held_[c][l].begin(), held_[c][l].end(), 0);
          std::fill(nonzero_[c][l].begin(), nonzero_[c][l].end(), 0);
          queue_[c][l].clear();
          std::fill(view_[c][l].begin(), view_[c][l].end(), 0);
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
        // a set wins over a clear of the same position, and a leave clears its slot last
        int set[3], clear[2];
        int sets = 0, clears = 0;
        if (in.wr_valid[c][l] && in.wr_addr[c][l] < P) {
          int a = in.wr_addr[c][l];
          if (in.wr_nonzero[c][l])
            set[sets++] = a;
          else
            clear[clears++] = a;
          nonzero_[c][l][a] = in.wr_nonzero[c][l];
        }
        // port 0 names its carrier, and port 1 belongs to the carrier
        for (int port = 0; port < 2; ++port) {
          bool valid = port == 0 ? in.rel_valid[l] && in.rel_carrier[l] == c : in.judged_valid[c][l];
          if (!valid) continue;
          int a = port == 0 ? in.rel_addr[l] : in.judged_addr[c][l];
          bool dirty = port == 0 ? in.rel_dirty[l] : in.judged_dirty[c][l];
          if (a >= P) continue;
          inflight_[c][l][a] = 0;
          if (dirty && ((active_mask >> slot_of_[a]) & 1)) set[sets++] = a;
        }
        int issued_addr = d.carrier[l] == c ? d.addr[l] : -1;
        if (issued_addr >= 0) clear[clears++] = issued_addr;
        for (int i = 0; i < clears; ++i) dirty_[c][l][clear[i]] = 0;
        for (int i = 0; i < sets; ++i) dirty_[c][l][set[i]] = 1;
        if (leave && drop_slot * k_.rpl < P) {
          int first = drop_slot * k_.rpl;
          std::fill(dirty_[c][l].begin() + first, dirty_[c][l].begin() + first + k_.rpl, 0);
          std::fill(nonzero_[c][l].begin() + first, nonzero_[c][l].begin() + first + k_.rpl, 0);
        }
        if (issued_addr >= 0) inflight_[c][l][issued_addr] = 1;
        if (pop[l]) {
          held_[c][l][head[l]] = 0;
          queue_[c][l].pop_front();
        }
        // every other candidate of the set that leaves in the next cycle goes
        // too, whether or not the carrier is ranked
        if (depart_slot >= 0) {
          std::deque<Candidate> kept;
          for (const Candidate& held : queue_[c][l]) {
            if (held.addr / k_.rpl == depart_slot)
              held_[c][l][held.addr] = 0;
            else
              kept.push_back(held);
          }
          queue_[c][l].swap(kept);
        }
        if (found[l] >= 0) {
          int p = found[l];
          held_[c][l][p] = 1;
          queue_[c][l].push_back({p, stamp_epoch_[c], stamp_gen_[c][p / k_.rpl]});
          pointer_[c][l] = (p + 1) % P;
        }
      }
    }

    // window state for the next cycle's scan and stamps
    for (int c = 0; c < C; ++c) {
      // the leave cutoff, from the rows of the forming block and the judging
      // backlog of this cycle
      bool ends = in.flush[c] || in.win_leave[c];
      bool starts = cutoff() && popcount6(in.win_active[c]) == 5 &&
                    k_.rows - rows_[c] < kCut + in.result_backlog[c];
      closed_[c] = closing_[c] && !ends;
      closing_[c] = !ends && (closing_[c] || starts);
      if (ends)
        rows_[c] = 0;
      else if (in.syn_valid[c])
        rows_[c] = in.syn_row[c] + 1;
      // the window of a flush cycle is gone in the next one
      scan_active_[c] = in.flush[c] ? 0 : masks[c];
      scan_skip_[c] = in.skip_off[c];
      stamp_epoch_[c] = search_epoch_[c];
      stamp_gen_[c] = search_gen_[c];
      search_epoch_[c] = in.win_epoch[c];
      search_gen_[c] = in.win_gen[c];
    }
    return d;
  }

  int deficit(int c, int l) const { return deficit_[c][l]; }
  int refill(int c, int l) const { return refill_[c][l]; }
  // lowest and highest deficit of the carrier over its lanes
  int deficit_low(int c) const { return *std::min_element(deficit_[c].begin(), deficit_[c].end()); }
  int deficit_high(int c) const { return *std::max_element(deficit_[c].begin(), deficit_[c].end()); }
  int count(int c) const { return count_[c]; }
  int remaining(int c) const { return remaining_[c]; }
  bool inflight(int c, int l, int p) const { return inflight_[c][l][p]; }
  bool dirty(int c, int l, int p) const { return dirty_[c][l][p]; }
  bool held(int c, int l, int p) const { return held_[c][l][p]; }
  int queued(int c, int l) const { return static_cast<int>(queue_[c][l].size()); }
  int pointer(int c, int l) const { return pointer_[c][l]; }
  bool closing(int c) const { return closing_[c]; }
  bool closed(int c) const { return closed_[c]; }
  const SchedConfig& config() const { return k_; }

 private:
  SchedConfig k_;
  std::vector<std::vector<std::vector<uint8_t>>> dirty_, inflight_, held_, nonzero_, view_;
  std::vector<std::vector<int>> pointer_;
  std::vector<std::vector<std::deque<Candidate>>> queue_;
  std::vector<int> scan_active_;
  std::vector<uint8_t> scan_skip_;
  std::vector<int> search_epoch_, stamp_epoch_;
  std::vector<std::vector<int>> search_gen_, stamp_gen_;
  std::vector<int> count_, remaining_;
  std::vector<std::vector<int>> deficit_;
  std::vector<uint8_t> whole_;
  std::vector<int> left_sets_;
  std::vector<std::vector<uint8_t>> rotation_;
  std::vector<std::vector<std::vector<uint8_t>>> heavier_;  // [lane][a][b]
  std::vector<std::vector<uint8_t>> rotation_next_;
  std::vector<std::vector<std::vector<uint8_t>>> heavier_next_;
  std::vector<std::vector<uint8_t>> backlog_, eligible_;
  std::vector<std::vector<int>> refill_;
  std::vector<int> last_weight_;
  std::vector<std::vector<uint8_t>> grant_;
  std::vector<int> rows_;
  std::vector<uint8_t> closing_, closed_;
  int rotate_ = 0;
  int cycle_ = 0;
  // slot of each position, and the positions that hold a row in each lane
  int slots_ = 0;
  std::vector<int> slot_of_;
  std::vector<std::vector<uint8_t>> present_;
};
