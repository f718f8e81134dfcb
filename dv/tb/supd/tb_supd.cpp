#include <verilated.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_supd_top.h"
#ifdef TB_TRACE
#include <verilated_vcd_c.h>
#endif

#ifndef TB_ROWS
#define TB_ROWS 64
#endif
#ifndef TB_LANES
#define TB_LANES 16
#endif
#ifndef TB_CARRIERS
#define TB_CARRIERS 2
#endif
#ifndef TB_SUITE
#define TB_SUITE 0
#endif

namespace {

constexpr int ROWS = TB_ROWS;
constexpr int LANES = TB_LANES;
constexpr int CARRIERS = TB_CARRIERS;
constexpr int SLOTS = 6;
constexpr int POS_W = 10;
constexpr int ROW_W = 9;
constexpr int SLOT_W = 3;
constexpr int GEN_W = 4;
constexpr int EPOCH_W = 4;
constexpr int SYN_W = 32;
constexpr int FT_BANKS = 24;
constexpr int RD_LAT = 2;
constexpr int RET_LAT = 2;
constexpr int SYN_LAT = 3;
constexpr int ENGINE_LAT = 10;  // issue to result at kb_supd, as kb_sched and kb_bch
constexpr int QUIET = 48;
constexpr int GUARD = 16;
// kb_out names each row to the guard LEAD cycles before its read
constexpr int LEAD = 28;
constexpr uint64_t WATCHDOG = 400000;

constexpr int clog2(int v) {
  int bits = 0;
  while ((1 << bits) < v) bits++;
  return bits;
}

constexpr int Q_W = clog2((ROWS + LANES - 1) / LANES);
constexpr int RPL = 1 << Q_W;
constexpr int ADDR_W = SLOT_W + Q_W;
constexpr int LANE_W = clog2(LANES);
constexpr int JUDGE = 4;  // results of a carrier judged per cycle, KB_JUDGE
constexpr int CARRIER_W = CARRIERS > 1 ? clog2(CARRIERS) : 1;
constexpr int SIDE_W = CARRIER_W + EPOCH_W + SLOT_W + GEN_W + Q_W;
constexpr int COUNT_W = clog2(LANES + 1);

// port access for scalar and wide Verilator signals
template <typename T>
void put(T& port, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    uint64_t word = static_cast<uint64_t>(port);
    word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
    port = static_cast<T>(word);
  } else {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      if ((value >> i) & 1)
        port[bit >> 5] |= (1u << (bit & 31));
      else
        port[bit >> 5] &= ~(1u << (bit & 31));
    }
  }
}

template <typename T>
uint64_t get(const T& port, int lsb, int width) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    return (static_cast<uint64_t>(port) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      value |= static_cast<uint64_t>((port[bit >> 5] >> (bit & 31)) & 1) << i;
    }
    return value;
  }
}

template <typename T>
void clear_port(T& port) {
  if constexpr (std::is_integral<T>::value) {
    port = 0;
  } else {
    for (size_t i = 0; i < sizeof(port) / sizeof(port[0]); i++) port[i] = 0;
  }
}

// GF(2^10) with x^10 + x^3 + 1, built here and not taken from the RTL tables
struct Field {
  int alog[2046];
  int log[1024];
  Field() {
    int value = 1;
    for (int e = 0; e < 1023; e++) {
      alog[e] = value;
      alog[e + 1023] = value;
      log[value] = e;
      value <<= 1;
      if (value & 1024) value ^= 0x409;
    }
    log[0] = -1;
  }
  int mul(int a, int b) const { return (a && b) ? alog[log[a] + log[b]] : 0; }
  int inv(int a) const { return alog[(1023 - log[a]) % 1023]; }
  int pow_alpha(long e) const { return alog[((e % 1023) + 1023) % 1023]; }
};

const Field gf;

uint32_t column(int j) {
  uint32_t s1 = gf.pow_alpha(j);
  uint32_t s3 = gf.pow_alpha(3L * j);
  uint32_t s5 = gf.pow_alpha(5L * j);
  uint32_t even = (j % 2 == 0) ? 1 : 0;
  return s1 | (s3 << 10) | (s5 << 20) | (even << 30) | ((1 - even) << 31);
}

std::vector<uint32_t> columns;

struct Outcome {
  int status = 0;  // 0 clean, 1 corrected, 2 rejected
  int count = 0;
  int pos[3] = {0, 0, 0};
};

// Berlekamp-Massey on S1..S6, a search over every position, then a check of the
// whole 32-bit syndrome including Pe and Po
Outcome decode(uint32_t syndrome, int limit) {
  Outcome out;
  if (syndrome == 0) return out;
  out.status = 2;
  int s[7];
  s[1] = syndrome & 0x3ff;
  s[3] = (syndrome >> 10) & 0x3ff;
  s[5] = (syndrome >> 20) & 0x3ff;
  s[2] = gf.mul(s[1], s[1]);
  s[4] = gf.mul(s[2], s[2]);
  s[6] = gf.mul(s[3], s[3]);
  std::vector<int> c = {1}, b = {1};
  int length = 0, shift = 1, last = 1;
  for (int n = 0; n < 6; n++) {
    int d = s[n + 1];
    for (int i = 1; i <= length && i < static_cast<int>(c.size()); i++) d ^= gf.mul(c[i], s[n + 1 - i]);
    if (d == 0) {
      shift++;
      continue;
    }
    std::vector<int> t = c;
    int coef = gf.mul(d, gf.inv(last));
    if (c.size() < b.size() + shift) c.resize(b.size() + shift, 0);
    for (size_t i = 0; i < b.size(); i++) c[i + shift] ^= gf.mul(coef, b[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      b = t;
      last = d;
      shift = 1;
    } else {
      shift++;
    }
  }
  while (c.size() > 1 && c.back() == 0) c.pop_back();
  int degree = static_cast<int>(c.size()) - 1;
  if (degree < 1 || degree > 3) return out;
  std::vector<int> roots;
  for (int j = 0; j < 2 * ROWS; j++) {
    int x = gf.pow_alpha(-j);
    int value = 0, power = 1;
    for (int i = 0; i <= degree; i++) {
      value ^= gf.mul(c[i], power);
      power = gf.mul(power, x);
    }
    if (value == 0) roots.push_back(j);
  }
  if (static_cast<int>(roots.size()) != degree) return out;
  uint32_t check = 0;
  for (int j : roots) check ^= columns[j];
  if (check != syndrome) return out;
  for (int j : roots)
    if (j >= limit) return out;
  out.status = 1;
  out.count = degree;
  for (int i = 0; i < degree; i++) out.pos[i] = roots[i];
  return out;
}

// one test failure report, counted per case
int case_errors = 0;
std::string case_name;

void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void fail(const char* fmt, ...) {
  if (case_errors < 20) {
    va_list args;
    va_start(args, fmt);
    std::printf("  FAIL [%s] ", case_name.c_str());
    std::vprintf(fmt, args);
    std::printf("\n");
    va_end(args);
  }
  case_errors++;
}

struct Block {
  int number = -1;
  std::vector<uint8_t> tx;
  std::vector<uint8_t> rx;
};

enum class Mode { automatic, manual };

struct Issue {
  int carrier;
  int slot;
  int row;
  bool gated = false;  // waits for credit_ok like a grant of kb_sched
};

struct Result {
  uint64_t due;
  int lane;
  int carrier;
  Outcome outcome;
  uint64_t side;
};

struct ReadBack {
  uint64_t due;
  int carrier;
  int lane;
  int slot;
  int row;
  int epoch;
  int gen;
  int limit;
  bool probe;
};

struct RetireBack {
  uint64_t due;
  int slot;
  int row;
  int block;
  std::vector<uint8_t> flips;
};

struct RetireRead {
  uint64_t cycle;
  int block;
  int row;
};

struct SynDelta {
  uint64_t due;
  int row;
  int slot;
  int gen;
  uint32_t delta;
  bool last;
};

// the command line, for the plusargs that each model's own context reads
int command_argc = 0;
char** command_argv = nullptr;

class Bench;

struct Carrier {
  int id = 0;
  // window state seen from kb_wmem in this cycle
  int epoch = 0;
  int gen[SLOTS] = {};
  int active = 0;
  int forming = 0;
  int oldest = 0;
  int retire_slot = 0;
  int retire_ng = 0;
  bool leave = false;
  bool clearing = true;
  uint64_t flushed_at = 0;
  bool skip_off_busy = false;

  // blocks held in each block slot, and the flip plane as toggled by kb_supd
  std::map<int, Block> blocks;
  int slot_block[SLOTS];
  int previous_block[SLOTS];
  int arrived_rows[SLOTS];
  std::vector<uint8_t> flips[SLOTS];

  // arrival
  std::deque<int> plan;  // block numbers still to send
  int arriving = -1;
  int next_row = 0;
  int lock_base = 0;  // first block number of the current lock
  int gap_percent = 0;

  // kb_syn
  std::vector<uint32_t> column_previous;
  std::vector<uint32_t> column_current;
  std::deque<SynDelta> syn_queue;
  int forming_rows = 0;  // rows of the forming block whose kb_syn delta was sent

  // retirement
  int retiring = -1;
  int retire_row = 0;
  uint64_t retire_next = 0;
  int retire_pace = 2;
  std::deque<RetireBack> retire_queue;
  std::deque<RetireRead> read_plan;
  int guard_done = -1;  // last block whose guard strobes are all sent
  int read_gap = -1;    // when set, the next block's strobes follow this many idle cycles

  // scheduler
  Mode mode = Mode::automatic;
  bool skip_off = false;
  int issue_percent = 100;
  std::vector<uint8_t> dirty;
  std::vector<uint8_t> in_flight;
  int pointer[LANES] = {};

  // expected toggles: sent corrections not yet seen on ft
  std::map<uint64_t, int> expected_toggles;
  std::map<uint64_t, int> toggle_count;

  // bits that are known to stay wrong
  std::set<uint64_t> stall_bits;
  bool check_residual = true;
  uint64_t residual = 0;
  uint64_t corrected_bits = 0;
  uint64_t last_activity = 0;
  int rejected_seen = 0;
  int rejected_sent = 0;
  bool credit_low_seen = false;

  Carrier() {
    for (int s = 0; s < SLOTS; s++) {
      slot_block[s] = -1;
      previous_block[s] = -1;
      arrived_rows[s] = ROWS;
      flips[s].assign(ROWS * ROWS, 0);
    }
    column_previous.assign(ROWS, 0);
    column_current.assign(ROWS, 0);
    dirty.assign(SLOTS * ROWS, 0);
    in_flight.assign(SLOTS * ROWS, 0);
  }

  // a slot holds the rows of the arriving block below arrived_rows and the older block above
  int block_for(int slot, int row) const {
    return row < arrived_rows[slot] ? slot_block[slot] : previous_block[slot];
  }

  static uint64_t bit_key(int block, int row, int col) {
    return (static_cast<uint64_t>(block) << 20) | (static_cast<uint64_t>(row) << 10) | col;
  }

  bool set_active(int slot) const { return (active >> slot) & 1; }

  int toggles(int block, int row, int col) const {
    auto it = toggle_count.find(bit_key(block, row, col));
    return it == toggle_count.end() ? 0 : it->second;
  }

  Block& block_at(int slot) { return blocks.at(slot_block[slot]); }

  uint8_t current(int slot, int row, int col) {
    return block_at(slot).rx[row * ROWS + col] ^ flips[slot][row * ROWS + col];
  }

  // syndrome of row r of the set in syndrome slot s, from the bits
  uint32_t set_syndrome(int slot, int row, bool forming) {
    int left = (slot + SLOTS - 1) % SLOTS;
    uint32_t value = 0;
    if (forming) {
      // before its block arrives a forming set holds only crossings from the left
      for (int r = 0; r < ROWS; r++)
        if (flips[left][r * ROWS + row]) value ^= columns[2 * ROWS - 1 - r];
      return value;
    }
    for (int r = 0; r < ROWS; r++)
      if (current(left, r, row)) value ^= columns[2 * ROWS - 1 - r];
    for (int c = 0; c < ROWS; c++)
      if (current(slot, row, c)) value ^= columns[ROWS - 1 - c];
    return value;
  }
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_supd_top> top;
  uint64_t cycle = 0;
  std::mt19937_64 random;
  Carrier carriers[CARRIERS];
  std::deque<ReadBack> reads;
  std::vector<ReadBack> decided;
  std::deque<Result> results;
  std::vector<Issue> forced;
  // skip_off driven in the previous cycle, which port 0 releases show as rel_dirty
  bool skip_driven[CARRIERS] = {};
  std::vector<std::pair<int, int>> probes;  // (carrier, slot*ROWS+row) waiting for a read slot
  std::map<uint64_t, uint32_t> probe_data;
  int probe_pending = 0;
  int lane_rotate = 0;
  bool flush_now[CARRIERS] = {};
  uint64_t toggles_seen = 0;
  uint64_t issues_seen = 0;
  uint64_t corrected_sent = 0;
  uint64_t deltas_seen = 0;
  uint64_t applied_seen = 0;
  uint64_t discarded_seen = 0;
  int max_flips_cycle = 0;
  std::function<void(Bench&)> on_cycle;

#ifdef TB_TRACE
  std::unique_ptr<VerilatedVcdC> trace;
#endif

  explicit Bench(uint64_t seed) : random(seed) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(command_argc, command_argv);
    context->randReset(2);
    top = std::make_unique<Vtb_supd_top>(context.get());
#ifdef TB_TRACE
    context->traceEverOn(true);
    trace = std::make_unique<VerilatedVcdC>();
    top->trace(trace.get(), 99);
    trace->open("tb_supd.vcd");
#endif
    for (int c = 0; c < CARRIERS; c++) carriers[c].id = c;
    clear_inputs();
    top->clk = 0;
    top->rst_n = 0;
    for (int i = 0; i < 4; i++) tick_raw();
    top->rst_n = 1;
  }

  ~Bench() {
    top->final();
#ifdef TB_TRACE
    trace->close();
#endif
  }

  void dump() {
#ifdef TB_TRACE
    trace->dump(context->time());
#endif
  }

  int rnd(int n) { return static_cast<int>(random() % static_cast<uint64_t>(n)); }

  void clear_inputs() {
    clear_port(top->res_valid);
    clear_port(top->res_status);
    clear_port(top->res_count);
    clear_port(top->res_pos0);
    clear_port(top->res_pos1);
    clear_port(top->res_pos2);
    clear_port(top->res_side);
    clear_port(top->iss_valid);
    clear_port(top->iss_carrier);
    clear_port(top->iss_addr);
    clear_port(top->flush);
    clear_port(top->row_valid);
    clear_port(top->row_data);
    clear_port(top->row_index);
    clear_port(top->row_block0);
    clear_port(top->guard_valid);
    clear_port(top->guard_slot);
    clear_port(top->guard_row);
    clear_port(top->ret_valid);
    clear_port(top->ret_slot);
    clear_port(top->ret_row);
    clear_port(top->syn_valid);
    clear_port(top->syn_row);
    clear_port(top->syn_slot);
    clear_port(top->syn_gen);
    clear_port(top->syn_delta);
    clear_port(top->syn_last);
    clear_port(top->rd_valid);
    clear_port(top->rd_addr);
  }

  void tick_raw() {
    top->clk = 0;
    top->eval();
    dump();
    context->timeInc(1);
    top->clk = 1;
    top->eval();
    dump();
    context->timeInc(1);
  }

  static int addr_of(int slot, int row) { return slot * RPL + row / LANES; }

  // an all-zero transmitted block; errors are placed in the received copy
  Block make_block(int number) {
    Block block;
    block.number = number;
    block.tx.assign(ROWS * ROWS, 0);
    block.rx.assign(ROWS * ROWS, 0);
    return block;
  }

  void observe() {
    for (int c = 0; c < CARRIERS; c++) {
      Carrier& k = carriers[c];
      k.epoch = static_cast<int>(get(top->win_epoch, c * EPOCH_W, EPOCH_W));
      for (int s = 0; s < SLOTS; s++)
        k.gen[s] = static_cast<int>(get(top->win_gen, (c * SLOTS + s) * GEN_W, GEN_W));
      k.active = static_cast<int>(get(top->win_active, c * SLOTS, SLOTS));
      k.forming = static_cast<int>(get(top->win_forming, c * SLOT_W, SLOT_W));
      k.oldest = static_cast<int>(get(top->win_oldest, c * SLOT_W, SLOT_W));
      k.retire_slot = static_cast<int>(get(top->win_retire_slot, c * SLOT_W, SLOT_W));
      k.retire_ng = static_cast<int>(get(top->win_retire_ng, c * (ROW_W + 1), ROW_W + 1));
      k.leave = get(top->win_leave, c, 1);
      k.clearing = get(top->win_clearing, c, 1);
    }
  }

  // toggles and deltas accepted by kb_wmem in this cycle
  void watch_writes() {
    int flips_now = 0;
    for (int c = 0; c < CARRIERS; c++) {
      Carrier& k = carriers[c];
      bool settling = k.flushed_at && cycle - k.flushed_at <= 2;
      for (int bank = 0; bank < FT_BANKS; bank++) {
        if (!get(top->ft_valid, c * FT_BANKS + bank, 1) || settling) continue;
        int row = static_cast<int>(get(top->ft_row, (c * FT_BANKS + bank) * ROW_W, ROW_W));
        int col = static_cast<int>(get(top->ft_col, (c * FT_BANKS + bank) * ROW_W, ROW_W));
        int slot = bank / 4;
        flips_now++;
        toggles_seen++;
        k.last_activity = cycle;
        if (row % 4 != bank % 4 || row >= ROWS || col >= ROWS) {
          fail("carrier %d toggle in bank %d to row %d col %d", c, bank, row, col);
          continue;
        }
        int block = k.block_for(slot, row);
        if (block < 0) {
          fail("carrier %d toggle into empty block slot %d", c, slot);
          continue;
        }
        uint64_t key = Carrier::bit_key(block, row, col);
        auto it = k.expected_toggles.find(key);
        if (it == k.expected_toggles.end() || it->second == 0) {
          fail("carrier %d toggle of block %d row %d col %d that no sent correction holds", c,
               block, row, col);
        } else {
          it->second--;
        }
        k.toggle_count[key]++;
        k.flips[slot][row * ROWS + col] ^= 1;
      }
      for (int lane = 0; lane < LANES; lane++) {
        if (get(top->sd_valid, c * LANES + lane, 1)) {
          deltas_seen++;
          k.last_activity = cycle;
        }
      }
    }
    max_flips_cycle = std::max(max_flips_cycle, flips_now);
  }

  // kb_sched: write reports, releases and set leaves; sets win over clears
  void watch_scheduler() {
    std::vector<std::pair<int, int>> sets, clears;
    for (int c = 0; c < CARRIERS; c++) {
      Carrier& k = carriers[c];
      for (int lane = 0; lane < LANES; lane++) {
        if (!get(top->wr_valid, c * LANES + lane, 1)) continue;
        int addr = static_cast<int>(get(top->wr_addr, (c * LANES + lane) * ADDR_W, ADDR_W));
        int slot = addr / RPL, row = (addr % RPL) * LANES + lane;
        if (row >= ROWS) {
          fail("carrier %d write report for row %d", c, row);
          continue;
        }
        k.last_activity = cycle;
        if (get(top->wr_nonzero, c * LANES + lane, 1))
          sets.push_back({c, slot * ROWS + row});
        else
          clears.push_back({c, slot * ROWS + row});
      }
    }
    // port 0 carries its carrier, and every carrier has its own judged port in each lane
    for (int port = 0; port <= CARRIERS; port++) {
      for (int lane = 0; lane < LANES; lane++) {
        int c, addr;
        bool dirty;
        if (port == 0) {
          if (!get(top->rel_valid, lane, 1)) continue;
          c = static_cast<int>(get(top->rel_carrier, lane * CARRIER_W, CARRIER_W));
          addr = static_cast<int>(get(top->rel_addr, lane * ADDR_W, ADDR_W));
          dirty = get(top->rel_dirty, lane, 1);
          if (c < CARRIERS && dirty != skip_driven[c])
            fail("port 0 release of carrier %d with dirty %d under skip_off %d", c, dirty,
                 skip_driven[c]);
        } else {
          c = port - 1;
          int index = c * LANES + lane;
          if (!get(top->judged_rel_valid, index, 1)) continue;
          addr = static_cast<int>(get(top->judged_rel_addr, index * ADDR_W, ADDR_W));
          dirty = get(top->judged_rel_dirty, index, 1);
        }
        int slot = addr / RPL, row = (addr % RPL) * LANES + lane;
        if (c >= CARRIERS || row >= ROWS) {
          fail("release to carrier %d row %d", c, row);
          continue;
        }
        Carrier& k = carriers[c];
        if (!k.in_flight[slot * ROWS + row] && cycle - k.flushed_at > 4)
          fail("carrier %d release of slot %d row %d that is not in flight", c, slot, row);
        k.in_flight[slot * ROWS + row] = 0;
        // kb_sched sets dirty only for a slot that is still active
        if (dirty && k.set_active(slot)) sets.push_back({c, slot * ROWS + row});
        if (port > 0) {
          if (dirty)
            discarded_seen++;
          else
            applied_seen++;
        }
      }
    }
    for (auto& item : clears) carriers[item.first].dirty[item.second] = 0;
    for (auto& item : sets) carriers[item.first].dirty[item.second] = 1;
    for (int c = 0; c < CARRIERS; c++) {
      Carrier& k = carriers[c];
      k.rejected_seen += static_cast<int>(get(top->rejected, c * COUNT_W, COUNT_W));
      if (!get(top->credit_ok, c, 1)) k.credit_low_seen = true;
      if (k.leave) {
        k.forming_rows = 0;
        int leaving = (k.forming + 1) % SLOTS;
        if (k.set_active(leaving))
          for (int r = 0; r < ROWS; r++) k.dirty[leaving * ROWS + r] = 0;
      }
    }
  }

  bool ready(Carrier& k, int slot, int row) {
    if (!k.set_active(slot) || k.in_flight[slot * ROWS + row]) return false;
    bool skip_off = k.skip_off || (k.skip_off_busy && (k.arriving >= 0 || k.retiring >= 0));
    return skip_off || k.dirty[slot * ROWS + row];
  }

  // a decision in cycle t marks the codeword in flight, and its read and issue event
  // follow in cycle t + 1, as kb_sched drives them
  void issue(int c, int slot, int row, int lane) {
    Carrier& k = carriers[c];
    k.in_flight[slot * ROWS + row] = 1;
    k.dirty[slot * ROWS + row] = 0;
    issues_seen++;
    // position limit from the retiring block, as kb_sched sends it
    int limit = 2 * ROWS;
    if ((slot + SLOTS - 1) % SLOTS == k.retire_slot) limit = 2 * ROWS - k.retire_ng;
    if (slot == k.retire_slot) limit = (row < k.retire_ng) ? 0 : ROWS;
    decided.push_back({0, c, lane, slot, row, k.epoch, k.gen[slot], limit, false});
    k.last_activity = cycle;
  }

  void drive_issues() {
    for (auto& read : decided) {
      int addr = addr_of(read.slot, read.row);
      put(top->rd_valid, read.carrier * LANES + read.lane, 1, 1);
      put(top->rd_addr, (read.carrier * LANES + read.lane) * ADDR_W, ADDR_W, addr);
      put(top->iss_valid, read.lane, 1, 1);
      put(top->iss_carrier, read.lane * CARRIER_W, CARRIER_W, read.carrier);
      put(top->iss_addr, read.lane * ADDR_W, ADDR_W, addr);
      read.due = cycle + RD_LAT;
      reads.push_back(read);
    }
    decided.clear();
  }

  void schedule() {
    bool lane_used[LANES] = {};
    for (auto& item : forced) {
      int lane = item.row % LANES;
      if (lane_used[lane]) {
        fail("two forced issues in lane %d", lane);
        continue;
      }
      Carrier& k = carriers[item.carrier];
      if (item.gated && !get(top->credit_ok, item.carrier, 1)) continue;
      if (k.in_flight[item.slot * ROWS + item.row]) {
        fail("forced issue of carrier %d slot %d row %d in flight", item.carrier, item.slot,
             item.row);
        continue;
      }
      lane_used[lane] = true;
      issue(item.carrier, item.slot, item.row, lane);
    }
    forced.clear();
    for (int lane = 0; lane < LANES; lane++) {
      if (lane_used[lane]) continue;
      for (int step = 0; step < CARRIERS && !lane_used[lane]; step++) {
        int c = (lane_rotate + step + lane) % CARRIERS;
        Carrier& k = carriers[c];
        if (k.mode != Mode::automatic || !get(top->credit_ok, c, 1)) continue;
        if (rnd(100) >= k.issue_percent) continue;
        for (int i = 0; i < SLOTS * RPL; i++) {
          int p = (k.pointer[lane] + i) % (SLOTS * RPL);
          int slot = p / RPL, row = (p % RPL) * LANES + lane;
          if (row >= ROWS) continue;
          if (ready(k, slot, row)) {
            issue(c, slot, row, lane);
            k.pointer[lane] = (p + 1) % (SLOTS * RPL);
            lane_used[lane] = true;
            break;
          }
        }
      }
    }
    lane_rotate = (lane_rotate + 1) % CARRIERS;
  }

  // probe reads of the syndrome store without an issue
  void run_probes() {
    bool lane_used[LANES] = {};
    for (int c = 0; c < CARRIERS; c++)
      for (int lane = 0; lane < LANES; lane++)
        if (get(top->rd_valid, c * LANES + lane, 1)) lane_used[lane] = true;
    std::vector<std::pair<int, int>> later;
    for (auto& item : probes) {
      int slot = item.second / ROWS, row = item.second % ROWS, lane = row % LANES;
      int c = item.first;
      if (lane_used[lane]) {
        later.push_back(item);
        continue;
      }
      lane_used[lane] = true;
      put(top->rd_valid, c * LANES + lane, 1, 1);
      put(top->rd_addr, (c * LANES + lane) * ADDR_W, ADDR_W, addr_of(slot, row));
      reads.push_back({cycle + RD_LAT, c, lane, slot, row, 0, 0, 0, true});
    }
    probes = later;
  }

  void collect_reads() {
    while (!reads.empty() && reads.front().due == cycle) {
      ReadBack read = reads.front();
      reads.pop_front();
      uint32_t value = static_cast<uint32_t>(
          get(top->rd_data, (read.carrier * LANES + read.lane) * SYN_W, SYN_W));
      if (read.probe) {
        probe_data[(static_cast<uint64_t>(read.carrier) << 20) | (read.slot * ROWS + read.row)] =
            value;
        probe_pending--;
        continue;
      }
      Result result;
      result.due = cycle - RD_LAT + ENGINE_LAT;
      result.lane = read.lane;
      result.carrier = read.carrier;
      result.outcome = decode(value, read.limit);
      uint64_t side = (static_cast<uint64_t>(read.row / LANES)) |
                      (static_cast<uint64_t>(read.gen) << Q_W) |
                      (static_cast<uint64_t>(read.slot) << (Q_W + GEN_W)) |
                      (static_cast<uint64_t>(read.epoch) << (Q_W + GEN_W + SLOT_W)) |
                      (static_cast<uint64_t>(read.carrier) << (Q_W + GEN_W + SLOT_W + EPOCH_W));
      result.side = side;
      Carrier& k = carriers[read.carrier];
      if (result.outcome.status == 1) corrected_sent++;
      if (result.outcome.status == 2) carriers[read.carrier].rejected_sent++;
      if (result.outcome.status == 1 && read.epoch == k.epoch) {
        // the bits this correction would toggle
        int left = (read.slot + SLOTS - 1) % SLOTS;
        for (int i = 0; i < result.outcome.count; i++) {
          int j = result.outcome.pos[i];
          uint64_t key;
          if (j < ROWS) {
            key = Carrier::bit_key(k.block_for(read.slot, read.row), read.row, ROWS - 1 - j);
          } else {
            key = Carrier::bit_key(k.block_for(left, 2 * ROWS - 1 - j), 2 * ROWS - 1 - j,
                                   read.row);
          }
          k.expected_toggles[key]++;
        }
      }
      results.push_back(result);
    }
  }

  void drive_results() {
    while (!results.empty() && results.front().due == cycle) {
      Result& result = results.front();
      int lane = result.lane;
      if (get(top->res_valid, lane, 1)) fail("two results in lane %d", lane);
      put(top->res_valid, lane, 1, 1);
      put(top->res_status, lane * 2, 2, result.outcome.status);
      put(top->res_count, lane * 2, 2, result.outcome.count);
      put(top->res_pos0, lane * POS_W, POS_W, result.outcome.pos[0]);
      put(top->res_pos1, lane * POS_W, POS_W, result.outcome.pos[1]);
      put(top->res_pos2, lane * POS_W, POS_W, result.outcome.pos[2]);
      put(top->res_side, lane * SIDE_W, SIDE_W, result.side);
      results.pop_front();
    }
  }

  // kb_rxsync and kb_syn
  void offer_row(int c) {
    Carrier& k = carriers[c];
    if (k.arriving < 0) return;
    if (k.gap_percent && rnd(100) < k.gap_percent) return;
    Block& block = k.blocks.at(k.arriving);
    put(top->row_valid, c, 1, 1);
    put(top->row_index, c * ROW_W, ROW_W, k.next_row);
    put(top->row_block0, c, 1, k.arriving == k.lock_base ? 1 : 0);
    for (int col = 0; col < ROWS; col++)
      put(top->row_data, c * ROWS + col, 1, block.rx[k.next_row * ROWS + col]);
  }

  void row_moved(int c) {
    Carrier& k = carriers[c];
    Block& block = k.blocks.at(k.arriving);
    int row = k.next_row;
    int slot = (k.arriving - k.lock_base) % SLOTS;
    if (row == 0) {
      k.previous_block[slot] = k.slot_block[slot];
      k.slot_block[slot] = k.arriving;
      k.arrived_rows[slot] = 0;
      if (k.arriving == k.lock_base) {
        std::fill(k.column_previous.begin(), k.column_previous.end(), 0);
      } else {
        k.column_previous = k.column_current;
      }
      std::fill(k.column_current.begin(), k.column_current.end(), 0);
      k.forming_rows = 0;
    }
    std::fill(k.flips[slot].begin() + row * ROWS, k.flips[slot].begin() + (row + 1) * ROWS, 0);
    k.arrived_rows[slot] = row + 1;
    uint32_t row_syndrome = 0;
    for (int col = 0; col < ROWS; col++) {
      if (!block.rx[row * ROWS + col]) continue;
      row_syndrome ^= columns[ROWS - 1 - col];
      k.column_current[col] ^= columns[2 * ROWS - 1 - row];
    }
    if (k.arriving != k.lock_base) {
      k.syn_queue.push_back({cycle + SYN_LAT, row, k.forming, k.gen[k.forming],
                             k.column_previous[row] ^ row_syndrome, row == ROWS - 1});
    }
    k.last_activity = cycle;
    k.next_row++;
    if (k.next_row == ROWS) {
      k.arriving = -1;
      k.next_row = 0;
    }
  }

  void drive_syn(int c) {
    Carrier& k = carriers[c];
    if (k.syn_queue.empty() || k.syn_queue.front().due > cycle) return;
    SynDelta delta = k.syn_queue.front();
    k.syn_queue.pop_front();
    put(top->syn_valid, c, 1, 1);
    put(top->syn_row, c * ROW_W, ROW_W, delta.row);
    put(top->syn_slot, c * SLOT_W, SLOT_W, delta.slot);
    put(top->syn_gen, c * GEN_W, GEN_W, delta.gen);
    put(top->syn_delta, c * SYN_W, SYN_W, delta.delta);
    put(top->syn_last, c, 1, delta.last ? 1 : 0);
    k.forming_rows++;
  }

  // kb_out: guard strobes of the retiring block row by row, each read LEAD cycles later with
  // its flips and bits checked
  void drive_retire(int c) {
    Carrier& k = carriers[c];
    if (k.retiring >= 0 && cycle >= k.retire_next) {
      int slot = (k.retiring - k.lock_base) % SLOTS;
      put(top->guard_valid, c, 1, 1);
      put(top->guard_slot, c * SLOT_W, SLOT_W, slot);
      put(top->guard_row, c * ROW_W, ROW_W, k.retire_row);
      k.read_plan.push_back({cycle + LEAD, k.retiring, k.retire_row});
      k.retire_next = cycle + k.retire_pace;
      k.retire_row++;
      if (k.retire_row == ROWS) {
        k.guard_done = k.retiring;
        k.retiring = -1;
        k.retire_row = 0;
        if (k.read_gap >= 0 && k.blocks.count(k.guard_done + 1)) {
          k.retiring = k.guard_done + 1;
          k.retire_next = cycle + 1 + k.read_gap;
          k.read_gap = -1;
        }
      }
    }
    if (!k.read_plan.empty() && k.read_plan.front().cycle == cycle) {
      RetireRead read = k.read_plan.front();
      k.read_plan.pop_front();
      int slot = (read.block - k.lock_base) % SLOTS;
      put(top->ret_valid, c, 1, 1);
      put(top->ret_slot, c * SLOT_W, SLOT_W, slot);
      put(top->ret_row, c * ROW_W, ROW_W, read.row);
      std::vector<uint8_t> row_flips(k.flips[slot].begin() + read.row * ROWS,
                                     k.flips[slot].begin() + (read.row + 1) * ROWS);
      k.retire_queue.push_back({cycle + RET_LAT, slot, read.row, read.block, row_flips});
    }
  }

  void check_retire(int c) {
    Carrier& k = carriers[c];
    while (!k.retire_queue.empty() && k.retire_queue.front().due == cycle) {
      RetireBack back = k.retire_queue.front();
      k.retire_queue.pop_front();
      Block& block = k.blocks.at(back.block);
      for (int col = 0; col < ROWS; col++) {
        uint8_t data = static_cast<uint8_t>(get(top->ret_data, c * ROWS + col, 1));
        uint8_t flip = static_cast<uint8_t>(get(top->ret_flip, c * ROWS + col, 1));
        if (data != block.rx[back.row * ROWS + col])
          fail("carrier %d block %d row %d col %d data plane", c, back.block, back.row, col);
        if (flip != back.flips[col])
          fail("carrier %d block %d row %d col %d flip plane %d, toggles seen %d", c, back.block,
               back.row, col, flip, back.flips[col]);
        uint8_t bit = data ^ back.flips[col];
        if (bit != block.tx[back.row * ROWS + col]) {
          k.residual++;
          bool expected = k.stall_bits.count(Carrier::bit_key(back.block, back.row, col));
          if (k.check_residual && !expected)
            fail("carrier %d block %d row %d col %d retired wrong", c, back.block, back.row, col);
        } else if (block.rx[back.row * ROWS + col] != block.tx[back.row * ROWS + col]) {
          k.corrected_bits++;
        }
      }
    }
  }

  void step() {
    if (cycle > WATCHDOG) {
      fail("watchdog at cycle %llu", static_cast<unsigned long long>(cycle));
      throw std::runtime_error("watchdog");
    }
    clear_inputs();
    observe();
    watch_writes();
    watch_scheduler();
    collect_reads();
    for (int c = 0; c < CARRIERS; c++) check_retire(c);
    if (on_cycle) on_cycle(*this);
    for (int c = 0; c < CARRIERS; c++) {
      if (flush_now[c]) put(top->flush, c, 1, 1);
      Carrier& k = carriers[c];
      skip_driven[c] = k.skip_off || (k.skip_off_busy && (k.arriving >= 0 || k.retiring >= 0));
      put(top->skip_off, c, 1, skip_driven[c]);
    }
    drive_issues();
    // credit_ok counts the issue events on the inputs of this cycle
    top->eval();
    schedule();
    run_probes();
    drive_results();
    for (int c = 0; c < CARRIERS; c++) {
      drive_syn(c);
      drive_retire(c);
      offer_row(c);
    }
    top->clk = 0;
    top->eval();
    dump();
    context->timeInc(1);
    bool moved[CARRIERS];
    for (int c = 0; c < CARRIERS; c++)
      moved[c] = get(top->row_valid, c, 1) && get(top->row_ready, c, 1);
    top->clk = 1;
    top->eval();
    dump();
    context->timeInc(1);
    for (int c = 0; c < CARRIERS; c++) {
      if (moved[c]) row_moved(c);
      if (flush_now[c]) restart(c);
      flush_now[c] = false;
    }
    cycle++;
  }

  void restart(int c) {
    Carrier& k = carriers[c];
    k.syn_queue.clear();
    k.retire_queue.clear();
    k.read_plan.clear();
    k.guard_done = -1;
    k.read_gap = -1;
    k.arriving = -1;
    k.next_row = 0;
    k.retiring = -1;
    k.retire_row = 0;
    std::fill(k.dirty.begin(), k.dirty.end(), 0);
    std::fill(k.in_flight.begin(), k.in_flight.end(), 0);
    for (int s = 0; s < SLOTS; s++) {
      k.slot_block[s] = -1;
      k.previous_block[s] = -1;
      k.arrived_rows[s] = ROWS;
    }
    for (int lane = 0; lane < LANES; lane++) k.pointer[lane] = 0;
    k.expected_toggles.clear();
    k.plan.clear();
    k.flushed_at = cycle;
    std::vector<ReadBack> keep;
    for (auto& read : decided)
      if (read.carrier != c) keep.push_back(read);
    decided = keep;
  }

  bool carrier_quiet(int c) {
    Carrier& k = carriers[c];
    for (auto& item : forced)
      if (item.carrier == c) return false;
    for (auto& item : decided)
      if (item.carrier == c) return false;
    if (k.arriving >= 0 || k.retiring >= 0 || !k.syn_queue.empty() || !k.retire_queue.empty() ||
        !k.read_plan.empty())
      return false;
    for (size_t i = 0; i < k.in_flight.size(); i++)
      if (k.in_flight[i]) return false;
    if (k.mode == Mode::automatic && !k.skip_off)
      for (int s = 0; s < SLOTS; s++)
        for (int r = 0; r < ROWS; r++)
          if (ready(k, s, r)) return false;
    for (auto& result : results)
      if (result.carrier == c) return false;
    for (auto& read : reads)
      if (read.carrier == c) return false;
    return cycle - k.last_activity > QUIET;
  }

  void run_until(const std::function<bool()>& done, uint64_t limit) {
    uint64_t start = cycle;
    while (!done()) {
      step();
      if (cycle - start > limit) {
        fail("no progress within %llu cycles", static_cast<unsigned long long>(limit));
        throw std::runtime_error("stuck");
      }
    }
  }

  // compare every syndrome of the window with H times the bits
  void check_syndromes(int c) {
    Carrier& k = carriers[c];
    probe_data.clear();
    int forming = k.forming;
    std::vector<int> slots;
    for (int s = 0; s < SLOTS; s++)
      if (k.set_active(s) || s == forming) slots.push_back(s);
    for (int s : slots)
      for (int r = 0; r < ROWS; r++) {
        probes.push_back({c, s * ROWS + r});
        probe_pending++;
      }
    run_until([&] { return probe_pending == 0 && probes.empty(); }, 20000);
    int errors = 0;
    for (int s : slots) {
      bool is_forming = (s == forming);
      if (is_forming && k.forming_rows != 0) continue;
      for (int r = 0; r < ROWS; r++) {
        uint32_t expect = k.set_syndrome(s, r, is_forming);
        uint32_t seen = probe_data[(static_cast<uint64_t>(c) << 20) | (s * ROWS + r)];
        if (expect != seen) {
          if (errors < 8)
            fail("carrier %d slot %d row %d syndrome %08x, bits give %08x%s", c, s, r, seen,
                 expect, is_forming ? " (forming)" : "");
          errors++;
        }
      }
    }
    if (errors > 8) fail("carrier %d: %d syndromes differ", c, errors);
  }
};

// place errors so that every codeword keeps at most three
void add_errors(Bench& bench, Carrier& k, Block& block, int count, bool correctable,
                std::map<std::pair<int, int>, int>& weight) {
  int placed = 0, tries = 0;
  while (placed < count && tries < count * 50) {
    tries++;
    int r = bench.rnd(ROWS), col = bench.rnd(ROWS);
    if (block.rx[r * ROWS + col] != block.tx[r * ROWS + col]) continue;
    // the first rows of block 0 are left clean
    if (correctable && block.number == k.lock_base && r < GUARD) continue;
    auto row_cw = std::make_pair(block.number, r);
    auto col_cw = std::make_pair(block.number + 1, col);
    if (correctable && (weight[row_cw] >= 3 || weight[col_cw] >= 3)) continue;
    if (block.number == k.lock_base && correctable && weight[col_cw] >= 3) continue;
    weight[row_cw]++;
    weight[col_cw]++;
    block.rx[r * ROWS + col] ^= 1;
    placed++;
  }
}

// send blocks lock_base .. lock_base + count - 1, with quiescent checks
struct Runner {
  Bench& bench;
  std::map<std::pair<int, int>, int> weight[CARRIERS];

  explicit Runner(Bench& b) : bench(b) {}

  void prepare(int c, int count, int errors, bool correctable) {
    Carrier& k = bench.carriers[c];
    int start = k.blocks.empty() ? k.lock_base : k.blocks.rbegin()->first + 1;
    for (int n = start; n < start + count; n++) {
      Block block = bench.make_block(n);
      add_errors(bench, k, block, errors, correctable, weight[c]);
      k.blocks[n] = block;
      k.plan.push_back(n);
    }
  }

  bool start_next(int c) {
    Carrier& k = bench.carriers[c];
    if (k.plan.empty()) return false;
    int n = k.plan.front();
    k.plan.pop_front();
    k.arriving = n;
    k.next_row = 0;
    int reuse = n - 6;
    if (reuse >= k.lock_base && k.blocks.count(reuse) && reuse > k.guard_done &&
        k.retiring < reuse) {
      k.retiring = reuse;
      k.retire_row = 0;
      k.retire_next = bench.cycle + 2;
    }
    return true;
  }

  bool block_done(int c) {
    Carrier& k = bench.carriers[c];
    return k.arriving < 0 && k.syn_queue.empty();
  }

  // one block of one carrier, with its retirement read, up to its activation
  void run_block(int c) {
    Carrier& k = bench.carriers[c];
    int active = k.active;
    if (k.plan.empty()) return;
    bool first = (k.plan.front() == k.lock_base);
    start_next(c);
    bench.run_until([&] { return block_done(c) && k.retiring < 0; }, 20000);
    // activation follows the write of the last kb_syn delta
    if (!first) bench.run_until([&] { return k.active != active; }, 200);
  }

  void settle(int c) {
    bench.run_until([&] { return bench.carrier_quiet(c); }, 50000);
  }

  void settle_all() {
    bench.run_until(
        [&] {
          for (int c = 0; c < CARRIERS; c++)
            if (!bench.carrier_quiet(c)) return false;
          return true;
        },
        50000);
  }

  void wait_clear() {
    bench.run_until(
        [&] {
          for (int c = 0; c < CARRIERS; c++)
            if (bench.carriers[c].clearing) return false;
          return true;
        },
        5000);
  }

  // all carriers step through their plans; check at every pause
  void run(bool pause, int checks_from = 1) {
    bool busy = true;
    int done_blocks[CARRIERS] = {};
    for (int c = 0; c < CARRIERS; c++) start_next(c);
    while (busy) {
      bench.step();
      busy = false;
      for (int c = 0; c < CARRIERS; c++) {
        Carrier& k = bench.carriers[c];
        if (k.arriving >= 0 || !k.plan.empty() || k.retiring >= 0) busy = true;
        if (!block_done(c) || k.retiring >= 0) continue;
        if (k.plan.empty()) continue;
        if (pause) {
          if (!bench.carrier_quiet(c)) continue;
          if (done_blocks[c] >= checks_from) bench.check_syndromes(c);
        }
        done_blocks[c]++;
        start_next(c);
      }
    }
    settle_all();
    for (int c = 0; c < CARRIERS; c++) bench.check_syndromes(c);
  }
};

// residual errors of blocks that were not retired, from the model
void check_final_bits(Bench& bench, int c) {
  Carrier& k = bench.carriers[c];
  if (!k.check_residual) return;
  for (int s = 0; s < SLOTS; s++) {
    if (k.slot_block[s] < 0) continue;
    Block& block = k.blocks.at(k.slot_block[s]);
    for (int r = 0; r < ROWS; r++)
      for (int col = 0; col < ROWS; col++) {
        uint8_t bit = block.rx[r * ROWS + col] ^ k.flips[s][r * ROWS + col];
        if (bit != block.tx[r * ROWS + col] &&
            !k.stall_bits.count(Carrier::bit_key(block.number, r, col))) {
          fail("carrier %d block %d row %d col %d left wrong", c, block.number, r, col);
        }
      }
  }
}

void check_toggles(Bench& bench, int c) {
  Carrier& k = bench.carriers[c];
  for (auto& item : k.toggle_count) {
    uint64_t key = item.first;
    int block = static_cast<int>(key >> 20);
    int row = static_cast<int>((key >> 10) & 1023), col = static_cast<int>(key & 1023);
    if (!k.blocks.count(block)) continue;
    Block& b = k.blocks.at(block);
    int flips = item.second;
    bool wrong = b.rx[row * ROWS + col] != b.tx[row * ROWS + col];
    if (k.check_residual && flips != (wrong ? 1 : 0) &&
        !k.stall_bits.count(key))
      fail("carrier %d block %d row %d col %d toggled %d times", c, block, row, col, flips);
  }
}

struct CaseResult {
  std::string name;
  int errors;
};

std::vector<CaseResult> outcomes;
std::string only;
std::vector<std::string> skips;

void run_case(const std::string& name, const std::function<void()>& body) {
  if (!only.empty() && name.find(only) == std::string::npos) return;
  for (const std::string& skip : skips)
    if (!skip.empty() && name.find(skip) != std::string::npos) return;
  case_name = name;
  case_errors = 0;
  try {
    body();
  } catch (const std::exception& e) {
    std::printf("  [%s] stopped: %s\n", name.c_str(), e.what());
    if (case_errors == 0) case_errors = 1;
  }
  std::printf("%s %s\n", case_errors ? "FAIL" : "pass", name.c_str());
  std::fflush(stdout);
  outcomes.push_back({name, case_errors});
}

// one case for each value, named by the prefix and the value
void run_each(const std::string& prefix, const std::vector<int>& values, void (*body)(int)) {
  for (int value : values) run_case(prefix + std::to_string(value), [=] { body(value); });
}

std::vector<int> series(int first, int last, int step = 1) {
  std::vector<int> values;
  for (int value = first; value <= last; value += step) values.push_back(value);
  return values;
}

void report(Bench& bench) {
  for (int c = 0; c < CARRIERS; c++) {
    Carrier& k = bench.carriers[c];
    // every rejected result of the carrier is counted once, a few cycles after it arrives
    if (k.rejected_seen != k.rejected_sent)
      fail("carrier %d counted %d rejected decodes, %d were sent", c, k.rejected_seen,
           k.rejected_sent);
  }
  std::printf(
      "  cycles %llu, issues %llu, corrections %llu, toggles %llu, deltas %llu, applied %llu, "
      "discarded %llu, most toggles in one cycle %d\n",
      static_cast<unsigned long long>(bench.cycle),
      static_cast<unsigned long long>(bench.issues_seen),
      static_cast<unsigned long long>(bench.corrected_sent),
      static_cast<unsigned long long>(bench.toggles_seen),
      static_cast<unsigned long long>(bench.deltas_seen),
      static_cast<unsigned long long>(bench.applied_seen),
      static_cast<unsigned long long>(bench.discarded_seen), bench.max_flips_cycle);
}

// random traffic, every codeword correctable, quiescent check after every block
void case_random(uint64_t seed, int blocks, int errors, int gap, int issue, int pace) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  for (int c = 0; c < CARRIERS; c++) {
    bench.carriers[c].gap_percent = gap;
    bench.carriers[c].issue_percent = issue;
    bench.carriers[c].retire_pace = pace;
    runner.prepare(c, blocks, errors, true);
  }
  runner.run(true);
  for (int c = 0; c < CARRIERS; c++) {
    check_final_bits(bench, c);
    check_toggles(bench, c);
  }
  report(bench);
}

// heavy errors with miscorrections and skipping off, checked on the invariants only
void case_stress(uint64_t seed, int blocks, int errors) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  for (int c = 0; c < CARRIERS; c++) {
    Carrier& k = bench.carriers[c];
    k.check_residual = false;
    k.skip_off_busy = (c == 0);
    k.retire_pace = 3;
    runner.prepare(c, blocks, errors, false);
  }
  runner.run(true);
  report(bench);
}


int lane_of(int row) { return row % LANES; }

// rows r and column col with different lanes, r below col's lane when low is set
void pick_pair(bool low, int& row, int& col) {
  row = ROWS - 3;
  col = ROWS / 2 + 1;
  while (lane_of(row) == lane_of(col) || ((lane_of(row) < lane_of(col)) != low)) col = (col + 1) % ROWS;
}

// directed cases on carrier 0: blocks without random errors, errors placed by hand
struct Directed {
  Bench bench;
  Runner runner;
  int c = 0;

  explicit Directed(uint64_t seed, int blocks) : bench(seed), runner(bench) {
    runner.wait_clear();
    bench.carriers[c].mode = Mode::manual;
    runner.prepare(c, blocks, 0, true);
  }

  Carrier& k() { return bench.carriers[c]; }
  int slot(int n) { return (n - k().lock_base) % SLOTS; }

  void error(int n, int row, int col) {
    k().blocks.at(n).rx[row * ROWS + col] ^= 1;
  }

  void blocks(int count) {
    for (int i = 0; i < count; i++) runner.run_block(c);
    runner.settle(c);
  }

  void force(int n, int row) { bench.forced.push_back({c, slot(n), row}); }

  void steps(int count) {
    for (int i = 0; i < count; i++) bench.step();
  }

  int toggles(int n, int row, int col) { return k().toggles(n, row, col); }

  void expect_once(const char* bit, int n, int row, int col) {
    if (toggles(n, row, col) != 1) fail("%s toggled %d times", bit, toggles(n, row, col));
  }

  // one error in block 2 at row r and column col, in different lanes
  void shared_bit(bool low, int& r, int& col) {
    pick_pair(low, r, col);
    error(2, r, col);
  }

  // X (row r of set 2) and, offset cycles later, Y (row col of set 3) through one bit
  void force_pair(int r, int col, int offset) {
    force(2, r);
    steps(offset);
    force(3, col);
    runner.settle(c);
  }

  // codeword (n, row) forced again delay cycles after each of its releases, while count lasts
  void reissue_after_release(int n, int row, int delay, int& count) {
    int index = slot(n) * ROWS + row;
    bench.on_cycle = [this, n, row, delay, index, &count, released = uint64_t{0},
                      was_in_flight = false](Bench&) mutable {
      bool now = k().in_flight[index];
      if (was_in_flight && !now) released = bench.cycle;
      was_in_flight = now;
      if (!now && released && count > 0 && bench.cycle >= released + delay) {
        bench.forced.push_back({c, slot(n), row});
        count--;
        released = 0;
      }
    };
  }

  // the next block starts and codeword (n, row) is forced in the first cycle that fire allows
  void force_during_block(int n, int row, const std::function<bool(Bench&)>& fire) {
    bool issued = false;
    runner.start_next(c);
    bench.on_cycle = [&](Bench&) {
      if (issued || !fire(bench)) return;
      bench.forced.push_back({c, slot(n), row});
      issued = true;
    };
    bench.run_until([&] { return runner.block_done(c) && k().retiring < 0 && issued; }, 20000);
    bench.on_cycle = nullptr;
    runner.settle(c);
  }

  // let the carrier decode on its own, then check everything
  void finish() {
    runner.settle(c);
    bench.check_syndromes(c);
    k().mode = Mode::automatic;
    runner.settle(c);
    bench.check_syndromes(c);
    check_final_bits(bench, c);
    check_toggles(bench, c);
  }
};

// both codewords through one bit decode it and reach validation together
void case_same_bit(bool row_first, int offset) {
  Directed d(31 + offset, 4);
  int r, col;
  d.shared_bit(row_first, r, col);
  d.blocks(4);
  // X and Y hold only this bit
  d.force_pair(r, col, offset);
  d.expect_once("bit", 2, r, col);
  if (d.bench.discarded_seen + d.bench.corrected_sent < 2)
    fail("expected two corrections, %llu sent",
         static_cast<unsigned long long>(d.bench.corrected_sent));
  d.finish();
  report(d.bench);
}

// two rows of set s correct bits in one column and both cross into one row of set s + 1
void case_double_crossing(bool forming) {
  Directed d(41 + forming, 4);
  int col = ROWS / 2;
  int r1 = 1, r2 = 2 + (ROWS > 8 ? 4 : 0);
  d.error(2, r1, col);
  d.error(2, r2, col);
  d.blocks(forming ? 3 : 4);
  d.force(2, r1);
  d.force(2, r2);
  d.runner.settle(d.c);
  // the crossing row of set 3 must be back to zero without a decode of its own
  d.bench.check_syndromes(d.c);
  if (d.toggles(2, r1, col) != 1 || d.toggles(2, r2, col) != 1)
    fail("bits toggled %d and %d times", d.toggles(2, r1, col), d.toggles(2, r2, col));
  if (forming) d.blocks(1);
  d.finish();
  report(d.bench);
}

// a result overtaken by a crossing into its codeword is discarded and decoded again
void case_stale_discard(int offset) {
  Directed d(51 + offset, 5);
  int r, col;
  d.shared_bit(true, r, col);
  d.error(2, r, (col + 3) % ROWS);
  d.error(3, col, (r + 5) % ROWS);
  d.blocks(4);
  d.force_pair(r, col, offset);
  if (d.bench.discarded_seen < 1) fail("no result was discarded");
  d.finish();
  d.expect_once("shared bit", 2, r, col);
  report(d.bench);
}

// the model's counterexample, with the crossing codeword issued between the validation
// of the first result and the arrival of its crossing delta in kb_wmem
void case_crossing_race(int offset) {
  Directed d(61 + offset, 4);
  int r, col;
  d.shared_bit(offset % 2 == 0, r, col);
  d.blocks(4);
  d.force_pair(r, col, offset);
  d.expect_once("bit", 2, r, col);
  d.finish();
}

// the model's counterexample with skipping off, where a codeword issued again as soon as
// it is released reads its syndrome before its own delta has been written
void case_reissue(int delay) {
  Directed d(71 + delay, 4);
  int r = ROWS / 2 + 1, col = 3;
  d.error(2, r, col);
  d.error(2, r, (col + 7) % ROWS);
  d.blocks(4);
  int reissues = 6;
  d.reissue_after_release(2, r, delay, reissues);
  d.force(2, r);
  d.steps(200);
  d.bench.on_cycle = nullptr;
  d.expect_once("bit", 2, r, col);
  d.finish();
}

// a crossing into the oldest set validated in the last cycles before that set leaves
void case_late_crossing(int offset) {
  Directed d(81 + offset, 10);
  Carrier& k = d.k();
  // bit of block 4 in row 20 (past the guard), column r: set 4 row 20 and set 5 row r
  int row = GUARD + 4, r = 5;
  d.error(4, row, r);
  d.blocks(9);
  // blocks 0 to 8 are in: sets 4 to 8 are active and set 4 leaves when block 9 is in
  uint64_t last_row = 0;
  d.force_during_block(5, r, [&](Bench& bench) {
    if (offset < 0) return k.arriving >= 0 && ROWS - k.next_row <= -offset;
    if (k.arriving < 0 && !last_row) last_row = bench.cycle;
    return last_row && bench.cycle >= last_row + offset;
  });
  d.bench.check_syndromes(d.c);
  if (d.toggles(4, row, r) > 1) fail("bit toggled %d times", d.toggles(4, row, r));
  d.blocks(1);
  d.bench.check_syndromes(d.c);
  d.k().check_residual = false;
  d.finish();
}

// a corrected result of carrier c leaves on its judged release port for this codeword
bool released(Bench& bench, int c, int slot, int row) {
  int index = c * LANES + lane_of(row);
  return get(bench.top->judged_rel_valid, index, 1) &&
         static_cast<int>(get(bench.top->judged_rel_addr, index * ADDR_W, ADDR_W)) ==
             Bench::addr_of(slot, row);
}

// a result of carrier c for this codeword is judged in this cycle
bool judged_now(Bench& bench, int c, int slot, int row) {
  for (int i = 0; i < JUDGE; i++) {
    int index = c * JUDGE + i;
    if (get(bench.top->judged, index, 1) &&
        static_cast<int>(get(bench.top->judged_lane, index * LANE_W, LANE_W)) == lane_of(row) &&
        static_cast<int>(get(bench.top->judged_addr, index * ADDR_W, ADDR_W)) ==
            Bench::addr_of(slot, row))
      return true;
  }
  return false;
}

// results validated in every cycle from win_leave - SPAN to win_leave + SPAN, for every
// forming slot, from a left-half flip and a right-half flip of chosen set ages (age 0 is the
// set that leaves), and every error must end corrected
void case_window_edge(int rounds) {
  constexpr int SPAN = 4;
  constexpr int TARGETS = 2 * SPAN + 1;
  const int first = 7, last = first + 6 * rounds - 1;
  Directed d(91, last + 1);
  Carrier& k = d.k();

  struct Planted {
    int window;
    int offset;
    bool left;
    int block, row, col;
    int set, issued_row;  // codeword that is issued
    std::vector<uint64_t> releases;
  };
  std::vector<Planted> planted;

  // codewords (set, row) holding an error, at most one each
  std::set<std::pair<int, int>> used;

  // The two results of a cycle use four lanes that differ from the own lanes of the cycle
  // before, and their rows turn through the flip banks, so no write waits for a bank or a
  // credit. Other lanes are taken only when those codewords are used up.
  auto place = [&](int window, int offset, bool left, int block, int own_lane, int cross_lane,
                   int avoid_lane) {
    int low = GUARD + 4;
    int row_lane = left ? cross_lane : own_lane, col_lane = left ? own_lane : cross_lane;
    for (int strict = 1; strict >= 0; strict--) {
      // bits sit past the guard, and columns below it are taken first to leave those rows free
      for (int row = low; row < ROWS; row++) {
        if (used.count({block, row}) || (strict && lane_of(row) != row_lane)) continue;
        if (!left && lane_of(row) == avoid_lane) continue;
        for (int col = 0; col < ROWS; col++) {
          if (used.count({block + 1, col}) || (strict && lane_of(col) != col_lane)) continue;
          if (left && lane_of(col) == avoid_lane) continue;
          used.insert({block, row});
          used.insert({block + 1, col});
          d.error(block, row, col);
          Planted p{window, offset, left, block, row, col, left ? block + 1 : block,
                    left ? col : row, {}};
          planted.push_back(p);
          return static_cast<int>(planted.size()) - 1;
        }
      }
    }
    fail("no free codewords for window %d", window);
    throw std::runtime_error("placement");
  };

  int calibration = place(0, 0, false, 3, 0, 1, -1);
  for (int n = first; n <= last; n++) {
    int round = (n - first) / 6;
    int left_age = 1 + round % 4, right_age = round % 5;
    for (int i = 0; i < TARGETS; i++) {
      int base = 5 * i;
      int l = place(n, i - SPAN, true, n - 6 + left_age, base % LANES, (base + 1) % LANES, -1);
      place(n, i - SPAN, false, n - 5 + right_age, (base + 2) % LANES, (base + 3) % LANES,
            lane_of(planted[l].issued_row));
    }
  }

  // lag from an issue to the judgment of its corrected result
  d.blocks(6);
  Planted& cal = planted[calibration];
  uint64_t forced_at = d.bench.cycle;
  int lag = -1;
  d.bench.on_cycle = [&](Bench& bench) {
    if (lag < 0 && judged_now(bench, d.c, d.slot(cal.set), cal.issued_row))
      lag = static_cast<int>(bench.cycle - forced_at);
  };
  d.force(cal.set, cal.issued_row);
  d.runner.settle(d.c);
  if (lag < 0) {
    fail("calibration result never released");
    return;
  }

  // cycles from the start of a block to its win_leave, the same for every block from 6 on
  uint64_t start = d.bench.cycle, leave_at = 0;
  d.bench.on_cycle = [&](Bench& bench) {
    if (k.leave && !leave_at) leave_at = bench.cycle;
  };
  d.runner.run_block(d.c);
  d.runner.settle(d.c);
  uint64_t leave_delay = leave_at - start;

  for (int n = first; n <= last; n++) {
    std::vector<Planted*> list;
    for (auto& p : planted)
      if (p.window == n) list.push_back(&p);
    int forming = d.slot(n);
    start = d.bench.cycle;
    leave_at = 0;
    uint64_t predicted = start + leave_delay;
    d.bench.on_cycle = [&](Bench& bench) {
      if (k.leave && !leave_at) leave_at = bench.cycle;
      for (Planted* p : list) {
        if (bench.cycle + lag == predicted + p->offset)
          bench.forced.push_back({d.c, d.slot(p->set), p->issued_row});
        if (judged_now(bench, d.c, d.slot(p->set), p->issued_row))
          p->releases.push_back(bench.cycle);
      }
    };
    d.runner.run_block(d.c);
    d.runner.settle(d.c);
    if (leave_at != predicted)
      fail("window %d: win_leave in cycle %llu, expected %llu", n,
           static_cast<unsigned long long>(leave_at), static_cast<unsigned long long>(predicted));
    d.bench.check_syndromes(d.c);

    // the other codewords through each bit decode on their own while their set is active
    uint64_t begin = d.bench.cycle;
    while (true) {
      bool busy = false;
      bool lane_used[LANES] = {};
      for (Planted* p : list) {
        int sets[2] = {p->block, p->block + 1};
        int rows[2] = {p->row, p->col};
        for (int j = 0; j < 2; j++) {
          if (sets[j] < n - 4 || sets[j] > n) continue;
          int slot = d.slot(sets[j]);
          if (k.in_flight[slot * ROWS + rows[j]]) busy = true;
          if (lane_used[lane_of(rows[j])] || !d.bench.ready(k, slot, rows[j])) continue;
          lane_used[lane_of(rows[j])] = true;
          d.bench.forced.push_back({d.c, slot, rows[j]});
          busy = true;
        }
      }
      if (!busy && d.bench.carrier_quiet(d.c)) break;
      d.bench.step();
      if (d.bench.cycle - begin > 5000) {
        fail("window %d: codewords still decoding after 5000 cycles", n);
        throw std::runtime_error("stuck");
      }
    }
    d.bench.check_syndromes(d.c);

    int covered[2][TARGETS] = {};
    for (Planted* p : list) {
      if (d.toggles(p->block, p->row, p->col) != 1)
        fail("window %d, forming slot %d: %s-half bit of set %d (block %d row %d col %d) "
             "toggled %d times",
             n, forming, p->left ? "left" : "right", p->set, p->block, p->row, p->col,
             d.toggles(p->block, p->row, p->col));
      for (uint64_t cycle : p->releases) {
        int index = static_cast<int>(cycle - predicted) + SPAN;
        if (index >= 0 && index < TARGETS) covered[p->left][index] = 1;
      }
    }
    // the stimulus must reach validation in win_leave and the cycles next to it
    for (int kind = 0; kind < 2; kind++)
      for (int index = SPAN - 2; index <= SPAN + 2; index++)
        if (!covered[kind][index])
          fail("window %d: no %s-half result judged %d cycles after win_leave", n,
               kind ? "left" : "right", index - SPAN);
  }
  d.bench.on_cycle = nullptr;
  d.finish();
  report(d.bench);
}

// row 23 of the review: corrections into rows 0 to CARRY_ROWS - 1 of block 1, validated in
// every cycle from the last guard strobes of block 0 through a read gap of the given length
// until the guard has passed them. Each result is a left-half flip of its own codeword of
// set 2, issued while its row is not retired, and it must be applied exactly when its row is
// still not retired in the cycle before its validation.
void case_guard_carry(int gap) {
  constexpr int CARRY_ROWS = 26;
  constexpr int GUARD_CYCLES = LEAD - 1;
  Directed d(131 + gap, 9);
  Carrier& k = d.k();
  const int pace = k.retire_pace;

  // a pool of single errors in rows 0 to CARRY_ROWS - 1 of block 1, one per column codeword of
  // set 2; those never forced stay as received
  std::vector<std::vector<int>> pool(CARRY_ROWS);
  for (int col = ROWS - 1; col >= 0; col--) {
    int row = col % CARRY_ROWS;
    d.error(1, row, col);
    k.stall_bits.insert(Carrier::bit_key(1, row, col));
    pool[row].push_back(col);
  }

  // calibration codeword: row cal_row of set 3, error in its right half
  const int cal_row = ROWS - 5, cal_col = 3;
  d.error(3, cal_row, cal_col);
  d.blocks(6);
  uint64_t forced_at = d.bench.cycle;
  int lag = -1;
  d.bench.on_cycle = [&](Bench& bench) {
    if (lag < 0 && judged_now(bench, d.c, d.slot(3), cal_row))
      lag = static_cast<int>(bench.cycle - forced_at);
  };
  d.force(3, cal_row);
  d.runner.settle(d.c);
  if (lag < 0) {
    fail("calibration result never judged");
    return;
  }

  // guard strobes of block 0 start two cycles after block 6 starts, those of block 1 follow
  // the last one of block 0 after the gap; win_retire counts a strobe from the next cycle, and
  // a judgment sees win_retire of the cycle before it
  uint64_t start = d.bench.cycle;
  uint64_t strobe0 = start + 2;
  uint64_t last0 = strobe0 + static_cast<uint64_t>(pace) * (ROWS - 1);
  uint64_t strobe1 = last0 + 1 + gap;
  auto retired1 = [&](uint64_t t, int row) {
    return t > strobe1 + static_cast<uint64_t>(pace) * row;
  };
  uint64_t first = last0 - GUARD_CYCLES;
  uint64_t end = strobe1 + static_cast<uint64_t>(pace) * (CARRY_ROWS - 1) + 1;

  // one result per planned validation cycle, each on its own column codeword of set 2, issued
  // while its row is open: in the gap the rows in turn, at the guard the first row still open
  // at validation, the last one retired or the one before it. The plan reaches one
  // cycle past each end of the window, and the outcome of each result is judged from the cycle
  // in which it was actually judged, read from the apply path. Its release must follow in the
  // next cycle on the carrier's own port.
  struct Planned {
    uint64_t validate;
    int row, col;
    uint64_t judged = 0;
    uint64_t release = 0;
    bool dirty = false;
  };
  std::vector<Planned> plan;
  for (uint64_t t = first - 1; t <= end; t++) {
    uint64_t issue = t - lag;
    int open = 0;
    while (open < CARRY_ROWS && retired1(issue, open)) open++;
    int edge = 0;
    while (edge < CARRY_ROWS && retired1(t - 1, edge)) edge++;
    int want = edge == 0 ? static_cast<int>(t % CARRY_ROWS) : edge;
    if ((t & 3) == 1 && edge - 2 >= open) want = edge - 2;
    if ((t & 3) == 3 && edge - 1 >= open) want = edge - 1;
    int row = -1;
    for (int step = 0; step < CARRY_ROWS && row < 0; step++) {
      int up = want + step, down = want - step;
      if (up < CARRY_ROWS && !pool[up].empty()) row = up;
      else if (down >= open && down < CARRY_ROWS && !pool[down].empty()) row = down;
    }
    if (row < 0) {
      fail("gap %d: no open row with an error left for cycle %llu", gap,
           static_cast<unsigned long long>(t - start));
      break;
    }
    int col = pool[row].back();
    pool[row].pop_back();
    plan.push_back({t, row, col});
  }

  k.read_gap = gap;
  size_t next_issue = 0;
  d.bench.on_cycle = [&](Bench& bench) {
    while (next_issue < plan.size() && plan[next_issue].validate - lag == bench.cycle) {
      bench.forced.push_back({d.c, d.slot(2), plan[next_issue].col});
      next_issue++;
    }
    for (auto& p : plan) {
      if (!p.judged && judged_now(bench, d.c, d.slot(2), p.col)) p.judged = bench.cycle;
      if (p.release || !released(bench, d.c, d.slot(2), p.col)) continue;
      p.release = bench.cycle;
      p.dirty = get(bench.top->judged_rel_dirty, d.c * LANES + lane_of(p.col), 1);
    }
  };
  d.runner.run_block(d.c);
  d.runner.run_block(d.c);
  d.runner.settle(d.c);
  d.bench.on_cycle = nullptr;

  int applied = 0, held = 0;
  std::set<uint64_t> validated;
  for (auto& p : plan) {
    int toggled = d.toggles(1, p.row, p.col);
    if (!p.release || !p.judged) {
      fail("gap %d: result for row %d col %d never judged and released", gap, p.row, p.col);
      continue;
    }
    uint64_t v = p.judged;
    if (p.release != v + 1)
      fail("gap %d: row %d col %d released %lld cycles after its judgment", gap, p.row, p.col,
           static_cast<long long>(p.release) - static_cast<long long>(v));
    bool open = !retired1(v - 1, p.row);
    validated.insert(v);
    if (open == p.dirty || toggled != (open ? 1 : 0))
      fail("gap %d: row %d col %d validated %lld cycles from the guard strobe of its row: "
           "%s, toggled %d times",
           gap, p.row, p.col,
           static_cast<long long>(v) -
               static_cast<long long>(strobe1 + static_cast<uint64_t>(pace) * p.row),
           p.dirty ? "discarded" : "applied", toggled);
    (open ? applied : held)++;
  }
  int missing = 0;
  for (uint64_t t = first; t < end; t++) missing += !validated.count(t);
  std::printf("  gap %d: %zu results, validation in every cycle from %llu to %llu missing %d, "
              "%d applied, %d held by the guard\n",
              gap, plan.size(), static_cast<unsigned long long>(first - start),
              static_cast<unsigned long long>(end - 1 - start), missing, applied, held);
  if (missing || !applied || !held)
    fail("gap %d: the results do not cover every cycle and both sides of the guard", gap);
  d.finish();
  report(d.bench);
}

// row 21 of the review: X (row r of set 2) corrects bit b and its crossing into Y (row col of
// set 3) drains to kb_wmem while Y's result, decoded before that delta, waits behind a burst of
// results issued with X. Y must be judged stale from its change bit, so b flips once.
void case_queued_behind_burst(int gap) {
  Directed d(101 + gap, 5);
  int r, col;
  d.shared_bit(true, r, col);
  // one single-bit codeword per other lane in block 4, with distinct columns
  std::vector<int> burst;
  for (int lane = 0; lane < LANES; lane++) {
    if (lane == lane_of(r)) continue;
    int row = LANES + lane < ROWS ? LANES + lane : lane;
    d.error(4, row, (3 * lane + 1) % ROWS);
    burst.push_back(row);
  }
  d.blocks(5);
  d.force(2, r);
  for (int row : burst) d.force(4, row);
  d.steps(1 + gap);
  d.force(3, col);
  d.runner.settle(d.c);
  d.expect_once("shared bit", 2, r, col);
  if (d.bench.discarded_seen < 1) fail("Y was not discarded as stale");
  d.finish();
  report(d.bench);
}

// row 20 of the review, as kb_supd sees it: a result of the oldest set returns after that set
// has left the window. It is discarded without a flip and without marking its codeword dirty,
// and the bit is corrected once by the codeword of the next set.
void case_left_set(int offset) {
  Directed d(111 + offset, 10);
  Carrier& k = d.k();
  int row = GUARD + 6, col = 9;
  d.error(4, row, col);
  d.blocks(9);
  d.force_during_block(4, row,
                       [&](Bench&) { return k.arriving >= 0 && ROWS - k.next_row <= offset; });
  d.k().check_residual = false;
  d.finish();
  if (d.toggles(4, row, col) > 1) fail("bit toggled %d times", d.toggles(4, row, col));
  report(d.bench);
}

// validation rate of one carrier: every row of set 2 holds one error with its own column, all
// are issued back to back on every lane, and the corrected results must be judged at three
// or more per cycle from the first to the last
void case_rate() {
  Directed d(121, 4);
  std::vector<int> rows;
  for (int row = 0; row < ROWS; row++) {
    d.error(2, row, (row * 5 + 3) % ROWS);
    rows.push_back(row);
  }
  d.blocks(4);
  uint64_t first = 0, last = 0;
  uint64_t applied_before = d.bench.applied_seen;
  d.bench.on_cycle = [&](Bench& bench) {
    if (bench.applied_seen != applied_before) {
      if (!first) first = bench.cycle;
      last = bench.cycle;
      applied_before = bench.applied_seen;
    }
  };
  for (int q = 0; q * LANES < ROWS; q++) {
    for (int lane = 0; lane < LANES && q * LANES + lane < ROWS; lane++) d.force(2, q * LANES + lane);
    d.steps(1);
  }
  d.runner.settle(d.c);
  d.bench.on_cycle = nullptr;
  double rate = double(ROWS) / double(last - first + 1);
  std::printf("  %d corrected results released in %llu cycles, %.2f per cycle\n", ROWS,
              static_cast<unsigned long long>(last - first + 1), rate);
  if (rate < 3.0) fail("validation rate %.2f per cycle, below 3", rate);
  d.finish();
}

// row 45 of the review: sparse entries in every cycle. Each return cycle of one carrier brings
// three corrected results in neighbouring lanes, every result with one flip and a crossing into
// another lane, and they must be judged at three per cycle from the first judgment to the last.
void case_sparse_rate() {
  Directed d(141, 4);
  const int per_cycle = 3;
  const int count = ROWS - ROWS % per_cycle;
  for (int row = 0; row < count; row++) d.error(2, row, (row * 7 + 3) % ROWS);
  d.blocks(4);
  uint64_t first = 0, last = 0, judged = 0;
  uint64_t applied_before = d.bench.applied_seen;
  int most = 0;
  d.bench.on_cycle = [&](Bench& bench) {
    int now = 0;
    for (int lane = 0; lane < LANES; lane++)
      if (get(bench.top->judged_rel_valid, d.c * LANES + lane, 1)) now++;
    if (!now) return;
    if (!first) first = bench.cycle;
    last = bench.cycle;
    judged += now;
    most = std::max(most, now);
  };
  for (int q = 0; q < count / per_cycle; q++) {
    for (int i = 0; i < per_cycle; i++) d.force(2, q * per_cycle + i);
    d.steps(1);
  }
  d.runner.settle(d.c);
  d.bench.on_cycle = nullptr;
  uint64_t applied = d.bench.applied_seen - applied_before;
  double rate = first ? double(judged) / double(last - first + 1) : 0.0;
  std::printf("  %llu results judged in %llu cycles, %.2f per cycle (at most %d in a cycle), %llu applied\n",
              static_cast<unsigned long long>(judged),
              static_cast<unsigned long long>(first ? last - first + 1 : 0), rate, most,
              static_cast<unsigned long long>(applied));
  if (judged != static_cast<uint64_t>(count)) fail("%llu results judged, %d issued",
                                                   static_cast<unsigned long long>(judged), count);
  if (applied != static_cast<uint64_t>(count)) fail("%llu results applied, %d corrected",
                                                    static_cast<unsigned long long>(applied), count);
  if (rate < 3.0) fail("judged rate %.2f per cycle from entries of three, below 3", rate);
  d.finish();
}

// row 5 of the review: the carrier's own flips hold the candidates behind its head. Every return
// cycle brings two corrected results of three right-half flips each. A head fits the flip credit
// of 4 in every cycle, the result behind it does not, so the carrier is judged at one result per
// cycle from entries of two, its result RAM fills and credit_ok falls with no head ever held.
// Set 2 corrects block 2 in the columns below ROWS / 2, which lie in rows of set 3 that are not
// issued, and set 3 corrects its rows from ROWS / 2 in block 3.
void case_own_flip_hold() {
  Directed d(161, 4);
  const int half = ROWS / 2;
  std::vector<std::pair<int, int>> targets;
  for (int row = 0; row < ROWS; row++) {
    for (int f = 0; f < 3; f++) d.error(2, row, (row * 5 + 3 + 11 * f) % half);
    targets.push_back({2, row});
  }
  for (int row = half; row < ROWS; row++) {
    for (int f = 0; f < 3; f++) d.error(3, row, (row * 5 + 3 + 11 * f) % ROWS);
    targets.push_back({3, row});
  }
  d.blocks(4);

  // issue two codewords per cycle while credit_ok allows, as kb_sched grants them
  uint64_t held_back = 0;
  auto issue_pair = [&](size_t first) {
    for (;;) {
      for (size_t i = first; i < first + 2; i++)
        d.bench.forced.push_back({d.c, d.slot(targets[i].first), targets[i].second, true});
      d.steps(1);
      if (d.k().in_flight[d.slot(targets[first].first) * ROWS + targets[first].second]) return;
      held_back++;
    }
  };

  // the first pair alone brings the flip credit up from its reset value
  issue_pair(0);
  d.runner.settle(d.c);
  held_back = 0;

  uint64_t first = 0, last = 0, judged = 0, head_held = 0, later_held = 0;
  int most = 0;
  const uint64_t applied_before = d.bench.applied_seen;
  d.bench.on_cycle = [&](Bench& bench) {
    int valid = static_cast<int>(get(bench.top->cand_valid, d.c * JUDGE, JUDGE));
    int taken = static_cast<int>(get(bench.top->judged, d.c * JUDGE, JUDGE));
    if ((valid & 1) && !(taken & 1)) head_held++;
    for (int i = 1; i < JUDGE; i++)
      if (((valid >> i) & 1) && ((taken >> (i - 1)) & 1) && !((taken >> i) & 1)) later_held++;
    int now = __builtin_popcount(static_cast<unsigned>(taken));
    if (!now) return;
    if (!first) first = bench.cycle;
    last = bench.cycle;
    judged += now;
    most = std::max(most, now);
  };
  for (size_t i = 2; i + 1 < targets.size(); i += 2) issue_pair(i);
  d.runner.settle(d.c);
  d.bench.on_cycle = nullptr;

  const uint64_t count = targets.size() - 2;
  const uint64_t applied = d.bench.applied_seen - applied_before;
  std::printf("  %llu results of 3 flips judged in %llu cycles (at most %d in a cycle), %llu applied, "
              "head held in %llu cycles, a later candidate held in %llu, issues held back by "
              "credit_ok in %llu cycles\n",
              static_cast<unsigned long long>(judged),
              static_cast<unsigned long long>(first ? last - first + 1 : 0), most,
              static_cast<unsigned long long>(applied), static_cast<unsigned long long>(head_held),
              static_cast<unsigned long long>(later_held),
              static_cast<unsigned long long>(held_back));
  if (judged != count) fail("%llu results judged, %llu issued",
                            static_cast<unsigned long long>(judged),
                            static_cast<unsigned long long>(count));
  if (applied != count) fail("%llu results applied, %llu corrected",
                             static_cast<unsigned long long>(applied),
                             static_cast<unsigned long long>(count));
  if (head_held) fail("the head was held in %llu cycles, the case needs it judged in every cycle",
                      static_cast<unsigned long long>(head_held));
  if (!later_held) fail("no candidate behind the head waited for the flip credit");
  if (!held_back) fail("credit_ok never fell");
  d.finish();
}

// row 29 of the review: the corrected results of one carrier fall in one lane, one per return
// cycle, so every entry of its result queue holds one result. Each must leave on the carrier's
// own port of that lane at the same offset from its issue, the releases must keep the rate of
// the issues, and credit_ok must stay high.
void case_one_lane() {
  Directed d(131, 4);
  const int lane = LANES - 1;
  std::vector<std::pair<int, int>> targets;
  for (int n = 2; n <= 3; n++) {
    for (int row = lane; row < ROWS; row += LANES) {
      d.error(n, row, (row * 7 + n) % ROWS);
      targets.push_back({n, row});
    }
  }
  d.blocks(4);
  std::vector<uint64_t> issued(targets.size(), 0), offsets(targets.size(), 0);
  uint64_t first = 0, last = 0;
  bool credit_low = false;
  d.bench.on_cycle = [&](Bench& bench) {
    if (!get(bench.top->credit_ok, d.c, 1)) credit_low = true;
    for (size_t i = 0; i < targets.size(); i++) {
      if (!issued[i] || offsets[i] || !released(bench, d.c, d.slot(targets[i].first), targets[i].second))
        continue;
      offsets[i] = bench.cycle - issued[i];
      if (!first) first = bench.cycle;
      last = bench.cycle;
    }
  };
  for (size_t i = 0; i < targets.size(); i++) {
    d.force(targets[i].first, targets[i].second);
    issued[i] = d.bench.cycle;
    d.steps(1);
  }
  d.runner.settle(d.c);
  d.bench.on_cycle = nullptr;
  for (size_t i = 0; i < targets.size(); i++) {
    if (!offsets[i]) fail("result %zu in lane %d never released", i, lane);
    else if (offsets[i] != offsets[0])
      fail("result %zu in lane %d released %llu cycles after its issue, the first after %llu", i,
           lane, static_cast<unsigned long long>(offsets[i]),
           static_cast<unsigned long long>(offsets[0]));
  }
  if (credit_low) fail("credit_ok low while one lane returns one result per cycle");
  std::printf("  %zu results in lane %d released in %llu cycles, %llu cycles after their issue\n",
              targets.size(), lane, static_cast<unsigned long long>(last - first + 1),
              static_cast<unsigned long long>(offsets[0]));
  d.finish();
}

// a clean result released on port 0 marks its codeword dirty exactly when skipping is off
void case_release_skip_off() {
  Directed d(137, 4);
  const int row = LANES + 3;
  d.blocks(4);
  for (int skip = 1; skip >= 0; skip--) {
    d.k().skip_off = skip;
    d.steps(2);
    int seen = -1;
    d.bench.on_cycle = [&](Bench& bench) {
      int lane = lane_of(row);
      if (get(bench.top->rel_valid, lane, 1) &&
          static_cast<int>(get(bench.top->rel_addr, lane * ADDR_W, ADDR_W)) ==
              Bench::addr_of(d.slot(2), row))
        seen = static_cast<int>(get(bench.top->rel_dirty, lane, 1));
    };
    d.force(2, row);
    d.steps(ENGINE_LAT + 8);
    d.bench.on_cycle = nullptr;
    if (seen < 0) fail("clean result of row %d never released on port 0", row);
    else if (seen != skip) fail("port 0 release with dirty %d under skip_off %d", seen, skip);
  }
  d.k().skip_off = false;
  d.finish();
}

bool last_done(const std::vector<uint64_t>& done) {
  for (uint64_t cycle : done)
    if (!cycle) return false;
  return true;
}

// corrected results of one lane issued one per cycle while credit_ok allows, each flipping
// "flips" bits of its own row in the right half, so all toggles of a result land in one flip bank
void case_one_lane_rate(int flips, int count, bool arriving) {
  Directed d(133, 5);
  const int lane = LANES - 1;
  std::vector<std::pair<int, int>> targets;
  // two-flip results stay in one set, so that their toggles share one flip bank
  const int last_set = flips > 1 ? 1 : 3;
  for (int n = 1; n <= last_set && static_cast<int>(targets.size()) < count; n++) {
    for (int row = lane; row < ROWS && static_cast<int>(targets.size()) < count; row += LANES) {
      // columns away from lane 15, so that only the own deltas load lane bank 15
      for (int f = 0; f < flips; f++) {
        int col = (row * 7 + n + 5 * f) % ROWS;
        while (col % LANES == lane) col = (col + 1) % ROWS;
        d.error(n, row, col);
      }
      targets.push_back({n, row});
    }
  }
  d.blocks(4);
  // the next block arrives at about the nominal row rate, one row per 1.9 cycles
  if (arriving) {
    d.k().gap_percent = 48;
    d.runner.start_next(d.c);
  }
  std::vector<uint64_t> done(targets.size(), 0);
  uint64_t first = 0, last = 0, low_cycles = 0, wait_cycles = 0, syn_writes = 0;
  int last_row = 0;
  d.bench.on_cycle = [&](Bench& bench) {
    if (!get(bench.top->credit_ok, d.c, 1)) low_cycles++;
    Carrier& k = bench.carriers[d.c];
    if (k.arriving >= 0 && k.next_row != last_row) {
      if (first && !last_done(done) && (k.next_row - 1) % LANES == lane) syn_writes++;
      last_row = k.next_row;
    }
    for (size_t i = 0; i < targets.size(); i++) {
      if (done[i] || !released(bench, d.c, d.slot(targets[i].first), targets[i].second)) continue;
      done[i] = bench.cycle;
      if (!first) first = bench.cycle;
      last = bench.cycle;
    }
  };
  for (size_t i = 0; i < targets.size(); i++) {
    while (!get(d.bench.top->credit_ok, d.c, 1)) {
      wait_cycles++;
      d.steps(1);
    }
    d.force(targets[i].first, targets[i].second);
    d.steps(1);
  }
  d.runner.settle(d.c);
  d.bench.on_cycle = nullptr;
  for (size_t i = 0; i < targets.size(); i++)
    if (!done[i]) fail("result %zu in lane %d never released", i, lane);
  const uint64_t span = last - first + 1;
  std::printf("  %zu results of %d flips in lane %d judged in %llu cycles (%.3f per cycle), "
              "credit_ok low in %llu cycles, issue held %llu cycles, %llu rows of the lane arrived\n",
              targets.size(), flips, lane, static_cast<unsigned long long>(span),
              double(targets.size()) / double(span), static_cast<unsigned long long>(low_cycles),
              static_cast<unsigned long long>(wait_cycles),
              static_cast<unsigned long long>(syn_writes));
  // one toggle per flip and one toggle per cycle in the flip bank of the lane
  const uint64_t bound = static_cast<uint64_t>(flips) * (targets.size() - 1) + 1;
  if (flips > 1 && span < bound)
    fail("%zu results judged in %llu cycles, faster than one flip bank allows", targets.size(),
         static_cast<unsigned long long>(span));
  // one judged result per cycle, less at most one cycle for every kb_syn delta of the lane
  if (flips == 1 && span > targets.size() + syn_writes)
    fail("%zu results judged in %llu cycles with %llu kb_syn rows of the lane", targets.size(),
         static_cast<unsigned long long>(span), static_cast<unsigned long long>(syn_writes));
  d.finish();
}

// every carrier but the last runs unchecked and, when it streams, decodes with skipping off; the
// last is issued by hand on clean blocks
Carrier& load_victim(Bench& bench, Runner& runner, int blocks, int errors, bool stream) {
  const int victim = CARRIERS - 1;
  for (int c = 0; c < victim; c++) {
    Carrier& k = bench.carriers[c];
    k.check_residual = false;
    k.skip_off_busy = stream;
    if (!stream) k.mode = Mode::manual;
    runner.prepare(c, blocks, errors, false);
  }
  Carrier& v = bench.carriers[victim];
  v.mode = Mode::manual;
  runner.prepare(victim, blocks, 0, true);
  return v;
}

// row 22 of the review: three carriers stream 3-flip corrections with skipping off while the
// fourth has one 3-flip result at its head. The fourth must be applied within a few cycles and
// must keep its credit.
void case_flip_starve(uint64_t seed) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  const int victim = CARRIERS - 1;
  Carrier& v = load_victim(bench, runner, 8, ROWS * 3, true);
  // three errors in row r of block 2, each with its own column
  int r = ROWS / 2 + 1;
  int cols[3] = {2, ROWS / 3, ROWS - 5};
  for (int col : cols) v.blocks.at(2).rx[r * ROWS + col] ^= 1;
  int slot = 2 % SLOTS;
  bool forced = false, done = false;
  uint64_t returned = 0, longest = 0;
  bench.on_cycle = [&](Bench& b) {
    // once the victim's set is active and the aggressors decode their third block, the victim's
    // row is issued
    if (!forced && v.set_active(slot) && bench.carriers[0].arriving >= bench.carriers[0].lock_base + 3) {
      b.forced.push_back({victim, slot, r});
      forced = true;
      returned = b.cycle;
    }
    if (forced && !done && released(b, victim, slot, r)) {
      longest = b.cycle - returned;
      done = true;
    }
    if (forced && !done && !get(b.top->credit_ok, victim, 1)) fail("victim lost credit_ok");
  };
  runner.run(false);
  bench.on_cycle = nullptr;
  if (!done) fail("the victim's 3-flip result was never released");
  std::printf("  victim result released %llu cycles after its issue\n",
              static_cast<unsigned long long>(longest));
  // issue to result is ENGINE_LAT, and the flip credit holds a head at most three cycles
  if (longest > ENGINE_LAT + 12) fail("victim released %llu cycles after issue", static_cast<unsigned long long>(longest));
  for (int col : cols)
    if (v.toggles(2, r, col) != 1)
      fail("victim bit row %d col %d toggled %d times", r, col, v.toggles(2, r, col));
  report(bench);
}

// one carrier's judged releases against the other three: the victim forces eight corrected
// results into one lane in consecutive cycles, once beside idle carriers and once while the
// other three stream corrections with skipping off. Its releases must leave at exactly the same
// offsets from their issue in both runs.
std::vector<uint64_t> release_offsets(uint64_t seed, bool aggressors) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  const int victim = CARRIERS - 1;
  Carrier& v = load_victim(bench, runner, 8, aggressors ? ROWS * 2 : 0, aggressors);
  v.check_residual = false;
  const int lane = 5 % LANES;
  std::vector<std::pair<int, int>> targets;
  for (int row = lane, i = 0; row < ROWS && i < 4; row += LANES, i++) {
    v.blocks.at(v.lock_base + 2).rx[row * ROWS + 1 + i] ^= 1;
    v.blocks.at(v.lock_base + 3).rx[row * ROWS + 8 + i] ^= 1;
    targets.push_back({2 % SLOTS, row});
    targets.push_back({3 % SLOTS, row});
  }
  size_t next = 0;
  std::vector<uint64_t> issued(targets.size(), 0), offsets(targets.size(), 0);
  bench.on_cycle = [&](Bench& b) {
    if (next == 0 && !(v.set_active(3 % SLOTS) && v.arriving >= v.lock_base + 4 &&
                       b.cycle % CARRIERS == 0))
      return;
    if (next < targets.size()) {
      b.forced.push_back({victim, targets[next].first, targets[next].second});
      issued[next++] = b.cycle;
    }
    for (size_t i = 0; i < targets.size(); i++)
      if (issued[i] && !offsets[i] && released(b, victim, targets[i].first, targets[i].second))
        offsets[i] = b.cycle - issued[i];
  };
  runner.run(false);
  bench.on_cycle = nullptr;
  for (size_t i = 0; i < targets.size(); i++)
    if (!offsets[i]) fail("victim result %zu was never released", i);
  report(bench);
  return offsets;
}

void case_release_isolation(uint64_t seed) {
  std::vector<uint64_t> alone = release_offsets(seed, false);
  std::vector<uint64_t> loaded = release_offsets(seed, true);
  std::string text;
  for (size_t i = 0; i < alone.size(); i++) {
    text += " " + std::to_string(alone[i]) + "/" + std::to_string(loaded[i]);
    if (alone[i] != loaded[i])
      fail("victim result %zu released %llu cycles after issue beside idle carriers, %llu beside "
           "loaded ones",
           i, static_cast<unsigned long long>(alone[i]),
           static_cast<unsigned long long>(loaded[i]));
  }
  std::printf("  release offsets, idle/loaded:%s\n", text.c_str());
}

// rows of block n below the guard that lie in lane `lane`, skipping `avoid`
std::vector<int> rows_in_lane(int lane, int count, std::set<int> avoid) {
  std::vector<int> out;
  for (int row = GUARD; row < ROWS && int(out.size()) < count; row++)
    if (lane_of(row) == lane && !avoid.count(row)) out.push_back(row);
  return out;
}

// three codewords of set 2 whose single errors cross into `lane` of set 3, so that their
// results, issued one cycle ahead, put writes in that lane bank in front of a later one
std::vector<int> crossings_into(Directed& d, int lane, int avoid_row, int avoid_col) {
  std::vector<int> cols = rows_in_lane(lane, 3, {avoid_col});
  std::vector<int> rows;
  std::set<int> lanes = {lane_of(avoid_row)};
  for (int row = GUARD; row < ROWS && rows.size() < cols.size(); row++) {
    if (row == avoid_row || lanes.count(lane_of(row))) continue;
    d.error(2, row, cols[rows.size()]);
    rows.push_back(row);
    lanes.insert(lane_of(row));
  }
  return rows;
}

// murphi-change-own: with skipping off, X is issued again while its own delta still waits in
// kb_supd behind other writes of its lane bank. The second result must be discarded.
void case_change_own(int delay) {
  Directed d(131 + delay, 4);
  int r = ROWS / 2 + 3, col = 7;
  d.error(2, r, col);
  std::vector<int> ahead = crossings_into(d, lane_of(r), r, col);
  d.blocks(4);
  int reissues = 1;
  d.reissue_after_release(2, r, delay, reissues);
  // the crossings of three other results fill X's lane bank queue one cycle before X's delta
  for (int row : ahead) d.force(2, row);
  d.steps(1);
  d.force(2, r);
  d.steps(200);
  d.bench.on_cycle = nullptr;
  if (reissues) fail("X was never issued again");
  d.expect_once("bit", 2, r, col);
  d.finish();
}

// murphi-change-queued: Y is issued while X's crossing delta into Y waits in kb_supd behind
// other writes of Y's lane bank. Y's result must be discarded and b toggled once.
void case_change_queued(int offset) {
  Directed d(141 + offset, 4);
  int r, col;
  d.shared_bit(true, r, col);
  std::vector<int> ahead = crossings_into(d, lane_of(col), r, col);
  d.blocks(4);
  for (int row : ahead) d.force(2, row);
  d.steps(1);
  d.force_pair(r, col, ENGINE_LAT + offset);
  d.expect_once("bit", 2, r, col);
  d.finish();
}

// murphi-same-cycle: X returns a cycle before Y and is held by the flip credit behind a 3-flip
// and a 1-flip result of its own return cycle, so X and Y are judged together, X first. Y is
// discarded and b is toggled once.
void case_same_cycle() {
  Directed d(151, 4);
  int r, col;
  d.shared_bit(true, r, col);
  // two results in lanes below X's: one with three errors, one with one
  std::vector<int> lower;
  for (int row = GUARD; row < ROWS && lower.size() < 2; row++)
    if (lane_of(row) < lane_of(r) && lane_of(row) != lane_of(col) &&
        (lower.empty() || lane_of(row) != lane_of(lower[0])))
      lower.push_back(row);
  if (lower.size() < 2 || lane_of(r) < 2) {
    fail("no lanes below X");
    return;
  }
  int three[3] = {(col + 11) % ROWS, (col + 23) % ROWS, (col + 37) % ROWS};
  for (int c3 : three) d.error(2, lower[0], c3);
  d.error(2, lower[1], (col + 5) % ROWS);
  d.blocks(4);
  d.force(2, lower[0]);
  d.force(2, lower[1]);
  d.force_pair(r, col, 1);
  d.expect_once("bit", 2, r, col);
  if (d.bench.discarded_seen < 1) fail("Y was not discarded");
  d.finish();
}

// top-level case routed to kb_supd: a carrier that takes every lane in every cycle with clean
// results (skipping off, no errors) never loses credit_ok, because clean results take no
// result queue entry and the issue cycles in flight fit the queue
void case_clean_saturation(uint64_t seed) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  Carrier& k = bench.carriers[0];
  k.skip_off_busy = true;
  runner.prepare(0, 8, 0, true);
  uint64_t low = 0, busy = 0;
  bench.on_cycle = [&](Bench& b) {
    if (!k.active || (k.arriving < 0 && k.retiring < 0)) return;
    busy++;
    if (!get(b.top->credit_ok, 0, 1)) low++;
  };
  runner.run(false);
  bench.on_cycle = nullptr;
  std::printf("  %llu cycles with active sets, credit_ok low in %llu\n",
              static_cast<unsigned long long>(busy), static_cast<unsigned long long>(low));
  if (!busy || low) fail("credit_ok low in %llu cycles of a clean saturated carrier",
                         static_cast<unsigned long long>(low));
  report(bench);
}

// a set that cannot be decoded leaves with nonzero syndromes and its slot forms again
void case_stall(uint64_t seed) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  Carrier& k = bench.carriers[0];
  runner.prepare(0, 12, ROWS / 4, true);
  runner.prepare(1, 12, ROWS / 4, true);
  // a 4 x 4 square of errors in block 3: every codeword through it holds four
  int rows[4] = {ROWS / 2 - 2, ROWS / 2 - 1, ROWS / 2 + 1, ROWS - 1};
  int cols[4] = {1, 2, ROWS / 2, ROWS - 2};
  Block& block = k.blocks.at(3);
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      int r = rows[i], col = cols[j];
      // clear random errors on the codewords of the square
      for (int x = 0; x < ROWS; x++) {
        block.rx[r * ROWS + x] = block.tx[r * ROWS + x];
        block.rx[x * ROWS + col] = block.tx[x * ROWS + col];
        k.blocks.at(2).rx[x * ROWS + r] = k.blocks.at(2).tx[x * ROWS + r];
        k.blocks.at(4).rx[col * ROWS + x] = k.blocks.at(4).tx[col * ROWS + x];
      }
    }
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      block.rx[rows[i] * ROWS + cols[j]] ^= 1;
      k.stall_bits.insert(Carrier::bit_key(3, rows[i], cols[j]));
    }
  runner.run(true);
  for (int c = 0; c < CARRIERS; c++) {
    check_final_bits(bench, c);
    check_toggles(bench, c);
  }
  if (k.residual != 16) fail("carrier 0 retired %llu wrong bits, the square has 16",
                            static_cast<unsigned long long>(k.residual));
  report(bench);
}

// flush one carrier in the middle of its traffic, unseen by the others
void case_flush(uint64_t seed) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  for (int c = 0; c < CARRIERS; c++) {
    bench.carriers[c].issue_percent = 80;
    runner.prepare(c, 14, ROWS / 2, true);
  }
  Carrier& victim = bench.carriers[CARRIERS - 1];
  bool flushed = false;
  bench.on_cycle = [&](Bench& b) {
    if (!flushed && victim.arriving == victim.lock_base + 5 && victim.next_row == ROWS / 2) {
      b.flush_now[CARRIERS - 1] = true;
      flushed = true;
    }
  };
  // run until the flush, then lock the victim again on new blocks
  bool busy = true;
  for (int c = 0; c < CARRIERS; c++) runner.start_next(c);
  bool relocked = false;
  int blocks_after = 0;
  while (busy) {
    bench.step();
    busy = false;
    for (int c = 0; c < CARRIERS; c++) {
      Carrier& k = bench.carriers[c];
      if (c == CARRIERS - 1 && flushed && !relocked) {
        busy = true;
        if (k.clearing || !bench.carrier_quiet(c)) continue;
        k.lock_base = k.blocks.rbegin()->first + 1;
        runner.prepare(c, 8, ROWS / 2, true);
        relocked = true;
        runner.start_next(c);
        continue;
      }
      if (k.arriving >= 0 || !k.plan.empty() || k.retiring >= 0) busy = true;
      if (!runner.block_done(c) || k.retiring >= 0 || k.plan.empty()) continue;
      if (!bench.carrier_quiet(c)) continue;
      bench.check_syndromes(c);
      if (c == CARRIERS - 1 && relocked) blocks_after++;
      runner.start_next(c);
    }
  }
  bench.on_cycle = nullptr;
  runner.settle_all();
  for (int c = 0; c < CARRIERS; c++) {
    bench.check_syndromes(c);
    check_final_bits(bench, c);
  }
  check_toggles(bench, 0);
  if (!flushed || blocks_after < 4) fail("flush or relock did not happen (%d blocks after)", blocks_after);
  report(bench);
}

// every carrier issues on every lane with skipping off until kb_supd withholds credit_ok
// three carriers stream 3-flip miscorrections with skipping off, so the fourth is held to its
// flip share. The fourth fills its window with codewords of exactly three errors and, once five
// sets are active, decodes them in every lane in every cycle that its credit allows. Each of its
// entries needs far more flips than its share, so its head is held by the flip credit and its
// result credits run out.
void case_credit(uint64_t seed) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  const int held = CARRIERS - 1;
  Carrier& v = load_victim(bench, runner, 10, ROWS * 3, true);
  v.check_residual = false;

  // rows below ROWS / 2 hold three errors each in columns from ROWS / 2, three to a column, so
  // every row of every set has exactly three: its own or those of its column in the block before
  const int half = ROWS / 2;
  for (auto& entry : v.blocks)
    for (int r = 0; r < half; r++)
      for (int e = 0; e < 3; e++) entry.second.rx[r * ROWS + half + (r + e * (half / 3)) % half] ^= 1;

  uint64_t first_at = 0, low_at = 0, issued = 0, credit_low = 0;
  int pointer[LANES] = {};
  bench.on_cycle = [&](Bench& b) {
    if (!get(b.top->credit_ok, held, 1)) {
      credit_low++;
      if (!low_at) low_at = b.cycle;
    }
    if (v.arriving < v.lock_base + 6 && !first_at) return;
    if (!first_at) first_at = b.cycle;
    if ((low_at && b.cycle > low_at + 400) || b.cycle > first_at + 3000) return;
    for (int lane = 0; lane < LANES; lane++) {
      for (int i = 0; i < SLOTS * RPL; i++) {
        int p = (pointer[lane] + i) % (SLOTS * RPL);
        int slot = p / RPL, row = (p % RPL) * LANES + lane;
        if (row >= ROWS || !v.set_active(slot) || v.in_flight[slot * ROWS + row]) continue;
        b.forced.push_back({held, slot, row, true});
        pointer[lane] = (p + 1) % (SLOTS * RPL);
        issued++;
        break;
      }
    }
  };
  runner.run(true);
  bench.on_cycle = nullptr;
  std::printf("  carrier %d: %llu forced decodes offered, credit_ok low in %llu cycles\n", held,
              static_cast<unsigned long long>(issued),
              static_cast<unsigned long long>(credit_low));
  bool low = false;
  for (int c = 0; c < CARRIERS; c++) low = low || bench.carriers[c].credit_low_seen;
  if (!low) fail("credit_ok never fell");
  if (!credit_low) fail("credit_ok of carrier %d never fell", held);
  if (!get(bench.top->credit_ok, held, 1)) fail("carrier %d ends without credit_ok", held);
  report(bench);
}

// continuous traffic without pauses, so retirement races decoding
void case_continuous(uint64_t seed, int errors) {
  Bench bench(seed);
  Runner runner(bench);
  runner.wait_clear();
  for (int c = 0; c < CARRIERS; c++) {
    Carrier& k = bench.carriers[c];
    k.check_residual = false;
    k.skip_off_busy = (c == 0);
    k.retire_pace = 1 + c;
    k.gap_percent = 10;
    runner.prepare(c, 14, errors, c == 1);
  }
  runner.run(false);
  for (int c = 0; c < CARRIERS; c++)
    std::printf("  carrier %d: %llu bits corrected, %llu retired wrong\n", c,
                static_cast<unsigned long long>(bench.carriers[c].corrected_bits),
                static_cast<unsigned long long>(bench.carriers[c].residual));
  report(bench);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  command_argc = argc;
  command_argv = argv;
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]).rfind("+case=", 0) == 0) only = std::string(argv[i]).substr(6);
    if (std::string(argv[i]).rfind("+skip=", 0) == 0) skips.push_back(std::string(argv[i]).substr(6));
  }
  columns.resize(1024);
  for (int j = 0; j < 1024; j++) columns[j] = column(j);

  if (TB_SUITE == 0) {
    run_case("random correctable, gaps", [] { case_random(11, 12, ROWS / 2, 20, 70, 2); });
    run_case("random correctable, full rate", [] { case_random(12, 12, ROWS, 0, 100, 2); });
    run_case("random heavy errors", [] { case_stress(13, 12, ROWS * 3); });
    run_case("continuous traffic, skipping off", [] { case_continuous(14, ROWS * 2); });
    for (int offset = 0; offset < 4; offset++)
      for (int low = 0; low < 2; low++)
        run_case("same bit from both codewords, offset " + std::to_string(offset) +
                     (low ? ", row lane first" : ", column lane first"),
                 [=] { case_same_bit(low, offset); });
    run_case("double crossing into an active set", [] { case_double_crossing(false); });
    run_case("double crossing into the forming set", [] { case_double_crossing(true); });
    run_each("stale discard sets dirty, offset ", series(0, 5), case_stale_discard);
    run_each("crossing codeword issued during the apply, offset ", series(6, 23),
             case_crossing_race);
    run_each("codeword issued again after its release, delay ", series(0, 3), case_reissue);
    if (ROWS > 2 * GUARD)
      run_each("late crossing before the set boundary, offset ", series(-12, 4, 2),
               case_late_crossing);
    if (ROWS > 2 * GUARD)
      run_case("results of every set around win_leave, every forming slot",
               [] { case_window_edge(5); });
    run_case("stalled set leaves and its slot forms again", [] { case_stall(15); });
    run_case("flush of one carrier in traffic", [] { case_flush(16); });
    run_each("stale result queued behind a burst while the crossing drains, gap ", series(0, 2),
             case_queued_behind_burst);
    if (ROWS > 2 * GUARD)
      run_each("result of a set that left while in flight, offset ", series(2, 12, 2),
               case_left_set);
    if (LANES >= 16) run_case("validation rate of one carrier", [] { case_rate(); });
    run_case("corrected results of one carrier in one lane, one per cycle", [] { case_one_lane(); });
    run_case("port 0 release marks dirty under skip_off", [] { case_release_skip_off(); });
    if (LANES >= 16)
      run_case("sparse entries of three results in every cycle", [] { case_sparse_rate(); });
    if (LANES >= 16)
      run_case("credit_ok falls while the candidates behind the head wait for the carrier's flips",
               [] { case_own_flip_hold(); });
    run_case("murphi-zz-top-credit-pool: clean results on every lane keep credit_ok",
             [] { case_clean_saturation(23); });
    if (ROWS > 2 * GUARD) {
      run_each("murphi-change-own, delay ", series(0, 2), case_change_own);
      run_each("murphi-change-queued, offset ", series(0, 3), case_change_queued);
      run_case("murphi-same-cycle", [] { case_same_cycle(); });
    }
  } else if (TB_SUITE == 2) {
    run_case("random correctable, full rate", [] { case_random(17, 12, ROWS, 0, 100, 2); });
    run_case("continuous traffic, skipping off", [] { case_continuous(18, ROWS * 2); });
    run_case("result credits run out", [] { case_credit(19); });
    run_case("flush of one carrier in traffic", [] { case_flush(20); });
    run_case("murphi-flip-bank: three carriers stream 3-flip results, a 3-flip head on the fourth",
             [] { case_flip_starve(22); });
    run_case("judged releases of one carrier keep their timing beside three loaded carriers",
             [] { case_release_isolation(24); });
  } else {
    run_case("full size smoke", [] { case_random(21, 4, ROWS / 4, 10, 100, 2); });
    run_case("corrected results in one lane, one flip each, full size, a block arriving",
             [] { case_one_lane_rate(1, 93, true); });
    run_case("corrected results in one lane, two flips in one flip bank, full size",
             [] { case_one_lane_rate(2, 31, false); });
    run_case("full size same bit", [] { case_same_bit(true, 0); });
    run_case("sparse entries of three results in every cycle, full size", [] { case_sparse_rate(); });
    run_each("guard carry into the next block, read gap ", {0, 20, 200}, case_guard_carry);
  }

  int passed = 0, failed = 0;
  for (auto& outcome : outcomes) (outcome.errors ? failed : passed)++;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
