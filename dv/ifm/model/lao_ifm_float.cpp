#include "lao_ifm_float.h"

#include <algorithm>
#include <cmath>

namespace ifm {

namespace {

// ZLIM as a squared magnitude, and the limit of one update per part
const double kZeroLimit = 1.0 - std::ldexp(1.0, -12);
const double kStepLimit = std::ldexp(1.0, -14);
const uint32_t kPulseRun = 1024;

int lead(double value) {
  if (value < 2.0) return 0;
  return std::ilogb(value);
}

double limit(double value, double bound) { return std::min(std::max(value, -bound), bound); }

}  // namespace

// NOTCH STAGE
void FloatNotch::reset() {
  const bool frozen = frozen_;
  *this = FloatNotch(index_);
  frozen_ = frozen;
}

void FloatNotch::freeze(bool frozen) {
  frozen_ = frozen;
  if (frozen) dz1_ = dz2_ = 0.0;
}

bool FloatNotch::seed(Complex zero) {
  dz1_ = dz2_ = 0.0;
  if (std::norm(zero) >= kZeroLimit) return false;
  z_ = zero;
  return true;
}

FloatNotch::Io FloatNotch::step(const Io& in, const NotchCfg& cfg) {
  const bool enabled = index_ < cfg.stages;
  const bool old_engaged = engaged_;
  bool was_reset = false;
  if (in.reset || !enabled) {
    reset();
    was_reset = true;
  }

  // filter
  const Complex p = z_ * x1p_;
  const Complex q = p - std::ldexp(1.0, -cfg.pole_shift) * p;
  const Complex x1 = in.x + q;
  const Complex y = x1 - p;

  // power and pulse
  const double m = std::norm(in.x);
  const bool over = pw_ >= 1.0 && m > pw_ * std::ldexp(1.0, cfg.pulse_shift);
  run_ = over ? std::min(run_ + 1, kPulseRun) : 0;
  pulse_ = over && run_ < kPulseRun;

  // engagement on the zero used by the filter
  const double zz = std::norm(z_) * 65536.0;
  if (enabled && in.engaged && !pulse_) {
    if (!engaged_) {
      count_ = zz >= cfg.on_thr ? count_ + 1 : 0;
      if (count_ >= cfg.eng_count) engaged_ = true, count_ = 0;
    } else {
      count_ = zz < cfg.off_thr ? count_ + 1 : 0;
      if (count_ >= cfg.dis_count) engaged_ = false, count_ = 0;
    }
  }
  if (!in.engaged) engaged_ = false, count_ = 0;

  Io out;
  out.x = engaged_ ? y : in.x;
  out.engaged = engaged_;
  out.reset = was_reset || (old_engaged && !engaged_);
  engage_event_ = engaged_ && (!old_engaged || was_reset);
  disengage_event_ = old_engaged && (was_reset || !engaged_);

  // zero update, two samples late
  if (enabled) {
    if (std::norm(z_) >= kZeroLimit) z_ -= std::ldexp(1.0, -14) * z_;
    else z_ += dz2_;
  }
  dz2_ = dz1_;
  if (enabled && in.engaged && !frozen_ && !pulse_) {
    const Complex gradient = y * std::conj(x1p_);
    const double scale = std::ldexp(1.0, -(cfg.step_shift + lead(pw_)));
    dz1_ = Complex(limit(gradient.real() * scale, kStepLimit), limit(gradient.imag() * scale, kStepLimit));
  } else {
    dz1_ = 0.0;
  }

  // power estimate and filter state
  if (enabled && !pulse_) pw_ += (m - pw_) / 256.0;
  x1p_ = enabled ? x1 : 0.0;
  return out;
}

// BLANKER
FloatBlanker::FloatBlanker(int lookahead) : lookahead_(lookahead), line_(lookahead) {}

void FloatBlanker::reset() {
  const std::vector<Item> line = line_;
  *this = FloatBlanker(lookahead_);
  line_ = line;  // the line's data is not reset
}

FloatBlanker::Out FloatBlanker::step(Complex x, bool mark, const BlankCfg& cfg) {
  const uint64_t lookahead = uint64_t(lookahead_);
  const uint64_t slot = index_ % lookahead;

  // output side for sample index - L, which leaves the slot that sample index takes
  Out out;
  if (fill_ < lookahead) {
    out.fill = true;
  } else {
    const Item& item = line_[slot];
    const bool want = item.blank;
    const bool blanked = want && duty_count_ < cfg.duty_max;
    if (blanked) ++duty_count_;
    if (want && !blanked && !duty_seen_) ++duty_events_, duty_seen_ = true;
    out.x = blanked ? Complex(0.0) : item.x;
    out.mark = item.mark;
    out.blanked = blanked;
    blanked_ += blanked;
  }
  if (++duty_position_ == (uint64_t(1) << cfg.duty_shift)) {
    duty_position_ = 0;
    duty_count_ = 0;
    duty_seen_ = false;
  }
  const bool limited = duty_count_ >= cfg.duty_max;

  // detection side
  const double re = std::fabs(x.real()), im = std::fabs(x.imag());
  const double mag = std::max(re, im) + 0.5 * std::min(re, im);
  const double threshold = cfg.fixed ? cfg.thr / 64.0 : floor_ * cfg.ratio / 16.0;
  const bool warm = index_ < (uint64_t(1) << cfg.floor_shift);
  const bool hit = !warm && mag > threshold;
  const bool post_blank = hit || post_count_ > 0;
  const bool quiet = !hit && post_count_ == 0;
  if (hit) post_count_ = std::max<uint32_t>(post_count_ > 0 ? post_count_ - 1 : 0, cfg.post);
  else if (post_count_ > 0) --post_count_;
  if (warm || quiet || limited) floor_ += (mag - floor_) * std::ldexp(1.0, -cfg.floor_shift);

  line_[slot] = Item{x, mark, cfg.enable && post_blank};
  if (cfg.enable && hit) {
    const uint64_t reach = std::min<uint64_t>({cfg.pre, lookahead - 1, index_});
    for (uint64_t j = 1; j <= reach; ++j) line_[(index_ - j) % lookahead].blank = true;
  }
  hits_ += hit;
  pulses_ += hit && !prev_hit_;
  prev_hit_ = hit;
  ++index_;
  fill_ = std::min(fill_ + 1, lookahead);
  return out;
}

// FRONT END
FloatFront::FloatFront(int num_notch, int lookahead, const Cfg& cfg)
    : cfg_(cfg), blanker_(lookahead) {
  for (int k = 0; k < num_notch; ++k) stages_.emplace_back(k);
  reset();
}

void FloatFront::reset() {
  for (auto& stage : stages_) stage.reset();
  blanker_.reset();
  engage_events.assign(stages_.size(), 0);
  disengage_events.assign(stages_.size(), 0);
  first_engage.assign(stages_.size(), -1);
  samples_ = 0;
}

unsigned FloatFront::engaged_mask() const {
  unsigned mask = 0;
  for (size_t k = 0; k < stages_.size(); ++k) mask |= unsigned(stages_[k].engaged()) << k;
  return mask;
}

FloatFront::Out FloatFront::step(double in_i, double in_q, bool mark) {
  FloatNotch::Io io;
  io.x = Complex(in_i, in_q);
  for (size_t k = 0; k < stages_.size(); ++k) {
    io = stages_[k].step(io, cfg_.notch);
    if (stages_[k].engage_event()) {
      ++engage_events[k];
      if (first_engage[k] < 0) first_engage[k] = int64_t(samples_);
    }
    disengage_events[k] += stages_[k].disengage_event();
  }

  const FloatBlanker::Out line = blanker_.step(io.x, mark, cfg_.blank);
  Out out;
  out.fill = line.fill;
  out.mark = line.mark;
  out.blanked = line.blanked;
  out.x = line.x * (double(cfg_.gain.mant) * std::ldexp(1.0, 6 - cfg_.gain.shift));
  ++samples_;
  return out;
}

}  // namespace ifm
