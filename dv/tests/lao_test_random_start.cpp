#include <cstdint>
#include <vector>

#include "lao_siggen.h"
#include "lao_test_model.h"

using tb::Bench;
using tb::Expect;

namespace {

constexpr double kTwo32 = 4294967296.0;
constexpr double kSampleRate = 120e6;
constexpr uint32_t kCodeLen = 1022;
constexpr int32_t kBinStep = 116499;
const uint8_t kSecLen[4] = {20, 100, 4, 100};

void feed(Bench& bench, lao::SignalGenerator& generator) {
  bench.samples.source = [&generator](int8_t& i, int8_t& q) {
    const lao::IqSample sample = generator.next();
    i = sample.i;
    q = sample.q;
  };
  bench.samples.spacing = 3;
}

void wait_samples(Bench& bench, uint64_t count, const char* what) {
  const uint64_t target = bench.samples.sent + count;
  bench.wait_for([&] { return bench.samples.sent >= target; }, count * 3 + 1000, what);
}

void expect_running(Bench& bench, unsigned chan, const char* how) {
  const unsigned state = LAO_STATE_STATE(tests::state_word(bench, chan));
  bench.check(state == LAO_PULL_IN || state == LAO_TRACKING, "channel %u in state %u after its %s",
              chan, state, how);
}

void release(Bench& bench, unsigned chan, uint8_t tag) {
  bench.command(chan, LAO_OP_RELEASE, tag, Expect::done());
  bench.wait_for([&] { return bench.records.pending(chan) == 0; }, 20000, "the release");
}

// TRACK STARTS
// Open-loop settings never lock, so each start completes as superseded by the later release. Every
// channel is staged and commanded before the first start sample, so no dump has reached the
// loop processor and its queue head still holds the value it powered up with.
void track_starts(Bench& bench, lao::SignalGenerator& generator) {
  const uint64_t now = bench.samples.sent;
  const unsigned channels = bench.build.channels();
  uint64_t last = now;
  for (unsigned chan = 0; chan < channels; ++chan) {
    const uint64_t start = now + 3000 + 40 * chan;
    lao::ChannelSettings s =
        tests::start_on_signal(generator, kSecLen, start, kSampleRate, 0.05 * chan, 0.0);
    tests::open_loop(s);
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, 0);
    bench.command(chan, tests::track_opcode(s), static_cast<uint8_t>(0x40 + chan),
                  Expect::superseded());
    last = start;
  }
  bench.check(bench.samples.sent == now, "samples went out while the starts were written");

  feed(bench, generator);
  wait_samples(bench, last + 200 - bench.samples.sent, "the start samples");
  for (unsigned chan = 0; chan < channels; ++chan) expect_running(bench, chan, "track start");
}

// ACQUISITION WITH HANDOFF
// A one-bin search centred on the signal, whose detection arms a start on the result.
void acquire(Bench& bench, lao::SignalGenerator& generator, unsigned chan) {
  feed(bench, generator);
  wait_samples(bench, 500, "samples before the acquire");

  const uint64_t capture = bench.samples.sent + 100;
  const lao::NcoStart truth = generator.nco_start(capture);
  const unsigned stages = 2;
  const double window = 256.0 * (1 << stages) * truth.code_rate / kTwo32;
  const tests::SearchStart start = tests::centred_search(truth, window, kCodeLen, kSecLen);

  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_CODE_LEN, kCodeLen);
  bench.write_ok(base + LAO_CH_SEC_LEN, LAO_SEC_LEN(kSecLen[0], kSecLen[1], kSecLen[2], kSecLen[3]));
  bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(truth.carr_freq));
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, truth.code_rate);
  bench.write_ok(base + LAO_CH_ST_ACQ_SEARCH, stages << 24);
  bench.write_ok(base + LAO_CH_ST_ACQ_START, start.chip);
  bench.write_ok(base + LAO_CH_ST_ACQ_BIN, static_cast<uint32_t>(kBinStep));
  bench.write_ok(base + LAO_CH_ST_ACQ_TEST, 0x20);
  bench.write_ok(base + LAO_CH_ST_SEC_PHASE,
                 LAO_SEC_PHASE(start.sec_phase[0], start.sec_phase[1], start.sec_phase[2], start.sec_phase[3]));
  bench.write_ok(base + LAO_CH_ST_FLAGS, LAO_ST_FLAGS_SEC_VALID);
  bench.write_ok(base + LAO_CH_REC_EN, 0);

  const size_t records = bench.records.acq[chan].size();
  const unsigned compared = bench.acq.compared();
  bench.command(chan, LAO_OP_ACQUIRE, static_cast<uint8_t>(0x60 + chan), Expect::done());
  bench.wait_for([&] { return bench.records.acq[chan].size() > records; }, 2000000,
                 "the acquisition record");
  bench.wait_for([&] { return bench.records.pending(chan) == 0; }, 20000, "the handoff start");
  if (bench.records.acq[chan].size() > records) {
    const tb::AcqRecord& record = bench.records.acq[chan].back();
    bench.check(record.detected && !record.range_error, "acquisition record detected %u range %u",
                record.detected, record.range_error);
    bench.wait_for([&] { return bench.samples.sent >= record.time_at + 200; }, 20000,
                   "the handoff sample");
  }
  bench.check(bench.acq.compared() == compared + 1 && bench.acq.mismatches() == 0,
              "%u acquisition records compared with the model, %u mismatches",
              bench.acq.compared() - compared, bench.acq.mismatches());
  expect_running(bench, chan, "handoff");
}

}  // namespace

// START FROM A RANDOM POWER-UP STATE
// Run over many seeds of the simulator's random initial state. Odd seeds acquire first, so that the
// handoff start is staged while the loop queue head is still unwritten.
LAO_TEST(one_random_start, "top-one-random-start") {
  tests::fresh_start(bench);
  bench.write_ok(LAO_INTAKE_CTRL,
                 LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));

  const lao::ChannelCodes codes = lao::make_channel_codes(0x5EED, kCodeLen, kSecLen);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = 2500.0;
  config.code_phase = 311.7;
  config.cn0 = 70.0;
  config.gain = 5.0;
  config.seed = 0x5EED;
  lao::SignalGenerator generator(config, codes);
  for (unsigned chan = 0; chan < bench.build.channels(); ++chan) tests::load_codes(bench, chan, codes);

  const uint64_t seed = tb::plusarg_u64("seed", 1);
  const unsigned acq_chan = static_cast<unsigned>((seed / 2) % bench.build.channels());
  const bool acquire_first = bench.build.acq && (seed & 1);
  if (acquire_first) {
    acquire(bench, generator, acq_chan);
    release(bench, acq_chan, 0x70);
    bench.samples.spacing = 0;
  }
  track_starts(bench, generator);
  if (bench.build.acq && !acquire_first) {
    release(bench, acq_chan, 0x70);
    acquire(bench, generator, acq_chan);
  }

  bench.samples.spacing = 0;
  bench.samples.source = nullptr;
  bench.run(30);
  tests::drain_commands(bench, 0xEE);
}
