#include <cmath>
#include <complex>

#include "lao_ifm_gen.h"
#include "lao_siggen.h"
#include "lao_tb.h"
#include "lao_test_model.h"

using tb::Bench;
using tb::Expect;

namespace {

constexpr double kSampleRate = 120e6;
constexpr uint32_t kCodeLen = 511;
constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr uint64_t kLookahead = 128;  // samples of delay of the default front end

}  // namespace

// A CW at J/N 30 dB in the main lobe of the signal, through the front end with its reset settings
// into the one-engine tracking block. Without the notch the tone would leave about 20 dB-Hz.
LAO_TEST(ifm_chain, "ifm-chain") {
  bench.reset(4);
  bench.run(4);
  tests::check_build(bench);
  bench.check(bench.build.engines == 1, "the chain runs on the one-engine build");
  bench.samples.sent = 0;

  // The notched stream is about one LSB rms a part, so the intake keeps every bit.
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(0) | LAO_INTAKE_HIST_LOG2(12));

  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0xC4A1, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = 2100.0;
  config.code_phase = 411.3;
  config.cn0 = 60.0;
  config.seed = 3;
  lao::SignalGenerator generator(config, codes);

  const double tone_frequency = 4.1e6;
  const double tone_amplitude = std::sqrt(1000.0 * 2.0);
  ifm::Adc adc(ifm::AdcConfig(), 2.0 + tone_amplitude * tone_amplitude);
  uint64_t antenna = 0;
  bench.samples.source = [&](int8_t& i, int8_t& q) {
    const double time = double(antenna++) / kSampleRate;
    const std::complex<double> value =
        generator.next_complex() + std::polar(tone_amplitude, kTwoPi * std::fmod(tone_frequency * time, 1.0));
    const ifm::IqSample sample = adc.convert(value);
    i = sample.i;
    q = sample.q;
  };
  bench.samples.spacing = 3;

  // the notch converges before the channel starts
  const uint64_t settle = 25000;
  bench.wait_for([&] { return bench.samples.sent >= settle; }, settle * 3 + 100, "settling samples");
  bench.samples.spacing = 0;
  bench.run(200);

  // A receiver sample t is antenna sample t - LOOKAHEAD, because the front end delays the stream
  // by its look-ahead and sends a fill sample for each of the first.
  const uint64_t now = tests::receiver_time(bench);
  bench.check(now == antenna, "receiver time %llu after %llu samples", (unsigned long long)now,
              (unsigned long long)antenna);
  const uint64_t start = now + 300;
  const double epoch_seconds = kCodeLen / lao::E5_CHIP_RATE;
  lao::ChannelSettings s =
      tests::start_on_signal(generator, sec_len, start - kLookahead, kSampleRate, 0.02, 10.0);
  s.start = start;
  s.off_fb = 13;
  tests::loop_gains(s, epoch_seconds, 3);
  tests::load_codes(bench, 0, codes);
  tests::write_settings(bench, 0, s);
  bench.write_ok(LAO_CH_BASE(0) + LAO_CH_REC_EN, LAO_REC_EN_MEAS | LAO_REC_EN_EVENT);
  bench.command(0, tests::track_opcode(s), 0x61, Expect::done());

  // 30 epochs of 50 us with a measurement strobe every 10,007 samples
  const uint64_t epoch_samples = static_cast<uint64_t>(std::llround(epoch_seconds * kSampleRate));
  const uint64_t total = antenna + 300 + 30 * epoch_samples;
  for (uint64_t sample = start + 5 * epoch_samples; sample < total; sample += 10007) {
    bench.samples.strobe_samples.insert(sample);
  }
  bench.samples.spacing = 3;
  bench.wait_for([&] { return bench.samples.sent >= total; }, (total - antenna) * 3 + 1000, "samples");
  bench.samples.spacing = 0;
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(5000);

  // lock, tracking state and the measured phases against the truth
  bench.check(bench.records.all_complete(), "the track command did not reach lock");
  unsigned locks = 0;
  for (const auto& event : bench.records.events[0]) locks += event.event == LAO_EVT_LOCK;
  bench.check(locks >= 1, "no lock event");
  const unsigned state = LAO_STATE_STATE(tests::state_word(bench, 0));
  bench.check(state == LAO_TRACKING, "channel 0 in state %u at the end", state);

  const auto& latched = bench.records.meas[0];
  bench.check(latched.size() >= 10, "%zu measurements", latched.size());
  double worst_code = 0.0, worst_doppler = 0.0;
  for (size_t n = latched.size() / 2; n < latched.size(); ++n) {
    const auto& meas = latched[n];
    const uint64_t source = meas.time - kLookahead;
    const double code = tests::code_error(generator, source, meas.chip, meas.frac);
    const double doppler = meas.carr_freq * kSampleRate / 4294967296.0 - generator.truth(source).doppler;
    worst_code = std::max(worst_code, std::fabs(code));
    worst_doppler = std::max(worst_doppler, std::fabs(doppler));
  }
  bench.note("%u lock events, %zu measurements, last half: code error at most %.4f chip, Doppler "
             "error at most %.1f Hz, last C/N0 word %u",
             locks, latched.size(), worst_code, worst_doppler, latched.empty() ? 0u : latched.back().cn0);
  bench.check(worst_code < 0.05, "code error %.4f chip in the last half", worst_code);
  bench.check(worst_doppler < 50.0, "Doppler error %.1f Hz in the last half", worst_doppler);
  tests::drain_commands(bench, 0xEE);
}
