#ifndef LAO_SIGGEN_H
#define LAO_SIGGEN_H

#include <complex>
#include <cstdint>

#include "lao_codes.h"

namespace lao {

constexpr double E5_CHIP_RATE = 10.23e6;
constexpr double E5_CARRIER_TO_CHIP = 116.5;       // 1191.795 MHz over 10.23 MHz
constexpr double E5_SC_RATIO = 1.5;                // 15.345 MHz subcarrier over the chip rate

// Ideal AltBOC single-subcarrier levels
extern const double SC_OUTER_LEVEL;                // (sqrt(2) + 1) / 2
extern const double SC_INNER_LEVEL;                // 1 / 2

struct Multipath {
  bool enabled = false;
  double delay = 0.0;                              // chips, positive is later
  double amplitude = 0.0;                          // relative to the direct ray
  double phase = 0.0;                              // cycles
};

struct SignalConfig {
  double sample_rate = 120e6;                      // 20 to 120 Msps
  double chip_rate = E5_CHIP_RATE;
  double sc_ratio = E5_SC_RATIO;

  double code_phase = 0.0;                         // chips at sample 0, from the start of epoch 0
  double carrier_phase = 0.0;                      // cycles at sample 0
  double doppler = 0.0;                            // Hz at sample 0
  double doppler_rate = 0.0;                       // Hz/s

  bool noise = true;
  double cn0 = 45.0;                               // dB-Hz of the whole composite signal
  double amplitude = 1.0;                          // A when noise is off
  double gain = 8.0;                               // output LSB per unit, noise sigma is 1 unit
  double component_gain[NUM_CODES] = {1.0, 1.0, 1.0, 1.0};
  bool data_symbols = true;                        // random symbols on E5a-I and E5b-I

  Multipath multipath;
  uint64_t seed = 1;
};

struct IqSample {
  int8_t i;
  int8_t q;
};

// True signal state at one sample
struct Truth {
  double time;                                     // seconds since sample 0
  long double code_phase;                          // chips since the start of epoch 0
  int64_t epoch;                                   // code periods since epoch 0
  uint32_t chip;
  double chip_fraction;
  long double carrier_phase;                       // cycles
  double doppler;                                  // Hz
  double code_rate;                                // chips per second
};

// NCO words that reproduce the true state at one sample
struct NcoStart {
  uint32_t carr_phase;
  int32_t carr_freq;
  uint16_t code_chip;
  uint32_t code_frac;
  uint32_t code_rate;
  uint8_t sec_phase[NUM_CODES];
};

class SignalGenerator {
 public:
  SignalGenerator(const SignalConfig& config, const ChannelCodes& codes);

  IqSample next();                                 // quantized output of sample index()
  std::complex<double> next_complex();             // unquantized, noise included, before gain
  uint64_t index() const { return index_; }

  Truth truth(uint64_t sample) const;
  NcoStart nco_start(uint64_t sample) const;

  double signal_amplitude() const { return amplitude_; }
  double noise_sigma() const { return config_.noise ? 1.0 : 0.0; }
  uint32_t code_len() const { return code_len_; }
  int data_symbol(int code, int64_t epoch) const;  // +1 or -1
  int secondary_index(int code, int64_t epoch) const;

  // Noiseless complex baseband of the direct ray at a code phase, carrier removed
  std::complex<double> baseband(long double code_phase) const;

  static std::complex<double> subcarrier(int index);   // ideal SC(k)

 private:
  double gaussian();

  SignalConfig config_;
  ChannelCodes codes_;
  uint32_t code_len_;
  double amplitude_;
  uint64_t index_ = 0;
  uint64_t rng_;
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

IqSample quantize(std::complex<double> value, double gain);

}  // namespace lao

#endif
