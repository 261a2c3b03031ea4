#pragma once

#include <complex>
#include <cstdint>
#include <vector>

#include "lao_ifm_gen.h"

namespace ifm {

// Sums over blocks of 1 ms. The signal power comes from the prompt sums, the noise power from sums
// at code offsets far from the peak, where the code's own side lobes lie 40 dB down.
class Cn0Meter {
 public:
  Cn0Meter(const SignalGen& gen, uint64_t first, uint64_t blocks);

  // Sample n of the antenna stream (after any delay of the front end is taken off).
  void add(uint64_t n, double re, double im);

  bool complete() const { return done_ == blocks_; }
  uint64_t blocks() const { return done_; }
  double signal_power() const;  // per block, noise removed
  double noise_power() const;   // per block
  double cn0() const;           // dB-Hz

 private:
  static constexpr int kOffsets = 8;

  const SignalGen& gen_;
  uint64_t first_, blocks_, block_len_;
  uint64_t done_ = 0;
  uint64_t filled_ = 0;
  std::complex<double> prompt_ = 0.0;
  std::complex<double> off_[kOffsets];
  double prompt_sum_ = 0.0;  // sum of |prompt|^2 over blocks
  double noise_sum_ = 0.0;   // sum of |off|^2 over blocks and offsets
};

}  // namespace ifm
