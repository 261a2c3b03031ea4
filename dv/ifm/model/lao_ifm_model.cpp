#include "lao_ifm_model.h"

#include <algorithm>
#include <cstdlib>

namespace ifm {

namespace {

// ARITHMETIC HELPERS
int64_t sat(int64_t v, int width, bool& clamped) {
  const int64_t hi = (int64_t(1) << (width - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (width - 1));
  if (v > hi) {
    clamped = true;
    return hi;
  }
  if (v < lo) {
    clamped = true;
    return lo;
  }
  return v;
}

int64_t rnd(int64_t v, int k) { return (v + (int64_t(1) << (k - 1))) >> k; }

int64_t wrap(int64_t v, int width) {
  const int64_t span = int64_t(1) << width;
  int64_t w = v & (span - 1);
  if (w >= span / 2) w -= span;
  return w;
}

int lead(uint64_t u) {
  int pos = 0;
  while (u > 1) {
    u >>= 1;
    ++pos;
  }
  return pos;
}

uint32_t field(uint32_t word, int lsb, int width) {
  return (word >> lsb) & ((width == 32) ? 0xFFFFFFFFu : ((1u << width) - 1));
}

template <typename T>
T clamp_to(T v, T lo, T hi) {
  return std::min(std::max(v, lo), hi);
}

const int64_t kZlim = (int64_t(1) << 36) - (int64_t(1) << 24);

}  // namespace

// REGISTER WORDS
RegWords reset_words(int num_notch) {
  RegWords w;
  w.notch_cfg = 0x00040F06u + (uint32_t(num_notch) << 24);
  w.notch_thr = 0x8000C000u;
  w.notch_count = 0x10000400u;
  w.blank_cfg = 0x000500C1u;
  w.blank_thr = 0x00001000u;
  w.blank_win = 0x00700070u;
  w.duty_cfg = 0x00400010u;
  w.out_gain = 0x00000D80u;
  w.stat_cfg = 0x00000010u;
  return w;
}

Cfg clamp_cfg(const RegWords& words, int num_notch, int lookahead) {
  Cfg c;
  c.notch.pole_shift = clamp_to<int>(field(words.notch_cfg, 0, 4), 2, 10);
  c.notch.step_shift = clamp_to<int>(field(words.notch_cfg, 8, 5), 8, 20);
  c.notch.pulse_shift = clamp_to<int>(field(words.notch_cfg, 16, 4), 0, 15);
  c.notch.stages = clamp_to<int>(field(words.notch_cfg, 24, 3), 0, num_notch);
  c.notch.on_thr = field(words.notch_thr, 0, 16);
  c.notch.off_thr = field(words.notch_thr, 16, 16);
  c.notch.eng_count = clamp_to<uint32_t>(field(words.notch_count, 0, 16), 1, 65535);
  c.notch.dis_count = clamp_to<uint32_t>(field(words.notch_count, 16, 16), 1, 65535);

  c.blank.enable = field(words.blank_cfg, 0, 1);
  c.blank.fixed = field(words.blank_cfg, 1, 1);
  c.blank.floor_shift = clamp_to<int>(field(words.blank_cfg, 4, 5), 4, 16);
  c.blank.ratio = field(words.blank_cfg, 12, 8);
  c.blank.thr = field(words.blank_thr, 0, 16);
  c.blank.pre = clamp_to<uint32_t>(field(words.blank_win, 0, 7), 0, uint32_t(lookahead - 1));
  c.blank.post = clamp_to<uint32_t>(field(words.blank_win, 16, 12), 0, 4095);
  c.blank.duty_shift = clamp_to<int>(field(words.duty_cfg, 0, 5), 8, 16);
  c.blank.duty_max = clamp_to<uint32_t>(field(words.duty_cfg, 8, 17), 0, 65536);

  c.gain.mant = field(words.out_gain, 0, 8);
  c.gain.shift = clamp_to<int>(field(words.out_gain, 8, 5), 7, 20);
  c.stat_shift = clamp_to<int>(field(words.stat_cfg, 0, 5), 8, 16);
  return c;
}

// NOTCH STAGE
NotchStage::NotchStage(int index) : index_(index) { reset(); }

void NotchStage::reset() {
  cfg_ = NotchCfg();
  clear_state();
  frozen_ = false;
  sat_count_ = 0;
  restart_count_ = false;
  saturated_ = engage_event_ = disengage_event_ = false;
}

void NotchStage::clear_state() {
  z_ = Cplx();
  x1p_ = Cplx();
  dz1_ = Cplx();
  dz2_ = Cplx();
  pw_ = 0;
  count_ = 0;
  run_ = 0;
  engaged_ = false;
}

Sample NotchStage::step(const Sample& in, const NotchCfg& staged, const StageCmd& cmd) {
  if (restart_count_) sat_count_ = 0;
  restart_count_ = false;

  // tags
  const bool old_engaged = engaged_;
  bool was_reset = false;
  if (in.tags.apply) cfg_ = staged;
  const bool enabled = index_ < cfg_.stages;
  if (in.reset_down || !enabled) {
    clear_state();
    was_reset = true;
  }
  if (in.tags.command && cmd.stage == index_ && enabled) {
    switch (cmd.op) {
      case Op::freeze:
        frozen_ = true;
        dz1_ = dz2_ = Cplx();
        break;
      case Op::release:
        frozen_ = false;
        break;
      case Op::seed:
        if (int64_t(cmd.seed_re) * cmd.seed_re + int64_t(cmd.seed_im) * cmd.seed_im < kZlim) {
          z_.re = cmd.seed_re;
          z_.im = cmd.seed_im;
        }
        dz1_ = dz2_ = Cplx();
        break;
      case Op::reset:
        clear_state();
        was_reset = true;
        break;
      default:
        break;
    }
  }
  const bool engaged_after_tags = engaged_;

  // filter
  bool clamped = false;
  const int64_t pr = rnd(int64_t(z_.re) * x1p_.re - int64_t(z_.im) * x1p_.im, 18);
  const int64_t pi = rnd(int64_t(z_.re) * x1p_.im + int64_t(z_.im) * x1p_.re, 18);
  const int r = cfg_.pole_shift;
  const int64_t qr = pr - (pr >> r);
  const int64_t qi = pi - (pi >> r);
  const int64_t x1r = sat(in.x.re + qr, 28, clamped);
  const int64_t x1i = sat(in.x.im + qi, 28, clamped);
  const int64_t yr = sat(x1r - pr, 16, clamped);
  const int64_t yi = sat(x1i - pi, 16, clamped);
  saturated_ = enabled && clamped;

  // power and pulse
  const uint64_t m = (uint64_t(int64_t(in.x.re) * in.x.re) + uint64_t(int64_t(in.x.im) * in.x.im)) >> 12;
  const bool over = (pw_ >> 8) != 0 && m > ((uint64_t(pw_) >> 8) << cfg_.pulse_shift);
  run_ = over ? std::min<uint32_t>(run_ + 1, 1024) : 0;
  const bool pulse = over && run_ < 1024;

  // engagement
  const int64_t zmag2 = int64_t(z_.re) * z_.re + int64_t(z_.im) * z_.im;
  const uint32_t zz = uint32_t(std::min<int64_t>(zmag2 >> 20, 65535));
  if (enabled && in.engaged && !pulse) {
    if (!engaged_) {
      count_ = (zz >= cfg_.on_thr) ? count_ + 1 : 0;
      if (count_ >= cfg_.eng_count) {
        engaged_ = true;
        count_ = 0;
      }
    } else {
      count_ = (zz < cfg_.off_thr) ? count_ + 1 : 0;
      if (count_ >= cfg_.dis_count) {
        engaged_ = false;
        count_ = 0;
      }
    }
  }
  if (!in.engaged) {
    engaged_ = false;
    count_ = 0;
  }
  engage_event_ = !engaged_after_tags && engaged_;
  disengage_event_ = (old_engaged && was_reset) || (engaged_after_tags && !engaged_);

  // output
  Sample out;
  out.tags = in.tags;
  out.x = engaged_ ? Cplx{int32_t(yr), int32_t(yi)} : in.x;
  out.engaged = engaged_;
  out.reset_down = was_reset || (old_engaged && !engaged_);

  // zero update
  if (enabled) {
    if (zmag2 >= kZlim) {
      z_.re -= z_.re >> 14;
      z_.im -= z_.im >> 14;
    } else {
      z_.re = int32_t(wrap(int64_t(z_.re) + dz2_.re, 20));
      z_.im = int32_t(wrap(int64_t(z_.im) + dz2_.im, 20));
    }
  }
  dz2_ = dz1_;
  const bool adapt = enabled && in.engaged && !frozen_ && !pulse;
  if (adapt) {
    const int e = lead(uint64_t(pw_) >> 8);
    const int shift = cfg_.step_shift + e - 6;
    const int64_t gr = yr * x1p_.re + yi * x1p_.im;
    const int64_t gi = yi * x1p_.re - yr * x1p_.im;
    dz1_.re = int32_t(clamp_to<int64_t>(rnd(gr, shift), -16, 16));
    dz1_.im = int32_t(clamp_to<int64_t>(rnd(gi, shift), -16, 16));
  } else {
    dz1_ = Cplx();
  }

  // power estimate and filter state
  if (enabled && !pulse) pw_ = uint32_t(int64_t(pw_) + ((int64_t(m << 8) - int64_t(pw_)) >> 8));
  x1p_ = enabled ? Cplx{int32_t(x1r), int32_t(x1i)} : Cplx();
  if (saturated_) ++sat_count_;
  if (in.tags.win_end) restart_count_ = true;
  return out;
}

bool NotchStage::saturated() const { return saturated_; }
bool NotchStage::engage_event() const { return engage_event_; }
bool NotchStage::disengage_event() const { return disengage_event_; }
bool NotchStage::engaged() const { return engaged_; }
bool NotchStage::frozen() const { return frozen_; }
int32_t NotchStage::zero_re() const { return z_.re; }
int32_t NotchStage::zero_im() const { return z_.im; }
uint32_t NotchStage::zero_mag() const {
  const int64_t zmag2 = int64_t(z_.re) * z_.re + int64_t(z_.im) * z_.im;
  return uint32_t(std::min<int64_t>(zmag2 >> 20, 65535));
}
uint32_t NotchStage::window_count() const { return sat_count_; }
uint32_t NotchStage::power() const { return pw_; }
uint32_t NotchStage::engage_count() const { return count_; }
uint32_t NotchStage::pulse_run() const { return run_; }
Cplx NotchStage::state() const { return x1p_; }
const NotchCfg& NotchStage::active() const { return cfg_; }

void NotchStage::load(const Cplx& zero, const Cplx& state) {
  z_ = zero;
  x1p_ = state;
}

// PULSE BLANKER
Blanker::Blanker(int lookahead) : lookahead_(lookahead), line_(size_t(lookahead)) { reset(); }

void Blanker::reset() {
  detect_ = BlankCfg();
  duty_ = BlankCfg();
  detect_.pre = std::min<uint32_t>(detect_.pre, uint32_t(lookahead_ - 1));
  fl_ = 0;
  index_ = 0;
  post_cnt_ = 0;
  prev_hit_ = false;
  for (auto& slot : line_) slot.blank = false;
  fill_ = 0;
  index_abs_ = 0;
  duty_pos_ = 0;
  duty_count_ = 0;
  duty_seen_ = false;
  hits_ = pulses_ = blanked_count_ = duty_events_ = 0;
  restart_detect_ = restart_output_ = false;
  duty_event_ = limited_ = hit_ = blanked_ = false;
}

uint32_t Blanker::magnitude(const Cplx& x) {
  const uint32_t a = uint32_t(std::min(std::abs(x.re), 32767));
  const uint32_t b = uint32_t(std::min(std::abs(x.im), 32767));
  return std::max(a, b) + (std::min(a, b) >> 1);
}

Sample Blanker::step(const Sample& in, const BlankCfg& staged) {
  if (restart_detect_) hits_ = pulses_ = 0;
  if (restart_output_) blanked_count_ = duty_events_ = 0;
  restart_detect_ = restart_output_ = false;

  // output side
  const size_t slot = size_t(index_abs_ % uint64_t(lookahead_));
  Sample out;
  duty_event_ = false;
  blanked_ = false;
  if (fill_ < uint32_t(lookahead_)) {
    out = Sample();
    out.engaged = false;
  } else {
    const Slot& leaving = line_[slot];
    if (leaving.sample.tags.apply) {
      duty_ = staged;
      duty_pos_ = 0;
      duty_count_ = 0;
      duty_seen_ = false;
    }
    const bool want = leaving.blank;
    blanked_ = want && duty_count_ < duty_.duty_max;
    if (blanked_) ++duty_count_;
    if (want && !blanked_ && !duty_seen_) {
      duty_event_ = true;
      duty_seen_ = true;
      ++duty_events_;
    }
    if (blanked_) ++blanked_count_;
    out = leaving.sample;
    if (blanked_) out.x = Cplx();
    if (out.tags.win_end) restart_output_ = true;
  }
  ++duty_pos_;
  if (duty_pos_ == (1u << duty_.duty_shift)) {
    duty_pos_ = 0;
    duty_count_ = 0;
    duty_seen_ = false;
  }
  limited_ = duty_count_ >= duty_.duty_max;

  // detection side
  if (in.tags.apply) {
    detect_ = staged;
    detect_.pre = std::min<uint32_t>(detect_.pre, uint32_t(lookahead_ - 1));
  }
  const uint32_t mag = magnitude(in.x);
  const uint64_t thr =
      detect_.fixed ? uint64_t(detect_.thr) : ((uint64_t(fl_) >> 16) * detect_.ratio) >> 4;
  const int k = detect_.floor_shift;
  const bool warm = index_ < (1u << k);
  hit_ = !warm && mag > thr;
  const bool post_blank = hit_ || post_cnt_ > 0;
  const bool quiet = !hit_ && post_cnt_ == 0;
  if (hit_) {
    post_cnt_ = std::max(post_cnt_ > 0 ? post_cnt_ - 1 : 0u, detect_.post);
  } else if (post_cnt_ > 0) {
    --post_cnt_;
  }
  if (warm || quiet || limited_) {
    fl_ = uint32_t(int64_t(fl_) + (((int64_t(mag) << 16) - int64_t(fl_)) >> k));
  }
  line_[slot].sample = in;
  line_[slot].blank = detect_.enable && post_blank;
  if (detect_.enable && hit_) {
    for (uint32_t j = 1; j <= detect_.pre; ++j) {
      line_[size_t((index_abs_ + uint64_t(lookahead_) - j) % uint64_t(lookahead_))].blank = true;
    }
  }
  if (hit_) ++hits_;
  if (hit_ && !prev_hit_) ++pulses_;
  prev_hit_ = hit_;
  if (index_ < 65536) ++index_;
  if (fill_ < uint32_t(lookahead_)) ++fill_;
  ++index_abs_;
  if (in.tags.win_end) restart_detect_ = true;
  return out;
}

bool Blanker::duty_event() const { return duty_event_; }
bool Blanker::duty_limited() const { return limited_; }
bool Blanker::hit() const { return hit_; }
bool Blanker::blanked() const { return blanked_; }
uint32_t Blanker::floor() const { return fl_; }
uint32_t Blanker::post_count() const { return post_cnt_; }
uint32_t Blanker::hits() const { return hits_; }
uint32_t Blanker::pulses() const { return pulses_; }
uint32_t Blanker::blanked_count() const { return blanked_count_; }
uint32_t Blanker::duty_events() const { return duty_events_; }
uint32_t Blanker::duty_count() const { return duty_count_; }
const BlankCfg& Blanker::detect_cfg() const { return detect_; }
const BlankCfg& Blanker::duty_cfg() const { return duty_; }

// OUTPUT STAGE
void OutStage::reset() {
  cfg_ = OutCfg();
  clips_ = 0;
  power_ = 0;
  restart_ = false;
}

OutStage::Out OutStage::step(const Sample& in, const OutCfg& staged) {
  if (restart_) clips_ = power_ = 0;
  restart_ = false;

  if (in.tags.apply) cfg_ = staged;
  bool clip_re = false, clip_im = false;
  const int64_t vr = int64_t(in.x.re) * cfg_.mant;
  const int64_t vi = int64_t(in.x.im) * cfg_.mant;
  const int64_t orr = sat(rnd(vr, cfg_.shift), 8, clip_re);
  const int64_t oi = sat(rnd(vi, cfg_.shift), 8, clip_im);

  Out out;
  out.i = int8_t(orr);
  out.q = int8_t(oi);
  out.mark = in.tags.mark;
  out.clip = clip_re || clip_im;
  out.tags = in.tags;
  if (out.clip) ++clips_;
  power_ += uint32_t(orr * orr + oi * oi);
  if (in.tags.win_end) restart_ = true;
  return out;
}

uint32_t OutStage::clips() const { return clips_; }
uint32_t OutStage::power() const { return power_; }
const OutCfg& OutStage::active() const { return cfg_; }

// WHOLE FRONT END
Front::Front(int num_notch, int lookahead)
    : num_notch_(num_notch), lookahead_(lookahead), blanker_(lookahead) {
  for (int k = 0; k < num_notch; ++k) stages_.emplace_back(k);
  reset();
}

void Front::reset() {
  for (auto& stage : stages_) stage.reset();
  blanker_.reset();
  out_.reset();
  stat_shift_ = Cfg().stat_shift;
  window_shift_ = stat_shift_;
  window_pos_ = 0;
  in_power_ = 0;
  seq_ = 0;
  pending_.clear();
  snapshots_.clear();
  events_ = Events();
}

OutStage::Out Front::step(int8_t in_i, int8_t in_q, const Tags& tags, const Cfg& staged,
                          const StageCmd& cmd) {
  // input stage
  Sample s;
  s.x = Cplx{int32_t(in_i) * 64, int32_t(in_q) * 64};
  s.tags = tags;
  if (tags.apply) stat_shift_ = staged.stat_shift;
  if (window_pos_ == 0) window_shift_ = stat_shift_;
  in_power_ += uint32_t(int32_t(in_i) * in_i + int32_t(in_q) * in_q);
  s.tags.win_end = window_pos_ == (1u << window_shift_) - 1;
  window_pos_ = s.tags.win_end ? 0 : window_pos_ + 1;
  s.engaged = true;
  s.reset_down = false;

  // notch cascade
  Events ev;
  for (auto& stage : stages_) {
    s = stage.step(s, staged.notch, cmd);
    ev.engage |= stage.engage_event();
    ev.disengage |= stage.disengage_event();
    ev.saturation |= stage.saturated();
  }

  // window counts of the input side, completed by this sample
  if (s.tags.win_end) {
    Snapshot part;
    part.in_power = in_power_;
    for (int k = 0; k < num_notch_; ++k) part.sat[size_t(k)] = stages_[size_t(k)].window_count();
    in_power_ = 0;
    pending_.push_back(part);
  }

  // blanker and output
  Sample leaving = blanker_.step(s, staged.blank);
  ev.duty = blanker_.duty_event();
  if (s.tags.win_end) {
    pending_.back().hits = blanker_.hits();
    pending_.back().pulses = blanker_.pulses();
  }
  OutStage::Out out = out_.step(leaving, staged.gain);
  ev.clip = out.clip;
  if (leaving.tags.win_end) {
    Snapshot snap = pending_.front();
    pending_.pop_front();
    snap.blanked = blanker_.blanked_count();
    snap.duty = blanker_.duty_events();
    snap.clip = out_.clips();
    snap.out_power = out_.power();
    snap.seq = ++seq_;
    snapshots_.push_back(snap);
    ev.snapshot = true;
  }
  events_ = ev;
  return out;
}

const std::vector<Snapshot>& Front::snapshots() const { return snapshots_; }
Front::Events Front::events() const { return events_; }
const NotchStage& Front::stage(int k) const { return stages_[size_t(k)]; }
bool Front::duty_limited() const { return blanker_.duty_limited(); }
const Blanker& Front::blanker() const { return blanker_; }
const OutStage& Front::out_stage() const { return out_; }
int Front::num_notch() const { return num_notch_; }
int Front::lookahead() const { return lookahead_; }

}  // namespace ifm
