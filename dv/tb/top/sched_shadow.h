#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "sched_model.h"
#include "window_view.h"

namespace top {

// The cycle-level model of kb_sched, run on the ports of the unit inside the top. It gives the
// candidate queues that the top does not show, and counts the cycles whose grants differ from
// the unit's own, which says how far the queues can be trusted.
class SchedShadow {
 public:
  static constexpr int kCarriers = 4;
  static constexpr int kLanes = 16;

  // the state of one carrier and lane at the start of the cycle, before its grant
  struct Lane {
    int queued = 0;
    bool head_ok = false;
    int pointer = 0;
    // held positions, -1 when none
    std::array<int, 2> held{{-1, -1}};
  };

  SchedShadow(const std::string& sched, const std::string& arb, std::string* missing)
      : model_(config()) {
    auto at = [&](const std::string& name) { return Signal(sched + name, missing); };
    flush_ = at("flush");
    enable_ = at("rx_enable");
    lock_ = at("rx_lock");
    skip_off_ = at("skip_off");
    weight_ = at("weight");
    credit_ok_ = at("credit_ok");
    win_epoch_ = at("win_epoch");
    win_gen_ = at("win_gen");
    win_active_ = at("win_active");
    win_oldest_ = at("win_oldest");
    win_leave_ = at("win_leave");
    win_leave_next_ = at("win_leave_next");
    wr_valid_ = at("wr_valid");
    wr_addr_ = at("wr_addr");
    wr_nonzero_ = at("wr_nonzero");
    rel_valid_ = at("rel_valid");
    rel_carrier_ = at("rel_carrier");
    rel_addr_ = at("rel_addr");
    rel_dirty_ = at("rel_dirty");
    judged_valid_ = at("judged_rel_valid");
    judged_addr_ = at("judged_rel_addr");
    judged_dirty_ = at("judged_rel_dirty");
    syn_valid_ = at("syn_valid");
    syn_row_ = at("syn_row");
    backlog_ = at("result_backlog");
    grant_ = Signal(arb + "grant", missing);
    in_.size(config());
  }

  static SchedConfig config() {
    SchedConfig k;
    k.carriers = kCarriers;
    k.lanes = kLanes;
    k.rows = 510;
    k.interval = 975;
    k.floor = 2550;
    k.rpl = 32;
    k.positions = 6 * 32;
    k.depth = 2;
    k.deficit_min = -32768;
    k.backlog_max = 63;
    return k;
  }

  // one cycle, sampled after the inputs settle and before the clock edge
  void sample(bool in_reset) {
    if (in_reset) {
      model_.reset();
      return;
    }
    read_inputs();
    for (int c = 0; c < kCarriers; ++c) {
      ranked[c] = model_.ranked(in_, c);
      for (int l = 0; l < kLanes; ++l) {
        Lane& lane = lanes[c][l];
        lane.queued = model_.queued(c, l);
        lane.head_ok = model_.head_ok(in_, c, l);
        lane.pointer = model_.pointer(c, l);
        lane.held = {{-1, -1}};
        int n = 0;
        for (int p = 0; p < 6 * 32 && n < 2; ++p) {
          if (model_.held(c, l, p)) lane.held[n++] = p;
        }
      }
    }
    SchedDecision d = model_.step(in_);
    const uint64_t granted = grant_.read()[0];
    bool same = true;
    for (int l = 0; l < kLanes; ++l) {
      int carrier = -1;
      for (int c = 0; c < kCarriers; ++c) {
        if ((granted >> (c * kLanes + l)) & 1) carrier = c;
      }
      model_grant[l] = d.carrier[l];
      same &= carrier == d.carrier[l];
    }
    ++cycles;
    if (!same && !differing++) first_difference = cycles;
  }

  const SchedInputs& inputs() const { return in_; }

  std::array<std::array<Lane, kLanes>, kCarriers> lanes{};
  std::array<bool, kCarriers> ranked{};
  std::array<int, kLanes> model_grant{};
  uint64_t cycles = 0;
  uint64_t differing = 0;
  uint64_t first_difference = 0;

 private:
  static int field(const std::vector<uint64_t>& bits, int index, int width) {
    return int(Signal::field(bits, index * width, width));
  }

  void read_inputs() {
    const uint64_t flush = flush_.value(), enable = enable_.value(), lock = lock_.value();
    const uint64_t skip = skip_off_.value(), credit = credit_ok_.value(), leave = win_leave_.value();
    const uint64_t notice = win_leave_next_.value();
    const std::vector<uint64_t> weight = weight_.read(), epoch = win_epoch_.read();
    const std::vector<uint64_t> gen = win_gen_.read(), active = win_active_.read();
    const std::vector<uint64_t> oldest = win_oldest_.read();
    const int weight_w = weight_.width() / kCarriers, epoch_w = win_epoch_.width() / kCarriers;
    const int gen_w = win_gen_.width() / (6 * kCarriers), slot_w = win_oldest_.width() / kCarriers;
    for (int c = 0; c < kCarriers; ++c) {
      in_.flush[c] = (flush >> c) & 1;
      in_.enable[c] = (enable >> c) & 1;
      in_.lock[c] = (lock >> c) & 1;
      in_.skip_off[c] = (skip >> c) & 1;
      in_.credit_ok[c] = (credit >> c) & 1;
      in_.win_leave[c] = (leave >> c) & 1;
      in_.win_leave_next[c] = (notice >> c) & 1;
      in_.weight[c] = field(weight, c, weight_w);
      in_.win_epoch[c] = field(epoch, c, epoch_w);
      in_.win_active[c] = field(active, c, 6);
      in_.win_oldest[c] = field(oldest, c, slot_w);
      for (int s = 0; s < 6; ++s) in_.win_gen[c][s] = field(gen, 6 * c + s, gen_w);
    }
    const uint64_t delta = syn_valid_.value();
    const std::vector<uint64_t> delta_row = syn_row_.read(), backlog = backlog_.read();
    const int row_w = syn_row_.width() / kCarriers, backlog_w = backlog_.width() / kCarriers;
    for (int c = 0; c < kCarriers; ++c) {
      in_.syn_valid[c] = (delta >> c) & 1;
      in_.syn_row[c] = field(delta_row, c, row_w);
      in_.result_backlog[c] = field(backlog, c, backlog_w);
    }

    const uint64_t written = wr_valid_.value(), nonzero = wr_nonzero_.value();
    const std::vector<uint64_t> wr_addr = wr_addr_.read();
    const int addr_w = wr_addr_.width() / (kCarriers * kLanes);
    const uint64_t released = rel_valid_.value(), dirty = rel_dirty_.value();
    const std::vector<uint64_t> rel_carrier = rel_carrier_.read(), rel_addr = rel_addr_.read();
    const int carrier_w = rel_carrier_.width() / kLanes;
    const uint64_t judged = judged_valid_.value(), judged_dirty = judged_dirty_.value();
    const std::vector<uint64_t> judged_addr = judged_addr_.read();
    for (int l = 0; l < kLanes; ++l) {
      in_.rel_valid[l] = (released >> l) & 1;
      in_.rel_dirty[l] = (dirty >> l) & 1;
      in_.rel_carrier[l] = field(rel_carrier, l, carrier_w);
      in_.rel_addr[l] = field(rel_addr, l, addr_w);
    }
    for (int c = 0; c < kCarriers; ++c) {
      for (int l = 0; l < kLanes; ++l) {
        const int index = c * kLanes + l;
        in_.wr_valid[c][l] = (written >> index) & 1;
        in_.wr_nonzero[c][l] = (nonzero >> index) & 1;
        in_.wr_addr[c][l] = field(wr_addr, index, addr_w);
        in_.judged_valid[c][l] = (judged >> index) & 1;
        in_.judged_dirty[c][l] = (judged_dirty >> index) & 1;
        in_.judged_addr[c][l] = field(judged_addr, index, addr_w);
      }
    }
  }

  SchedModel model_;
  SchedInputs in_;
  Signal flush_, enable_, lock_, skip_off_, weight_, credit_ok_;
  Signal win_epoch_, win_gen_, win_active_, win_oldest_, win_leave_, win_leave_next_;
  Signal syn_valid_, syn_row_, backlog_;
  Signal wr_valid_, wr_addr_, wr_nonzero_;
  Signal rel_valid_, rel_carrier_, rel_addr_, rel_dirty_;
  Signal judged_valid_, judged_addr_, judged_dirty_;
  Signal grant_;
};

}  // namespace top
