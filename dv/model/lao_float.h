#ifndef LAO_FLOAT_H
#define LAO_FLOAT_H

#include <complex>
#include <cstdint>
#include <vector>

#include "lao_codes.h"
#include "lao_model.h"

namespace lao {

// One update of the floating-point tracker
struct FloatDump {
  uint64_t time;                     // first sample
  uint32_t count;
  std::complex<double> prompt;
  double phase_error;                // cycles
  double code_error;                 // chips, positive when the replica is late
  double carr_freq;                  // cycles per sample in force during the dump
  double code_rate;                  // chips per sample in force during the dump
  bool locked;                       // lock flag after this update's window
};

struct FloatMeas {
  uint64_t time;
  double code_phase;                 // chips within the code period
  uint32_t epochs;
  double carrier_phase;              // cycles since the start
};

// Joint pilot tracking in double precision: full-band pilot E, P and L, the same discriminators,
// filters and lock detector as the loop processor, and the same one-dump loop delay. The secondary
// phase must be supplied and every dump is one code epoch.
class FloatTracker {
 public:
  FloatTracker(const ChannelSettings& settings, const ChannelCodes& codes);

  void sample(std::complex<double> x, bool meas);

  std::vector<FloatDump> take_dumps();
  std::vector<FloatMeas> take_meas();

 private:
  void accumulate(std::complex<double> x);
  void update();

  ChannelSettings settings_;
  ChannelCodes codes_;
  double k1_, k2_, k3_, f1_, c1_, c2_, aid_;
  int window_;
  double pth_, fth_, cth_;
  double half_spacing_;

  uint64_t time_ = 0;
  bool running_ = false;
  bool integrating_ = false;
  double carrier_ = 0.0;             // cycles
  double carr_freq_ = 0.0;
  double code_ = 0.0;                // chips within the period
  double code_rate_ = 0.0;
  uint32_t epochs_ = 0;
  int sec_[NUM_CODES] = {};
  bool epoch_ = false;

  std::complex<double> taps_[3];     // E, P, L
  uint32_t count_ = 0;
  uint64_t first_time_ = 0;
  double dump_freq_ = 0.0, dump_rate_ = 0.0;

  bool update_pending_ = false;
  double pending_freq_ = 0.0, pending_rate_ = 0.0;

  double w2_ = 0.0, w3_ = 0.0, v2_ = 0.0;
  double carr_base_ = 0.0, rate_base_ = 0.0;
  bool prev_valid_ = false;
  double phi_prev_ = 0.0;
  int win_cnt_ = 0;
  double a_sum_ = 0.0, d_sum_ = 0.0, i_sum_ = 0.0, fe_sum_ = 0.0, ce_sum_ = 0.0;
  double mag_prev_ = 0.0;
  bool plock_ = false, flock_ = true, missed_ = false, locked_ = false;
  int run_windows_ = 0;              // weak windows toward the main-peak confirmation
  bool main_seen_ = false;

  std::vector<FloatDump> dumps_;
  std::vector<FloatMeas> meas_;
};

}  // namespace lao

#endif
