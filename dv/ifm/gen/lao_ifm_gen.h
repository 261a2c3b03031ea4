#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace ifm {

constexpr double kChipRate = 10.23e6;
constexpr uint32_t kCodeLength = 10230;  // one period per millisecond

struct Tone {
  double jn_db = 30.0;     // tone power over the noise power of the sampled band
  double frequency = 0.0;  // Hz at sample 0
  double drift = 0.0;      // Hz/s
  double phase = 0.0;      // cycles at sample 0
};

// DME-like pulse pairs with Poisson arrivals, each pair on its own random carrier
struct PulseTrain {
  bool enabled = false;
  double pairs_per_second = 3600.0;
  double width = 3.5e-6;  // half-amplitude width of each Gaussian pulse
  double spacing = 12e-6;
  double peak_db = 30.0;  // peak power over the noise power of the sampled band
  double band = 0.45;     // carrier within +-band x sample rate
};

struct GenConfig {
  double sample_rate = 120e6;
  double chip_rate = kChipRate;
  uint32_t code_length = kCodeLength;
  uint64_t code_seed = 0x1F3A;
  bool signal = true;
  double cn0 = 45.0;         // dB-Hz
  double doppler = 1250.0;   // Hz
  double code_phase = 0.0;   // chips at sample 0
  double carrier_phase = 0;  // cycles at sample 0
  std::vector<Tone> tones;
  PulseTrain pulses;
  uint64_t noise_seed = 1;         // thermal noise only, so a case and its reference share it
  uint64_t interference_seed = 1;  // pulse arrivals and carriers
};

class SignalGen {
 public:
  explicit SignalGen(const GenConfig& config);

  // Complex baseband of sample index(), noise power 2 (sigma 1 a part).
  std::complex<double> next();
  uint64_t index() const { return index_; }

  const GenConfig& config() const { return config_; }
  double signal_amplitude() const { return amplitude_; }
  static double noise_power() { return 2.0; }
  double mean_power() const;  // expected total power, for the AGC's starting gain

  // Code value (+1 or -1) at sample n, and the carrier phase in cycles
  int chip(uint64_t n) const;
  double carrier(uint64_t n) const;
  uint64_t period() const { return period_; }  // samples per code period, when whole

  // Samples of the pulses generated so far with their envelope over a tenth of the peak
  uint64_t pulse_samples() const { return pulse_samples_; }
  bool in_pulse() const { return in_pulse_; }  // the last sample

 private:
  struct Pair {
    double start;  // time of the first pulse centre, seconds
    double frequency;
    double phase;
  };

  std::complex<double> pulses(double time);

  GenConfig config_;
  std::vector<int8_t> code_;
  std::vector<int8_t> chip_table_;  // one code period of samples
  uint64_t period_ = 0;
  double amplitude_ = 0.0;
  double pulse_amplitude_ = 0.0;
  uint64_t index_ = 0;
  uint64_t pulse_samples_ = 0;
  bool in_pulse_ = false;

  std::mt19937_64 noise_rng_;
  std::mt19937_64 pulse_rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  std::deque<Pair> pairs_;
  double next_pair_ = 0.0;
};

struct IqSample {
  int8_t i = 0;
  int8_t q = 0;
};

// 8-bit ADC behind a gain that an AGC sets from the total power at its input, as a power detector
// ahead of the converter does. The power is averaged over blocks with a time constant of
// blocks_per_tau blocks, so clipped pulses still count at their full power.
struct AdcConfig {
  double target_power = 1600.0;  // mean |v|^2 at the output in LSB^2, 28 LSB rms a part in noise
  int block = 1024;
  double blocks_per_tau = 128.0;
};

class Adc {
 public:
  Adc(const AdcConfig& config, double expected_input_power);
  IqSample convert(std::complex<double> value);
  double gain() const { return gain_; }
  uint64_t clipped() const { return clipped_; }

 private:
  AdcConfig config_;
  double power_;
  double gain_;
  double block_power_ = 0.0;
  int block_count_ = 0;
  uint64_t clipped_ = 0;
};

}  // namespace ifm
