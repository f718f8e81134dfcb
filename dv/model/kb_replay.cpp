// Replays the channel of a looped-back top-level case (test-top-correct, carrier 0 of the isolation
// cases) on the reference model.
// The stream is the harness's: Impairment masks drawn block after block from one Channel
// seeded with the seed (errors up to block lock + priming + 64), the rate client seeded with seed + 1
// (no block justified), lock from the marker errors, and line word w of the loopback taken
// at offset + Pacing::word_cycle(w) after the start of a scheduling interval (16 + 12 + 1).
#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <stdexcept>
#include <string>
#include <thread>
#include <vector>

#include "kb_model.h"

using namespace kb;

namespace {

struct Options {
  uint64_t seed = 201;
  double ber = 4.0e-3;
  bool unlimited = false;
  bool skip_off = false;
  int floor = 0;
  uint64_t offset = 29;
  int64_t lock = -1;
  int delivered = 65;
  uint64_t follow_block = 0;
  int follow_row = -1;
  bool expect_clean = false;
};

struct Outcome {
  uint64_t lock = 0, injected = 0, ones = 0, corr_ones = 0, corr_zeros = 0;
  uint64_t bad_blocks = 0, bad_bits = 0, first_bits = 0, nonzero = 0;
};

// weight of row r of the set [B(k-1)^T B(k)] in the error state e
int weight(const std::vector<Block>& e, uint64_t k, int r) {
  int w = 0;
  for (int i = 0; i < kRows; ++i) w += e[k - 1].get(i, r) + e[k].get(r, i);
  return w;
}

// slots per interval of the floor budget
int floor_slots(const Options& o) { return o.floor > 0 ? o.floor : WindowConfig().floor; }

Outcome run(const Code& code, const Options& o, bool report) {
  Outcome out;
  Channel probe(o.ber, o.seed);
  uint64_t lock = UINT64_MAX;
  int state = 0, good = 0;
  for (uint64_t k = 0; k <= 40 && lock == UINT64_MAX; ++k) {
    Block m(kRows);
    probe.apply(&m);
    int errors = 0;
    for (int c = 0; c < kMarkerWidth; ++c) errors += m.get(0, c);
    if (state == 0) {
      if (errors == 0) state = 1, good = 0;
    } else if (errors <= 6) {
      if (++good == 2) lock = k;
    } else {
      state = 0;
    }
  }
  if (o.lock >= 0) lock = uint64_t(o.lock);
  if (lock == UINT64_MAX) throw std::runtime_error("no lock");
  out.lock = lock;
  const uint64_t priming = uint64_t(WindowConfig().priming);
  const uint64_t first = lock + priming, total = first + o.delivered + 8;

  Channel channel(o.ber, o.seed);
  std::mt19937_64 data(o.seed + 1);
  Transmitter tx(code);
  std::vector<Block> rx, err;
  for (uint64_t k = 0; k < total; ++k) {
    std::vector<Word256> words(kClientWords);
    for (auto& w : words) for (auto& v : w.w) v = data();
    const Block& sent = tx.send(words, false);
    Block m(kRows);
    if (k <= first + 64) channel.apply(&m);
    rx.push_back(sent);
    for (int r = 0; r < kRows; ++r) {
      for (int w = 0; w < m.words(); ++w) {
        rx[k].row(r)[w] ^= m.row(r)[w];
        if (k < first || k >= first + o.delivered) continue;
        out.injected += __builtin_popcountll(m.row(r)[w]);
        out.ones += __builtin_popcountll(m.row(r)[w] & ~sent.row(r)[w]);
      }
    }
    err.push_back(m);
  }

  WindowConfig wc;
  wc.floor_only = !o.unlimited;
  wc.skip_off = o.skip_off;
  wc.floor = floor_slots(o);
  Window window(code, wc);
  // wrong flips of the first delivered block: (row, column) -> (first cycle, count, decoding codeword)
  std::map<std::pair<int, int>, std::string> wrong;
  window.set_trace([&](const TraceEvent& ev) {
    const uint64_t s = lock + ev.set;
    const bool followed = report && s == o.follow_block && ev.row == o.follow_row;
    if (ev.kind == TraceEvent::kActivate) {
      if (report && o.follow_row >= 0)
        std::printf("%llu: set [B%llu^T B%llu] active\n", (unsigned long long)ev.cycle,
                    (unsigned long long)(s - 1), (unsigned long long)s);
      return;
    }
    const int before = weight(err, s, ev.row);
    std::string flips;
    for (int i = 0; ev.kind == TraceEvent::kApplied && i < ev.decode.count; ++i) {
      const int j = ev.decode.pos[i];
      const uint64_t b = j < kRows ? s : s - 1;
      const int r = j < kRows ? ev.row : 2 * kRows - 1 - j, c = j < kRows ? kRows - 1 - j : ev.row;
      const bool bad = !err[b].get(r, c);
      err[b].flip(r, c);
      char t[160];
      std::snprintf(t, sizeof t, " B%llu(%d,%d)%s", (unsigned long long)b, r, c, bad ? "WRONG" : "");
      flips += t;
      if (report && bad && b == first) {
        std::snprintf(t, sizeof t, "%llu by row %d of [B%llu^T B%llu] at weight %d",
                      (unsigned long long)ev.cycle, ev.row, (unsigned long long)(s - 1),
                      (unsigned long long)s, before);
        std::string& w = wrong[{r, c}];
        if (w.empty()) w = std::string(" first ") + t;
        w = w.substr(0, w.find(" last ")) + " last " + t;
      }
      const bool crosses = (b == o.follow_block && r == o.follow_row) ||
                           (b + 1 == o.follow_block && c == o.follow_row);
      if (report && crosses && !followed)
        std::printf("%llu: bit B%llu(%d,%d) flipped%s by row %d of [B%llu^T B%llu]\n",
                    (unsigned long long)ev.cycle, (unsigned long long)b, r, c, bad ? " WRONG" : "",
                    ev.row, (unsigned long long)(s - 1), (unsigned long long)s);
    }
    if (followed) {
      static const char* kinds[] = {"applied", "not corrected", "stale", "retired", "left"};
      std::printf("%llu: own result (weight %d before, limit %d): %s%s\n", (unsigned long long)ev.cycle,
                  before, ev.limit, kinds[ev.kind], flips.c_str());
    }
  });

  for (uint64_t k = lock; k < total; ++k) {
    const uint64_t base = k * uint64_t(kBlockBits);
    window.marker(o.offset + Pacing::bit_cycle(base));
    for (int r = 0; r < kRows; ++r)
      window.row(o.offset + Pacing::bit_cycle(base + uint64_t(kRows) * (r + 1) - 1), rx[k].row(r));
  }
  window.run_until(o.offset + Pacing::bit_cycle((first + o.delivered) * uint64_t(kBlockBits)) +
                   wc.delay + 1000);

  std::string residual;
  for (const auto& d : window.take_delivered()) {
    const uint64_t k = lock + d.number;
    if (k >= first + o.delivered) continue;
    out.corr_ones += d.corr_ones;
    out.corr_zeros += d.corr_zeros;
    uint64_t bits = 0;
    for (int r = 0; r < kRows; ++r) {
      for (int c = 0; c < kRows; ++c) {
        if (d.bits.get(r, c) == tx.block(k).get(r, c)) continue;
        ++bits;
        char t[80];
        std::snprintf(t, sizeof t, " B%llu(%d,%d) received %d%s", (unsigned long long)k, r, c,
                      int(rx[k].get(r, c)), rx[k].get(r, c) != tx.block(k).get(r, c) ? " in error" : " good");
        residual += t;
      }
    }
    out.bad_blocks += bits != 0;
    out.bad_bits += bits;
    if (k == first) out.first_bits = bits;
  }
  for (const auto& l : window.stats().leaves)
    if (l.set > priming && l.set < priming + uint64_t(o.delivered)) out.nonzero += l.nonzero;
  if (!report) return out;

  const std::string budget = o.unlimited ? "unlimited" : std::to_string(floor_slots(o)) + " slot";
  std::printf("seed %llu, %.2e, %s budget%s, offset %llu: lock at block %llu, first delivered %llu\n"
              "injected %llu into %d delivered blocks, %llu received as 1\n"
              "CORR_ONES %llu CORR_ZEROS %llu NONZERO %llu, %llu blocks with %llu residual bits%s\n",
              (unsigned long long)o.seed, o.ber, budget.c_str(), o.skip_off ? ", skipping off" : "",
              (unsigned long long)o.offset, (unsigned long long)lock, (unsigned long long)first,
              (unsigned long long)out.injected, o.delivered, (unsigned long long)out.ones,
              (unsigned long long)out.corr_ones, (unsigned long long)out.corr_zeros,
              (unsigned long long)out.nonzero, (unsigned long long)out.bad_blocks,
              (unsigned long long)out.bad_bits, residual.c_str());
  std::printf("correct bits of B%llu flipped by a miscorrection (and undone unless residual above):\n",
              (unsigned long long)first);
  for (const auto& w : wrong) std::printf("  (%d,%d)%s\n", w.first.first, w.first.second, w.second.c_str());
  return out;
}

// the grid of the skip-off figure: fixed seeds and line phases at every grid value
struct Grid {
  double from = 0.0, to = 0.0, step = 0.0;
  uint64_t first_seed = 801, last_seed = 805;
  int phases = 39;
  uint64_t phase_step = 25;
  int jobs = 2;
  bool list = false;
};

int run_grid(const Code& code, const Options& o, const Grid& g) {
  std::vector<double> bers;
  for (int n = 0;; ++n) {
    const double p = g.from + n * g.step;
    if (p > g.to + g.step / 1000) break;
    bers.push_back(p);
  }
  const uint64_t seeds = g.last_seed - g.first_seed + 1;
  const size_t per_ber = size_t(seeds) * size_t(g.phases);
  std::vector<Outcome> outcomes(bers.size() * per_ber);
  std::vector<char> failed(outcomes.size(), 0);
  std::atomic<size_t> next{0};
  auto worker = [&]() {
    for (size_t n = next++; n < outcomes.size(); n = next++) {
      Options p = o;
      p.ber = bers[n / per_ber];
      p.seed = g.first_seed + (n % per_ber) / uint64_t(g.phases);
      p.offset = uint64_t(n % uint64_t(g.phases)) * g.phase_step;
      try {
        outcomes[n] = run(code, p, false);
      } catch (const std::exception&) {
        failed[n] = 1;
      }
    }
  };
  std::vector<std::thread> threads;
  for (int j = 0; j < g.jobs; ++j) threads.emplace_back(worker);
  for (auto& t : threads) t.join();

  std::printf("%s budget%s, %d delivered blocks, seeds %llu to %llu, %d phases %llu cycles apart\n",
              o.unlimited ? "unlimited" : (std::to_string(floor_slots(o)) + " slot").c_str(),
              o.skip_off ? ", skipping off" : "", o.delivered, (unsigned long long)g.first_seed,
              (unsigned long long)g.last_seed, g.phases, (unsigned long long)g.phase_step);
  std::printf("%-9s phases with residual errors per seed   blocks   bits\n", "BER");
  double recorded = 0.0;
  bool broken = false;
  for (size_t b = 0; b < bers.size(); ++b) {
    bool clean = true;
    uint64_t blocks = 0, bits = 0;
    std::string row;
    for (uint64_t s = 0; s < seeds; ++s) {
      int bad = 0;
      for (int f = 0; f < g.phases; ++f) {
        const size_t n = b * per_ber + size_t(s) * size_t(g.phases) + size_t(f);
        const Outcome& r = outcomes[n];
        const bool ok = !failed[n] && r.bad_bits == 0 && r.nonzero == 0 && r.corr_ones == r.ones &&
                        r.corr_ones + r.corr_zeros == r.injected;
        bad += !ok;
        blocks += r.bad_blocks;
        bits += r.bad_bits;
      }
      clean &= bad == 0;
      row += " " + std::to_string(bad);
    }
    std::printf("%-9.3e %-36s %6llu %6llu\n", bers[b], row.c_str(), (unsigned long long)blocks,
                (unsigned long long)bits);
    if (!clean) broken = true;
    if (clean && !broken) recorded = bers[b];
  }
  if (recorded > 0.0) std::printf("recorded BER %.3e\n", recorded);
  else std::printf("recorded BER none: the first grid value already has residual errors\n");
  for (size_t n = 0; g.list && n < outcomes.size(); ++n) {
    const Outcome& r = outcomes[n];
    std::printf("run %.3e seed %llu phase %llu: %llu blocks with %llu residual bits, NONZERO %llu%s\n",
                bers[n / per_ber], (unsigned long long)(g.first_seed + (n % per_ber) / uint64_t(g.phases)),
                (unsigned long long)(uint64_t(n % uint64_t(g.phases)) * g.phase_step),
                (unsigned long long)r.bad_blocks, (unsigned long long)r.bad_bits,
                (unsigned long long)r.nonzero, failed[n] ? ", no lock" : "");
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Options o;
  Grid grid;
  int from = 0, to = -1;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    const bool more = i + 1 < argc;
    if (a == "--seed" && more) o.seed = std::strtoull(argv[++i], nullptr, 0);
    else if (a == "--ber" && more) o.ber = std::atof(argv[++i]);
    else if (a == "--unlimited") o.unlimited = true;
    else if (a == "--skip-off") o.skip_off = true;
    else if (a == "--floor" && more) o.floor = std::atoi(argv[++i]);
    else if (a == "--offset" && more) o.offset = std::strtoull(argv[++i], nullptr, 0);
    else if (a == "--lock" && more) o.lock = std::atoll(argv[++i]);
    else if (a == "--blocks" && more) o.delivered = std::atoi(argv[++i]);
    else if (a == "--follow" && i + 2 < argc) o.follow_block = std::atoi(argv[++i]), o.follow_row = std::atoi(argv[++i]);
    else if (a == "--sweep" && i + 2 < argc) from = std::atoi(argv[++i]), to = std::atoi(argv[++i]);
    else if (a == "--expect-clean") o.expect_clean = true;
    else if (a == "--grid" && i + 3 < argc) {
      grid.from = std::atof(argv[++i]);
      grid.to = std::atof(argv[++i]);
      grid.step = std::atof(argv[++i]);
    } else if (a == "--seeds" && i + 2 < argc) {
      grid.first_seed = std::strtoull(argv[++i], nullptr, 0);
      grid.last_seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (a == "--phases" && i + 2 < argc) {
      grid.phases = std::atoi(argv[++i]);
      grid.phase_step = std::strtoull(argv[++i], nullptr, 0);
    } else if (a == "--jobs" && more) grid.jobs = std::atoi(argv[++i]);
    else if (a == "--list") grid.list = true;
    else {
      std::fprintf(stderr, "usage: kb_replay [--seed N] [--ber P] [--unlimited] [--skip-off] [--floor N] "
                           "[--offset C] [--lock K] "
                           "[--blocks N] [--follow BLOCK ROW] [--sweep FROM TO] [--expect-clean]\n"
                           "       [--grid FROM TO STEP] [--seeds FIRST LAST] [--phases N STEP] "
                           "[--jobs N] [--list]\n");
      return 2;
    }
  }
  Code code;
  if (grid.step > 0.0) {
    if (grid.last_seed < grid.first_seed || grid.phases < 1 || grid.jobs < 1) return 2;
    return run_grid(code, o, grid);
  }
  if (to < from) {
    Outcome r = run(code, o, true);
    const bool clean = r.bad_bits == 0 && r.nonzero == 0 && r.corr_ones == r.ones &&
                       r.corr_ones + r.corr_zeros == r.injected;
    if (o.expect_clean) std::printf("%s model delivers seed %llu clean\n", clean ? "PASS" : "FAIL",
                                    (unsigned long long)o.seed);
    return o.expect_clean && !clean ? 1 : 0;
  }
  int bad = 0;
  for (int s = from; s <= to; ++s) {
    Options p = o;
    p.seed = uint64_t(s);
    p.delivered = 1;
    Outcome r = run(code, p, false);
    bad += r.first_bits != 0;
    std::printf("seed %d: lock %llu, first delivered block %llu, %llu residual bits\n", s,
                (unsigned long long)r.lock, (unsigned long long)(r.lock + 2), (unsigned long long)r.first_bits);
  }
  std::printf("%d of %d seeds keep residual errors in the first delivered block\n", bad, to - from + 1);
  return 0;
}
