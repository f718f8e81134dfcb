#include <atomic>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <thread>
#include <vector>

#include "kb_link.h"
#include "kb_model.h"

using namespace kb;

namespace {

struct Options {
  double from = 3.0e-3;
  double to = 5.5e-3;
  double step = 0.25e-3;
  int seeds = 5;
  int jobs = 4;
  int delivered = 64;
  int lock = 2;
  int priming = 2;
  int latency = 24;
  bool unlimited = false;
  int study_seeds = 600;
  int skip_off_seeds = 200;
  double study_ber = 0.0;
  bool study = true;
};

struct Run {
  double ber = 0.0;
  uint64_t seed = 0;
  int priming = 2;
  // slots per interval with skipping off, 0 for skipping on with the option's budget
  int skip_off_budget = 0;
  int delivered = 0;
  int bad_blocks = 0;
  uint64_t residual = 0;
  uint64_t injected = 0;
  uint64_t issues = 0;
  bool first_bad = false;
  uint64_t failing = 0;
  double seconds = 0.0;
};

void usage() {
  std::fprintf(stderr,
               "usage: ber_sweep [--from P] [--to P] [--step P] [--seeds N] "
               "[--jobs N] [--blocks N] [--lock N] [--priming N] [--latency N] [--unlimited] "
               "[--study-seeds N] [--study-ber P] [--no-study] [--skip-off-seeds N]\n");
  std::exit(2);
}

Options parse(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    auto value = [&]() -> const char* {
      if (i + 1 >= argc) usage();
      return argv[++i];
    };
    if (a == "--from") o.from = std::atof(value());
    else if (a == "--to") o.to = std::atof(value());
    else if (a == "--step") o.step = std::atof(value());
    else if (a == "--seeds") o.seeds = std::atoi(value());
    else if (a == "--jobs") o.jobs = std::atoi(value());
    else if (a == "--blocks") o.delivered = std::atoi(value());
    else if (a == "--lock") o.lock = std::atoi(value());
    else if (a == "--priming") o.priming = std::atoi(value());
    else if (a == "--latency") o.latency = std::atoi(value());
    else if (a == "--unlimited") o.unlimited = true;
    else if (a == "--study-seeds") o.study_seeds = std::atoi(value());
    else if (a == "--study-ber") o.study_ber = std::atof(value());
    else if (a == "--no-study") o.study = false;
    else if (a == "--skip-off-seeds") o.skip_off_seeds = std::atoi(value());
    else usage();
  }
  if (o.step <= 0 || o.priming < 1 || o.latency < 1 || o.seeds < 1 || o.jobs < 1 || o.delivered < 1) usage();
  return o;
}

void run_all(const Code& code, const Options& o, std::vector<Run>* runs) {
  std::atomic<size_t> next{0};
  auto worker = [&]() {
    for (size_t n = next++; n < runs->size(); n = next++) {
      Run& run = (*runs)[n];
      auto start = std::chrono::steady_clock::now();
      LinkConfig c;
      c.crossover = run.ber;
      c.channel_seed = run.seed;
      c.data_seed = 0x4B420000ull + run.seed;
      c.lock = o.lock;
      c.delivered = run.delivered;
      c.window.priming = run.priming;
      c.window.floor_only = !o.unlimited;
      if (run.skip_off_budget != 0) {
        c.window.skip_off = true;
        c.window.floor_only = run.skip_off_budget > 0;
        if (run.skip_off_budget > 0) c.window.floor = run.skip_off_budget;
      }
      c.window.decode_latency = o.latency;
      LinkResult r = run_link(code, c);
      for (const auto& b : r.blocks) {
        run.bad_blocks += b.residual_info != 0;
        if (b.residual_info && b.number < 64) run.failing |= uint64_t(1) << b.number;
        run.residual += b.residual_info;
        run.injected += b.injected;
      }
      run.first_bad = r.blocks.front().residual_info != 0;
      run.issues = r.stats.issues;
      run.seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    }
  };
  std::vector<std::thread> threads;
  for (int j = 0; j < o.jobs; ++j) threads.emplace_back(worker);
  for (auto& t : threads) t.join();
}

}  // namespace

int main(int argc, char** argv) {
  Options o = parse(argc, argv);
  Code code;
  auto start = std::chrono::steady_clock::now();

  std::vector<double> grid;
  for (int n = 0;; ++n) {
    double p = o.from + n * o.step;
    if (p > o.to + o.step / 1000) break;
    grid.push_back(p);
  }

  std::vector<Run> runs;
  for (double p : grid) {
    for (int s = 1; s <= o.seeds; ++s) {
      Run run;
      run.ber = p;
      run.seed = uint64_t(s);
      run.priming = o.priming;
      run.delivered = o.delivered;
      runs.push_back(run);
    }
  }
  run_all(code, o, &runs);

  std::printf("%s budget, %d priming + %d delivered blocks, lock at block %d, "
              "decode latency %d\n",
              o.unlimited ? "unlimited" : "floor-only", o.priming, o.delivered, o.lock,
              o.latency);
  std::printf("blocks with residual errors per seed\n");
  std::printf("%-9s", "BER");
  for (int s = 1; s <= o.seeds; ++s) std::printf(" seed%-3d", s);
  std::printf(" %10s %12s %8s  %s\n", "residual", "input errors", "run s",
              "failing blocks");

  double recorded = 0.0;
  bool broken = false;
  for (size_t g = 0; g < grid.size(); ++g) {
    bool clean = true;
    uint64_t residual = 0, injected = 0, failing = 0;
    double seconds = 0.0;
    std::printf("%-9.3e", grid[g]);
    for (int s = 0; s < o.seeds; ++s) {
      const Run& run = runs[g * o.seeds + s];
      std::printf(" %-7d", run.bad_blocks);
      clean &= run.bad_blocks == 0;
      residual += run.residual;
      injected += run.injected;
      seconds = std::max(seconds, run.seconds);
      failing |= run.failing;
    }
    std::string list;
    int listed = 0;
    for (int b = 0; b < 64 && listed < 6; ++b) {
      if (!((failing >> b) & 1)) continue;
      list += (listed ? "," : "") + std::to_string(b);
      ++listed;
    }
    if (listed == 6) list += ",...";
    std::printf(" %10llu %12llu %8.1f  %s\n", (unsigned long long)residual,
                (unsigned long long)injected, seconds, list.empty() ? "-" : list.c_str());
    if (!clean) broken = true;
    if (clean && !broken) recorded = grid[g];
  }
  if (recorded > 0.0) {
    std::printf("recorded BER %.3e\n", recorded);
  } else {
    std::printf("recorded BER none: the first grid value already has residual errors\n");
  }

  if (o.study) {
    double p = o.study_ber > 0.0 ? o.study_ber : recorded;
    if (p > 0.0) {
      std::vector<Run> study;
      for (int priming = 1; priming <= 3; ++priming) {
        for (int s = 0; s < o.study_seeds; ++s) {
          Run run;
          run.ber = p;
          run.seed = 101 + uint64_t(s);
          run.priming = priming;
          run.delivered = 1;
          study.push_back(run);
        }
      }
      run_all(code, o, &study);
      for (int priming = 1; priming <= 3; ++priming) {
        int bad = 0;
        uint64_t residual = 0;
        for (const auto& run : study) {
          if (run.priming != priming) continue;
          bad += run.first_bad;
          residual += run.residual;
        }
        std::printf("first delivered block at %.3e, %d priming block%s: %d of %d seeds with "
                    "residual errors (%llu bits)\n",
                    p, priming, priming > 1 ? "s" : "", bad, o.study_seeds,
                    (unsigned long long)residual);
      }
    }
  }

  // the first delivered block with skipping off, at the slots a carrier gets beside others
  if (o.study && o.skip_off_seeds > 0) {
    double p = o.study_ber > 0.0 ? o.study_ber : recorded;
    const int budgets[] = {2550, 3900, 4232, 5200, -1};
    if (p > 0.0) {
      std::vector<Run> study;
      for (int budget : budgets) {
        for (int s = 0; s < o.skip_off_seeds; ++s) {
          Run run;
          run.ber = p;
          run.seed = 101 + uint64_t(s);
          run.priming = 3;
          run.skip_off_budget = budget;
          run.delivered = 1;
          study.push_back(run);
        }
      }
      run_all(code, o, &study);
      for (int budget : budgets) {
        int bad = 0;
        uint64_t residual = 0;
        for (const auto& run : study) {
          if (run.skip_off_budget != budget) continue;
          bad += run.first_bad;
          residual += run.residual;
        }
        std::string slots = budget > 0 ? std::to_string(budget) + " slots" : "unlimited slots";
        std::printf("first delivered block at %.3e, 3 priming blocks, skipping off, %s per "
                    "interval: %d of %d seeds with residual errors (%llu bits)\n",
                    p, slots.c_str(), bad, o.skip_off_seeds, (unsigned long long)residual);
      }
    }
  }

  double total =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("wall time %.1f s on %d jobs\n", total, o.jobs);
  return 0;
}
