#ifndef LAO_ACCEPT_H
#define LAO_ACCEPT_H

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "lao_siggen.h"
#include "lao_test_model.h"

namespace accept {

constexpr double kTwo32 = 4294967296.0;

inline bool full_length() { return tb::plusarg("length", "short") == "full"; }

// Line-buffered output, so that a run of several hours can be followed in its log. Must be called
// before the first line is printed.
inline void line_buffered() { std::setvbuf(stdout, nullptr, _IOLBF, 0); }

inline uint64_t by_length(uint64_t short_value, uint64_t full_value) {
  return full_length() ? full_value : short_value;
}

// LOOP GAINS
// Reset bandwidths (10 Hz third-order PLL, 5 Hz carrier-aided DLL, FLL removing 1/8 of the
// frequency error) recomputed for an update of `seconds`.
inline void loop_gains(lao::ChannelSettings& s, double seconds, unsigned window_log2) {
  const double pll_bandwidth = 10.0;
  const double dll_bandwidth = 5.0;
  const double w0 = pll_bandwidth / 0.7845;
  const auto word = [](double value, double scale) {
    return static_cast<uint32_t>(std::lround(value * scale)) & 0xFFFFu;
  };
  const uint32_t k1 = word(2.4 * w0 * seconds, 65536.0);
  const uint32_t k2 = word(1.1 * w0 * w0 * seconds * seconds, 16777216.0);
  const uint32_t k3 = word(std::pow(w0 * seconds, 3.0), 4294967296.0);
  const double bt = dll_bandwidth * seconds;
  const uint32_t c1 = word(4.0 * bt / (1.0 + 2.0 * bt), 65536.0);
  s.loop[0] = k1 | (k2 << 16);
  s.loop[1] = k3 | (2048u << 16);
  s.loop[2] = c1;
  s.loop[3] = 36003u | (window_log2 << 16) | (80u << 24);
  s.loop[4] = 440u | (2048u << 16);
  s.loop[5] = 22938u | (9216u << 16);
  s.loop[6] = 0;
  s.loop[7] = 0;
}

// CHANNEL START FROM THE SIGNAL
// Settings that start a channel on sample `start` with the true NCO words of the generator,
// offset by a code error (chips, replica late when positive) and a Doppler error (Hz).
inline lao::ChannelSettings start_on_signal(const lao::SignalGenerator& generator,
                                            const uint8_t sec_len[4], uint64_t start,
                                            double sample_rate, double code_error,
                                            double doppler_error) {
  lao::ChannelSettings s;
  s.code_len = generator.code_len();
  for (unsigned k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.start = start;
  s.sec_valid = true;
  s.sync_en = false;
  s.data_en = false;
  s.n_int = 1;
  s.n_ext = 1;
  s.mode = 0;
  const lao::NcoStart truth = generator.nco_start(start);
  s.carr_phase = truth.carr_phase;
  s.carr_freq = truth.carr_freq + static_cast<int32_t>(std::lround(doppler_error / sample_rate * kTwo32));
  s.code_rate = truth.code_rate;
  const int64_t span = int64_t(s.code_len) << 32;
  int64_t phase = (int64_t(truth.code_chip) << 32) + truth.code_frac -
                  static_cast<int64_t>(std::llround(code_error * kTwo32));
  int64_t wraps = 0;
  while (phase < 0) {
    phase += span;
    --wraps;
  }
  while (phase >= span) {
    phase -= span;
    ++wraps;
  }
  s.code_chip = static_cast<uint16_t>(phase >> 32);
  s.code_frac = static_cast<uint32_t>(phase);
  for (unsigned k = 0; k < 4; ++k) {
    const int length = s.sec_len[k];
    s.sec_phase[k] = static_cast<uint8_t>(((truth.sec_phase[k] + wraps) % length + length) % length);
  }
  return s;
}

// Code error of a measured phase against the truth, in chips, wrapped into half a code period.
inline double code_error(const lao::SignalGenerator& generator, uint64_t sample, uint16_t chip,
                         uint32_t frac) {
  const lao::Truth truth = generator.truth(sample);
  const double length = generator.code_len();
  double error = chip + frac / kTwo32 - (truth.chip + truth.chip_fraction);
  if (error > length / 2.0) error -= length;
  if (error < -length / 2.0) error += length;
  return error;
}

// MODEL COMPARISON
inline std::vector<lao::Dump> dumps_of(const std::vector<lao::Dump>& all, unsigned chan) {
  std::vector<lao::Dump> out;
  for (const auto& dump : all) {
    if (dump.chan == static_cast<int>(chan)) out.push_back(dump);
  }
  return out;
}

inline std::vector<lao::Meas> meas_of(const std::vector<lao::Meas>& all, unsigned chan) {
  std::vector<lao::Meas> out;
  for (const auto& latch : all) {
    if (latch.chan == static_cast<int>(chan) && latch.running) out.push_back(latch);
  }
  return out;
}

// Checks what every finished scenario must show at the ports.
inline void check_clean(tb::Bench& bench) {
  bench.check(bench.read(LAO_OVERRUN_COUNT) == 0, "overruns: %u", bench.read(LAO_OVERRUN_COUNT));
  bench.check((bench.read(LAO_STICKY) & LAO_STICKY_OVERRUN) == 0, "overrun sticky flag set");
  bench.check(bench.read(LAO_DROP_DUMP) == 0 && bench.read(LAO_DROP_MEAS) == 0 &&
                  bench.read(LAO_DROP_EVENT) == 0,
              "records dropped with the stream always ready");
  bench.check(bench.read(LAO_LATE_CHANNELS) == 0, "late updates on channels 0x%06x",
              bench.read(LAO_LATE_CHANNELS));
}

}  // namespace accept

#endif
