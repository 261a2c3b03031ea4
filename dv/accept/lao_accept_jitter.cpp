#include <cmath>
#include <complex>
#include <cstdio>
#include <vector>

#include "lao_accept.h"
#include "lao_float.h"
#include "lao_loop_model.h"

using tb::Bench;
using tb::Expect;

namespace {

constexpr double kSampleRate = 120e6;
constexpr uint64_t kStartLead = 1000;

struct Setup {
  uint32_t code_len;
  unsigned points;   // measurements per run
  unsigned settle;   // dumps before the first measurement, 0 to start at the lock report
  unsigned limit;    // dumps before a run is declared incomplete
};

struct Run {
  double cn0;
  unsigned seed;
  bool complete = false;
  double rtl_jitter = 0.0, float_jitter = 0.0;
  double rtl_bias = 0.0, float_bias = 0.0;
};

void statistics(const std::vector<double>& errors, double& bias, double& jitter) {
  double sum = 0.0;
  for (double e : errors) sum += e;
  bias = errors.empty() ? 0.0 : sum / errors.size();
  double squares = 0.0;
  for (double e : errors) squares += (e - bias) * (e - bias);
  jitter = errors.size() > 1 ? std::sqrt(squares / (errors.size() - 1)) : 0.0;
}

void run_one(Bench& bench, const Setup& setup, Run& run) {
  bench.reset(4);
  bench.run(4);
  tests::check_build(bench);

  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps,
                   bench.build.vevl_taps, true);
  lao::LoopModel loop(bench.build.data_taps);
  loop.attach(model);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(3) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 3, 12);

  // SIGNAL
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(run.seed * 1000 + 17, setup.code_len, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = 1000.0 + 37.0 * run.seed;
  config.cn0 = run.cn0;
  config.gain = 20.0;
  config.code_phase = 100.0 * setup.code_len + 0.0777 * setup.code_len * run.seed;
  config.carrier_phase = 0.1 * run.seed;
  config.seed = run.seed;
  lao::SignalGenerator generator(config, codes);

  // CHANNEL
  const unsigned chan = 0;
  const uint64_t start = tests::receiver_time(bench) + kStartLead;
  lao::ChannelSettings s = accept::start_on_signal(generator, sec_len, start, kSampleRate, 0.0, 0.0);
  s.off_fb = 13;
  const double epoch_seconds = setup.code_len / lao::E5_CHIP_RATE;
  accept::loop_gains(s, epoch_seconds, 5);
  tests::load_codes(bench, chan, codes);
  model.load_codes(chan, codes.primary, codes.secondary);
  tests::write_settings(bench, chan, s);
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS | LAO_REC_EN_EVENT);
  bench.command(chan, LAO_OP_TRACK_JOINT, 0x21, Expect::accepted());
  model.start(chan, s);
  lao::FloatTracker tracker(s, codes);

  // SAMPLES
  // One measurement in the middle of every epoch, on both trackers.
  const uint64_t epoch_samples = static_cast<uint64_t>(std::llround(epoch_seconds * kSampleRate));
  for (unsigned k = 1; k <= setup.limit; ++k) {
    bench.samples.strobe_samples.insert(start + k * epoch_samples + epoch_samples / 2);
  }
  bench.samples.sent = 0;
  bench.samples.source = [&](int8_t& i, int8_t& q) {
    const lao::IqSample sample = generator.next();
    i = sample.i;
    q = sample.q;
  };
  bench.samples.on_sample = [&](int8_t i, int8_t q, bool mark) {
    model.sample(i, q, mark);
    tracker.sample(std::complex<double>(i, q), mark);
  };
  bench.samples.spacing = 3;

  std::vector<double> rtl_errors, float_errors;
  std::vector<lao::FloatDump> float_dumps;
  std::vector<lao::FloatMeas> float_meas;
  uint64_t rtl_lock = UINT64_MAX, float_lock = UINT64_MAX;
  const uint64_t settle_time = start + uint64_t(setup.settle) * epoch_samples;
  size_t rtl_seen = 0;
  for (unsigned epoch = 0; epoch <= setup.limit + 1; ++epoch) {
    const uint64_t target = start + (epoch + 1) * epoch_samples;
    bench.wait_for([&] { return bench.samples.sent >= target; }, epoch_samples * 6 + 10000, "samples");

    // lock of each tracker, known once the dump behind the report has ended
    for (const auto& event : bench.records.events[chan]) {
      if (event.event == LAO_EVT_LOCK && rtl_lock == UINT64_MAX) rtl_lock = event.time + epoch_samples;
    }
    for (const auto& dump : tracker.take_dumps()) {
      if (dump.locked && float_lock == UINT64_MAX) float_lock = dump.time + dump.count;
      float_dumps.push_back(dump);
    }
    const uint64_t rtl_from = setup.settle ? settle_time : rtl_lock;
    const uint64_t float_from = setup.settle ? settle_time : float_lock;

    const auto& records = bench.records.meas[chan];
    for (; rtl_seen < records.size(); ++rtl_seen) {
      const auto& record = records[rtl_seen];
      if (record.time < rtl_from || rtl_errors.size() >= setup.points) continue;
      rtl_errors.push_back(accept::code_error(generator, record.time, record.chip, record.frac));
    }
    for (const auto& latch : tracker.take_meas()) {
      float_meas.push_back(latch);
      if (latch.time < float_from || float_errors.size() >= setup.points) continue;
      const lao::Truth truth = generator.truth(latch.time);
      double error = latch.code_phase - (truth.chip + truth.chip_fraction);
      if (error > setup.code_len / 2.0) error -= setup.code_len;
      if (error < -(setup.code_len / 2.0)) error += setup.code_len;
      float_errors.push_back(error);
    }
    if (rtl_errors.size() >= setup.points && float_errors.size() >= setup.points) break;
  }
  bench.samples.spacing = 0;
  bench.samples.on_sample = nullptr;
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(3000);

  // BIT-EXACT AGAINST THE MODEL
  const auto dumps = accept::dumps_of(model.take_dumps(), chan);
  const auto meas = accept::meas_of(model.take_meas(), chan);
  const auto reports = loop.take_reports();
  const unsigned compared = tests::compare_dumps(bench, chan, dumps);
  tests::compare_meas(bench, chan, meas);
  bench.records.check_meas_status(chan, dumps, reports, {{1, 0}});
  unsigned model_locks = 0;
  for (const auto& report : reports) model_locks += report.kind == lao::REPORT_LOCK;
  unsigned lock_events = 0;
  for (const auto& event : bench.records.events[chan]) lock_events += event.event == LAO_EVT_LOCK;
  bench.check(lock_events == model_locks, "%u lock events, model %u", lock_events, model_locks);
  accept::check_clean(bench);

  run.complete = rtl_errors.size() == setup.points && float_errors.size() == setup.points;
  if (!run.complete) {
    bench.check(false, "C/N0 %.0f seed %u incomplete: RTL lock %s, float lock %s, points %zu and %zu of %u",
                run.cn0, run.seed, rtl_lock == UINT64_MAX ? "never" : "seen",
                float_lock == UINT64_MAX ? "never" : "seen", rtl_errors.size(), float_errors.size(),
                setup.points);
  }
  statistics(rtl_errors, run.rtl_bias, run.rtl_jitter);
  statistics(float_errors, run.float_bias, run.float_jitter);
  bench.note("C/N0 %.0f seed %u: %u dumps bit-exact, RTL jitter %.6f chip (bias %.6f), "
             "float %.6f (bias %.6f)",
             run.cn0, run.seed, compared, run.rtl_jitter, run.rtl_bias, run.float_jitter, run.float_bias);

  for (auto& queue : bench.records.dumps) queue.clear();
  for (auto& queue : bench.records.meas) queue.clear();
  for (auto& queue : bench.records.events) queue.clear();
  tests::drain_commands(bench, 0xEE);
}

}  // namespace

// The release length counts 300 measurements from the lock report over 8 seeds. The short length
// takes one seed and counts 6 measurements after 2 dumps from a start on the true phase, which
// proves the harness and the bit-exact match but says little about the jitter itself.
// +jitter_cn0 and +jitter_seed restrict a run to one level and one seed, so that the release
// length can run as parallel processes. Each run prints a JITTER_RUN line that the combining step
// of the make target reads.
LAO_TEST(accept_jitter, "accept-jitter") {
  accept::line_buffered();
  const bool full = accept::full_length();
  const Setup setup = full ? Setup{10230, 300, 0, 1400} : Setup{10230, 6, 2, 10};
  const unsigned seed_only = static_cast<unsigned>(tb::plusarg_u64("jitter_seed", 0));
  const unsigned cn0_only = static_cast<unsigned>(tb::plusarg_u64("jitter_cn0", 0));
  const unsigned seeds = full ? 8 : 1;
  if (full) bench.cycle_limit = UINT64_MAX;

  for (double cn0 : {45.0, 35.0}) {
    if (cn0_only != 0 && cn0 != static_cast<double>(cn0_only)) continue;
    double rtl_power = 0.0, float_power = 0.0;
    unsigned complete = 0, runs = 0;
    for (unsigned seed = 1; seed <= seeds; ++seed) {
      if (seed_only != 0 && seed != seed_only) continue;
      Run run{cn0, seed};
      run_one(bench, setup, run);
      ++runs;
      std::printf("JITTER_RUN cn0 %.0f seed %u complete %d rtl %.9f float %.9f rtl_bias %.9f float_bias %.9f\n", cn0,
                  seed, run.complete ? 1 : 0, run.rtl_jitter, run.float_jitter, run.rtl_bias, run.float_bias);
      if (!run.complete) continue;
      ++complete;
      rtl_power += run.rtl_jitter * run.rtl_jitter;
      float_power += run.float_jitter * run.float_jitter;
    }
    bench.check(runs > 0, "C/N0 %.0f: no run selected", cn0);
    bench.check(complete == runs, "C/N0 %.0f: %u of %u runs complete", cn0, complete, runs);
    if (complete == 0) continue;
    const double excess = 10.0 * std::log10(rtl_power / float_power);
    bench.note("JITTER C/N0 %.0f dB-Hz: RTL %.6f chip, float %.6f chip, excess %.2f dB over %u seeds",
               cn0, std::sqrt(rtl_power / complete), std::sqrt(float_power / complete), excess, complete);
    // The short length has too few points to bound the jitter from below.
    if (seed_only == 0) {
      bench.check(full ? std::fabs(excess) <= 1.0 : excess <= 1.0,
                  "C/N0 %.0f: RTL jitter %.2f dB from the float model (limit 1 dB)", cn0, excess);
    }
  }
}
