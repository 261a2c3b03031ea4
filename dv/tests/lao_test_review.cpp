#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "lao_loop_model.h"
#include "lao_siggen.h"
#include "lao_test_model.h"

using tb::Bench;
using tb::Expect;

namespace {

using tests::fresh_start;
using tests::load_test_codes;
using tests::rate_for;
using tests::state_word;

using tests::code_error;
using tests::dumps_of;
using tests::kTwo32;
using tests::loop_gains;
using tests::meas_of;

// HELPERS



// Sample of epoch k for a channel started at chip 0, fraction 0.
uint64_t epoch_sample(const lao::ChannelSettings& s, uint64_t k) {
  const uint64_t span = k * s.code_len << 32;
  return s.start + (span + s.code_rate - 1) / s.code_rate;
}


// Sends samples until `count` have gone out since the last reset, then stops them.
void run_samples(Bench& bench, uint64_t count, unsigned spacing = 3) {
  if (bench.samples.sent >= count) return;
  const uint64_t limit = (count - bench.samples.sent) * spacing * 2 + 2000;
  bench.samples.spacing = spacing;
  bench.wait_for([&] { return bench.samples.sent >= count; }, limit, "samples");
  bench.samples.spacing = 0;
  bench.run(30);
}

// Waits until the channel's queue is empty, then leaves time for the NCO unit to arm the command.
void wait_taken(Bench& bench, unsigned chan) {
  bench.wait_for([&] { return LAO_STATE_QUEUED(state_word(bench, chan)) == 0; }, 4000, "evaluation");
  bench.run(300);
}

// Model and generator hooked to the sample driver. The model sees exactly the samples the block
// sees, so its sample count is the receiver time.
void attach(Bench& bench, lao::Model& model, lao::SignalGenerator* generator) {
  bench.samples.source = [generator](int8_t& i, int8_t& q) {
    if (!generator) return;
    const lao::IqSample sample = generator->next();
    i = sample.i;
    q = sample.q;
  };
  bench.samples.on_sample = [&model](int8_t i, int8_t q, bool mark) { model.sample(i, q, mark); };
}

void detach(Bench& bench) {
  bench.samples.spacing = 0;
  bench.samples.source = nullptr;
  bench.samples.on_sample = nullptr;
  bench.samples.strobe_samples.clear();
}

void clear_records(Bench& bench) {
  for (auto& queue : bench.records.dumps) queue.clear();
  for (auto& queue : bench.records.meas) queue.clear();
  for (auto& queue : bench.records.events) queue.clear();
}

// Open-loop settings on a short code with no secondary sync.
lao::ChannelSettings quiet_settings(uint32_t code_len, uint64_t start, unsigned samples_per_epoch) {
  lao::ChannelSettings s;
  tests::open_loop(s);
  s.code_len = code_len;
  s.n_int = 1;
  s.n_ext = 1;
  s.data_en = false;
  s.sec_valid = false;
  s.start = start;
  s.code_rate = rate_for(code_len, 1, samples_per_epoch);
  s.carr_freq = 2345678;
  return s;
}

// SIGNAL-DRIVEN CHANNELS

double doppler_hz(int32_t carr_freq, double sample_rate) { return carr_freq / kTwo32 * sample_rate; }

// Reports of the loop processor for channels run open loop, from the model's dumps. The loop
// processor still runs with zero gains, so its lock detectors and C/N0 estimate do too.
std::vector<lao::Report> open_loop_reports(Bench& bench, const std::vector<lao::Dump>& dumps,
                                           const std::map<unsigned, lao::ChannelSettings>& settings,
                                           const std::map<unsigned, lao::ChannelCodes>& codes) {
  lao::LoopModel loop(bench.build.data_taps);
  std::vector<lao::Report> reports;
  for (const auto& dump : dumps) {
    const unsigned chan = static_cast<unsigned>(dump.chan);
    if (!settings.count(chan) || !codes.count(chan)) continue;
    const auto out = loop.process(dump, settings.at(chan), codes.at(chan).secondary);
    reports.insert(reports.end(), out.reports.begin(), out.reports.end());
  }
  return reports;
}

// Compares the dumps, measurements and events of one channel with the closed-loop model.
void compare_closed_loop(Bench& bench, unsigned chan, const std::vector<lao::Dump>& dumps,
                         const std::vector<lao::Meas>& meas, const std::vector<lao::Report>& reports,
                         const std::map<unsigned, uint8_t>& modes) {
  tests::compare_dumps(bench, chan, dumps_of(dumps, chan));
  tests::compare_meas(bench, chan, meas_of(meas, chan));
  bench.records.check_meas_status(chan, dumps, reports, modes);
  for (const auto kind : {lao::REPORT_SYNC, lao::REPORT_SIDE}) {
    const unsigned event = kind == lao::REPORT_SYNC ? LAO_EVT_SYNC : LAO_EVT_SIDE_PEAK;
    std::vector<uint32_t> expected;
    for (const auto& report : reports) {
      if (report.chan == static_cast<int>(chan) && report.kind == kind) expected.push_back(report.value);
    }
    std::vector<uint32_t> seen;
    for (const auto& record : bench.records.events[chan]) {
      if (record.event == event) seen.push_back(record.value);
    }
    bench.check(seen == expected, "channel %u: %zu events of kind %u, model %zu, or their values differ",
                chan, seen.size(), event, expected.size());
  }
}

// SIDE PEAK WITH A NARROW SIDEBAND SPACING
// At a sideband half spacing of 13/256 chip the averaged side-peak difference is about 0.07 chip,
// well below half a subcarrier period. Each channel starts on one of the nearest side peaks and
// must be moved by exactly one half period towards the main peak.

LAO_TEST(review_side_narrow, "top-review-side-narrow") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, true);
  lao::LoopModel loop(bench.build.data_taps);
  loop.attach(model);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(3) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 3, 12);

  constexpr double kSampleRate = 45e6;
  constexpr uint32_t kCodeLen = 1023;
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0x51DE, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = 1200.0;
  config.cn0 = 60.0;
  config.gain = 20.0;
  config.code_phase = 321.7;
  config.seed = 77;
  lao::SignalGenerator generator(config, codes);

  // half spacing 13/256 chip, threshold half the side-peak response 1.5 h (1 - h)
  const uint8_t off_sb = 13;
  const double h = off_sb / 256.0;
  const uint32_t spth = static_cast<uint32_t>(std::lround(0.5 * 1.5 * h * (1.0 - h) * 65536.0));
  const double epoch_seconds = kCodeLen / lao::E5_CHIP_RATE;
  const uint64_t epoch_samples = static_cast<uint64_t>(std::llround(epoch_seconds * kSampleRate));

  const uint64_t start = 400;
  const std::vector<double> errors = {1.0 / 3.0, -1.0 / 3.0};
  for (unsigned chan = 0; chan < errors.size(); ++chan) {
    lao::ChannelSettings s = tests::start_on_signal(generator, sec_len, start + 7 * chan, kSampleRate, errors[chan], 0.0);
    loop_gains(s, epoch_seconds, 3);
    s.loop[5] = 22938u | (spth << 16);
    s.off_fb = 13;
    s.off_sb = off_sb;
    tests::load_codes(bench, chan, codes);
    model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS | LAO_REC_EN_EVENT);
    bench.command(chan, LAO_OP_TRACK_JOINT, static_cast<uint8_t>(0x10 + chan), Expect::accepted());
    model.start(static_cast<int>(chan), s);
  }

  // four windows of eight updates, a strobe in the middle of every epoch
  const unsigned epochs = 36;
  for (unsigned k = 2; k <= epochs; ++k) {
    bench.samples.strobe_samples.insert(start + k * epoch_samples + epoch_samples / 2);
  }
  attach(bench, model, &generator);
  run_samples(bench, start + (epochs + 1) * epoch_samples);
  detach(bench);
  bench.run(3000);

  const auto dumps = model.take_dumps();
  const auto meas = model.take_meas();
  const auto reports = loop.take_reports();
  for (unsigned chan = 0; chan < errors.size(); ++chan) {
    const int expected_value = errors[chan] > 0 ? 1 : -1;
    std::vector<int32_t> values;
    for (const auto& event : bench.records.events[chan]) {
      if (event.event == LAO_EVT_SIDE_PEAK) values.push_back(static_cast<int32_t>(event.value));
    }
    bench.check(values.size() == 1 && values[0] == expected_value,
                "channel %u started %+.3f chip off: %zu side-peak events, first value %d, expected one of %d",
                chan, errors[chan], values.size(), values.empty() ? 0 : values[0], expected_value);
    const auto& latched = bench.records.meas[chan];
    bench.check(!latched.empty(), "channel %u sent no measurement", chan);
    if (!latched.empty()) {
      const double final_error = code_error(generator, latched.back().time, latched.back().chip,
                                            latched.back().frac);
      bench.note("channel %u: side-peak value %d, final code error %+.4f chip", chan,
                 values.empty() ? 0 : values[0], final_error);
      bench.check(std::fabs(final_error) < 0.1, "channel %u still %+.4f chip off the main peak", chan,
                  final_error);
    }

    // Mean of the window that fired, from the recorded taps. It must pass SPTH yet round to zero
    // half periods, which is the case the minimum step of one covers.
    const auto& recorded = bench.records.dumps[chan];
    size_t closing = recorded.size();
    for (const auto& event : bench.records.events[chan]) {
      if (event.event != LAO_EVT_SIDE_PEAK) continue;
      for (size_t n = 0; n < recorded.size(); ++n) {
        if (recorded[n].time == event.time) closing = n;
      }
      break;
    }
    bench.check(closing < recorded.size() && closing >= 7 && recorded[closing].tap_i.size() == lao::NUM_TAPS,
                "channel %u: no recorded window behind the side-peak event", chan);
    if (closing < recorded.size() && closing >= 7 && recorded[closing].tap_i.size() == lao::NUM_TAPS) {
      int32_t sum = 0;
      for (size_t n = closing - 7; n <= closing; ++n) {
        const auto& dump = recorded[n];
        const auto magnitude = [&](int tap) {
          return lao::loop::cordic(dump.tap_i[tap], dump.tap_q[tap]).magnitude;
        };
        const int64_t full = lao::loop::code_error(magnitude(lao::TAP_FB_E), magnitude(lao::TAP_FB_L), 13);
        const int64_t side = lao::loop::code_error(magnitude(lao::TAP_A_E) + magnitude(lao::TAP_B_E),
                                                   magnitude(lao::TAP_A_L) + magnitude(lao::TAP_B_L), off_sb);
        sum += static_cast<int32_t>(side - full);
      }
      const int32_t mean = sum >> 3;
      const int64_t rounded = (int64_t(std::abs(mean)) * 0x1800 + (1 << 26)) >> 27;
      bench.note("channel %u: window of dumps %zu to %zu, mean %d (2^-16 chip), SPTH %u, %lld half periods",
                 chan, closing - 6, closing + 1, mean, spth, static_cast<long long>(rounded));
      bench.check(std::abs(mean) >= static_cast<int32_t>(spth) && rounded == 0,
                  "channel %u: window mean %d does not show the narrow case", chan, mean);
    }
    compare_closed_loop(bench, chan, dumps, meas, reports, {{1, 0}});
  }
  bench.check(bench.read(LAO_LATE_CHANNELS) == 0, "late updates");
  clear_records(bench);
  tests::drain_commands(bench, 0xEE);
}

// SIDE PEAK AT 35 DB-HZ
// Below 40 dB-Hz a joint pilot channel may only lock at the end of a confirmation run of 32
// windows. Two channels start on the nearest side peaks and one on the main peak, each with the
// reset window of 32 updates, and none may report lock within 40 dumps, although the one on the
// main peak shows phase and code lock from the first window. Everything the channels send must
// match the loop model.

LAO_TEST(review_side_weak, "top-review-side-weak") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, true);
  lao::LoopModel loop(bench.build.data_taps);
  loop.attach(model);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(3) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 3, 12);

  // The block does not know the sample rate, so a 20 Msps signal keeps a dump at 60,000 cycles.
  constexpr double kSampleRate = 20e6;
  constexpr uint32_t kCodeLen = 10230;
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0x35DB, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = 1700.0;
  config.cn0 = 35.0;
  config.gain = 20.0;
  config.code_phase = 2345.6;
  config.carrier_phase = 0.3;
  config.seed = 35;
  lao::SignalGenerator generator(config, codes);

  const uint64_t start = 400;
  const double errors[3] = {1.0 / 3.0, -1.0 / 3.0, 0.0};
  const unsigned channels = std::min(3u, bench.build.channels());
  for (unsigned chan = 0; chan < channels; ++chan) {
    lao::ChannelSettings s = tests::start_on_signal(generator, sec_len, start + 5 * chan, kSampleRate, errors[chan], 0.0);
    loop_gains(s, 1e-3, 5);
    s.off_fb = 13;
    s.off_sb = 64;
    tests::load_codes(bench, chan, codes);
    model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS | LAO_REC_EN_EVENT);
    bench.command(chan, LAO_OP_TRACK_JOINT, static_cast<uint8_t>(0x30 + chan), Expect::accepted());
    model.start(static_cast<int>(chan), s);
  }

  const unsigned epochs = 40;
  const uint64_t epoch_samples = static_cast<uint64_t>(std::llround(kCodeLen / lao::E5_CHIP_RATE * kSampleRate));
  for (unsigned k = 1; k <= epochs; ++k) {
    bench.samples.strobe_samples.insert(start + k * epoch_samples + epoch_samples / 2);
  }
  attach(bench, model, &generator);
  run_samples(bench, start + (epochs + 1) * epoch_samples);
  detach(bench);
  bench.run(3000);

  const auto dumps = model.take_dumps();
  const auto meas = model.take_meas();
  const auto reports = loop.take_reports();
  for (unsigned chan = 0; chan < channels; ++chan) {
    unsigned lock_events = 0, side_events = 0;
    for (const auto& event : bench.records.events[chan]) {
      lock_events += event.event == LAO_EVT_LOCK;
      side_events += event.event == LAO_EVT_SIDE_PEAK;
    }
    unsigned windows = 0, strong = 0;
    for (const auto& report : reports) {
      if (report.chan != static_cast<int>(chan)) continue;
      if (report.kind == lao::REPORT_CN0) {
        ++windows;
        strong += report.value >= lao::loop::CN0_FLL;
      }
    }
    const auto& latched = bench.records.meas[chan];
    const double final_error = latched.empty() ? 0.0 :
        code_error(generator, latched.back().time, latched.back().chip, latched.back().frac);
    bench.note("channel %u started %+.3f chip off: %u windows, %u strong, %u side-peak events, %u lock events, "
               "final code error %+.4f chip", chan, errors[chan], windows, strong, side_events, lock_events,
               final_error);
    bench.check(!latched.empty(), "channel %u sent no measurement", chan);
    bench.check(windows >= 1 && strong == 0, "channel %u: %u windows, %u of them at 40 dB-Hz or more", chan,
                windows, strong);
    bench.check(lock_events == 0, "channel %u reported lock before the end of its confirmation run", chan);
    if (errors[chan] == 0.0) {
      const lao::LoopState& state = loop.state(static_cast<int>(chan));
      bench.check(state.plock && state.clock, "channel %u on the main peak shows no phase and code lock, so the "
                  "scenario does not test the confirmation", chan);
    }
    compare_closed_loop(bench, chan, dumps, meas, reports, {{1, 0}});
  }
  bench.check(bench.read(LAO_LATE_CHANNELS) == 0, "late updates");
  clear_records(bench);
  tests::drain_commands(bench, 0xEE);
}

// N CHANGES AND STARTS ALIGNED TO DATA SYMBOLS
// A start with the secondary phase supplied at E5a-I index 5 and E5b-I index 1, N_INT = 4 and
// DATA_EN set. The first integration must begin at epoch 3, where both data indices are multiples
// of 4. A retune to N_INT = 2 lands on an aligned boundary; a retune back to 4 lands on one that
// is not aligned for 4, so N = 2 stays for one more dump.

struct DumpSpan {
  uint64_t first_epoch;
  unsigned epochs;
};

LAO_TEST(review_align, "top-review-align") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps,
                   false);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(4) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 4, 12);

  const unsigned chan = 4;
  const uint32_t code_len = 65;
  const unsigned epoch_samples = 2100;
  lao::ChannelSettings s = quiet_settings(code_len, 300, epoch_samples);
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  for (unsigned k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.data_en = true;
  s.n_int = 4;
  s.sec_valid = true;
  s.sec_phase[0] = 5;
  s.sec_phase[1] = 5;
  s.sec_phase[2] = 1;
  s.sec_phase[3] = 5;
  const lao::ChannelCodes codes = lao::make_channel_codes(0xA11, code_len, sec_len);
  tests::load_codes(bench, chan, codes);
  model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
  tests::write_settings(bench, chan, s);
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
  bench.command(chan, LAO_OP_TRACK_JOINT, 0x21, Expect::superseded());
  model.start(static_cast<int>(chan), s);
  attach(bench, model, nullptr);

  // retune to N_INT = 2, armed after the boundary of epoch 7, commits on epoch 11 (E5a-I index 16)
  run_samples(bench, epoch_sample(s, 7) + 20);
  lao::ChannelSettings two = s;
  two.n_int = 2;
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_INTEG, LAO_INTEG(2, 1, 0, 1));
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_SLEW, 0);
  bench.command(chan, LAO_OP_RETUNE, 0x22, Expect::done());
  wait_taken(bench, chan);
  model.retune(static_cast<int>(chan), two, model.samples_issued() - 1);

  // retune back to 4, armed after epoch 15, commits on epoch 17 (indices 2 and 2), not aligned
  run_samples(bench, epoch_sample(s, 15) + 20);
  lao::ChannelSettings four = s;
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_INTEG, LAO_INTEG(4, 1, 0, 1));
  bench.command(chan, LAO_OP_RETUNE, 0x23, Expect::done());
  wait_taken(bench, chan);
  model.retune(static_cast<int>(chan), four, model.samples_issued() - 1);

  run_samples(bench, epoch_sample(s, 32) + 20);
  detach(bench);
  bench.run(3000);

  // dump spans from the specification alone
  const std::vector<DumpSpan> expected = {{3, 4}, {7, 4}, {11, 2}, {13, 2}, {15, 2}, {17, 2}, {19, 4}, {23,
                                                                                                        4}};
  const auto& got = bench.records.dumps[chan];
  bench.check(got.size() >= expected.size(), "%zu dumps, at least %zu expected", got.size(), expected.size());
  for (size_t n = 0; n < std::min(got.size(), expected.size()); ++n) {
    const auto& want = expected[n];
    const uint64_t first = epoch_sample(s, want.first_epoch);
    const uint64_t next = epoch_sample(s, want.first_epoch + want.epochs);
    const unsigned index0 = (s.sec_phase[0] + want.first_epoch) % sec_len[0];
    const unsigned index2 = (s.sec_phase[2] + want.first_epoch) % sec_len[2];
    bench.check(got[n].time == first && got[n].count == next - first && got[n].sec[0] == index0 &&
                    got[n].sec[2] == index2,
                "dump %zu: time %llu count %u indices %u,%u, expected epoch %llu (time %llu) for %u epochs "
                "(count %llu) indices %u,%u",
                n, static_cast<unsigned long long>(got[n].time), got[n].count, got[n].sec[0], got[n].sec[2],
                static_cast<unsigned long long>(want.first_epoch), static_cast<unsigned long long>(first),
                want.epochs, static_cast<unsigned long long>(next - first), index0, index2);
  }
  for (const auto& dump : got) {
    const unsigned n = dump.count > 3 * epoch_samples ? 4 : 2;
    bench.check(dump.sec[0] % n == 0 && dump.sec[2] % n == 0,
                "dump at %llu of %u samples starts on data indices %u and %u",
                static_cast<unsigned long long>(dump.time), dump.count, dump.sec[0], dump.sec[2]);
  }
  tests::compare_dumps(bench, chan, dumps_of(model.take_dumps(), chan));
  clear_records(bench);
  tests::drain_commands(bench, 0xEE);
}

// SECONDARY SYNC WITH N_INT = 4 AND NO SUPPLIED PHASE
// Track-joint with SYNC_EN, DATA_EN and N_INT = 4 on a signal whose E5a-Q secondary code has 25
// chips. The channel dumps every epoch until the sync, then switches to four-epoch dumps on a
// boundary aligned for 4, with secondary indices that match the signal.

LAO_TEST(review_sync, "top-review-sync") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, true);
  lao::LoopModel loop(bench.build.data_taps);
  loop.attach(model);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 2, 12);

  constexpr double kSampleRate = 120e6;
  constexpr uint32_t kCodeLen = 1023;
  const double samples_per_epoch = 4400.0;
  const uint8_t sec_len[4] = {20, 25, 4, 25};
  const lao::ChannelCodes codes = lao::make_channel_codes(0x5C, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.chip_rate = kCodeLen * kSampleRate / samples_per_epoch;
  config.doppler = -900.0;
  config.code_phase = 517.3;
  config.cn0 = 75.0;
  config.gain = 5.0;
  config.seed = 31;
  lao::SignalGenerator generator(config, codes);

  const unsigned chan = 7;
  lao::ChannelSettings s = tests::start_on_signal(generator, sec_len, 300, kSampleRate, 0.0, 0.0);
  loop_gains(s, samples_per_epoch / kSampleRate, 2);
  s.loop[3] = (s.loop[3] & 0x00FFFFFFu) | (23u << 24);
  s.sec_valid = false;
  for (auto& index : s.sec_phase) index = 0;
  s.sync_en = true;
  s.data_en = true;
  s.n_int = 4;
  tests::load_codes(bench, chan, codes);
  model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
  tests::write_settings(bench, chan, s);
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_EVENT);
  bench.command(chan, LAO_OP_TRACK_JOINT, 0x31, Expect::accepted());
  model.start(static_cast<int>(chan), s);

  attach(bench, model, &generator);
  run_samples(bench, s.start + static_cast<uint64_t>(48 * samples_per_epoch));
  detach(bench);
  bench.run(3000);

  const auto& got = bench.records.dumps[chan];
  unsigned syncs = 0;
  for (const auto& event : bench.records.events[chan]) syncs += event.event == LAO_EVT_SYNC;
  bench.check(syncs == 1, "%u sync events", syncs);

  size_t wiped = 0;
  size_t long_dumps = 0;
  bool seen_long = false;
  for (size_t n = 0; n < got.size(); ++n) {
    const auto& dump = got[n];
    const bool four = dump.count > 3 * samples_per_epoch;
    if (!dump.sec_wipe) {
      bench.check(!four && !seen_long && wiped == 0, "dump %zu without the secondary wipe spans %u samples",
                  n, dump.count);
      continue;
    }
    ++wiped;
    const int64_t epoch = generator.truth(dump.time + 200).epoch;
    for (int k = 0; k < 4; ++k) {
      const int truth = generator.secondary_index(k, epoch);
      bench.check(dump.sec[k] == truth, "dump %zu code %d secondary index %u, signal %d", n, k, dump.sec[k],
                  truth);
    }
    if (four) {
      ++long_dumps;
      seen_long = true;
      bench.check(dump.sec[0] % 4 == 0 && dump.sec[2] % 4 == 0,
                  "four-epoch dump %zu starts on indices %u and %u", n,
                  dump.sec[0], dump.sec[2]);
    } else {
      bench.check(!seen_long, "one-epoch dump %zu after the switch to four epochs", n);
    }
  }
  bench.note("%zu dumps, %zu with the secondary wipe, %zu of four epochs", got.size(), wiped, long_dumps);
  bench.check(long_dumps >= 2, "only %zu four-epoch dumps after the sync", long_dumps);
  bench.check(bench.read(LAO_LATE_CHANNELS) == 0, "late updates during the sync search");
  compare_closed_loop(bench, chan, model.take_dumps(), model.take_meas(), loop.take_reports(), {{1, 0}});
  clear_records(bench);
  tests::drain_commands(bench, 0xEE);
}

// STALE LOCK REPORT ACROSS A RELEASE AND RESTART
// Every channel can lock on its first update. The target's first dump queues behind the 23 others
// in the loop processor, and the target is released and restarted with thresholds that can never
// lock before that dump's lock report leaves. The report carries the old generation, so the new
// command must stay in PULL_IN.

LAO_TEST(review_stale, "top-review-stale") {
  fresh_start(bench);
  const unsigned channels = bench.build.channels();
  const unsigned target = channels / 2;
  const uint32_t code_len = 65;
  const unsigned epoch_samples = 4200;

  load_test_codes(bench, channels);

  // the target starts 40 samples after the others, so its dump arrives last
  std::vector<lao::ChannelSettings> settings;
  for (unsigned chan = 0; chan < channels; ++chan) {
    lao::ChannelSettings s = quiet_settings(code_len, 300 + (chan == target ? 40 : 0), epoch_samples);
    s.loop[3] = 80u << 24;
    s.loop[4] = 0xFFFFFFFFu;
    s.loop[5] = 0xFFFFFFFFu;
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
    bench.command(chan, LAO_OP_TRACK_JOINT, static_cast<uint8_t>(0x40 + chan),
                  chan == target ? Expect::superseded() : Expect::done());
    settings.push_back(s);
  }

  // restart settings staged in advance, they only act at the next command
  const lao::ChannelSettings& old = settings[target];
  const uint64_t boundary = epoch_sample(old, 2);
  const uint32_t base = LAO_CH_BASE(target);
  bench.write_ok(base + LAO_CH_LOOP(4), 0);
  bench.write_ok(base + LAO_CH_LOOP(5), 0xFFFF0000u);
  bench.write_ok(base + LAO_CH_ST_START_LO, static_cast<uint32_t>(boundary + 2000));
  bench.write_ok(base + LAO_CH_ST_START_HI, 0);

  run_samples(bench, boundary + 1);
  bench.samples.spacing = 3;
  bench.axil.zero_gap_next = true;
  bench.post_command(target, LAO_OP_RELEASE, 0x70, Expect::done());
  bench.post_command(target, LAO_OP_TRACK_JOINT, 0x71, Expect::superseded());
  bench.wait_for([&] { return !bench.axil.busy(); }, 2000, "CMD writes");
  bench.wait_for([&] { return LAO_STATE_QUEUED(state_word(bench, target)) == 0; }, 4000, "restart");
  const uint64_t restart_cycle = bench.cycle;
  const uint8_t new_generation = static_cast<uint8_t>(LAO_STATE_GEN(state_word(bench, target)));

  run_samples(bench, epoch_sample(old, 7));
  bench.run(3000);

  // the others' lock completions must come after the restart, or the case was not reached
  uint64_t last_lock = 0;
  for (unsigned chan = 0; chan < channels; ++chan) {
    if (chan == target) continue;
    for (const auto& record : bench.records.status[chan]) {
      if (record.opcode == LAO_OP_TRACK_JOINT && record.completion == LAO_DONE) {
        last_lock = std::max(last_lock, record.cycle);
      }
    }
  }
  bench.note("restart evaluated by cycle %llu, last lock of another channel at cycle %llu",
             static_cast<unsigned long long>(restart_cycle), static_cast<unsigned long long>(last_lock));
  bench.check(last_lock > restart_cycle + 100, "the stale report could have arrived before the restart");

  const uint32_t word = state_word(bench, target);
  bench.check(LAO_STATE_STATE(word) == LAO_PULL_IN && (word & LAO_STATE_LOCKED) == 0,
              "restarted channel in state %u, locked %u", LAO_STATE_STATE(word),
              (word & LAO_STATE_LOCKED) != 0);
  bench.check(LAO_STATE_GEN(word) == static_cast<uint8_t>(new_generation + 1),
              "generation %u after the restart, %u before its start sample", LAO_STATE_GEN(word),
              new_generation);
  bench.check(bench.records.pending(target) == 1, "restart command no longer outstanding");
  const auto& dumps = bench.records.dumps[target];
  unsigned restarted = 0;
  for (const auto& dump : dumps) restarted += dump.header.gen == LAO_STATE_GEN(word);
  bench.check(restarted >= 2, "only %u dumps after the restart", restarted);
  clear_records(bench);
  tests::drain_commands(bench, 0xEE);
}

// SYNC LENGTH CHECK ON SHORT CODES
// With SYNC_EN set and no secondary phase the channel dumps single epochs, which must last at
// least 4,096 samples, L x 2^32 >= 4096 x R. The dump length of N_INT epochs alone does not count.

struct SyncCase {
  const char* what;
  uint32_t code_len;
  uint32_t rate;
  unsigned n_int;
  bool sync_en;
  bool sec_valid;
  bool legal;
};

LAO_TEST(review_sync_range, "top-review-sync-range") {
  fresh_start(bench);
  load_test_codes(bench, 6);

  const uint32_t exact = 1u << 26;  // 4096 samples per 64-chip epoch
  const std::vector<SyncCase> cases = {
      {"sync, 4000-sample epochs", 65, rate_for(65, 1, 4000), 64, true, false, false},
      {"sync, one rate step above 4096 samples", 64, exact + 1, 64, true, false, false},
      {"sync, exactly 4096 samples", 64, exact, 64, true, false, true},
      {"phase supplied, 4000-sample epochs", 65, rate_for(65, 1, 4000), 64, true, true, true},
      {"no sync, 4000-sample epochs", 65, rate_for(65, 1, 4000), 64, false, false, true},
      {"sync, 4000-sample epochs, mode E5b", 65, rate_for(65, 1, 4000), 2, true, false, false},
  };
  uint8_t tag = 0x50;
  std::vector<lao::ChannelSettings> started;
  unsigned sync_chan = 0;
  for (size_t n = 0; n < cases.size(); ++n) {
    const auto& item = cases[n];
    const unsigned chan = static_cast<unsigned>(n);
    lao::ChannelSettings s = quiet_settings(item.code_len, tests::receiver_time(bench) + 500, 4096);
    s.code_rate = item.rate;
    s.n_int = static_cast<uint8_t>(item.n_int);
    s.sync_en = item.sync_en;
    s.sec_valid = item.sec_valid;
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
    const unsigned opcode = n == 5 ? LAO_OP_TRACK_E5B : LAO_OP_TRACK_JOINT;
    bench.note("start %s", item.what);
    bench.command(chan, opcode, ++tag, item.legal ? Expect::superseded() : Expect::rejected(LAO_RSN_RANGE));
    bench.run(300);
    const unsigned state = LAO_STATE_STATE(state_word(bench, chan));
    bench.check(state == (item.legal ? LAO_PULL_IN : LAO_IDLE), "start %s leaves state %u", item.what, state);
    if (item.legal && item.sync_en && !item.sec_valid) {
      started.push_back(s);
      sync_chan = chan;
    }
  }

  // the legal sync start runs one-epoch dumps of 4,096 samples
  bench.check(started.size() == 1, "no legal sync start to run");
  if (started.size() == 1) {
    const auto& s = started.front();
    bench.records.dumps[sync_chan].clear();
    bench.samples.sent = tests::receiver_time(bench);
    run_samples(bench, epoch_sample(s, 5) + 10);
    bench.run(3000);
    const auto& dumps = bench.records.dumps[sync_chan];
    bench.check(dumps.size() >= 3, "%zu dumps from the exact sync start", dumps.size());
    for (const auto& dump : dumps) {
      bench.check(dump.count == 4096 && !dump.sec_wipe, "sync dump of %u samples, wipe %u", dump.count,
                  dump.sec_wipe);
    }
    bench.check(bench.read(LAO_LATE_CHANNELS) == 0, "late updates");
  }
  clear_records(bench);
  tests::drain_commands(bench, ++tag);
}

// WHOLE CARRIER CYCLES IN MEASUREMENTS
// The carrier accumulator of a channel is its phase at S plus F for every sample since, in 64
// bits, whole cycles above the fraction. Three channels run at the largest positive frequency,
// the most negative one and a middling one retuned to a negative frequency half way.

LAO_TEST(review_cycles, "top-review-cycles") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps,
                   false);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(4) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 4, 12);

  const uint32_t code_len = 130;
  const unsigned epoch_samples = 4300;
  const std::vector<unsigned> channels = {0, 10, 20};
  const std::vector<int32_t> frequencies = {INT32_MAX, INT32_MIN, 0x12345678};
  const int32_t retuned = -0x2468ACE;
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  std::vector<lao::ChannelSettings> settings;
  std::map<unsigned, lao::ChannelSettings> settings_by_chan;
  std::map<unsigned, lao::ChannelCodes> codes_by_chan;
  for (size_t n = 0; n < channels.size(); ++n) {
    lao::ChannelSettings s = quiet_settings(code_len, 200 + 11 * n, epoch_samples);
    s.carr_freq = frequencies[n];
    s.carr_phase = static_cast<uint32_t>(bench.rng());
    const lao::ChannelCodes codes = lao::make_channel_codes(0xC0 + n, code_len, sec_len);
    tests::load_codes(bench, channels[n], codes);
    model.load_codes(static_cast<int>(channels[n]), codes.primary, codes.secondary);
    tests::write_settings(bench, channels[n], s);
    bench.write_ok(LAO_CH_BASE(channels[n]) + LAO_CH_REC_EN, LAO_REC_EN_MEAS | LAO_REC_EN_DUMP);
    bench.command(channels[n], LAO_OP_TRACK_JOINT, static_cast<uint8_t>(0x60 + n), Expect::superseded());
    model.start(static_cast<int>(channels[n]), s);
    settings.push_back(s);
    settings_by_chan[channels[n]] = s;
    codes_by_chan[channels[n]] = codes;
  }

  const std::vector<uint64_t> strobes = {3001, 9000, 17117, 26000, 38005, 51234, 60000};
  for (uint64_t sample : strobes) bench.samples.strobe_samples.insert(sample);
  attach(bench, model, nullptr);

  // retune of the third channel, armed after sample 30000, commits on its next epoch
  run_samples(bench, 30000);
  const unsigned third = channels[2];
  lao::ChannelSettings retune = settings[2];
  retune.carr_freq = retuned;
  retune.slew = 0;
  bench.write_ok(LAO_CH_BASE(third) + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(retuned));
  bench.write_ok(LAO_CH_BASE(third) + LAO_CH_ST_SLEW, 0);
  bench.command(third, LAO_OP_RETUNE, 0x6F, Expect::done());
  wait_taken(bench, third);
  model.retune(static_cast<int>(third), retune, model.samples_issued() - 1);
  uint64_t commit = 0;
  for (uint64_t k = 1; commit == 0; ++k) {
    if (epoch_sample(settings[2], k) >= 30000) commit = epoch_sample(settings[2], k);
  }

  run_samples(bench, 62000);
  detach(bench);
  bench.run(3000);

  for (size_t n = 0; n < channels.size(); ++n) {
    const auto& s = settings[n];
    const auto& got = bench.records.meas[channels[n]];
    unsigned expected_count = 0;
    for (uint64_t sample : strobes) expected_count += sample >= s.start;
    bench.check(got.size() == expected_count, "channel %u sent %zu measurements, %u strobes after its start",
                channels[n], got.size(), expected_count);
    for (const auto& record : got) {
      uint64_t carrier;
      if (n == 2 && record.time >= commit) {
        carrier = s.carr_phase + uint64_t(int64_t(s.carr_freq)) * (commit - s.start) +
                  uint64_t(int64_t(retuned)) * (record.time - commit);
      } else {
        carrier = s.carr_phase + uint64_t(int64_t(s.carr_freq)) * (record.time - s.start);
      }
      bench.check(record.carr_cycles == static_cast<uint32_t>(carrier >> 32) &&
                      record.carr_phase == static_cast<uint32_t>(carrier),
                  "channel %u at %llu: cycles %d phase 0x%08x, expected %d 0x%08x", channels[n],
                  static_cast<unsigned long long>(record.time), static_cast<int32_t>(record.carr_cycles),
                  record.carr_phase, static_cast<int32_t>(carrier >> 32), static_cast<uint32_t>(carrier));
    }
  }
  const auto& third_dumps = bench.records.dumps[third];
  const bool committed = std::any_of(third_dumps.begin(), third_dumps.end(), [&](const tb::DumpRecord& dump) {
    return dump.first && dump.time == commit && dump.carr_freq == retuned;
  });
  bench.check(committed, "no dump starting with the retune at sample %llu",
              static_cast<unsigned long long>(commit));

  const auto meas = model.take_meas();
  const auto dumps = model.take_dumps();
  const auto reports = open_loop_reports(bench, dumps, settings_by_chan, codes_by_chan);
  for (unsigned chan : channels) {
    tests::compare_meas(bench, chan, meas_of(meas, chan));
    // the retune keeps the mode and makes generation 2
    bench.records.check_meas_status(chan, dumps, reports, {{1, 0}, {2, 0}});
  }
  clear_records(bench);
  tests::drain_commands(bench, 0xEE);
}

// MODE CHANGE KEEPS THE LIVE DOPPLER
// The channel starts 2 kHz off the signal and pulls in for 24 updates. A mode change to E5a then
// commits with the carrier frequency in force, and the loop restarts from that frequency, so
// every dump of the new generation stays near the signal's Doppler.

LAO_TEST(review_mode_doppler, "top-review-mode-doppler") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, true);
  lao::LoopModel loop(bench.build.data_taps);
  loop.attach(model);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 2, 12);

  constexpr double kSampleRate = 120e6;
  constexpr uint32_t kCodeLen = 1023;
  const double samples_per_epoch = 4400.0;
  const double start_error = 2000.0;
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0xD0, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.chip_rate = kCodeLen * kSampleRate / samples_per_epoch;
  config.doppler = 2500.0;
  config.code_phase = 88.8;
  config.cn0 = 75.0;
  config.gain = 5.0;
  config.seed = 12;
  lao::SignalGenerator generator(config, codes);

  const unsigned chan = 16;
  lao::ChannelSettings s = tests::start_on_signal(generator, sec_len, 300, kSampleRate, 0.0, start_error);
  loop_gains(s, samples_per_epoch / kSampleRate, 2);

  // The 2 kHz start error must be pulled in within the 24 updates before the mode change, which
  // needs the FLL gain of 8192 this scenario was written for, four times the reset gain.
  s.loop[1] = (s.loop[1] & 0xFFFFu) | (8192u << 16);
  tests::load_codes(bench, chan, codes);
  model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
  tests::write_settings(bench, chan, s);
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
  bench.command(chan, LAO_OP_TRACK_JOINT, 0x91, Expect::accepted());
  model.start(static_cast<int>(chan), s);
  attach(bench, model, &generator);

  // mode change to E5a after 24 updates, with the start frequency still staged
  run_samples(bench, s.start + static_cast<uint64_t>(25.5 * samples_per_epoch));
  lao::ChannelSettings e5a = s;
  e5a.mode = 1;
  bench.command(chan, LAO_OP_TRACK_E5A, 0x92, Expect::accepted());
  wait_taken(bench, chan);
  model.mode_change(static_cast<int>(chan), e5a, model.samples_issued() - 1);
  const uint8_t old_generation = static_cast<uint8_t>(LAO_STATE_GEN(state_word(bench, chan)));

  run_samples(bench, s.start + static_cast<uint64_t>(40 * samples_per_epoch));
  detach(bench);
  bench.run(3000);

  const auto& got = bench.records.dumps[chan];
  const double staged_hz = doppler_hz(s.carr_freq, kSampleRate);
  unsigned after = 0;
  for (const auto& dump : got) {
    const double truth_hz = doppler_hz(generator.nco_start(dump.time).carr_freq, kSampleRate);
    const double error_hz = doppler_hz(dump.carr_freq, kSampleRate) - truth_hz;
    if (dump.header.gen == old_generation) continue;
    if (after == 0) {
      bench.check(dump.first, "first dump after the mode change is not first of its generation");
      bench.note("mode change committed at %llu with %.1f Hz, signal %.1f Hz, staged %.1f Hz",
                 static_cast<unsigned long long>(dump.time), doppler_hz(dump.carr_freq,
                                                                        kSampleRate), truth_hz, staged_hz);
    }
    ++after;
    bench.check(std::fabs(error_hz) < start_error / 4,
                "dump %u after the mode change is %.1f Hz off the signal", after, error_hz);
  }
  bench.check(after >= 8, "only %u dumps after the mode change", after);
  // generation 1 tracks joint, the mode change to E5a makes generation 2
  compare_closed_loop(bench, chan, model.take_dumps(), model.take_meas(), loop.take_reports(),
                      {{1, 0}, {2, 1}});
  clear_records(bench);
  tests::drain_commands(bench, 0xEE);
}

}  // namespace

namespace {

// MEASUREMENT STROBES ON NEIGHBOURING SAMPLES
// Strobe edges on consecutive samples, three cycles apart, are separate measurement samples. Every
// running channel must send one record for each, with the values of its own sample.

LAO_TEST(review_meas_pair, "top-review-meas-pair") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps,
                   false);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(4) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 4, 12);

  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const std::vector<unsigned> channels = {0, 1, 2, 10, 23};
  std::map<unsigned, lao::ChannelSettings> settings_by_chan;
  std::map<unsigned, lao::ChannelCodes> codes_by_chan;
  for (size_t n = 0; n < channels.size(); ++n) {
    lao::ChannelSettings s = quiet_settings(130, 200 + 3 * n, 4300);
    s.carr_freq = 0x01234567 * static_cast<int32_t>(n + 1);
    const lao::ChannelCodes codes = lao::make_channel_codes(0xE0 + n, 130, sec_len);
    tests::load_codes(bench, channels[n], codes);
    model.load_codes(static_cast<int>(channels[n]), codes.primary, codes.secondary);
    tests::write_settings(bench, channels[n], s);
    bench.write_ok(LAO_CH_BASE(channels[n]) + LAO_CH_REC_EN, LAO_REC_EN_MEAS);
    bench.command(channels[n], LAO_OP_TRACK_JOINT, static_cast<uint8_t>(0x60 + n), Expect::superseded());
    model.start(static_cast<int>(channels[n]), s);
    settings_by_chan[channels[n]] = s;
    codes_by_chan[channels[n]] = codes;
  }

  // Pairs closer than the measurement holdoff of 1,024 samples keep only their first strobe, and the
  // last two strobes sit exactly at and one sample inside the holdoff.
  const std::vector<uint64_t> strobes = {5000, 5001, 9000, 9003, 12000, 12010, 15000, 15030, 18000, 18100,
                                         21000, 22024, 23047};
  for (uint64_t sample : strobes) bench.samples.strobe_samples.insert(sample);
  attach(bench, model, nullptr);
  run_samples(bench, 24000);
  detach(bench);
  bench.run(3000);

  bench.check(model.meas_count() == 7, "model took %u measurements, 7 expected", model.meas_count());
  bench.check(bench.read(LAO_MEAS_COUNT) == model.meas_count(), "MEAS_COUNT %u, model %u",
              bench.read(LAO_MEAS_COUNT), model.meas_count());
  bench.check(bench.read(LAO_DROP_MEAS) == 0, "%u measurement records dropped", bench.read(LAO_DROP_MEAS));
  const auto meas = model.take_meas();
  const auto dumps = model.take_dumps();
  const auto reports = open_loop_reports(bench, dumps, settings_by_chan, codes_by_chan);
  for (unsigned chan : channels) {
    std::string times;
    for (const auto& record : bench.records.meas[chan]) times += " " + std::to_string(record.time);
    bench.note("channel %u measurement times:%s", chan, times.c_str());
    tests::compare_meas(bench, chan, meas_of(meas, chan));
    bench.records.check_meas_status(chan, dumps, reports, {{1, 0}});
  }
  clear_records(bench);
  tests::drain_commands(bench, 0xEE);
}

// Retunes with a one-chip slew of each sign on running channels: the chip index steps back by one,
// or forward by two where the advance also crosses a chip, and every dump stays bit-exact.
LAO_TEST(review_slew, "top-review-slew") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps,
                   false);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(4) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 4, 12);

  // The last channel runs at 0.99 chip per sample, so its forward slew lands on a sample whose
  // advance also crosses a chip.
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const std::vector<unsigned> channels = {0, 10, 21, 22};
  const std::vector<uint32_t> code_lens = {130, 130, 130, 4100};
  const std::vector<unsigned> epoch_samples = {4300, 4300, 4300, 4142};
  const std::vector<int32_t> slews = {-(1 << 24), 1 << 24, -(1 << 23), 1 << 24};
  std::vector<lao::ChannelSettings> settings;
  for (size_t n = 0; n < channels.size(); ++n) {
    const uint32_t code_len = code_lens[n];
    lao::ChannelSettings s = quiet_settings(code_len, 200 + 7 * n, epoch_samples[n]);
    const lao::ChannelCodes codes = lao::make_channel_codes(0xD0 + n, code_len, sec_len);
    tests::load_codes(bench, channels[n], codes);
    model.load_codes(static_cast<int>(channels[n]), codes.primary, codes.secondary);
    tests::write_settings(bench, channels[n], s);
    bench.write_ok(LAO_CH_BASE(channels[n]) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
    bench.command(channels[n], LAO_OP_TRACK_JOINT, static_cast<uint8_t>(0x70 + n), Expect::superseded());
    model.start(static_cast<int>(channels[n]), s);
    settings.push_back(s);
  }
  attach(bench, model, nullptr);

  // the retunes are armed mid-dump, far from any boundary
  run_samples(bench, 10000);
  for (size_t n = 0; n < channels.size(); ++n) {
    lao::ChannelSettings retune = settings[n];
    retune.slew = slews[n];
    bench.write_ok(LAO_CH_BASE(channels[n]) + LAO_CH_ST_SLEW, static_cast<uint32_t>(slews[n]) & 0x03FFFFFFu);
    bench.command(channels[n], LAO_OP_RETUNE, static_cast<uint8_t>(0x78 + n), Expect::done());
    wait_taken(bench, channels[n]);
    model.retune(static_cast<int>(channels[n]), retune, model.samples_issued() - 1);
  }
  run_samples(bench, 30000);
  detach(bench);
  bench.run(3000);

  const auto dumps = model.take_dumps();
  for (unsigned chan : channels) tests::compare_dumps(bench, chan, dumps_of(dumps, chan));
  clear_records(bench);
  tests::drain_commands(bench, 0xEF);
}

}  // namespace
