#include <memory>
#include <vector>

#include "lao_loop_model.h"
#include "lao_siggen.h"
#include "lao_test_model.h"

using tb::Bench;
using tb::Expect;

namespace {

constexpr uint32_t kCodeLen = 1023;
constexpr double kSampleRate = 120e6;
constexpr double kSamplesPerEpoch = 4400.0;

// Reset loop settings with a window of four updates, so lock can be declared within a short run.
void loop_settings(lao::ChannelSettings& s) {
  s.loop[0] = (2999u << 16) | 2005u;
  s.loop[1] = (2048u << 16) | 8896u;
  s.loop[2] = 1298u;
  s.loop[3] = (80u << 24) | (2u << 16) | 36003u;
  s.loop[4] = (2048u << 16) | 440u;
  s.loop[5] = (9216u << 16) | 6554u;
  s.loop[6] = 0;
  s.loop[7] = 0;
}

struct Start {
  unsigned chan;
  double code_error;  // chips, replica late when positive
  double doppler_error;
};

}  // namespace

LAO_TEST(top_track, "top-track") {
  bench.reset(4);
  bench.run(4);
  tests::check_build(bench);

  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps,
                   bench.build.vevl_taps, true);
  lao::LoopModel loop(bench.build.data_taps);
  loop.attach(model);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 2, 12);

  // one generated signal, seen by three channels with different start errors
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0x7A11, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.chip_rate = kCodeLen * kSampleRate / kSamplesPerEpoch;
  config.doppler = 1500.0;
  config.code_phase = 100.4;
  config.cn0 = 75.0;
  config.gain = 5.0;
  config.seed = 5;
  lao::SignalGenerator generator(config, codes);

  const uint64_t now = tests::receiver_time(bench);
  const std::vector<Start> starts = {{0, 0.0, 0.0}, {13, 0.06, 0.0}, {23, -0.1, 3000.0}};
  for (const auto& item : starts) {
    lao::ChannelSettings s;
    s.code_len = kCodeLen;
    for (unsigned k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
    s.n_int = 1;
    s.n_ext = 1;
    s.sync_en = false;
    s.data_en = false;
    s.sec_valid = true;
    loop_settings(s);
    s.start = now + 200 + 7 * item.chan;
    const lao::NcoStart truth = generator.nco_start(s.start);
    s.carr_phase = truth.carr_phase;
    s.carr_freq = truth.carr_freq + static_cast<int32_t>(item.doppler_error / kSampleRate * 4294967296.0);
    s.code_rate = truth.code_rate;
    int64_t phase = (int64_t(truth.code_chip) << 32) + truth.code_frac -
                    static_cast<int64_t>(item.code_error * 4294967296.0);
    const int64_t span = int64_t(kCodeLen) << 32;
    phase = ((phase % span) + span) % span;
    s.code_chip = static_cast<uint16_t>(phase >> 32);
    s.code_frac = static_cast<uint32_t>(phase);
    for (unsigned k = 0; k < 4; ++k) s.sec_phase[k] = truth.sec_phase[k];

    tests::load_codes(bench, item.chan, codes);
    model.load_codes(static_cast<int>(item.chan), codes.primary, codes.secondary);
    tests::write_settings(bench, item.chan, s);
    bench.write_ok(LAO_CH_BASE(item.chan) + LAO_CH_REC_EN,
                   LAO_REC_EN_DUMP | LAO_REC_EN_MEAS | LAO_REC_EN_EVENT);
    bench.command(item.chan, tests::track_opcode(s), static_cast<uint8_t>(0x80 + item.chan),
                  Expect::done());
    model.start(static_cast<int>(item.chan), s);
  }
  bench.check(tests::receiver_time(bench) == now, "receiver time moved with no samples");

  // samples and measurement strobes
  const uint64_t total = 26 * static_cast<uint64_t>(kSamplesPerEpoch);
  for (uint64_t sample = 20000; sample < total; sample += 15013) bench.samples.strobe_samples.insert(sample);
  bench.samples.sent = 0;
  bench.samples.source = [&](int8_t& i, int8_t& q) {
    const lao::IqSample sample = generator.next();
    i = sample.i;
    q = sample.q;
  };
  bench.samples.on_sample = [&](int8_t i, int8_t q, bool mark) { model.sample(i, q, mark); };
  bench.samples.spacing = 3;
  bench.wait_for([&] { return bench.samples.sent >= total; }, total * 3 + 100, "samples");
  bench.samples.spacing = 0;
  bench.samples.on_sample = nullptr;
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(5000);

  // every start reached lock and the dumps, measurements and lock events match the model
  bench.check(bench.records.all_complete(), "a track command did not reach lock");
  const auto dumps = model.take_dumps();
  const auto meas = model.take_meas();
  const auto reports = loop.take_reports();
  for (const auto& item : starts) {
    std::vector<lao::Dump> expected;
    for (const auto& dump : dumps) {
      if (dump.chan == static_cast<int>(item.chan)) expected.push_back(dump);
    }
    std::vector<lao::Meas> expected_meas;
    for (const auto& latch : meas) {
      if (latch.chan == static_cast<int>(item.chan) && latch.running) expected_meas.push_back(latch);
    }
    const unsigned compared = tests::compare_dumps(bench, item.chan, expected);
    tests::compare_meas(bench, item.chan, expected_meas);

    unsigned locks = 0;
    for (const auto& report : reports) {
      if (report.chan == static_cast<int>(item.chan) && report.kind == lao::REPORT_LOCK) ++locks;
    }
    unsigned lock_events = 0;
    for (const auto& event : bench.records.events[item.chan]) lock_events += event.event == LAO_EVT_LOCK;
    bench.check(locks > 0, "model of channel %u never locks", item.chan);
    bench.check(lock_events == locks, "channel %u sent %u lock events, model %u", item.chan,
                lock_events, locks);
    const unsigned state = LAO_STATE_STATE(bench.read(LAO_CH_BASE(item.chan) + LAO_CH_STATE));
    bench.check(state == LAO_TRACKING, "channel %u in state %u at the end", item.chan, state);
    bench.note("channel %u: %u dumps compared, %u lock reports", item.chan, compared, locks);
  }
  bench.check(bench.read(LAO_LATE_CHANNELS) == 0, "late updates");
  tests::drain_commands(bench, 0xEE);
}
