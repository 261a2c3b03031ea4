#include "lao_siggen.h"

#include <cmath>
#include <stdexcept>

namespace lao {

const double SC_OUTER_LEVEL = (std::sqrt(2.0) + 1.0) / 2.0;
const double SC_INNER_LEVEL = 0.5;

namespace {

constexpr double TWO_PI = 6.283185307179586476925286766559;

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
  return q;
}

int64_t positive_mod(int64_t a, int64_t b) { return a - floor_div(a, b) * b; }

uint64_t mix_hash(uint64_t a, uint64_t b, uint64_t c) {
  uint64_t state = a * 0x9E3779B97F4A7C15ull ^ (b + 0x632BE59BD9B4E019ull) ^ (c << 32);
  splitmix64(state);
  return splitmix64(state);
}

}  // namespace

std::complex<double> SignalGenerator::subcarrier(int index) {
  // a(k) is the single subcarrier over eight phases, b(k) = a(k - 2)
  static const int shape[8] = {2, 1, -1, -2, -2, -1, 1, 2};
  auto level = [](int code) {
    double magnitude = std::abs(code) == 2 ? SC_OUTER_LEVEL : SC_INNER_LEVEL;
    return code < 0 ? -magnitude : magnitude;
  };
  int k = index & 7;
  return {level(shape[k]), level(shape[(k + 6) & 7])};
}

SignalGenerator::SignalGenerator(const SignalConfig& config, const ChannelCodes& codes)
    : config_(config), codes_(codes) {
  code_len_ = uint32_t(codes_.primary[0].size());
  if (config_.sample_rate < 20e6 || config_.sample_rate > 120e6) {
    throw std::invalid_argument("sample rate outside 20 to 120 Msps");
  }

  // Amplitude from C/N0 with unit noise sigma per component, so N0 = 2 / fs
  if (config_.noise) {
    double mean_sc_power = SC_OUTER_LEVEL * SC_OUTER_LEVEL + SC_INNER_LEVEL * SC_INNER_LEVEL;
    double gain_power = 0.0;
    for (double g : config_.component_gain) gain_power += g * g;
    double carrier_power = std::pow(10.0, config_.cn0 / 10.0) * 2.0 / config_.sample_rate;
    amplitude_ = std::sqrt(carrier_power / (gain_power * mean_sc_power));
  } else {
    amplitude_ = config_.amplitude;
  }

  uint64_t mix = config_.seed ^ 0x5349474E414Cull;
  rng_ = splitmix64(mix) | 1u;
}

double SignalGenerator::gaussian() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  auto uniform = [this]() {
    rng_ ^= rng_ << 13;
    rng_ ^= rng_ >> 7;
    rng_ ^= rng_ << 17;
    return (double(rng_ >> 11) + 0.5) * (1.0 / 9007199254740992.0);
  };
  double u1 = uniform();
  double u2 = uniform();
  double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(TWO_PI * u2);
  spare_valid_ = true;
  return radius * std::cos(TWO_PI * u2);
}

int SignalGenerator::secondary_index(int code, int64_t epoch) const {
  return int(positive_mod(epoch, int64_t(codes_.secondary[code].size())));
}

int SignalGenerator::data_symbol(int code, int64_t epoch) const {
  if (!config_.data_symbols) return 1;
  int64_t symbol = floor_div(epoch, int64_t(codes_.secondary[code].size()));
  return (mix_hash(config_.seed, uint64_t(code), uint64_t(symbol)) >> 63) ? -1 : 1;
}

std::complex<double> SignalGenerator::baseband(long double code_phase) const {
  long double whole = std::floor(code_phase);
  int64_t chips = int64_t(whole);
  int64_t epoch = floor_div(chips, code_len_);
  int64_t chip = chips - epoch * code_len_;

  double value[NUM_CODES];
  for (int k = 0; k < NUM_CODES; ++k) {
    int primary = chip_value(codes_.primary[k][chip]);
    int secondary = chip_value(codes_.secondary[k][secondary_index(k, epoch)]);
    value[k] = config_.component_gain[k] * primary * secondary;
  }
  value[CODE_AI_INDEX] *= data_symbol(CODE_AI_INDEX, epoch);
  value[CODE_BI_INDEX] *= data_symbol(CODE_BI_INDEX, epoch);

  // Subcarrier phase restarts with every code period, so odd code lengths stay coherent with
  // a receiver that derives it from the chip index.
  long double period_phase = code_phase - (long double)epoch * code_len_;
  long double sc_cycles = period_phase * config_.sc_ratio;
  long double sc_fraction = sc_cycles - std::floor(sc_cycles);
  int sc_index = int(sc_fraction * 8.0L) & 7;
  std::complex<double> sc = subcarrier(sc_index);

  std::complex<double> e5a(value[0], value[1]);
  std::complex<double> e5b(value[2], value[3]);
  return amplitude_ * (e5a * std::conj(sc) + e5b * sc);
}

Truth SignalGenerator::truth(uint64_t sample) const {
  Truth state;
  long double t = (long double)sample / config_.sample_rate;
  long double doppler_phase = config_.doppler * t + 0.5L * config_.doppler_rate * t * t;
  state.time = double(t);
  state.carrier_phase = config_.carrier_phase + doppler_phase;
  state.code_phase = config_.code_phase + config_.chip_rate * t + doppler_phase / E5_CARRIER_TO_CHIP;
  state.doppler = config_.doppler + config_.doppler_rate * double(t);
  state.code_rate = config_.chip_rate + state.doppler / E5_CARRIER_TO_CHIP;

  long double whole = std::floor(state.code_phase);
  int64_t chips = int64_t(whole);
  state.epoch = floor_div(chips, code_len_);
  state.chip = uint32_t(chips - state.epoch * code_len_);
  state.chip_fraction = double(state.code_phase - whole);
  return state;
}

NcoStart SignalGenerator::nco_start(uint64_t sample) const {
  Truth state = truth(sample);
  NcoStart words;
  long double carrier_fraction = state.carrier_phase - std::floor(state.carrier_phase);
  words.carr_phase = uint32_t(uint64_t(std::llround(carrier_fraction * 4294967296.0L)) & 0xFFFFFFFFu);
  words.carr_freq = int32_t(std::llround(state.doppler / config_.sample_rate * 4294967296.0));
  words.code_chip = uint16_t(state.chip);
  uint64_t fraction = uint64_t(std::floor(state.chip_fraction * 4294967296.0));
  words.code_frac = uint32_t(fraction > 0xFFFFFFFFull ? 0xFFFFFFFFull : fraction);
  words.code_rate = uint32_t(std::llround(state.code_rate / config_.sample_rate * 4294967296.0));
  for (int k = 0; k < NUM_CODES; ++k) words.sec_phase[k] = uint8_t(secondary_index(k, state.epoch));
  return words;
}

std::complex<double> SignalGenerator::next_complex() {
  Truth state = truth(index_);
  std::complex<double> value = baseband(state.code_phase);

  if (config_.multipath.enabled) {
    std::complex<double> ray = baseband(state.code_phase - config_.multipath.delay);
    value += config_.multipath.amplitude * std::polar(1.0, TWO_PI * config_.multipath.phase) * ray;
  }

  long double carrier_fraction = state.carrier_phase - std::floor(state.carrier_phase);
  value *= std::polar(1.0, double(TWO_PI * carrier_fraction));

  if (config_.noise) {
    double noise_i = gaussian();
    double noise_q = gaussian();
    value += std::complex<double>(noise_i, noise_q);
  }
  ++index_;
  return value;
}

IqSample quantize(std::complex<double> value, double gain) {
  auto convert = [](double x) {
    double r = std::nearbyint(x);
    if (r > 127.0) r = 127.0;
    if (r < -128.0) r = -128.0;
    return int8_t(r);
  };
  return {convert(value.real() * gain), convert(value.imag() * gain)};
}

IqSample SignalGenerator::next() { return quantize(next_complex(), config_.gain); }

}  // namespace lao
