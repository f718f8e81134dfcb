#include "kb_model.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace kb {

namespace {

int popcount64(uint64_t v) { return __builtin_popcountll(v); }

uint64_t clmul(uint64_t a, uint64_t b) {
  uint64_t r = 0;
  for (int i = 0; i < 64; ++i) {
    if ((b >> i) & 1) r ^= a << i;
  }
  return r;
}

int degree(uint64_t p) { return p ? 63 - __builtin_clzll(p) : -1; }

// payload bit n sits in row 0 after the overhead, then fills rows 1 up
void payload_place(int n, int* r, int* c) {
  constexpr int first = kInfo - kOverhead;
  if (n < first) {
    *r = 0;
    *c = kOverhead + n;
  } else {
    *r = 1 + (n - first) / kInfo;
    *c = (n - first) % kInfo;
  }
}

uint64_t row_mask(int rows, int w) {
  int bits = rows - 64 * w;
  return bits >= 64 ? ~uint64_t(0) : ((uint64_t(1) << bits) - 1);
}

}  // namespace

// field

Gf::Gf() : exp_(2 * kOrder + 1), log_(kOrder + 1, -1) {
  int a = 1;
  for (int e = 0; e < kOrder; ++e) {
    exp_[e] = a;
    log_[a] = e;
    a <<= 1;
    if (a & 0x400) a ^= 0x409;
  }
  for (int e = kOrder; e < 2 * kOrder + 1; ++e) exp_[e] = exp_[e - kOrder];
}

// code

Code::Code(int rows)
    : rows_(rows),
      h_(1024),
      remainder_(1024),
      quadratic_root_(1024, -1),
      cubic_roots_(1024) {
  if (rows < 1 || 2 * rows > Gf::kOrder) throw std::invalid_argument("rows");

  for (int j = 0; j < 1024; ++j) {
    uint32_t v = gf_.exp(j) | (gf_.exp(3 * j) << 10) | (gf_.exp(5 * j) << 20);
    v |= (j & 1) ? (1u << 31) : (1u << 30);
    h_[j] = v;
  }

  // minimal polynomials from the cyclotomic cosets
  auto minimal = [&](int k) {
    std::vector<int> poly{1};
    int c = k;
    do {
      std::vector<int> next(poly.size() + 1, 0);
      int root = gf_.exp(c);
      for (size_t i = 0; i < poly.size(); ++i) {
        next[i + 1] ^= poly[i];
        next[i] ^= gf_.mul(poly[i], root);
      }
      poly.swap(next);
      c = (2 * c) % Gf::kOrder;
    } while (c != k);
    uint64_t bits = 0;
    for (size_t i = 0; i < poly.size(); ++i) {
      if (poly[i] > 1) throw std::logic_error("minimal polynomial");
      if (poly[i]) bits |= uint64_t(1) << i;
    }
    return bits;
  };
  generator_ = clmul(clmul(0x5, minimal(1)), clmul(minimal(3), minimal(5)));

  uint64_t r = 1;
  for (int j = 0; j < 1024; ++j) {
    remainder_[j] = uint32_t(r);
    r <<= 1;
    if (r & (uint64_t(1) << kParity)) r ^= generator_;
  }

  for (int y = 0; y < 1024; ++y) {
    quadratic_root_[gf_.square(y) ^ y] = y;
    int d = gf_.mul(gf_.square(y), y) ^ y;
    cubic_roots_[d][1 + cubic_roots_[d][0]++] = y;
  }
}

int Code::generator_degree() const { return degree(generator_); }

uint32_t Code::syndrome(const std::vector<uint8_t>& bits) const {
  uint32_t s = 0;
  for (size_t j = 0; j < bits.size(); ++j) {
    if (bits[j]) s ^= h_[j];
  }
  return s;
}

uint32_t Code::parity(const std::vector<uint8_t>& bits) const {
  uint32_t p = 0;
  for (size_t j = kParity; j < bits.size(); ++j) {
    if (bits[j]) p ^= remainder_[j];
  }
  return p;
}

// Peterson locator x^v + sigma1 x^(v-1) + ... whose roots are alpha^j
int Code::locator(uint32_t syndrome, int sigma[4]) const {
  int s1 = syndrome & 0x3FF;
  int s3 = (syndrome >> 10) & 0x3FF;
  int s5 = (syndrome >> 20) & 0x3FF;
  int s1_cubed = gf_.mul(gf_.square(s1), s1);
  int det = s1_cubed ^ s3;
  sigma[0] = 1;
  sigma[1] = sigma[2] = sigma[3] = 0;
  if (det == 0) {
    if (s1 == 0) return 0;
    sigma[1] = s1;
    return 1;
  }
  sigma[1] = s1;
  sigma[2] = gf_.div(gf_.mul(gf_.square(s1), s3) ^ s5, det);
  sigma[3] = det ^ gf_.mul(s1, sigma[2]);
  if (sigma[3]) return 3;
  if (sigma[2]) return 2;
  return 1;
}

Decode Code::finish(uint32_t syndrome, int limit, const int* roots,
                    int count) const {
  Decode d;
  d.status = Decode::kRejected;
  int bound = std::min(limit, length());
  uint32_t check = 0;
  std::array<int, 3> pos{{0, 0, 0}};
  for (int i = 0; i < count; ++i) {
    if (roots[i] == 0) return d;
    pos[i] = gf_.log(roots[i]);
    if (pos[i] >= bound) return d;
    check ^= h_[pos[i]];
  }
  if (check != syndrome) return d;
  for (int i = 1; i < count; ++i) {
    for (int k = i; k > 0 && pos[k - 1] > pos[k]; --k) std::swap(pos[k - 1], pos[k]);
  }
  d.status = Decode::kCorrected;
  d.count = count;
  d.pos = pos;
  return d;
}

Decode Code::decode(uint32_t syndrome, int limit) const {
  Decode d;
  if (syndrome == 0) return d;
  d.status = Decode::kRejected;

  int sigma[4];
  int v = locator(syndrome, sigma);
  int roots[3];
  int count = 0;

  if (v == 1) {
    roots[count++] = sigma[1];
  } else if (v == 2) {
    int a = sigma[1];
    int b = sigma[2];
    if (a == 0 || b == 0) return d;
    int y = quadratic_root_[gf_.div(b, gf_.square(a))];
    if (y < 0) return d;
    roots[0] = gf_.mul(a, y);
    roots[1] = roots[0] ^ a;
    count = 2;
  } else if (v == 3) {
    // x = y + a gives y^3 + p y + q with p = a^2 + b, q = ab + c
    int a = sigma[1];
    int p = gf_.square(a) ^ sigma[2];
    int q = gf_.mul(a, sigma[2]) ^ sigma[3];
    if (p == 0) {
      if (q == 0 || gf_.log(q) % 3) return d;
      int y = gf_.exp(gf_.log(q) / 3);
      for (int k = 0; k < 3; ++k) {
        roots[count++] = gf_.mul(y, gf_.exp(341 * k)) ^ a;
      }
    } else {
      // y = sqrt(p) z gives z^3 + z = q / p^(3/2)
      int root_p = gf_.sqrt(p);
      int t = gf_.div(q, gf_.mul(p, root_p));
      const auto& z = cubic_roots_[t];
      if (z[0] != 3) return d;
      for (int k = 0; k < 3; ++k) {
        roots[count++] = gf_.mul(root_p, z[1 + k]) ^ a;
      }
    }
  } else {
    return d;
  }
  return finish(syndrome, limit, roots, count);
}

Decode Code::decode_search(uint32_t syndrome, int limit) const {
  Decode d;
  if (syndrome == 0) return d;
  d.status = Decode::kRejected;
  int sigma[4];
  int v = locator(syndrome, sigma);
  if (v == 0) return d;
  int roots[3];
  int count = 0;
  for (int j = 0; j < Gf::kOrder; ++j) {
    int x = gf_.exp(j);
    int acc = 1;
    for (int i = 1; i <= v; ++i) acc = gf_.mul(acc, x) ^ sigma[i];
    if (acc == 0) {
      if (count == 3) return d;
      roots[count++] = x;
    }
  }
  if (count != v) return d;
  return finish(syndrome, limit, roots, count);
}

// staircase encoder

StaircaseEncoder::StaircaseEncoder(const Code& code)
    : code_(code), left_(code.rows(), 0) {}

void StaircaseEncoder::restart() { std::fill(left_.begin(), left_.end(), 0); }

void StaircaseEncoder::encode(Block* block) {
  const int rows = code_.rows();
  const int info = rows - kParity;
  for (int r = 0; r < rows; ++r) {
    uint32_t p = left_[r];
    for (int c = 0; c < info; ++c) {
      if (block->get(r, c)) p ^= code_.remainder(rows - 1 - c);
    }
    for (int b = 0; b < kParity; ++b) block->set(r, rows - 1 - b, (p >> b) & 1);
  }

  std::fill(left_.begin(), left_.end(), 0);
  for (int r = 0; r < rows; ++r) {
    uint32_t g = code_.remainder(2 * rows - 1 - r);
    const uint64_t* row = block->row(r);
    for (int w = 0; w < block->words(); ++w) {
      uint64_t v = row[w];
      while (v) {
        left_[64 * w + __builtin_ctzll(v)] ^= g;
        v &= v - 1;
      }
    }
  }
}

// frame

const std::vector<uint8_t>& scrambler_sequence() {
  static const std::vector<uint8_t> sequence = [] {
    std::vector<uint8_t> s(kPayloadBits + 31, 1);
    for (int k = 31; k < int(s.size()); ++k) s[k] = s[k - 31] ^ s[k - 28];
    return std::vector<uint8_t>(s.begin() + 31, s.end());
  }();
  return sequence;
}

uint32_t block_header(const Block& block) {
  uint32_t header = 0;
  for (int b = 0; b < kHeaderWidth; ++b) {
    if (block.get(0, kMarkerWidth + b)) header |= 1u << b;
  }
  return header;
}

std::vector<Word256> block_client_words(const Block& block) {
  const auto& scr = scrambler_sequence();
  std::vector<Word256> words(kClientWords);
  for (int n = 0; n < kPayloadBits; ++n) {
    int r, c;
    payload_place(n, &r, &c);
    words[n / kClientWidth].set(n % kClientWidth, block.get(r, c) ^ scr[n]);
  }
  if ((block_header(block) >> kJustifyBit) & 1) words.pop_back();
  return words;
}

uint64_t payload_bit_errors(const Block& a, const Block& b) {
  uint64_t errors = 0;
  for (int r = 0; r < kRows; ++r) {
    for (int c = r ? 0 : kOverhead; c < kInfo; ++c) {
      errors += a.get(r, c) != b.get(r, c);
    }
  }
  return errors;
}

uint64_t info_bit_errors(const Block& a, const Block& b) {
  uint64_t errors = 0;
  for (int r = 0; r < kRows; ++r) {
    for (int c = 0; c < kInfo; ++c) errors += a.get(r, c) != b.get(r, c);
  }
  return errors;
}

// pacing

uint64_t Pacing::block_start(uint64_t k) {
  return uint64_t(kPaceLong) * k - k / kPacePeriod;
}

uint64_t Pacing::word_cycle(uint64_t w) {
  uint64_t x = w * kLineWidth;
  uint64_t k = x / kBlockBits;
  uint64_t o = x % kBlockBits;
  uint64_t len = (k % kPacePeriod == kPacePeriod - 1) ? kPaceShort : kPaceLong;
  return block_start(k) + (o * len + kBlockBits - 1) / kBlockBits;
}

// transmitter

Transmitter::Transmitter(const Code& code) : code_(code), encoder_(code) {
  if (code.rows() != kRows) throw std::invalid_argument("frame needs 510 rows");
}

const Block& Transmitter::send(const std::vector<Word256>& words,
                               bool justify) {
  size_t needed = justify ? kClientWords - 1 : kClientWords;
  if (words.size() < needed) throw std::invalid_argument("client words");

  Block block(kRows);
  for (int b = 0; b < kMarkerWidth; ++b) block.set(0, b, (kMarker >> b) & 1);
  uint32_t header = uint32_t(blocks_.size() & 0xFFFF);
  if (justify) header |= 1u << kJustifyBit;
  for (int b = 0; b < kHeaderWidth; ++b) {
    block.set(0, kMarkerWidth + b, (header >> b) & 1);
  }

  const auto& scr = scrambler_sequence();
  for (int n = 0; n < kPayloadBits; ++n) {
    int word = n / kClientWidth;
    bool bit = (justify && word == kClientWords - 1)
                   ? false
                   : words[word].bit(n % kClientWidth);
    int r, c;
    payload_place(n, &r, &c);
    block.set(r, c, bit ^ scr[n]);
  }

  encoder_.encode(&block);
  blocks_.push_back(std::move(block));
  return blocks_.back();
}

bool Transmitter::stream_bit(uint64_t i) const {
  uint64_t k = i / kBlockBits;
  uint64_t o = i % kBlockBits;
  return blocks_.at(k).get(int(o / kRows), int(o % kRows));
}

uint64_t Transmitter::line_words() const {
  return blocks_.size() * uint64_t(kBlockBits) / kLineWidth;
}

Word320 Transmitter::line_word(uint64_t w) const {
  Word320 word;
  for (int b = 0; b < kLineWidth; ++b) {
    if (stream_bit(w * kLineWidth + b)) word.w[b >> 6] |= uint64_t(1) << (b & 63);
  }
  return word;
}

// channel

Channel::Channel(double p, uint64_t seed) : rng_(seed) {
  if (!(p >= 0.0 && p < 1.0)) throw std::invalid_argument("crossover");
  threshold_ = uint64_t(std::ldexp(p, 64));
}

uint64_t Channel::apply(Block* block) {
  uint64_t flips = 0;
  for (int r = 0; r < block->rows(); ++r) {
    for (int c = 0; c < block->rows(); ++c) {
      if (rng_() < threshold_) {
        block->flip(r, c);
        ++flips;
      }
    }
  }
  return flips;
}

// window

Window::Window(const Code& code, const WindowConfig& config)
    : code_(code), config_(config) {
  const int rows = config_.rows;
  if (rows != code.rows()) throw std::invalid_argument("window rows");
  rows_per_lane_ = (rows + config_.lanes - 1) / config_.lanes;
  if (kSlots * rows_per_lane_ > 256) throw std::invalid_argument("lanes");
  if (config_.decode_latency < 1) throw std::invalid_argument("latency");

  blocks_.resize(8);
  for (auto& s : blocks_) {
    s.data = Block(rows);
    s.flips = Block(rows);
    s.out = Block(rows);
    s.columns.assign(rows, 0);
  }
  for (int s = 0; s < kSlots; ++s) {
    sets_[s].syndrome.assign(rows, 0);
    sets_[s].changed.assign(rows, 0);
  }
  sets_[1].forming = true;
  sets_[1].set = 1;
  sets_[1].gen = 1;

  dirty_.assign(config_.lanes, {});
  inflight_.assign(config_.lanes, {});
  exists_.assign(config_.lanes, {});
  pointer_.assign(config_.lanes, 0);
  for (int l = 0; l < config_.lanes; ++l) {
    for (int s = 0; s < kSlots; ++s) {
      for (int q = 0; q < rows_per_lane_; ++q) {
        if (q * config_.lanes + l < rows) {
          set_bit(&exists_[l], s * rows_per_lane_ + q, true);
        }
      }
    }
  }
}

void Window::set_bit(std::array<uint64_t, 4>* map, int p, bool v) {
  uint64_t m = uint64_t(1) << (p & 63);
  (*map)[p >> 6] = v ? ((*map)[p >> 6] | m) : ((*map)[p >> 6] & ~m);
}

bool Window::get_bit(const std::array<uint64_t, 4>& map, int p) const {
  return (map[p >> 6] >> (p & 63)) & 1;
}

void Window::marker(uint64_t cycle) {
  if (!events_.empty() && events_.back().cycle > cycle) {
    throw std::invalid_argument("events out of order");
  }
  events_.push_back(Event{cycle, true, {}});
}

void Window::row(uint64_t cycle, const uint64_t* bits) {
  if (!events_.empty() && events_.back().cycle > cycle) {
    throw std::invalid_argument("events out of order");
  }
  int words = (config_.rows + 63) / 64;
  events_.push_back(Event{cycle, false, std::vector<uint64_t>(bits, bits + words)});
}

void Window::run_until(uint64_t cycle) {
  while (now_ < cycle) step(now_++);
}

int first_word_row(int rows) {
  const int info = rows - kParity;
  const int in_first_row = info - kOverhead;
  const int last = kClientWidth - 1;
  return last < in_first_row ? 0 : 1 + (last - in_first_row) / info;
}

uint64_t first_word_latency(const WindowConfig& config) {
  const uint64_t r = first_word_row(config.rows);
  return config.delay + uint64_t(config.retire_num) * r / config.retire_den + config.k_out;
}

uint64_t Window::read_cycle(uint64_t block, int r) const {
  const Stored& s = blocks_[block % blocks_.size()];
  return s.marker + config_.delay +
         uint64_t(config_.retire_num) * r / config_.retire_den + config_.k_read;
}

uint64_t Window::retire_done_cycle(uint64_t block) const {
  return read_cycle(block, config_.rows - 1) + 1;
}

bool Window::block_held(uint64_t block) const {
  const Stored& s = blocks_[block % blocks_.size()];
  return s.number == block;
}

bool Window::set_in_window(uint64_t set) const {
  if (set < 1) return false;
  const SetSlot& ss = sets_[slot_of(set)];
  return ss.set == set && (ss.active || ss.forming);
}

// rows of a block retired in cycle t: row r counts from guard cycles before its read
int Window::guard_rows(uint64_t block, uint64_t t) const {
  if (block < next_retire_) return config_.rows;
  const Stored& s = blocks_[block % blocks_.size()];
  uint64_t start = s.marker + config_.delay + config_.k_read;
  if (t + config_.guard < start) return 0;
  uint64_t ahead = t + config_.guard - start;
  uint64_t r = (ahead * config_.retire_den + config_.retire_den - 1) / config_.retire_num;
  return int(std::min<uint64_t>(config_.rows, r + 1));
}

bool Window::is_retired(uint64_t block, int r, uint64_t t) const {
  return r < guard_rows(block, t);
}

// the position limit of kb_sched, from the guard block (the oldest block with a row not yet
// retired) and its retired rows
int Window::limit_for(uint64_t set, int r, uint64_t t) const {
  const int rows = config_.rows;
  uint64_t guard_block = next_retire_;
  while (guard_block < next_marker_ && guard_rows(guard_block, t) == rows) ++guard_block;
  int ng = guard_block < next_marker_ ? guard_rows(guard_block, t) : 0;
  if (set == guard_block + 1) return 2 * rows - ng;
  if (set == guard_block) return r < ng ? 0 : rows;
  return 2 * rows;
}

void Window::syndrome_write(int slot, int r, uint32_t delta) {
  SetSlot& ss = sets_[slot];
  ss.syndrome[r] ^= delta;
  ss.changed[r] = 1;
  int lane = r % config_.lanes;
  int p = slot * rows_per_lane_ + r / config_.lanes;
  set_bit(&dirty_[lane], p, ss.syndrome[r] != 0);
}

void Window::step(uint64_t t) {
  while (!events_.empty() && events_.front().cycle <= t) {
    Event& e = events_.front();
    if (e.marker) {
      uint64_t b = next_marker_++;
      Stored& s = stored(b);
      if (s.number != UINT64_MAX && s.read < config_.rows) {
        throw std::logic_error("block storage reused before retirement");
      }
      s.number = b;
      s.marker = t;
      s.arrived = 0;
      s.read = 0;
      s.corr_ones = 0;
      s.corr_zeros = 0;
      s.data.clear();
      s.flips.clear();
      s.out.clear();
      std::fill(s.columns.begin(), s.columns.end(), 0);
      arriving_ = b;
      arriving_rows_ = 0;
    } else {
      if (next_marker_ == 0 || arriving_rows_ >= config_.rows) {
        throw std::logic_error("row without a block");
      }
      if (int(ingress_.size()) >= config_.ingress_rows) ++stats_.rate_alarms;
      ingress_.emplace_back(arriving_, arriving_rows_++);
      ingress_bits_.push_back(std::move(e.bits));
    }
    events_.pop_front();
  }

  // results are judged against the window of the previous cycle
  for (int s = 0; s < kSlots; ++s) {
    judged_window_[s] = SetFacts{sets_[s].active, sets_[s].set, sets_[s].gen};
  }

  retire(t);
  if (activate_at_ == t) activate(t);
  validate(t);
  write_row(t);
  issue(t);

  if (config_.check_invariants && activate_at_ == t + 1) check_syndromes();
}

void Window::retire(uint64_t t) {
  for (uint64_t b = next_retire_; b < next_marker_; ++b) {
    Stored& s = stored(b);
    if (s.read >= config_.rows || read_cycle(b, s.read) > t) continue;
    int r = s.read;
    if (s.arrived <= r) ++stats_.late_rows;
    s.read = r + 1;

    if (b >= uint64_t(config_.priming)) {
      const uint64_t* data = s.data.row(r);
      const uint64_t* flips = s.flips.row(r);
      uint64_t* out = s.out.row(r);
      for (int w = 0; w < s.data.words(); ++w) {
        uint64_t m = row_mask(config_.rows, w);
        out[w] = data[w] ^ flips[w];
        s.corr_ones += popcount64(data[w] & flips[w] & m);
        s.corr_zeros += popcount64(~data[w] & flips[w] & m);
      }
    }

    if (s.read == config_.rows) {
      finish_block(&s);
      next_retire_ = b + 1;
    }
  }
}

void Window::finish_block(Stored* s) {
  if (s->number < uint64_t(config_.priming)) {
    ++stats_.priming;
    return;
  }
  DeliveredBlock d;
  d.number = s->number;
  d.bits = s->out;
  d.corr_ones = s->corr_ones;
  d.corr_zeros = s->corr_zeros;
  if (config_.rows == kRows) {
    d.header = block_header(d.bits);
    if (config_.keep_client_words) d.words = block_client_words(d.bits);
  }
  ++stats_.delivered;
  stats_.corr_ones += d.corr_ones;
  stats_.corr_zeros += d.corr_zeros;
  delivered_.push_back(std::move(d));
}

std::vector<DeliveredBlock> Window::take_delivered() {
  std::vector<DeliveredBlock> out;
  out.swap(delivered_);
  return out;
}

void Window::activate(uint64_t t) {
  activate_at_ = UINT64_MAX;
  uint64_t n = newest_active_ + 1;
  SetSlot& ss = sets_[slot_of(n)];
  ss.forming = false;
  ss.active = true;
  newest_active_ = n;

  // the leaving set's slot becomes the forming slot of set n + 1
  int slot = slot_of(n + 1);
  SetSlot& next = sets_[slot];
  if (n >= 6) {
    SetLeave leave;
    leave.set = n - 5;
    leave.cycle = t;
    for (int r = 0; r < config_.rows; ++r) leave.nonzero += next.syndrome[r] != 0;
    // sets 1 to priming hold a priming block and are not counted
    if (leave.set > uint64_t(config_.priming)) stats_.nonzero += leave.nonzero;
    stats_.leaves.push_back(leave);
  }
  if (trace_) trace_(TraceEvent{TraceEvent::kActivate, t, n, 0, 0, Decode()});
  next.active = false;
  next.forming = true;
  next.set = n + 1;
  ++next.gen;
  // the change bits survive the leave, because a result of the leaving set can still be
  // judged in this cycle; an issue clears them before the next set is judged
  std::fill(next.syndrome.begin(), next.syndrome.end(), 0);
  for (int l = 0; l < config_.lanes; ++l) {
    for (int q = 0; q < rows_per_lane_; ++q) {
      set_bit(&dirty_[l], slot * rows_per_lane_ + q, false);
      set_bit(&inflight_[l], slot * rows_per_lane_ + q, false);
    }
  }
}

void Window::validate(uint64_t t) {
  const int rows = config_.rows;
  while (!results_.empty() && results_.front().due <= t) {
    Result res = results_.front();
    results_.pop_front();
    if (res.decode.status == Decode::kClean) ++stats_.clean;
    if (res.decode.status == Decode::kCorrected) ++stats_.corrected;
    if (res.decode.status == Decode::kRejected) ++stats_.rejected;
    const SetFacts& was = judged_window_[res.slot];
    if (!(was.active && was.gen == res.gen && was.set == res.set)) {
      ++stats_.left;
      emit(TraceEvent::kLeft, t, res);
      continue;
    }

    // a set that leaves in this cycle is still judged; its slot already forms the next set,
    // so kb_sched drops the release and kb_wmem the writes to that slot
    SetSlot& ss = sets_[res.slot];
    const bool current = ss.active && ss.gen == res.gen && ss.set == res.set;
    int p = res.slot * rows_per_lane_ + res.row / config_.lanes;
    if (current) set_bit(&inflight_[res.lane], p, false);
    if (res.decode.status != Decode::kCorrected) {
      if (current && config_.skip_off) set_bit(&dirty_[res.lane], p, true);
      emit(TraceEvent::kNotCorrected, t, res);
      continue;
    }
    if (ss.changed[res.row]) {
      ++stats_.stale;
      if (current) set_bit(&dirty_[res.lane], p, true);
      emit(TraceEvent::kStale, t, res);
      continue;
    }
    bool retired = false;
    for (int i = 0; i < res.decode.count; ++i) {
      int j = res.decode.pos[i];
      if (j < rows) {
        retired |= is_retired(res.set, res.row, t - 1);
      } else {
        retired |= is_retired(res.set - 1, 2 * rows - 1 - j, t - 1);
      }
    }
    if (retired) {
      ++stats_.retired;
      if (current) set_bit(&dirty_[res.lane], p, true);
      emit(TraceEvent::kRetired, t, res);
      continue;
    }

    uint32_t own = 0;
    for (int i = 0; i < res.decode.count; ++i) {
      int j = res.decode.pos[i];
      own ^= code_.h(j);
      if (j < rows) {
        int c = rows - 1 - j;
        stored(res.set).flips.flip(res.row, c);
        if (!set_in_window(res.set + 1)) throw std::logic_error("crossing set");
        syndrome_write(slot_of(res.set + 1), c, code_.h(2 * rows - 1 - res.row));
      } else {
        int r = 2 * rows - 1 - j;
        stored(res.set - 1).flips.flip(r, res.row);
        // sent while set - 1 was in the window in the previous cycle, dropped when it left now
        if (set_in_window(res.set - 1) && sets_[slot_of(res.set - 1)].active) {
          syndrome_write(slot_of(res.set - 1), r, code_.h(rows - 1 - res.row));
        }
      }
    }
    if (current) {
      syndrome_write(res.slot, res.row, own);
      if (ss.syndrome[res.row] != 0) ++stats_.invariant_errors;
    }
    ++stats_.applied;
    stats_.flips += res.decode.count;
    emit(TraceEvent::kApplied, t, res);
  }
}

void Window::write_row(uint64_t t) {
  if (ingress_.empty()) return;
  uint64_t b = ingress_.front().first;
  int r = ingress_.front().second;
  if (b >= kSlots && stored(b - kSlots).read <= r) return;
  if (activate_at_ != UINT64_MAX) return;
  if (b >= 2 && r == 0 && newest_active_ < b - 1) return;

  const int rows = config_.rows;
  Stored& s = stored(b);
  std::vector<uint64_t>& bits = ingress_bits_.front();
  uint64_t* data = s.data.row(r);
  uint32_t row_syndrome = 0;
  uint32_t column_h = code_.h(2 * rows - 1 - r);
  for (int w = 0; w < s.data.words(); ++w) {
    uint64_t v = bits[w] & row_mask(rows, w);
    data[w] = v;
    s.flips.row(r)[w] = 0;
    while (v) {
      int c = 64 * w + __builtin_ctzll(v);
      row_syndrome ^= code_.h(rows - 1 - c);
      s.columns[c] ^= column_h;
      v &= v - 1;
    }
  }
  s.arrived = r + 1;

  if (b >= 1) {
    const Stored& left = stored(b - 1);
    int slot = slot_of(b);
    if (!sets_[slot].forming || sets_[slot].set != b) {
      throw std::logic_error("row outside the forming set");
    }
    SetSlot& ss = sets_[slot];
    ss.syndrome[r] ^= left.columns[r] ^ row_syndrome;
    set_bit(&dirty_[r % config_.lanes], slot * rows_per_lane_ + r / config_.lanes,
            ss.syndrome[r] != 0);
    if (r == rows - 1) activate_at_ = t + 1;
  }

  ingress_.pop_front();
  ingress_bits_.pop_front();
}

void Window::issue(uint64_t t) {
  uint64_t index = t / config_.interval;
  if (index != interval_index_ || stats_.slots.empty()) {
    interval_index_ = index;
    interval_issues_ = 0;
    if (stats_.slots.size() < index + 1) stats_.slots.resize(index + 1, 0);
  }

  // leave cutoff
  const int cut = config_.leave_cut + config_.leave_backlog;
  int oldest = -1;
  int count = 0;
  for (int s = 0; s < kSlots; ++s) {
    if (!sets_[s].active) continue;
    ++count;
    if (oldest < 0 || sets_[s].set < sets_[oldest].set) oldest = s;
  }
  int closed = -1;
  if (count == kSlots - 1 && 4 * cut < config_.rows) {
    const uint64_t forming = newest_active_ + 1;
    const int arrived = stored(forming).number == forming ? stored(forming).arrived : 0;
    if (config_.rows - arrived < cut) closed = oldest;
  }

  std::array<uint64_t, 4> active{};
  bool any = false;
  for (int s = 0; s < kSlots; ++s) {
    if (!sets_[s].active || s == closed) continue;
    any = true;
    for (int q = 0; q < rows_per_lane_; ++q) set_bit(&active, s * rows_per_lane_ + q, true);
  }
  if (!any) return;

  const int positions = kSlots * rows_per_lane_;
  for (int l = 0; l < config_.lanes; ++l) {
    if (config_.floor_only && interval_issues_ >= uint32_t(config_.floor)) break;

    std::array<uint64_t, 4> ready;
    for (int w = 0; w < 4; ++w) {
      uint64_t base = config_.skip_off ? exists_[l][w] : dirty_[l][w];
      ready[w] = base & exists_[l][w] & active[w] & ~inflight_[l][w];
    }

    int found = -1;
    int start = pointer_[l];
    for (int pass = 0; pass < 2 && found < 0; ++pass) {
      int from = pass ? 0 : start;
      int to = pass ? start : positions;
      for (int w = from >> 6; w < 4 && 64 * w < to; ++w) {
        uint64_t v = ready[w];
        if (w == from >> 6) v &= ~uint64_t(0) << (from & 63);
        if (v) {
          int p = 64 * w + __builtin_ctzll(v);
          if (p < to) found = p;
          break;
        }
      }
    }
    if (found < 0) continue;

    int slot = found / rows_per_lane_;
    int q = found % rows_per_lane_;
    int r = q * config_.lanes + l;
    SetSlot& ss = sets_[slot];
    set_bit(&dirty_[l], found, false);
    set_bit(&inflight_[l], found, true);
    ss.changed[r] = 0;
    pointer_[l] = (found + 1) % positions;

    Result res;
    res.due = t + config_.decode_latency;
    res.lane = l;
    res.slot = slot;
    res.set = ss.set;
    res.gen = ss.gen;
    res.row = r;
    res.limit = limit_for(ss.set, r, t);
    res.decode = code_.decode(ss.syndrome[r], res.limit);
    results_.push_back(res);

    ++stats_.issues;
    ++interval_issues_;
    ++stats_.slots[index];
  }
}

bool Window::check_syndromes() {
  const int rows = config_.rows;
  bool ok = true;
  for (int slot = 0; slot < kSlots; ++slot) {
    const SetSlot& ss = sets_[slot];
    if (!(ss.active || ss.forming)) continue;
    uint64_t n = ss.set;
    if (!block_held(n - 1)) continue;
    const Stored& left = stored(n - 1);
    const Stored* right = block_held(n) ? &stored(n) : nullptr;
    for (int r = 0; r < rows; ++r) {
      bool arrived = right && right->arrived > r;
      uint32_t expect = 0;
      for (int R = 0; R < rows; ++R) {
        bool f = left.flips.get(R, r);
        bool v = arrived ? (left.data.get(R, r) ^ f) : f;
        if (v) expect ^= code_.h(2 * rows - 1 - R);
      }
      if (arrived) {
        for (int c = 0; c < rows; ++c) {
          if (right->data.get(r, c) ^ right->flips.get(r, c)) {
            expect ^= code_.h(rows - 1 - c);
          }
        }
      }
      if (expect != ss.syndrome[r]) {
        ok = false;
        ++stats_.invariant_errors;
      }
    }
  }
  return ok;
}

}  // namespace kb
