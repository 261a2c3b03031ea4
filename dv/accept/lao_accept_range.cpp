#include <algorithm>
#include <limits>
#include <string>
#include <vector>

#include "lao_accept.h"
#include "lao_loop_model.h"

using tb::Bench;
using tb::Expect;

namespace {

// EDGES OF THE PARAMETER RANGE
// Each edge case is one channel. samples_per_dump 0 asks for the longest allowed dump.
struct Edge {
  const char* name;
  uint32_t code_len;
  uint8_t n_int;
  unsigned samples_per_dump;
  uint8_t half_spacing;
  uint8_t mode;
  uint8_t sec_len;
  int64_t carr_freq;
  bool data_en;
  bool start_at_wrap;  // start one chip before the code wrap
};

constexpr int64_t kFreqMax = std::numeric_limits<int32_t>::max();
constexpr int64_t kFreqMin = std::numeric_limits<int32_t>::min();
constexpr unsigned kMaxRate = 1;  // rate word 2^32 - 1

const std::vector<Edge>& edges() {
  static const std::vector<Edge> table = {
      {"L 1, shortest dump, 1/16 chip, LS 128, top Doppler", 1, 1, 4096, 8, 0, 128, kFreqMax, false, false},
      {"L 16384, top code rate, 1 chip, LS 1, bottom Doppler", 16384, 1, kMaxRate, 128, 1, 1, kFreqMin, false,
       true},
      {"L 1023, E5b, 1 chip at the wrap, LS 128, data", 1023, 4, 4400, 128, 2, 128, -123456789, true, true},
      {"L 1, N_INT 255, shortest dump, E5a, 1/16 chip", 1, 255, 4096, 8, 1, 2, 98765432, false, false},
      {"L 4095, shortest dump near one chip per sample", 4095, 1, 4096, 128, 0, 127, kFreqMax - 1, false,
       true},
      {"L 16384, E5b, 1/16 chip, LS 1, bottom Doppler", 16384, 1, 16500, 8, 2, 1, kFreqMin + 1, false, false},
  };
  return table;
}

const Edge& longest() {
  static const Edge edge = {"L 2056, N_INT 255, longest dump", 2056, 255, 0, 64, 0, 100, 31415926, false,
                            false};
  return edge;
}

lao::ChannelSettings settings_for(Bench& bench, const Edge& edge, uint64_t start) {
  lao::ChannelSettings s;
  tests::open_loop(s);
  s.code_len = edge.code_len;
  s.n_int = edge.n_int;
  s.mode = edge.mode;
  s.off_fb = edge.half_spacing;
  s.off_sb = edge.half_spacing;
  s.off_vel = edge.half_spacing;
  for (auto& length : s.sec_len) length = edge.sec_len;
  s.sec_valid = true;
  for (unsigned k = 0; k < 4; ++k) s.sec_phase[k] = static_cast<uint8_t>(bench.rng() % s.sec_len[k]);
  s.data_en = edge.data_en;
  if (edge.data_en) s.sec_phase[2] = s.sec_phase[0];
  s.start = start;
  s.carr_freq = static_cast<int32_t>(edge.carr_freq);
  s.carr_phase = static_cast<uint32_t>(bench.rng());
  s.sc_outer = 4;
  s.sc_inner = 2;

  // dump length N_INT x L x 2^32 / R samples, checked against the limits
  const uint64_t chips = uint64_t(edge.n_int) * edge.code_len << 32;
  if (edge.samples_per_dump == kMaxRate && edge.code_len * edge.n_int > 4096) {
    s.code_rate = 0xFFFFFFFFu;
  } else if (edge.samples_per_dump == 0) {
    s.code_rate = static_cast<uint32_t>((chips + (1u << 19) - 2) / ((1u << 19) - 1));
  } else {
    s.code_rate = static_cast<uint32_t>(chips / edge.samples_per_dump);
  }
  bench.check(chips >= 4096ull * s.code_rate && chips <= ((1ull << 19) - 1) * s.code_rate,
              "edge '%s' has a dump outside the allowed range", edge.name);
  if (edge.start_at_wrap) {
    s.code_chip = static_cast<uint16_t>(edge.code_len - 1);
    s.code_frac = 0xFF000000u;
  } else {
    s.code_chip = 0;
    s.code_frac = 0;
  }
  return s;
}

// One scenario: every listed edge on its own channel, samples every `spacing` cycles, until every
// channel has sent `dumps` dumps; everything sent is compared with the model.
void run_edges(Bench& bench, const std::vector<Edge>& list, unsigned spacing, unsigned dumps) {
  bench.reset(3 + bench.rng() % 5);
  bench.run(4);
  tests::check_build(bench);

  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps,
                   bench.build.vevl_taps, false);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(4) | LAO_INTAKE_RQ_SHIFT(4) | LAO_INTAKE_HIST_LOG2(10));
  model.set_intake(4, 4, 10);

  const uint64_t now = tests::receiver_time(bench);
  const unsigned channels = bench.build.channels();
  std::vector<unsigned> used;
  std::vector<lao::ChannelSettings> settings;
  std::vector<lao::ChannelCodes> channel_codes;
  for (size_t n = 0; n < list.size(); ++n) {
    // spread the channels over the engines and slots
    const unsigned chan = static_cast<unsigned>((n * 7 + 2) % channels);
    used.push_back(chan);
    lao::ChannelSettings s = settings_for(bench, list[n], now + 64 + 9 * n);
    settings.push_back(s);
    const lao::ChannelCodes codes = lao::make_channel_codes(0xED6E + 13 * n, s.code_len, s.sec_len);
    channel_codes.push_back(codes);
    tests::load_codes(bench, chan, codes);
    model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
    bench.command(chan, tests::track_opcode(s), static_cast<uint8_t>(0x60 + n), Expect::accepted());
    model.start(static_cast<int>(chan), s);
  }
  bench.wait_for(
      [&] {
        for (unsigned chan : used) {
          if (LAO_STATE_STATE(bench.read(LAO_CH_BASE(chan) + LAO_CH_STATE)) != LAO_PULL_IN) return false;
        }
        return true;
      },
      6000, "every edge channel in PULL_IN");
  for (size_t n = 0; n < used.size(); ++n) {
    const unsigned state = bench.read(LAO_CH_BASE(used[n]) + LAO_CH_STATE);
    bench.check(LAO_STATE_MODE(state) == settings[n].mode, "edge '%s': mode %u, commanded %u",
                list[n].name, LAO_STATE_MODE(state), settings[n].mode);
  }

  // random samples, a measurement strobe every 5000 samples
  for (uint64_t sample = 2500; sample < 4000000; sample += 5000) bench.samples.strobe_samples.insert(sample);
  bench.samples.sent = 0;
  bench.samples.meas_marked = 0;
  bench.samples.on_sample = [&](int8_t i, int8_t q, bool mark) { model.sample(i, q, mark); };
  bench.samples.spacing = spacing;
  // the first integration begins on the first code epoch after the start
  uint64_t samples = 0;
  for (const auto& s : settings) {
    const uint64_t dump = (uint64_t(s.n_int) * s.code_len << 32) / s.code_rate + 1;
    const uint64_t epoch = (uint64_t(s.code_len) << 32) / s.code_rate + 1;
    samples = std::max(samples, 200 + 9 * list.size() + 2 * epoch + dump * dumps);
  }
  bench.wait_for([&] { return bench.samples.sent >= samples; }, samples * spacing + 1000, "samples");
  bench.samples.spacing = 0;
  bench.samples.on_sample = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(3000);

  const auto all_dumps = model.take_dumps();
  const auto all_meas = model.take_meas();

  // The loop processor runs on every dump with zero gains, so C/N0 and lock come from the loop
  // model fed with the model's dumps.
  lao::LoopModel loop(bench.build.data_taps);
  std::vector<lao::Report> reports;
  for (const auto& dump : all_dumps) {
    const auto found = std::find(used.begin(), used.end(), static_cast<unsigned>(dump.chan));
    if (found == used.end()) continue;
    const size_t n = static_cast<size_t>(found - used.begin());
    const auto out = loop.process(dump, settings[n], channel_codes[n].secondary);
    reports.insert(reports.end(), out.reports.begin(), out.reports.end());
  }
  for (size_t n = 0; n < used.size(); ++n) {
    const auto expected = accept::dumps_of(all_dumps, used[n]);
    bench.check(expected.size() >= dumps, "edge '%s': model has %zu dumps, %u wanted", list[n].name,
                expected.size(), dumps);
    const unsigned compared = tests::compare_dumps(bench, used[n], expected);
    const unsigned latched = tests::compare_meas(bench, used[n], accept::meas_of(all_meas, used[n]));
    bench.records.check_meas_status(used[n], all_dumps, reports, {{1, settings[n].mode}});
    bench.note("RANGE %s at %u cycles per sample: %u dumps of %u samples and %u measurements compared",
               list[n].name, spacing, compared, expected.empty() ? 0 : expected.back().count, latched);
  }
  accept::check_clean(bench);
  bench.check(bench.read(LAO_MEAS_COUNT) == bench.samples.meas_marked, "MEAS_COUNT %u, strobes %llu",
              bench.read(LAO_MEAS_COUNT), static_cast<unsigned long long>(bench.samples.meas_marked));

  for (auto& queue : bench.records.dumps) queue.clear();
  for (auto& queue : bench.records.meas) queue.clear();
  tests::drain_commands(bench, 0xEE);
}

void run_range(Bench& bench, bool low_rate, bool longest_dump) {
  accept::line_buffered();
  const unsigned per_scenario = std::min<unsigned>(bench.build.channels(), 6);
  const unsigned dumps = static_cast<unsigned>(accept::by_length(3, 12));
  const bool full = accept::full_length();

  // Every edge runs at 120 Msps. At 20 Msps a dump of 16384 samples takes 300,000 cycles, so only
  // the short dumps run there, and only in the builds that ask for it.
  for (unsigned spacing : {3u, 18u}) {
    if (spacing == 18 && !low_rate && !full) continue;
    std::vector<Edge> batch;
    for (const auto& edge : edges()) {
      const bool long_dump = edge.samples_per_dump > 4400 || edge.samples_per_dump == kMaxRate;
      if (spacing == 18 && long_dump && !full) continue;
      batch.push_back(edge);
      if (batch.size() == per_scenario) {
        run_edges(bench, batch, spacing, dumps);
        batch.clear();
      }
    }
    if (!batch.empty()) run_edges(bench, batch, spacing, dumps);
  }

  // the longest dump takes about 1.6 million cycles
  if (longest_dump || full) run_edges(bench, {longest()}, 3, 1);
}

}  // namespace

LAO_TEST(accept_range_default, "accept-range-default") { run_range(bench, true, false); }
LAO_TEST(accept_range_no_acq, "accept-range-no_acq") { run_range(bench, false, false); }
LAO_TEST(accept_range_no_data, "accept-range-no_data") { run_range(bench, false, false); }
LAO_TEST(accept_range_no_vevl, "accept-range-no_vevl") { run_range(bench, false, false); }
LAO_TEST(accept_range_one_engine, "accept-range-one_engine") { run_range(bench, false, true); }
