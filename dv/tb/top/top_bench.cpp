#include "top_bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <stdexcept>

#include "kb_regs.h"

namespace top {

namespace {

const kb::Code& code() {
  static const kb::Code instance;
  return instance;
}

std::string vformat(const char* format, va_list args) {
  char text[1024];
  vsnprintf(text, sizeof text, format, args);
  return text;
}

template <std::size_t N>
void put_slice(VlWide<N>& port, int first, const uint64_t* words, int count) {
  for (int i = 0; i < count; ++i) {
    port[first + i] = uint32_t(words[i >> 1] >> (32 * (i & 1)));
  }
}

template <std::size_t N>
void get_slice(const VlWide<N>& port, int first, uint64_t* words, int count) {
  for (int i = 0; i < count; ++i) {
    if (!(i & 1)) words[i >> 1] = 0;
    words[i >> 1] |= uint64_t(port[first + i]) << (32 * (i & 1));
  }
}

constexpr int kLine32 = kb::kLineWidth / 32;
constexpr int kClient32 = kb::kClientWidth / 32;

}  // namespace

// results

bool Results::check(bool ok, const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::string text = vformat(format, args);
  va_end(args);
  std::printf("  [%s] %s %s\n", test_.c_str(), ok ? "PASS" : "FAIL", text.c_str());
  std::fflush(stdout);
  if (ok) {
    ++passed_;
  } else {
    ++failed_;
  }
  return ok;
}

void Results::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::string text = vformat(format, args);
  va_end(args);
  std::printf("  [%s] %s\n", test_.c_str(), text.c_str());
  std::fflush(stdout);
}

// impairments

Impairment::Impairment(const ImpairConfig& config)
    : config_(config), channel_(config.ber, config.seed), garbage_(config.seed * 7919 + 13) {
  for (int i = 0; i < config_.offset; ++i) {
    pending_.push_back(garbage_() & 1);
    ++pushed_;
  }
}

const kb::Block& Impairment::mask(uint64_t block) {
  while (masks_.size() <= block) {
    uint64_t k = masks_.size();
    kb::Block m(kb::kRows);
    if (config_.ber > 0.0 && k >= config_.error_first && k <= config_.error_last) {
      channel_.apply(&m);
    }
    if (config_.inject) config_.inject(k, &m);
    Count count;
    for (int r = 0; r < kb::kRows; ++r) {
      for (int w = 0; w < m.words(); ++w) count.injected += __builtin_popcountll(m.row(r)[w]);
    }
    for (int c = 0; c < kb::kMarkerWidth; ++c) count.marker += m.get(0, c);
    masks_.push_back(std::move(m));
    counts_.push_back(count);
  }
  return masks_[block];
}

Impairment::Count& Impairment::count_(uint64_t block) {
  mask(block);
  return counts_[block];
}

void Impairment::feed(const Word320& coded) {
  for (int b = 0; b < kb::kLineWidth; ++b) {
    uint64_t i = in_++;
    uint64_t k = i / kBlockBits;
    uint64_t o = i % kBlockBits;
    bool bit = coded.bit(b);
    if (config_.slip_every && (k + 1) % config_.slip_every == 0 && o == kBlockBits / 2) {
      skip_ = config_.slip_bits;
    }
    if (skip_ > 0) {
      --skip_;
      continue;
    }
    const kb::Block& m = mask(k);
    bool error = m.get(int(o / kb::kRows), int(o % kb::kRows));
    if (error && !bit) ++counts_[k].ones;
    if (o == 0) marks_.emplace_back(pushed_, k);
    pending_.push_back(bit ^ error);
    ++pushed_;
  }
}

Word320 Impairment::take(uint64_t cycle) {
  Word320 word;
  for (int b = 0; b < kb::kLineWidth; ++b) {
    if (pending_.front()) word.w[b >> 6] |= uint64_t(1) << (b & 63);
    pending_.pop_front();
  }
  while (!marks_.empty() && marks_.front().first < out_ + kb::kLineWidth) {
    uint64_t k = marks_.front().second;
    if (marker_cycles_.size() <= k) marker_cycles_.resize(k + 1, kNever);
    marker_cycles_[k] = cycle;
    marks_.pop_front();
  }
  out_ += kb::kLineWidth;
  return word;
}

Received Impairment::errors(uint64_t first, uint64_t count) {
  Received e;
  for (uint64_t k = first; k < first + count; ++k) {
    e.injected += injected(k);
    e.ones += ones(k);
    e.noisy += injected(k) != 0;
  }
  return e;
}

uint64_t Impairment::marker_cycle(uint64_t block) const {
  return block < marker_cycles_.size() ? marker_cycles_[block] : kNever;
}

// DSP models

CodedSource::CodedSource(const ImpairConfig& impair, uint64_t data_seed, uint64_t start,
                         std::function<bool(uint64_t)> justify)
    : impair_(impair), data_(data_seed), start_(start), justify_(justify), tx_(code()) {}

void CodedSource::generate(uint64_t blocks) {
  while (sent_.size() < blocks) {
    uint64_t k = sent_.size();
    bool justify = justify_ && justify_(k);
    std::vector<Word256> words(justify ? kb::kClientWords - 1 : kb::kClientWords);
    for (auto& w : words) {
      for (auto& v : w.w) v = data_();
    }
    tx_.send(words, justify);
    sent_.push_back(std::move(words));
  }
}

const kb::Block& CodedSource::block(uint64_t k) {
  generate(k + 1);
  return tx_.block(k);
}

const std::vector<Word256>& CodedSource::words(uint64_t k) {
  generate(k + 1);
  return sent_[k];
}

bool CodedSource::ends_row(uint64_t word) const {
  const int64_t first = int64_t(word * kb::kLineWidth) - impair_.offset() - (kb::kRows - 1);
  const int64_t last = first + kb::kLineWidth - 1;
  if (last < 0) return false;
  const int64_t row = first <= 0 ? 0 : (first + kb::kRows - 1) / kb::kRows;
  return row * kb::kRows <= last;
}

uint64_t CodedSource::paced(uint64_t word) const {
  return start_ + shift_ + kb::Pacing::word_cycle(word);
}

uint64_t CodedSource::pause_rows(uint64_t from, uint64_t rowless) {
  uint64_t before = words_;
  while (paced(before) < from || !ends_row(before)) ++before;
  uint64_t after = before + 1;
  while (!ends_row(after)) ++after;
  const uint64_t last = paced(before);
  pause_from_ = last + 1;
  pause_cycles_ = last + rowless + 1 - paced(after);
  return last;
}

bool CodedSource::next(uint64_t cycle, Word320* word) {
  if (cycle < start_) return false;
  if (cycle >= pause_from_) {
    if (cycle < pause_from_ + pause_cycles_) return false;
    shift_ += pause_cycles_;
    pause_from_ = kNever;
  }
  if (kb::Pacing::word_cycle(words_) != cycle - start_ - shift_) return false;
  while (!impair_.ready()) {
    generate(((fed_ + 1) * kb::kLineWidth - 1) / kBlockBits + 1);
    impair_.feed(tx_.line_word(fed_++));
  }
  *word = impair_.take(cycle);
  ++words_;
  return true;
}

bool LoopbackSource::next(uint64_t cycle, Word320* word) {
  if (queue_.empty()) return false;
  impair_.feed(queue_.front());
  queue_.pop_front();
  if (!impair_.ready()) return false;
  *word = impair_.take(cycle);
  return true;
}

bool RandomSource::next(uint64_t cycle, Word320* word) {
  if (cycle < start_) return false;
  if (kb::Pacing::word_cycle(words_) != cycle - start_) return false;
  for (auto& v : word->w) v = rng_();
  ++words_;
  return true;
}

// client models

// a word already on offer stays there until it is taken
void ClientSource::configure(const SourceConfig& config, uint64_t seed) {
  config_ = config;
  rng_.seed(seed);
  acc_ = 0;
  backlog_ = 0;
}

void ClientSource::restart(bool offer_now) {
  holding_ = false;
  acc_ = 0;
  backlog_ = 0;
  if (offer_now) take_new();
}

void ClientSource::take_new() {
  for (auto& v : word_.w) v = rng_();
  holding_ = true;
}

void ClientSource::produce() {
  switch (config_.mode) {
    case SourceConfig::kOff:
      break;
    case SourceConfig::kFull:
      if (!holding_) take_new();
      break;
    case SourceConfig::kRate:
      acc_ += config_.num;
      while (acc_ >= config_.den) {
        acc_ -= config_.den;
        if (backlog_ < config_.backlog) ++backlog_;
      }
      if (!holding_ && backlog_) {
        --backlog_;
        take_new();
      }
      break;
    case SourceConfig::kRandom:
      if (!holding_ && double(rng_() >> 11) * 0x1.0p-53 < config_.probability) take_new();
      break;
  }
}

void ClientSink::configure(const SinkConfig& config, uint64_t seed) {
  config_ = config;
  rng_.seed(seed);
  window_ = kNever;
  used_ = 0;
  burst_ = 0;
}

bool ClientSink::ready(uint64_t cycle) {
  if (cycle >= hold_first_ && cycle < hold_end_) return false;
  uint64_t window = cycle / config_.period;
  if (window != window_) {
    window_ = window;
    used_ = 0;
  }
  if (burst_ > 0) {
    --burst_;
    ++used_;
    return false;
  }
  if (config_.stall <= 0.0 || used_ + 4 > config_.budget) return true;
  if (double(rng_() >> 11) * 0x1.0p-53 >= config_.stall) return true;
  burst_ = int(rng_() % 4);
  ++used_;
  return false;
}

// monitors

void RxMonitor::restart() {
  current_ = RxBlock();
  held_ = false;
}

void RxMonitor::sample(uint64_t cycle, bool valid, bool ready, const Word256& data, bool last,
                       bool user) {
  if (held_ && !(valid && data == held_data_ && last == held_last_ && user == held_user_)) {
    protocol.add(cycle, "m_axis changed while valid was waiting for ready");
  }
  held_ = valid && !ready;
  held_data_ = data;
  held_last_ = last;
  held_user_ = user;
  if (valid && current_.first_cycle == kNever) current_.first_cycle = cycle;
  if (!(valid && ready)) return;
  current_.words.push_back(data);
  if (!last) return;
  current_.user = user;
  blocks_.push_back(std::move(current_));
  current_ = RxBlock();
}

void TxMonitor::restart() {
  active_ = false;
  model_.reset(new kb::Transmitter(code()));
  accepted_.clear();
  accepted_cycles_.clear();
  used_ = 0;
  line_.clear();
  cycles_.clear();
  words_.clear();
  headers_.clear();
  checked_ = 0;
  first_cycle_ = kNever;
  justified_ = 0;
  left_out_ = 0;
  counted_ = 0;
  sequence_errors_ = 0;
}

void TxMonitor::line(uint64_t cycle, const Word320& word) {
  if (!model_) restart();
  if (!active_) {
    active_ = true;
    first_cycle_ = cycle;
  }
  uint64_t expect = first_cycle_ + kb::Pacing::word_cycle(line_.size());
  if (cycle != expect) {
    char text[120];
    std::snprintf(text, sizeof text, "line word %zu at cycle %llu, paced for %llu", line_.size(),
                  (unsigned long long)cycle, (unsigned long long)expect);
    pacing.add(cycle, text);
  }
  line_.push_back(word);
  cycles_.push_back(cycle);
}

void TxMonitor::update() {
  if (!active_) return;
  const uint64_t bits = line_.size() * uint64_t(kb::kLineWidth);

  // headers as they leave, including one of a block cut short by a disable
  for (;;) {
    uint64_t base = headers_.size() * kBlockBits;
    if (bits < base + kb::kMarkerWidth + kb::kHeaderWidth) break;
    uint32_t header = 0;
    for (int b = 0; b < kb::kHeaderWidth; ++b) {
      if (stream_bit(base + kb::kMarkerWidth + b)) header |= 1u << b;
    }
    if ((header & 0xFFFF) != (headers_.size() & 0xFFFF)) ++sequence_errors_;
    justified_ += (header >> kb::kJustifyBit) & 1;
    headers_.push_back(header);
  }

  // frame the accepted words as the headers ask
  while (words_.size() < headers_.size()) {
    uint64_t k = words_.size();
    bool justify = (headers_[k] >> kb::kJustifyBit) & 1;
    uint64_t needed = justify ? kb::kClientWords - 1 : kb::kClientWords;
    if (accepted_.size() - used_ < needed) break;

    // FIFO level at the block start, with or without a word taken in that very cycle
    uint64_t start = first_cycle_ - kLineDelay + kb::Pacing::block_start(k);
    auto before = std::lower_bound(accepted_cycles_.begin(), accepted_cycles_.end(), start);
    auto through = std::upper_bound(accepted_cycles_.begin(), accepted_cycles_.end(), start);
    int64_t low = int64_t(before - accepted_cycles_.begin()) - int64_t(used_);
    int64_t high = int64_t(through - accepted_cycles_.begin()) - int64_t(used_);
    bool low_justifies = low < int64_t(kJustifyLevel);
    bool high_justifies = high < int64_t(kJustifyLevel);
    if (low_justifies != high_justifies) {
      left_out_ += justify == low_justifies;
      counted_ += justify == high_justifies;
    }
    if (justify != low_justifies && justify != high_justifies) {
      char text[120];
      std::snprintf(text, sizeof text, "block %llu JUSTIFY %d with %lld words waiting at its start",
                    (unsigned long long)k, justify, (long long)low);
      justification.add(start, text);
    }

    std::vector<Word256> words(accepted_.begin() + used_, accepted_.begin() + used_ + needed);
    used_ += needed;
    model_->send(words, justify);
    words_.push_back(std::move(words));
  }

  // compare whole line words against the model stream
  const uint64_t limit = std::min(bits, words_.size() * kBlockBits);
  while (checked_ + kb::kLineWidth <= limit) {
    uint64_t w = checked_ / kb::kLineWidth;
    Word320 expect = model_->line_word(w);
    if (expect != line_[w]) {
      int b = 0;
      while (b < kb::kLineWidth && expect.bit(b) == line_[w].bit(b)) ++b;
      uint64_t i = w * kb::kLineWidth + b;
      uint64_t o = i % kBlockBits;
      char text[160];
      std::snprintf(text, sizeof text, "line word %llu bit %d (block %llu row %llu column %llu)",
                    (unsigned long long)w, b, (unsigned long long)(i / kBlockBits),
                    (unsigned long long)(o / kb::kRows), (unsigned long long)(o % kb::kRows));
      mismatch.add(cycles_[w], text);
    }
    checked_ += kb::kLineWidth;
  }
}

// APB requester

void ApbHost::start(const Op& op) {
  op_ = op;
  state_ = kSetup;
  waited_ = 0;
}

void ApbHost::drive(Vkb_top* top, std::mt19937_64& rng) {
  top->s_apb_pprot = rng() & 7;
  if (state_ == kIdle) {
    top->s_apb_psel = 0;
    top->s_apb_penable = 0;
    top->s_apb_pwrite = rng() & 1;
    top->s_apb_paddr = rng() & 0xFFF;
    top->s_apb_pwdata = uint32_t(rng());
    top->s_apb_pstrb = rng() & 0xF;
    return;
  }
  top->s_apb_psel = 1;
  top->s_apb_penable = state_ == kAccess;
  top->s_apb_pwrite = op_.write;
  top->s_apb_paddr = op_.addr;
  top->s_apb_pwdata = op_.write ? op_.data : uint32_t(rng());
  top->s_apb_pstrb = op_.write ? op_.strb : 0;
}

void ApbHost::sample(Vkb_top* top, uint64_t cycle) {
  if (state_ == kSetup) {
    state_ = kAccess;
    return;
  }
  if (state_ != kAccess) return;
  if (!top->s_apb_pready) {
    if (!waited_++) wait_states.add(cycle, "transfer waited for PREADY");
    return;
  }
  rdata = top->s_apb_prdata;
  slverr = top->s_apb_pslverr;
  state_ = kIdle;
}

// bench

Bench::Bench(VerilatedContext* context, Results* results, uint64_t seed, uint64_t limit)
    : top_(new Vkb_top(context)), results_(results), rng_(seed), limit_(limit) {
  for (int c = 0; c < kCarriers; ++c) {
    source[c].configure(SourceConfig(), seed * 31 + c);
    sink[c].configure(SinkConfig(), seed * 37 + c);
    tx[c].restart();
  }
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::drive() {
  Vkb_top* t = top_.get();
  t->rst_n = rst_n_;
  uint32_t line_valid = 0;
  uint32_t axis_valid = 0;
  uint32_t axis_ready = 0;
  for (int c = 0; c < kCarriers; ++c) {
    Word320 word;
    if (line[c] && line[c]->next(cycle_, &word)) {
      line_valid |= 1u << c;
    } else {
      for (auto& v : word.w) v = rng_();
    }
    put_slice(t->s_line_data, kLine32 * c, word.w.data(), kLine32);

    source[c].produce();
    if (source[c].valid()) axis_valid |= 1u << c;
    Word256 data = source[c].word();
    if (!source[c].valid()) {
      for (auto& v : data.w) v = rng_();
    }
    put_slice(t->s_axis_tdata, kClient32 * c, data.w.data(), kClient32);
    if (sink[c].ready(cycle_)) axis_ready |= 1u << c;
  }
  t->s_line_valid = line_valid;
  t->s_axis_tvalid = axis_valid;
  t->m_axis_tready = axis_ready;
  apb.drive(t, rng_);
  if (!rst_n_ && apb_in_reset) {
    t->s_apb_psel = 1;
    t->s_apb_penable = 1;
    t->s_apb_pwrite = 0;
    t->s_apb_paddr = KB_REG_ID;
  }
}

void Bench::sample() {
  Vkb_top* t = top_.get();
  if (!rst_n_) {
    if (t->s_axis_tready || t->m_axis_tvalid || t->m_line_valid || t->s_apb_pready || t->irq) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "in reset: s_axis_tready %x m_axis_tvalid %x m_line_valid %x pready %d irq %d",
                    t->s_axis_tready, t->m_axis_tvalid, t->m_line_valid, t->s_apb_pready, t->irq);
      reset_violation.add(cycle_, text);
    }
    return;
  }
  for (int c = 0; c < kCarriers; ++c) {
    bool line_valid = (t->m_line_valid >> c) & 1;
    bool ready = (t->s_axis_tready >> c) & 1;
    bool out_valid = (t->m_axis_tvalid >> c) & 1;
    if (((quiet >> c) & 1) && (line_valid || ready || out_valid)) {
      char text[120];
      std::snprintf(text, sizeof text,
                    "carrier %d: m_line_valid %d s_axis_tready %d m_axis_tvalid %d", c, line_valid,
                    ready, out_valid);
      quiet_violation.add(cycle_, text);
    }
    if (line_valid) {
      Word320 word;
      get_slice(t->m_line_data, kLine32 * c, word.w.data(), kLine32);
      tx[c].line(cycle_, word);
      if (loopback[c] && line[c]) line[c]->capture(word);
    }
    if (ready && source[c].valid()) {
      tx[c].accepted(source[c].word(), cycle_);
      source[c].accepted();
    }
    Word256 data;
    get_slice(t->m_axis_tdata, kClient32 * c, data.w.data(), kClient32);
    rx[c].sample(cycle_, out_valid, (t->m_axis_tready >> c) & 1, data, (t->m_axis_tlast >> c) & 1,
                 (t->m_axis_tuser >> c) & 1);
    tx[c].update();
  }
  apb.sample(t, cycle_);
}

void Bench::tick() {
  if (aborted_) throw Abort("aborted");
  drive();
  top_->clk = 0;
  top_->eval();
  sample();
  for (auto& probe : probes) probe(cycle_);
  top_->clk = 1;
  top_->eval();
  ++cycle_;
  for (auto& hook : after_edge) hook();
  if (top_->contextp()->gotError() || top_->contextp()->gotFinish()) {
    aborted_ = true;
    results_->check(false, "simulation stopped by an assertion or $finish at cycle %llu",
                    (unsigned long long)cycle_);
    throw Abort("assertion");
  }
  if (cycle_ >= limit_) {
    aborted_ = true;
    results_->check(false, "watchdog: test still running at cycle %llu",
                    (unsigned long long)cycle_);
    throw Abort("watchdog");
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t budget, const char* what) {
  uint64_t end = cycle_ + budget;
  while (!done()) {
    if (cycle_ >= end) {
      results_->check(false, "%s within %llu cycles", what, (unsigned long long)budget);
      return false;
    }
    tick();
  }
  return true;
}

void Bench::reset(int cycles) {
  rst_n_ = false;
  apb.restart();
  for (int c = 0; c < kCarriers; ++c) {
    rx[c].restart();
    tx[c].restart();
  }
  for (int i = 0; i < cycles; ++i) tick();
  rst_n_ = true;
}

uint32_t Bench::read(uint32_t addr) {
  apb.start(ApbHost::Op{false, addr, 0, 0});
  for (int n = 0; apb.busy(); ++n) {
    if (n > 64) {
      aborted_ = true;
      results_->check(false, "APB read of 0x%03x never completed", addr);
      throw Abort("apb");
    }
    tick();
  }
  return apb.rdata;
}

void Bench::write(uint32_t addr, uint32_t data, uint32_t strb) {
  apb.start(ApbHost::Op{true, addr, data, strb});
  for (int n = 0; apb.busy(); ++n) {
    if (n > 64) {
      aborted_ = true;
      results_->check(false, "APB write of 0x%03x never completed", addr);
      throw Abort("apb");
    }
    tick();
  }
}

bool Bench::wait_applied(int carrier, uint32_t mask, uint64_t budget) {
  uint64_t end = cycle_ + budget;
  while (read(KB_CARRIER_REG(carrier, KB_REG_PENDING)) & mask) {
    if (cycle_ >= end) {
      results_->check(false, "carrier %d settings 0x%x applied within %llu cycles", carrier, mask,
                      (unsigned long long)budget);
      return false;
    }
  }
  return true;
}

// lock rules and word compare

uint64_t predict_lock(const std::function<int(uint64_t)>& marker_errors, uint64_t first,
                      uint64_t last) {
  enum { kHunt, kConfirm } state = kHunt;
  int good = 0;
  for (uint64_t k = first; k <= last; ++k) {
    int errors = marker_errors(k);
    if (state == kHunt) {
      if (errors == 0) {
        state = kConfirm;
        good = 0;
      }
    } else if (errors <= kMarkerTolerance) {
      if (++good == 2) return k;
    } else {
      state = kHunt;
    }
  }
  return kNever;
}

uint64_t bit_errors(const std::vector<Word256>& a, const std::vector<Word256>& b) {
  uint64_t errors = 0;
  size_t n = std::min(a.size(), b.size());
  for (size_t i = 0; i < n; ++i) {
    for (int w = 0; w < 4; ++w) errors += __builtin_popcountll(a[i].w[w] ^ b[i].w[w]);
  }
  errors += (std::max(a.size(), b.size()) - n) * kb::kClientWidth;
  return errors;
}

}  // namespace top
