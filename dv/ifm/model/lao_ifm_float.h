#pragma once

#include <complex>
#include <cstdint>
#include <vector>

#include "lao_ifm_model.h"

namespace ifm {

using Complex = std::complex<double>;

// One notch stage on the stream scale (input LSB), zero as a plain complex number.
class FloatNotch {
 public:
  struct Io {
    Complex x;
    bool engaged = true;  // stage before is engaged
    bool reset = false;   // stage before resets this stage with the sample
  };

  explicit FloatNotch(int index) : index_(index) {}
  void reset();
  Io step(const Io& in, const NotchCfg& cfg);

  void freeze(bool frozen);
  bool seed(Complex zero);  // refused at or beyond the limit of the zero

  Complex zero() const { return z_; }
  bool engaged() const { return engaged_; }
  bool frozen() const { return frozen_; }
  bool pulse() const { return pulse_; }
  double power() const { return pw_; }
  bool engage_event() const { return engage_event_; }
  bool disengage_event() const { return disengage_event_; }

 private:
  int index_;
  Complex z_ = 0.0, x1p_ = 0.0, dz1_ = 0.0, dz2_ = 0.0;
  double pw_ = 0.0;
  uint32_t count_ = 0;
  uint32_t run_ = 0;  // samples over the pulse level in a row
  bool engaged_ = false, frozen_ = false, pulse_ = false;
  bool engage_event_ = false, disengage_event_ = false;
};

// Pulse blanker with its look-ahead line, windows and duty limit.
class FloatBlanker {
 public:
  struct Item {
    Complex x;
    bool mark = false;
    bool blank = false;
  };
  struct Out {
    Complex x;
    bool mark = false;
    bool blanked = false;
    bool fill = false;  // no sample of this stream yet
  };

  explicit FloatBlanker(int lookahead);
  void reset();
  Out step(Complex x, bool mark, const BlankCfg& cfg);

  double floor() const { return floor_; }
  uint64_t hits() const { return hits_; }
  uint64_t pulses() const { return pulses_; }
  uint64_t blanked() const { return blanked_; }
  uint64_t duty_events() const { return duty_events_; }

 private:
  int lookahead_;
  std::vector<Item> line_;
  uint64_t index_ = 0, fill_ = 0;
  double floor_ = 0.0;
  uint32_t post_count_ = 0;
  bool prev_hit_ = false;
  uint64_t duty_position_ = 0, duty_count_ = 0;
  bool duty_seen_ = false;
  uint64_t hits_ = 0, pulses_ = 0, blanked_ = 0, duty_events_ = 0;
};

class FloatFront {
 public:
  struct Out {
    Complex x;  // output LSB, neither rounded nor saturated
    bool mark = false;
    bool blanked = false;
    bool fill = false;
  };

  FloatFront(int num_notch, int lookahead, const Cfg& cfg = Cfg());
  void reset();
  void set_cfg(const Cfg& cfg) { cfg_ = cfg; }
  Out step(double in_i, double in_q, bool mark = false);

  const FloatNotch& stage(int k) const { return stages_[k]; }
  FloatNotch& stage(int k) { return stages_[k]; }
  int num_notch() const { return int(stages_.size()); }
  unsigned engaged_mask() const;
  const FloatBlanker& blanker() const { return blanker_; }

  // per stage, since reset
  std::vector<uint64_t> engage_events, disengage_events;
  std::vector<int64_t> first_engage;  // input sample, -1 if never
  uint64_t samples() const { return samples_; }

 private:
  Cfg cfg_;
  std::vector<FloatNotch> stages_;
  FloatBlanker blanker_;
  uint64_t samples_ = 0;
};

}  // namespace ifm
