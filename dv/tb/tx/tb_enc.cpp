#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vkb_enc.h"
#include "kb_model.h"
#include "tx_bench.h"
#include "verilated.h"

#ifndef TB_ROWS
#error "TB_ROWS must match the ROWS parameter of the build"
#endif

namespace {

using tx::kResetCycles;

constexpr int kRows = TB_ROWS;
constexpr int kInfo = kRows - kb::kParity;
constexpr uint64_t kBlockBits = uint64_t(kRows) * kRows;
constexpr int kLineWidth = kb::kLineWidth;
constexpr uint64_t kLineDelay = 10 + (uint64_t(kLineWidth) * kb::kPaceLong + kBlockBits - 1) / kBlockBits;

uint64_t block_start(uint64_t k) { return uint64_t(kb::kPaceLong) * k - k / kb::kPacePeriod; }

// the model pacing at this block size
uint64_t word_cycle(uint64_t w) {
  uint64_t x = w * kLineWidth;
  uint64_t k = x / kBlockBits;
  uint64_t o = x % kBlockBits;
  uint64_t len = (k % kb::kPacePeriod == kb::kPacePeriod - 1) ? kb::kPaceShort : kb::kPaceLong;
  return block_start(k) + (o * len + kBlockBits - 1) / kBlockBits;
}

template <std::size_t N>
void put_row(VlWide<N>& port, const uint64_t* words) {
  for (std::size_t i = 0; i < N; ++i) port[i] = 0;
  for (int b = 0; b < kInfo; ++b) {
    if ((words[b >> 6] >> (b & 63)) & 1) port[b >> 5] |= 1u << (b & 31);
  }
}

void put_row(uint64_t& port, const uint64_t* words) {
  port = words[0] & ((kInfo >= 64) ? ~uint64_t(0) : ((uint64_t(1) << kInfo) - 1));
}

void put_row(uint32_t& port, const uint64_t* words) {
  port = uint32_t(words[0] & ((kInfo >= 32) ? 0xFFFFFFFFu : ((1u << kInfo) - 1)));
}

struct LineWord {
  uint64_t cycle;
  std::vector<uint8_t> bits;
};

// rows straight into kb_enc, compared with the model encoder at this size;
// tight holds the last row of each block until the next block starts, so
// that row 0 follows it by the smallest gap allowed
bool run(int blocks, uint64_t seed, bool tight) {
  int errors = 0;
  auto fail = [&](const char* text, uint64_t a, uint64_t b) {
    if (errors++ < 10) printf("  [enc%d] FAIL %s (%" PRIu64 ", %" PRIu64 ")\n", kRows, text, a, b);
  };

  kb::Code code(kRows);
  kb::StaircaseEncoder encoder(code);
  std::mt19937_64 rng(seed);
  std::vector<kb::Block> sent;
  for (int i = 0; i < blocks + 2; ++i) {
    kb::Block block(kRows);
    for (int r = 0; r < kRows; ++r) {
      for (int c = 0; c < kInfo; ++c) block.set(r, c, rng() & 1);
    }
    sent.push_back(block);
  }
  std::vector<kb::Block> expected(sent.begin(), sent.begin() + blocks);
  for (auto& block : expected) encoder.encode(&block);

  std::unique_ptr<VerilatedContext> context = tx::new_context(seed);
  std::unique_ptr<Vkb_enc> top(new Vkb_enc(context.get()));

  const uint64_t first_start = 10;
  std::vector<LineWord> line;
  tx::RowSource source(kRows, sent.size(), first_start, block_start, tight);
  uint64_t run_until = first_start + block_start(blocks) + 2 * kLineDelay;
  top->clk = 0;
  for (uint64_t cycle = 0; cycle < run_until; ++cycle) {
    top->rst_n = cycle >= kResetCycles;
    top->tx_enable = 1;
    top->tx_block_start = source.start(cycle);
    bool send = source.send(cycle);
    top->info_valid = send;
    if (send) {
      put_row(top->info_data, sent[source.block()].row(source.row()));
      top->info_row = source.row();
    }
    top->eval();
    source.update(cycle, top->rst_n && top->info_credit, send);
    if (top->m_line_valid) {
      LineWord word{cycle, std::vector<uint8_t>(kLineWidth)};
      for (int b = 0; b < kLineWidth; ++b) word.bits[b] = (top->m_line_data[b >> 5] >> (b & 31)) & 1;
      line.push_back(word);
    }
    top->clk = 1;
    top->eval();
    top->clk = 0;
  }
  top->final();

  for (size_t w = 0; w < line.size(); ++w) {
    uint64_t cycle = first_start + kLineDelay + word_cycle(w);
    if (line[w].cycle != cycle) {
      fail("line word cycle", line[w].cycle, cycle);
      break;
    }
  }
  uint64_t wrong = 0;
  uint64_t bits = std::min<uint64_t>(line.size() * kLineWidth, blocks * kBlockBits);
  for (uint64_t i = 0; i < bits; ++i) {
    uint64_t o = i % kBlockBits;
    bool bit = line[i / kLineWidth].bits[i % kLineWidth];
    if (bit != expected[i / kBlockBits].get(int(o / kRows), int(o % kRows))) ++wrong;
  }
  if (wrong) fail("line bits differ from the model encoder", wrong, bits);
  if (bits < blocks * kBlockBits) fail("blocks on the line", bits / kBlockBits, blocks);
  if (context->errorCount()) fail("assertion failures", context->errorCount(), 0);

  printf("enc%-6d %s: %d blocks against the model encoder, %zu line words%s\n", kRows,
         errors ? "FAIL" : "pass", blocks, line.size(), tight ? ", tight block gaps" : "");
  return errors == 0;
}

}  // namespace

int main() {
  int passed = 0;
  int failed = 0;
  (run(12, 31, false) ? passed : failed)++;
  (run(12, 32, true) ? passed : failed)++;
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
