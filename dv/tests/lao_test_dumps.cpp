#include <algorithm>
#include <limits>
#include <memory>
#include <vector>

#include "lao_siggen.h"
#include "lao_test_model.h"

using tb::Bench;
using tb::Expect;

namespace {

struct ChannelPlan {
  unsigned chan;
  lao::ChannelSettings settings;
  lao::ChannelCodes codes;
};

uint32_t rate_for(uint32_t code_len, unsigned n_int, unsigned samples_per_dump) {
  return static_cast<uint32_t>((uint64_t(n_int) * code_len << 32) / samples_per_dump);
}

// Sample number of epoch k of a channel started at chip 0, fraction 0.
uint64_t epoch_sample(const lao::ChannelSettings& s, unsigned k) {
  const uint64_t span = uint64_t(k) * s.code_len << 32;
  return s.start + (span + s.code_rate - 1) / s.code_rate;
}

ChannelPlan plan_channel(Bench& bench, unsigned chan, unsigned variant, uint64_t start,
                         bool long_codes) {
  static const uint32_t lengths[] = {1, 65, 66, 129, 130, 10230, 16384};
  ChannelPlan plan;
  plan.chan = chan;
  auto& s = plan.settings;
  s.code_len = lengths[variant % (long_codes ? 7 : 5)];
  tests::open_loop(s);
  s.mode = static_cast<uint8_t>(variant % 3);
  s.start = start;

  // spacings: 1-chip spacing on every other channel, the narrowest on some
  const bool wide = variant % 2 == 0;
  s.off_fb = wide ? 128 : static_cast<uint8_t>(8 + bench.rng() % 121);
  s.off_sb = wide ? 128 : static_cast<uint8_t>(8 + bench.rng() % 121);
  s.off_vel = wide ? 128 : (variant % 5 == 1 ? 8 : static_cast<uint8_t>(8 + bench.rng() % 121));
  s.sc_outer = static_cast<uint8_t>(bench.rng() % 5);
  s.sc_inner = static_cast<uint8_t>(bench.rng() % 5);
  s.sc_ratio = variant % 4 == 0 ? 0x1800 : static_cast<uint16_t>(bench.rng());

  // secondary codes: supplied phase on some channels, lengths up to 128
  if (variant % 4 == 1) {
    for (auto& length : s.sec_len) length = 128;
  } else {
    for (auto& length : s.sec_len) length = static_cast<uint8_t>(1 + bench.rng() % 128);
  }
  s.sec_valid = variant % 3 != 2;
  for (unsigned k = 0; k < 4; ++k) s.sec_phase[k] = static_cast<uint8_t>(bench.rng() % s.sec_len[k]);

  // data alignment: N_INT a power of two dividing both data secondary lengths
  s.n_int = 1;
  s.data_en = false;
  if (s.code_len <= 130 && variant % 5 == 2) {
    s.data_en = true;
    s.n_int = 4;
    s.sec_len[0] = 20;
    s.sec_len[2] = 4;
    // the secondary codes start together, so the data indices agree modulo N_INT
    s.sec_phase[0] %= 20;
    s.sec_phase[2] = s.sec_phase[0] % 4;
  } else if (s.code_len <= 130 && variant % 5 == 3) {
    s.n_int = static_cast<uint8_t>(2 + bench.rng() % 3);
  }

  // dump lengths near the shortest allowed keep the run short
  const unsigned samples_per_dump =
      s.code_len > 4096 ? s.code_len + 100 + static_cast<unsigned>(bench.rng() % 200)
                        : 4100 + static_cast<unsigned>(bench.rng() % 500);
  s.code_rate = rate_for(s.code_len, s.n_int, samples_per_dump);
  s.code_chip = variant < 7 ? 0 : static_cast<uint16_t>(bench.rng() % s.code_len);
  s.code_frac = variant < 7 ? 0 : static_cast<uint32_t>(bench.rng());
  s.carr_phase = static_cast<uint32_t>(bench.rng());
  switch (variant % 6) {
    case 0: s.carr_freq = std::numeric_limits<int32_t>::max(); break;
    case 1: s.carr_freq = std::numeric_limits<int32_t>::min(); break;
    default: s.carr_freq = static_cast<int32_t>(bench.rng() % 200000000) - 100000000;
  }

  plan.codes = lao::make_channel_codes(0x1000 + chan * 77 + variant, s.code_len, s.sec_len);
  return plan;
}

struct Scenario {
  const char* name;
  unsigned spacing;
  std::vector<unsigned> channels;
  uint64_t samples;
  bool long_codes;  // code lengths 10230 and 16384, which need longer runs
  bool signal;      // the first channel with L = 10230 follows a generated signal
};

void run_scenario(Bench& bench, const Scenario& scenario) {
  bench.note("scenario %s", scenario.name);
  bench.reset(3 + bench.rng() % 5);
  bench.run(4);
  tests::check_build(bench);

  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps,
                   bench.build.vevl_taps, false);
  const unsigned dc_shift = static_cast<unsigned>(bench.rng() % 16);
  const unsigned rq_shift = scenario.signal ? 2 : 4 + static_cast<unsigned>(bench.rng() % 3);
  const unsigned hist_log2 = 10;
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(dc_shift) | LAO_INTAKE_RQ_SHIFT(rq_shift) |
                                      LAO_INTAKE_HIST_LOG2(hist_log2));
  model.set_intake(static_cast<int>(dc_shift), static_cast<int>(rq_shift), hist_log2);

  // plans, codes and starts
  const uint64_t now = tests::receiver_time(bench);
  std::vector<ChannelPlan> plans;
  unsigned variant = 0;
  for (unsigned chan : scenario.channels) {
    plans.push_back(plan_channel(bench, chan, variant, now + 64 + 5 * variant, scenario.long_codes));
    ++variant;
  }

  std::unique_ptr<lao::SignalGenerator> generator;
  auto tracked = std::find_if(plans.begin(), plans.end(),
                              [](const ChannelPlan& plan) { return plan.settings.code_len == 10230; });
  if (scenario.signal && tracked != plans.end()) {
    auto& first = *tracked;
    lao::SignalConfig config;
    config.sample_rate = 360e6 / scenario.spacing;
    config.chip_rate = double(first.settings.code_rate) / 4294967296.0 * config.sample_rate;
    config.doppler = 3000.0;
    config.code_phase = 3.25;
    config.cn0 = 70.0;
    config.gain = 6.0;
    config.seed = 11;
    generator = std::make_unique<lao::SignalGenerator>(config, first.codes);
    const lao::NcoStart start = generator->nco_start(first.settings.start);
    auto& s = first.settings;
    s.carr_phase = start.carr_phase;
    s.carr_freq = start.carr_freq;
    s.code_chip = start.code_chip;
    s.code_frac = start.code_frac;
    s.code_rate = start.code_rate;
    s.sc_ratio = 0x1800;
    s.sc_outer = 4;
    s.sc_inner = 2;
  }

  for (auto& plan : plans) {
    tests::load_codes(bench, plan.chan, plan.codes);
    model.load_codes(static_cast<int>(plan.chan), plan.codes.primary, plan.codes.secondary);
    tests::write_settings(bench, plan.chan, plan.settings);
    bench.write_ok(LAO_CH_BASE(plan.chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
    bench.command(plan.chan, tests::track_opcode(plan.settings), static_cast<uint8_t>(plan.chan));
    model.start(static_cast<int>(plan.chan), plan.settings);
  }
  bench.wait_for(
      [&] {
        for (const auto& plan : plans) {
          if (LAO_STATE_STATE(bench.read(LAO_CH_BASE(plan.chan) + LAO_CH_STATE)) != LAO_PULL_IN) {
            return false;
          }
        }
        return true;
      },
      4000, "every channel in PULL_IN");
  bench.check(tests::receiver_time(bench) == now, "receiver time moved with no samples");

  // measurement strobes on code epochs of two channels and one anywhere
  unsigned epoch_strobes = 0;
  for (const auto& plan : plans) {
    const auto& settings = plan.settings;
    if (settings.code_chip == 0 && settings.code_frac == 0 && settings.code_len <= 130 &&
        epoch_strobes < 2) {
      bench.samples.strobe_samples.insert(epoch_sample(settings, 2 + epoch_strobes));
      ++epoch_strobes;
    }
  }
  bench.check(epoch_strobes == 2, "no channel to strobe on a code epoch");
  bench.samples.strobe_samples.insert(scenario.samples / 2 + 1);

  // samples
  bench.samples.sent = 0;
  bench.samples.meas_marked = 0;
  bench.samples.source = [&](int8_t& i, int8_t& q) {
    if (generator) {
      const lao::IqSample sample = generator->next();
      i = sample.i;
      q = sample.q;
    }
  };
  bench.samples.on_sample = [&](int8_t i, int8_t q, bool mark) { model.sample(i, q, mark); };
  bench.samples.spacing = scenario.spacing;
  bench.wait_for([&] { return bench.samples.sent >= scenario.samples; },
                 scenario.samples * scenario.spacing + 100, "samples");
  bench.samples.spacing = 0;
  bench.samples.on_sample = nullptr;
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(3000);

  // results
  const auto dumps = model.take_dumps();
  const auto meas = model.take_meas();
  unsigned dumps_compared = 0;
  unsigned meas_compared = 0;
  for (const auto& plan : plans) {
    std::vector<lao::Dump> expected;
    for (const auto& dump : dumps) {
      if (dump.chan == static_cast<int>(plan.chan)) expected.push_back(dump);
    }
    std::vector<lao::Meas> expected_meas;
    for (const auto& latch : meas) {
      if (latch.chan == static_cast<int>(plan.chan) && latch.running) expected_meas.push_back(latch);
    }
    bench.check(!expected.empty(), "channel %u (L %u) has no dump to compare", plan.chan,
                plan.settings.code_len);
    dumps_compared += tests::compare_dumps(bench, plan.chan, expected);
    meas_compared += tests::compare_meas(bench, plan.chan, expected_meas);
  }
  bench.note("%u dumps and %u measurement records bit-exact checked", dumps_compared, meas_compared);

  const uint64_t time = tests::receiver_time(bench);
  bench.check(time == now + scenario.samples, "receiver time %llu after %llu samples",
              static_cast<unsigned long long>(time),
              static_cast<unsigned long long>(scenario.samples));
  bench.check(bench.read(LAO_OVERRUN_COUNT) == 0, "overruns at one sample every %u cycles",
              scenario.spacing);
  bench.check((bench.read(LAO_STICKY) & LAO_STICKY_OVERRUN) == 0, "overrun sticky flag set");
  bench.check(bench.read(LAO_DROP_DUMP) == 0 && bench.read(LAO_DROP_MEAS) == 0,
              "records dropped with the stream always ready");
  bench.check(bench.read(LAO_MEAS_COUNT) == bench.samples.meas_marked, "MEAS_COUNT %u, strobes %llu",
              bench.read(LAO_MEAS_COUNT), static_cast<unsigned long long>(bench.samples.meas_marked));

  for (const auto& plan : plans) bench.records.dumps[plan.chan].clear();
  for (const auto& plan : plans) bench.records.meas[plan.chan].clear();
  tests::drain_commands(bench, 0xEE);
}

}  // namespace

LAO_TEST(top_dumps, "top-dumps") {
  std::vector<unsigned> all;
  for (unsigned chan = 0; chan < bench.build.channels(); ++chan) all.push_back(chan);
  run_scenario(bench, {"all channels at 120 Msps", 3, all, 40000, true, true});

  std::vector<unsigned> spread;
  for (unsigned chan = 0; chan < bench.build.channels(); chan += 4) spread.push_back(chan);
  run_scenario(bench, {"spread channels at 20 Msps", 18, spread, 14000, false, false});
}
