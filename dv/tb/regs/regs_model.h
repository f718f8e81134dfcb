// the model decodes addresses from its own copy of the register tables and
// not from sw/kb_regs.h, so a wrong header shows up as a mismatch
#pragma once

#include <cstdint>
#include <vector>

namespace regs_model {

enum Counter {
  CORR_ONES,
  CORR_ZEROS,
  UNCORR,
  NONZERO,
  SLOTS,
  BLOCKS,
  PRIMING,
  CLIENT_DROP,
  TX_UNDERRUN,
  TX_JUSTIFY,
  LOCK_LOSS,
  COUNTERS
};

// alarm numbers a of the specification, at bit 8 c + a
enum Alarm { LOL, RATE, LINE_STOP, BACKPRESSURE, DROP, UNDERRUN, UNCORR_ALARM, LOCK, ALARMS };

enum RxState { HUNT = 0, CONFIRM = 1, LOCKED = 2 };

// flush_cause of kb_rxsync
enum FlushCause { CAUSE_LOL = 0, CAUSE_RATE = 1, CAUSE_LINE_STOP = 2, CAUSE_DISABLE = 3 };

struct Config {
  int carriers;
  int lanes;
  int rows;
  int interval;
  int counter_w;
  int slots_w;
};

// every input of one cycle. As in kb_top, the flush, client drop, transmit
// underrun and nonzero retirement inputs of the alarms are the increments of
// LOCK_LOSS, CLIENT_DROP, TX_UNDERRUN and NONZERO.
struct Inputs {
  bool rst_n = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  bool interval_start = false;
  uint32_t mark_valid = 0;
  uint32_t tx_block_start = 0;
  uint32_t tx_running = 0;
  uint32_t clearing = 0;
  uint32_t lock_event = 0;
  uint32_t backpressure = 0;
  uint32_t interval_active = 0;
  std::vector<uint32_t> rx_state;
  std::vector<uint32_t> flush_cause;
  std::vector<uint32_t> rx_header;
  std::vector<uint32_t> interval_slots;
  std::vector<std::vector<uint32_t>> increment;

  explicit Inputs(int carriers = 4)
      : rx_state(carriers, 0),
        flush_cause(carriers, 0),
        rx_header(carriers, 0),
        interval_slots(carriers, 0),
        increment(carriers, std::vector<uint32_t>(COUNTERS, 0)) {}
};

enum Access { RO, RW, W1C };

enum Reg {
  ID,
  PARAM,
  CTRL,
  IRQ_STATUS,
  IRQ_ENABLE,
  ALARM,
  INTERVAL,
  RX_CFG,
  TX_CFG,
  WEIGHT,
  BP_LIMIT,
  PENDING,
  STATUS,
  RX_HEADER,
  C_CORR_ONES,
  C_CORR_ZEROS,
  C_UNCORR,
  C_NONZERO,
  SLOTS_LO,
  SLOTS_HI,
  SLOTS_MIN,
  C_BLOCKS,
  C_PRIMING,
  C_CLIENT_DROP,
  C_TX_UNDERRUN,
  C_TX_JUSTIFY,
  C_LOCK_LOSS,
  UNMAPPED
};

struct Decoded {
  Reg reg = UNMAPPED;
  int carrier = -1;
};

struct Entry {
  uint32_t offset;
  Reg reg;
  Access access;
};

// register tables of the specification
static const Entry kGlobal[] = {
    {0x000, ID, RO},         {0x004, PARAM, RO}, {0x008, CTRL, RW},     {0x00C, IRQ_STATUS, W1C},
    {0x010, IRQ_ENABLE, RW}, {0x014, ALARM, RO}, {0x018, INTERVAL, RO},
};

static const Entry kCarrier[] = {
    {0x00, RX_CFG, RW},        {0x04, TX_CFG, RW},       {0x08, WEIGHT, RW},
    {0x0C, BP_LIMIT, RW},      {0x10, PENDING, RO},      {0x14, STATUS, RO},
    {0x18, RX_HEADER, RO},     {0x20, C_CORR_ONES, RO},  {0x24, C_CORR_ZEROS, RO},
    {0x28, C_UNCORR, RO},      {0x2C, C_NONZERO, RO},    {0x30, SLOTS_LO, RO},
    {0x34, SLOTS_HI, RO},      {0x38, SLOTS_MIN, RO},    {0x3C, C_BLOCKS, RO},
    {0x40, C_PRIMING, RO},     {0x44, C_CLIENT_DROP, RO}, {0x48, C_TX_UNDERRUN, RO},
    {0x4C, C_TX_JUSTIFY, RO},  {0x50, C_LOCK_LOSS, RO},
};

static const uint32_t kCarrierStride = 0x100;
static const uint32_t kCarrierFirst = 0x100;

class Model {
 public:
  explicit Model(const Config& config) : cfg(config), carriers(config.carriers) { reset(); }

  Config cfg;

  struct Carrier {
    uint32_t rx_shadow, rx_applied;
    uint32_t tx_shadow, tx_applied;
    uint32_t weight_shadow, weight_applied;
    uint32_t bp_shadow, bp_applied;
    uint32_t pending;
    uint64_t live[COUNTERS];
    uint64_t snap[COUNTERS];
    bool min_empty;
    uint32_t min_live;
    bool min_snap_empty;
    uint32_t min_snap;
  };
  std::vector<Carrier> carriers;
  bool snap_clear = false;
  bool snap_request = false;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t interval_count = 0;
  uint32_t backpressure_before = 0;

  void reset() {
    for (auto& c : carriers) {
      c.rx_shadow = c.rx_applied = 0;
      c.tx_shadow = c.tx_applied = 0;
      c.weight_shadow = c.weight_applied = 1;
      c.bp_shadow = c.bp_applied = 64;
      c.pending = 0;
      for (int k = 0; k < COUNTERS; k++) c.live[k] = c.snap[k] = 0;
      c.min_empty = c.min_snap_empty = true;
      c.min_live = c.min_snap = 0;
    }
    snap_clear = false;
    snap_request = false;
    irq_status = irq_enable = 0;
    interval_count = 0;
    backpressure_before = 0;
  }

  int counter_width(int k) const { return k == SLOTS ? cfg.slots_w : cfg.counter_w; }
  uint64_t counter_mask(int k) const {
    int w = counter_width(k);
    return w >= 64 ? ~0ull : ((1ull << w) - 1);
  }
  uint32_t alarm_mask() const {
    int bits = 8 * cfg.carriers;
    return bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1);
  }

  Decoded decode(uint32_t addr, Access* access) const {
    Decoded d;
    *access = RO;
    addr &= 0xFFF;
    if (addr & 3) return d;
    if (addr < kCarrierFirst) {
      for (const Entry& e : kGlobal) {
        if (e.offset == addr) {
          d.reg = e.reg;
          *access = e.access;
        }
      }
      return d;
    }
    uint32_t carrier = (addr - kCarrierFirst) / kCarrierStride;
    uint32_t offset = (addr - kCarrierFirst) % kCarrierStride;
    if ((int)carrier >= cfg.carriers) return d;
    for (const Entry& e : kCarrier) {
      if (e.offset == offset) {
        d.reg = e.reg;
        d.carrier = (int)carrier;
        *access = e.access;
      }
    }
    return d;
  }

  // PSLVERR of a transfer
  bool error(uint32_t addr, bool write) const {
    Access access;
    Decoded d = decode(addr, &access);
    if (d.reg == UNMAPPED) return true;
    return write && access == RO;
  }

  static uint32_t alarm_bit(int c, int a) { return 1u << (8 * c + a); }

  // alarm table: the event of each alarm in this cycle
  uint32_t alarm_events(const Inputs& in) const {
    uint32_t events = 0;
    for (int c = 0; c < cfg.carriers; c++) {
      const std::vector<uint32_t>& inc = in.increment[c];
      bool flush = inc[LOCK_LOSS] != 0;
      uint32_t cause = in.flush_cause[c];
      bool rise = ((in.backpressure & ~backpressure_before) >> c) & 1;
      if (flush && cause == CAUSE_LOL) events |= alarm_bit(c, LOL);
      if (flush && cause == CAUSE_RATE) events |= alarm_bit(c, RATE);
      if (flush && cause == CAUSE_LINE_STOP) events |= alarm_bit(c, LINE_STOP);
      if (rise) events |= alarm_bit(c, BACKPRESSURE);
      if (inc[CLIENT_DROP] != 0) events |= alarm_bit(c, DROP);
      if (inc[TX_UNDERRUN] != 0) events |= alarm_bit(c, UNDERRUN);
      if (inc[NONZERO] != 0) events |= alarm_bit(c, UNCORR_ALARM);
      if ((in.lock_event >> c) & 1) events |= alarm_bit(c, LOCK);
    }
    return events & alarm_mask();
  }

  // the alarms present now: lock lost while the receive direction is enabled,
  // backpressure while it lasts, lock while in LOCK, and every other alarm in
  // the cycle of its event
  uint32_t alarm_levels(const Inputs& in) const {
    uint32_t events = alarm_events(in);
    uint32_t levels = 0;
    for (int c = 0; c < cfg.carriers; c++) {
      bool locked = in.rx_state[c] == LOCKED;
      if ((carriers[c].rx_applied & 1) && !locked) levels |= alarm_bit(c, LOL);
      levels |= events & (alarm_bit(c, RATE) | alarm_bit(c, LINE_STOP) | alarm_bit(c, DROP) |
                          alarm_bit(c, UNCORR_ALARM));
      if ((in.backpressure >> c) & 1) levels |= alarm_bit(c, BACKPRESSURE);
      if (in.increment[c][TX_UNDERRUN] != 0) levels |= alarm_bit(c, UNDERRUN);
      if (locked) levels |= alarm_bit(c, LOCK);
    }
    return levels & alarm_mask();
  }

  bool active(int c, const Inputs& in) const {
    return (carriers[c].rx_applied & 1) && in.rx_state[c] == LOCKED;
  }

  // value of a read in the access phase, from the state and this cycle's inputs
  uint32_t read(uint32_t addr, const Inputs& in) const {
    Access access;
    Decoded d = decode(addr, &access);
    if (d.reg == UNMAPPED) return 0;
    if (d.carrier < 0) {
      switch (d.reg) {
        case ID:
          return 0x4B420100u;
        case PARAM:
          return (uint32_t)cfg.carriers | ((uint32_t)cfg.lanes << 8) | ((uint32_t)cfg.rows << 16);
        case CTRL:
          return snap_clear ? 2u : 0u;
        case IRQ_STATUS:
          return irq_status;
        case IRQ_ENABLE:
          return irq_enable;
        case ALARM:
          return alarm_levels(in);
        case INTERVAL:
          return interval_count;
        default:
          return 0;
      }
    }
    const int c = d.carrier;
    const Carrier& s = carriers[c];
    switch (d.reg) {
      case RX_CFG:
        return s.rx_shadow;
      case TX_CFG:
        return s.tx_shadow;
      case WEIGHT:
        return s.weight_shadow;
      case BP_LIMIT:
        return s.bp_shadow;
      case PENDING:
        return s.pending;
      case STATUS:
        return in.rx_state[c] | (active(c, in) ? 4u : 0u) | (((in.tx_running >> c) & 1) << 3) |
               (((in.clearing >> c) & 1) << 4);
      case RX_HEADER:
        return in.rx_header[c] & 0xFFFFF;
      case C_CORR_ONES:
        return (uint32_t)s.snap[CORR_ONES];
      case C_CORR_ZEROS:
        return (uint32_t)s.snap[CORR_ZEROS];
      case C_UNCORR:
        return (uint32_t)s.snap[UNCORR];
      case C_NONZERO:
        return (uint32_t)s.snap[NONZERO];
      case SLOTS_LO:
        return (uint32_t)s.snap[SLOTS];
      case SLOTS_HI:
        return (uint32_t)(s.snap[SLOTS] >> 32);
      case SLOTS_MIN:
        return s.min_snap_empty ? 0xFFFFFFFFu : s.min_snap;
      case C_BLOCKS:
        return (uint32_t)s.snap[BLOCKS];
      case C_PRIMING:
        return (uint32_t)s.snap[PRIMING];
      case C_CLIENT_DROP:
        return (uint32_t)s.snap[CLIENT_DROP];
      case C_TX_UNDERRUN:
        return (uint32_t)s.snap[TX_UNDERRUN];
      case C_TX_JUSTIFY:
        return (uint32_t)s.snap[TX_JUSTIFY];
      case C_LOCK_LOSS:
        return (uint32_t)s.snap[LOCK_LOSS];
      default:
        return 0;
    }
  }

  bool irq() const { return (irq_status & irq_enable) != 0; }

  static uint32_t byte_mask(uint32_t strb) {
    uint32_t m = 0;
    for (int b = 0; b < 4; b++) {
      if (strb & (1u << b)) m |= 0xFFu << (8 * b);
    }
    return m;
  }

  static uint32_t merge(uint32_t old, uint32_t data, uint32_t strb, uint32_t field) {
    uint32_t m = byte_mask(strb) & field;
    return (old & ~m) | (data & m);
  }

  // state after the rising edge that ends a cycle with these inputs
  void step(const Inputs& in) {
    if (!in.rst_n) {
      reset();
      return;
    }

    // apply points and the settings they take, from the state before any write
    for (int c = 0; c < cfg.carriers; c++) {
      Carrier& s = carriers[c];
      bool rx_boundary = active(c, in);
      bool tx_boundary = s.tx_applied && ((in.tx_running >> c) & 1);
      bool rx_now = rx_boundary ? ((in.mark_valid >> c) & 1) : in.interval_start;
      bool tx_now = tx_boundary ? ((in.tx_block_start >> c) & 1) : in.interval_start;
      uint32_t apply = (rx_now ? 1u : 0u) | (tx_now ? 2u : 0u) | (in.interval_start ? 4u : 0u) |
                       (rx_now ? 8u : 0u);
      uint32_t take = apply & s.pending;
      if (take & 1) s.rx_applied = s.rx_shadow;
      if (take & 2) s.tx_applied = s.tx_shadow;
      if (take & 4) s.weight_applied = s.weight_shadow;
      if (take & 8) s.bp_applied = s.bp_shadow;
      s.pending &= ~apply;
    }

    // counters, with the snapshot requested by the previous cycle's write
    bool snap = snap_request;
    for (int c = 0; c < cfg.carriers; c++) {
      Carrier& s = carriers[c];
      for (int k = 0; k < COUNTERS; k++) {
        uint64_t next = (s.live[k] + in.increment[c][k]) & counter_mask(k);
        if (snap) s.snap[k] = next;
        s.live[k] = (snap && snap_clear) ? 0 : next;
      }
      bool min_empty = s.min_empty;
      uint32_t min_value = s.min_live;
      if (in.interval_start && ((in.interval_active >> c) & 1) &&
          (min_empty || in.interval_slots[c] < min_value)) {
        min_empty = false;
        min_value = in.interval_slots[c];
      }
      if (snap) {
        s.min_snap_empty = min_empty;
        s.min_snap = min_value;
      }
      s.min_empty = (snap && snap_clear) ? true : min_empty;
      s.min_live = min_value;
    }
    snap_request = false;

    // alarms
    uint32_t events = alarm_events(in);
    uint32_t clear = 0;

    // bus write
    bool write = in.psel && in.penable && in.pwrite && !error(in.paddr, true);
    if (write) {
      Access access;
      Decoded d = decode(in.paddr, &access);
      if (d.carrier < 0) {
        switch (d.reg) {
          case CTRL:
            if (in.pstrb & 1) {
              snap_request = in.pwdata & 1;
              snap_clear = (in.pwdata >> 1) & 1;
            }
            break;
          case IRQ_STATUS:
            clear = in.pwdata & byte_mask(in.pstrb);
            break;
          case IRQ_ENABLE:
            irq_enable = merge(irq_enable, in.pwdata, in.pstrb, alarm_mask());
            break;
          default:
            break;
        }
      } else {
        Carrier& s = carriers[d.carrier];
        switch (d.reg) {
          case RX_CFG:
            s.rx_shadow = merge(s.rx_shadow, in.pwdata, in.pstrb, 0x3);
            s.pending |= 1;
            break;
          case TX_CFG:
            s.tx_shadow = merge(s.tx_shadow, in.pwdata, in.pstrb, 0x1);
            s.pending |= 2;
            break;
          case WEIGHT:
            s.weight_shadow = merge(s.weight_shadow, in.pwdata, in.pstrb, 0xFF);
            s.pending |= 4;
            break;
          case BP_LIMIT:
            s.bp_shadow = merge(s.bp_shadow, in.pwdata, in.pstrb, 0xFFFF);
            s.pending |= 8;
            break;
          default:
            break;
        }
      }
    }

    irq_status = ((irq_status & ~clear) | events) & alarm_mask();
    backpressure_before = in.backpressure;
    if (in.interval_start) interval_count++;
  }
};

}  // namespace regs_model
