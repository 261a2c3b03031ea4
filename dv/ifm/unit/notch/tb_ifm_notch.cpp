// Unit testbench of one notch stage against ifm::NotchStage, sample by sample.

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vtb_ifm_notch.h"
#include "lao_ifm_model.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 6;
constexpr int kQuietEdges = 10;  // the gradient and zero_mag settle within this many edges
constexpr int32_t kStreamMax = 32767;
constexpr int32_t kStreamMin = -32768;
constexpr double kPi = 3.14159265358979323846;

struct Expected {
  uint64_t due = 0;  // edge after which the sample is on down
  ifm::Sample out;
  bool engage = false, disengage = false, saturated = false;
  bool window_end = false;
  uint32_t hold = 0;
};

// Stimulus of one segment of the random test.
struct Segment {
  int kind = 0;  // 0 tone, 1 noise, 2 pulses, 3 full scale, 4 two tones, 5 silence, 6 power step
  double amplitude = 0, amplitude2 = 0, freq = 0, freq2 = 0, noise = 0;
  int flags = 0;  // 0 as stage 0 sees them, 1 slow toggles, 2 random
  int spacing = 0;  // 0 always 3, 1 random 3 to 6
  double apply_rate = 0, command_rate = 0, gap_rate = 0;
  int length = 0;
};

int32_t clamp_stream(double v) {
  long r = std::lround(v);
  return static_cast<int32_t>(std::clamp<long>(r, kStreamMin, kStreamMax));
}

int32_t sign_extend(uint32_t v, int bits) {
  uint32_t m = 1u << (bits - 1);
  v &= (1u << bits) - 1;
  return static_cast<int32_t>((v ^ m)) - static_cast<int32_t>(m);
}

class Bench {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : ctx_(ctx), top_(new Vtb_ifm_notch(ctx)), stage_(read_stage(top_.get())), rng_(seed),
        model_(stage_) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->up_valid = 0;
    drive_cfg(ifm::NotchCfg{});
    drive_cmd(ifm::StageCmd{});
    top_->eval();
  }

  ~Bench() { top_->final(); }

  int errors() const { return errors_; }

  // RESET
  void reset(int edges) {
    top_->rst_n = 0;
    top_->up_valid = 0;
    uint64_t entry = edge_ + 1;
    // Samples due in the two edges before the registered reset reaches the logic still leave.
    while (!expect_.empty() && expect_.back().due >= entry + 2) expect_.pop_back();
    for (int i = 0; i < edges; ++i) tick();
    model_.reset();
    enabled_ = true;
    top_->rst_n = 1;
    tick();
    tick();
    checking_ = true;
    ++resets_;
  }

  // RANDOM TEST
  void run_random(int samples) {
    reset(5);
    int done = 0;
    while (done < samples && errors_ < 20) {
      Segment seg = draw_segment();
      for (int n = 0; n < seg.length && done < samples && errors_ < 20; ++n, ++done) {
        if (uniform() < 1.0 / 4000) reset(3 + static_cast<int>(rng_() % 4));
        send(draw_sample(seg, n), seg);
      }
    }
    drain();
  }

  // CLEAN TONE
  // A tone at J/N far above the noise with the reset settings, as stage 0 would see it.
  bool run_tone(int samples) {
    reset(5);
    const double freq = 0.1234 * 2 * kPi;
    const double amplitude = 40 * 64;
    std::normal_distribution<double> dither(0.0, 0.5);
    Segment seg;
    seg.spacing = 0;
    int engaged_at = -1;
    int engages = 0, disengages = 0;
    double power_in = 0, power_out = 0;
    for (int n = 0; n < samples && errors_ == 0; ++n) {
      Stim s;
      s.x.re = 64 * std::lround(amplitude / 64 * std::cos(freq * n) + dither(rng_));
      s.x.im = 64 * std::lround(amplitude / 64 * std::sin(freq * n) + dither(rng_));
      s.engaged = true;
      s.reset_down = false;
      send(s, seg);
      const ifm::Sample& out = last_out_;
      if (model_.engage_event()) {
        ++engages;
        if (engaged_at < 0) engaged_at = n;
      }
      if (model_.disengage_event()) ++disengages;
      if (n >= samples - 4096) {
        power_in += double(s.x.re) * s.x.re + double(s.x.im) * s.x.im;
        power_out += double(out.x.re) * out.x.re + double(out.x.im) * out.x.im;
      }
    }
    drain();
    for (int i = 0; i < kQuietEdges; ++i) tick();
    check_live();
    double angle = std::atan2(double(top_->zero_im), double(top_->zero_re));
    double angle_error = std::remainder(angle - freq, 2 * kPi);
    double depth_db = 10 * std::log10(std::max(power_out, 1.0) / power_in);
    std::printf("tone: engaged at sample %d, engages %d, disengages %d, zero %d %d (|z|^2 %u/65536), "
                "angle error %.4f rad, depth %.1f dB\n",
                engaged_at, engages, disengages, int(top_->zero_re), int(top_->zero_im),
                unsigned(top_->zero_mag), angle_error, depth_db);
    bool ok = true;
    if (engaged_at < 0 || engages != 1 || disengages != 0 || !top_->engaged) {
      std::printf("ERROR tone: the stage did not engage once and stay engaged\n");
      ok = false;
    }
    if (top_->zero_mag < 0xC000) {
      std::printf("ERROR tone: |z|^2 below ON_THR at the end\n");
      ok = false;
    }
    if (std::fabs(angle_error) > 0.01) {
      std::printf("ERROR tone: zero angle off the tone by more than 0.01 rad\n");
      ok = false;
    }
    if (depth_db > -20) {
      std::printf("ERROR tone: tone suppressed by less than 20 dB\n");
      ok = false;
    }
    return ok;
  }

  // Counts that show the random test reached what it is for.
  bool reached_all() const {
    struct Need {
      const char* name;
      long have;
    } needs[] = {{"outputs", outputs_},
                 {"engage events", engages_},
                 {"disengage events", disengages_},
                 {"saturated samples", saturations_},
                 {"pulses", pulses_},
                 {"pulse runs past the limit", pulse_limits_},
                 {"applies", applies_},
                 {"freeze commands", ops_[1]},
                 {"release commands", ops_[2]},
                 {"seeds taken", seeds_taken_},
                 {"seeds refused", seeds_refused_},
                 {"reset commands", ops_[4]},
                 {"cascade resets", cascade_resets_},
                 {"disabled samples", disabled_},
                 {"window ends", windows_},
                 {"quiet checks", quiet_checks_},
                 {"port resets", resets_}};
    bool ok = true;
    for (const Need& need : needs) {
      if (need.have == 0) {
        std::printf("ERROR random: no %s in this run\n", need.name);
        ok = false;
      }
    }
    return ok;
  }

  void summary(const char* test, uint32_t seed) const {
    std::printf("%s stage %d seed %u: %ld outputs, %ld engage, %ld disengage, %ld saturated, %ld pulses, %ld past "
                "the run limit, %ld applies, commands %ld/%ld/%ld/%ld, seeds taken %ld refused %ld, %ld cascade "
                "resets, %ld port resets, %ld windows, %ld quiet checks\n",
                test, stage_, seed, outputs_, engages_, disengages_, saturations_, pulses_,
                pulse_limits_, applies_,
                ops_[1], ops_[2], ops_[3], ops_[4], seeds_taken_, seeds_refused_,
                cascade_resets_, resets_, windows_, quiet_checks_);
  }

 private:
  struct Stim {
    ifm::Cplx x;
    ifm::Tags tags;
    bool engaged = true, reset_down = false;
  };

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  // SETTINGS AND COMMANDS
  ifm::NotchCfg draw_cfg() {
    ifm::NotchCfg c;
    auto edge_or = [&](int lo, int hi) {
      double u = uniform();
      return u < 0.15 ? lo : u < 0.3 ? hi : pick(lo, hi);
    };
    c.pole_shift = edge_or(2, 10);
    c.step_shift = uniform() < 0.5 ? pick(8, 12) : edge_or(8, 20);
    c.pulse_shift = edge_or(0, 15);
    c.stages = uniform() < 0.85 ? pick(stage_ + 1, 4) : pick(0, stage_);
    auto thr = [&](uint32_t typical) -> uint32_t {
      double u = uniform();
      return u < 0.1 ? 0 : u < 0.2 ? 0xFFFF : u < 0.6 ? typical : uint32_t(pick(0, 0xFFFF));
    };
    c.on_thr = thr(0xC000);
    c.off_thr = thr(0x8000);
    auto count = [&]() -> uint32_t {
      double u = uniform();
      return u < 0.5 ? pick(1, 16) : u < 0.8 ? pick(17, 2000) : u < 0.9 ? (u < 0.85 ? 1 : 65535)
                                                                         : pick(1, 65535);
    };
    c.eng_count = count();
    c.dis_count = count();
    return c;
  }

  ifm::StageCmd draw_cmd() {
    ifm::StageCmd c;
    c.stage = uniform() < 0.6 ? stage_ : pick(0, 3);
    c.op = static_cast<ifm::Op>(pick(1, 4));
    double u = uniform();
    if (u < 0.4) {
      double r = std::sqrt(uniform()) * 0.999, a = uniform() * 2 * kPi;
      c.seed_re = int32_t(std::lround(r * std::cos(a) * 262144));
      c.seed_im = int32_t(std::lround(r * std::sin(a) * 262144));
    } else if (u < 0.7) {
      // on both sides of the limit 1 - 2^-12
      double r = std::sqrt(1.0 - 1.0 / 4096) + (uniform() - 0.5) * 4e-6, a = uniform() * 2 * kPi;
      c.seed_re = int32_t(std::lround(r * std::cos(a) * 262144));
      c.seed_im = int32_t(std::lround(r * std::sin(a) * 262144));
    } else {
      c.seed_re = sign_extend(rng_(), 20);
      c.seed_im = sign_extend(rng_(), 20);
    }
    return c;
  }

  void drive_cfg(const ifm::NotchCfg& c) {
    staged_cfg_ = c;
    top_->cfg_pole_shift = c.pole_shift;
    top_->cfg_step_shift = c.step_shift;
    top_->cfg_pulse_shift = c.pulse_shift;
    top_->cfg_stages = c.stages;
    top_->cfg_on_thr = c.on_thr;
    top_->cfg_off_thr = c.off_thr;
    top_->cfg_eng_count = c.eng_count;
    top_->cfg_dis_count = c.dis_count;
  }

  void drive_cmd(const ifm::StageCmd& c) {
    staged_cmd_ = c;
    top_->cmd_stage = c.stage;
    top_->cmd_op = static_cast<int>(c.op);
    top_->cmd_seed_re = static_cast<uint32_t>(c.seed_re) & 0xFFFFF;
    top_->cmd_seed_im = static_cast<uint32_t>(c.seed_im) & 0xFFFFF;
  }

  // STIMULUS
  Segment draw_segment() {
    Segment s;
    s.kind = pick(0, 6);
    s.amplitude = std::exp(std::log(64.0) + uniform() * std::log(30000.0 / 64));
    s.amplitude2 = s.amplitude * (0.1 + 0.9 * uniform());
    s.freq = (uniform() - 0.5) * 2 * kPi;
    s.freq2 = (uniform() - 0.5) * 2 * kPi;
    s.noise = uniform() < 0.3 ? 0.0 : std::exp(std::log(4.0) + uniform() * std::log(2000.0));
    s.flags = pick(0, 2);
    s.spacing = pick(0, 1);
    s.apply_rate = uniform() < 0.3 ? 0.0 : uniform() < 0.5 ? 0.002 : 0.02;
    s.command_rate = uniform() < 0.3 ? 0.0 : uniform() < 0.5 ? 0.002 : 0.02;
    s.gap_rate = uniform() < 0.5 ? 0.0 : 0.01;
    s.length = pick(200, 3000);
    if (s.kind == 6) {
      // no reset of the stage during the run
      s.length = pick(4200, 5000);
      s.flags = 0;
      s.apply_rate = s.command_rate = 0;
    }
    return s;
  }

  Stim draw_sample(const Segment& seg, int n) {
    Stim s;
    std::normal_distribution<double> noise(0.0, seg.noise > 0 ? seg.noise : 1e-9);
    double re = noise(rng_), im = noise(rng_);
    switch (seg.kind) {
      case 0:
        re += seg.amplitude * std::cos(seg.freq * n);
        im += seg.amplitude * std::sin(seg.freq * n);
        break;
      case 2:
        if (n % 211 < 12) {
          re += 30000 * std::cos(0.7 * n);
          im += 30000 * std::sin(0.7 * n);
        }
        break;
      case 3: {
        const int32_t ends[] = {kStreamMax, kStreamMin, kStreamMax - 1, kStreamMin + 1};
        re = uniform() < 0.8 ? ends[pick(0, 3)] : re + pick(kStreamMin, kStreamMax);
        im = uniform() < 0.8 ? ends[pick(0, 3)] : im + pick(kStreamMin, kStreamMax);
        break;
      }
      case 4:
        re += seg.amplitude * std::cos(seg.freq * n) + seg.amplitude2 * std::cos(seg.freq2 * n);
        im += seg.amplitude * std::sin(seg.freq * n) + seg.amplitude2 * std::sin(seg.freq2 * n);
        break;
      case 5:
        re = im = 0;
        break;
      case 6: {
        // A loud tone after quiet noise, more than 2^15 in power, so the run passes 1,023
        // samples under any PULSE_SHIFT. The quiet part is long enough for the estimate to fall
        // from full scale.
        std::normal_distribution<double> quiet(0.0, 64.0);
        re = n < 3000 ? quiet(rng_) : 30000 * std::cos(seg.freq * n);
        im = n < 3000 ? quiet(rng_) : 30000 * std::sin(seg.freq * n);
        break;
      }
      default:
        break;
    }
    s.x.re = clamp_stream(re);
    s.x.im = clamp_stream(im);

    s.tags.mark = uniform() < 0.1;
    s.tags.win_end = uniform() < 0.01;
    s.tags.apply = uniform() < seg.apply_rate;
    s.tags.command = uniform() < seg.command_rate;

    switch (seg.flags) {
      case 0:
        up_engaged_ = true;
        s.reset_down = false;
        break;
      case 1:
        s.reset_down = false;
        if (uniform() < 0.01) {
          up_engaged_ = !up_engaged_;
          s.reset_down = !up_engaged_;
        }
        if (uniform() < 0.003) s.reset_down = true;
        break;
      default:
        up_engaged_ = uniform() < 0.7;
        s.reset_down = uniform() < 0.1;
        break;
    }
    s.engaged = up_engaged_;
    return s;
  }

  // One sample through the model and into the stage, with its spacing before it.
  void send(const Stim& s, const Segment& seg) {
    int gap = seg.spacing == 0 ? 3 : pick(3, 6);
    if (seg.gap_rate > 0 && uniform() < seg.gap_rate) gap = pick(kQuietEdges + 2, 30);
    for (int i = 0; i < gap - 1; ++i) {
      idle_edge();
      if (i == kQuietEdges && edge_ >= last_capture_ + kQuietEdges) {
        check_live();
        ++quiet_checks_;
      }
    }

    // a tagged sample brings new staged settings or a new command
    if (s.tags.apply) drive_cfg(draw_cfg());
    if (s.tags.command) drive_cmd(draw_cmd());

    ifm::Sample in;
    in.x = s.x;
    in.tags = s.tags;
    in.engaged = s.engaged;
    in.reset_down = s.reset_down;
    bool seed_here = s.tags.command && staged_cmd_.stage == stage_ &&
                     staged_cmd_.op == ifm::Op::seed;

    Expected e;
    e.out = model_.step(in, staged_cfg_, staged_cmd_);
    e.engage = model_.engage_event();
    e.disengage = model_.disengage_event();
    e.saturated = model_.saturated();
    e.window_end = s.tags.win_end;
    e.hold = model_.window_count();
    last_out_ = e.out;

    // coverage of the run
    bool enabled = s.tags.apply ? staged_cfg_.stages > stage_ : enabled_;
    if (s.tags.apply) {
      enabled_ = enabled;
      ++applies_;
    }
    if (!enabled) ++disabled_;
    if (s.tags.command && staged_cmd_.stage == stage_ && enabled) {
      ++ops_[static_cast<int>(staged_cmd_.op)];
      if (seed_here) {
        int64_t mag = int64_t(staged_cmd_.seed_re) * staged_cmd_.seed_re +
                      int64_t(staged_cmd_.seed_im) * staged_cmd_.seed_im;
        if (mag < (int64_t(1) << 36) - (int64_t(1) << 24)) ++seeds_taken_;
        else ++seeds_refused_;
      }
    }
    if (s.reset_down && enabled) ++cascade_resets_;
    if (s.tags.win_end) ++windows_;
    if (e.engage) ++engages_;
    if (e.disengage) ++disengages_;
    if (e.saturated) ++saturations_;
    if (model_.pulse_run() > 0 && model_.pulse_run() < 1024) ++pulses_;
    if (model_.pulse_run() == 1024) ++pulse_limits_;

    top_->up_valid = 1;
    top_->up_re = static_cast<uint16_t>(s.x.re);
    top_->up_im = static_cast<uint16_t>(s.x.im);
    top_->up_tags = (s.tags.mark ? 8 : 0) | (s.tags.apply ? 4 : 0) | (s.tags.command ? 2 : 0) |
                    (s.tags.win_end ? 1 : 0);
    top_->up_engaged = s.engaged;
    top_->up_reset_down = s.reset_down;
    e.due = edge_ + kLatency;
    expect_.push_back(e);
    tick();
    last_capture_ = edge_;
    if (s.tags.apply || s.tags.command) last_tag_ = edge_;
    top_->up_valid = 0;
  }

  void idle_edge() {
    // Between tags the staged inputs may change at any time and must not reach the stage.
    if (edge_ >= last_tag_ + kLatency && uniform() < 0.05) {
      if (uniform() < 0.5) drive_cfg(draw_cfg());
      else drive_cmd(draw_cmd());
    }
    tick();
  }

  void drain() {
    for (int i = 0; i < kLatency + 4; ++i) idle_edge();
    if (!expect_.empty()) {
      std::printf("ERROR %zu samples never left the stage\n", expect_.size());
      ++errors_;
    }
  }

  // CLOCK AND CHECKS
  void tick() {
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++edge_;
    if (checking_) check_outputs();
    top_->clk = 0;
    top_->eval();
    ctx_->timeInc(1);
    if (ctx_->gotError() || ctx_->gotFinish()) {
      if (errors_ == 0) std::printf("ERROR the simulation stopped at edge %lu\n", edge_);
      ++errors_;
      ctx_->gotError(false);
      ctx_->gotFinish(false);
    }
  }

  void fail(const char* what, long expected, long seen) {
    ++errors_;
    if (errors_ <= 20)
      std::printf("ERROR edge %lu: %s expected %ld seen %ld\n", edge_, what, expected, seen);
  }

  void check_outputs() {
    // sat_hold takes the count of a window-end sample one edge after the sample leaves
    if (hold_due_) {
      hold_due_ = false;
      if (top_->sat_hold != hold_) fail("sat_hold", hold_, long(top_->sat_hold));
    }
    bool due = !expect_.empty() && expect_.front().due == edge_;
    if (!expect_.empty() && expect_.front().due < edge_) {
      fail("output edge", long(expect_.front().due), long(edge_));
      expect_.pop_front();
      return;
    }
    if (top_->down_valid != due) {
      fail("down_valid", due, top_->down_valid);
      if (due) expect_.pop_front();
      return;
    }
    if (!due) {
      if (top_->engage_event || top_->disengage_event || top_->sat_event)
        fail("event without a sample", 0, 1);
      return;
    }
    const Expected e = expect_.front();
    expect_.pop_front();
    ++outputs_;
    int tags = (e.out.tags.mark ? 8 : 0) | (e.out.tags.apply ? 4 : 0) |
               (e.out.tags.command ? 2 : 0) | (e.out.tags.win_end ? 1 : 0);
    if (int16_t(top_->down_re) != e.out.x.re) fail("down re", e.out.x.re, int16_t(top_->down_re));
    if (int16_t(top_->down_im) != e.out.x.im) fail("down im", e.out.x.im, int16_t(top_->down_im));
    if (top_->down_tags != tags) fail("down tags", tags, top_->down_tags);
    if (top_->down_engaged != e.out.engaged) fail("down engaged", e.out.engaged, top_->down_engaged);
    if (top_->down_reset_down != e.out.reset_down)
      fail("down reset_down", e.out.reset_down, top_->down_reset_down);
    if (top_->engage_event != e.engage) fail("engage event", e.engage, top_->engage_event);
    if (top_->disengage_event != e.disengage)
      fail("disengage event", e.disengage, top_->disengage_event);
    if (top_->sat_event != e.saturated) fail("saturation event", e.saturated, top_->sat_event);
    if (e.window_end) {
      hold_due_ = true;
      hold_ = e.hold;
    }
  }

  void check_live() {
    if (top_->engaged != model_.engaged()) fail("live engaged", model_.engaged(), top_->engaged);
    if (top_->frozen != model_.frozen()) fail("live frozen", model_.frozen(), top_->frozen);
    int32_t re = sign_extend(top_->zero_re, 20), im = sign_extend(top_->zero_im, 20);
    if (re != model_.zero_re()) fail("live zero re", model_.zero_re(), re);
    if (im != model_.zero_im()) fail("live zero im", model_.zero_im(), im);
    if (top_->zero_mag != model_.zero_mag()) fail("live zero_mag", model_.zero_mag(), top_->zero_mag);
  }

  static int read_stage(Vtb_ifm_notch* top) {
    top->eval();
    return top->stage_index;
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Vtb_ifm_notch> top_;
  int stage_;
  std::mt19937 rng_;
  ifm::NotchStage model_;
  std::deque<Expected> expect_;
  ifm::NotchCfg staged_cfg_;
  ifm::StageCmd staged_cmd_;
  ifm::Sample last_out_;
  uint64_t edge_ = 0, last_capture_ = 0, last_tag_ = 0;
  bool checking_ = false;
  bool hold_due_ = false;
  uint32_t hold_ = 0;
  bool up_engaged_ = true;
  bool enabled_ = true;
  int errors_ = 0;
  long outputs_ = 0, engages_ = 0, disengages_ = 0, saturations_ = 0, applies_ = 0;
  long pulses_ = 0, pulse_limits_ = 0;
  long ops_[5] = {0, 0, 0, 0, 0};
  long seeds_taken_ = 0, seeds_refused_ = 0, cascade_resets_ = 0, disabled_ = 0, windows_ = 0;
  long quiet_checks_ = 0, resets_ = 0;
};

long plusarg(VerilatedContext* ctx, const char* name, long fallback) {
  std::string key = std::string(name) + "=";
  const char* arg = ctx->commandArgsPlusMatch(key.c_str());
  if (!arg || !*arg) return fallback;
  return std::strtol(arg + 1 + key.size(), nullptr, 10);
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  uint32_t seed = static_cast<uint32_t>(plusarg(ctx.get(), "seed", 1));
  std::string test = "random";
  if (const char* arg = ctx->commandArgsPlusMatch("test="); arg && *arg) test = arg + 6;

  Bench bench(ctx.get(), seed);
  bool ok = false;
  if (test == "random") {
    bench.run_random(static_cast<int>(plusarg(ctx.get(), "samples", 40000)));
    bench.summary("random", seed);
    ok = bench.reached_all() && bench.errors() == 0;
  } else if (test == "tone") {
    ok = bench.run_tone(static_cast<int>(plusarg(ctx.get(), "samples", 60000)));
    ok = ok && bench.errors() == 0;
  } else {
    std::printf("ERROR unknown test %s\n", test.c_str());
  }
#if VM_COVERAGE
  ctx->coveragep()->write();
#endif
  std::printf("%s ifm-notch %s seed %u\n", ok ? "PASS" : "FAIL", test.c_str(), seed);
  return ok ? 0 : 1;
}
