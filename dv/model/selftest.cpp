#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "lao_codes.h"
#include "lao_model.h"
#include "lao_siggen.h"

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string format(const char* pattern, double a, double b = 0.0, double c = 0.0) {
  char text[256];
  std::snprintf(text, sizeof(text), pattern, a, b, c);
  return text;
}

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
  return q;
}

int64_t positive_mod(int64_t a, int64_t b) { return a - floor_div(a, b) * b; }

uint64_t next_random(uint64_t& state) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

constexpr double PI = 3.14159265358979323846;

// AltBOC single subcarrier as a sum of three square waves, theta in cycles
double altboc_single(double theta, double outer, double inner) {
  auto sign_cos = [](double x) { return std::cos(2.0 * PI * x) >= 0.0 ? 1.0 : -1.0; };
  double side = (outer - inner) / 2.0;
  return side * sign_cos(theta - 0.125) + inner * sign_cos(theta) + side * sign_cos(theta + 0.125);
}

std::complex<double> altboc_complex(double theta, double outer, double inner) {
  return {altboc_single(theta, outer, inner), altboc_single(theta - 0.25, outer, inner)};
}

// CODES

void test_codes() {
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  lao::ChannelCodes codes = lao::make_channel_codes(7, 10230, sec_len);
  lao::ChannelCodes again = lao::make_channel_codes(7, 10230, sec_len);
  lao::ChannelCodes other = lao::make_channel_codes(8, 10230, sec_len);
  check(codes.primary[1] == again.primary[1] && codes.secondary[3] == again.secondary[3], "codes deterministic");
  check(codes.primary[1] != other.primary[1], "codes differ by seed");

  for (int k = 0; k < 4; ++k) {
    check(codes.primary[k].size() == 10230 && codes.secondary[k].size() == sec_len[k], "code lengths");
    int sum = 0;
    for (uint8_t bit : codes.primary[k]) sum += bit ? -1 : 1;
    check(std::abs(sum) < 5 * std::sqrt(10230.0), "primary balance", format("sum %g", sum));
  }
  for (uint32_t length : {1u, 2u, 63u, 64u, 65u, 16384u}) {
    check(lao::make_code(3, length).size() == length, "code length " + std::to_string(length));
  }

  // Packing: bit n of the code is bit n % 64 of beat n / 64
  std::vector<lao::CodeBeat> beats = lao::primary_beats(5, 2, codes.primary[2]);
  check(beats.size() == (10230 + 63) / 64, "primary beat count");
  bool packing = true;
  for (size_t n = 0; n < codes.primary[2].size(); ++n) {
    const lao::CodeBeat& beat = beats[n / 64];
    if (beat.address != 0x2000u * 5 + 0x800u * 2 + 8u * (n / 64)) packing = false;
    if (((beat.data >> (n % 64)) & 1u) != codes.primary[2][n]) packing = false;
  }
  check(packing, "primary packing");
  uint64_t top_word = beats.back().data;
  check((top_word >> (10230 % 64)) == 0, "padding chips are zero");

  std::vector<lao::CodeBeat> secondary = lao::secondary_beats(23, 3, codes.secondary[3]);
  check(secondary.size() == 2 && secondary[0].address == 0x40000u + 0x40u * 23 + 0x30u &&
            secondary[1].address == secondary[0].address + 8,
        "secondary addresses");

  std::vector<std::vector<lao::CodeBeat>> bursts = lao::split_bursts(lao::channel_beats(2, codes));
  size_t total = 0;
  bool pages = true;
  for (const auto& burst : bursts) {
    total += burst.size();
    if (burst.size() > 256) pages = false;
    if ((burst.front().address >> 11) != (burst.back().address >> 11)) pages = false;
  }
  check(pages && total == 4 * beats.size() + 1 + 2 + 1 + 2, "bursts within 2 KiB pages");
}

// SIGNAL GENERATOR

struct Correlation {
  double best_delay;
  std::complex<double> peak;
};

// Correlate against an E5a pilot replica built here from the codes and the square-wave subcarrier
Correlation correlate_pilot(lao::SignalGenerator& generator, const lao::ChannelCodes& codes,
                            const lao::SignalConfig& config, uint64_t first, int length, double step,
                            int half_range, bool remove_carrier) {
  std::vector<std::complex<double>> samples;
  for (uint64_t n = 0; n < first + length; ++n) {
    std::complex<double> value = generator.next_complex();
    if (n >= first) samples.push_back(value);
  }

  uint32_t code_len = uint32_t(codes.primary[1].size());
  uint32_t sec_len = uint32_t(codes.secondary[1].size());
  Correlation result{0.0, {0.0, 0.0}};
  double best = -1.0;
  for (int shift = -half_range; shift <= half_range; ++shift) {
    double delay = shift * step;
    std::complex<double> sum(0.0, 0.0);
    for (int n = 0; n < length; ++n) {
      double t = double(first + n) / config.sample_rate;
      double doppler_cycles = config.doppler * t;
      double phase = config.code_phase + config.chip_rate * t + doppler_cycles / 116.5 + delay;
      int64_t chips = int64_t(std::floor(phase));
      int64_t epoch = floor_div(chips, code_len);
      int64_t chip = chips - epoch * code_len;
      int value = (codes.primary[1][chip] ? -1 : 1) * (codes.secondary[1][positive_mod(epoch, sec_len)] ? -1 : 1);
      double theta = (phase - double(epoch * code_len)) * config.sc_ratio;
      theta -= std::floor(theta);
      std::complex<double> sc = altboc_complex(theta, lao::SC_OUTER_LEVEL, lao::SC_INNER_LEVEL);
      std::complex<double> replica = std::complex<double>(0.0, value) * std::conj(sc);
      if (remove_carrier) {
        double carrier = config.carrier_phase + doppler_cycles;
        replica *= std::polar(1.0, 2.0 * PI * (carrier - std::floor(carrier)));
      }
      sum += samples[n] * std::conj(replica);
    }
    if (std::abs(sum) > best) {
      best = std::abs(sum);
      result.best_delay = delay;
      result.peak = sum;
    }
  }
  return result;
}

void test_generator() {
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  lao::ChannelCodes codes = lao::make_channel_codes(11, 1023, sec_len);

  // Noiseless, no Doppler: peak at the set phase with amplitude A M (O^2 + I^2)
  lao::SignalConfig config;
  config.sample_rate = 120e6;
  config.noise = false;
  config.amplitude = 1.0;
  config.code_phase = 3 * 1023 + 517.3;
  config.carrier_phase = 0.0;
  config.data_symbols = false;
  lao::SignalGenerator still(config, codes);
  const int length = 12000;
  Correlation peak = correlate_pilot(still, codes, config, 0, length, 1.0 / 64, 96, false);
  double expected = length * (lao::SC_OUTER_LEVEL * lao::SC_OUTER_LEVEL + lao::SC_INNER_LEVEL * lao::SC_INNER_LEVEL);
  check(std::abs(peak.best_delay) < 1e-9, "noiseless peak delay", format("delay %g chip", peak.best_delay));
  check(std::abs(peak.peak.real() / expected - 1.0) < 0.08, "noiseless peak value",
        format("ratio %g", peak.peak.real() / expected));
  check(std::abs(peak.peak.imag()) < 0.08 * expected, "noiseless peak phase");

  // Doppler: the reported truth carries the code and carrier phase
  config.doppler = 2345.0;
  config.carrier_phase = 0.3;
  config.code_phase = 1023 * 7 + 100.9;
  lao::SignalGenerator moving(config, codes);
  uint64_t first = 200000;
  Correlation tracked = correlate_pilot(moving, codes, config, first, length, 1.0 / 64, 64, true);
  check(std::abs(tracked.best_delay) < 1e-9, "Doppler peak delay", format("delay %g chip", tracked.best_delay));
  check(std::abs(std::arg(tracked.peak)) < 0.1, "Doppler carrier phase", format("angle %g rad", std::arg(tracked.peak)));

  lao::SignalGenerator reference(config, codes);
  lao::Truth truth = reference.truth(first);
  double t = double(first) / 120e6;
  double expected_code = config.code_phase + 10.23e6 * t + 2345.0 * t / 116.5;
  check(std::abs(double(truth.code_phase) - expected_code) < 1e-6, "truth code phase");
  check(std::abs(double(truth.carrier_phase) - (0.3 + 2345.0 * t)) < 1e-9, "truth carrier phase");
  check(truth.chip == uint32_t(std::floor(expected_code)) % 1023 &&
            truth.epoch == int64_t(std::floor(expected_code)) / 1023,
        "truth chip and epoch");

  // Multipath: a ray 1.5 chips late, clear of the main peak, at half the amplitude
  lao::SignalConfig multipath = config;
  multipath.doppler = 0.0;
  multipath.carrier_phase = 0.0;
  multipath.multipath.enabled = true;
  multipath.multipath.delay = 1.5;
  multipath.multipath.amplitude = 0.5;
  multipath.multipath.phase = 0.25;
  lao::SignalConfig ray_replica = multipath;
  ray_replica.code_phase -= 1.5;
  lao::SignalGenerator direct_source(multipath, codes), ray_source(multipath, codes);
  Correlation direct = correlate_pilot(direct_source, codes, multipath, 0, length, 0.0, 0, false);
  Correlation ray = correlate_pilot(ray_source, codes, ray_replica, 0, length, 0.0, 0, false);
  check(std::abs(std::abs(ray.peak) / std::abs(direct.peak) - 0.5) < 0.08, "multipath ray amplitude",
        format("%g", std::abs(ray.peak) / std::abs(direct.peak)));
  check(std::abs(std::arg(ray.peak / direct.peak) - PI / 2.0) < 0.15, "multipath ray phase",
        format("%g rad", std::arg(ray.peak / direct.peak)));

  // Noise: sigma 1 per component and C/N0 sets the amplitude
  config.noise = true;
  config.cn0 = 45.0;
  lao::SignalGenerator noisy(config, codes);
  lao::SignalConfig quiet = config;
  quiet.noise = false;
  quiet.amplitude = noisy.signal_amplitude();
  lao::SignalGenerator clean(quiet, codes);
  double power = 0.0;
  const int count = 200000;
  for (int n = 0; n < count; ++n) power += std::norm(noisy.next_complex() - clean.next_complex());
  check(std::abs(power / count / 2.0 - 1.0) < 0.02, "noise variance", format("%g", power / count / 2.0));
  double cn0 = 10.0 * std::log10(4.0 * 1.7071067811865475 * std::pow(noisy.signal_amplitude(), 2) * 120e6 / 2.0);
  check(std::abs(cn0 - 45.0) < 1e-3, "amplitude from C/N0", format("%g dB-Hz", cn0));

  // Same seed, same samples
  lao::SignalGenerator first_run(config, codes), second_run(config, codes);
  bool same = true;
  for (int n = 0; n < 1000; ++n) {
    lao::IqSample a = first_run.next(), b = second_run.next();
    if (a.i != b.i || a.q != b.q) same = false;
  }
  check(same, "generator deterministic per seed");

  lao::IqSample clipped = lao::quantize({1000.0, -1000.0}, 1.0);
  check(clipped.i == 127 && clipped.q == -128, "output clipping");
}

// WIPEOFF AND REPLICA TABLES

void test_wipeoff() {
  int largest = 0;
  for (int k = 0; k < 16; ++k) {
    int c = lao::arith::WIPE_COS[k], s = lao::arith::WIPE_SIN[k];
    check(std::abs(c) + std::abs(s) <= 4, "wipe table |C| + |S| <= 4", std::to_string(k));
    double centre = 2.0 * PI * (k + 0.5) / 16.0;
    double error = std::remainder(std::atan2(double(s), double(c)) - centre, 2.0 * PI);
    check(std::abs(error) <= PI / 16.0 + 1e-9, "wipe table angle", std::to_string(k));
    check((c > 0) == (std::cos(centre) > 0) && (s > 0) == (std::sin(centre) > 0), "wipe table signs");

    for (int xi = -8; xi <= 7; ++xi) {
      for (int xq = -8; xq <= 7; ++xq) {
        lao::arith::Pair w = lao::arith::wipe(xi, xq, k);
        std::complex<int> direct = std::complex<int>(xi, xq) * std::complex<int>(c, -s);
        check(w.i == direct.real() && w.q == direct.imag(), "wipe product");
        largest = std::max(largest, std::max(std::abs(w.i), std::abs(w.q)));
      }
    }
  }
  check(largest <= 32, "wiped sample bound", std::to_string(largest));
}

void test_replica() {
  int largest_full = 0, largest_side = 0, largest_product = 0;
  for (int outer = 0; outer <= 4; ++outer) {
    for (int inner = 0; inner <= 4; ++inner) {
      for (int k = 0; k < 8; ++k) {
        // Subcarrier at the centre of eighth k, doubled to stay in integers
        double theta = (k + 0.5) / 8.0;
        std::complex<int> sc2(int(std::lround(2.0 * altboc_single(theta, outer, inner))),
                              int(std::lround(2.0 * altboc_single(theta - 0.25, outer, inner))));
        int a, b;
        lao::arith::subcarrier_levels(k, outer, inner, a, b);
        check(2 * a == sc2.real() && 2 * b == sc2.imag(), "subcarrier levels");

        for (int signs = 0; signs < 16; ++signs) {
          int chips[4];
          for (int code = 0; code < 4; ++code) chips[code] = (signs >> code) & 1 ? -1 : 1;
          const std::complex<int> j(0, 1);
          std::complex<int> expected2[5] = {
              j * chips[1] * std::conj(sc2) + j * chips[3] * sc2,
              j * chips[1] * std::conj(sc2),
              j * chips[3] * sc2,
              chips[0] * std::conj(sc2),
              chips[2] * sc2,
          };
          for (int group = 0; group < 5; ++group) {
            lao::arith::Pair r = lao::arith::replica(lao::TapGroup(group), k, outer, inner, chips);
            check(2 * r.i == expected2[group].real() && 2 * r.q == expected2[group].imag(), "replica value",
                  format("group %g k %g signs %g", group, k, signs));
            if (group == 0) {
              check(r.i == 0 || r.q == 0, "full-band replica real or imaginary");
              largest_full = std::max(largest_full, std::max(std::abs(r.i), std::abs(r.q)));
            } else {
              largest_side = std::max(largest_side, std::max(std::abs(r.i), std::abs(r.q)));
            }

            // Product bound over every wiped sample
            for (int phase = 0; phase < 16; ++phase) {
              for (int xi = -8; xi <= 7; xi += 15) {
                for (int xq = -8; xq <= 7; ++xq) {
                  lao::arith::Pair p = lao::arith::product(lao::arith::wipe(xi, xq, phase), r);
                  largest_product = std::max(largest_product, std::max(std::abs(p.i), std::abs(p.q)));
                }
              }
            }
          }
        }
      }
    }
  }
  check(largest_full == 8, "full-band replica bound", std::to_string(largest_full));
  check(largest_side == 4, "sideband replica bound", std::to_string(largest_side));
  check(largest_product <= 256, "product bound", std::to_string(largest_product));
}

// ACCUMULATOR

void test_accumulator() {
  const int64_t limit = (int64_t(1) << 19) - 1;
  for (int sign : {1, -1}) {
    int32_t sum = 0;
    bool saturated = false;
    for (int64_t n = 0; n < limit; ++n) sum = lao::arith::saturating_add(sum, 256 * sign, saturated);
    check(!saturated && sum == 256 * sign * limit, "accumulator holds 2^19 - 1 samples");

    int64_t exact = int64_t(sum);
    int steps = 0;
    while (!saturated && steps < 10) {
      exact += 256 * sign;
      sum = lao::arith::saturating_add(sum, 256 * sign, saturated);
      ++steps;
    }
    int64_t bound = sign > 0 ? (int64_t(1) << 27) - 1 : -(int64_t(1) << 27);
    check(saturated && sum == bound && (sign > 0 ? exact > bound : exact < bound), "accumulator saturation");
  }
}

// TAP CHIPS AND SLEW

void test_tap_chips() {
  for (uint32_t code_len : {1u, 2u, 65u, 66u, 129u, 130u}) {
    bool chips_ok = true, secondary_ok = true;
    for (uint32_t chip = 0; chip < code_len; ++chip) {
      for (int top = 0; top < 256; ++top) {
        for (int offset = -128; offset <= 128; ++offset) {
          lao::arith::TapChip tap = lao::arith::tap_chip(chip, uint32_t(top) << 24, offset, code_len);
          int64_t position = int64_t(chip) * 256 + top + offset;
          int64_t absolute = floor_div(position, 256);
          int64_t wrap = floor_div(absolute, code_len);
          if (tap.chip != uint32_t(absolute - wrap * code_len) || tap.wrap != wrap) chips_ok = false;
        }
      }
    }
    check(chips_ok, "tap chip wrap at L = " + std::to_string(code_len));
    for (int sec_len : {1, 2, 3, 20, 100, 128}) {
      for (int index = 0; index < sec_len; ++index) {
        for (int wrap = -1; wrap <= 1; ++wrap) {
          if (lao::arith::wrap_index(index + wrap, sec_len) != positive_mod(index + wrap, sec_len)) secondary_ok = false;
        }
      }
    }
    check(secondary_ok, "tap secondary index wrap");
  }

  // Tap subcarrier phase against the chip position times the ratio, modulo one cycle
  uint64_t state = 99;
  bool phases_ok = true;
  for (int trial = 0; trial < 200000; ++trial) {
    uint32_t chip = uint32_t(next_random(state) % 16384);
    uint32_t frac = uint32_t(next_random(state));
    uint16_t ratio = uint16_t(next_random(state));
    int offset = int(next_random(state) % 257) - 128;
    uint32_t prompt = lao::arith::subcarrier_phase(chip, frac, ratio);
    uint32_t tapped = lao::arith::tap_subcarrier_phase(prompt, offset, ratio);
    __int128 position = (__int128(chip) << 16) + (frac >> 16) + __int128(offset) * 256;
    __int128 cycles = position * ratio;
    __int128 modulus = __int128(1) << 28;
    int64_t expected = int64_t(((cycles % modulus) + modulus) % modulus);
    if (int64_t(tapped) != expected) phases_ok = false;
  }
  check(phases_ok, "tap subcarrier phase");
}

void test_slew() {
  uint64_t state = 1234;
  for (uint32_t code_len : {1u, 2u, 65u, 130u, 10230u, 16384u}) {
    const uint8_t sec_len[4] = {1, 3, 4, 128};
    bool ok = true;
    for (int trial = 0; trial < 50000; ++trial) {
      lao::arith::ExtendedPhase phase;
      uint32_t kind = uint32_t(next_random(state) % 4);
      phase.chip = kind == 0 ? 0 : (kind == 1 ? code_len - 1 : uint32_t(next_random(state) % code_len));
      phase.frac = uint32_t(next_random(state));
      if (trial % 7 == 0) phase.frac = 0;
      if (trial % 11 == 0) phase.frac = 0xFFFFFFFFu;
      phase.epochs = uint32_t(next_random(state) % 100000) + 1;
      for (int k = 0; k < 4; ++k) phase.sec[k] = uint8_t(next_random(state) % sec_len[k]);
      int32_t slew = int32_t(int64_t(next_random(state) % ((1u << 25) + 1)) - (1 << 24));
      if (trial % 13 == 0) slew = (trial % 2) ? (1 << 24) : -(1 << 24);

      // One extended counter in units of 2^-32 chip
      __int128 period = __int128(code_len) << 32;
      __int128 total = __int128(phase.epochs) * period + (__int128(phase.chip) << 32) + phase.frac;
      __int128 moved = total + __int128(slew) * 256;
      int64_t epochs = int64_t(moved / period);
      __int128 rest = moved - __int128(epochs) * period;
      uint32_t chip = uint32_t(rest >> 32);
      uint32_t frac = uint32_t(rest & 0xFFFFFFFFu);
      int64_t epoch_step = epochs - int64_t(phase.epochs);

      lao::arith::ExtendedPhase result = phase;
      lao::arith::apply_slew(result, slew, code_len, sec_len);
      if (result.chip != chip || result.frac != frac || int64_t(result.epochs) != epochs) ok = false;
      for (int k = 0; k < 4; ++k) {
        if (result.sec[k] != positive_mod(phase.sec[k] + epoch_step, sec_len[k])) ok = false;
      }
    }
    check(ok, "slew carry and borrow at L = " + std::to_string(code_len));
  }
}

// INTAKE

void test_intake() {
  for (int shift = 0; shift <= 7; ++shift) {
    bool ok = true;
    for (int y = -255; y <= 255; ++y) {
      int rounded = int(std::floor(double(y) / (1 << shift) + 0.5));
      int expected = std::min(std::max(rounded, -8), 7);
      if (lao::arith::requantize(y, shift) != expected) ok = false;
    }
    check(ok, "requantization shift " + std::to_string(shift));
  }

  // A constant input settles the estimate at that input
  lao::Model model(1, true, true, false);
  model.set_intake(4, 0, 3);
  for (int n = 0; n < 4000; ++n) model.sample(20, -37, false);
  int32_t dc_i = int16_t(model.intake().dc_est() & 0xFFFF);
  int32_t dc_q = int16_t(model.intake().dc_est() >> 16);
  check(std::abs(dc_i - 20 * 256) <= 1 && std::abs(dc_q + 37 * 256) <= 1, "DC estimate settles",
        format("%g %g", dc_i, dc_q));

  // Histogram: HIST_LOG2 3 is clamped to 8, so windows are 256 samples
  lao::Model counted(1, true, true, false);
  counted.set_intake(0, 2, 3);
  uint32_t bins[8] = {};
  uint64_t state = 5;
  for (int n = 0; n < 256 * 3 + 17; ++n) {
    int8_t i = int8_t(next_random(state));
    int8_t q = int8_t(next_random(state));
    if (n >= 512 && n < 768) {
      for (int value : {int(i), int(q)}) {
        int r = int(std::floor(value / 4.0 + 0.5));
        r = std::min(std::max(r, -8), 7);
        bins[std::min(std::abs(r), 7)]++;
      }
    }
    counted.sample(i, q, false);
  }
  bool same = counted.intake().hist_seq == 3;
  for (int b = 0; b < 8; ++b) same = same && counted.intake().hist_bank[b] == bins[b];
  check(same, "histogram window of 256 samples");
}

// FULL DATAPATH

lao::ChannelSettings settings_from(const lao::SignalGenerator& generator, uint64_t start, uint32_t code_len,
                                   const uint8_t sec_len[4]) {
  lao::NcoStart words = generator.nco_start(start);
  lao::ChannelSettings s;
  s.code_len = code_len;
  for (int k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.sync_en = false;
  s.n_int = 1;
  s.start = start;
  s.carr_phase = words.carr_phase;
  s.carr_freq = words.carr_freq;
  s.code_chip = words.code_chip;
  s.code_frac = words.code_frac;
  s.code_rate = words.code_rate;
  s.sec_valid = true;
  for (int k = 0; k < 4; ++k) s.sec_phase[k] = words.sec_phase[k];
  return s;
}

std::vector<lao::Dump> run_noiseless(double code_offset, int engines, bool data_taps, bool vevl_taps,
                                     int samples, int chan) {
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const uint32_t code_len = 1023;
  lao::ChannelCodes codes = lao::make_channel_codes(21, code_len, sec_len);
  lao::SignalConfig config;
  config.noise = false;
  config.amplitude = 1.0;
  config.gain = 12.0;
  config.data_symbols = false;
  config.carrier_phase = 1.0 / 32.0;
  config.code_phase = 5 * code_len + 300.25;
  lao::SignalGenerator generator(config, codes);

  lao::SignalConfig shifted = config;
  shifted.code_phase += code_offset;
  lao::SignalGenerator offset_truth(shifted, codes);

  lao::Model model(engines, data_taps, vevl_taps, false);
  model.set_intake(0, 3, 12);
  model.load_codes(chan, codes.primary, codes.secondary);
  model.start(chan, settings_from(offset_truth, 100, code_len, sec_len));
  for (int n = 0; n < samples; ++n) {
    lao::IqSample s = generator.next();
    model.sample(s.i, s.q, false);
  }
  return model.take_dumps();
}

double magnitude(const lao::Dump& dump, int tap) { return std::hypot(double(dump.tap_i[tap]), double(dump.tap_q[tap])); }

void test_noiseless_taps() {
  std::vector<lao::Dump> dumps = run_noiseless(0.0, 1, true, true, 60000, 1);
  check(dumps.size() >= 3, "noiseless dumps emitted", std::to_string(dumps.size()));
  for (size_t d = 1; d < dumps.size(); ++d) {
    const lao::Dump& dump = dumps[d];
    check(dump.chan == 1 && dump.gen == 1 && dump.count >= 11999 && dump.count <= 12001, "dump length",
          std::to_string(dump.count));
    // The wipe at phase index 0 turns by atan(1/3) where the carrier sits at 1/32 cycle
    double expected_angle = 2.0 * PI / 32.0 - std::atan2(1.0, 3.0);
    for (int tap : {lao::TAP_FB_P, lao::TAP_A_P, lao::TAP_B_P, lao::TAP_AD_P, lao::TAP_BD_P}) {
      check(dump.tap_i[tap] > 0, "prompt sign", std::to_string(tap));
      double angle = std::atan2(double(dump.tap_q[tap]), double(dump.tap_i[tap]));
      // Sideband taps also see the other three components at random code cross-correlation
      double tolerance = tap == lao::TAP_FB_P ? 0.05 : 0.1;
      check(std::abs(angle - expected_angle) < tolerance, "prompt phase", format("tap %g angle %g", tap, angle));
    }
    int pairs[4][3] = {{lao::TAP_FB_E, lao::TAP_FB_L, lao::TAP_FB_P},
                       {lao::TAP_FB_VE, lao::TAP_FB_VL, lao::TAP_FB_P},
                       {lao::TAP_A_E, lao::TAP_A_L, lao::TAP_A_P},
                       {lao::TAP_B_E, lao::TAP_B_L, lao::TAP_B_P}};
    // Offset taps turn with their subcarrier phase, so compare magnitudes
    for (auto& pair : pairs) {
      double early = magnitude(dump, pair[0]), late = magnitude(dump, pair[1]), prompt = magnitude(dump, pair[2]);
      check(std::abs(early - late) < prompt / 20, "E-L symmetry",
            format("tap %g: %g %g", pair[0], early, late));
      check(early < prompt && late < prompt, "E and L below prompt");
    }
  }
  check(dumps.size() >= 2 && dumps[0].first && !dumps[1].first, "first-of-generation flag");

  // A replica behind the signal favours the early taps
  std::vector<lao::Dump> behind = run_noiseless(-0.1, 1, true, true, 40000, 0);
  check(behind.size() >= 2, "offset dumps emitted");
  if (behind.size() >= 2) {
    const lao::Dump& dump = behind[1];
    check(magnitude(dump, lao::TAP_FB_E) > 1.05 * magnitude(dump, lao::TAP_FB_L) &&
              magnitude(dump, lao::TAP_A_E) > 1.05 * magnitude(dump, lao::TAP_A_L) &&
              magnitude(dump, lao::TAP_B_E) > 1.05 * magnitude(dump, lao::TAP_B_L),
          "early tap wins when the replica is late");
  }

  // Builds without the optional taps leave them at zero
  std::vector<lao::Dump> reduced = run_noiseless(0.0, 8, false, false, 30000, 23);
  check(reduced.size() >= 1, "reduced build dumps");
  for (const lao::Dump& dump : reduced) {
    check(dump.chan == 23 && dump.tap_i[lao::TAP_FB_VE] == 0 && dump.tap_i[lao::TAP_FB_VL] == 0 &&
              dump.tap_i[lao::TAP_AD_P] == 0 && dump.tap_q[lao::TAP_BD_P] == 0 && dump.tap_i[lao::TAP_FB_P] > 0,
          "absent taps");
  }
  for (int engines = 1; engines <= 8; ++engines) {
    check(lao::Model(engines, true, false, false).num_channels() == 3 * engines, "channel count");
  }
}

// Four samples per chip make every epoch exactly 4 L samples long.
void test_boundaries() {
  const uint32_t code_len = 66;
  const uint8_t sec_len[4] = {4, 3, 8, 5};
  lao::ChannelCodes codes = lao::make_channel_codes(3, code_len, sec_len);
  lao::Model model(2, true, true, false);
  model.load_codes(4, codes.primary, codes.secondary);

  lao::ChannelSettings s;
  s.code_len = code_len;
  for (int k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.sync_en = false;
  s.data_en = true;
  s.n_int = 4;
  s.start = 70;
  s.code_chip = 5;
  s.code_rate = 1u << 30;
  s.sec_valid = true;
  s.sec_phase[0] = 1;
  s.sec_phase[1] = 2;
  s.sec_phase[2] = 5;
  s.sec_phase[3] = 0;
  model.start(4, s);

  // First aligned epoch: s[0] and s[2] both multiples of 4, three epochs after the first
  uint64_t first_epoch = 70 + (code_len - 5) * 4;
  uint64_t first_integration = first_epoch + 2 * 4 * code_len;
  for (uint64_t n = 0; n < first_integration + 3 * 16 * code_len + 10; ++n) model.sample(3, -2, false);
  std::vector<lao::Dump> dumps = model.take_dumps();
  check(dumps.size() == 3, "aligned dumps", std::to_string(dumps.size()));
  for (size_t d = 0; d < dumps.size(); ++d) {
    check(dumps[d].time == first_integration + d * 16 * code_len && dumps[d].count == 16 * code_len,
          "dump time and length", format("%g %g", double(dumps[d].time), dumps[d].count));
    check(dumps[d].sec_idx[0] % 4 == 0 && dumps[d].sec_idx[2] % 4 == 0 && dumps[d].sec_wipe, "dump alignment");
  }

  // Half-chip slew back on the next boundary lengthens the following dump by two samples
  lao::Update update{};
  update.chan = 4;
  update.gen = model.generation(4);
  update.carr_freq = 0;
  update.code_rate = 1u << 30;
  update.slew = -(1 << 23);
  model.push_update(update);
  for (int n = 0; n < 2 * 16 * int(code_len) + 10; ++n) model.sample(3, -2, true);
  dumps = model.take_dumps();
  check(dumps.size() == 2 && dumps[0].count == 16 * code_len && dumps[1].count == 16 * code_len + 2,
        "slew moves the boundary", dumps.size() < 2 ? "" : std::to_string(dumps[1].count));

  // An update of another generation is dropped
  update.gen = uint8_t(model.generation(4) + 1);
  update.slew = 1 << 23;
  model.push_update(update);
  for (int n = 0; n < 16 * int(code_len); ++n) model.sample(3, -2, false);
  dumps = model.take_dumps();
  check(dumps.size() == 1 && dumps[0].count == 16 * code_len, "stale update dropped");

  // Measurement latch on every channel of the sample. Marks came on every sample, and only one in
  // every 1,024 samples is honoured because of the measurement holdoff.
  const int marked = 2 * 16 * int(code_len) + 10;
  const int honoured = (marked + 1023) / 1024;
  std::vector<lao::Meas> meas = model.take_meas();
  check(meas.size() == size_t(honoured) * 6, "measurement per channel per honoured strobe",
        std::to_string(meas.size()));
  int running = 0;
  for (const lao::Meas& m : meas) running += m.running ? 1 : 0;
  check(running == honoured, "only the started channel runs");

  // Release stops at once and discards the partial integration
  uint64_t now = model.samples_issued();
  model.release(4, now + 100);
  for (int n = 0; n < 20 * int(code_len); ++n) model.sample(3, -2, false);
  check(model.take_dumps().empty() && !model.running(4) && model.generation(4) == 2, "release");

  // Retune: commits on the next boundary with its slew and N, and opens a new generation
  lao::ChannelSettings plain = s;
  plain.data_en = false;
  plain.n_int = 1;
  plain.start = model.receiver_time() + 10;
  plain.code_chip = 0;
  plain.code_frac = 1u << 20;
  model.load_codes(5, codes.primary, codes.secondary);
  model.start(5, plain);
  for (int n = 0; n < 10 + 3 * 4 * int(code_len) + 20; ++n) model.sample(1, 1, false);
  model.take_dumps();
  model.take_commits();
  lao::ChannelSettings retuned = plain;
  retuned.n_int = 2;
  retuned.slew = 1 << 23;
  model.retune(5, retuned, model.samples_issued() - 1);
  for (int n = 0; n < 3 * 4 * int(code_len); ++n) model.sample(1, 1, false);
  dumps = model.take_dumps();
  std::vector<lao::Commit> commits = model.take_commits();
  check(commits.size() == 1 && commits[0].kind == lao::COMMIT_RETUNE && commits[0].gen == 2, "retune commit");
  check(dumps.size() == 2 && dumps[0].gen == 1 && !dumps[0].first && dumps[0].count == 4 * code_len &&
            dumps[1].gen == 2 && dumps[1].first && dumps[1].count == 8 * code_len - 2 &&
            dumps[1].time == commits[0].time,
        "retune takes N and slew on its boundary");

  // Time load: the marked sample carries the loaded time and drops an armed start
  model.start(4, plain);
  model.time_load(5000);
  model.sample(1, 1, true);
  commits = model.take_commits();
  std::vector<lao::Meas> latched = model.take_meas();
  check(commits.size() == 1 && commits[0].kind == lao::COMMIT_START_FAILED && commits[0].chan == 4 &&
            !model.running(4),
        "time load drops an armed start");
  check(!latched.empty() && latched[0].time == 5000 && model.receiver_time() == 5001, "time load");
}

// Dumps of an open-loop channel recomputed sample by sample from the extended code phase as one
// integer, complex arithmetic and the square-wave subcarrier.
void test_dump_brute_force() {
  const uint32_t code_len = 66;
  const uint8_t sec_len[4] = {5, 3, 4, 7};
  lao::ChannelCodes codes = lao::make_channel_codes(77, code_len, sec_len);

  lao::ChannelSettings s;
  s.code_len = code_len;
  for (int k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.sc_ratio = 0x1A37;
  s.sc_outer = 3;
  s.sc_inner = 1;
  s.off_fb = 20;
  s.off_sb = 50;
  s.off_vel = 100;
  s.sync_en = false;
  s.n_int = 1;
  s.start = 33;
  s.carr_phase = 0x12345678u;
  s.carr_freq = -0x01234567;
  s.code_chip = 60;
  s.code_frac = 0x9ABCDEF0u;
  s.code_rate = 0x3A000001u;
  s.sec_valid = true;
  const uint8_t sec_start[4] = {2, 1, 3, 6};
  for (int k = 0; k < 4; ++k) s.sec_phase[k] = sec_start[k];

  lao::Model model(1, true, true, false);
  model.set_intake(0, 0, 12);
  model.load_codes(1, codes.primary, codes.secondary);
  model.start(1, s);

  const int samples = 3000;
  std::vector<int> sample_i(samples), sample_q(samples);
  uint64_t state = 41;
  for (int n = 0; n < samples; ++n) {
    sample_i[n] = int(next_random(state) % 16) - 8;
    sample_q[n] = int(next_random(state) % 16) - 8;
    model.sample(int8_t(sample_i[n]), int8_t(sample_q[n]), false);
  }
  std::vector<lao::Dump> dumps = model.take_dumps();

  // Reference dumps
  const int64_t unit = int64_t(1) << 32;
  const int64_t period = int64_t(code_len) * unit;
  const int offsets[13] = {s.off_vel, s.off_fb, 0, -s.off_fb, -s.off_vel, s.off_sb, 0, -s.off_sb,
                           s.off_sb, 0, -s.off_sb, 0, 0};
  std::vector<lao::Dump> expected;
  lao::Dump current{};
  bool open = false;
  int64_t previous_epoch = 0;
  for (int n = int(s.start); n < samples; ++n) {
    int64_t total = int64_t(s.code_chip) * unit + s.code_frac + int64_t(n - s.start) * s.code_rate;
    int64_t epoch = floor_div(total, period);
    int64_t within = total - epoch * period;
    bool epoch_sample = n > int(s.start) && epoch != previous_epoch;
    previous_epoch = epoch;
    int sec[4];
    for (int k = 0; k < 4; ++k) sec[k] = int(positive_mod(sec_start[k] + epoch, sec_len[k]));

    if (epoch_sample) {
      if (open) expected.push_back(current);
      current = lao::Dump{};
      current.chan = 1;
      current.gen = 1;
      current.first = !open;
      current.sec_wipe = true;
      current.time = uint64_t(n);
      for (int k = 0; k < 4; ++k) current.sec_idx[k] = uint8_t(sec[k]);
      current.carr_freq = s.carr_freq;
      current.code_rate = s.code_rate;
      open = true;
    }
    if (!open) continue;

    uint32_t carrier = uint32_t(uint64_t(s.carr_phase) + uint64_t(int64_t(n - int(s.start)) * s.carr_freq));
    int phase_index = int(carrier >> 28);
    std::complex<int> wiped = std::complex<int>(sample_i[n], sample_q[n]) *
                              std::complex<int>(lao::arith::WIPE_COS[phase_index], -lao::arith::WIPE_SIN[phase_index]);
    for (int tap = 0; tap < 13; ++tap) {
      int64_t absolute = floor_div(within + int64_t(offsets[tap]) * (int64_t(1) << 24), unit);
      int64_t wrap = floor_div(absolute, code_len);
      int64_t chip = absolute - wrap * code_len;
      int value[4];
      for (int k = 0; k < 4; ++k) {
        int index = int(positive_mod(sec[k] + wrap, sec_len[k]));
        value[k] = (codes.primary[k][chip] ? -1 : 1) * (codes.secondary[k][index] ? -1 : 1);
      }
      int64_t position = (within >> 16) + int64_t(offsets[tap]) * 256;
      int sc_index = int(positive_mod(position * s.sc_ratio, int64_t(1) << 28) >> 25);
      double theta = (sc_index + 0.5) / 8.0;
      std::complex<int> sc2(int(std::lround(2.0 * altboc_single(theta, s.sc_outer, s.sc_inner))),
                            int(std::lround(2.0 * altboc_single(theta - 0.25, s.sc_outer, s.sc_inner))));
      const std::complex<int> j(0, 1);
      std::complex<int> replica2;
      if (tap <= 4) replica2 = j * value[1] * std::conj(sc2) + j * value[3] * sc2;
      else if (tap <= 7) replica2 = j * value[1] * std::conj(sc2);
      else if (tap <= 10) replica2 = j * value[3] * sc2;
      else if (tap == 11) replica2 = value[0] * std::conj(sc2);
      else replica2 = value[2] * sc2;
      std::complex<int> product2 = wiped * std::conj(replica2);
      current.tap_i[tap] += product2.real() / 2;
      current.tap_q[tap] += product2.imag() / 2;
    }
    current.count++;
  }

  check(dumps.size() == expected.size() && dumps.size() >= 8, "brute-force dump count",
        format("%g %g", dumps.size(), expected.size()));
  size_t count = std::min(dumps.size(), expected.size());
  for (size_t d = 0; d < count; ++d) {
    const lao::Dump& a = dumps[d];
    const lao::Dump& b = expected[d];
    bool same = a.chan == b.chan && a.gen == b.gen && a.first == b.first && a.sec_wipe == b.sec_wipe &&
                a.count == b.count && a.time == b.time && !a.sat && a.carr_freq == b.carr_freq &&
                a.code_rate == b.code_rate;
    for (int k = 0; k < 4; ++k) same = same && a.sec_idx[k] == b.sec_idx[k];
    for (int t = 0; t < 13; ++t) same = same && a.tap_i[t] == b.tap_i[t] && a.tap_q[t] == b.tap_q[t];
    check(same, "brute-force dump " + std::to_string(d));
  }
}

}  // namespace

int main() {
  test_codes();
  test_generator();
  test_wipeoff();
  test_replica();
  test_accumulator();
  test_tap_chips();
  test_slew();
  test_intake();
  test_noiseless_taps();
  test_boundaries();
  test_dump_brute_force();

  std::printf("%d checks, %d failed\n", checks, failures);
  if (failures != 0) {
    std::printf("FAILED\n");
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}
