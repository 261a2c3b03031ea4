#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "lao_codes.h"
#include "lao_float.h"
#include "lao_loop_model.h"
#include "lao_model.h"
#include "lao_siggen.h"

namespace {

constexpr double SAMPLE_RATE = 120e6;
constexpr uint32_t CODE_LEN = 10230;
constexpr uint64_t START = 1000;
constexpr uint64_t SAMPLES_PER_EPOCH = 120000;

struct Run {
  double cn0;
  uint64_t seed;
  double fixed_jitter = 0.0;         // chips
  double float_jitter = 0.0;
  double fixed_bias = 0.0;
  double float_bias = 0.0;
  int fixed_points = 0;
  int float_points = 0;
  bool fixed_locked = false;
  bool float_locked = false;
  bool fixed_plock = false;          // flags of the last window
  bool fixed_clock = false;
};

double wrap_error(double error) {
  if (error > CODE_LEN / 2.0) return error - CODE_LEN;
  if (error < -(CODE_LEN / 2.0)) return error + CODE_LEN;
  return error;
}

void statistics(const std::vector<double>& errors, double& bias, double& jitter) {
  double sum = 0.0, squares = 0.0;
  for (double e : errors) sum += e;
  bias = errors.empty() ? 0.0 : sum / errors.size();
  for (double e : errors) squares += (e - bias) * (e - bias);
  jitter = errors.size() > 1 ? std::sqrt(squares / (errors.size() - 1)) : 0.0;
}

// Both trackers see the same 8-bit samples and are measured at the same sample, once per epoch.
// With settle > 0 the measurement starts after that many epochs instead of at lock.
void run_one(Run& run, int dumps_after_lock, int settle) {
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  lao::ChannelCodes codes = lao::make_channel_codes(run.seed * 1000 + 17, CODE_LEN, sec_len);

  lao::SignalConfig config;
  config.sample_rate = SAMPLE_RATE;
  config.doppler = 1000.0 + 37.0 * run.seed;
  config.cn0 = run.cn0;
  config.gain = 20.0;
  config.code_phase = 100.0 * CODE_LEN + 777.7 * run.seed;
  config.carrier_phase = 0.1 * run.seed;
  config.seed = run.seed;
  lao::SignalGenerator generator(config, codes);
  lao::NcoStart words = generator.nco_start(START);

  lao::ChannelSettings s;
  s.code_len = CODE_LEN;
  for (int k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.mode = 0;
  s.off_fb = 13;
  s.n_int = 1;
  s.n_ext = 1;
  s.sync_en = false;
  s.start = START;
  s.carr_phase = words.carr_phase;
  s.carr_freq = words.carr_freq;
  s.code_chip = words.code_chip;
  s.code_frac = words.code_frac;
  s.code_rate = words.code_rate;
  s.sec_valid = true;
  for (int k = 0; k < 4; ++k) s.sec_phase[k] = words.sec_phase[k];

  const int chan = 0;
  lao::Model model(1, true, true, true);
  lao::LoopModel loop(true);
  loop.attach(model);
  model.set_intake(0, 3, 12);
  model.load_codes(chan, codes.primary, codes.secondary);
  model.start(chan, s);
  lao::FloatTracker tracker(s, codes);

  std::vector<double> fixed_errors, float_errors;
  bool fixed_locked = false, float_locked = false;
  const uint64_t limit = START + SAMPLES_PER_EPOCH * uint64_t(dumps_after_lock + 400);

  for (uint64_t n = 0; n < limit; ++n) {
    bool meas = n > START && (n - START) % SAMPLES_PER_EPOCH == SAMPLES_PER_EPOCH / 2;
    lao::IqSample x = generator.next();
    model.sample(x.i, x.q, meas);
    tracker.sample(std::complex<double>(x.i, x.q), meas);
    if (!meas) continue;

    for (const lao::Report& r : loop.take_reports()) {
      if (r.kind == lao::REPORT_LOCK) fixed_locked = true;
    }
    for (const lao::FloatDump& d : tracker.take_dumps()) {
      if (d.locked) float_locked = true;
    }
    model.take_dumps();
    if (settle > 0 && n >= START + SAMPLES_PER_EPOCH * uint64_t(settle)) fixed_locked = float_locked = true;

    lao::Truth truth = generator.truth(n);
    double signal = truth.chip + truth.chip_fraction;
    for (const lao::Meas& m : model.take_meas()) {
      if (m.chan != chan || !fixed_locked || int(fixed_errors.size()) >= dumps_after_lock) continue;
      fixed_errors.push_back(wrap_error(m.chip + m.frac / 4294967296.0 - signal));
    }
    for (const lao::FloatMeas& m : tracker.take_meas()) {
      if (!float_locked || int(float_errors.size()) >= dumps_after_lock) continue;
      float_errors.push_back(wrap_error(m.code_phase - signal));
    }
    if (int(fixed_errors.size()) >= dumps_after_lock && int(float_errors.size()) >= dumps_after_lock) break;
  }

  run.fixed_plock = loop.state(chan).plock;
  run.fixed_clock = loop.state(chan).clock;
  run.fixed_locked = fixed_locked;
  run.float_locked = float_locked;
  run.fixed_points = int(fixed_errors.size());
  run.float_points = int(float_errors.size());
  statistics(fixed_errors, run.fixed_bias, run.fixed_jitter);
  statistics(float_errors, run.float_bias, run.float_jitter);
}

}  // namespace

int main(int argc, char** argv) {
  int seeds = argc > 1 ? std::atoi(argv[1]) : 8;
  int dumps_after_lock = argc > 2 ? std::atoi(argv[2]) : 300;
  int settle = argc > 3 ? std::atoi(argv[3]) : 0;
  unsigned threads = argc > 4 ? unsigned(std::max(1, std::atoi(argv[4]))) : 2u;
  const double levels[2] = {45.0, 35.0};

  std::vector<Run> runs;
  for (double cn0 : levels) {
    for (int seed = 1; seed <= seeds; ++seed) runs.push_back({cn0, uint64_t(seed)});
  }

  std::atomic<size_t> next(0);
  std::vector<std::thread> workers;
  for (unsigned t = 0; t < threads; ++t) {
    workers.emplace_back([&]() {
      for (size_t i = next++; i < runs.size(); i = next++) run_one(runs[i], dumps_after_lock, settle);
    });
  }
  for (auto& worker : workers) worker.join();

  bool pass = true;
  std::printf("%8s %5s %14s %14s %12s %12s %8s\n", "C/N0", "seed", "fixed (chip)", "float (chip)", "fixed bias",
              "float bias", "dB");
  for (double cn0 : levels) {
    double fixed_power = 0.0, float_power = 0.0;
    for (const Run& run : runs) {
      if (run.cn0 != cn0) continue;
      bool complete = run.fixed_locked && run.float_locked && run.fixed_points == dumps_after_lock &&
                      run.float_points == dumps_after_lock;
      if (!complete) {
        std::printf("%8.1f %5llu incomplete: lock %d %d, points %d %d, last window plock %d clock %d\n", cn0,
                    (unsigned long long)run.seed, run.fixed_locked, run.float_locked, run.fixed_points,
                    run.float_points, run.fixed_plock, run.fixed_clock);
        pass = false;
        continue;
      }
      std::printf("%8.1f %5llu %14.6f %14.6f %12.6f %12.6f %8.2f\n", cn0, (unsigned long long)run.seed,
                  run.fixed_jitter, run.float_jitter, run.fixed_bias, run.float_bias,
                  20.0 * std::log10(run.fixed_jitter / run.float_jitter));
      fixed_power += run.fixed_jitter * run.fixed_jitter;
      float_power += run.float_jitter * run.float_jitter;
    }
    double excess = 10.0 * std::log10(fixed_power / float_power);
    bool within = excess <= 1.0;
    pass = pass && within;
    std::printf("%8.1f  all   %14.6f %14.6f %34.2f %s\n", cn0, std::sqrt(fixed_power / seeds),
                std::sqrt(float_power / seeds), excess, within ? "within 1 dB" : "EXCEEDS 1 dB");
  }
  std::printf(pass ? "PASSED\n" : "FAILED\n");
  return pass ? 0 : 1;
}
