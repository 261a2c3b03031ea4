#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vtb_ifm_blank.h"
#include "lao_ifm_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef TB_LOOKAHEAD
#define TB_LOOKAHEAD 128
#endif

namespace {

const int kLookahead = TB_LOOKAHEAD;
const int kLatency = 4;  // LAT_BLANK
const int64_t kNever = INT64_MAX;

// Results of one sample taken by the blanker, each seen at its own edge after the take.
struct Record {
  int64_t taken = 0;
  int64_t visible_until = kNever;  // a reset clears what has not left by then
  int64_t step = 0;
  ifm::Sample out;
  bool duty_event = false;
  bool duty_limited = false;
  uint32_t hits_hold = 0, pulses_hold = 0, blanked_hold = 0, duty_hold = 0;
};

// Scenarios that a run must reach, so that a pass means something.
struct Reached {
  long outputs = 0, fill_outputs = 0, marks = 0, blanked = 0, hits = 0, duty_events = 0;
  long applies = 0, pre_max = 0, post_zero = 0, post_max = 0, fixed = 0, disabled = 0;
  long limited = 0, resets = 0, marks_lost = 0, window_ends = 0, extremes = 0, warm_edges = 0;
  long wrap_points = 0;
};

// NOISE AND PULSES
class Stimulus {
 public:
  explicit Stimulus(std::mt19937_64& rng) : rng_(rng) { new_segment(); }

  ifm::Cplx next(bool& extreme) {
    if (--segment_left_ <= 0) new_segment();
    double re = gauss_(rng_) * sigma_;
    double im = gauss_(rng_) * sigma_;
    if (pulse_left_ == 0 && uniform_(rng_) < pulse_rate_) start_pulse();
    if (pulse_left_ > 0) {
      --pulse_left_;
      phase_ += step_;
      re += amplitude_ * std::cos(phase_);
      im += amplitude_ * std::sin(phase_);
    }
    ifm::Cplx x{clamp16(re), clamp16(im)};
    extreme = false;
    if (uniform_(rng_) < 2e-4) {
      const int32_t edges[3] = {-32768, 32767, -32767};
      x.re = edges[rng_() % 3];
      if (rng_() % 2) x.im = edges[rng_() % 3];
      extreme = true;
    }
    return x;
  }

 private:
  static int32_t clamp16(double v) {
    return int32_t(std::max(-32768.0, std::min(32767.0, std::floor(v + 0.5))));
  }

  void new_segment() {
    segment_left_ = 1000 + int(rng_() % 20000);
    sigma_ = 30.0 * std::pow(100.0, uniform_(rng_));
    const double rates[5] = {0.0, 1.0 / 3000, 1.0 / 400, 1.0 / 60, 1.0 / 10};
    pulse_rate_ = rates[rng_() % 5];
  }

  void start_pulse() {
    const int kind = int(rng_() % 8);
    if (kind < 3) {
      pulse_left_ = 1 + int(rng_() % 3);
    } else if (kind < 7) {
      pulse_left_ = 4 + int(rng_() % 300);
    } else {
      pulse_left_ = 500 + int(rng_() % 2000);
    }
    amplitude_ = sigma_ * (2.0 + 58.0 * uniform_(rng_));
    phase_ = 2.0 * M_PI * uniform_(rng_);
    step_ = 2.0 * M_PI * (uniform_(rng_) - 0.5);
  }

  std::mt19937_64& rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  int segment_left_ = 0, pulse_left_ = 0;
  double sigma_ = 100.0, pulse_rate_ = 0.0, amplitude_ = 0.0, phase_ = 0.0, step_ = 0.0;
};

// HARNESS
class Harness {
 public:
  Harness(VerilatedContext* context, uint64_t seed, long samples, bool long_run)
      : context_(context), dut_(new Vtb_ifm_blank{context}), rng_(seed), stimulus_(rng_),
        model_(kLookahead), samples_(samples), seed_(seed), long_run_(long_run) {}

  ~Harness() { dut_->final(); }

  int run();

 private:
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint32_t pick(uint32_t lo, uint32_t hi) {
    return lo + uint32_t(rng_() % (uint64_t(hi) - lo + 1));
  }

  ifm::BlankCfg random_cfg();
  void drive_cfg();
  void begin_reset();
  void present(int64_t edge);
  void check(int64_t edge);
  void fail(int64_t edge, const char* what, long long expected, long long seen);
  bool unit_ignores(int64_t edge) const {
    return edge >= reset_edge_ + 2 && edge <= release_edge_ + 1;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_ifm_blank> dut_;
  std::mt19937_64 rng_;
  Stimulus stimulus_;
  ifm::Blanker model_;
  ifm::BlankCfg staged_;
  long samples_;
  uint64_t seed_;
  bool long_run_;  // no reset before the sample count since reset passes 2^17

  std::deque<Record> records_;
  std::deque<bool> line_marks_;  // marks of the samples in the line
  Reached reached_;
  int64_t step_ = 0;
  long taken_ = 0;
  int errors_ = 0;

  // reset: the port is low from reset_edge_ to release_edge_ - 1
  int64_t reset_edge_ = 0, release_edge_ = 5;
  int64_t next_reset_ = 0;
  bool model_reset_due_ = false;

  int64_t next_sample_ = 7;
  bool apply_pending_ = false;
  bool quiet_warm_up_ = false;
  bool mark_next_ = false;
  uint32_t window_left_ = 256;
  uint32_t hits_hold_ = 0, pulses_hold_ = 0, blanked_hold_ = 0, duty_hold_ = 0;
};

// Settings within the ranges that the register file clamps to.
ifm::BlankCfg Harness::random_cfg() {
  ifm::BlankCfg c;
  c.enable = !chance(0.15);
  c.fixed = chance(0.25);
  c.floor_shift = int(chance(0.8) ? pick(4, 8) : pick(4, 16));
  c.ratio = chance(0.8) ? pick(0x20, 0x90) : pick(0, 255);
  c.thr = chance(0.1) ? (chance(0.5) ? 0u : 0xFFFFu) : pick(200, 30000);
  const uint32_t pre_kind = pick(0, 9);
  c.pre = pre_kind < 2 ? uint32_t(kLookahead - 1) : pre_kind < 3 ? 0u : pick(0, kLookahead - 1);
  const uint32_t post_kind = pick(0, 9);
  c.post = post_kind < 2 ? 0u : post_kind < 3 ? 4095u : pick(0, post_kind < 8 ? 300 : 4095);
  c.duty_shift = int(chance(0.7) ? pick(8, 10) : pick(8, 16));
  const uint32_t window = 1u << c.duty_shift;
  switch (pick(0, 5)) {
    case 0: c.duty_max = 0; break;
    case 1: c.duty_max = pick(1, 64); break;
    case 2: c.duty_max = window / 2; break;
    case 3: c.duty_max = 65536; break;
    default: c.duty_max = pick(0, window); break;
  }
  return c;
}

void Harness::drive_cfg() {
  dut_->cfg_enable = staged_.enable;
  dut_->cfg_fixed = staged_.fixed;
  dut_->cfg_floor_shift = uint32_t(staged_.floor_shift);
  dut_->cfg_ratio = staged_.ratio;
  dut_->cfg_thr = staged_.thr;
  dut_->cfg_pre = staged_.pre;
  dut_->cfg_post = staged_.post;
  dut_->cfg_duty_shift = uint32_t(staged_.duty_shift);
  dut_->cfg_duty_max = staged_.duty_max;
}

// A reset clears every result that has not been seen by the edge at which the unit's own copy of
// the reset falls, and the marks still in the line are lost.
void Harness::begin_reset() {
  reset_edge_ = next_reset_;
  release_edge_ = reset_edge_ + pick(3, 8);
  const int64_t cutoff = reset_edge_ + 2;
  for (Record& r : records_) {
    r.visible_until = std::min(r.visible_until, cutoff);
    reached_.marks_lost += r.out.tags.mark && r.taken + kLatency > cutoff;
  }
  reached_.marks_lost += std::count(line_marks_.begin(), line_marks_.end(), true);
  model_reset_due_ = true;
  apply_pending_ = false;
  ++reached_.resets;
}

void Harness::present(int64_t edge) {
  bool extreme = false;
  ifm::Sample s;
  s.x = stimulus_.next(extreme);

  // strong samples around the last warm-up sample, where a hit first counts, and past the point
  // where a sample count of 17 bits would wrap
  const int64_t warm_end = int64_t(1) << model_.detect_cfg().floor_shift;
  const bool wrap_point = step_ >= (1 << 17) && step_ < (1 << 17) + 24;
  reached_.wrap_points += wrap_point;
  if ((step_ >= warm_end - 2 && step_ <= warm_end + 1) || wrap_point) {
    s.x.re = int32_t(pick(16000, 32767)) * (chance(0.5) ? 1 : -1);
    s.x.im = int32_t(pick(0, 32767)) - 16384;
    ++reached_.warm_edges;
  }
  s.engaged = rng_() & 1;
  s.reset_down = rng_() & 1;
  s.tags.mark = mark_next_ || chance(1.0 / 48);
  s.tags.command = chance(1.0 / 97);
  mark_next_ = false;
  if (--window_left_ == 0 || chance(1.0 / 5000)) {
    s.tags.win_end = true;
    window_left_ = 1u << pick(8, 12);
  }

  // Settings change only while no apply is in flight, as the register file holds them.
  // After some resets the first apply waits for the end of the reset warm-up.
  const bool hold_off = quiet_warm_up_ && step_ <= warm_end + 2;
  if (!apply_pending_ && !hold_off && chance(1.0 / 700)) {
    staged_ = random_cfg();
    s.tags.apply = true;
  } else if (!apply_pending_ && chance(1.0 / 300)) {
    staged_ = random_cfg();
  }
  drive_cfg();

  dut_->up_valid = 1;
  dut_->up_re = uint16_t(s.x.re);
  dut_->up_im = uint16_t(s.x.im);
  dut_->up_tags = (s.tags.mark << 3) | (s.tags.apply << 2) | (s.tags.command << 1) | s.tags.win_end;
  dut_->up_engaged = s.engaged;
  dut_->up_reset_down = s.reset_down;

  if (unit_ignores(edge)) return;

  if (s.tags.apply) {
    apply_pending_ = true;
    ++reached_.applies;
    reached_.pre_max += staged_.pre == uint32_t(kLookahead - 1);
    reached_.post_zero += staged_.post == 0;
    reached_.post_max += staged_.post == 4095;
    reached_.fixed += staged_.fixed;
    reached_.disabled += !staged_.enable;
  }
  reached_.extremes += extreme;

  Record r;
  r.taken = edge;
  r.step = step_++;
  r.out = model_.step(s, staged_);
  r.duty_event = model_.duty_event();
  r.duty_limited = model_.duty_limited();
  if (s.tags.win_end) {
    hits_hold_ = model_.hits();
    pulses_hold_ = model_.pulses();
  }
  if (r.out.tags.win_end) {
    blanked_hold_ = model_.blanked_count();
    duty_hold_ = model_.duty_events();
  }
  r.hits_hold = hits_hold_;
  r.pulses_hold = pulses_hold_;
  r.blanked_hold = blanked_hold_;
  r.duty_hold = duty_hold_;
  if (edge <= reset_edge_ + 1 && edge >= reset_edge_) r.visible_until = reset_edge_ + 2;
  records_.push_back(r);
  ++taken_;
  line_marks_.push_back(s.tags.mark);
  if (line_marks_.size() > size_t(kLookahead)) line_marks_.pop_front();

  reached_.hits += model_.hit();
  reached_.blanked += model_.blanked();
  reached_.duty_events += r.duty_event;
  reached_.limited += r.duty_limited;
}

void Harness::fail(int64_t edge, const char* what, long long expected, long long seen) {
  if (errors_ < 20) {
    std::printf("edge %lld: %s expected %lld (0x%llx) seen %lld (0x%llx)\n",
                static_cast<long long>(edge), what, expected, expected, seen, seen);
  }
  ++errors_;
}

void Harness::check(int64_t edge) {
  bool out_expected = false, event_expected = false;
  for (const Record& r : records_) {
    if (edge > r.visible_until) continue;
    if (edge == r.taken + kLatency - 1) event_expected = r.duty_event;
    if (edge == r.taken + kLatency) {
      if (dut_->hits_hold != r.hits_hold) fail(edge, "hits_hold", r.hits_hold, dut_->hits_hold);
      if (dut_->pulses_hold != r.pulses_hold)
        fail(edge, "pulses_hold", r.pulses_hold, dut_->pulses_hold);
      if (dut_->blanked_hold != r.blanked_hold)
        fail(edge, "blanked_hold", r.blanked_hold, dut_->blanked_hold);
      if (dut_->duty_hold != r.duty_hold) fail(edge, "duty_hold", r.duty_hold, dut_->duty_hold);
      if (dut_->duty_limited != r.duty_limited)
        fail(edge, "duty_limited", r.duty_limited, dut_->duty_limited);

      out_expected = true;
      if (!dut_->down_valid) {
        fail(edge, "down_valid", 1, 0);
        continue;
      }
      const int32_t re = int16_t(dut_->down_re), im = int16_t(dut_->down_im);
      const uint32_t tags = dut_->down_tags;
      const uint32_t want_tags = (r.out.tags.mark << 3) | (r.out.tags.apply << 2) |
                                 (r.out.tags.command << 1) | r.out.tags.win_end;
      if (re != r.out.x.re) fail(edge, "down re", r.out.x.re, re);
      if (im != r.out.x.im) fail(edge, "down im", r.out.x.im, im);
      if (tags != want_tags) fail(edge, "down tags", want_tags, tags);
      ++reached_.outputs;
      reached_.fill_outputs += r.step < kLookahead;
      reached_.marks += r.out.tags.mark;
      reached_.window_ends += r.out.tags.win_end;
      if (r.out.tags.apply) apply_pending_ = false;
    }
  }
  if (!out_expected && dut_->down_valid) fail(edge, "down_valid", 0, 1);
  if (dut_->duty_event != event_expected) fail(edge, "duty_event", event_expected, dut_->duty_event);
  if (dut_->down_engaged || dut_->down_reset_down) fail(edge, "engaged or reset_down", 0, 1);
  while (!records_.empty() &&
         (records_.front().taken + kLatency < edge || records_.front().visible_until < edge)) {
    records_.pop_front();
  }
}

int Harness::run() {
  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->up_valid = 0;
  staged_ = ifm::BlankCfg();
  staged_.pre = std::min<uint32_t>(staged_.pre, uint32_t(kLookahead - 1));
  drive_cfg();
  next_reset_ = long_run_ ? 900000 : 8000 + int64_t(rng_() % 40000);
  const long reset_every = long_run_ ? 20000L : std::max(20000L, samples_ / 4);

  int64_t edge = 0;
  for (; taken_ < samples_ || !records_.empty(); ++edge) {
    // reset port
    if (taken_ < samples_ && edge == next_reset_ && edge >= release_edge_) {
      begin_reset();
      next_reset_ = edge + reset_every / 2 + int64_t(rng_() % uint64_t(reset_every * 4));
    }
    dut_->rst_n = !(edge >= reset_edge_ && edge < release_edge_);
    if (model_reset_due_ && edge > reset_edge_ + 1) {
      model_.reset();
      step_ = 0;
      hits_hold_ = pulses_hold_ = blanked_hold_ = duty_hold_ = 0;
      line_marks_.clear();
      apply_pending_ = false;
      quiet_warm_up_ = chance(0.5);
      model_reset_due_ = false;
    }

    // samples, every three cycles or more, and a mark just ahead of a coming reset
    dut_->up_valid = 0;
    if (edge + 6 == next_reset_) mark_next_ = true;
    if (taken_ < samples_ && edge == next_sample_) {
      present(edge);
      const uint32_t kind = pick(0, 99);
      next_sample_ = edge + (kind < 70 ? 3 : kind < 98 ? pick(4, 6) : pick(10, 200));
    }

    dut_->clk = 0;
    dut_->eval();
    if (edge > 2) check(edge);
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    if (context_->gotError()) {
      std::printf("edge %lld: assertion failure or $error in the design\n",
                  static_cast<long long>(edge));
      ++errors_;
      break;
    }
    if (errors_ >= 20) break;
  }

  const long required[][2] = {
      {reached_.outputs, 1000},    {reached_.fill_outputs, 2 * kLookahead},
      {reached_.marks, 20},        {reached_.blanked, 100},
      {reached_.hits, 100},        {reached_.duty_events, 2},
      {reached_.applies, 20},      {reached_.pre_max, 1},
      {reached_.post_zero, 1},     {reached_.post_max, 1},
      {reached_.fixed, 1},         {reached_.disabled, 1},
      {reached_.limited, 100},     {reached_.resets, 2},
      {reached_.window_ends, 10},  {reached_.extremes, 2},
      {reached_.marks_lost, 1},    {reached_.warm_edges, 4},
      {reached_.wrap_points, long_run_ ? 24 : 0}};
  const char* names[] = {"outputs", "fill outputs", "marks", "blanked", "hits", "duty events",
                         "applies", "pre at LOOKAHEAD - 1", "post 0", "post 4095", "fixed mode",
                         "enable off", "limited samples", "resets", "window ends",
                         "full-scale parts", "marks lost to reset",
                         "strong samples at the end of warm-up",
                         "samples past 2^17 since reset"};
  int unreached = 0;
  for (size_t k = 0; k < sizeof(names) / sizeof(names[0]); ++k) {
    if (required[k][0] < required[k][1]) {
      std::printf("scenario not reached: %s %ld of %ld\n", names[k], required[k][0], required[k][1]);
      ++unreached;
    }
  }
  std::printf("lookahead %d seed %llu: %ld samples, %ld outputs (%ld fill), %ld marks, %ld hits, "
              "%ld blanked, %ld duty events, %ld applies, %ld resets, %ld marks lost to reset, "
              "%lld cycles\n",
              kLookahead, static_cast<unsigned long long>(seed_), taken_, reached_.outputs,
              reached_.fill_outputs, reached_.marks, reached_.hits, reached_.blanked,
              reached_.duty_events, reached_.applies, reached_.resets, reached_.marks_lost,
              static_cast<long long>(edge));
  if (errors_ || unreached) {
    std::printf("FAIL ifm-blank lookahead %d seed %llu: %d mismatches, %d scenarios not reached\n",
                kLookahead, static_cast<unsigned long long>(seed_), errors_, unreached);
    return 1;
  }
  std::printf("PASS ifm-blank lookahead %d seed %llu\n", kLookahead,
              static_cast<unsigned long long>(seed_));
  return 0;
}

uint64_t plusarg(int argc, char** argv, const char* name, uint64_t fallback) {
  const size_t len = std::strlen(name);
  for (int k = 1; k < argc; ++k) {
    if (argv[k][0] == '+' && std::strncmp(argv[k] + 1, name, len) == 0 && argv[k][len + 1] == '=') {
      return std::strtoull(argv[k] + len + 2, nullptr, 0);
    }
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const uint64_t seed = plusarg(argc, argv, "seed", 1);
  const long samples = long(plusarg(argc, argv, "samples", 120000));
  const bool long_run = plusarg(argc, argv, "long", 0) != 0;
  int rc;
  {
    Harness harness(context.get(), seed, samples, long_run);
    rc = harness.run();
  }
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  return rc;
}
