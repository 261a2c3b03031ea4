#ifndef LAO_IFM_TEST_UTIL_H
#define LAO_IFM_TEST_UTIL_H

#include <cmath>
#include <memory>
#include <random>
#include <vector>

#include "lao_ifm_tb.h"

namespace itb {

// STIMULUS
// CW tones with a slow drift and phase flips, Gaussian noise and rectangular pulses, rounded and
// clamped to 8 bits.
struct Tone {
  double amplitude = 0;  // input LSB
  double frequency = 0;  // cycles per sample
  double drift = 0;      // change of frequency per sample
  double phase = 0;
};

struct Stimulus {
  std::vector<Tone> tones;
  double noise = 0;             // standard deviation per part, input LSB
  uint64_t pulse_period = 0;    // samples, 0 for none
  uint64_t pulse_length = 0;
  double pulse_amplitude = 0;
  uint64_t flip_period = 0;     // samples between phase flips of every tone, 0 for none
  uint64_t n = 0;
  std::mt19937_64 rng;
  std::normal_distribution<double> gauss{0.0, 1.0};

  explicit Stimulus(uint64_t seed) : rng(seed) {}

  static int8_t clamp8(double v) {
    const long x = std::lround(v);
    return int8_t(x > 127 ? 127 : x < -128 ? -128 : x);
  }

  void next(int8_t& i, int8_t& q) {
    double re = noise * gauss(rng), im = noise * gauss(rng);
    for (auto& tone : tones) {
      re += tone.amplitude * std::cos(tone.phase);
      im += tone.amplitude * std::sin(tone.phase);
      tone.phase += 2 * M_PI * tone.frequency;
      tone.frequency += tone.drift;
      if (flip_period && n % flip_period == flip_period - 1) tone.phase += M_PI;
    }
    if (pulse_period && n % pulse_period < pulse_length && n > pulse_period) {
      re += pulse_amplitude;
      im -= 0.8 * pulse_amplitude;
    }
    ++n;
    i = clamp8(re);
    q = clamp8(im);
  }
};

inline void use(Bench& bench, const std::shared_ptr<Stimulus>& stimulus) {
  bench.samples.source = [stimulus](int8_t& i, int8_t& q) { stimulus->next(i, q); };
}

// REGISTER HELPERS
inline uint32_t notch_cfg(int pole, int step, int pulse, int stages) {
  return uint32_t(pole) | (uint32_t(step) << 8) | (uint32_t(pulse) << 16) | (uint32_t(stages) << 24);
}
inline uint32_t blank_cfg(bool enable, bool fixed, int floor_shift, int ratio) {
  return uint32_t(enable) | (uint32_t(fixed) << 1) | (uint32_t(floor_shift) << 4) | (uint32_t(ratio) << 12);
}
inline uint32_t stage_cmd(int stage, int op) { return uint32_t(stage) | (uint32_t(op) << 4); }
inline uint32_t seed_part(double v) { return uint32_t(int32_t(std::lround(v * 262144.0))) & 0xFFFFF; }

inline void start(Bench& bench) {
  bench.reset(4);
  bench.write(R_IRQ_ENABLE, 0x7F);
}

// Waits, with the stream running, until the pending bits of STATUS in `bits` have cleared.
inline void wait_status_clear(Bench& bench, uint32_t bits, uint64_t limit = 400000) {
  const uint64_t until = bench.cycle + limit;
  while (bench.cycle < until) {
    if ((bench.read(R_STATUS) & bits) == 0) return;
    bench.run(20);
  }
  bench.check(false, "STATUS bits 0x%x still set after %llu cycles", bits, (unsigned long long)limit);
}

// With the stream stopped the apply waits for its sample, and the stream start takes it.
inline void apply(Bench& bench) {
  bench.write(R_CTRL, 1);
  if (bench.samples.spacing > 0) wait_status_clear(bench, 1);
}

inline void seed(Bench& bench, int stage, double re, double im) {
  bench.write(R_SEED_RE, seed_part(re));
  bench.write(R_SEED_IM, seed_part(im));
  bench.write(R_STAGE_CMD, stage_cmd(stage, 3));
  wait_status_clear(bench, 2);
}

// Snapshot set as software reads it: sequence, counts, sequence again.
inline void read_snapshot(Bench& bench) {
  bench.read(R_SNAP_SEQ);
  for (uint32_t addr = R_SNAP_IN_POWER; addr <= R_SNAP_DUTY; addr += 4) bench.read(addr);
  for (int k = 0; k < bench.num_notch; ++k) bench.read(R_SNAP_SAT + 4u * uint32_t(k));
  bench.read(R_SNAP_SEQ);
}

// Every register that follows the stream, read once the stream is quiet.
inline void read_live(Bench& bench) {
  bench.read(R_STATUS);
  bench.read(R_IRQ_STATUS);
  bench.read(R_STICKY);
  bench.read(R_OVERRUN_COUNT);
  for (int k = 0; k < bench.num_notch; ++k) {
    bench.read(stage_reg(k, 0));
    bench.read(stage_reg(k, 4));
    bench.read(stage_reg(k, 8));
  }
  read_snapshot(bench);
}

inline void stream_for(Bench& bench, uint64_t samples) {
  const uint64_t until = bench.score.samples_taken + samples;
  bench.wait_for([&] { return bench.score.samples_taken >= until; }, samples * 64 + 1000,
                 "the stream");
}

inline void require(Bench& bench, bool condition, const char* what) {
  bench.check(condition, "stimulus did not reach: %s", what);
}

}  // namespace itb

#endif
