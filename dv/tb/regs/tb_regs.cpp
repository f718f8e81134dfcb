#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vkb_regs_tb.h"
#include "kb_regs.h"
#include "regs_model.h"
#include "verilated.h"

#ifndef TB_CARRIERS
#define TB_CARRIERS 4
#endif
#ifndef TB_LANES
#define TB_LANES 16
#endif
#ifndef TB_ROWS
#define TB_ROWS 510
#endif
#ifndef TB_INTERVAL
#define TB_INTERVAL 975
#endif
#ifndef TB_COUNTER_W
#define TB_COUNTER_W 32
#endif
#ifndef TB_SLOTS_W
#define TB_SLOTS_W 48
#endif

using namespace regs_model;

namespace {

constexpr int clog2(int n) {
  int w = 0;
  while ((1 << w) < n) w++;
  return w;
}

constexpr int kCarriers = TB_CARRIERS;
constexpr int kRowCountW = clog2(TB_ROWS + 1);
constexpr int kLaneCountW = clog2(TB_LANES + 1);
constexpr int kIntervalCountW = clog2(TB_LANES * TB_INTERVAL + 1);
constexpr uint32_t kIntervalSlotsMax = TB_LANES * TB_INTERVAL;
constexpr uint64_t kCycleLimit = 20000000;
constexpr int kReportLimit = 12;

// alarm numbers through the header, in the order of the model's table
const int kAlarmNumber[ALARMS] = {KB_ALARM_LOL,    KB_ALARM_RATE,     KB_ALARM_LINE_STOP,
                                  KB_ALARM_BACKPRESSURE, KB_ALARM_DROP, KB_ALARM_UNDERRUN,
                                  KB_ALARM_UNCORR, KB_ALARM_LOCK};
const char* const kAlarmName[ALARMS] = {"LOL",  "RATE",     "LINE_STOP", "BACKPRESSURE",
                                        "DROP", "UNDERRUN", "UNCORR",    "LOCK"};

const char* const kCounterName[COUNTERS] = {"CORR_ONES", "CORR_ZEROS",  "UNCORR",
                                            "NONZERO",   "SLOTS",       "BLOCKS",
                                            "PRIMING",   "CLIENT_DROP", "TX_UNDERRUN",
                                            "TX_JUSTIFY", "LOCK_LOSS"};

// counter registers through the header
const uint32_t kCounterOffset[COUNTERS] = {
    KB_REG_CORR_ONES, KB_REG_CORR_ZEROS, KB_REG_UNCORR,      KB_REG_NONZERO,
    KB_REG_SLOTS_LO,  KB_REG_BLOCKS,     KB_REG_PRIMING,     KB_REG_CLIENT_DROP,
    KB_REG_TX_UNDERRUN, KB_REG_TX_JUSTIFY, KB_REG_LOCK_LOSS};

uint32_t increment_limit(int k) {
  switch (k) {
    case CORR_ONES:
    case CORR_ZEROS:
    case NONZERO:
      return TB_ROWS;
    case UNCORR:
    case SLOTS:
      return TB_LANES;
    case CLIENT_DROP:
      return 2;
    default:
      return 1;
  }
}

int counter_width(int k) { return k == SLOTS ? TB_SLOTS_W : TB_COUNTER_W; }

uint64_t width_mask(int w) { return w >= 64 ? ~0ull : ((1ull << w) - 1); }

uint32_t alarm_mask() { return kCarriers >= 4 ? 0xFFFFFFFFu : ((1u << (8 * kCarriers)) - 1); }

// bit fields of Verilated ports of any width
template <typename T>
void put_bits(T& sig, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t mask = width_mask(width) << lsb;
    uint64_t word = static_cast<uint64_t>(sig);
    word = (word & ~mask) | ((value << lsb) & mask);
    sig = static_cast<T>(word);
  } else {
    // at most three words, one 64-bit window at a time
    int word = lsb / 32;
    int shift = lsb % 32;
    uint64_t window = static_cast<uint64_t>(sig[word]);
    if (word + 1 < static_cast<int>(sizeof(sig) / 4)) window |= static_cast<uint64_t>(sig[word + 1]) << 32;
    uint64_t mask = width_mask(width) << shift;
    window = (window & ~mask) | ((value << shift) & mask);
    sig[word] = static_cast<uint32_t>(window);
    if (word + 1 < static_cast<int>(sizeof(sig) / 4)) sig[word + 1] = static_cast<uint32_t>(window >> 32);
  }
}

template <typename T>
uint64_t get_bits(const T& sig, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(sig) >> lsb) & width_mask(width);
  } else {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      value |= static_cast<uint64_t>((sig[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
  }
}

struct Watchdog {};

struct Transfer {
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0;
  bool write = false;
  bool done = false;
  uint32_t rdata = 0;
  bool err = false;
  uint64_t access_cycle = 0;
};

// APB4 host with random gaps between transfers
class Host {
 public:
  enum Phase { IDLE, SETUP, ACCESS };

  explicit Host(std::mt19937_64& rng) : rng_(rng) {}

  Phase phase = IDLE;
  size_t current = 0;
  int max_gap = 4;
  std::vector<Transfer> transfers;

  size_t submit(uint32_t addr, bool write, uint32_t data, uint32_t strb) {
    Transfer t;
    t.addr = addr;
    t.write = write;
    t.data = data;
    t.strb = write ? strb : 0;
    transfers.push_back(t);
    queue_.push_back(transfers.size() - 1);
    return transfers.size() - 1;
  }

  bool idle() const { return phase == IDLE && queue_.empty(); }

  void drop_queue() { queue_.clear(); }

  void abandon() {
    phase = IDLE;
    gap_ = 0;
  }

  void drive(Inputs& in) {
    if (phase == IDLE) {
      if (gap_ > 0) {
        gap_--;
      } else if (!queue_.empty()) {
        current = queue_.front();
        queue_.pop_front();
        phase = SETUP;
      }
    }
    if (phase == IDLE) {
      // idle bus with random address and data
      in.psel = false;
      in.penable = false;
      uint64_t junk = rng_();
      in.pwrite = junk & 1;
      in.paddr = (junk >> 1) & 0xFFF;
      in.pstrb = (junk >> 13) & 0xF;
      in.pwdata = static_cast<uint32_t>(junk >> 32);
      return;
    }
    const Transfer& t = transfers[current];
    in.psel = true;
    in.penable = phase == ACCESS;
    in.pwrite = t.write;
    in.paddr = t.addr;
    in.pwdata = t.write ? t.data : static_cast<uint32_t>(rng_());
    in.pstrb = t.strb;
  }

  // bus state seen at the rising edge
  void sample(bool ready, uint32_t rdata, bool err, uint64_t cycle) {
    if (phase == SETUP) {
      phase = ACCESS;
      return;
    }
    if (phase == ACCESS && ready) {
      Transfer& t = transfers[current];
      t.done = true;
      t.rdata = rdata;
      t.err = err;
      t.access_cycle = cycle;
      phase = IDLE;
      gap_ = next_gap();
    }
  }

 private:
  int next_gap() {
    if (max_gap == 0 || rng_() % 3 == 0) return 0;
    return static_cast<int>(rng_() % (max_gap + 1));
  }

  std::mt19937_64& rng_;
  std::deque<size_t> queue_;
  int gap_ = 0;
};

// background stimulus of one cycle
struct Traffic {
  double increment = 0;
  bool every_cycle = false;
  bool full_rate = false;
  int interval_period = 0;
  double interval = 0;
  double mark = 0;
  double tx_start = 0;
  double alarm = 0;
  double status = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : ctx(context),
        top(new Vkb_regs_tb{context}),
        model(Config{kCarriers, TB_LANES, TB_ROWS, TB_INTERVAL, TB_COUNTER_W, TB_SLOTS_W}),
        in(kCarriers),
        host(rng),
        rng(1) {}

  ~Bench() {
    top->final();
    delete top;
  }

  VerilatedContext* ctx;
  Vkb_regs_tb* top;
  Model model;
  Inputs in;
  Host host;
  std::mt19937_64 rng;
  uint64_t cycles = 0;
  uint64_t test_cycles = 0;
  int errors = 0;
  std::string name;
  std::function<void()> background;
  std::function<void()> hook;

  // own running sums of the increments, for the snapshot checks
  uint64_t total[kCarriers][COUNTERS] = {};
  uint64_t base[kCarriers][COUNTERS] = {};
  uint64_t expect_snap[kCarriers][COUNTERS] = {};
  bool snap_clear_written = false;
  bool snap_now = false;
  uint64_t snapshots = 0;
  uint64_t last_snap_cycle = 0;
  bool reset_seen = false;

  void fail(const char* fmt, ...) {
    errors++;
    if (errors > kReportLimit) return;
    char text[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    printf("  %s cycle %" PRIu64 ": %s\n", name.c_str(), cycles, text);
  }

  void expect(bool ok, const char* fmt, ...) {
    if (ok) return;
    char text[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    fail("%s", text);
  }

  void expect_eq(uint64_t seen, uint64_t want, const char* what) {
    if (seen != want) fail("%s: 0x%" PRIx64 ", expected 0x%" PRIx64, what, seen, want);
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

  bool chance(double p) { return p > 0 && uniform() < p; }

  void drive_ports() {
    top->rst_n = in.rst_n;
    top->s_apb_psel = in.psel;
    top->s_apb_penable = in.penable;
    top->s_apb_pwrite = in.pwrite;
    top->s_apb_paddr = in.paddr;
    top->s_apb_pwdata = in.pwdata;
    top->s_apb_pstrb = in.pstrb;
    top->s_apb_pprot = static_cast<uint8_t>(in.pwdata >> 29);
    top->interval_start = in.interval_start;
    top->mark_valid = in.mark_valid;
    top->tx_block_start = in.tx_block_start;
    top->tx_running = in.tx_running;
    top->win_clearing = in.clearing;
    top->lock_event = in.lock_event;
    top->backpressure = in.backpressure;
    top->interval_active = in.interval_active;
    for (int c = 0; c < kCarriers; c++) {
      put_bits(top->rx_state, 2 * c, 2, in.rx_state[c]);
      put_bits(top->flush_cause, 2 * c, 2, in.flush_cause[c]);
      put_bits(top->rx_header, 20 * c, 20, in.rx_header[c]);
      put_bits(top->interval_slots, kIntervalCountW * c, kIntervalCountW, in.interval_slots[c]);
      const std::vector<uint32_t>& inc = in.increment[c];
      put_bits(top->corr_ones, kRowCountW * c, kRowCountW, inc[CORR_ONES]);
      put_bits(top->corr_zeros, kRowCountW * c, kRowCountW, inc[CORR_ZEROS]);
      put_bits(top->leave_nonzero, kRowCountW * c, kRowCountW, inc[NONZERO]);
      put_bits(top->rejected, kLaneCountW * c, kLaneCountW, inc[UNCORR]);
      put_bits(top->slots_used, kLaneCountW * c, kLaneCountW, inc[SLOTS]);
      put_bits(top->block_delivered, c, 1, inc[BLOCKS]);
      put_bits(top->block_priming, c, 1, inc[PRIMING]);
      put_bits(top->client_drop, 2 * c, 2, inc[CLIENT_DROP]);
      put_bits(top->tx_underrun, c, 1, inc[TX_UNDERRUN]);
      put_bits(top->tx_justify, c, 1, inc[TX_JUSTIFY]);
      put_bits(top->flush, c, 1, inc[LOCK_LOSS]);
    }
  }

  // applied settings at the ports
  bool rx_enable(int c) { return get_bits(top->rx_enable, c, 1); }
  bool skip_off(int c) { return get_bits(top->skip_off, c, 1); }
  bool tx_enable(int c) { return get_bits(top->tx_enable, c, 1); }
  uint32_t weight(int c) { return static_cast<uint32_t>(get_bits(top->weight, 8 * c, 8)); }
  uint32_t bp_limit(int c) { return static_cast<uint32_t>(get_bits(top->bp_limit, 16 * c, 16)); }
  bool rx_lock(int c) { return get_bits(top->rx_lock, c, 1); }

  void check_outputs() {
    if (top->s_apb_pready != in.rst_n) fail("pready %d with rst_n %d", top->s_apb_pready, in.rst_n);
    bool want_irq = in.rst_n && model.irq();
    if (top->irq != want_irq) fail("irq %d, expected %d", top->irq, want_irq);
    for (int c = 0; c < kCarriers; c++) {
      if (rx_lock(c) != (in.rx_state[c] == LOCKED)) {
        fail("carrier %d rx_lock %d in receive state %u", c, rx_lock(c), in.rx_state[c]);
      }
    }

    // state is random until the first reset edge
    if (!reset_seen) return;
    for (int c = 0; c < kCarriers; c++) {
      const Model::Carrier& s = model.carriers[c];
      if (rx_enable(c) != (s.rx_applied & 1)) fail("carrier %d rx_enable %d", c, rx_enable(c));
      if (skip_off(c) != ((s.rx_applied >> 1) & 1)) fail("carrier %d skip_off %d", c, skip_off(c));
      if (tx_enable(c) != (s.tx_applied & 1)) fail("carrier %d tx_enable %d", c, tx_enable(c));
      if (weight(c) != s.weight_applied) {
        fail("carrier %d weight %u, expected %u", c, weight(c), s.weight_applied);
      }
      if (bp_limit(c) != s.bp_applied) {
        fail("carrier %d bp_limit %u, expected %u", c, bp_limit(c), s.bp_applied);
      }
    }
    bool access = in.psel && in.penable && in.rst_n;
    if (access) {
      bool want_err = model.error(in.paddr, in.pwrite);
      if (top->s_apb_pslverr != want_err) {
        fail("pslverr %d at 0x%03x (%s), expected %d", top->s_apb_pslverr, in.paddr,
             in.pwrite ? "write" : "read", want_err);
      }
      if (!in.pwrite) {
        uint32_t want = model.read(in.paddr, in);
        if (top->s_apb_prdata != want) {
          fail("read 0x%03x: 0x%08x, expected 0x%08x", in.paddr, top->s_apb_prdata, want);
        }
      }
    } else if (top->s_apb_pslverr) {
      fail("pslverr outside an access phase");
    }
  }

  // own bookkeeping of snapshots from the bus writes and the increments
  void count_increments() {
    if (!in.rst_n) {
      memset(total, 0, sizeof total);
      memset(base, 0, sizeof base);
      memset(expect_snap, 0, sizeof expect_snap);
      snap_clear_written = false;
      snap_now = false;
      snapshots = 0;
      return;
    }
    for (int c = 0; c < kCarriers; c++) {
      for (int k = 0; k < COUNTERS; k++) total[c][k] += in.increment[c][k];
    }
    if (snap_now) {
      for (int c = 0; c < kCarriers; c++) {
        for (int k = 0; k < COUNTERS; k++) {
          expect_snap[c][k] = (total[c][k] - base[c][k]) & width_mask(counter_width(k));
          if (snap_clear_written) base[c][k] = total[c][k];
        }
      }
      snapshots++;
      last_snap_cycle = cycles;
    }
    snap_now = false;
    if (in.psel && in.penable && in.pwrite && in.paddr == KB_REG_CTRL && (in.pstrb & 1)) {
      snap_now = (in.pwdata & KB_CTRL_SNAP) != 0;
      snap_clear_written = (in.pwdata & KB_CTRL_SNAP_CLEAR) != 0;
    }
  }

  void clear_strobes() {
    in.interval_start = false;
    in.mark_valid = 0;
    in.tx_block_start = 0;
    in.lock_event = 0;
    for (int c = 0; c < kCarriers; c++) {
      for (int k = 0; k < COUNTERS; k++) in.increment[c][k] = 0;
    }
  }

  void cycle() {
    if (background) background();
    host.drive(in);
    if (hook) hook();
    drive_ports();
    top->clk = 0;
    top->eval();
    check_outputs();
    count_increments();
    bool ready = top->s_apb_pready;
    uint32_t rdata = top->s_apb_prdata;
    bool err = top->s_apb_pslverr;
    model.step(in);
    if (!in.rst_n) reset_seen = true;
    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    host.sample(ready, rdata, err, cycles);
    clear_strobes();
    cycles++;
    test_cycles++;
    if (test_cycles > kCycleLimit) {
      fail("watchdog: %" PRIu64 " cycles", test_cycles);
      throw Watchdog{};
    }
  }

  void run(int n) {
    for (int i = 0; i < n; i++) cycle();
  }

  void wait(size_t id) {
    for (int guard = 0; !host.transfers[id].done; guard++) {
      if (guard > 1000) {
        fail("watchdog: transfer to 0x%03x never completed", host.transfers[id].addr);
        throw Watchdog{};
      }
      cycle();
    }
  }

  void drain() {
    for (int guard = 0; !host.idle(); guard++) {
      if (guard > 100000) {
        fail("watchdog: bus never drained");
        throw Watchdog{};
      }
      cycle();
    }
  }

  uint32_t read(uint32_t addr, bool* err = nullptr) {
    size_t id = host.submit(addr, false, 0, 0);
    wait(id);
    if (err) *err = host.transfers[id].err;
    return host.transfers[id].rdata;
  }

  // a read that must not fail
  uint32_t read_ok(uint32_t addr) {
    bool err = false;
    uint32_t value = read(addr, &err);
    if (err) fail("pslverr on a read of 0x%03x", addr);
    return value;
  }

  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    size_t id = host.submit(addr, true, data, strb);
    wait(id);
    return host.transfers[id].err;
  }

  void write_ok(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    if (write(addr, data, strb)) fail("pslverr on a write of 0x%03x", addr);
  }

  void reset(int length = 3) {
    host.drop_queue();
    host.abandon();
    in.rst_n = false;
    run(length);
    in.rst_n = true;
  }

  // status inputs back to their quiet values
  void quiet() {
    background = nullptr;
    hook = nullptr;
    in.tx_running = 0;
    in.clearing = 0;
    in.lock_event = 0;
    in.backpressure = 0;
    in.interval_active = 0;
    for (int c = 0; c < kCarriers; c++) {
      in.rx_state[c] = HUNT;
      in.flush_cause[c] = CAUSE_LOL;
      in.rx_header[c] = 0;
      in.interval_slots[c] = 0;
    }
  }

  void random_increments(const Traffic& t) {
    for (int c = 0; c < kCarriers; c++) {
      for (int k = 0; k < COUNTERS; k++) {
        uint32_t limit = increment_limit(k);
        if (t.full_rate) {
          in.increment[c][k] = limit;
        } else if (t.every_cycle) {
          in.increment[c][k] = 1 + static_cast<uint32_t>(rng() % limit);
        } else if (chance(t.increment)) {
          in.increment[c][k] = static_cast<uint32_t>(rng() % (limit + 1));
        }
      }
    }
  }

  void random_events(const Traffic& t) {
    if (t.interval_period > 0) {
      in.interval_start = cycles % t.interval_period == 0;
    } else if (chance(t.interval)) {
      in.interval_start = true;
    }
    if (in.interval_start) {
      for (int c = 0; c < kCarriers; c++) {
        in.interval_slots[c] = static_cast<uint32_t>(rng() % (kIntervalSlotsMax + 1));
        if (rng() % 4 == 0) in.interval_slots[c] = (rng() & 1) ? kIntervalSlotsMax : 0;
      }
      in.interval_active = static_cast<uint32_t>(rng());
    }
    for (int c = 0; c < kCarriers; c++) {
      if (chance(t.mark)) in.mark_valid |= 1u << c;
      if (chance(t.tx_start)) in.tx_block_start |= 1u << c;

      // the flush, drop, underrun and nonzero inputs are increments, the cause
      // is random also without a flush
      in.flush_cause[c] = static_cast<uint32_t>(rng() % 4);
      if (chance(t.alarm)) in.lock_event |= 1u << c;
      if (chance(t.alarm)) in.backpressure ^= 1u << c;
      if (chance(t.status)) {
        in.rx_state[c] = static_cast<uint32_t>(rng() % 3);
        in.tx_running ^= (rng() & 1) << c;
        in.clearing ^= (rng() & 1) << c;
        in.rx_header[c] = static_cast<uint32_t>(rng()) & 0xFFFFF;
      }
    }
  }

  void traffic(const Traffic& t) {
    background = [this, t]() {
      random_increments(t);
      random_events(t);
    };
  }

  // one cycle of a strobe
  void pulse_interval() {
    in.interval_start = true;
    cycle();
  }

  void pulse_mark(int c) {
    in.mark_valid = 1u << c;
    cycle();
  }

  void pulse_tx_start(int c) {
    in.tx_block_start = 1u << c;
    cycle();
  }

  // inputs that give the event of alarm a of carrier c in the coming cycle;
  // backpressure stays high until the caller lowers it
  void set_event(int c, int a) {
    switch (a) {
      case LOL:
      case RATE:
      case LINE_STOP:
        in.increment[c][LOCK_LOSS] = 1;
        in.flush_cause[c] = a == LOL ? CAUSE_LOL : a == RATE ? CAUSE_RATE : CAUSE_LINE_STOP;
        break;
      case BACKPRESSURE:
        in.backpressure |= 1u << c;
        break;
      case DROP:
        in.increment[c][CLIENT_DROP] = 1;
        break;
      case UNDERRUN:
        in.increment[c][TX_UNDERRUN] = 1;
        break;
      case UNCORR_ALARM:
        in.increment[c][NONZERO] = 1;
        break;
      default:
        in.lock_event |= 1u << c;
        break;
    }
  }

  void pulse_alarm(int c, int a) {
    set_event(c, a);
    cycle();
    in.backpressure &= ~(1u << c);
  }

  // every alarm of every carrier, in three cycles since a flush has one cause
  void pulse_every_alarm() {
    for (int a = 0; a < ALARMS; a++) {
      if (a != RATE && a != LINE_STOP) {
        for (int c = 0; c < kCarriers; c++) set_event(c, a);
      }
    }
    cycle();
    in.backpressure = 0;
    for (int a : {RATE, LINE_STOP}) {
      for (int c = 0; c < kCarriers; c++) set_event(c, a);
      cycle();
    }
  }

  // a write whose access phase meets a strobe set by the given action
  bool write_during(uint32_t addr, uint32_t data, const std::function<void()>& action,
                    uint32_t strb = 0xF) {
    size_t id = host.submit(addr, true, data, strb);
    hook = [this, id, action]() {
      if (host.phase == Host::ACCESS && host.current == id) action();
    };
    wait(id);
    hook = nullptr;
    return host.transfers[id].err;
  }

  // a read whose access phase meets inputs set by the given action
  uint32_t read_during(uint32_t addr, const std::function<void()>& action) {
    size_t id = host.submit(addr, false, 0, 0);
    hook = [this, id, action]() {
      if (host.phase == Host::ACCESS && host.current == id) action();
    };
    wait(id);
    hook = nullptr;
    if (host.transfers[id].err) fail("pslverr on a read of 0x%03x", addr);
    return host.transfers[id].rdata;
  }

  // ALARM while alarm a of carrier c is present, then back to the quiet state
  // with IRQ_STATUS cleared
  uint32_t read_alarm_level(int c, int a) {
    uint32_t value = 0;
    const uint32_t rx_cfg = KB_CARRIER_REG(c, KB_REG_RX_CFG);
    switch (a) {
      case LOL:
        write_ok(rx_cfg, KB_RX_CFG_ENABLE);
        pulse_interval();
        value = read_ok(KB_REG_ALARM);
        write_ok(rx_cfg, 0);
        pulse_interval();
        break;
      case BACKPRESSURE:
        in.backpressure |= 1u << c;
        value = read_ok(KB_REG_ALARM);
        in.backpressure &= ~(1u << c);
        break;
      case LOCK:
        in.rx_state[c] = LOCKED;
        value = read_ok(KB_REG_ALARM);
        in.rx_state[c] = HUNT;
        break;
      default:
        value = read_during(KB_REG_ALARM, [this, c, a]() { set_event(c, a); });
        break;
    }
    write_ok(KB_REG_IRQ_STATUS, 0xFFFFFFFFu);
    return value;
  }

  void snapshot(bool clear) {
    write_ok(KB_REG_CTRL, KB_CTRL_SNAP | (clear ? KB_CTRL_SNAP_CLEAR : 0));
  }

  uint64_t read_counter(int c, int k) {
    uint64_t value = read_ok(KB_CARRIER_REG(c, kCounterOffset[k]));
    if (k == SLOTS) {
      value |= static_cast<uint64_t>(read_ok(KB_CARRIER_REG(c, KB_REG_SLOTS_HI)) & KB_SLOTS_HI_MASK)
               << 32;
    }
    return value;
  }
};

// every register with its access type, from the header
struct RegSpec {
  const char* name;
  uint32_t addr;
  Access access;
  uint32_t writable;
  uint32_t reset;
};

std::vector<RegSpec> register_list() {
  std::vector<RegSpec> list = {
      {"ID", KB_REG_ID, RO, 0, KB_ID_VALUE},
      {"PARAM", KB_REG_PARAM, RO, 0,
       (static_cast<uint32_t>(kCarriers) << KB_PARAM_CARRIERS_SHIFT) |
           (static_cast<uint32_t>(TB_LANES) << KB_PARAM_LANES_SHIFT) |
           (static_cast<uint32_t>(TB_ROWS) << KB_PARAM_ROWS_SHIFT)},
      {"CTRL", KB_REG_CTRL, RW, KB_CTRL_SNAP_CLEAR, 0},
      {"IRQ_STATUS", KB_REG_IRQ_STATUS, W1C, 0, 0},
      {"IRQ_ENABLE", KB_REG_IRQ_ENABLE, RW, alarm_mask(), 0},
      {"ALARM", KB_REG_ALARM, RO, 0, 0},
      {"INTERVAL", KB_REG_INTERVAL, RO, 0, 0},
  };
  for (int c = 0; c < kCarriers; c++) {
    list.push_back({"RX_CFG", KB_CARRIER_REG(c, KB_REG_RX_CFG), RW, KB_RX_CFG_MASK, KB_RX_CFG_RESET});
    list.push_back({"TX_CFG", KB_CARRIER_REG(c, KB_REG_TX_CFG), RW, KB_TX_CFG_MASK, KB_TX_CFG_RESET});
    list.push_back({"WEIGHT", KB_CARRIER_REG(c, KB_REG_WEIGHT), RW, KB_WEIGHT_MASK, KB_WEIGHT_RESET});
    list.push_back(
        {"BP_LIMIT", KB_CARRIER_REG(c, KB_REG_BP_LIMIT), RW, KB_BP_LIMIT_MASK, KB_BP_LIMIT_RESET});
    list.push_back({"PENDING", KB_CARRIER_REG(c, KB_REG_PENDING), RO, 0, 0});
    list.push_back({"STATUS", KB_CARRIER_REG(c, KB_REG_STATUS), RO, 0, 0});
    list.push_back({"RX_HEADER", KB_CARRIER_REG(c, KB_REG_RX_HEADER), RO, 0, 0});
    for (int k = 0; k < COUNTERS; k++) {
      list.push_back({kCounterName[k], KB_CARRIER_REG(c, kCounterOffset[k]), RO, 0, 0});
    }
    list.push_back({"SLOTS_HI", KB_CARRIER_REG(c, KB_REG_SLOTS_HI), RO, 0, 0});
    list.push_back({"SLOTS_MIN", KB_CARRIER_REG(c, KB_REG_SLOTS_MIN), RO, 0, KB_SLOTS_MIN_EMPTY});
  }
  return list;
}

void check_reset_values(Bench& b) {
  for (const RegSpec& r : register_list()) {
    char what[64];
    snprintf(what, sizeof what, "%s at 0x%03x after reset", r.name, r.addr);
    b.expect_eq(b.read_ok(r.addr), r.reset, what);
  }
  for (int c = 0; c < kCarriers; c++) {
    b.expect(!b.rx_enable(c) && !b.skip_off(c) && !b.tx_enable(c), "carrier %d enabled after reset",
             c);
    b.expect_eq(b.weight(c), KB_WEIGHT_RESET & KB_WEIGHT_MASK, "weight after reset");
    b.expect_eq(b.bp_limit(c), KB_BP_LIMIT_RESET & KB_BP_LIMIT_MASK, "bp_limit after reset");
  }
}

// tests

void test_reset_values(Bench& b) {
  b.reset(2);
  uint32_t param = b.read_ok(KB_REG_PARAM);
  b.expect_eq((param & KB_PARAM_CARRIERS_MASK) >> KB_PARAM_CARRIERS_SHIFT, kCarriers,
              "PARAM carriers");
  b.expect_eq((param & KB_PARAM_LANES_MASK) >> KB_PARAM_LANES_SHIFT, TB_LANES, "PARAM lanes");
  b.expect_eq((param & KB_PARAM_ROWS_MASK) >> KB_PARAM_ROWS_SHIFT, TB_ROWS, "PARAM rows");
  check_reset_values(b);
}

void test_access_types(Bench& b) {
  b.reset();
  for (const RegSpec& r : register_list()) {
    char what[96];
    if (r.access == RW) {
      uint32_t pattern = static_cast<uint32_t>(b.rng());
      const uint32_t values[] = {0xFFFFFFFFu, 0u, pattern, ~pattern};
      for (uint32_t v : values) {
        b.expect(!b.write(r.addr, v), "%s write 0x%08x flagged", r.name, v);
        snprintf(what, sizeof what, "%s at 0x%03x after writing 0x%08x", r.name, r.addr, v);
        b.expect_eq(b.read_ok(r.addr), v & r.writable, what);
      }
    } else if (r.access == RO) {
      uint32_t before = b.read_ok(r.addr);
      b.expect(b.write(r.addr, ~before), "%s at 0x%03x: write to a read-only register not flagged",
               r.name, r.addr);
      snprintf(what, sizeof what, "%s at 0x%03x after a write", r.name, r.addr);
      b.expect_eq(b.read_ok(r.addr), before, what);
    } else {
      b.pulse_every_alarm();
      snprintf(what, sizeof what, "%s after events", r.name);
      b.expect_eq(b.read_ok(r.addr), alarm_mask(), what);
      b.write_ok(r.addr, 0x00FF00FFu);
      snprintf(what, sizeof what, "%s after clearing 0x00ff00ff", r.name);
      b.expect_eq(b.read_ok(r.addr), alarm_mask() & 0xFF00FF00u, what);
      b.write_ok(r.addr, 0xFFFFFFFFu);
      snprintf(what, sizeof what, "%s after clearing all", r.name);
      b.expect_eq(b.read_ok(r.addr), 0, what);
    }
  }
}

void test_pslverr(Bench& b) {
  b.reset();
  Traffic t;
  t.every_cycle = true;
  b.traffic(t);
  std::vector<uint32_t> unmapped;
  for (uint32_t a = 0x01C; a < 0x100; a += 4) unmapped.push_back(a);
  for (int c = 0; c < kCarriers; c++) {
    unmapped.push_back(KB_CARRIER_REG(c, 0x1C));
    for (uint32_t o = 0x54; o < 0x100; o += 4) unmapped.push_back(KB_CARRIER_REG(c, o));
  }
  for (int block = kCarriers; block < 15; block++) {
    const uint32_t offsets[] = {KB_REG_RX_CFG, KB_REG_BP_LIMIT, KB_REG_STATUS, KB_REG_LOCK_LOSS};
    for (uint32_t o : offsets) unmapped.push_back(KB_CARRIER_BASE(block) + o);
  }
  for (uint32_t low = 1; low < 4; low++) {
    unmapped.push_back(KB_REG_ID + low);
    unmapped.push_back(KB_REG_CTRL + low);
    unmapped.push_back(KB_REG_IRQ_ENABLE + low);
    for (int c = 0; c < kCarriers; c++) {
      unmapped.push_back(KB_CARRIER_REG(c, KB_REG_RX_CFG) + low);
      unmapped.push_back(KB_CARRIER_REG(c, KB_REG_WEIGHT) + low);
    }
  }
  for (uint32_t a : unmapped) {
    bool err = false;
    uint32_t value = b.read(a, &err);
    b.expect(err, "read of unmapped 0x%03x not flagged", a);
    b.expect(value == 0, "read of unmapped 0x%03x returned 0x%08x", a, value);
    b.expect(b.write(a, 0xFFFFFFFFu), "write to unmapped 0x%03x not flagged", a);
  }

  // the writes above changed nothing and took no snapshot
  b.run(4);
  b.background = nullptr;
  b.expect_eq(b.read_ok(KB_REG_CTRL), 0, "CTRL after unmapped writes");
  b.expect_eq(b.read_ok(KB_REG_IRQ_ENABLE), 0, "IRQ_ENABLE after unmapped writes");
  for (int c = 0; c < kCarriers; c++) {
    b.expect_eq(b.read_ok(KB_CARRIER_REG(c, KB_REG_RX_CFG)), KB_RX_CFG_RESET, "RX_CFG");
    b.expect_eq(b.read_ok(KB_CARRIER_REG(c, KB_REG_WEIGHT)), KB_WEIGHT_RESET, "WEIGHT");
    b.expect_eq(b.read_ok(KB_CARRIER_REG(c, KB_REG_PENDING)), 0, "PENDING");
    for (int k = 0; k < COUNTERS; k++) {
      b.expect_eq(b.read_counter(c, k), 0, kCounterName[k]);
    }
  }
  b.expect(b.snapshots == 0, "unmapped writes took a snapshot");
}

void test_pstrb(Bench& b) {
  b.reset();
  for (int c = 0; c < kCarriers; c++) {
    uint32_t bp = KB_CARRIER_REG(c, KB_REG_BP_LIMIT);
    b.write_ok(bp, 0xA5A51234u, 0x1);
    b.expect_eq(b.read_ok(bp), 0x0034, "BP_LIMIT after a byte 0 write");
    b.write_ok(bp, 0xA5A55678u, 0x2);
    b.expect_eq(b.read_ok(bp), 0x5634, "BP_LIMIT after a byte 1 write");
    b.write_ok(bp, 0xFFFFFFFFu, 0xC);
    b.expect_eq(b.read_ok(bp), 0x5634, "BP_LIMIT after a write of bytes 2 and 3");
    b.write_ok(bp, 0xFFFFFFFFu, 0x0);
    b.expect_eq(b.read_ok(bp), 0x5634, "BP_LIMIT after a write without strobes");
    uint32_t rx = KB_CARRIER_REG(c, KB_REG_RX_CFG);
    b.write_ok(rx, KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF, 0xE);
    b.expect_eq(b.read_ok(rx), 0, "RX_CFG after a write without byte 0");
    uint32_t weight = KB_CARRIER_REG(c, KB_REG_WEIGHT);
    b.write_ok(weight, 0x000000C3u, 0x1);
    b.write_ok(weight, 0x00000011u, 0xE);
    b.expect_eq(b.read_ok(weight), 0xC3, "WEIGHT after writes of other bytes");
  }

  for (int lane = 0; lane < 4; lane++) {
    b.write_ok(KB_REG_IRQ_ENABLE, 0);
    b.write_ok(KB_REG_IRQ_ENABLE, 0xFFFFFFFFu, 1u << lane);
    b.expect_eq(b.read_ok(KB_REG_IRQ_ENABLE), (0xFFu << (8 * lane)) & alarm_mask(),
                "IRQ_ENABLE after a one-byte write");
    b.pulse_every_alarm();
    b.write_ok(KB_REG_IRQ_STATUS, 0xFFFFFFFFu, 1u << lane);
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), alarm_mask() & ~(0xFFu << (8 * lane)),
                "IRQ_STATUS after a one-byte clear");
  }

  // SNAP needs byte 0
  Traffic t;
  t.every_cycle = true;
  b.traffic(t);
  b.write_ok(KB_REG_CTRL, KB_CTRL_SNAP | KB_CTRL_SNAP_CLEAR, 0xE);
  b.run(3);
  b.expect_eq(b.read_ok(KB_REG_CTRL), 0, "CTRL after a write without byte 0");
  b.expect_eq(b.read_counter(0, CORR_ONES), 0, "CORR_ONES after a snapshot without byte 0");
  b.write_ok(KB_REG_CTRL, KB_CTRL_SNAP | KB_CTRL_SNAP_CLEAR, 0x1);
  b.expect_eq(b.read_ok(KB_REG_CTRL), KB_CTRL_SNAP_CLEAR, "CTRL after a byte 0 write");
  b.expect(b.read_counter(0, CORR_ONES) != 0, "no snapshot from a byte 0 write of SNAP");
  b.background = nullptr;
}

void test_w1c_event(Bench& b) {
  b.reset();
  const int last = kCarriers - 1;
  const uint32_t lol0 = KB_ALARM_BIT(0, KB_ALARM_LOL);
  const uint32_t lock_last = KB_ALARM_BIT(last, KB_ALARM_LOCK);

  b.write_ok(KB_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  b.expect(!b.top->irq, "irq without status");
  b.pulse_every_alarm();
  b.expect(b.top->irq, "irq low with every alarm set and enabled");

  // events in the access cycle of the clear
  b.write_during(KB_REG_IRQ_STATUS, 0xFFFFFFFFu, [&]() {
    b.set_event(0, LOL);
    b.set_event(last, LOCK);
  });
  b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), lol0 | lock_last,
              "IRQ_STATUS after a clear that met two events");
  b.cycle();
  b.expect(b.top->irq, "irq low with two alarms set");

  b.write_ok(KB_REG_IRQ_STATUS, lol0);
  b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), lock_last, "IRQ_STATUS after clearing LOL of carrier 0");
  b.write_ok(KB_REG_IRQ_ENABLE, ~lock_last);
  b.cycle();
  b.expect(!b.top->irq, "irq high with its only alarm disabled");
  b.write_ok(KB_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  b.cycle();
  b.expect(b.top->irq, "irq low after enabling a set alarm");
  b.write_ok(KB_REG_IRQ_STATUS, lock_last);
  b.cycle();
  b.expect(!b.top->irq, "irq high with no alarm set");

  // each alarm of each carrier lands on its own bit
  for (int c = 0; c < kCarriers; c++) {
    for (int a = 0; a < ALARMS; a++) {
      char what[64];
      b.pulse_alarm(c, a);
      snprintf(what, sizeof what, "IRQ_STATUS bit of %s", kAlarmName[a]);
      b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), KB_ALARM_BIT(c, kAlarmNumber[a]), what);
      b.write_ok(KB_REG_IRQ_STATUS, KB_ALARM_BIT(c, kAlarmNumber[a]));
      snprintf(what, sizeof what, "ALARM bit of %s", kAlarmName[a]);
      b.expect_eq(b.read_alarm_level(c, a), KB_ALARM_BIT(c, kAlarmNumber[a]), what);
    }
    b.expect_eq(KB_ALARM_CARRIER_MASK(c) & alarm_mask(), 0xFFu << (8 * c), "carrier alarm mask");
  }
}

// raw alarm inputs of each carrier against the alarm table, with exact values
// of ALARM and IRQ_STATUS, so that no other bit moves
void test_alarm_inputs(Bench& b) {
  b.reset();
  b.write_ok(KB_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  for (int c = 0; c < kCarriers; c++) {
    const uint32_t self = 1u << c;
    const uint32_t lol = KB_ALARM_BIT(c, KB_ALARM_LOL);
    const uint32_t rate = KB_ALARM_BIT(c, KB_ALARM_RATE);
    const uint32_t line_stop = KB_ALARM_BIT(c, KB_ALARM_LINE_STOP);
    const uint32_t bp = KB_ALARM_BIT(c, KB_ALARM_BACKPRESSURE);
    const uint32_t drop = KB_ALARM_BIT(c, KB_ALARM_DROP);
    const uint32_t underrun = KB_ALARM_BIT(c, KB_ALARM_UNDERRUN);
    const uint32_t uncorr = KB_ALARM_BIT(c, KB_ALARM_UNCORR);
    const uint32_t lock = KB_ALARM_BIT(c, KB_ALARM_LOCK);
    b.expect_eq(b.read_ok(KB_REG_ALARM), 0, "ALARM when quiet");
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), 0, "IRQ_STATUS when quiet");

    // backpressure: the rise is the event, the level follows the input
    b.in.backpressure |= self;
    b.cycle();
    b.expect(b.top->irq, "carrier %d irq low after a backpressure rise", c);
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), bp, "IRQ_STATUS after a backpressure rise");
    b.expect_eq(b.read_ok(KB_REG_ALARM), bp, "ALARM with backpressure held");
    b.write_ok(KB_REG_IRQ_STATUS, bp);
    b.run(20);
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), 0, "IRQ_STATUS with backpressure held");
    b.expect(!b.top->irq, "carrier %d irq high with backpressure held after a clear", c);
    b.expect_eq(b.read_ok(KB_REG_ALARM), bp, "ALARM with backpressure still held");
    b.in.backpressure &= ~self;
    b.cycle();
    b.expect_eq(b.read_ok(KB_REG_ALARM), 0, "ALARM after a backpressure fall");
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), 0, "IRQ_STATUS after a backpressure fall");

    // low for exactly one cycle between two rises
    b.in.backpressure |= self;
    b.cycle();
    b.write_ok(KB_REG_IRQ_STATUS, bp);
    b.expect_eq(b.read_during(KB_REG_IRQ_STATUS, [&]() { b.in.backpressure &= ~self; }), 0,
                "IRQ_STATUS in the one cycle without backpressure");
    b.in.backpressure |= self;
    b.cycle();
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), bp, "IRQ_STATUS after a rise from one low cycle");

    // a rise in the access cycle of its clear leaves the bit set
    b.in.backpressure &= ~self;
    b.cycle();
    b.write_during(KB_REG_IRQ_STATUS, bp, [&]() { b.in.backpressure |= self; });
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), bp, "IRQ_STATUS after a rise in its clear cycle");
    b.in.backpressure &= ~self;
    b.write_ok(KB_REG_IRQ_STATUS, 0xFFFFFFFFu);

    // flush with each cause, RATE and LINE_STOP present in the flush cycle only
    const uint32_t causes[] = {CAUSE_LOL, CAUSE_RATE, CAUSE_LINE_STOP, CAUSE_DISABLE};
    const uint32_t cause_status[] = {lol, rate, line_stop, 0};
    const uint32_t cause_level[] = {0, rate, line_stop, 0};
    for (int k = 0; k < 4; k++) {
      char what[64];
      uint32_t level = b.read_during(KB_REG_ALARM, [&]() {
        b.in.increment[c][LOCK_LOSS] = 1;
        b.in.flush_cause[c] = causes[k];
      });
      snprintf(what, sizeof what, "ALARM in a flush with cause %u", causes[k]);
      b.expect_eq(level, cause_level[k], what);
      snprintf(what, sizeof what, "IRQ_STATUS after a flush with cause %u", causes[k]);
      b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), cause_status[k], what);
      b.expect_eq(b.read_ok(KB_REG_ALARM), 0, "ALARM after the flush");
      b.write_ok(KB_REG_IRQ_STATUS, 0xFFFFFFFFu);

      // the cause alone raises nothing
      b.in.flush_cause[c] = causes[k];
      b.run(3);
      snprintf(what, sizeof what, "IRQ_STATUS with cause %u and no flush", causes[k]);
      b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), 0, what);
    }

    // client drops of one and two words, a fill word, nonzero codewords
    struct Strobe {
      int counter;
      uint32_t value;
      uint32_t bit;
      const char* what;
    };
    const Strobe strobes[] = {
        {CLIENT_DROP, 1, drop, "one client word dropped"},
        {CLIENT_DROP, 2, drop, "two client words dropped"},
        {TX_UNDERRUN, 1, underrun, "a fill word"},
        {NONZERO, 1, uncorr, "one nonzero codeword"},
        {NONZERO, 1u << (kRowCountW - 1), uncorr, "nonzero count with its top bit only"},
        {NONZERO, TB_ROWS, uncorr, "nonzero count of ROWS"},
    };
    for (const Strobe& strobe : strobes) {
      char what[96];
      uint32_t level = b.read_during(KB_REG_ALARM, [&]() {
        b.in.increment[c][strobe.counter] = strobe.value;
      });
      snprintf(what, sizeof what, "ALARM with %s", strobe.what);
      b.expect_eq(level, strobe.bit, what);
      snprintf(what, sizeof what, "IRQ_STATUS after %s", strobe.what);
      b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), strobe.bit, what);
      b.expect_eq(b.read_ok(KB_REG_ALARM), 0, "ALARM after the strobe");
      b.write_ok(KB_REG_IRQ_STATUS, 0xFFFFFFFFu);
    }

    // lock event, whose level is the LOCK state and not the event
    uint32_t level = b.read_during(KB_REG_ALARM, [&]() { b.in.lock_event |= self; });
    b.expect_eq(level, 0, "ALARM with a lock event in HUNT");
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), lock, "IRQ_STATUS after a lock event");
    b.write_ok(KB_REG_IRQ_STATUS, 0xFFFFFFFFu);

    // receive state with the receive direction disabled, then enabled
    const uint32_t rx_cfg = KB_CARRIER_REG(c, KB_REG_RX_CFG);
    const uint32_t states[] = {KB_RX_STATE_HUNT, KB_RX_STATE_CONFIRM, KB_RX_STATE_LOCK,
                               KB_RX_STATE_CONFIRM, KB_RX_STATE_LOCK, KB_RX_STATE_HUNT};
    for (int enabled = 0; enabled < 2; enabled++) {
      if (enabled) {
        b.write_ok(rx_cfg, KB_RX_CFG_ENABLE);
        b.pulse_interval();
      }
      for (uint32_t state : states) {
        char what[64];
        b.in.rx_state[c] = state;
        b.cycle();
        bool locked = state == KB_RX_STATE_LOCK;
        uint32_t want = (enabled && !locked ? lol : 0) | (locked ? lock : 0);
        snprintf(what, sizeof what, "ALARM in state %u, receive %s", state,
                 enabled ? "enabled" : "disabled");
        b.expect_eq(b.read_ok(KB_REG_ALARM), want, what);
        b.expect(b.rx_lock(c) == locked, "carrier %d rx_lock %d in state %u", c, b.rx_lock(c),
                 state);
      }
      b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), 0, "IRQ_STATUS after receive state changes");
    }
    b.write_ok(rx_cfg, 0);
    b.pulse_interval();
    b.expect_eq(b.read_ok(KB_REG_ALARM), 0, "ALARM after the receive direction is disabled");

    // irq follows the enabled bits only
    b.write_ok(KB_REG_IRQ_ENABLE, underrun);
    b.pulse_alarm(c, DROP);
    b.expect(!b.top->irq, "carrier %d irq high from a disabled alarm", c);
    b.pulse_alarm(c, UNDERRUN);
    b.expect(b.top->irq, "carrier %d irq low from an enabled alarm", c);
    b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), drop | underrun, "IRQ_STATUS with two alarms");
    b.write_ok(KB_REG_IRQ_STATUS, underrun);
    b.cycle();
    b.expect(!b.top->irq, "carrier %d irq high after its alarm was cleared", c);
    b.write_ok(KB_REG_IRQ_STATUS, 0xFFFFFFFFu);
    b.write_ok(KB_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  }

  // backpressure held through reset rises in the first cycle after it
  const uint32_t all = (1u << kCarriers) - 1;
  b.in.backpressure = all;
  b.run(3);
  b.reset(2);
  b.cycle();
  uint32_t bp_all = 0;
  for (int c = 0; c < kCarriers; c++) bp_all |= KB_ALARM_BIT(c, KB_ALARM_BACKPRESSURE);
  b.expect_eq(b.read_ok(KB_REG_IRQ_STATUS), bp_all, "IRQ_STATUS with backpressure through reset");
  b.expect_eq(b.read_ok(KB_REG_ALARM), bp_all, "ALARM with backpressure through reset");
  b.in.backpressure = 0;
}

void test_pending_apply(Bench& b) {
  b.reset();
  for (int c = 0; c < kCarriers; c++) {
    const int other = (c + 1) % kCarriers;
    const uint32_t rx = KB_CARRIER_REG(c, KB_REG_RX_CFG);
    const uint32_t tx = KB_CARRIER_REG(c, KB_REG_TX_CFG);
    const uint32_t weight = KB_CARRIER_REG(c, KB_REG_WEIGHT);
    const uint32_t bp = KB_CARRIER_REG(c, KB_REG_BP_LIMIT);
    const uint32_t pending = KB_CARRIER_REG(c, KB_REG_PENDING);

    // receive disabled: applied at the interval start
    b.in.rx_state[c] = KB_RX_STATE_LOCK;
    b.write_ok(rx, KB_RX_CFG_ENABLE);
    b.write_ok(bp, 300);
    b.expect_eq(b.read_ok(pending), KB_PENDING_RX_CFG | KB_PENDING_BP_LIMIT, "PENDING after writes");
    b.pulse_mark(c);
    b.pulse_tx_start(c);
    b.cycle();
    b.expect(!b.rx_enable(c), "carrier %d RX_CFG applied at a marker while disabled", c);
    b.pulse_interval();
    b.expect(b.rx_enable(c), "carrier %d RX_CFG not applied at the interval start", c);
    b.expect_eq(b.bp_limit(c), 300, "BP_LIMIT at the interval start");
    b.expect_eq(b.read_ok(pending), 0, "PENDING after the apply");
    b.expect(b.read_ok(KB_CARRIER_REG(c, KB_REG_STATUS)) & KB_STATUS_ACTIVE, "STATUS active");

    // enabled and in LOCK: applied at the marker of the carrier only
    b.write_ok(rx, KB_RX_CFG_ENABLE | KB_RX_CFG_SKIP_OFF);
    b.write_ok(bp, 400);
    b.pulse_interval();
    b.pulse_tx_start(c);
    if (kCarriers > 1) b.pulse_mark(other);
    b.expect(!b.skip_off(c), "carrier %d RX_CFG applied off its boundary", c);
    b.expect_eq(b.read_ok(pending), KB_PENDING_RX_CFG | KB_PENDING_BP_LIMIT, "PENDING before mark");
    b.pulse_mark(c);
    b.expect(b.skip_off(c), "carrier %d RX_CFG not applied at its marker", c);
    b.expect_eq(b.bp_limit(c), 400, "BP_LIMIT at the marker");
    b.expect_eq(b.read_ok(pending), 0, "PENDING after the marker");

    // a write in the apply cycle stays pending, the previous value is taken
    b.write_ok(bp, 500);
    b.write_during(bp, 600, [&]() { b.in.mark_valid = 1u << c; });
    b.expect_eq(b.bp_limit(c), 500, "BP_LIMIT after a write in the apply cycle");
    b.expect_eq(b.read_ok(pending), KB_PENDING_BP_LIMIT, "PENDING after a write in the apply cycle");
    b.pulse_mark(c);
    b.expect_eq(b.bp_limit(c), 600, "BP_LIMIT at the next marker");
    b.write_during(bp, 700, [&]() { b.in.mark_valid = 1u << c; });
    b.expect_eq(b.bp_limit(c), 600, "BP_LIMIT after a write in a quiet apply cycle");
    b.expect_eq(b.read_ok(pending), KB_PENDING_BP_LIMIT, "PENDING after a write in a quiet apply");

    // out of LOCK the interval start takes over
    b.in.rx_state[c] = KB_RX_STATE_CONFIRM;
    b.write_ok(rx, KB_RX_CFG_ENABLE);
    b.pulse_mark(c);
    b.expect(b.skip_off(c), "carrier %d RX_CFG applied at a marker out of LOCK", c);
    b.pulse_interval();
    b.expect(!b.skip_off(c), "carrier %d RX_CFG not applied at the interval start", c);
    b.expect_eq(b.bp_limit(c), 700, "BP_LIMIT at the interval start out of LOCK");

    // transmit stopped: applied at the interval start
    b.write_ok(tx, KB_TX_CFG_ENABLE);
    b.pulse_tx_start(c);
    b.pulse_mark(c);
    b.expect(!b.tx_enable(c), "carrier %d TX_CFG applied while stopped", c);
    b.expect_eq(b.read_ok(pending), KB_PENDING_TX_CFG, "PENDING with TX_CFG waiting");
    b.pulse_interval();
    b.expect(b.tx_enable(c), "carrier %d TX_CFG not applied at the interval start", c);

    // transmit running: applied at the block start
    b.in.tx_running |= 1u << c;
    b.write_ok(tx, 0);
    b.pulse_interval();
    b.expect(b.tx_enable(c), "carrier %d TX_CFG applied at an interval while running", c);
    b.write_during(tx, 0, [&]() { b.in.tx_block_start = 1u << c; });
    b.expect(!b.tx_enable(c), "carrier %d TX_CFG not applied at a block start", c);
    b.expect_eq(b.read_ok(pending), KB_PENDING_TX_CFG, "PENDING after a write in the tx apply cycle");
    b.pulse_tx_start(c);
    b.expect_eq(b.read_ok(pending), KB_PENDING_TX_CFG, "PENDING at a block start while disabled");
    b.pulse_interval();
    b.expect_eq(b.read_ok(pending), 0, "PENDING after the interval start");

    // disabled while still running: interval start
    b.write_ok(tx, KB_TX_CFG_ENABLE);
    b.pulse_tx_start(c);
    b.expect(!b.tx_enable(c), "carrier %d TX_CFG applied at a block start while disabled", c);
    b.pulse_interval();
    b.expect(b.tx_enable(c), "carrier %d TX_CFG not applied at the interval while disabled", c);
    b.in.tx_running &= ~(1u << c);

    // weight: interval start only, the last write wins
    b.write_ok(weight, 10);
    b.write_ok(weight, 200);
    b.pulse_mark(c);
    b.pulse_tx_start(c);
    b.expect_eq(b.weight(c), KB_WEIGHT_RESET, "WEIGHT before the interval start");
    b.expect_eq(b.read_ok(pending), KB_PENDING_WEIGHT, "PENDING with WEIGHT waiting");
    b.pulse_interval();
    b.expect_eq(b.weight(c), 200, "WEIGHT at the interval start");
    b.write_during(weight, 0, [&]() { b.in.interval_start = true; });
    b.expect_eq(b.weight(c), 200, "WEIGHT after a write in the interval start cycle");
    b.expect_eq(b.read_ok(pending), KB_PENDING_WEIGHT, "PENDING after a write at the interval");
    b.pulse_interval();
    b.expect_eq(b.weight(c), 0, "WEIGHT at the next interval start");

    // back to the quiet state for the next carrier
    b.in.rx_state[c] = KB_RX_STATE_HUNT;
    b.write_ok(rx, 0);
    b.write_ok(tx, 0);
    b.pulse_interval();
    b.expect_eq(b.read_ok(pending), 0, "PENDING at the end");
  }
}

// increments on every counter in every cycle, snapshot then read back to back
void test_snapshot_atomic(Bench& b) {
  b.reset();
  Traffic t;
  t.every_cycle = true;
  t.interval_period = TB_INTERVAL;
  b.traffic(t);
  b.run(50);
  for (int round = 0; round < 40; round++) {
    b.host.max_gap = round % 2 ? 0 : 3;
    bool clear = round >= 20 && (round % 3 == 0);
    uint64_t taken = b.snapshots + 1;
    b.snapshot(clear);
    for (int c = 0; c < kCarriers; c++) {
      for (int k = 0; k < COUNTERS; k++) {
        uint64_t value = b.read_counter(c, k);
        if (value != b.expect_snap[c][k]) {
          b.fail("round %d carrier %d %s: 0x%" PRIx64 ", sum of increments 0x%" PRIx64, round, c,
                 kCounterName[k], value, b.expect_snap[c][k]);
        }
      }
    }
    b.expect(b.snapshots == taken, "snapshot count moved during the reads");
    b.run(static_cast<int>(b.rng() % 40));
  }
  b.host.max_gap = 4;
  b.background = nullptr;
}

// with SNAP_CLEAR the snapshots add up to every increment
void test_snap_clear(Bench& b) {
  b.reset();
  Traffic t;
  t.every_cycle = true;
  t.interval = 0.05;
  b.traffic(t);
  uint64_t sum[kCarriers][COUNTERS] = {};
  for (int round = 0; round < 30; round++) {
    b.host.max_gap = round % 3;
    b.snapshot(true);
    for (int c = 0; c < kCarriers; c++) {
      for (int k = 0; k < COUNTERS; k++) sum[c][k] += b.read_counter(c, k);
    }
    b.run(static_cast<int>(b.rng() % 25));
  }
  b.background = nullptr;
  b.expect(b.snapshots == 30, "%" PRIu64 " snapshots taken, expected 30", b.snapshots);

  // every snapshot cleared, so the last one set the base to the running total
  for (int c = 0; c < kCarriers; c++) {
    for (int k = 0; k < COUNTERS; k++) {
      uint64_t mask = width_mask(counter_width(k));
      if ((sum[c][k] & mask) != (b.base[c][k] & mask)) {
        b.fail("carrier %d %s: snapshots add to 0x%" PRIx64 ", increments 0x%" PRIx64, c,
               kCounterName[k], sum[c][k] & mask, b.base[c][k] & mask);
      }
    }
  }

  // a cleared minimum is empty again
  b.snapshot(true);
  b.snapshot(false);
  for (int c = 0; c < kCarriers; c++) {
    b.expect_eq(b.read_ok(KB_CARRIER_REG(c, KB_REG_SLOTS_MIN)), KB_SLOTS_MIN_EMPTY,
                "SLOTS_MIN after a cleared snapshot with no interval");
  }
}

void test_counter_wrap(Bench& b) {
  b.reset();
  Traffic t;
  t.full_rate = true;
  b.traffic(t);

  // run until every counter that can wrap within the budget has wrapped
  const uint64_t budget = 9000000;
  std::vector<int> wrapping;
  for (int k = 0; k < COUNTERS; k++) {
    uint64_t cycles_to_wrap = (width_mask(counter_width(k)) + 1) / increment_limit(k) + 1;
    if (cycles_to_wrap < budget) wrapping.push_back(k);
  }
  if (wrapping.empty()) {
    b.fail("no counter wraps within %" PRIu64 " cycles at this size", budget);
    return;
  }
  uint64_t needed = 0;
  for (int k : wrapping) {
    needed = std::max(needed, (width_mask(counter_width(k)) + 1) / increment_limit(k) + 1);
  }
  uint64_t step = std::max<uint64_t>(needed / 8, 1);
  for (uint64_t done = 0; done < needed + step; done += step) {
    b.run(static_cast<int>(step));
    b.snapshot(false);
    for (int c = 0; c < kCarriers; c++) {
      for (int k = 0; k < COUNTERS; k++) {
        uint64_t value = b.read_counter(c, k);
        if (value != b.expect_snap[c][k]) {
          b.fail("carrier %d %s: 0x%" PRIx64 ", expected 0x%" PRIx64, c, kCounterName[k], value,
                 b.expect_snap[c][k]);
        }
      }
    }
  }
  for (int k : wrapping) {
    b.expect(b.expect_snap[0][k] < b.total[0][k], "%s did not wrap", kCounterName[k]);
  }
  printf("  counters wrapped:");
  for (int k : wrapping) printf(" %s", kCounterName[k]);
  printf("\n");
  b.background = nullptr;
}

void test_slots_min(Bench& b) {
  b.reset();
  b.snapshot(false);
  for (int c = 0; c < kCarriers; c++) {
    b.expect_eq(b.read_ok(KB_CARRIER_REG(c, KB_REG_SLOTS_MIN)), KB_SLOTS_MIN_EMPTY,
                "SLOTS_MIN without a completed interval");
  }

  // minimum over active intervals only, own reckoning
  std::vector<uint32_t> low(kCarriers, 0xFFFFFFFFu);
  for (int n = 0; n < 60; n++) {
    b.in.interval_active = static_cast<uint32_t>(b.rng());
    for (int c = 0; c < kCarriers; c++) {
      uint32_t slots = static_cast<uint32_t>(b.rng() % (kIntervalSlotsMax + 1));
      if (n == 7) slots = 0;
      if (n < 5) slots = kIntervalSlotsMax - n;
      b.in.interval_slots[c] = slots;
      if (((b.in.interval_active >> c) & 1) && slots < low[c]) low[c] = slots;
    }
    b.pulse_interval();
    b.run(static_cast<int>(b.rng() % 4));
    if (n == 4 || n == 30 || n == 59) {
      b.snapshot(false);
      for (int c = 0; c < kCarriers; c++) {
        b.expect_eq(b.read_ok(KB_CARRIER_REG(c, KB_REG_SLOTS_MIN)), low[c], "SLOTS_MIN");
      }
    }
  }

  // an interval in the snapshot cycle is in that snapshot and not in the next
  b.snapshot(true);
  for (int c = 0; c < kCarriers; c++) b.in.interval_slots[c] = 3 + c;
  b.in.interval_active = 0xFFFFFFFFu;
  b.write_during(KB_REG_CTRL, KB_CTRL_SNAP | KB_CTRL_SNAP_CLEAR, [] {});
  b.in.interval_start = true;
  b.cycle();
  for (int c = 0; c < kCarriers; c++) {
    b.expect_eq(b.read_ok(KB_CARRIER_REG(c, KB_REG_SLOTS_MIN)), 3u + c,
                "SLOTS_MIN with an interval in the snapshot cycle");
  }
  b.snapshot(false);
  for (int c = 0; c < kCarriers; c++) {
    b.expect_eq(b.read_ok(KB_CARRIER_REG(c, KB_REG_SLOTS_MIN)), KB_SLOTS_MIN_EMPTY,
                "SLOTS_MIN after the clearing snapshot");
  }
  b.in.interval_active = 0;
}

void test_status_inputs(Bench& b) {
  b.reset();
  for (int round = 0; round < 20; round++) {
    for (int c = 0; c < kCarriers; c++) {
      b.in.rx_state[c] = static_cast<uint32_t>(b.rng() % 3);
      b.in.rx_header[c] = static_cast<uint32_t>(b.rng()) & KB_RX_HEADER_MASK;
    }
    b.in.tx_running = static_cast<uint32_t>(b.rng()) & ((1u << kCarriers) - 1);
    b.in.clearing = static_cast<uint32_t>(b.rng()) & ((1u << kCarriers) - 1);
    b.in.backpressure = static_cast<uint32_t>(b.rng()) & ((1u << kCarriers) - 1);
    if (round == 10) {
      for (int c = 0; c < kCarriers; c++) b.write_ok(KB_CARRIER_REG(c, KB_REG_RX_CFG), KB_RX_CFG_ENABLE);
      b.pulse_interval();
    }
    for (int c = 0; c < kCarriers; c++) {
      uint32_t status = b.read_ok(KB_CARRIER_REG(c, KB_REG_STATUS));
      b.expect_eq((status & KB_STATUS_RX_STATE_MASK) >> KB_STATUS_RX_STATE_SHIFT, b.in.rx_state[c],
                  "STATUS receive state");
      bool active = round >= 10 && b.in.rx_state[c] == KB_RX_STATE_LOCK;
      b.expect_eq((status & KB_STATUS_ACTIVE) != 0, active, "STATUS active");
      b.expect_eq((status & KB_STATUS_TX_RUNNING) != 0, (b.in.tx_running >> c) & 1,
                  "STATUS transmitter running");
      b.expect_eq((status & KB_STATUS_CLEARING) != 0, (b.in.clearing >> c) & 1, "STATUS clearing");
      uint32_t header = b.read_ok(KB_CARRIER_REG(c, KB_REG_RX_HEADER));
      b.expect_eq(header, b.in.rx_header[c], "RX_HEADER");
      b.expect_eq((header & KB_RX_HEADER_SEQUENCE_MASK) >> KB_RX_HEADER_SEQUENCE_SHIFT,
                  b.in.rx_header[c] & 0xFFFF, "RX_HEADER sequence");
      b.expect_eq((header & KB_RX_HEADER_JUSTIFY) != 0, (b.in.rx_header[c] >> 16) & 1,
                  "RX_HEADER justify");
    }
    uint32_t alarm = 0;
    for (int c = 0; c < kCarriers; c++) {
      bool locked = b.in.rx_state[c] == KB_RX_STATE_LOCK;
      if (round >= 10 && !locked) alarm |= KB_ALARM_BIT(c, KB_ALARM_LOL);
      if ((b.in.backpressure >> c) & 1) alarm |= KB_ALARM_BIT(c, KB_ALARM_BACKPRESSURE);
      if (locked) alarm |= KB_ALARM_BIT(c, KB_ALARM_LOCK);
    }
    b.expect_eq(b.read_ok(KB_REG_ALARM), alarm, "ALARM");
  }

  // intervals since reset
  b.reset();
  uint32_t count = 0;
  for (int n = 0; n < 50; n++) {
    if (b.rng() % 2) {
      b.pulse_interval();
      count++;
    } else {
      b.cycle();
    }
    if (n % 10 == 9) b.expect_eq(b.read_ok(KB_REG_INTERVAL), count, "INTERVAL");
  }
  b.quiet();
}

// reset under traffic, then transfers in the first cycle after reset
void test_reset_traffic(Bench& b) {
  std::vector<RegSpec> list = register_list();
  for (int round = 0; round < 16; round++) {
    b.reset(2 + static_cast<int>(b.rng() % 3));
    Traffic t;
    t.increment = 0.7;
    t.interval = 0.02;
    t.mark = 0.02;
    t.tx_start = 0.02;
    t.alarm = 0.05;
    t.status = 0.05;
    b.traffic(t);

    // program everything with random values
    b.write_ok(KB_REG_IRQ_ENABLE, static_cast<uint32_t>(b.rng()));
    b.write_ok(KB_REG_CTRL, KB_CTRL_SNAP | KB_CTRL_SNAP_CLEAR);
    for (int c = 0; c < kCarriers; c++) {
      b.write_ok(KB_CARRIER_REG(c, KB_REG_RX_CFG), static_cast<uint32_t>(b.rng()));
      b.write_ok(KB_CARRIER_REG(c, KB_REG_TX_CFG), static_cast<uint32_t>(b.rng()));
      b.write_ok(KB_CARRIER_REG(c, KB_REG_WEIGHT), static_cast<uint32_t>(b.rng()));
      b.write_ok(KB_CARRIER_REG(c, KB_REG_BP_LIMIT), static_cast<uint32_t>(b.rng()));
    }
    b.run(200 + static_cast<int>(b.rng() % 200));
    b.snapshot(false);

    // reset starts in the setup or the access cycle of a transfer, a held
    // transfer waits through reset and an abandoned one is replaced by a new
    // transfer that starts in the first cycle after reset
    const bool hold = round % 4 != 3;
    const bool write = hold && round % 2 == 1;
    const bool in_setup = round % 3 == 0;
    const int carrier = static_cast<int>(b.rng() % kCarriers);
    const uint32_t written = static_cast<uint32_t>(b.rng());
    const RegSpec& target = list[b.rng() % list.size()];
    const uint32_t addr = write ? KB_CARRIER_REG(carrier, KB_REG_BP_LIMIT) : target.addr;
    size_t id = b.host.submit(addr, write, written, 0xF);
    const Host::Phase phase = in_setup ? Host::SETUP : Host::ACCESS;
    b.hook = [&b, id, phase]() {
      if (b.host.current == id && b.host.phase == phase) b.in.rst_n = false;
    };
    for (int guard = 0; b.in.rst_n; guard++) {
      if (guard > 1000) {
        b.fail("transfer never reached its phase");
        throw Watchdog{};
      }
      b.cycle();
    }
    b.hook = nullptr;
    int length = 1 + static_cast<int>(b.rng() % 4);
    for (int i = 0; i < length; i++) {
      if (!hold) b.host.abandon();
      b.cycle();
    }
    b.in.rst_n = true;
    b.background = nullptr;
    b.quiet();

    uint64_t first = b.cycles;
    if (hold) {
      b.wait(id);
      const Transfer& done = b.host.transfers[id];
      b.expect(done.access_cycle == first, "held transfer completed %" PRIu64 " cycles after reset",
               done.access_cycle - first);
      if (!write) b.expect_eq(done.rdata, target.reset, "held read in the first cycle after reset");
    } else {
      size_t probe = b.host.submit(KB_REG_ID, false, 0, 0);
      b.wait(probe);
      b.expect(b.host.transfers[probe].access_cycle == first + 1, "probe did not start at once");
      b.expect_eq(b.host.transfers[probe].rdata, KB_ID_VALUE, "ID read right after reset");
    }

    if (write) {
      // the held write landed on the reset state
      const uint32_t pending = KB_CARRIER_REG(carrier, KB_REG_PENDING);
      b.expect_eq(b.read_ok(addr), written & KB_BP_LIMIT_MASK, "BP_LIMIT written through reset");
      b.expect_eq(b.read_ok(pending), KB_PENDING_BP_LIMIT, "PENDING after the held write");
      b.pulse_interval();
      b.expect_eq(b.bp_limit(carrier), written & KB_BP_LIMIT_MASK, "bp_limit after the held write");
      b.reset(2);
    }
    check_reset_values(b);
  }
}

// random registers, strobes and events against the model
void test_random(Bench& b) {
  b.reset();
  Traffic t;
  t.increment = 0.5;
  t.interval = 0.01;
  t.mark = 0.01;
  t.tx_start = 0.01;
  t.alarm = 0.05;
  t.status = 0.01;
  b.traffic(t);
  std::vector<RegSpec> list = register_list();
  for (int n = 0; n < 6000; n++) {
    b.host.max_gap = static_cast<int>(b.rng() % 4);
    uint32_t addr;
    int pick = static_cast<int>(b.rng() % 10);
    if (pick == 0) {
      addr = static_cast<uint32_t>(b.rng()) & 0xFFF;
    } else if (pick == 1) {
      addr = KB_REG_CTRL;
    } else {
      addr = list[b.rng() % list.size()].addr;
    }
    bool write = b.rng() % 2;
    uint32_t data = static_cast<uint32_t>(b.rng());
    if (addr == KB_REG_CTRL && b.rng() % 2) data |= KB_CTRL_SNAP;
    uint32_t strb = b.rng() % 3 ? 0xF : static_cast<uint32_t>(b.rng() & 0xF);
    b.host.submit(addr, write, data, strb);
    if (n % 8 == 0) b.drain();
    if (n % 1500 == 1499) {
      b.drain();
      b.reset(2 + static_cast<int>(b.rng() % 3));
    }
  }
  b.drain();
  b.background = nullptr;
}

struct Test {
  const char* name;
  void (*run)(Bench&);
};

const Test kTests[] = {
    {"reset_values", test_reset_values},
    {"access_types", test_access_types},
    {"pslverr", test_pslverr},
    {"pstrb", test_pstrb},
    {"w1c_event", test_w1c_event},
    {"alarm_inputs", test_alarm_inputs},
    {"pending_apply", test_pending_apply},
    {"snapshot_atomic", test_snapshot_atomic},
    {"snap_clear", test_snap_clear},
    {"counter_wrap", test_counter_wrap},
    {"slots_min", test_slots_min},
    {"status_inputs", test_status_inputs},
    {"reset_traffic", test_reset_traffic},
    {"random", test_random},
};

bool selected(const std::string& list, const char* name) {
  if (list.empty()) return true;
  std::string padded = "," + list + ",";
  return padded.find(std::string(",") + name + ",") != std::string::npos;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);

  std::string tests;
  const char* arg = context->commandArgsPlusMatch("tests=");
  if (arg && *arg) tests = std::string(arg).substr(strlen("+tests="));
  uint64_t seed = 1;
  arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = strtoull(arg + strlen("+seed="), nullptr, 0);

  printf("kb_regs and kb_stat: %d carriers, %d lanes, ROWS %d, interval %d, counters %d/%d bits\n",
         kCarriers, TB_LANES, TB_ROWS, TB_INTERVAL, TB_COUNTER_W, TB_SLOTS_W);

  Bench bench(context.get());
  int passed = 0;
  int failed = 0;
  int ran = 0;
  for (const Test& test : kTests) {
    if (!selected(tests, test.name)) continue;
    ran++;
    bench.rng.seed(seed * 1000 + static_cast<uint64_t>(ran));
    bench.name = test.name;
    bench.errors = 0;
    bench.test_cycles = 0;
    bench.quiet();
    bench.host.max_gap = 4;
    int asserts_before = context->errorCount();
    try {
      test.run(bench);
      bench.drain();
    } catch (const Watchdog&) {
    }
    bench.background = nullptr;
    bench.hook = nullptr;
    int asserts = context->errorCount() - asserts_before;
    if (asserts > 0) bench.fail("%d assertion failures", asserts);
    bool ok = bench.errors == 0;
    printf("%s %s (%" PRIu64 " cycles)\n", ok ? "PASS" : "FAIL", test.name, bench.test_cycles);
    (ok ? passed : failed)++;
  }
  if (ran == 0) {
    printf("no test matches +tests=%s\n", tests.c_str());
    failed++;
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
