#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vkb_bch.h"
#include "verilated.h"

#ifndef KB_TB_ROWS
#error "KB_TB_ROWS must match the ROWS parameter of the build"
#endif

namespace {

constexpr int kRows = KB_TB_ROWS;
constexpr int kPositionEnd = 2 * kRows;
constexpr int kFieldOrder = 1023;
constexpr int kPolynomial = 0x409;
constexpr int kLimitMax = 1023;
constexpr int kResetCycles = 4;
constexpr long kResetPeriod = 10000;
constexpr long kResetAt = 5000;
constexpr long kResetLength = 3;
constexpr int kMaxReports = 20;

enum Status { kClean = 0, kCorrected = 1, kRejected = 2 };

struct Vector {
  uint32_t syndrome = 0;
  int limit = 0;
  int status = kClean;
  int count = 0;
  int pos[3] = {0, 0, 0};
  std::string origin;
};

// GF(2^10) with x^10 + x^3 + 1
class Field {
 public:
  Field() {
    int value = 1;
    for (int e = 0; e < kFieldOrder; ++e) {
      alog_[e] = value;
      log_[value] = e;
      value <<= 1;
      if (value & 0x400) value ^= kPolynomial;
    }
  }
  int power(long e) const { return alog_[((e % kFieldOrder) + kFieldOrder) % kFieldOrder]; }
  int log(int a) const { return log_[a]; }
  int mul(int a, int b) const {
    if (a == 0 || b == 0) return 0;
    return alog_[(log_[a] + log_[b]) % kFieldOrder];
  }
  uint32_t column(int j) const {
    uint32_t s1 = power(j);
    uint32_t s3 = power(3L * j);
    uint32_t s5 = power(5L * j);
    uint32_t even = (j % 2 == 0) ? 1u : 0u;
    return s1 | (s3 << 10) | (s5 << 20) | (even << 30) | ((1u - even) << 31);
  }
  uint32_t syndrome(const std::vector<int>& positions) const {
    uint32_t s = 0;
    for (int j : positions) s ^= column(j);
    return s;
  }

 private:
  int alog_[kFieldOrder] = {};
  int log_[1024] = {};
};

const Field field;

// Outcome of an injected pattern of weight 0 to 4. Patterns of up to three errors are
// the unique nearest pattern (minimum distance 8 over all 1023 positions), and four
// errors are never within three of a codeword.
Vector expect(const std::vector<int>& positions, int limit, const std::string& origin) {
  Vector v;
  v.syndrome = field.syndrome(positions);
  v.limit = limit;
  v.origin = origin;
  std::vector<int> sorted = positions;
  std::sort(sorted.begin(), sorted.end());
  if (sorted.empty()) {
    v.status = kClean;
  } else if (sorted.size() <= 3 && sorted.back() < std::min(limit, kPositionEnd)) {
    v.status = kCorrected;
    v.count = static_cast<int>(sorted.size());
    for (int i = 0; i < v.count; ++i) v.pos[i] = sorted[i];
  } else {
    v.status = kRejected;
  }
  return v;
}

Vector rejected(uint32_t syndrome, int limit, const std::string& origin) {
  Vector v;
  v.syndrome = syndrome;
  v.limit = limit;
  v.status = kRejected;
  v.origin = origin;
  return v;
}

std::string describe(const std::vector<int>& positions) {
  std::string text = "injected";
  for (int j : positions) text += " " + std::to_string(j);
  return text;
}

class Generator {
 public:
  explicit Generator(uint64_t seed) : random_(seed) {}

  int uniform(int low, int high) {  // inclusive
    return std::uniform_int_distribution<int>(low, high)(random_);
  }

  int full_limit() const { return std::min(kPositionEnd, kLimitMax); }

  int draw_limit() {
    int pick = uniform(0, 9);
    if (pick < 5) return full_limit();
    if (pick < 7) return kLimitMax;
    return uniform(0, full_limit());
  }

  std::vector<int> draw_positions(int weight) {
    std::vector<int> positions;
    while (static_cast<int>(positions.size()) < weight) {
      int j = (kPositionEnd < kFieldOrder && uniform(0, 19) == 0)
                  ? uniform(kPositionEnd, kFieldOrder - 1)
                  : uniform(0, std::min(kPositionEnd, kFieldOrder) - 1);
      if (std::find(positions.begin(), positions.end(), j) == positions.end()) {
        positions.push_back(j);
      }
    }
    return positions;
  }

  void add(std::vector<Vector>& out, const std::vector<int>& positions, int limit,
           const std::string& kind) {
    out.push_back(expect(positions, limit, kind + " " + describe(positions)));
  }

  void random_patterns(std::vector<Vector>& out, int per_weight) {
    for (int weight = 0; weight <= 4; ++weight) {
      for (int n = 0; n < per_weight; ++n) {
        add(out, draw_positions(weight), draw_limit(), "random");
      }
    }
  }

  // every single and double error over the whole field
  void all_pairs(std::vector<Vector>& out) {
    for (int j = 0; j < kFieldOrder; ++j) {
      out.push_back(expect({j}, full_limit(), "single " + std::to_string(j)));
      for (int k = j + 1; k < kFieldOrder; ++k) {
        out.push_back(expect({j, k}, full_limit(), "pair"));
      }
    }
  }

  // limits right at and next to the largest position
  void limit_edges(std::vector<Vector>& out, int count) {
    for (int n = 0; n < count; ++n) {
      std::vector<int> positions = draw_positions(uniform(1, 3));
      int largest = *std::max_element(positions.begin(), positions.end());
      for (int delta = -1; delta <= 1; ++delta) {
        int limit = largest + delta;
        if (limit >= 0 && limit <= kLimitMax) add(out, positions, limit, "limit edge");
      }
    }
  }

  // a correct pattern with Pe, Po or both flipped has no pattern of three or fewer
  void parity_flips(std::vector<Vector>& out, int count) {
    for (int n = 0; n < count; ++n) {
      std::vector<int> positions = draw_positions(uniform(0, 3));
      uint32_t flip = static_cast<uint32_t>(uniform(1, 3)) << 30;
      out.push_back(rejected(field.syndrome(positions) ^ flip, full_limit(),
                             "parity flip " + describe(positions)));
    }
  }

  void edges(std::vector<Vector>& out) {
    const int limit = full_limit();
    std::vector<int> singles = {0,         1,         31, 32, kRows - 1, kRows,
                                kRows + 1, kPositionEnd - 2, kPositionEnd - 1, kPositionEnd,
                                kFieldOrder - 1};
    for (int j : singles) {
      if (j >= 0 && j < kFieldOrder) add(out, {j}, limit, "edge");
    }
    for (int j : singles) {
      if (j >= 0 && j + 1 < kFieldOrder) add(out, {j, j + 1}, limit, "adjacent");
      if (j >= 0 && j + 2 < kFieldOrder) add(out, {j, j + 1, j + 2}, limit, "adjacent");
      if (j >= 0 && j + 3 < kFieldOrder) add(out, {j, j + 1, j + 2, j + 3}, limit, "adjacent");
    }
    for (int n = 0; n < 64; ++n) {
      int top = std::min(kPositionEnd, kFieldOrder) / 2 - 1;
      std::vector<int> even;
      std::vector<int> odd;
      while (even.size() < 4) {
        int j = 2 * uniform(0, top);
        if (std::find(even.begin(), even.end(), j) == even.end()) even.push_back(j);
      }
      while (odd.size() < 4) {
        int j = 2 * uniform(0, top) + 1;
        if (std::find(odd.begin(), odd.end(), j) == odd.end()) odd.push_back(j);
      }
      int weight = 1 + n % 4;
      add(out, std::vector<int>(even.begin(), even.begin() + weight), limit, "all even");
      add(out, std::vector<int>(odd.begin(), odd.begin() + weight), limit, "all odd");
    }
    out.push_back(expect({}, 0, "zero limit clean"));
    add(out, {0}, 0, "zero limit");
    out.push_back(rejected(1u << 30, limit, "even parity only"));
    out.push_back(rejected(1u << 31, limit, "odd parity only"));
    out.push_back(rejected(3u << 30, limit, "both parities only"));
  }

  // Locators whose depressed cubic has no linear term, w^3 = det: positions a third of
  // the field order apart, and triples with S1^2 = s2 found by search.
  void cube_cases(std::vector<Vector>& out, int count) {
    const int limit = full_limit();
    for (int n = 0; n < count; ++n) {
      int j = uniform(0, kFieldOrder - 1);
      int k = (j + 341) % kFieldOrder;
      int l = (j + 682) % kFieldOrder;
      add(out, {j, k}, limit, "third apart");
      add(out, {j, l}, limit, "third apart");
      add(out, {j, k, l}, limit, "third apart");
      std::vector<int> four = {j, k, l};
      while (four.size() < 4) {
        int m = uniform(0, std::min(kPositionEnd, kFieldOrder) - 1);
        if (std::find(four.begin(), four.end(), m) == four.end()) four.push_back(m);
      }
      add(out, four, limit, "third apart");
    }
    int found = 0;
    for (int attempt = 0; attempt < 50 * count && found < count; ++attempt) {
      std::vector<int> pair = draw_positions(2);
      int x1 = field.power(pair[0]);
      int x2 = field.power(pair[1]);
      for (int j = 0; j < kFieldOrder; ++j) {
        if (j == pair[0] || j == pair[1]) continue;
        int x3 = field.power(j);
        int sum = x1 ^ x2 ^ x3;
        int second = field.mul(x1, x2) ^ field.mul(x1, x3) ^ field.mul(x2, x3);
        if (field.mul(sum, sum) == second) {
          add(out, {pair[0], pair[1], j}, limit, "flat cubic");
          ++found;
          break;
        }
      }
    }
  }

 private:
  std::mt19937_64 random_;
};

std::string trim(const std::string& text) {
  size_t start = text.find_first_not_of(" \t\r\n");
  if (start == std::string::npos) return "";
  size_t end = text.find_last_not_of(" \t\r\n");
  return text.substr(start, end - start + 1);
}

// One vector per line: syndrome (hex), limit, status, count, pos0 to pos2 (-1 past
// count), miscorrected, weight, then the injected positions. '#' starts a comment line.
bool read_vectors(const std::string& path, std::vector<Vector>& out) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "error: cannot open vector file %s\n", path.c_str());
    return false;
  }
  std::string line;
  int number = 0;
  size_t before = out.size();
  while (std::getline(file, line)) {
    ++number;
    std::string text = trim(line);
    if (text.empty() || text[0] == '#') continue;
    std::istringstream fields(text);
    std::string syndrome;
    Vector v;
    int miscorrected = 0;
    int weight = 0;
    if (!(fields >> syndrome >> v.limit >> v.status >> v.count >> v.pos[0] >> v.pos[1] >>
          v.pos[2] >> miscorrected >> weight)) {
      std::fprintf(stderr, "error: %s:%d: malformed line\n", path.c_str(), number);
      return false;
    }
    v.syndrome = static_cast<uint32_t>(std::stoul(syndrome, nullptr, 16));
    bool valid = v.status >= kClean && v.status <= kRejected && v.count >= 0 && v.count <= 3 &&
                 v.limit >= 0 && v.limit <= kLimitMax &&
                 (v.status == kCorrected) == (v.count > 0);
    // the engine drives unused positions as zero
    for (int i = 0; i < 3; ++i) {
      if (i < v.count) {
        valid = valid && v.pos[i] >= 0 && v.pos[i] < kFieldOrder;
      } else {
        valid = valid && v.pos[i] == -1;
        v.pos[i] = 0;
      }
    }
    if (!valid) {
      std::fprintf(stderr, "error: %s:%d: field out of range\n", path.c_str(), number);
      return false;
    }
    v.origin = path + ":" + std::to_string(number) + " weight " + std::to_string(weight) +
               (miscorrected ? " miscorrected" : "");
    out.push_back(v);
  }
  if (out.size() == before) {
    std::fprintf(stderr, "error: no vectors in %s\n", path.c_str());
    return false;
  }
  return true;
}

struct Sent {
  bool valid = false;
  size_t index = 0;
  uint64_t side = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  const char* arg = context->commandArgsPlusMatch("latency=");
  if (!arg[0]) {
    std::fprintf(stderr, "error: +latency=<cycles> is required\n");
    return 1;
  }
  const int latency = std::atoi(arg + std::string("+latency=").size());

  uint64_t seed = 1;
  arg = context->commandArgsPlusMatch("seed=");
  if (arg[0]) seed = std::strtoull(arg + std::string("+seed=").size(), nullptr, 10);

  int per_weight = 0;
  arg = context->commandArgsPlusMatch("random=");
  if (arg[0]) per_weight = std::atoi(arg + std::string("+random=").size());

  const bool pairs = context->commandArgsPlusMatch("pairs")[0] != 0;

  std::vector<Vector> vectors;
  arg = context->commandArgsPlusMatch("vectors=");
  if (arg[0]) {
    if (kRows != 510) {
      std::fprintf(stderr, "error: vector files hold full-size codes, this build has ROWS %d\n",
                   kRows);
      return 1;
    }
    if (!read_vectors(arg + std::string("+vectors=").size(), vectors)) return 1;
  }
  size_t from_file = vectors.size();

  Generator generator(seed);
  if (per_weight > 0) {
    generator.edges(vectors);
    generator.cube_cases(vectors, per_weight / 10 + 1);
    generator.limit_edges(vectors, per_weight / 5 + 1);
    generator.parity_flips(vectors, per_weight / 5 + 1);
    generator.random_patterns(vectors, per_weight);
  }
  if (pairs) generator.all_pairs(vectors);
  if (vectors.empty()) {
    std::fprintf(stderr, "error: no vectors, give +vectors=<file>, +random=<count> or +pairs\n");
    return 1;
  }

  auto dut = std::make_unique<Vkb_bch>(context.get());
  std::mt19937_64 stimulus(seed ^ 0x5eedu);
  auto chance = [&](int percent) {
    return std::uniform_int_distribution<int>(0, 99)(stimulus) < percent;
  };

  std::vector<Sent> history;
  std::deque<size_t> pending;
  for (size_t i = 0; i < vectors.size(); ++i) pending.push_back(i);
  long errors = 0;
  long checked = 0;
  long outcome[3] = {0, 0, 0};
  long cycle = 0;
  int percent = 100;
  long drain_until = 0;
  long resets = 0;

  auto report = [&](const Vector& v, const char* what) {
    ++errors;
    if (errors > kMaxReports) return;
    std::fprintf(stderr,
                 "mismatch (%s) cycle %ld syndrome %08" PRIx32 " limit %d: expected %d/%d %d %d %d, "
                 "seen %d/%d %d %d %d [%s]\n",
                 what, cycle, v.syndrome, v.limit, v.status, v.count, v.pos[0], v.pos[1],
                 v.pos[2], dut->m_status, dut->m_count, dut->m_pos0, dut->m_pos1, dut->m_pos2,
                 v.origin.c_str());
  };

  dut->clk = 0;
  dut->rst_n = 0;
  bool was_in_reset = true;
  while (!pending.empty() || cycle < drain_until) {
    // traffic shape changes every 500 cycles
    if (cycle % 500 == 0) {
      const int shapes[] = {100, 100, 60, 20, 95};
      percent = shapes[(cycle / 500) % 5];
    }

    // a reset pulse now and then drops the requests in flight, which are sent again
    bool pulse = cycle % kResetPeriod >= kResetAt && cycle % kResetPeriod < kResetAt + kResetLength;
    bool in_reset = cycle < kResetCycles || pulse;
    if (in_reset && !was_in_reset) {
      for (long c = std::max(0L, cycle - latency + 1); c < cycle; ++c) {
        if (history[c].valid) {
          pending.push_back(history[c].index);
          history[c].valid = false;
        }
      }
    }
    if (in_reset && !was_in_reset) ++resets;
    was_in_reset = in_reset;
    dut->rst_n = in_reset ? 0 : 1;

    Sent sent;
    uint64_t side = stimulus();
    if (!in_reset && !pending.empty() && chance(percent)) {
      sent.valid = true;
      sent.index = pending.front();
      pending.pop_front();
      sent.side = (side & 0xffffffff00000000ull) | sent.index;
      dut->s_valid = 1;
      dut->s_syndrome = vectors[sent.index].syndrome;
      dut->s_limit = vectors[sent.index].limit;
      dut->s_side = sent.side;
      drain_until = cycle + latency + 8;
    } else {
      // idle requests carry junk, and requests in reset must vanish
      dut->s_valid = in_reset ? (stimulus() & 1) : 0;
      dut->s_syndrome = static_cast<uint32_t>(stimulus());
      dut->s_limit = static_cast<uint32_t>(stimulus() & 0x3ff);
      dut->s_side = side;
    }
    dut->eval();

    if (cycle >= kResetCycles) {
      Sent due;
      if (cycle - latency >= 0) due = history[cycle - latency];
      if (dut->m_valid != (due.valid ? 1 : 0)) {
        ++errors;
        if (errors <= kMaxReports) {
          std::fprintf(stderr, "latency: cycle %ld m_valid %d, expected %d\n", cycle,
                       dut->m_valid, due.valid ? 1 : 0);
        }
      } else if (due.valid) {
        const Vector& v = vectors[due.index];
        ++checked;
        ++outcome[v.status];
        if (dut->m_side != due.side) {
          report(v, "side");
        } else if (dut->m_status != v.status || dut->m_count != v.count ||
                   dut->m_pos0 != v.pos[0] || dut->m_pos1 != v.pos[1] ||
                   dut->m_pos2 != v.pos[2]) {
          report(v, "outcome");
        }
      }
    }
    history.push_back(sent);

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    ++cycle;
    if (context->gotFinish()) {
      std::fprintf(stderr, "error: simulation stopped at cycle %ld\n", cycle);
      return 1;
    }
  }
  dut->final();

  std::printf("kb_bch ROWS %d latency %d: %zu vectors (%zu from file), %ld checked in %ld cycles, "
              "%ld resets\n",
              kRows, latency, vectors.size(), from_file, checked, cycle, resets);
  std::printf("expected outcomes: %ld clean, %ld corrected, %ld rejected\n", outcome[kClean],
              outcome[kCorrected], outcome[kRejected]);
  if (checked != static_cast<long>(vectors.size())) {
    std::fprintf(stderr, "error: %zu vectors sent, %ld results checked\n", vectors.size(),
                 checked);
    ++errors;
  }
  if (errors) {
    std::printf("FAIL: %ld mismatches\n", errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
