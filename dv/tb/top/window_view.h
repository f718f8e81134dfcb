#ifndef KB_WINDOW_VIEW_H
#define KB_WINDOW_VIEW_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vkb_top.h"
#include "kb_model.h"
#include "verilated_vpi.h"

namespace top {

// window view constants shared with the cases
constexpr int kViewLanes = 16;

inline const kb::Code& view_code() {
  static const kb::Code instance;
  return instance;
}

// testbench view of one carrier's window store, sampled after a clock edge. syndrome and flip
// include the deltas and toggles that kb_wmem has accepted and not yet written to its RAMs.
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

  // writes of validated results still held in kb_supd, already part of syndrome and flip
  std::function<uint64_t()> supd_queued;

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

// one RAM wrapper, read word by word across the macro tiles that kb_ram_1p or kb_ram_1r1w chose
class TiledRam {
 public:
  TiledRam() = default;
  TiledRam(const std::string& path, int width, int depth, bool one_port, std::string* missing)
      : width_(width), depth_(depth) {
    if (width * depth <= kFlopBits) {
      tile_width_ = width;
      tile_depth_ = depth;
      columns_ = 1;
      tiles_.push_back(Signal(path + ".g_flops.mem", missing));
      return;
    }
    // macro table of the wrappers: words, bits and area
    static const int one_port_table[][3] = {{256, 256, 279300}, {64, 256, 155610}, {2048, 39, 338698},
                                            {256, 32, 35112},   {256, 34, 37506},  {128, 64, 36115},
                                            {64, 21, 6171},     {64, 25, 7866},    {64, 28, 8778}};
    static const int two_port_table[][3] = {{128, 64, 28090}, {64, 64, 23408}, {32, 46, 10214}};
    const int(*table)[3] = one_port ? one_port_table : two_port_table;
    int count = one_port ? 9 : 3;
    auto cost = [&](int m) {
      int64_t tiles = int64_t((width + table[m][1] - 1) / table[m][1]) * ((depth + table[m][0] - 1) / table[m][0]);
      return tiles * table[m][2];
    };
    int best = 0;
    for (int m = 1; m < count; ++m) {
      if (cost(m) < cost(best)) best = m;
    }
    tile_depth_ = table[best][0];
    tile_width_ = table[best][1];
    columns_ = (width + tile_width_ - 1) / tile_width_;
    int rows = (depth + tile_depth_ - 1) / tile_depth_;
    for (int row = 0; row < rows; ++row) {
      for (int column = 0; column < columns_; ++column) {
        tiles_.push_back(Signal(path + ".g_macros.g_row[" + std::to_string(row) + "].g_column[" +
                                    std::to_string(column) + "].u_tile.g_macro.u_macro.u_model.mem",
                                missing));
      }
    }
  }

  int width() const { return width_; }

  std::vector<uint64_t> read(int index) const {
    std::vector<uint64_t> out((width_ + 63) / 64);
    int row = index / tile_depth_;
    for (int column = 0; column < columns_; ++column) {
      std::vector<uint64_t> part = tiles_[size_t(row) * columns_ + column].read(index % tile_depth_);
      for (int b = 0; b < tile_width_ && column * tile_width_ + b < width_; ++b) {
        int bit = column * tile_width_ + b;
        out[bit >> 6] |= ((part[b >> 6] >> (b & 63)) & 1) << (bit & 63);
      }
    }
    return out;
  }

 private:
  static constexpr int kFlopBits = 4096;
  int width_ = 0;
  int depth_ = 0;
  int tile_width_ = 0;
  int tile_depth_ = 0;
  int columns_ = 0;
  std::vector<Signal> tiles_;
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
  static constexpr int kEntryWidth = kSynWidth + kGenWidth + kEpochWidth;
  static constexpr int kLaneWidth = 4;
  static constexpr int kPosWidth = 10;
  static constexpr int kBankWidth = 5;

  WmemProbe(const std::string& top, int carrier, std::string* missing) {
    std::string wmem = top + ".kb_top.g_carrier[" + std::to_string(carrier) + "].u_wmem";
    std::string supd = top + ".kb_top.u_supd.g_carrier[" + std::to_string(carrier) + "].u_carrier";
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
    std::string apply = supd + ".u_apply.";
    own_valid_ = at(apply + "own_valid_reg");
    own_lane_ = at(apply + "own_lane_reg");
    own_addr_ = at(apply + "own_addr_reg");
    own_gen_ = at(apply + "own_gen_reg");
    flip_valid_ = at(apply + "flip_valid_reg");
    flip_owner_ = at(apply + "flip_owner_reg");
    flip_cross_ = at(apply + "flip_cross_reg");
    flip_pos_ = at(apply + "flip_pos_reg");
    flip_cross_pos_ = at(apply + "flip_cross_pos_reg");
    flip_bank_ = at(apply + "flip_bank_reg");
    flip_row_ = at(apply + "flip_row_reg");
    flip_col_ = at(apply + "flip_col_reg");
    flip_cross_lane_ = at(apply + "flip_cross_lane_reg");
    flip_cross_addr_ = at(apply + "flip_cross_addr_reg");
    flip_cross_gen_ = at(apply + "flip_cross_gen_reg");
    for (int s = 0; s < kBlockSlots; ++s) {
      for (int p = 0; p < 2; ++p) {
        data_[2 * s + p] = TiledRam(wmem + ".g_data[" + std::to_string(s) + "].g_parity[" + std::to_string(p) +
                                        "].u_ram",
                                    kb::kRows, (kb::kRows + 1) / 2, true, missing);
      }
    }
    for (int k = 0; k < kFlipBanks; ++k) {
      std::string bank = wmem + ".g_flip[" + std::to_string(k) + "].u_bank.";
      FlipBank& f = flip_[k];
      f.ram = TiledRam(bank + "u_ram", kb::kRows, (kb::kRows + 3) / 4, false, missing);
      f.queue_valid = at(bank + "u_queue.valid_reg");
      f.queue_live = at(bank + "u_queue.live_reg");
      f.queue_data = at(bank + "u_queue.data_reg");
      f.modify_valid = at(bank + "modify_valid_reg");
      f.modify_addr = at(bank + "modify_addr_reg");
      f.modify_col = at(bank + "modify_col_reg");
      f.zero_valid = at(bank + "zero_valid_reg");
      std::string queue = supd + ".g_flip[" + std::to_string(k) + "].u_bank.u_queue.";
      f.supd_valid = at(queue + "entry_valid_reg");
      f.supd_data = at(queue + "entry_data_reg");
    }
    for (int l = 0; l < kViewLanes; ++l) {
      std::string bank = wmem + ".g_lane[" + std::to_string(l) + "].u_bank.";
      LaneBank& b = lane_[l];
      int depth = kBlockSlots * kRowsPerLane;
      b.update = TiledRam(bank + "u_update_ram", kEntryWidth, depth, false, missing);
      b.issue = TiledRam(bank + "u_issue_ram", kEntryWidth, depth, false, missing);
      b.queue_valid = at(bank + "u_queue.valid_reg");
      b.queue_live = at(bank + "u_queue.live_reg");
      b.queue_data = at(bank + "u_queue.data_reg");
      b.modify_valid = at(bank + "modify_valid_reg");
      b.modify_addr = at(bank + "modify_addr_reg");
      b.modify_gen = at(bank + "modify_gen_reg");
      b.modify_delta = at(bank + "modify_delta_reg");
      std::string queue = supd + ".g_lane[" + std::to_string(l) + "].u_bank.u_queue.";
      b.supd_valid = at(queue + "entry_valid_reg");
      b.supd_data = at(queue + "entry_data_reg");
    }
  }

  bool leave() const { return leave_.value(); }
  uint32_t active() const { return uint32_t(active_.value()); }

  // queue entries: a delta is {gen, addr, delta} and a toggle {gen, col, addr}, low field first
  static constexpr int kDeltaEntry = kSynWidth + kAddrWidth + kGenWidth;
  static constexpr int kToggleEntry = kFlipAddrWidth + kRowWidth + kGenWidth;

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
    const LaneBank& b = lane_[row % kViewLanes];
    int addr = slot * kRowsPerLane + row / kViewLanes;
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
    std::vector<uint64_t> queue = b.queue_data.read();
    uint64_t queued = b.queue_valid.value() & b.queue_live.value();
    for (int e = 0; e < b.queue_valid.width(); ++e) {
      int lsb = e * kDeltaEntry;
      if (((queued >> e) & 1) && int(Signal::field(queue, lsb + kSynWidth, kAddrWidth)) == addr &&
          current(slot, Signal::field(queue, lsb + kSynWidth + kAddrWidth, kGenWidth))) {
        value ^= uint32_t(Signal::field(queue, lsb, kSynWidth));
      }
    }
    for (const SupdDelta& d : supd_deltas(row % kViewLanes)) {
      if (d.addr == addr && current(slot, d.gen)) value ^= d.delta;
    }
    return value;
  }

  void data(int block_slot, int row, uint64_t* bits) const {
    std::vector<uint64_t> word = data_[2 * block_slot + row % 2].read(row / 2);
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
    std::vector<uint64_t> queue = f.queue_data.read();
    uint64_t queued = f.queue_valid.value() & f.queue_live.value();
    for (int e = 0; e < f.queue_valid.width(); ++e) {
      int lsb = e * kToggleEntry;
      if (((queued >> e) & 1) && int(Signal::field(queue, lsb, kFlipAddrWidth)) == addr) {
        toggle(int(Signal::field(queue, lsb + kFlipAddrWidth, kRowWidth)));
      }
    }
    for (const SupdToggle& t : supd_toggles(4 * block_slot + row % 4)) {
      if (t.row == row) toggle(t.col);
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

  // writes held in kb_supd: its apply stage and its write queues, laid out as in doc/supd.rst
  struct SupdDelta {
    int addr;
    uint64_t gen;
    uint32_t delta;
  };
  struct SupdToggle {
    int row;
    int col;
  };

  std::vector<SupdDelta> supd_deltas(int lane) const {
    std::vector<SupdDelta> out;
    const LaneBank& b = lane_[lane];
    std::vector<uint64_t> data = b.supd_data.read();
    uint64_t valid = b.supd_valid.value();
    const int width = kAddrWidth + kGenWidth + kSynWidth;
    for (int e = 0; e < b.supd_valid.width(); ++e) {
      if (!((valid >> e) & 1)) continue;
      out.push_back({int(Signal::field(data, e * width, kAddrWidth)),
                     Signal::field(data, e * width + kAddrWidth, kGenWidth),
                     uint32_t(Signal::field(data, e * width + kAddrWidth + kGenWidth, kSynWidth))});
    }
    uint64_t own_valid = own_valid_.value();
    std::vector<uint64_t> own_lane = own_lane_.read(), own_addr = own_addr_.read();
    std::vector<uint64_t> own_gen = own_gen_.read();
    uint64_t flip_valid = flip_valid_.value(), flip_cross = flip_cross_.value();
    std::vector<uint64_t> owner = flip_owner_.read(), pos = flip_pos_.read();
    std::vector<uint64_t> cross_pos = flip_cross_pos_.read(), cross_lane = flip_cross_lane_.read();
    std::vector<uint64_t> cross_addr = flip_cross_addr_.read(), cross_gen = flip_cross_gen_.read();
    const int results = own_valid_.width(), flips = flip_valid_.width();
    const int owner_width = results > 1 ? flip_owner_.width() / flips : 1;
    for (int i = 0; i < results; ++i) {
      if (!((own_valid >> i) & 1) || int(Signal::field(own_lane, i * kLaneWidth, kLaneWidth)) != lane)
        continue;
      uint32_t delta = 0;
      for (int m = 0; m < flips; ++m) {
        if (((flip_valid >> m) & 1) && int(Signal::field(owner, m * owner_width, owner_width)) == i)
          delta ^= view_code().h(int(Signal::field(pos, m * kPosWidth, kPosWidth)));
      }
      out.push_back({int(Signal::field(own_addr, i * kAddrWidth, kAddrWidth)),
                     Signal::field(own_gen, i * kGenWidth, kGenWidth), delta});
    }
    for (int m = 0; m < flips; ++m) {
      if (!((flip_valid >> m) & 1) || !((flip_cross >> m) & 1) ||
          int(Signal::field(cross_lane, m * kLaneWidth, kLaneWidth)) != lane)
        continue;
      out.push_back({int(Signal::field(cross_addr, m * kAddrWidth, kAddrWidth)),
                     Signal::field(cross_gen, m * kGenWidth, kGenWidth),
                     view_code().h(int(Signal::field(cross_pos, m * kPosWidth, kPosWidth)))});
    }
    return out;
  }

  std::vector<SupdToggle> supd_toggles(int bank) const {
    std::vector<SupdToggle> out;
    const FlipBank& f = flip_[bank];
    std::vector<uint64_t> data = f.supd_data.read();
    uint64_t valid = f.supd_valid.value();
    const int width = 2 * kRowWidth + kGenWidth;
    for (int e = 0; e < f.supd_valid.width(); ++e) {
      if (!((valid >> e) & 1)) continue;
      out.push_back({int(Signal::field(data, e * width, kRowWidth)),
                     int(Signal::field(data, e * width + kRowWidth, kRowWidth))});
    }
    uint64_t flip_valid = flip_valid_.value();
    std::vector<uint64_t> banks = flip_bank_.read(), rows = flip_row_.read(), cols = flip_col_.read();
    for (int m = 0; m < flip_valid_.width(); ++m) {
      if (!((flip_valid >> m) & 1) || int(Signal::field(banks, m * kBankWidth, kBankWidth)) != bank)
        continue;
      out.push_back({int(Signal::field(rows, m * kRowWidth, kRowWidth)),
                     int(Signal::field(cols, m * kRowWidth, kRowWidth))});
    }
    return out;
  }

  uint64_t supd_queued() const {
    uint64_t count = 0;
    for (int lane = 0; lane < kViewLanes; ++lane) count += supd_deltas(lane).size();
    for (int bank = 0; bank < kFlipBanks; ++bank) count += supd_toggles(bank).size();
    return count;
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
    TiledRam ram;
    Signal queue_valid, queue_live, queue_data;
    Signal modify_valid, modify_addr, modify_col, zero_valid, supd_valid, supd_data;
  };
  struct LaneBank {
    TiledRam update, issue;
    Signal queue_valid, queue_live, queue_data;
    Signal modify_valid, modify_addr, modify_gen, modify_delta, supd_valid, supd_data;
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
  Signal own_valid_, own_lane_, own_addr_, own_gen_, flip_valid_, flip_owner_, flip_cross_;
  Signal flip_pos_, flip_cross_pos_, flip_bank_, flip_row_, flip_col_;
  Signal flip_cross_lane_, flip_cross_addr_, flip_cross_gen_;
  std::array<TiledRam, 2 * kBlockSlots> data_;
  std::array<FlipBank, kFlipBanks> flip_;
  std::array<LaneBank, kViewLanes> lane_;
};

// missing gets the first name of doc/wmem.rst that the model does not have
inline std::unique_ptr<WindowView> bind_window_view(Vkb_top* top, int carrier, std::string* missing) {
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
  view->supd_queued = [probe] { return probe->supd_queued(); };
  view->copies_differ = [probe] { return probe->copies_differ(); };
  return view;
}

// rows of set s that differ from H times its bits, with its right half in block slot s and its
// left half given as rows of data XOR flip
inline uint64_t set_errors(const WindowView& view, int s, const std::vector<uint64_t>& left) {
  const int rows = kb::kRows;
  const int words = (rows + 63) / 64;
  uint64_t errors = 0;
  std::vector<uint64_t> data(words), flip(words);
  for (int row = 0; row < rows; ++row) {
    uint32_t expect = 0;
    for (int big = 0; big < rows; ++big) {
      if ((left[size_t(big) * words + (row >> 6)] >> (row & 63)) & 1) {
        expect ^= view_code().h(2 * rows - 1 - big);
      }
    }
    view.data(s, row, data.data());
    view.flip(s, row, flip.data());
    for (int col = 0; col < rows; ++col) {
      if (((data[col >> 6] ^ flip[col >> 6]) >> (col & 63)) & 1) {
        expect ^= view_code().h(rows - 1 - col);
      }
    }
    errors += view.syndrome(s, row) != expect;
  }
  return errors;
}

// set s is held in syndrome slot s and its left half in the block slot before s. A set whose
// left block is already being overwritten by the next arrival is skipped.
inline uint64_t window_errors(const WindowView& view, uint64_t* sets) {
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

// the window at one instant. Every write of a result validated by then is held whole in the
// RAMs, in kb_wmem or in kb_supd, so the image is complete when it is taken.
class WindowImage {
 public:
  explicit WindowImage(const WindowView& live)
      : active_(live.active()),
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
    queued_ = live.supd_queued();
  }

  // the image needs no later cycles; kept so that callers can treat it like a pending image
  bool fold(const WindowView&) { return true; }

  // kb_supd writes held in kb_supd at the instant
  uint64_t folded() const { return queued_; }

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
  static constexpr int kWords = (kb::kRows + 63) / 64;

  static size_t index(int slot, int row) { return size_t(slot) * kb::kRows + row; }

  uint32_t active_;
  std::array<bool, kSlots> complete_{};
  std::vector<uint32_t> syndromes_;
  std::vector<uint64_t> data_;
  std::vector<uint64_t> flip_;
  uint64_t queued_ = 0;
};

}  // namespace top

#endif
