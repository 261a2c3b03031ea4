#include "lao_ifm_cn0.h"

#include <cmath>

namespace ifm {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;

}  // namespace

Cn0Meter::Cn0Meter(const SignalGen& gen, uint64_t first, uint64_t blocks)
    : gen_(gen), first_(first), blocks_(blocks) {
  block_len_ = static_cast<uint64_t>(std::llround(gen.config().sample_rate * 1e-3));
  for (auto& sum : off_) sum = 0.0;
}

void Cn0Meter::add(uint64_t n, double re, double im) {
  if (n < first_ || done_ == blocks_) return;

  // carrier wipe-off at the known Doppler, then the code at the known delay and at the offsets
  const std::complex<double> wiped =
      std::complex<double>(re, im) * std::polar(1.0, -kTwoPi * std::fmod(gen_.carrier(n), 1.0));
  prompt_ += wiped * double(gen_.chip(n));
  const uint64_t step = block_len_ / 16;
  for (int k = 0; k < kOffsets; ++k) {
    const uint64_t shift = step * uint64_t(k + 2) + 37;
    off_[k] += wiped * double(gen_.chip(n + shift));
  }

  if (++filled_ == block_len_) {
    prompt_sum_ += std::norm(prompt_);
    for (auto& sum : off_) {
      noise_sum_ += std::norm(sum);
      sum = 0.0;
    }
    prompt_ = 0.0;
    filled_ = 0;
    ++done_;
  }
}

double Cn0Meter::noise_power() const { return done_ ? noise_sum_ / double(done_ * kOffsets) : 0.0; }

double Cn0Meter::signal_power() const {
  return done_ ? prompt_sum_ / double(done_) - noise_power() : 0.0;
}

double Cn0Meter::cn0() const {
  const double signal = signal_power();
  const double noise = noise_power();
  if (signal <= 0.0 || noise <= 0.0) return -99.0;
  return 10.0 * std::log10(signal / noise / 1e-3);
}

}  // namespace ifm
