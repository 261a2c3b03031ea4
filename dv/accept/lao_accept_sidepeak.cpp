#include <cmath>
#include <cstdio>
#include <vector>

#include "lao_accept.h"
#include "lao_loop_model.h"

using tb::Bench;
using tb::Expect;

namespace {

// The block does not know the sample rate, so a 20 Msps signal is driven at the 120 Msps pace to
// keep a 1 ms dump at 60,000 cycles.
constexpr double kSampleRate = 20e6;
constexpr uint32_t kCodeLen = 10230;
constexpr unsigned kDumpLimit = 100;
constexpr double kSettledError = 0.1;  // chips

struct Outcome {
  unsigned run;
  double start_error;
  int detected_at = -1;  // dump of the first side-peak report, from 1
  int value = 0;
  double final_error = 0.0;
  bool passed = false;
};

std::vector<Outcome> run_trial(Bench& bench, unsigned trial) {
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
  const lao::ChannelCodes codes = lao::make_channel_codes(0x5EED00 + trial, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = -2500.0 + 311.0 * trial;
  config.cn0 = 40.0;
  config.gain = 20.0;
  config.code_phase = 4321.0 + 57.3 * trial;
  config.carrier_phase = 0.37 * trial;
  config.seed = 900 + trial;
  lao::SignalGenerator generator(config, codes);

  // CHANNELS
  // Each channel starts on one of the two nearest side peaks, alternating from trial to trial.
  const uint64_t start = tests::receiver_time(bench) + 1000;
  const unsigned channels = bench.build.channels() < 3 ? bench.build.channels() : 3;
  const uint64_t epoch_samples =
      static_cast<uint64_t>(std::llround(kCodeLen / lao::E5_CHIP_RATE * kSampleRate));
  std::vector<Outcome> outcomes;
  for (unsigned chan = 0; chan < channels; ++chan) {
    Outcome outcome;
    outcome.run = trial * channels + chan;
    outcome.start_error = ((chan + trial) % 2 == 0 ? 1.0 : -1.0) / 3.0;
    outcomes.push_back(outcome);

    lao::ChannelSettings s = accept::start_on_signal(generator, sec_len, start + 5 * chan, kSampleRate,
                                                     outcome.start_error, 0.0);
    accept::loop_gains(s, 1e-3, 5);
    s.off_fb = 13;
    s.off_sb = 64;
    tests::load_codes(bench, chan, codes);
    model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS | LAO_REC_EN_EVENT);
    bench.command(chan, LAO_OP_TRACK_JOINT, static_cast<uint8_t>(0x40 + chan), Expect::accepted());
    model.start(static_cast<int>(chan), s);
  }

  // SAMPLES
  for (unsigned k = 1; k <= kDumpLimit + 1; ++k) {
    bench.samples.strobe_samples.insert(start + k * epoch_samples + epoch_samples / 2);
  }
  bench.samples.sent = 0;
  bench.samples.source = [&](int8_t& i, int8_t& q) {
    const lao::IqSample sample = generator.next();
    i = sample.i;
    q = sample.q;
  };
  bench.samples.on_sample = [&](int8_t i, int8_t q, bool mark) { model.sample(i, q, mark); };
  bench.samples.spacing = 3;

  // Runs dump by dump until every channel has been corrected and settled for five more dumps, or
  // the limit is reached.
  int last_detection = -1;
  for (unsigned dump = 1; dump <= kDumpLimit + 1; ++dump) {
    const uint64_t target = start + dump * epoch_samples + epoch_samples / 2 + 10;
    bench.wait_for([&] { return bench.samples.sent >= target; }, epoch_samples * 6 + 10000, "samples");
    bool all = true;
    for (unsigned chan = 0; chan < channels; ++chan) {
      auto& outcome = outcomes[chan];
      if (outcome.detected_at < 0) {
        for (const auto& event : bench.records.events[chan]) {
          if (event.event != LAO_EVT_SIDE_PEAK) continue;
          outcome.detected_at = static_cast<int>((event.time - start) / epoch_samples);
          outcome.value = static_cast<int32_t>(event.value);
          last_detection = std::max(last_detection, outcome.detected_at);
          break;
        }
      }
      all = all && outcome.detected_at >= 0;
    }
    if (all && int(dump) >= last_detection + 5) break;
  }
  bench.samples.spacing = 0;
  bench.samples.on_sample = nullptr;
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(3000);

  // OUTCOME AND MODEL
  const auto all_dumps = model.take_dumps();
  const auto all_meas = model.take_meas();
  const auto reports = loop.take_reports();
  for (unsigned chan = 0; chan < channels; ++chan) {
    auto& outcome = outcomes[chan];
    const auto& meas = bench.records.meas[chan];
    if (!meas.empty()) {
      const auto& last = meas.back();
      outcome.final_error = accept::code_error(generator, last.time, last.chip, last.frac);
    }
    outcome.passed = outcome.detected_at >= 0 && outcome.detected_at < int(kDumpLimit) &&
                     std::fabs(outcome.final_error) < kSettledError;
    bench.note("SIDEPEAK run %u start %+.3f chip: %s at dump %d (k %d), final error %+.4f chip, %s",
               outcome.run, outcome.start_error, outcome.detected_at >= 0 ? "reported" : "not reported",
               outcome.detected_at + 1, outcome.value, outcome.final_error,
               outcome.passed ? "corrected" : "NOT CORRECTED");

    tests::compare_dumps(bench, chan, accept::dumps_of(all_dumps, chan));
    tests::compare_meas(bench, chan, accept::meas_of(all_meas, chan));
    bench.records.check_meas_status(chan, all_dumps, reports, {{1, 0}});
    std::vector<int32_t> expected;
    for (const auto& report : reports) {
      if (report.chan == static_cast<int>(chan) && report.kind == lao::REPORT_SIDE) {
        expected.push_back(static_cast<int32_t>(report.value));
      }
    }
    std::vector<int32_t> seen;
    for (const auto& event : bench.records.events[chan]) {
      if (event.event == LAO_EVT_SIDE_PEAK) seen.push_back(static_cast<int32_t>(event.value));
    }
    bench.check(seen == expected, "channel %u: %zu side-peak events, model %zu, or values differ", chan,
                seen.size(), expected.size());
  }
  accept::check_clean(bench);

  for (auto& queue : bench.records.dumps) queue.clear();
  for (auto& queue : bench.records.meas) queue.clear();
  for (auto& queue : bench.records.events) queue.clear();
  tests::drain_commands(bench, 0xEE);
  return outcomes;
}

}  // namespace

// A channel started on the nearest side peak of the full-band correlation at 40 dB-Hz must be
// reported and corrected within 100 dumps in at least 95 % of runs (19 of 20 at release length).
LAO_TEST(accept_sidepeak, "accept-sidepeak") {
  accept::line_buffered();
  const bool full = accept::full_length();
  const unsigned runs = full ? 20 : 3;
  if (full) bench.cycle_limit = UINT64_MAX;

  std::vector<Outcome> outcomes;
  for (unsigned trial = 0; outcomes.size() < runs; ++trial) {
    for (const auto& outcome : run_trial(bench, trial)) {
      if (outcomes.size() < runs) outcomes.push_back(outcome);
    }
  }
  unsigned passed = 0;
  for (const auto& outcome : outcomes) passed += outcome.passed;
  const unsigned needed = (runs * 19 + 19) / 20;
  bench.note("SIDEPEAK %u of %u runs corrected within %u dumps, %u needed", passed, runs, kDumpLimit, needed);
  bench.check(passed >= needed, "side-peak recovery in %u of %u runs, %u needed", passed, runs, needed);
}
