#include <algorithm>
#include <cstdint>
#include <map>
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

// HELPERS




// Sample of epoch k for a channel started at chip 0, fraction 0.
uint64_t epoch_sample(const lao::ChannelSettings& s, uint64_t k) {
  const uint64_t span = k * s.code_len << 32;
  return s.start + (span + s.code_rate - 1) / s.code_rate;
}

// LOSS OF LOCK
// Two channels lock on a strong signal, which is then replaced by noise alone, and the loop model
// must report a loss within a few windows. Every lock and loss report of the model must come out
// as an event of the same kind, generation and value, the channel must read PULL_IN when its last
// report was a loss, and the measurement records must show the state and C/N0 of the model on
// both sides of the loss.

constexpr uint32_t kLossCodeLen = 1023;
constexpr double kLossSampleRate = 120e6;
constexpr double kLossSamplesPerEpoch = 4400.0;

}  // namespace

LAO_TEST(cover_loss, "top-cover-loss") {
  fresh_start(bench);
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps,
                   true);
  lao::LoopModel loop(bench.build.data_taps);
  loop.attach(model);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  model.set_intake(0, 2, 12);

  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0x105E, kLossCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kLossSampleRate;
  config.chip_rate = kLossCodeLen * kLossSampleRate / kLossSamplesPerEpoch;
  config.doppler = -2100.0;
  config.code_phase = 311.7;
  config.cn0 = 75.0;
  config.gain = 5.0;
  config.seed = 11;
  lao::SignalGenerator signal(config, codes);

  // the same noise with the signal 100 dB down
  lao::SignalConfig quiet = config;
  quiet.cn0 = -25.0;
  quiet.seed = 12;
  lao::SignalGenerator noise(quiet, codes);

  // window of four updates, so that lock and loss are decided within a short run
  const std::vector<unsigned> channels = {0, 13};
  const uint64_t now = tests::receiver_time(bench);
  for (unsigned chan : channels) {
    lao::ChannelSettings s = tests::start_on_signal(signal, sec_len, now + 200 + 9 * chan, kLossSampleRate,
                                                    0.0, 0.0);
    tests::loop_gains(s, kLossSamplesPerEpoch / kLossSampleRate, 2);
    tests::load_codes(bench, chan, codes);
    model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS | LAO_REC_EN_EVENT);
    bench.command(chan, LAO_OP_TRACK_JOINT, static_cast<uint8_t>(0x30 + chan), Expect::done());
    model.start(static_cast<int>(chan), s);
  }

  // strong signal until both channels lock and one more window has passed
  bool quiet_now = false;
  uint64_t quiet_from = 0;
  for (uint64_t sample = 9000; sample < 60 * kLossSamplesPerEpoch; sample += 10007) {
    bench.samples.strobe_samples.insert(sample);
  }
  bench.samples.sent = 0;
  bench.samples.source = [&](int8_t& i, int8_t& q) {
    const lao::IqSample clean = signal.next();
    const lao::IqSample empty = noise.next();
    i = quiet_now ? empty.i : clean.i;
    q = quiet_now ? empty.q : clean.q;
  };
  bench.samples.on_sample = [&](int8_t i, int8_t q, bool mark) { model.sample(i, q, mark); };
  bench.samples.spacing = 3;
  const uint64_t lock_limit = 40 * static_cast<uint64_t>(kLossSamplesPerEpoch) * 3;
  bench.wait_for([&] { return bench.records.all_complete(); }, lock_limit, "lock on the strong signal");
  const uint64_t locked_at = bench.samples.sent;
  bench.wait_for([&] { return bench.samples.sent >= locked_at + 5 * kLossSamplesPerEpoch; },
                 6 * static_cast<uint64_t>(kLossSamplesPerEpoch) * 3, "a locked window");
  for (unsigned chan : channels) {
    const uint32_t word = state_word(bench, chan);
    bench.check(LAO_STATE_STATE(word) == LAO_TRACKING && (word & LAO_STATE_LOCKED),
                "channel %u STATE 0x%05x before the signal is removed", chan, word);
  }

  // noise alone from here on
  quiet_now = true;
  quiet_from = bench.samples.sent;
  const uint64_t quiet_samples = 16 * static_cast<uint64_t>(kLossSamplesPerEpoch);
  bench.wait_for([&] { return bench.samples.sent >= quiet_from + quiet_samples; }, quiet_samples * 3 + 100,
                 "samples without the signal");
  bench.samples.spacing = 0;
  bench.samples.on_sample = nullptr;
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(5000);

  const auto dumps = model.take_dumps();
  const auto meas = model.take_meas();
  const auto reports = loop.take_reports();
  for (unsigned chan : channels) {
    tests::compare_dumps(bench, chan, tests::dumps_of(dumps, chan));
    tests::compare_meas(bench, chan, tests::meas_of(meas, chan));
    const unsigned checked = bench.records.check_meas_status(chan, dumps, reports, {{1, 0}});

    // lock and loss reports against the event records, in order
    std::vector<lao::Report> expected;
    for (const auto& report : reports) {
      if (report.chan == static_cast<int>(chan) &&
          (report.kind == lao::REPORT_LOCK || report.kind == lao::REPORT_LOSS)) {
        expected.push_back(report);
      }
    }
    std::vector<tb::EventRecord> seen;
    for (const auto& event : bench.records.events[chan]) {
      if (event.event == LAO_EVT_LOCK || event.event == LAO_EVT_LOSS) seen.push_back(event);
    }
    bench.check(seen.size() == expected.size(), "channel %u sent %zu lock and loss events, model %zu", chan,
                seen.size(), expected.size());
    for (size_t n = 0; n < std::min(seen.size(), expected.size()); ++n) {
      const unsigned kind = expected[n].kind == lao::REPORT_LOCK ? LAO_EVT_LOCK : LAO_EVT_LOSS;
      bench.check(seen[n].event == kind && seen[n].value == expected[n].value &&
                      seen[n].header.gen == expected[n].gen,
                  "channel %u event %zu: kind %u value 0x%x generation %u, model %u 0x%x %u", chan, n,
                  seen[n].event, seen[n].value, seen[n].header.gen, kind, expected[n].value, expected[n].gen);
    }

    // the model loses lock on the noise, and the state follows its last report
    unsigned losses = 0;
    bool last_loss = false;
    uint64_t first_loss = 0;
    for (const auto& report : expected) {
      if (report.kind == lao::REPORT_LOSS && losses++ == 0) first_loss = report.time;
      last_loss = report.kind == lao::REPORT_LOSS;
    }
    bench.check(losses > 0, "channel %u: the model never loses lock on noise alone", chan);
    bench.check(losses == 0 || first_loss + static_cast<uint64_t>(kLossSamplesPerEpoch) > quiet_from, "channel %u lost lock at %llu, before the noise at %llu",
                chan, static_cast<unsigned long long>(first_loss), static_cast<unsigned long long>(quiet_from));
    const unsigned state = last_loss ? LAO_PULL_IN : LAO_TRACKING;
    const uint32_t word = state_word(bench, chan);
    bench.check(LAO_STATE_STATE(word) == state && ((word & LAO_STATE_LOCKED) != 0) == !last_loss &&
                    LAO_STATE_GEN(word) == 1,
                "channel %u STATE 0x%05x at the end, state %u of generation 1 expected", chan, word, state);
    bench.note("channel %u: %u losses, first in the dump from %llu, %u measurements checked", chan, losses,
               static_cast<unsigned long long>(first_loss), checked);
  }
  bench.check(bench.records.all_complete(), "a completion after the loss");
  tests::drain_commands(bench, 0xEE);
}

namespace {

// A COMMAND ON THE COMMIT OF THE ONE IN FLIGHT
// Each channel runs open loop on its own boundaries, staggered by 200 samples. In every round each
// channel gets a retune and, straight after its CMD write completes, a second retune that ends the
// first. The first write lands one cycle later on each channel and round, so the evaluation of
// the second sweeps the commit of the first in steps of one cycle. A first retune that committed
// completes done on its commit time, one that did not completes superseded; the second is evaluated
// after it and commits on the next boundary it can reach.

constexpr uint32_t kRaceCodeLen = 65;
constexpr unsigned kRaceSamplesPerEpoch = 4200;
constexpr unsigned kRaceStagger = 160;
constexpr unsigned kRaceRounds = 4;
constexpr int kRaceFirstOffset = -60;

struct Pair {
  unsigned chan;
  unsigned round;
  int offset;       // cycle of the first CMD write from the boundary sample
  int32_t first_freq;
  int32_t second_freq;
};

int32_t first_freq(unsigned chan, unsigned round) { return static_cast<int32_t>(1000 + 100 * round + chan); }
int32_t second_freq(unsigned chan, unsigned round) { return static_cast<int32_t>(5000 + 100 * round + chan); }

}  // namespace

LAO_TEST(cover_cancel, "top-cover-cancel") {
  fresh_start(bench);
  const unsigned channels = bench.build.channels();
  load_test_codes(bench, channels);

  // register writes at a fixed pace, so that each pair takes the same number of cycles
  bench.axil.max_gap = 0;
  bench.axil.ready_probability = 1.0;

  std::vector<lao::ChannelSettings> settings(channels);
  for (unsigned chan = 0; chan < channels; ++chan) {
    lao::ChannelSettings& s = settings[chan];
    tests::open_loop(s);
    s.code_len = kRaceCodeLen;
    s.sec_valid = false;
    s.code_rate = rate_for(kRaceCodeLen, 1, kRaceSamplesPerEpoch);
    s.carr_freq = 5555;
    s.start = 400 + kRaceStagger * chan;
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
    bench.command(chan, LAO_OP_TRACK_JOINT, 0x10, Expect::superseded());
  }

  // one pair per channel and round, in the order of the boundaries
  std::vector<Pair> pairs;
  for (unsigned round = 0; round < kRaceRounds; ++round) {
    for (unsigned chan = 0; chan < channels; ++chan) {
      const int offset = kRaceFirstOffset + static_cast<int>(round * channels + chan);
      pairs.push_back({chan, round, offset, first_freq(chan, round), second_freq(chan, round)});
    }
  }

  bench.samples.spacing = 3;
  for (auto& pair : pairs) {
    const auto& s = settings[pair.chan];
    const uint64_t boundary = epoch_sample(s, 2 + 2 * pair.round);
    const uint64_t lead = 40;
    bench.wait_for([&] { return bench.samples.sent >= boundary - lead; }, 400000, "approach to the boundary");
    const uint64_t boundary_cycle = bench.cycle + 3 * lead + 2;
    const uint64_t at = boundary_cycle + pair.offset;
    const uint32_t base = LAO_CH_BASE(pair.chan);
    bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(pair.first_freq));
    bench.check(bench.cycle <= at, "channel %u round %u: the pair starts %lld cycles late", pair.chan, pair.round,
                static_cast<long long>(bench.cycle - at));
    if (bench.cycle < at) bench.run(at - bench.cycle);
    pair.offset = static_cast<int>(static_cast<int64_t>(bench.cycle) - static_cast<int64_t>(boundary_cycle));
    bench.axil.zero_gap_next = true;
    bench.wait_op(bench.post_command(pair.chan, LAO_OP_RETUNE, static_cast<uint8_t>(0x20 + 2 * pair.round),
                                     Expect::accepted()));
    bench.axil.zero_gap_next = true;
    bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(pair.second_freq));
    bench.axil.zero_gap_next = true;
    bench.post_command(pair.chan, LAO_OP_RETUNE, static_cast<uint8_t>(0x21 + 2 * pair.round), Expect::done());
  }
  uint64_t last = 0;
  for (const auto& s : settings) last = std::max(last, epoch_sample(s, 2 * kRaceRounds + 3));
  bench.wait_for([&] { return bench.samples.sent > last; }, 600000, "the last commit");
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "every retune");
  bench.samples.spacing = 0;
  bench.run(3000);

  unsigned done = 0;
  unsigned superseded = 0;
  for (const auto& pair : pairs) {
    const auto& dumps = bench.records.dumps[pair.chan];
    const tb::DumpRecord* first = nullptr;
    const tb::DumpRecord* second = nullptr;
    for (const auto& dump : dumps) {
      if (!first && dump.carr_freq == pair.first_freq) first = &dump;
      if (!second && dump.carr_freq == pair.second_freq) second = &dump;
    }
    const tb::StatusRecord* old_status = nullptr;
    const tb::StatusRecord* new_status = nullptr;
    for (const auto& record : bench.records.status[pair.chan]) {
      if (record.tag == 0x20 + 2 * pair.round) old_status = &record;
      if (record.tag == 0x21 + 2 * pair.round) new_status = &record;
    }
    if (!old_status || !new_status || !second) {
      bench.check(false, "channel %u round %u: completions %u/%u, second retune dump %u", pair.chan, pair.round,
                  old_status != nullptr, new_status != nullptr, second != nullptr);
      continue;
    }

    // the old command completes first, as done exactly when its commit took effect
    const bool committed = first != nullptr;
    bench.check(old_status->header.seq < new_status->header.seq,
                "channel %u round %u: second retune completed before the first", pair.chan, pair.round);
    bench.check((committed && old_status->completion == LAO_DONE && old_status->reason == 0) ||
                    (!committed && old_status->completion == LAO_SUPERSEDED),
                "channel %u round %u, first write %d cycles from the boundary: completed %u reason %u, "
                "committed %u",
                pair.chan, pair.round, pair.offset, old_status->completion, old_status->reason, committed);
    bench.check(new_status->completion == LAO_DONE && new_status->time == second->time,
                "channel %u round %u: second retune completed %u at %llu, its first dump at %llu", pair.chan,
                pair.round, new_status->completion, static_cast<unsigned long long>(new_status->time),
                static_cast<unsigned long long>(second->time));
    bench.check(second->first, "channel %u round %u: second retune's first dump not marked first", pair.chan,
                pair.round);

    // the dump of a committed first retune is the one whose end the second retune commits on
    if (committed) {
      ++done;
      bench.check(first->first && old_status->time == first->time && second->time == first->time + first->count &&
                      second->header.gen == static_cast<uint8_t>(first->header.gen + 1),
                  "channel %u round %u: first retune done at %llu, committed at %llu for %u samples "
                  "(generation %u), second committed at %llu (generation %u)",
                  pair.chan, pair.round, static_cast<unsigned long long>(old_status->time),
                  static_cast<unsigned long long>(first->time), first->count, first->header.gen,
                  static_cast<unsigned long long>(second->time), second->header.gen);
    } else {
      ++superseded;
    }
  }
  bench.note("%u first retunes done and %u superseded over offsets %d to %d", done, superseded, kRaceFirstOffset,
             kRaceFirstOffset + static_cast<int>(pairs.size()) - 1);
  bench.check(done > 0 && superseded > 0, "every first retune had the same outcome");

  // outcome by offset, D done and S superseded
  std::map<int, char> outcome;
  for (const auto& pair : pairs) {
    const auto& dumps = bench.records.dumps[pair.chan];
    const bool committed = std::any_of(dumps.begin(), dumps.end(), [&](const tb::DumpRecord& dump) {
      return dump.carr_freq == pair.first_freq;
    });
    outcome[pair.offset] = committed ? 'D' : 'S';
  }
  std::string line;
  for (const auto& entry : outcome) line += entry.second;
  bench.note("outcomes from %d cycles: %s", outcome.empty() ? 0 : outcome.begin()->first, line.c_str());
  tests::drain_commands(bench, 0xEE);
}
