#include <algorithm>
#include <functional>
#include <vector>

#include "lao_test_model.h"

using tb::AxilOpPtr;
using tb::Bench;
using tb::Expect;

namespace {

constexpr uint32_t kCodeLen = 65;
constexpr unsigned kSamplesPerDump = 4200;

enum ParamClass { LEGAL, RESERVED, RANGE };
enum Target { STATE_IDLE, STATE_ACQUIRING, STATE_PULL_IN, STATE_TRACKING };

const char* state_name(unsigned state) {
  static const char* names[] = {"IDLE", "ACQUIRING", "PULL_IN", "TRACKING"};
  return names[state & 3];
}

uint32_t rate_for_dump(uint32_t code_len, unsigned n_int, unsigned samples) {
  return static_cast<uint32_t>((uint64_t(n_int) * code_len << 32) / samples);
}

// Legal track settings on the short test code. A lockable channel declares lock on its first
// computed update (window of one update, thresholds at their maximum); otherwise the thresholds
// are zero and lock is never reached.
lao::ChannelSettings base_settings(uint64_t start, bool lockable) {
  lao::ChannelSettings s;
  s.code_len = kCodeLen;
  s.n_int = 1;
  s.n_ext = 1;
  s.sync_en = false;
  s.data_en = false;
  s.sec_valid = false;
  for (auto& word : s.loop) word = 0;
  s.loop[3] = 80u << 24;
  s.loop[4] = lockable ? 0xFFFFFFFFu : 0;
  s.loop[5] = lockable ? 0xFFFFFFFFu : 0xFFFF0000u;
  s.code_rate = rate_for_dump(kCodeLen, 1, kSamplesPerDump);
  s.carr_freq = 12345678;
  s.start = start;
  return s;
}

// Sample number of epoch k for a channel started at chip 0, fraction 0.
uint64_t epoch_sample(const lao::ChannelSettings& s, unsigned k) {
  const uint64_t span = uint64_t(k) * s.code_len << 32;
  return s.start + (span + s.code_rate - 1) / s.code_rate;
}


unsigned channel_state(Bench& bench, unsigned chan) {
  return LAO_STATE_STATE(bench.read(LAO_CH_BASE(chan) + LAO_CH_STATE));
}

bool wait_state(Bench& bench, const std::vector<unsigned>& channels, unsigned state, uint64_t limit) {
  return bench.wait_for(
      [&] {
        for (unsigned chan : channels) {
          if (channel_state(bench, chan) != state) return false;
        }
        return true;
      },
      limit, state_name(state));
}

void start_samples(Bench& bench) { bench.samples.spacing = 3; }
void stop_samples(Bench& bench) { bench.samples.spacing = 0; }

// CROSS OF COMMAND, STATE AND PARAMETER CLASS

struct Combo {
  unsigned opcode;
  ParamClass cls;
};

std::vector<Combo> all_combos() {
  std::vector<Combo> combos;
  for (unsigned opcode = 0; opcode < 16; ++opcode) {
    if (opcode >= LAO_OP_ACQUIRE && opcode <= LAO_OP_RELEASE) {
      for (ParamClass cls : {LEGAL, RESERVED, RANGE}) combos.push_back({opcode, cls});
    } else {
      combos.push_back({opcode, LEGAL});
    }
  }
  return combos;
}

// Staged values that break exactly one range check of the command in the given state.
void break_range(Bench& bench, unsigned chan, unsigned opcode, bool running, unsigned variant) {
  const uint32_t base = LAO_CH_BASE(chan);
  if (opcode == LAO_OP_RETUNE) {
    bench.write_ok(base + LAO_CH_ST_SLEW, variant % 2 ? 0x1000001u : 0x2FFFFFFu);
    return;
  }
  if (opcode == LAO_OP_ACQUIRE) {
    bench.write_ok(base + LAO_CH_CODE_LEN, variant % 2 ? 0 : 16385);
    return;
  }
  if (opcode == LAO_OP_RELEASE) {
    bench.write_ok(base + LAO_CH_ST_SLEW, 0x1000001u);
    return;
  }
  // checks shared by a start and a mode change
  switch (variant % (running ? 5 : 9)) {
    case 0: bench.write_ok(base + LAO_CH_SC_LEVEL, LAO_SC_LEVEL(5, 2)); break;
    case 1: bench.write_ok(base + LAO_CH_SPACING, LAO_SPACING(7, 64, 64)); break;
    case 2: bench.write_ok(base + LAO_CH_SPACING, LAO_SPACING(13, 129, 64)); break;
    case 3: bench.write_ok(base + LAO_CH_INTEG, LAO_INTEG(1, 0, 0, 0)); break;
    case 4: bench.write_ok(base + LAO_CH_INTEG, LAO_INTEG(255, 1, 0, 0)); break;  // dump too long
    case 5: bench.write_ok(base + LAO_CH_CODE_LEN, 0); break;
    case 6: bench.write_ok(base + LAO_CH_ST_CODE_CHIP, kCodeLen); break;
    case 7: bench.write_ok(base + LAO_CH_INTEG, LAO_INTEG(0, 1, 0, 0)); break;
    default: bench.write_ok(base + LAO_CH_ST_CODE_RATE, rate_for_dump(kCodeLen, 1, 4000)); break;
  }
}

struct Outcome {
  Expect expect;
  int state_after;  // -1 when it depends on later events
};

Outcome expected_outcome(unsigned opcode, ParamClass cls, unsigned state, bool acq_built) {
  const bool running = state == LAO_PULL_IN || state == LAO_TRACKING;
  const bool reserved = opcode < LAO_OP_ACQUIRE || opcode > LAO_OP_RELEASE || cls == RESERVED;
  const int rest = running ? static_cast<int>(state) : LAO_IDLE;
  if (reserved) return {Expect::rejected(LAO_RSN_RESERVED), rest};
  switch (opcode) {
    case LAO_OP_ACQUIRE:
      if (running) return {Expect::rejected(LAO_RSN_ILLEGAL), rest};
      if (!acq_built) return {Expect::rejected(LAO_RSN_NO_ACQ), rest};
      if (cls == RANGE) return {Expect::rejected(LAO_RSN_RANGE), rest};
      return {Expect::accepted(), LAO_ACQUIRING};
    case LAO_OP_RETUNE:
      if (!running) return {Expect::rejected(LAO_RSN_ILLEGAL), rest};
      if (cls == RANGE) return {Expect::rejected(LAO_RSN_RANGE), rest};
      return {Expect::done(), -1};
    case LAO_OP_RELEASE:
      return {Expect::done().now(), LAO_IDLE};
    default:
      if (cls == RANGE) return {Expect::rejected(LAO_RSN_RANGE), rest};
      return {Expect::accepted(), running ? -1 : LAO_PULL_IN};
  }
}

void cross_round(Bench& bench, unsigned target, const std::vector<Combo>& combos, size_t first,
                 uint8_t& tag) {
  const unsigned channels = bench.build.channels();
  const size_t count = std::min<size_t>(channels, combos.size() - first);
  std::vector<unsigned> used;
  for (unsigned chan = 0; chan < count; ++chan) used.push_back(chan);
  bench.note("cross in %s, combinations %zu to %zu", state_name(target), first, first + count - 1);

  // bring every channel to the state
  stop_samples(bench);
  const uint64_t now = tests::receiver_time(bench);
  std::vector<uint8_t> in_flight(channels, 0);
  for (unsigned chan : used) {
    const bool lockable = target == STATE_TRACKING;
    tests::write_settings(bench, chan, base_settings(now + 300, lockable));
    if (target == STATE_ACQUIRING) {
      // 64 bins, four code periods coherent, eight captures: a search that outlasts the round
      bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_ACQ_SEARCH, 0x00733F00);
      bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_ACQ_TEST, 0x30);
      in_flight[chan] = ++tag;
      bench.command(chan, LAO_OP_ACQUIRE, in_flight[chan], Expect::superseded());
    } else if (target != STATE_IDLE) {
      in_flight[chan] = ++tag;
      bench.command(chan, LAO_OP_TRACK_JOINT, in_flight[chan],
                    target == STATE_TRACKING ? Expect::done() : Expect::superseded());
    }
  }
  if (target == STATE_ACQUIRING) wait_state(bench, used, LAO_ACQUIRING, 4000);
  if (target == STATE_PULL_IN) {
    start_samples(bench);
    wait_state(bench, used, LAO_PULL_IN, 4000);
    bench.wait_for([&] { return tests::receiver_time(bench) > now + 400; }, 10000, "starts");
  }
  if (target == STATE_TRACKING) {
    start_samples(bench);
    bench.wait_for([&] { return bench.records.all_complete(); }, 200000, "lock on every channel");
    wait_state(bench, used, LAO_TRACKING, 100);
  }

  // one combination per channel
  std::vector<Outcome> outcomes;
  for (unsigned chan : used) {
    const Combo& combo = combos[first + chan];
    const unsigned state = channel_state(bench, chan);
    const bool running = state == LAO_PULL_IN || state == LAO_TRACKING;
    if (combo.cls == RANGE) break_range(bench, chan, combo.opcode, running, chan);
    if (combo.opcode == LAO_OP_RETUNE && combo.cls != RANGE) {
      bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_CARR_FREQ, 7654321);
      bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_SLEW, 0x00800000);
    }
    Outcome outcome = expected_outcome(combo.opcode, combo.cls, state, bench.build.acq);
    if (target == STATE_IDLE || target == STATE_ACQUIRING) {
      // ending an acquisition waits for the engine, so the bound does not apply
      outcome.expect.prompt = outcome.expect.prompt && target == STATE_IDLE;
    }
    if (in_flight[chan] && target != STATE_TRACKING) {
      bench.records.set_expect(chan, in_flight[chan], Expect::superseded());
    }
    uint32_t word = LAO_CMD(combo.opcode, ++tag);
    if (combo.cls == RESERVED) word |= chan % 2 ? 0x10u << (chan % 4) : 0x10000u << (chan % 16);
    bench.post_command_word(chan, word, outcome.expect);
    outcomes.push_back(outcome);
  }
  bench.wait_for([&] { return !bench.axil.busy(); }, 20000, "CMD writes");
  bench.run(2000);

  // a legal retune completes on the next boundary, so the release must wait for it
  bench.wait_for(
      [&] {
        for (unsigned chan : used) {
          const Combo& combo = combos[first + chan];
          if (combo.opcode == LAO_OP_RETUNE && combo.cls == LEGAL && bench.records.pending(chan)) {
            return false;
          }
        }
        return true;
      },
      20 * kSamplesPerDump, "retunes to commit");

  for (unsigned chan : used) {
    const int expected = outcomes[chan].state_after;
    if (expected < 0) continue;
    const unsigned state = channel_state(bench, chan);
    const Combo& combo = combos[first + chan];
    bench.check(state == static_cast<unsigned>(expected),
                "opcode %u class %d from %s left channel %u in %s, expected %s", combo.opcode,
                combo.cls, state_name(target), chan, state_name(state), state_name(expected));
  }

  // every command completes once the channels are released
  tests::drain_commands(bench, ++tag, 400000);
}

void command_cross(Bench& bench, uint8_t& tag) {
  const auto combos = all_combos();
  for (unsigned target : {STATE_IDLE, STATE_ACQUIRING, STATE_PULL_IN, STATE_TRACKING}) {
    if (target == STATE_ACQUIRING && !bench.build.acq) continue;
    for (size_t first = 0; first < combos.size(); first += bench.build.channels()) {
      cross_round(bench, target, combos, first, tag);
    }
  }
}

// START SAMPLE LIMITS

void start_limits(Bench& bench, uint8_t& tag) {
  stop_samples(bench);
  start_samples(bench);
  bench.wait_for([&] { return bench.samples.sent > 200; }, 2000, "samples");
  stop_samples(bench);
  bench.run(20);
  const uint64_t now = tests::receiver_time(bench);
  struct Case {
    uint64_t start;
    bool legal;
    const char* what;
  };
  const std::vector<Case> cases = {
      {now - 10, false, "in the past"},          {now, false, "now"},
      {now + 63, false, "one short of the lead"}, {now + 64, true, "at the lead"},
      {now + (1ull << 32), true, "at the range limit"},
      {now + (1ull << 32) + 1, false, "past the range limit"},
  };
  unsigned chan = 0;
  for (const auto& item : cases) {
    tests::write_settings(bench, chan, base_settings(item.start, false));
    bench.note("start sample %s", item.what);
    bench.command(chan, LAO_OP_TRACK_E5A, ++tag,
                  item.legal ? Expect::superseded() : Expect::rejected(LAO_RSN_RANGE));
    bench.run(200);
    const unsigned state = channel_state(bench, chan);
    bench.check(state == (item.legal ? LAO_PULL_IN : LAO_IDLE), "start %s leaves %s", item.what,
                state_name(state));
    ++chan;
  }
  bench.check(tests::receiver_time(bench) == now, "receiver time moved");
  tests::drain_commands(bench, ++tag);
}

// TIME LOAD AGAINST AN ARMED START

void time_load(Bench& bench, uint8_t& tag) {
  stop_samples(bench);
  const uint64_t now = tests::receiver_time(bench);
  const unsigned chan = 5;
  tests::write_settings(bench, chan, base_settings(now + 5000, false));
  bench.command(chan, LAO_OP_TRACK_JOINT, ++tag, Expect::failed(LAO_RSN_TIME_LOAD));
  bench.run(100);
  const uint64_t value = 0x0000000123456789ull;
  bench.write_ok(LAO_TIME_LOAD_LO, static_cast<uint32_t>(value));
  bench.write_ok(LAO_TIME_LOAD_HI, static_cast<uint32_t>(value >> 32));
  bench.write_ok(LAO_CTRL, LAO_CTRL_TIME_LOAD);
  bench.samples.forced = {false, false, true};
  bench.wait_for([&] { return bench.records.all_complete(); }, 5000, "time-load failure");
  bench.check(tests::receiver_time(bench) == value + 1, "receiver time after a load and one sample");
  bench.check(channel_state(bench, chan) == LAO_IDLE, "channel not IDLE after its start failed");
  const uint32_t last = bench.read(LAO_CH_BASE(chan) + LAO_CH_LAST_STATUS);
  bench.check(LAO_LAST_COMPLETION(last) == LAO_FAILED && LAO_LAST_REASON(last) == LAO_RSN_TIME_LOAD,
              "LAST_STATUS 0x%08x after a time load", last);
  tests::drain_commands(bench, ++tag);
}

// COMMAND STORM WITH THE STREAM HELD OFF

void storm(Bench& bench, uint8_t& tag) {
  stop_samples(bench);
  bench.sink.ready_probability = 0.0;
  bench.write_ok(LAO_STICKY, 0xF);
  bench.write_ok(LAO_IRQ_STATUS, 0x1FF);
  std::vector<AxilOpPtr> writes;
  for (unsigned n = 0; n < 200; ++n) {
    const unsigned chan = n % 4;
    writes.push_back(bench.post_command(chan, n % 3 ? 0 : 9, ++tag, Expect::rejected(LAO_RSN_RESERVED)));
  }
  bench.wait_for([&] { return !bench.axil.busy(); }, 100000, "storm CMD writes");
  unsigned refused = 0;
  for (const auto& write : writes) refused += write->resp == 2;
  bench.check(refused > 0, "no CMD write refused with the stream held off");
  bench.check((bench.read(LAO_STICKY) & LAO_STICKY_QUEUE_FULL) != 0, "queue-full sticky flag clear");
  bench.check((bench.read(LAO_IRQ_STATUS) & LAO_IRQ_QUEUE_FULL) != 0, "queue-full status bit clear");
  bench.check((bench.read(LAO_CH_BASE(0) + LAO_CH_STATE) & LAO_STATE_QUEUE_FULL) != 0,
              "channel queue-full bit clear");
  bench.note("%u of %zu CMD writes refused", refused, writes.size());

  // Once the stream runs, every accepted command completes; each rejection is bounded by the
  // stream time ahead of it, which the checker counts.
  bench.sink.ready_probability = 0.5;
  bench.wait_for([&] { return bench.records.all_complete(); }, 200000, "storm completions");
  bench.records.check_all_complete();
  bench.write_ok(LAO_CH_BASE(0) + LAO_CH_STATE, LAO_STATE_QUEUE_FULL);
  bench.check((bench.read(LAO_CH_BASE(0) + LAO_CH_STATE) & LAO_STATE_QUEUE_FULL) == 0,
              "channel queue-full bit not cleared by writing 1");
  bench.sink.ready_probability = 1.0;
}

// TRACK COMMAND DURING A CODE BURST INTO THE SAME CHANNEL

void burst_and_command(Bench& bench, uint8_t& tag) {
  stop_samples(bench);
  const unsigned chan = 9;
  const uint64_t now = tests::receiver_time(bench);
  tests::write_settings(bench, chan, base_settings(now + 2000, false));
  std::vector<uint64_t> data(256);
  for (auto& word : data) word = bench.rng();
  bench.axi.max_gap = 4;
  auto burst = bench.axi.post_write(LAO_CODE_ADDR(chan, 1, 0), data, {}, 3);
  bench.wait_for([&] { return burst->beats_sent > 4; }, 2000, "burst under way");
  bench.command(chan, LAO_OP_TRACK_JOINT, ++tag, Expect::superseded());
  bench.check(!burst->done, "burst finished before the command was written");
  const uint64_t command_cycle = bench.cycle;
  bench.wait_burst(burst);
  bench.axi.max_gap = 3;
  bench.check(burst->bresp == 0, "burst accepted before the command answered %u", burst->bresp);
  wait_state(bench, {chan}, LAO_PULL_IN, 4000);
  bench.note("burst ended %llu cycles after the CMD write",
             static_cast<unsigned long long>(burst->done_cycle - command_cycle));

  auto read = bench.axi.post_read(LAO_CODE_ADDR(chan, 1, 0), 256, 4);
  bench.wait_burst(read);
  bool same = read->rdata.size() == data.size();
  for (size_t n = 0; same && n < data.size(); ++n) same = read->rdata[n] == data[n];
  bench.check(same, "code written during the command does not read back");
  tests::drain_commands(bench, ++tag);
  tests::load_test_codes(bench, bench.build.channels());
}

// RETUNE WHILE THE CHANNEL'S DUMP WAITS IN THE LOOP QUEUE
// Every channel dumps on the same sample, so the last channel's dump queues behind the others.
// A retune armed right after that boundary commits on the next one, and the update computed from
// the old dump carries the old generation and must not touch the new settings.

void retune_in_queue(Bench& bench, uint8_t& tag) {
  stop_samples(bench);
  const unsigned channels = bench.build.channels();
  const unsigned last = channels - 1;
  const uint64_t now = tests::receiver_time(bench);
  const auto settings = base_settings(now + 300, false);
  for (unsigned chan = 0; chan < channels; ++chan) {
    tests::write_settings(bench, chan, settings);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
    bench.command(chan, LAO_OP_TRACK_JOINT, ++tag, Expect::superseded());
  }
  const int32_t new_freq = -4444444;
  bench.write_ok(LAO_CH_BASE(last) + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(new_freq));
  bench.write_ok(LAO_CH_BASE(last) + LAO_CH_ST_CODE_RATE, settings.code_rate);
  bench.write_ok(LAO_CH_BASE(last) + LAO_CH_ST_SLEW, 0);
  for (auto& queue : bench.records.dumps) queue.clear();

  // epochs 1 and 2 bound the first dump; the retune goes in just after epoch 2
  const uint64_t boundary = epoch_sample(settings, 2) - now;
  const uint64_t next = epoch_sample(settings, 3) - now;
  bench.samples.sent = 0;
  start_samples(bench);
  bench.wait_for([&] { return bench.samples.sent > boundary + 2; }, 100000, "first boundary");
  const uint8_t retune_tag = ++tag;
  bench.post_command(last, LAO_OP_RETUNE, retune_tag, Expect::done());
  bench.wait_for([&] { return bench.samples.sent > next + 3 * kSamplesPerDump; }, 200000,
                 "dumps after the retune");
  bench.run(3000);

  const auto& dumps = bench.records.dumps[last];
  bool found = false;
  for (size_t n = 0; n < dumps.size(); ++n) {
    const auto& dump = dumps[n];
    if (dump.time < now + next) {
      bench.check(dump.carr_freq == settings.carr_freq, "dump before the retune has frequency %d",
                  dump.carr_freq);
      continue;
    }
    if (!found) {
      found = true;
      bench.check(dump.time == now + next && dump.first,
                  "first dump after the retune starts at %llu (first %u), boundary %llu",
                  static_cast<unsigned long long>(dump.time), dump.first,
                  static_cast<unsigned long long>(now + next));
    }
    bench.check(dump.carr_freq == new_freq, "dump %zu after the retune has frequency %d, staged %d",
                n, dump.carr_freq, new_freq);
  }
  bench.check(found, "no dump after the retune");
  bench.check((bench.read(LAO_LATE_CHANNELS) & ((1u << channels) - 1)) == 0,
              "late update with one dump per channel");
  tests::drain_commands(bench, ++tag);
}

// COMMANDS AROUND A COMMIT BOUNDARY
// Retunes land at every cycle offset from twelve cycles before a boundary sample leaves the port
// to eleven after it, six per boundary. Each commits on that boundary or the next, completes done
// exactly once, and its first dump carries the staged frequency.

void around_boundary(Bench& bench, uint8_t& tag) {
  stop_samples(bench);
  const unsigned channels = bench.build.channels();
  const uint64_t now = tests::receiver_time(bench);
  const auto settings = base_settings(now + 300, false);
  for (unsigned chan = 0; chan < channels; ++chan) {
    tests::write_settings(bench, chan, settings);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
    bench.command(chan, LAO_OP_TRACK_JOINT, ++tag, Expect::superseded());
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_CARR_FREQ, 1000 + chan);
  }
  for (auto& queue : bench.records.dumps) queue.clear();
  bench.samples.sent = 0;
  start_samples(bench);

  const unsigned groups = 4;
  const unsigned per_group = channels / groups;
  std::vector<uint64_t> group_boundary(groups);
  for (unsigned group = 0; group < groups; ++group) {
    const uint64_t boundary = epoch_sample(settings, 2 + 2 * group) - now;
    group_boundary[group] = boundary;
    const uint64_t lead = 8;
    bench.wait_for([&] { return bench.samples.sent >= boundary - lead; }, 200000,
                   "approach to the boundary");
    // sample `boundary` leaves the port in cycle boundary_cycle
    const uint64_t boundary_cycle = bench.cycle + 3 * lead + 2;
    for (unsigned k = 0; k < per_group; ++k) {
      const int offset = -12 + 4 * static_cast<int>(k) + static_cast<int>(group);
      const uint64_t target = boundary_cycle + offset;
      if (bench.cycle < target) bench.run(target - bench.cycle);
      bench.axil.zero_gap_next = true;
      bench.post_command(group * per_group + k, LAO_OP_RETUNE, ++tag, Expect::done());
    }
    bench.wait_for([&] { return !bench.axil.busy(); }, 2000, "retune writes");
  }
  bench.wait_for([&] { return bench.samples.sent > epoch_sample(settings, 2 * groups + 2) - now; },
                 200000, "last commit");
  bench.run(3000);

  for (unsigned group = 0; group < groups; ++group) {
    const uint64_t first = now + group_boundary[group];
    const uint64_t second = epoch_sample(settings, 3 + 2 * group);
    for (unsigned k = 0; k < per_group; ++k) {
      const unsigned chan = group * per_group + k;
      const auto& dumps = bench.records.dumps[chan];
      const auto found = std::find_if(dumps.begin(), dumps.end(), [&](const tb::DumpRecord& dump) {
        return dump.carr_freq == static_cast<int32_t>(1000 + chan);
      });
      if (found == dumps.end()) {
        bench.check(false, "channel %u has no dump with its retuned frequency", chan);
        continue;
      }
      bench.check(found->first && (found->time == first || found->time == second),
                  "channel %u retune landed %d cycles from the boundary committed at %llu, "
                  "boundaries %llu and %llu",
                  chan, -12 + 4 * static_cast<int>(k) + static_cast<int>(group),
                  static_cast<unsigned long long>(found->time),
                  static_cast<unsigned long long>(first), static_cast<unsigned long long>(second));
    }
  }
  tests::drain_commands(bench, ++tag);
}

// RESET IN MID-TRACKING, THEN THE SAME TRACK COMMAND

void reset_mid_tracking(Bench& bench, uint8_t& tag) {
  stop_samples(bench);
  const unsigned chan = 4;
  auto settings = base_settings(tests::receiver_time(bench) + 300, true);
  tests::write_settings(bench, chan, settings);
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
  bench.command(chan, LAO_OP_TRACK_JOINT, 0x42, Expect::done());
  start_samples(bench);
  bench.wait_for([&] { return bench.records.all_complete(); }, 200000, "lock before reset");
  bench.run(3 * kSamplesPerDump / 2);

  stop_samples(bench);
  bench.reset(3);
  bench.run(4);
  for (auto& queue : bench.records.dumps) queue.clear();
  tests::load_test_codes(bench, bench.build.channels());
  settings.start = tests::receiver_time(bench) + 300;
  tests::write_settings(bench, chan, settings);
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
  bench.command(chan, LAO_OP_TRACK_JOINT, 0x42, Expect::done());
  start_samples(bench);
  bench.wait_for([&] { return bench.records.all_complete(); }, 200000, "lock after reset");
  const auto& dumps = bench.records.dumps[chan];
  bench.check(!dumps.empty() && dumps.front().first && dumps.front().header.gen == 1,
              "first dump after reset: first %u generation %u", dumps.empty() ? 0 : dumps.front().first,
              dumps.empty() ? 0 : dumps.front().header.gen);
  bench.check(channel_state(bench, chan) == LAO_TRACKING, "channel not TRACKING after reset and restart");
  tests::drain_commands(bench, ++tag);
}

}  // namespace

LAO_TEST(top_commands, "top-commands") {
  bench.reset(4);
  bench.run(4);
  tests::check_build(bench);
  tests::load_test_codes(bench, bench.build.channels());
  uint8_t tag = 0;

  command_cross(bench, tag);
  start_limits(bench, tag);
  time_load(bench, tag);
  storm(bench, tag);
  burst_and_command(bench, tag);
  retune_in_queue(bench, tag);
  around_boundary(bench, tag);
  reset_mid_tracking(bench, tag);
  stop_samples(bench);
}
