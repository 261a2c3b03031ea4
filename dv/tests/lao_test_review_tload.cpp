#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <vector>

#include "lao_test_model.h"

using tb::AxilOpPtr;
using tb::Bench;
using tb::Expect;
using tests::LoadOrder;

namespace {

constexpr uint32_t kCodeLen = 65;
constexpr unsigned kSamplesPerDump = 4200;
constexpr uint64_t kStartAhead = 20000;  // samples from now to S in the old time
constexpr int kSweep = 40;               // cycles either side of the CMD write

// A marked sample reaches the sequencer through the requantizer and a four-entry FIFO. Only a
// mark issued this long before the CMD write counts as certainly in force at the evaluation.
constexpr uint64_t kMarkLag = 24;

// Past the evaluation bound and the arming that follows, a start has certainly been armed.
constexpr uint64_t kArmedAfter = 64 + 24;

constexpr uint64_t kCompletionLimit = 4000;
constexpr uint64_t kWatchCycles = 8 * kSamplesPerDump;

struct Trial {
  int requested = 0;
  int hold = -1;
  int64_t offset = 0;  // CTRL accept cycle minus CMD accept cycle
  unsigned chan = 0;
  uint8_t tag = 0;
  uint64_t start = 0;
  uint64_t value = 0;
  uint64_t cmd_cycle = 0;
  uint64_t load_cycle = 0;
  uint64_t mark_cycle = 0;
  LoadOrder order = LoadOrder::RACE;
  int completion = -1;
  int reason = -1;
  unsigned state = 0;
  bool passed = false;
};

const char* order_name(LoadOrder order) {
  switch (order) {
    case LoadOrder::LOAD_FIRST: return "load first";
    case LoadOrder::START_FIRST: return "start first";
    default: return "race";
  }
}

// Open-loop settings on the short test code that never lock. One epoch is one dump.
lao::ChannelSettings race_settings(uint64_t start) {
  lao::ChannelSettings s;
  s.code_len = kCodeLen;
  s.n_int = 1;
  s.n_ext = 1;
  tests::open_loop(s);
  s.data_en = false;
  s.sec_valid = false;
  s.code_rate = tests::rate_for(kCodeLen, 1, kSamplesPerDump);
  s.carr_freq = 12345678;
  s.start = start;
  return s;
}

bool accepted(const AxilOpPtr& op) { return op->aw_done && op->w_done; }

AxilOpPtr post_load(Bench& bench) { return bench.axil.post_write(LAO_CTRL, LAO_CTRL_TIME_LOAD); }

void write_load_value(Bench& bench, uint64_t value) {
  bench.write_ok(LAO_TIME_LOAD_LO, static_cast<uint32_t>(value));
  bench.write_ok(LAO_TIME_LOAD_HI, static_cast<uint32_t>(value >> 32));
}

// Reports dumps a channel sent after its last trial ended in a completion that leaves it idle.
void check_silent(Bench& bench, const std::vector<Trial>& trials, const std::vector<int>& last_trial,
                  unsigned chan) {
  auto& dumps = bench.records.dumps[chan];
  if (dumps.empty()) return;
  const int index = last_trial[chan];
  if (index >= 0) {
    const Trial& trial = trials[index];
    bench.check(false,
                "trial %d (requested %+d, offset %+lld): channel %u sent %zu dumps after completion %d "
                "reason %d, first at time 0x%016llx gen %u (S 0x%016llx, V 0x%016llx)",
                index, trial.requested, static_cast<long long>(trial.offset), chan, dumps.size(),
                trial.completion, trial.reason, static_cast<unsigned long long>(dumps.front().time),
                dumps.front().header.gen, static_cast<unsigned long long>(trial.start),
                static_cast<unsigned long long>(trial.value));
  } else {
    bench.check(false, "channel %u sent %zu dumps before any trial", chan, dumps.size());
  }
  dumps.clear();
}

// With a hold, the load goes first and the stream pauses until `hold` cycles after the CTRL write,
// which places the mark among the cycles the CMD write cannot reach from behind it.
Trial run_trial(Bench& bench, std::vector<uint64_t>& sample_cycles, int requested, unsigned chan,
                uint8_t tag, bool load_ahead, int hold = -1) {
  Trial trial;
  trial.requested = requested;
  trial.hold = hold;
  trial.chan = chan;
  trial.tag = tag;

  // S well ahead in the old time and outside the window of the loaded one
  const uint64_t now = tests::receiver_time(bench);
  trial.start = now + kStartAhead;
  trial.value = load_ahead ? trial.start + (1ull << 36) : trial.start - (1ull << 33);
  tests::write_settings(bench, chan, race_settings(trial.start));
  write_load_value(bench, trial.value);
  bench.run(20);

  // two writes, the second accepted |requested| cycles after the first
  sample_cycles.clear();
  const bool load_first = requested < 0;
  const uint64_t gap = static_cast<uint64_t>(std::abs(requested));
  const bool held = load_first && hold >= 0;
  if (held) bench.samples.spacing = 0;
  const uint64_t first_posted = bench.cycle;
  bench.axil.zero_gap_next = true;
  AxilOpPtr first = load_first ? post_load(bench) : bench.post_command(chan, LAO_OP_TRACK_JOINT, tag, Expect());
  bench.wait_for([&] { return accepted(first); }, 200, "the first write");
  if (held) {
    bench.samples.forced.assign(static_cast<size_t>(hold), false);
    bench.samples.forced.push_back(true);
    bench.samples.spacing = 3;
  }
  const uint64_t latency = first->accept_cycle - first_posted;
  const uint64_t target = first->accept_cycle + gap;
  while (bench.cycle + latency < target) bench.run(1);
  bench.axil.zero_gap_next = true;
  AxilOpPtr second = load_first ? bench.post_command(chan, LAO_OP_TRACK_JOINT, tag, Expect()) : post_load(bench);
  bench.wait_for([&] { return accepted(second) && first->done && second->done; }, 200, "the second write");
  const AxilOpPtr command = load_first ? second : first;
  const AxilOpPtr load = load_first ? first : second;
  bench.check(command->resp == 0 && load->resp == 0, "trial requested %+d: CMD answered %u, CTRL answered %u",
              requested, command->resp, load->resp);
  trial.cmd_cycle = command->accept_cycle;
  trial.load_cycle = load->accept_cycle;
  trial.offset = static_cast<int64_t>(trial.load_cycle) - static_cast<int64_t>(trial.cmd_cycle);
  bench.note("requested %+d on channel %u: CTRL accepted %+lld cycles from CMD", requested, chan,
             static_cast<long long>(trial.offset));

  // the completion, with a watchdog of its own
  const auto& status = bench.records.status[chan];
  const size_t seen = status.size();
  const uint64_t limit = bench.cycle + kCompletionLimit;
  while (status.size() == seen && bench.cycle < limit) bench.run(1);
  const bool completed = status.size() > seen;
  if (completed) {
    trial.completion = status[seen].completion;
    trial.reason = status[seen].reason;
  }

  // the marked sample and the order it implies
  for (uint64_t cycle : sample_cycles) {
    if (cycle > trial.load_cycle) {
      trial.mark_cycle = cycle;
      break;
    }
  }
  bench.check(trial.mark_cycle != 0, "trial requested %+d: no sample after the time load", requested);
  if (trial.mark_cycle + kMarkLag <= trial.cmd_cycle) {
    trial.order = LoadOrder::LOAD_FIRST;
  } else if (trial.load_cycle >= trial.cmd_cycle + kArmedAfter) {
    trial.order = LoadOrder::START_FIRST;
  }

  // the loaded time is in force
  const uint64_t before = bench.samples.sent;
  const uint64_t loaded = tests::receiver_time(bench);
  const uint64_t after = bench.samples.sent;
  const uint64_t marked_at = static_cast<uint64_t>(
      std::count_if(sample_cycles.begin(), sample_cycles.end(), [&](uint64_t c) { return c < trial.mark_cycle; }));
  const uint64_t issued_before = before - (bench.samples.sent - sample_cycles.size()) - marked_at;
  const uint64_t issued_after = after - (bench.samples.sent - sample_cycles.size()) - marked_at;
  const uint64_t elapsed = loaded - trial.value;
  bench.check(elapsed <= issued_after && elapsed + 8 >= issued_before,
              "trial requested %+d: receiver time 0x%016llx, loaded 0x%016llx and %llu to %llu samples sent since",
              requested, static_cast<unsigned long long>(loaded), static_cast<unsigned long long>(trial.value),
              static_cast<unsigned long long>(issued_before), static_cast<unsigned long long>(issued_after));

  // completion legal for the order, channel idle and nothing in flight
  const uint32_t state = tests::state_word(bench, chan);
  trial.state = LAO_STATE_STATE(state);
  const uint32_t last = bench.read(LAO_CH_BASE(chan) + LAO_CH_LAST_STATUS);
  const bool legal = completed && tests::start_completion_allowed(trial.order, trial.completion, trial.reason);
  const bool idle = trial.state == LAO_IDLE && !(state & LAO_STATE_IN_FLIGHT) && LAO_STATE_QUEUED(state) == 0;
  const bool last_matches = completed && LAO_LAST_TAG(last) == tag && LAO_LAST_OPCODE(last) == LAO_OP_TRACK_JOINT &&
                            static_cast<int>(LAO_LAST_COMPLETION(last)) == trial.completion &&
                            static_cast<int>(LAO_LAST_REASON(last)) == trial.reason;
  trial.passed = legal && idle && last_matches;
  bench.check(completed,
              "trial requested %+d (CTRL %+lld cycles from CMD, mark sample at %+lld, %s) on channel %u: no "
              "completion within %llu cycles, STATE 0x%05x",
              requested, static_cast<long long>(trial.offset),
              static_cast<long long>(trial.mark_cycle) - static_cast<long long>(trial.cmd_cycle),
              order_name(trial.order), chan, static_cast<unsigned long long>(kCompletionLimit), state);
  bench.check(!completed || legal,
              "trial requested %+d (CTRL %+lld cycles from CMD, mark sample at %+lld, %s) on channel %u: "
              "completion %d reason %d, expected %s",
              requested, static_cast<long long>(trial.offset),
              static_cast<long long>(trial.mark_cycle) - static_cast<long long>(trial.cmd_cycle),
              order_name(trial.order), chan, trial.completion, trial.reason,
              trial.order == LoadOrder::LOAD_FIRST    ? "rejected (1) reason 3"
              : trial.order == LoadOrder::START_FIRST ? "failed (3) reason 7"
                                                      : "rejected reason 3 or failed reason 7");
  bench.check(idle, "trial requested %+d on channel %u: STATE 0x%05x after completion %d reason %d", requested,
              chan, state, trial.completion, trial.reason);
  bench.check(!completed || last_matches, "trial requested %+d on channel %u: LAST_STATUS 0x%05x", requested, chan,
              last);

  // A start left armed in the new time fires at once when V is past S. The dumps it sends show
  // where it started before the channel is released.
  if (!completed || !idle) {
    const uint64_t until = bench.cycle + kWatchCycles;
    bench.wait_for([&] { return !bench.records.dumps[chan].empty() || bench.cycle >= until; }, kWatchCycles + 10,
                   "dumps of a start left armed");
    const auto& dumps = bench.records.dumps[chan];
    bench.note("trial requested %+d on channel %u: %zu dumps, first at time 0x%016llx (S 0x%016llx, V 0x%016llx)",
               requested, chan, dumps.size(),
               static_cast<unsigned long long>(dumps.empty() ? 0 : dumps.front().time),
               static_cast<unsigned long long>(trial.start), static_cast<unsigned long long>(trial.value));
    bench.command(chan, LAO_OP_RELEASE, static_cast<uint8_t>(tag + 1), Expect::done());
    bench.wait_for([&] { return bench.records.all_complete(); }, 5000, "the release");
    bench.records.dumps[chan].clear();
  }
  return trial;
}

}  // namespace

LAO_TEST(review_tload_start, "top-review-tload-start") {
  tests::fresh_start(bench);
  bench.cycle_limit = bench.cycle + 6000000;
  tests::load_test_codes(bench, bench.build.channels());
  const unsigned channels = bench.build.channels();
  for (unsigned chan = 0; chan < channels; ++chan) {
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
  }

  // back-to-back samples at 120 Msps
  std::vector<uint64_t> sample_cycles;
  bench.samples.on_sample = [&](int8_t, int8_t, bool) { sample_cycles.push_back(bench.cycle); };
  bench.samples.spacing = 3;
  bench.run(300);
  const int max_gap = bench.axil.max_gap;
  bench.axil.max_gap = 0;

  // SWEEP
  // Two trials well past the evaluation bound anchor the start-first side, and the held trials
  // put the mark from just before the CMD write to a few cycles after it.
  std::vector<Trial> trials;
  std::vector<int> last_trial(channels, -1);
  std::vector<int> offsets;
  for (int requested = -kSweep; requested <= kSweep; ++requested) offsets.push_back(requested);
  offsets.push_back(static_cast<int>(kArmedAfter) + 12);
  offsets.push_back(static_cast<int>(kArmedAfter) + 72);
  const size_t swept = offsets.size();
  offsets.insert(offsets.end(), 13, -1);
  uint8_t tag = 0x10;
  for (size_t n = 0; n < offsets.size(); ++n) {
    const int requested = offsets[n];
    const int hold = n < swept ? -1 : static_cast<int>(n - swept);
    const unsigned chan = static_cast<unsigned>(trials.size()) % channels;
    check_silent(bench, trials, last_trial, chan);
    const bool load_ahead = (trials.size() & 1) == 0;
    trials.push_back(run_trial(bench, sample_cycles, requested, chan, tag, load_ahead, hold));
    const Trial& trial = trials.back();
    bench.note("requested %+3d hold %2d offset %+4lld mark %+4lld %-11s channel %2u: completion %d reason %d, state %u%s",
               trial.requested, trial.hold, static_cast<long long>(trial.offset),
               static_cast<long long>(trial.mark_cycle) - static_cast<long long>(trial.cmd_cycle),
               order_name(trial.order), trial.chan, trial.completion, trial.reason, trial.state,
               trial.passed ? "" : "  FAIL");
    last_trial[chan] = static_cast<int>(trials.size()) - 1;
    tag = static_cast<uint8_t>(tag + 2);
  }

  // a start armed behind an idle STATE would dump within two epochs
  bench.run(3 * 3 * kSamplesPerDump);
  for (unsigned chan = 0; chan < channels; ++chan) check_silent(bench, trials, last_trial, chan);

  // SUMMARY
  unsigned by_order[3] = {};
  unsigned range = 0;
  unsigned time_load = 0;
  unsigned failing = 0;
  int64_t lowest = 0;
  int64_t highest = 0;
  for (const auto& trial : trials) {
    ++by_order[static_cast<int>(trial.order)];
    range += trial.completion == LAO_REJECTED && trial.reason == LAO_RSN_RANGE;
    time_load += trial.completion == LAO_FAILED && trial.reason == LAO_RSN_TIME_LOAD;
    failing += !trial.passed;
    lowest = std::min(lowest, trial.offset);
    highest = std::max(highest, trial.offset);
  }
  bench.note("%zu trials: %u load first, %u race, %u start first; %u rejected reason 3, %u failed reason 7, "
             "%u failing",
             trials.size(), by_order[0], by_order[1], by_order[2], range, time_load, failing);

  // the sweep reached both sides of the CMD write
  bench.check(lowest <= -kSweep + 2 && highest >= kSweep - 2 && by_order[0] > 0 && by_order[2] > 0,
              "offsets swept from %+lld to %+lld cycles with %u trials of the load first and %u of the start first",
              static_cast<long long>(lowest), static_cast<long long>(highest), by_order[0], by_order[2]);

  bench.axil.max_gap = max_gap;
  bench.samples.on_sample = nullptr;
  tests::drain_commands(bench, 0xEE);
  bench.samples.spacing = 0;
}
