#include <algorithm>
#include <cstdarg>
#include <cstdlib>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "kb_link.h"
#include "kb_model.h"

using namespace kb;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
    std::printf("PASS %s\n", name.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ",
                detail.c_str());
  }
}

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

std::vector<std::string> data_lines(const std::string& path, bool* found) {
  std::ifstream in(path);
  *found = bool(in);
  std::vector<std::string> lines;
  std::string line;
  while (std::getline(in, line)) {
    size_t start = line.find_first_not_of(" \t\r");
    if (start == std::string::npos || line[start] == '#') continue;
    lines.push_back(line.substr(start));
  }
  return lines;
}

int hex_digit(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

std::vector<uint8_t> random_pattern(std::mt19937_64& rng, int length, int weight,
                                    std::vector<int>* positions) {
  std::vector<uint8_t> bits(length, 0);
  positions->clear();
  while (int(positions->size()) < weight) {
    int j = int(rng() % length);
    if (bits[j]) continue;
    bits[j] = 1;
    positions->push_back(j);
  }
  std::sort(positions->begin(), positions->end());
  return bits;
}

// code

void test_generator(const Code& code) {
  uint64_t g = code.generator();
  int parity = __builtin_popcountll(g) & 1;
  check(code.generator_degree() == 32 && (g & 1) && parity == 0,
        "generator degree 32 with even weight",
        format("g = %llx", (unsigned long long)g));

  bool ok = true;
  const Gf& gf = code.gf();
  for (int j = 0; j < 1024; ++j) {
    uint32_t h = code.h(j);
    ok &= (h & 0x3FF) == uint32_t(gf.exp(j));
    ok &= ((h >> 10) & 0x3FF) == uint32_t(gf.exp(3 * j));
    ok &= ((h >> 20) & 0x3FF) == uint32_t(gf.exp(5 * j));
    ok &= ((h >> 30) & 3) == ((j & 1) ? 2u : 1u);
  }
  ok &= gf.exp(10) == 0x009;
  check(ok, "h(j) layout and alpha^10 = alpha^3 + 1");
}

void test_encoder_random(const Code& code) {
  std::mt19937_64 rng(11);
  bool ok = true;
  for (int n = 0; n < 300 && ok; ++n) {
    std::vector<uint8_t> bits(code.length(), 0);
    for (int j = kParity; j < code.length(); ++j) bits[j] = rng() & 1;
    uint32_t p = code.parity(bits);
    for (int b = 0; b < kParity; ++b) bits[b] = (p >> b) & 1;
    ok &= code.syndrome(bits) == 0;
  }
  check(ok, "encoded random rows have zero syndrome");
}

void test_enc_vectors(const Code& code, const std::string& dir) {
  bool found;
  auto lines = data_lines(dir + "/enc_vectors.txt", &found);
  if (!found || lines.empty()) {
    check(false, "enc_vectors.txt", "file missing or empty");
    return;
  }

  std::ifstream header(dir + "/enc_vectors.txt");
  std::string line;
  bool generator_seen = false;
  while (std::getline(header, line) && !line.empty() && line[0] == '#') {
    size_t at = line.find("g(x) = ");
    if (at == std::string::npos) continue;
    generator_seen = true;
    uint64_t g = std::stoull(line.substr(at + 7), nullptr, 16);
    check(g == code.generator(), "enc_vectors.txt generator",
          format("file %llx, model %llx", (unsigned long long)g,
                 (unsigned long long)code.generator()));
  }
  if (!generator_seen) check(false, "enc_vectors.txt generator", "no g(x) line in the header");
  int bad = 0;
  int count = 0;
  std::string first_bad;
  for (const auto& line : lines) {
    std::istringstream in(line);
    std::string message, parity;
    in >> message >> parity;
    std::vector<uint8_t> bits(code.length(), 0);
    // most significant digit holds position 1019
    int j = kParity + 4 * int(message.size()) - 1;
    bool parsed = !message.empty() && !parity.empty();
    for (char c : message) {
      int v = hex_digit(c);
      if (v < 0) parsed = false;
      for (int b = 3; b >= 0; --b, --j) {
        if (j >= code.length()) {
          if ((v >> b) & 1) parsed = false;
          continue;
        }
        if (j >= kParity) bits[j] = (v >> b) & 1;
      }
    }
    uint32_t expect = uint32_t(std::stoul(parity, nullptr, 16));
    ++count;
    if (!parsed || code.parity(bits) != expect) {
      if (!bad) first_bad = line.substr(0, 80);
      ++bad;
    }
  }
  check(bad == 0, format("enc_vectors.txt (%d vectors)", count),
        format("%d mismatches, first: %s", bad, first_bad.c_str()));
}

void test_bch_vectors(const Code& code, const std::string& dir) {
  bool found;
  auto lines = data_lines(dir + "/bch_vectors.txt", &found);
  if (!found || lines.empty()) {
    check(false, "bch_vectors.txt", "file missing or empty");
    return;
  }
  int bad = 0;
  int count = 0;
  std::string first_bad;
  for (const auto& line : lines) {
    std::istringstream in(line);
    std::string syndrome;
    int limit = 0, status = -1, n = 0;
    in >> syndrome >> limit >> status >> n;
    std::array<int, 3> pos{{0, 0, 0}};
    for (int i = 0; i < 3; ++i) in >> pos[i];
    ++count;
    if (!in) {
      if (!bad) first_bad = "unparsed: " + line.substr(0, 80);
      ++bad;
      continue;
    }
    uint32_t s = uint32_t(std::stoul(syndrome, nullptr, 16));
    Decode d = code.decode(s, limit);
    bool ok = d.status == status;
    if (ok && status == Decode::kCorrected) {
      ok = d.count == n;
      for (int i = 0; i < n && ok; ++i) ok = d.pos[i] == pos[i];
    }
    if (!ok) {
      if (!bad) {
        first_bad = format("%s -> status %d count %d pos %d %d %d", line.c_str(),
                           d.status, d.count, d.pos[0], d.pos[1], d.pos[2]);
      }
      ++bad;
    }
  }
  check(bad == 0, format("bch_vectors.txt (%d vectors)", count),
        format("%d mismatches, first: %s", bad, first_bad.c_str()));
}

void test_decoder_random(const Code& code, const std::string& name) {
  std::mt19937_64 rng(code.rows());
  std::vector<int> pos;
  int bad_decode = 0;
  int bad_search = 0;
  int corrected_four = 0;
  for (int n = 0; n < 6000; ++n) {
    int weight = n % 6;
    auto bits = random_pattern(rng, code.length(), weight, &pos);
    uint32_t s = code.syndrome(bits);
    Decode d = code.decode(s, code.length());
    if (weight <= 3) {
      bool ok = weight == 0 ? d.status == Decode::kClean
                            : d.status == Decode::kCorrected && d.count == weight;
      for (int i = 0; ok && i < weight; ++i) ok = d.pos[i] == pos[i];
      bad_decode += !ok;
    }
    if (weight == 4) corrected_four += d.status != Decode::kRejected;

    int limit = int(rng() % (code.length() + 8));
    uint32_t probe = (n & 1) ? s : uint32_t(rng());
    Decode a = code.decode(probe, limit);
    Decode b = code.decode_search(probe, limit);
    bool same = a.status == b.status && a.count == b.count;
    for (int i = 0; same && i < a.count; ++i) same = a.pos[i] == b.pos[i];
    bad_search += !same;
  }
  check(bad_decode == 0 && corrected_four == 0,
        name + ": weight 0 to 3 decode to the pattern, weight 4 rejected",
        format("%d wrong, %d weight-4 not rejected", bad_decode, corrected_four));
  check(bad_search == 0, name + ": closed form agrees with root search",
        format("%d disagreements", bad_search));
}

void test_reduced(const std::string& name, int rows) {
  Code code(rows);
  test_decoder_random(code, name);
  std::mt19937_64 rng(rows + 1);
  bool ok = true;
  for (int n = 0; n < 200; ++n) {
    if (code.length() > kParity) {
      std::vector<uint8_t> bits(code.length(), 0);
      for (int j = kParity; j < code.length(); ++j) bits[j] = rng() & 1;
      uint32_t p = code.parity(bits);
      for (int b = 0; b < kParity; ++b) bits[b] = (p >> b) & 1;
      ok &= code.syndrome(bits) == 0;
    }
    int j = code.length() + int(rng() % (1023 - code.length()));
    ok &= code.decode(code.h(j), 2048).status == Decode::kRejected;
  }
  check(ok, name + ": codewords and shortened positions");
}

// frame and line

void test_scrambler() {
  const auto& s = scrambler_sequence();
  bool ok = s.size() == size_t(kPayloadBits);
  for (int n = 0; n < 28; ++n) ok &= s[n] == 0;
  ok &= s[28] == 1 && s[29] == 1 && s[30] == 1 && s[31] == 0;
  int ones = 0;
  for (uint8_t v : s) ones += v;
  ok &= std::abs(ones - kPayloadBits / 2) < 2000;
  check(ok, "scrambler sequence start and balance");
}

void test_transmitter(const Code& code) {
  Transmitter tx(code);
  std::mt19937_64 rng(5);
  std::vector<std::vector<Word256>> sent;
  for (int k = 0; k < 4; ++k) {
    std::vector<Word256> words(kClientWords);
    for (auto& w : words) {
      for (auto& v : w.w) v = rng();
    }
    sent.push_back(words);
    tx.send(words, k == 2);
  }

  bool frame = true;
  for (int k = 0; k < 4; ++k) {
    const Block& b = tx.block(k);
    for (int c = 0; c < kMarkerWidth; ++c) frame &= b.get(0, c) == ((kMarker >> c) & 1);
    uint32_t header = block_header(b);
    frame &= header == (uint32_t(k) | (k == 2 ? 1u << kJustifyBit : 0u));
    auto words = block_client_words(b);
    auto expect = sent[k];
    if (k == 2) expect.pop_back();
    frame &= words == expect;
  }
  check(frame, "frame marker, header, justification and payload round trip");

  bool codewords = true;
  Block zero(kRows);
  for (int k = 0; k < 4 && codewords; ++k) {
    const Block& left = k ? tx.block(k - 1) : zero;
    const Block& right = tx.block(k);
    for (int r = 0; r < kRows; ++r) {
      std::vector<uint8_t> bits(code.length(), 0);
      for (int R = 0; R < kRows; ++R) bits[2 * kRows - 1 - R] = left.get(R, r);
      for (int c = 0; c < kRows; ++c) bits[kRows - 1 - c] = right.get(r, c);
      codewords &= code.syndrome(bits) == 0;
    }
  }
  check(codewords, "every row of [B(i-1)^T B(i)] is a codeword, B(-1) zero");

  bool line = tx.line_words() == 4ull * kBlockBits / kLineWidth;
  Word320 first = tx.line_word(0);
  for (int b = 0; b < kMarkerWidth; ++b) line &= first.bit(b) == ((kMarker >> b) & 1);
  for (uint64_t w : {1ull, 812ull, 813ull, 3250ull}) {
    Word320 word = tx.line_word(w);
    for (int b = 0; b < kLineWidth; ++b) line &= word.bit(b) == tx.stream_bit(w * kLineWidth + b);
  }
  uint64_t second = uint64_t(kBlockBits) / kLineWidth;
  int offset = kBlockBits % kLineWidth;
  Word320 word = tx.line_word(second);
  for (int b = 0; b < kMarkerWidth; ++b) line &= word.bit(offset + b) == ((kMarker >> b) & 1);
  check(line, "line words carry the stream from bit 0 of the first marker");
}

void test_pacing() {
  bool ok = true;
  const uint64_t lengths[] = {975, 975, 975, 975, 974};
  for (uint64_t k = 0; k < 20; ++k) {
    ok &= Pacing::block_start(k + 1) - Pacing::block_start(k) == lengths[k % 5];
  }
  for (uint64_t w = 1; w < 40000; ++w) ok &= Pacing::word_cycle(w) > Pacing::word_cycle(w - 1);
  for (uint64_t k = 0; k < 40; ++k) {
    uint64_t t = Pacing::bit_cycle(k * kBlockBits);
    ok &= t <= Pacing::block_start(k) && t + 1 >= Pacing::block_start(k);
  }
  uint64_t words = 0;
  for (uint64_t w = 0; Pacing::word_cycle(w) < Pacing::block_start(5); ++w) ++words;
  ok &= words == 5ull * kBlockBits / kLineWidth || words == 5ull * kBlockBits / kLineWidth + 1;
  check(ok, "pacing 975/974 and one word per cycle at most");
}

// window

WindowConfig small_config() {
  WindowConfig w;
  w.check_invariants = true;
  return w;
}

std::string block_summary(const LinkResult& r) {
  std::string s;
  for (const auto& b : r.blocks) {
    s += format(" [%llu: in %llu res %llu c1 %llu c0 %llu]",
                (unsigned long long)b.number, (unsigned long long)b.injected,
                (unsigned long long)b.residual_info, (unsigned long long)b.corr_ones,
                (unsigned long long)b.corr_zeros);
  }
  return s;
}

// first client word of a block: the row that ends it, counted bit by bit at every size that
// gives whole client words, and the latencies of Retirement
void test_first_word() {
  bool rows_ok = true;
  for (int rows = kParity + kOverhead + 1; rows <= kRows; ++rows) {
    if ((rows * (rows - kParity) - kOverhead) % kClientWidth != 0) continue;
    int row = 0;
    int bits = rows - kParity - kOverhead;
    while (bits < kClientWidth) {
      bits += rows - kParity;
      ++row;
    }
    rows_ok &= first_word_row(rows) == row;
  }
  const int sizes[] = {510, 354, 126};
  const uint64_t expected[] = {5860, 5861, 5865};
  std::string seen;
  bool latency_ok = true;
  for (int i = 0; i < 3; ++i) {
    WindowConfig w;
    w.rows = sizes[i];
    uint64_t latency = first_word_latency(w);
    latency_ok &= latency == expected[i];
    seen += format("%s%d rows %llu", i ? ", " : "", sizes[i], (unsigned long long)latency);
  }
  check(rows_ok && latency_ok, "first client word row and latency at 510, 354 and 126 rows", seen);
}

void test_clean(const Code& code) {
  LinkConfig c;
  c.window = small_config();
  c.lock = 1;
  c.delivered = 6;
  c.justify = [](uint64_t k) { return k == 4; };
  LinkResult r = run_link(code, c);
  bool ok = r.clean() && r.stats.issues == 0 && r.stats.flips == 0 &&
            r.stats.nonzero == 0 && r.stats.corr_ones + r.stats.corr_zeros == 0 &&
            r.stats.priming == uint64_t(c.window.priming) && r.stats.delivered >= 6 &&
            r.stats.invariant_errors == 0 && r.stats.rate_alarms == 0 &&
            r.stats.late_rows == 0;
  for (const auto& b : r.blocks) ok &= b.words_match;
  check(ok, "clean line: no decode, no flip, client words match",
        format("issues %llu flips %llu nonzero %llu", (unsigned long long)r.stats.issues,
               (unsigned long long)r.stats.flips, (unsigned long long)r.stats.nonzero));
}

void test_stall(const Code& code) {
  // rows a..d of set i+1, columns e, f of B(i) and g, h of B(i+1)
  const uint64_t lock = 1;
  const uint64_t i = 4;
  const int rows[4] = {100, 117, 300, 455};
  const int left[2] = {40, 201};
  const int right[2] = {250, 389};
  LinkConfig c;
  c.window = small_config();
  c.lock = lock;
  c.delivered = 6;
  c.inject = [&](uint64_t k, Block* b) {
    for (int r : rows) {
      if (k == lock + i) {
        for (int e : left) b->flip(e, r);
      }
      if (k == lock + i + 1) {
        for (int g : right) b->flip(r, g);
      }
    }
  };
  LinkResult r = run_link(code, c);

  bool ok = r.stats.nonzero == 8 && r.stats.flips == 0 && r.stats.corrected == 0 &&
            r.stats.invariant_errors == 0;
  uint64_t residual = 0;
  for (const auto& b : r.blocks) {
    residual += b.residual_info;
    ok &= b.corr_ones + b.corr_zeros == 0;
    if (b.number == i || b.number == i + 1) ok &= b.residual_info == 8;
  }
  ok &= residual == 16;
  int nonzero_sets = 0;
  for (const auto& leave : r.stats.leaves) {
    if (leave.nonzero) {
      ++nonzero_sets;
      int expect = leave.set == i + 1 ? 4 : 2;
      ok &= (leave.set >= i && leave.set <= i + 2) && leave.nonzero == expect;
    }
  }
  ok &= nonzero_sets == 3;
  ok &= r.stats.issues <= 16;
  check(ok, "4x4 stall stays, 8 codewords leave nonzero, no repeated decode",
        format("nonzero %llu flips %llu issues %llu residual %llu",
               (unsigned long long)r.stats.nonzero, (unsigned long long)r.stats.flips,
               (unsigned long long)r.stats.issues, (unsigned long long)residual));
}

void test_single_block(const Code& code) {
  const uint64_t lock = 2;
  const uint64_t i = 4;
  std::mt19937_64 rng(77);
  std::vector<int> row_count(kRows, 0), column_count(kRows, 0);
  std::vector<std::pair<int, int>> errors;
  for (int n = 0; n < 20000 && errors.size() < 700; ++n) {
    int r = int(rng() % kRows);
    int col = int(rng() % kRows);
    if (row_count[r] >= 3 || column_count[col] >= 3) continue;
    bool seen = false;
    for (auto& e : errors) seen |= e.first == r && e.second == col;
    if (seen) continue;
    ++row_count[r];
    ++column_count[col];
    errors.emplace_back(r, col);
  }
  LinkConfig c;
  c.window = small_config();
  c.lock = lock;
  c.delivered = 6;
  c.inject = [&](uint64_t k, Block* b) {
    if (k != lock + i) return;
    for (auto& e : errors) b->flip(e.first, e.second);
  };
  LinkResult r = run_link(code, c);
  bool ok = r.clean() && r.stats.nonzero == 0 && r.stats.invariant_errors == 0 &&
            r.stats.flips == errors.size();
  for (const auto& b : r.blocks) {
    ok &= b.corr_ones == b.ones_in_error && b.corr_zeros == b.zeros_in_error;
    ok &= b.nonzero_leaving == 0;
  }
  check(ok, format("%zu errors, at most 3 per codeword in one block, all corrected",
                   errors.size()),
        block_summary(r));
}

// one error in row r, column 100 of block 0 after lock, decoded with the given latency
struct GuardRun {
  uint64_t validated = 0;
  bool applied = false;
  bool retired = false;
  uint64_t flips = 0;
};

GuardRun guard_run(const Code& code, int row, int latency) {
  WindowConfig w = small_config();
  w.decode_latency = latency;
  Window window(code, w);
  GuardRun out;
  window.set_trace([&](const TraceEvent& e) {
    if (e.set != 1 || e.row != 100 || out.validated) return;
    if (e.kind != TraceEvent::kApplied && e.kind != TraceEvent::kRetired) return;
    out.validated = e.cycle;
    out.applied = e.kind == TraceEvent::kApplied;
    out.retired = e.kind == TraceEvent::kRetired;
  });
  Block zero(kRows);
  Block first(kRows);
  first.flip(row, 100);
  for (uint64_t k = 0; k < 8; ++k) {
    uint64_t base = (k + 1) * uint64_t(kBlockBits);
    window.marker(Pacing::bit_cycle(base));
    for (int r = 0; r < kRows; ++r) {
      window.row(Pacing::bit_cycle(base + uint64_t(kRows) * (r + 1) - 1),
                 (k == 0 ? first : zero).row(r));
    }
  }
  uint64_t read_end = Pacing::bit_cycle(uint64_t(kBlockBits)) + w.delay +
                      uint64_t(w.retire_num) * (kRows - 1) / w.retire_den + w.k_read;
  window.run_until(read_end + 8);
  out.flips = window.stats().flips;
  return out;
}

void test_guard(const Code& code) {
  // a row is retired from guard cycles before its read, and a result is judged against the
  // window of the cycle before: one validated guard cycles before the read is applied, one
  // validated a cycle later is held
  const WindowConfig w = small_config();
  const uint64_t marker = Pacing::bit_cycle(uint64_t(kBlockBits));
  for (int row : {0, 5, 40}) {
    GuardRun probe = guard_run(code, row, w.decode_latency);
    uint64_t issue = probe.validated - w.decode_latency;
    uint64_t read = marker + w.delay + uint64_t(w.retire_num) * row / w.retire_den + w.k_read;
    int latency = int(read - w.guard - issue);
    GuardRun before = guard_run(code, row, latency);
    GuardRun at = guard_run(code, row, latency + 1);
    bool ok = probe.applied && probe.flips == 1 && before.applied && before.flips == 1 &&
              before.validated + w.guard == read && at.retired && at.flips == 0 &&
              at.validated + w.guard == read + 1;
    check(ok,
          format("error in row %d of block 0 is corrected when validated %d cycles before its "
                 "read, then held by the guard",
                 row, w.guard),
          format("read %llu, validated %llu and %llu, flips %llu and %llu",
                 (unsigned long long)read, (unsigned long long)before.validated,
                 (unsigned long long)at.validated, (unsigned long long)before.flips,
                 (unsigned long long)at.flips));
  }
}

// one error in row 300, column 50 of block 4, decoded by row 300 of set 4 with the given
// latency; set 4 leaves when set 9 becomes active
struct LeaveRun {
  uint64_t validated = 0;
  uint64_t leave = 0;
  TraceEvent::Kind kind = TraceEvent::kLeft;
  uint64_t flips = 0;
  uint64_t invariant_errors = 0;
  bool corrected = false;
};

LeaveRun leave_run(const Code& code, int latency) {
  WindowConfig w = small_config();
  w.decode_latency = latency;
  Window window(code, w);
  LeaveRun out;
  window.set_trace([&](const TraceEvent& e) {
    if (e.kind == TraceEvent::kActivate) {
      if (e.set == 9) out.leave = e.cycle;
      return;
    }
    if (e.set != 4 || e.row != 300 || out.validated) return;
    out.validated = e.cycle;
    out.kind = e.kind;
  });
  Block zero(kRows);
  Block error(kRows);
  error.flip(300, 50);
  for (uint64_t k = 0; k < 12; ++k) {
    uint64_t base = (k + 1) * uint64_t(kBlockBits);
    window.marker(Pacing::bit_cycle(base));
    for (int r = 0; r < kRows; ++r) {
      window.row(Pacing::bit_cycle(base + uint64_t(kRows) * (r + 1) - 1),
                 (k == 4 ? error : zero).row(r));
    }
  }
  uint64_t read_end = Pacing::bit_cycle(5 * uint64_t(kBlockBits)) + w.delay +
                      uint64_t(w.retire_num) * (kRows - 1) / w.retire_den + w.k_read;
  window.run_until(read_end + 8);
  for (const auto& d : window.take_delivered()) {
    if (d.number == 4) out.corrected = d.corr_ones + d.corr_zeros == 1 && !d.bits.get(300, 50);
  }
  out.flips = window.stats().flips;
  out.invariant_errors = window.stats().invariant_errors;
  return out;
}

void test_leave(const Code& code) {
  // a result judged in the cycle its set leaves meets the window of the cycle before and is
  // applied, and its own delta must not reach the set that forms in its slot; one judged a
  // cycle later is discarded
  const WindowConfig w = small_config();
  LeaveRun probe = leave_run(code, w.decode_latency);
  uint64_t issue = probe.validated - w.decode_latency;
  int latency = int(probe.leave - issue);
  LeaveRun before = leave_run(code, latency - 1);
  LeaveRun at = leave_run(code, latency);
  LeaveRun after = leave_run(code, latency + 1);
  bool ok = probe.kind == TraceEvent::kApplied && before.kind == TraceEvent::kApplied &&
            before.validated + 1 == before.leave && before.corrected && before.flips == 1 &&
            at.kind == TraceEvent::kApplied && at.validated == at.leave && at.corrected &&
            at.flips == 1 && after.kind == TraceEvent::kLeft &&
            after.validated == after.leave + 1 && before.invariant_errors == 0 &&
            at.invariant_errors == 0 && after.invariant_errors == 0;
  check(ok,
        "a result judged in the cycle its set leaves is applied, one judged a cycle later is "
        "discarded, and the forming set's syndromes stay H times its bits",
        format("leave %llu, validated %llu, %llu and %llu, flips %llu, %llu and %llu",
               (unsigned long long)at.leave, (unsigned long long)before.validated,
               (unsigned long long)at.validated, (unsigned long long)after.validated,
               (unsigned long long)before.flips, (unsigned long long)at.flips,
               (unsigned long long)after.flips));
}

void test_random_unlimited(const Code& code) {
  LinkConfig c;
  c.window = small_config();
  c.window.floor_only = false;
  c.crossover = 4.0e-3;
  c.channel_seed = 9;
  c.lock = 1;
  c.delivered = 6;
  LinkResult r = run_link(code, c);
  bool counts = true;
  for (const auto& b : r.blocks) {
    counts &= b.corr_ones == b.ones_in_error && b.corr_zeros == b.zeros_in_error;
  }
  // the sets that hold a priming block are never fully corrected
  for (const auto& leave : r.stats.leaves) {
    if (leave.set > uint64_t(c.window.priming)) counts &= leave.nonzero == 0;
  }
  check(r.stats.invariant_errors == 0, "syndromes equal H times the bits at every activation",
        format("%llu mismatches", (unsigned long long)r.stats.invariant_errors));
  for (const auto& b : r.blocks) counts &= b.words_match;
  check(r.clean() && counts,
        "unlimited slots at 4.0e-3: corrected counts equal the errors, client words match",
        block_summary(r));
}

void test_floor_budget(const Code& code) {
  LinkConfig c;
  c.window = small_config();
  c.crossover = 5.5e-3;
  c.channel_seed = 3;
  c.lock = 0;
  c.delivered = 4;
  LinkResult r = run_link(code, c);
  uint32_t most = 0;
  for (uint32_t s : r.stats.slots) most = std::max(most, s);
  check(most <= 2550 && r.stats.invariant_errors == 0,
        "floor-only budget: at most 2,550 slots per interval",
        format("most %u", most));

  LinkConfig saturate;
  saturate.window.floor_only = false;
  saturate.window.skip_off = true;
  saturate.lock = 0;
  saturate.delivered = 2;
  LinkResult s = run_link(code, saturate);
  bool full = s.stats.slots.size() > 8;
  for (size_t n = 7; n + 1 < s.stats.slots.size(); ++n) full &= s.stats.slots[n] == 15600;
  check(full && s.clean(), "skip-off with unlimited slots issues on every lane and cycle",
        format("interval 7: %u", s.stats.slots.size() > 7 ? s.stats.slots[7] : 0));

  // the leave cutoff closes the oldest set early enough that none of its results is judged
  // after it left, which happens without the cutoff
  LinkConfig open = saturate;
  open.window.leave_cut = -open.window.leave_backlog;
  LinkResult o = run_link(code, open);
  check(s.stats.left == 0 && o.stats.left > 0,
        "skip-off with unlimited slots: no result judged after its set left with the leave cutoff",
        format("%llu with the cutoff, %llu without", (unsigned long long)s.stats.left,
               (unsigned long long)o.stats.left));
}

void test_floor_correction(const Code& code, double p) {
  LinkConfig c;
  c.window.floor_only = true;
  c.crossover = p;
  c.channel_seed = 1;
  c.lock = 0;
  c.delivered = 8;
  LinkResult r = run_link(code, c);
  check(r.clean(), format("floor-only at %.2e corrects 8 delivered blocks", p),
        block_summary(r));
}

}  // namespace

int main(int argc, char** argv) {
  std::string dir = argc > 1 ? argv[1] : "dv/tests/cases";
  Code code;

  test_generator(code);
  test_encoder_random(code);
  test_enc_vectors(code, dir);
  test_bch_vectors(code, dir);
  test_decoder_random(code, "rows 510");
  test_reduced("rows 64", 64);
  test_reduced("rows 8", 8);

  test_scrambler();
  test_transmitter(code);
  test_pacing();
  test_first_word();

  test_clean(code);
  test_stall(code);
  test_single_block(code);
  test_guard(code);
  test_leave(code);
  test_random_unlimited(code);
  test_floor_budget(code);
  test_floor_correction(code, 3.0e-3);

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
