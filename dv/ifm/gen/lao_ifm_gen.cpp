#include "lao_ifm_gen.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "lao_codes.h"

namespace ifm {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;

}  // namespace

SignalGen::SignalGen(const GenConfig& config) : config_(config) {
  if (config_.sample_rate <= config_.chip_rate || config_.code_length == 0) {
    throw std::invalid_argument("sample rate or code length");
  }

  // code and one period of chips per sample
  const lao::ChipVector bits = lao::make_code(config_.code_seed, config_.code_length);
  code_.resize(bits.size());
  for (size_t k = 0; k < bits.size(); ++k) code_[k] = bits[k] ? -1 : 1;
  const double exact = config_.code_length * config_.sample_rate / config_.chip_rate;
  if (std::fabs(exact - std::round(exact)) < 1e-6 && config_.code_phase == std::floor(config_.code_phase)) {
    period_ = static_cast<uint64_t>(std::llround(exact));
    chip_table_.resize(period_);
    for (uint64_t n = 0; n < period_; ++n) {
      const double phase = config_.code_phase + double(n) * config_.chip_rate / config_.sample_rate;
      chip_table_[n] = code_[static_cast<uint64_t>(std::floor(phase)) % config_.code_length];
    }
  }

  // levels against a noise power of 2
  amplitude_ = config_.signal ? std::sqrt(std::pow(10.0, config_.cn0 / 10.0) * noise_power() /
                                          config_.sample_rate)
                              : 0.0;
  pulse_amplitude_ = std::sqrt(std::pow(10.0, config_.pulses.peak_db / 10.0) * noise_power());

  noise_rng_.seed(lao::splitmix64(config_.noise_seed) ^ 0x4E4F495345ull);
  uint64_t mix = config_.interference_seed ^ 0x50554C5345ull;
  pulse_rng_.seed(lao::splitmix64(mix));
  if (config_.pulses.enabled) {
    std::exponential_distribution<double> gap(config_.pulses.pairs_per_second);
    next_pair_ = gap(pulse_rng_);
  }
}

int SignalGen::chip(uint64_t n) const {
  if (period_) return chip_table_[n % period_];
  const double phase = config_.code_phase + double(n) * config_.chip_rate / config_.sample_rate;
  return code_[static_cast<uint64_t>(std::floor(phase)) % config_.code_length];
}

double SignalGen::carrier(uint64_t n) const {
  return config_.carrier_phase + config_.doppler * double(n) / config_.sample_rate;
}

double SignalGen::mean_power() const {
  double power = noise_power() + amplitude_ * amplitude_;
  for (const Tone& tone : config_.tones) power += std::pow(10.0, tone.jn_db / 10.0) * noise_power();
  if (config_.pulses.enabled) {
    // two Gaussian pulses a pair, energy of each peak x width x sqrt(pi / (8 ln 2))
    const double energy = config_.pulses.width * std::sqrt(kTwoPi / 2.0 / (8.0 * std::log(2.0)));
    power += 2.0 * config_.pulses.pairs_per_second * energy * pulse_amplitude_ * pulse_amplitude_;
  }
  return power;
}

std::complex<double> SignalGen::pulses(double time) {
  const PulseTrain& train = config_.pulses;
  const double reach = 3.0 * train.width;

  // pairs that start within reach of this sample
  std::exponential_distribution<double> gap(train.pairs_per_second);
  std::uniform_real_distribution<double> uniform(-1.0, 1.0);
  while (next_pair_ - reach <= time) {
    Pair pair;
    pair.start = next_pair_;
    pair.frequency = uniform(pulse_rng_) * train.band * config_.sample_rate;
    pair.phase = 0.5 * (uniform(pulse_rng_) + 1.0);
    pairs_.push_back(pair);
    next_pair_ += gap(pulse_rng_);
  }
  while (!pairs_.empty() && pairs_.front().start + train.spacing + reach < time) pairs_.pop_front();

  // Gaussian envelope, half amplitude at +-width / 2
  const double alpha = 4.0 * std::log(2.0) / (train.width * train.width);
  std::complex<double> sum = 0.0;
  double envelope_max = 0.0;
  for (const Pair& pair : pairs_) {
    for (double centre : {pair.start, pair.start + train.spacing}) {
      const double offset = time - centre;
      if (std::fabs(offset) > reach) continue;
      const double envelope = std::exp(-alpha * offset * offset);
      envelope_max = std::max(envelope_max, envelope);
      sum += pulse_amplitude_ * envelope *
             std::polar(1.0, kTwoPi * (pair.phase + pair.frequency * time));
    }
  }
  in_pulse_ = envelope_max * envelope_max > 0.1;
  pulse_samples_ += in_pulse_;
  return sum;
}

std::complex<double> SignalGen::next() {
  const uint64_t n = index_++;
  const double time = double(n) / config_.sample_rate;

  const double noise_re = normal_(noise_rng_);
  const double noise_im = normal_(noise_rng_);
  std::complex<double> value(noise_re, noise_im);

  if (config_.signal) {
    value += amplitude_ * chip(n) * std::polar(1.0, kTwoPi * std::fmod(carrier(n), 1.0));
  }

  for (const Tone& tone : config_.tones) {
    const double cycles = tone.phase + tone.frequency * time + 0.5 * tone.drift * time * time;
    value += std::sqrt(std::pow(10.0, tone.jn_db / 10.0) * noise_power()) *
             std::polar(1.0, kTwoPi * std::fmod(cycles, 1.0));
  }

  if (config_.pulses.enabled) value += pulses(time);
  return value;
}

Adc::Adc(const AdcConfig& config, double expected_input_power)
    : config_(config),
      power_(expected_input_power),
      gain_(std::sqrt(config.target_power / expected_input_power)) {}

IqSample Adc::convert(std::complex<double> value) {
  auto quantize = [this](double v) {
    const double level = std::round(v * gain_);
    if (level > 127.0 || level < -128.0) {
      ++clipped_;
      return static_cast<int8_t>(level > 0 ? 127 : -128);
    }
    return static_cast<int8_t>(level);
  };
  IqSample sample;
  sample.i = quantize(value.real());
  sample.q = quantize(value.imag());

  // AGC on the input power of each block
  block_power_ += std::norm(value);
  if (++block_count_ == config_.block) {
    power_ += (block_power_ / config_.block - power_) / config_.blocks_per_tau;
    gain_ = std::sqrt(config_.target_power / std::max(power_, 1e-9));
    block_power_ = 0.0;
    block_count_ = 0;
  }
  return sample;
}

}  // namespace ifm
