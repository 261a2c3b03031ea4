#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <vector>

#include "lao_siggen.h"
#include "lao_test_model.h"

using tb::AcqRecord;
using tb::Bench;
using tb::Expect;

namespace {

using tests::fresh_start;
using tests::load_test_codes;
using tests::rate_for;
using tests::state_word;

using tests::dumps_of;
using tests::kTwo32;

constexpr unsigned kReasonHandoffLate = 8;
constexpr uint64_t kStartLead = 64;  // samples

// HELPERS




void attach(Bench& bench, lao::Model* model, lao::SignalGenerator* generator) {
  bench.samples.source = [generator, &bench](int8_t& i, int8_t& q) {
    if (generator) {
      const lao::IqSample sample = generator->next();
      i = sample.i;
      q = sample.q;
    } else {
      i = static_cast<int8_t>(static_cast<int>(bench.rng() % 61) - 30);
      q = static_cast<int8_t>(static_cast<int>(bench.rng() % 61) - 30);
    }
  };
  if (model) {
    bench.samples.on_sample = [model](int8_t i, int8_t q, bool mark) { model->sample(i, q, mark); };
  } else {
    bench.samples.on_sample = nullptr;
  }
}

void detach(Bench& bench) {
  bench.samples.spacing = 0;
  bench.samples.source = nullptr;
  bench.samples.on_sample = nullptr;
  bench.samples.strobe_samples.clear();
}

void run_samples(Bench& bench, uint64_t count) {
  if (bench.samples.sent >= count) return;
  const uint64_t limit = (count - bench.samples.sent) * 6 + 2000;
  bench.samples.spacing = 3;
  bench.wait_for([&] { return bench.samples.sent >= count; }, limit, "samples");
  bench.samples.spacing = 0;
  bench.run(30);
}

struct Search {
  unsigned bins = 1;
  unsigned steps = 1;
  unsigned stages = 2;
  uint32_t word() const { return ((bins - 1) << 8) | ((steps - 1) << 20) | (stages << 24); }
};

// staging registers of an aided search on the E5a pilot, mode joint after the handoff
void stage_search(Bench& bench, unsigned chan, const Search& search, uint32_t code_len, const uint8_t sec_len[4],
                  int32_t carr_freq, uint32_t code_rate, int32_t bin_step, uint32_t start_chip,
                  const uint8_t sec_phase[4], bool sec_valid) {
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_CODE_LEN, code_len);
  bench.write_ok(base + LAO_CH_SEC_LEN, LAO_SEC_LEN(sec_len[0], sec_len[1], sec_len[2], sec_len[3]));
  bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(carr_freq));
  bench.write_ok(base + LAO_CH_ST_CARR_PHASE, 0);
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, code_rate);
  bench.write_ok(base + LAO_CH_ST_ACQ_SEARCH, search.word());
  bench.write_ok(base + LAO_CH_ST_ACQ_START, start_chip);
  bench.write_ok(base + LAO_CH_ST_ACQ_BIN, static_cast<uint32_t>(bin_step));
  bench.write_ok(base + LAO_CH_ST_ACQ_TEST, 0x20);
  bench.write_ok(base + LAO_CH_ST_SEC_PHASE,
                 LAO_SEC_PHASE(sec_phase[0], sec_phase[1], sec_phase[2], sec_phase[3]));
  bench.write_ok(base + LAO_CH_ST_FLAGS, sec_valid ? LAO_ST_FLAGS_SEC_VALID : 0);
}

// Keeps every acquisition record besides the usual record checks, and calls `seen` on each.
void listen(Bench& bench, std::vector<AcqRecord>& results,
            std::function<void(const AcqRecord&)> seen = nullptr) {
  bench.sink.on_packet = [&bench, &results, seen](const std::vector<uint64_t>& words, uint64_t at) {
    const unsigned chan = LAO_HDR_CHAN(words[0]) & 31;
    const size_t before = bench.records.acq[chan].size();
    bench.records.on_packet(words, at);
    const auto& kept = bench.records.acq[chan];
    if (kept.size() > before) {
      results.push_back(kept.back());
      if (seen) seen(kept.back());
    }
  };
}

void stop_listening(Bench& bench) {
  bench.sink.on_packet = [&bench](const std::vector<uint64_t>& words, uint64_t at) {
    bench.records.on_packet(words, at);
  };
}

// RESULT TIMING AT THE PORTS
// ACQ_STATUS [0] falls when the engine writes its result, which then waits for control, and
// ACQ_COUNT counts the result from the cycle after control takes it. The two are read in turn, so
// each event lies between the address phase of the last read before it and the data of the first
// read after it. A take seen with busy still read high puts the offer between that read and the take.
struct ResultTiming {
  bool offer_seen = false;
  bool take_seen = false;
  uint64_t offer_low = 0;
  uint64_t offer_high = 0;
  uint64_t take_low = 0;
  uint64_t take_high = 0;
  uint64_t sent_by_take = 0;  // samples sent by take_high, so at least the next sample to issue then
};

ResultTiming poll_result(Bench& bench, uint32_t count_before, uint64_t limit) {
  ResultTiming timing;
  const int saved_gap = bench.axil.max_gap;
  const double saved_ready = bench.axil.ready_probability;
  bench.axil.max_gap = 0;
  bench.axil.ready_probability = 1.0;
  uint64_t busy_read = 0;
  uint64_t old_count_read = 0;
  const uint64_t until = bench.cycle + limit;
  while (bench.cycle < until && !timing.take_seen) {
    const auto status = bench.axil.post_read(LAO_ACQ_STATUS);
    const auto count = bench.axil.post_read(LAO_ACQ_COUNT);
    bench.wait_op(status);
    bench.wait_op(count);
    if (!timing.offer_seen) {
      if (status->rdata & 1) {
        busy_read = status->aw_cycle;
      } else if (busy_read != 0) {
        timing.offer_seen = true;
        timing.offer_low = busy_read;
        timing.offer_high = status->done_cycle;
      }
    }
    if (count->rdata == count_before) {
      old_count_read = count->aw_cycle;
    } else if (old_count_read != 0) {
      timing.take_seen = true;
      timing.take_low = old_count_read;
      timing.take_high = count->done_cycle - 1;
      timing.sent_by_take = bench.samples.sent;
      if (!timing.offer_seen && busy_read != 0) {
        timing.offer_seen = true;
        timing.offer_low = busy_read;
        timing.offer_high = timing.take_high;
      }
    } else {
      break;
    }
  }
  bench.axil.max_gap = saved_gap;
  bench.axil.ready_probability = saved_ready;
  bench.check(timing.offer_seen && timing.take_seen,
              "acquisition result: %s between reads that bracket it",
              timing.offer_seen ? "the take not seen" : "the offer not seen");
  return timing;
}

// LATE ACQUISITION HANDOFF
// A detection on channel 14 is handed off once with the stream running, and once with the evaluator
// held. For the held case the stream is held off, measurement records of most other channels fill the
// FIFO, and releases of idle channels are posted before the search ends until a queue is full. The
// result should then be taken only after the stream drains, well past the handoff sample less the
// start lead, so the acquire must fail as handoff late and leave the channel IDLE.

constexpr double kSampleRate = 120e6;
constexpr uint32_t kAcqCodeLen = 1022;
constexpr int32_t kBinStep = 116499;
constexpr unsigned kHandoffChan = 14;
constexpr unsigned kHeldReleases = 3;
constexpr unsigned kMaxReleases = 600;

struct HandoffSetup {
  lao::ChannelCodes codes;
  lao::SignalConfig config;
  lao::ChannelSettings settings;  // shadow settings of the start, phase from the handoff
};

HandoffSetup handoff_setup() {
  HandoffSetup setup;
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  setup.codes = lao::make_channel_codes(0x4A4D, kAcqCodeLen, sec_len);
  setup.config.sample_rate = kSampleRate;
  setup.config.doppler = -7000.0;
  setup.config.code_phase = 77.7;
  setup.config.cn0 = 70.0;
  setup.config.gain = 5.0;
  setup.config.seed = 505;
  lao::ChannelSettings& s = setup.settings;
  tests::open_loop(s);
  s.code_len = kAcqCodeLen;
  for (unsigned k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.n_int = 1;
  s.n_ext = 1;
  s.data_en = false;
  s.sec_valid = false;
  s.pull_in = 0;
  s.mode = 0;
  return setup;
}

// Shadow settings that the handoff start takes. They are written after the acquire, which leaves the
// search timing as in the other acquisition tests.
void shadow_settings(Bench& bench, unsigned chan, const lao::ChannelSettings& s) {
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_SC_RATIO, s.sc_ratio);
  bench.write_ok(base + LAO_CH_SC_LEVEL, LAO_SC_LEVEL(s.sc_outer, s.sc_inner));
  bench.write_ok(base + LAO_CH_SPACING, LAO_SPACING(s.off_fb, s.off_sb, s.off_vel));
  bench.write_ok(base + LAO_CH_INTEG, LAO_INTEG(s.n_int, s.n_ext, s.sync_en, s.data_en));
  for (unsigned n = 0; n < 8; ++n) bench.write_ok(base + LAO_CH_LOOP(n), s.loop[n]);
  bench.write_ok(base + LAO_CH_PULL_IN, s.pull_in);
}

// Stages the search, aided on the signal's true phase and Doppler, and gives the code rate.
uint32_t stage_handoff(Bench& bench, const HandoffSetup& setup, lao::SignalGenerator& generator) {
  const uint64_t at = bench.samples.sent + 100;
  const lao::NcoStart truth = generator.nco_start(at);
  Search search;
  search.bins = 3;
  const double window = 256.0 * 4 * truth.code_rate / kTwo32;
  const tests::SearchStart start = tests::centred_search(truth, window, kAcqCodeLen, setup.settings.sec_len);
  stage_search(bench, kHandoffChan, search, kAcqCodeLen, setup.settings.sec_len, truth.carr_freq,
               truth.code_rate, kBinStep, start.chip, start.sec_phase, true);
  return truth.code_rate;
}

// A fresh bench with the intake set as the handoff tests run it and the codes of the handoff
// channel loaded, into `model` too when one is given.
HandoffSetup begin_handoff(Bench& bench, lao::Model* model) {
  fresh_start(bench);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  const HandoffSetup setup = handoff_setup();
  tests::load_codes(bench, kHandoffChan, setup.codes);
  if (model != nullptr) {
    model->set_intake(0, 2, 12);
    model->load_codes(static_cast<int>(kHandoffChan), setup.codes.primary, setup.codes.secondary);
  }
  return setup;
}

struct OnTimeRun {
  uint64_t search_cycles = 0;  // from the acquire's CMD write to its record
  uint64_t offer_cycles = 0;   // from the acquire's CMD write to the result's offer, when timed
};

// The offer and the take are polled at the ports only with `time_result` set, because the polling
// adds bus traffic during the search that the late half of the handoff test was not written with.
OnTimeRun handoff_on_time(Bench& bench, bool time_result) {
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, false);
  const HandoffSetup setup = begin_handoff(bench, &model);
  lao::SignalGenerator generator(setup.config, setup.codes);

  // the model starts on the record, well before its handoff sample
  std::vector<AcqRecord> results;
  bool started = false;
  listen(bench, results, [&](const AcqRecord& record) {
    if (record.chan != kHandoffChan || !record.detected || started) return;
    lao::ChannelSettings s = setup.settings;
    s.start = record.time_at;
    s.carr_phase = 0;
    s.carr_freq = record.carr_freq;
    s.code_chip = static_cast<uint16_t>(record.chip);
    s.code_frac = record.frac;
    s.code_rate = record.code_rate;
    bench.check(model.samples_issued() < record.time_at,
                "on-time handoff: record left at sample %llu, after its handoff sample %llu",
                static_cast<unsigned long long>(model.samples_issued()),
                static_cast<unsigned long long>(record.time_at));
    model.start(static_cast<int>(kHandoffChan), s);
    started = true;
  });
  attach(bench, &model, &generator);
  bench.samples.spacing = 3;
  bench.wait_for([&] { return bench.samples.sent >= 2000; }, 20000, "samples before the command");

  stage_handoff(bench, setup, generator);
  bench.write_ok(LAO_CH_BASE(kHandoffChan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
  const uint64_t posted = bench.cycle;
  const auto acquire = bench.post_command(kHandoffChan, LAO_OP_ACQUIRE, 0xB1, Expect::done());
  bench.wait_op(acquire);
  shadow_settings(bench, kHandoffChan, setup.settings);
  ResultTiming timing;
  if (time_result) timing = poll_result(bench, 0, 600000);
  bench.wait_for([&] { return !results.empty(); }, 600000, "the acquisition record");
  OnTimeRun run;
  run.search_cycles = bench.cycle - posted;
  if (time_result) run.offer_cycles = (timing.offer_low + timing.offer_high) / 2 - acquire->accept_cycle;
  if (!results.empty()) {
    const AcqRecord& record = results.front();
    bench.note("on-time handoff: detected %u bin %u delay %u peak %u second %u, handoff sample %llu", record.detected,
               record.bin, record.delay, record.peak, record.second, static_cast<unsigned long long>(record.time_at));
  }
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "the handoff start");

  // two full dumps after the first aligned epoch
  if (!results.empty() && results.front().detected) {
    const uint64_t period =
        static_cast<uint64_t>(std::llround(kAcqCodeLen * kTwo32 / std::max<uint32_t>(results.front().code_rate, 1)));
    bench.wait_for([&] { return bench.samples.sent >= results.front().time_at + 3 * period + 100; },
                   12 * period + 20000, "dumps after the handoff");
  }
  detach(bench);
  bench.run(3000);
  stop_listening(bench);

  bench.check(results.size() == 1 && results.front().detected && results.front().tag == 0xB1,
              "on-time handoff: %zu acquisition records, detected %u", results.size(),
              results.empty() ? 0u : unsigned(results.front().detected));
  bench.check(bench.acq.compared() == 1 && bench.acq.mismatches() == 0,
              "on-time handoff: %u acquisition records compared with the model, %u mismatches",
              bench.acq.compared(), bench.acq.mismatches());
  const uint32_t last = bench.read(LAO_CH_BASE(kHandoffChan) + LAO_CH_LAST_STATUS);
  bench.check(LAO_LAST_TAG(last) == 0xB1 && LAO_LAST_OPCODE(last) == LAO_OP_ACQUIRE &&
                  LAO_LAST_COMPLETION(last) == LAO_DONE && LAO_LAST_REASON(last) == 0,
              "on-time handoff: LAST_STATUS 0x%05x, expected acquire 0xB1 done", last);
  const unsigned state = LAO_STATE_STATE(state_word(bench, kHandoffChan));
  bench.check(state == LAO_PULL_IN, "on-time handoff: channel state %u, expected PULL_IN", state);
  const auto expected = dumps_of(model.take_dumps(), kHandoffChan);
  bench.check(expected.size() >= 2, "on-time handoff: the model gave only %zu dumps", expected.size());
  const unsigned compared = tests::compare_dumps(bench, kHandoffChan, expected);
  if (time_result) {
    bench.note("on-time handoff: search took %llu cycles, result offered %llu cycles after the command and taken "
               "%llu to %llu cycles after the offer, %u dumps compared",
               static_cast<unsigned long long>(run.search_cycles), static_cast<unsigned long long>(run.offer_cycles),
               static_cast<unsigned long long>(timing.take_low - std::min(timing.take_low, timing.offer_high)),
               static_cast<unsigned long long>(timing.take_high - timing.offer_low), compared);
  } else {
    bench.note("on-time handoff: search took %llu cycles, %u dumps compared",
               static_cast<unsigned long long>(run.search_cycles), compared);
  }
  tests::drain_commands(bench, 0xEE);
  return run;
}

void handoff_late(Bench& bench, uint64_t search_cycles) {
  const HandoffSetup setup = begin_handoff(bench, nullptr);
  lao::SignalGenerator generator(setup.config, setup.codes);
  std::vector<AcqRecord> results;
  listen(bench, results);
  attach(bench, nullptr, &generator);
  const unsigned compared = bench.acq.compared();
  const unsigned mismatches = bench.acq.mismatches();
  const uint32_t drops_before = bench.read(LAO_DROP_ACQ);

  // idle channels for the releases
  std::vector<unsigned> idle;
  for (unsigned chan = bench.build.channels(); chan-- > 0 && idle.size() < kHeldReleases;) {
    if (chan != kHandoffChan) idle.push_back(chan);
  }

  // the other channels run open loop and send measurement records
  lao::ChannelSettings filler;
  tests::open_loop(filler);
  filler.code_len = 65;
  filler.sec_valid = false;
  filler.n_int = 1;
  filler.code_rate = rate_for(65, 1, 4200);
  filler.start = 600;
  for (unsigned chan = 0; chan < bench.build.channels(); ++chan) {
    if (chan == kHandoffChan || std::find(idle.begin(), idle.end(), chan) != idle.end()) continue;
    tests::write_settings(bench, chan, filler);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_MEAS);
    bench.command(chan, LAO_OP_TRACK_JOINT, 0x40, Expect::accepted());
  }
  bench.samples.spacing = 3;
  bench.wait_for([&] { return bench.samples.sent >= 2000; }, 20000, "samples before the command");

  const uint32_t code_rate = stage_handoff(bench, setup, generator);
  bench.write_ok(LAO_CH_BASE(kHandoffChan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
  const uint64_t posted = bench.cycle;
  bench.command(kHandoffChan, LAO_OP_ACQUIRE, 0xB2, Expect::failed(kReasonHandoffLate));
  shadow_settings(bench, kHandoffChan, setup.settings);
  bench.wait_for([&] { return LAO_STATE_STATE(state_word(bench, kHandoffChan)) == LAO_ACQUIRING; }, 4000,
                 "channel ACQUIRING");

  // hold the stream off until measurement records are dropped
  const uint64_t saved_stall = bench.stall_limit;
  bench.stall_limit = 100000000;
  bench.sink.ready_probability = 0.0;
  const uint64_t hold_from = bench.samples.sent;
  const uint64_t hold_samples = search_cycles / 3 + 40000;
  for (uint64_t at = hold_from + 50; at < hold_from + hold_samples; at += 1100) bench.samples.strobe_samples.insert(at);
  bench.wait_for([&] { return bench.read(LAO_DROP_MEAS) > 0; }, search_cycles / 2, "a dropped measurement record");
  bench.check((bench.read(LAO_ACQ_STATUS) & 1) != 0, "late handoff: the search ended before the FIFO filled");

  // Releases of idle channels are posted until a queue refuses one. Status records may have space
  // of their own in the FIFO, so only a refused CMD write shows that commands are held.
  unsigned posted_releases = 0;
  bool refused = false;
  while (!refused && posted_releases < kMaxReleases) {
    const unsigned chan = idle[posted_releases % idle.size()];
    const uint8_t tag = static_cast<uint8_t>(0x60 + posted_releases % 32);
    refused = bench.command(chan, LAO_OP_RELEASE, tag, Expect::done()) != 0;
    if (!refused) ++posted_releases;
  }
  bench.note("late handoff: %u releases taken before a queue was full, at sample %llu", posted_releases,
             static_cast<unsigned long long>(bench.samples.sent));
  bench.check(refused, "late handoff: %u releases taken and none refused, so no command was held",
              posted_releases);
  bench.check((bench.read(LAO_ACQ_STATUS) & 1) != 0, "late handoff: the search ended before the evaluator waited");

  // wait for the search to end
  const uint64_t search_end = posted + search_cycles / 2;
  bool searched = false;
  while (bench.cycle < posted + 3 * search_cycles + 200000) {
    bench.run(1000);
    if (bench.cycle > search_end && (bench.read(LAO_ACQ_STATUS) & 1) == 0) {
      searched = true;
      break;
    }
  }
  bench.check(searched, "late handoff: the search was still busy long after the on-time one had ended");
  const uint64_t result_sample = bench.samples.sent;
  bench.wait_for([&] { return bench.samples.sent >= result_sample + 1500; }, 20000, "samples past the result");
  const uint32_t dropped = bench.read(LAO_DROP_MEAS);
  bench.check(results.empty(), "late handoff: acquisition record sent with the stream held");

  // release the stream
  const uint64_t released_at = bench.samples.sent;
  bench.samples.strobe_samples.clear();
  bench.sink.ready_probability = 1.0;
  bench.wait_for([&] { return bench.records.pending(kHandoffChan) == 0; }, 50000, "the acquire completion");
  for (unsigned chan : idle) {
    bench.wait_for([&] { return bench.records.pending(chan) == 0; }, 50000, "the release completions");
  }
  bench.stall_limit = saved_stall;

  // a channel started by the handoff would have dumped within two code periods
  const uint64_t period = static_cast<uint64_t>(std::llround(kAcqCodeLen * kTwo32 / std::max<uint32_t>(code_rate, 1)));
  uint64_t until = bench.samples.sent;
  for (const AcqRecord& record : results) until = std::max(until, record.time_at);
  until += 2 * period + 500;
  bench.wait_for([&] { return bench.samples.sent >= until; }, 12 * period + 20000, "samples past the handoff");
  detach(bench);
  bench.run(3000);
  stop_listening(bench);

  // acquisition record sent or dropped, never both
  const uint32_t drops = bench.read(LAO_DROP_ACQ) - drops_before;
  bench.note("late handoff: stream held from sample %llu to %llu, %u measurements and %u acquisition records dropped",
             static_cast<unsigned long long>(hold_from), static_cast<unsigned long long>(released_at), dropped,
             drops);
  bench.check(dropped > 0, "late handoff: no measurement record dropped, so the FIFO never filled");
  bench.check((results.size() == 1 && drops == 0) || (results.empty() && drops == 1),
              "late handoff: %zu acquisition records seen and DROP_ACQ up by %u, expected exactly one of the two",
              results.size(), drops);
  if (results.size() == 1) {
    const AcqRecord& record = results.front();
    bench.check(record.detected && record.tag == 0xB2, "late handoff: record detected %u tag 0x%02x",
                record.detected, record.tag);
    bench.check(released_at + kStartLead > record.time_at,
                "late handoff: stream released at sample %llu, handoff at %llu is not late",
                static_cast<unsigned long long>(released_at), static_cast<unsigned long long>(record.time_at));
  }
  bench.check(bench.acq.compared() == compared + results.size() && bench.acq.mismatches() == mismatches,
              "late handoff: %u acquisition records compared with the model, %u mismatches",
              bench.acq.compared() - compared, bench.acq.mismatches() - mismatches);

  // acquire failed late, channel left idle
  const auto& status = bench.records.status[kHandoffChan];
  bench.check(status.size() == 1 && status.back().tag == 0xB2 && status.back().completion == LAO_FAILED &&
                  status.back().reason == kReasonHandoffLate,
              "late handoff: %zu status records, last completion %d reason %d, expected failed (3) reason %u",
              status.size(), status.empty() ? -1 : status.back().completion,
              status.empty() ? -1 : status.back().reason, kReasonHandoffLate);
  const uint32_t last = bench.read(LAO_CH_BASE(kHandoffChan) + LAO_CH_LAST_STATUS);
  bench.check(LAO_LAST_TAG(last) == 0xB2 && LAO_LAST_OPCODE(last) == LAO_OP_ACQUIRE &&
                  LAO_LAST_COMPLETION(last) == LAO_FAILED && LAO_LAST_REASON(last) == kReasonHandoffLate,
              "late handoff: LAST_STATUS 0x%05x, expected acquire 0xB2 failed reason %u", last, kReasonHandoffLate);
  const uint32_t state = state_word(bench, kHandoffChan);
  bench.check(LAO_STATE_STATE(state) == LAO_IDLE && !(state & LAO_STATE_IN_FLIGHT),
              "late handoff: STATE 0x%05x, expected IDLE with no command in flight", state);
  bench.check(bench.records.dumps[kHandoffChan].empty(), "late handoff: channel %u sent %zu dumps", kHandoffChan,
              bench.records.dumps[kHandoffChan].size());
  tests::drain_commands(bench, 0xEE);
}

LAO_TEST(review_handoff_late, "top-review-handoff-late") {
  const OnTimeRun run = handoff_on_time(bench, false);
  handoff_late(bench, run.search_cycles);
}

// HANDOFF BEHIND A BACKLOG OF RETUNES
// Every other channel starts on one common sample and gets a retune just after it, so that all 23
// retunes are written when the search on channel 14 offers its result. The writes begin with the
// channel after 14, so that an evaluator serving the channels in order comes to 14 last. In the
// held trial the stream is held from just after the start and measurement records fill the FIFO,
// so the status record that ends each track command waits for space and holds its channel. The
// result must still be taken, its acquisition record dropped and counted, and the handoff made on
// time.
//
// This is the case of the design review, and no trial of it can make the handoff late. That needs
// the take more than 192 samples after T_h, 576 cycles at 120 Msps. Behind 23 channels with a
// command waiting the result is taken within 17 + 14 x 23 + 11 = 350 cycles of its offer, because
// none of them has an acquisition result or pull-in failure to serve, and a status record that
// waits for space holds only its own channel. The 578 cycles of the review are
// 17 + 14 x 22 + 11 x 23, as if each start were served like a result. Every trial therefore expects
// done. An on-time run comes first and gives the time from the acquire to the offer, which places
// the retunes.

constexpr uint32_t kFillerCodeLen = 65;
constexpr unsigned kFillerEpoch = 4200;   // samples, one epoch per dump
constexpr unsigned kRetunedEpoch = 4300;
constexpr uint64_t kStartBeforeBurst = 24;  // samples from the common start to the first retune write
constexpr uint64_t kHeldStart = 3400;       // the same with the stream held and the FIFO filled
constexpr uint64_t kFillStrobes = 4;        // measurements of 23 channels overflow the FIFO
constexpr uint64_t kStrobeGap = 1060;       // samples
constexpr uint64_t kMeasLag = 64;           // samples from the handoff sample to its strobe
constexpr uint64_t kHeldAfterTake = 600;    // cycles
constexpr uint64_t kResultWaitBound = 17 + 14 * 23 + 11;  // cycles, 23 other channels waiting

lao::ChannelSettings filler_settings(unsigned chan, uint64_t start) {
  lao::ChannelSettings s;
  tests::open_loop(s);
  s.code_len = kFillerCodeLen;
  s.sec_valid = false;
  s.data_en = false;
  s.n_int = 1;
  s.n_ext = 1;
  s.pull_in = 0;
  s.start = start;
  s.carr_freq = 2345678 + 1000 * static_cast<int32_t>(chan);
  s.code_rate = rate_for(kFillerCodeLen, 1, kFillerEpoch);
  return s;
}

struct BacklogTrial {
  uint64_t burst_lead;  // cycles from the first retune write to the expected offer
  bool held;
  uint8_t tag;
};

void handoff_backlog(Bench& bench, const OnTimeRun& probe, const BacklogTrial& trial) {
  char name[48];
  std::snprintf(name, sizeof name, "backlog lead %llu%s", static_cast<unsigned long long>(trial.burst_lead),
                trial.held ? " held" : "");
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, false);
  const HandoffSetup setup = begin_handoff(bench, &model);
  lao::SignalGenerator generator(setup.config, setup.codes);
  const unsigned compared = bench.acq.compared();
  const unsigned mismatches = bench.acq.mismatches();

  // the other channels in the order of their retune writes
  const unsigned channels = bench.build.channels();
  std::vector<unsigned> others;
  for (unsigned n = 1; n < channels; ++n) others.push_back((kHandoffChan + n) % channels);
  std::map<unsigned, lao::ChannelSettings> settings;
  for (unsigned chan : others) {
    const lao::ChannelSettings s = filler_settings(chan, 0);
    const lao::ChannelCodes codes = lao::make_channel_codes(0x700 + chan, kFillerCodeLen, s.sec_len);
    tests::load_codes(bench, chan, codes);
    model.load_codes(static_cast<int>(chan), codes.primary, codes.secondary);
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
    settings[chan] = s;
  }

  // The record is written no earlier than the take, so one that leaves a full start lead ahead of
  // its handoff sample shows a take on time, and the model starts the channel on it.
  std::vector<AcqRecord> results;
  bool started = false;
  uint64_t record_sent = 0;
  listen(bench, results, [&](const AcqRecord& record) {
    if (record.chan != kHandoffChan) return;
    record_sent = model.samples_issued();
    if (!record.detected || started || record_sent + kStartLead > record.time_at) return;
    lao::ChannelSettings s = setup.settings;
    s.start = record.time_at;
    s.carr_phase = 0;
    s.carr_freq = record.carr_freq;
    s.code_chip = static_cast<uint16_t>(record.chip);
    s.code_frac = record.frac;
    s.code_rate = record.code_rate;
    model.start(static_cast<int>(kHandoffChan), s);
    bench.samples.strobe_samples.insert(record.time_at + kMeasLag);
    started = true;
  });
  attach(bench, &model, &generator);
  bench.samples.spacing = 3;
  bench.wait_for([&] { return bench.samples.sent >= 2000; }, 20000, "samples before the command");

  // The acquire, then the common start placed from the offer of the on-time search. In the held
  // trial the handoff channel records nothing, because its acquisition record will be dropped.
  stage_handoff(bench, setup, generator);
  if (!trial.held) bench.write_ok(LAO_CH_BASE(kHandoffChan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
  const auto acquire = bench.post_command(kHandoffChan, LAO_OP_ACQUIRE, trial.tag, Expect::accepted());
  bench.wait_op(acquire);
  const uint64_t offer_expected = acquire->accept_cycle + probe.offer_cycles;
  const uint64_t burst_cycle = offer_expected - trial.burst_lead;
  const uint64_t start = bench.samples.sent + (burst_cycle - bench.cycle) / 3 -
                         (trial.held ? kHeldStart : kStartBeforeBurst);
  shadow_settings(bench, kHandoffChan, setup.settings);
  for (unsigned chan : others) {
    lao::ChannelSettings& s = settings[chan];
    s.start = start;
    const uint32_t base = LAO_CH_BASE(chan);
    bench.write_ok(base + LAO_CH_ST_START_LO, static_cast<uint32_t>(start));
    bench.write_ok(base + LAO_CH_ST_START_HI, static_cast<uint32_t>(start >> 32));
    bench.command(chan, LAO_OP_TRACK_JOINT, static_cast<uint8_t>(trial.tag + 1), Expect::superseded());
    model.start(static_cast<int>(chan), s);
  }
  std::map<unsigned, lao::ChannelSettings> retuned;
  for (unsigned chan : others) {
    lao::ChannelSettings s = settings[chan];
    s.carr_freq = -s.carr_freq;
    s.code_rate = rate_for(kFillerCodeLen, 1, kRetunedEpoch);
    s.slew = 0;
    const uint32_t base = LAO_CH_BASE(chan);
    bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(s.carr_freq));
    bench.write_ok(base + LAO_CH_ST_CODE_RATE, s.code_rate);
    bench.write_ok(base + LAO_CH_ST_SLEW, 0);
    retuned[chan] = s;
  }
  bench.samples.strobe_samples.insert(start + 2 * kFillerEpoch + 1500);

  // stream held and FIFO filled with measurement records
  const uint32_t meas_drops_before = bench.read(LAO_DROP_MEAS);
  const uint64_t saved_stall = bench.stall_limit;
  if (trial.held) {
    for (uint64_t k = 0; k < kFillStrobes; ++k) bench.samples.strobe_samples.insert(start + 50 + k * kStrobeGap);
    bench.wait_for([&] { return bench.samples.sent >= start + 20; }, 6 * (start + 20 - bench.samples.sent) + 2000,
                   "the common start");
    bench.stall_limit = 100000000;
    bench.sink.ready_probability = 0.0;
  }
  if (bench.cycle >= burst_cycle) {
    bench.fatal("%s: the setup ran %llu cycles past the retune burst", name,
                static_cast<unsigned long long>(bench.cycle - burst_cycle));
  }
  bench.wait_for([&] { return bench.cycle >= burst_cycle; }, burst_cycle - bench.cycle + 10, "the retune burst");
  const uint32_t meas_drops_held = bench.read(LAO_DROP_MEAS);

  // the retunes, queued as fast as the bus takes them
  const uint64_t burst_sent = bench.samples.sent;
  const int saved_gap = bench.axil.max_gap;
  const double saved_ready = bench.axil.ready_probability;
  bench.axil.max_gap = 0;
  bench.axil.ready_probability = 1.0;
  std::map<unsigned, tb::AxilOpPtr> retunes;
  for (unsigned chan : others) {
    retunes[chan] = bench.post_command(chan, LAO_OP_RETUNE, static_cast<uint8_t>(trial.tag + 2), Expect::done());
    model.retune(static_cast<int>(chan), retuned[chan], start);
  }
  const ResultTiming timing = poll_result(bench, 0, 4 * probe.search_cycles);
  bench.axil.max_gap = saved_gap;
  bench.axil.ready_probability = saved_ready;

  // the take seen with the stream still held, then the stream released
  if (trial.held) {
    unsigned queued = 0;
    for (unsigned chan : others) queued += LAO_STATE_QUEUED(state_word(bench, chan)) != 0;
    bench.run(kHeldAfterTake);
    bench.check(meas_drops_held > meas_drops_before, "%s: the FIFO was not full when the retunes were written", name);
    bench.check(results.empty() && bench.read(LAO_DROP_ACQ) == 1,
                "%s: %zu acquisition records on a held stream and DROP_ACQ %u, expected the record dropped", name,
                results.size(), bench.read(LAO_DROP_ACQ));
    bench.note("%s: result taken on the held stream, %u channels still with a command queued after it, %u "
               "measurements dropped before the retunes", name, queued, meas_drops_held - meas_drops_before);
    bench.sink.ready_probability = 1.0;
    bench.stall_limit = saved_stall;
  } else {
    bench.wait_for([&] { return !results.empty(); }, 20000, "the acquisition record");
  }

  // The first dump starts on the first epoch after the common start and the retunes commit at its
  // end, so the run goes on to the end of the first retuned dump.
  uint64_t until = start + 2 * kFillerEpoch + kRetunedEpoch + 600;
  for (const AcqRecord& record : results) until = std::max(until, record.time_at + kMeasLag + 600);
  bench.wait_for([&] { return bench.samples.sent >= until; }, 6 * (until - bench.samples.sent) + 20000,
                 "samples past the commits");
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "every completion");
  detach(bench);
  bench.run(3000);
  stop_listening(bench);

  // the case as built
  uint64_t first_write = UINT64_MAX;
  uint64_t last_write = 0;
  for (const auto& entry : retunes) {
    first_write = std::min(first_write, entry.second->accept_cycle);
    last_write = std::max(last_write, entry.second->accept_cycle);
  }
  const uint64_t wait_low = timing.take_low > timing.offer_high ? timing.take_low - timing.offer_high : 0;
  const uint64_t wait_high = timing.take_high - timing.offer_low;
  bench.note("%s: start %llu, retunes written from cycle %llu to %llu, result offered at %llu to %llu and taken "
             "%llu to %llu cycles later",
             name, static_cast<unsigned long long>(start), static_cast<unsigned long long>(first_write),
             static_cast<unsigned long long>(last_write), static_cast<unsigned long long>(timing.offer_low),
             static_cast<unsigned long long>(timing.offer_high), static_cast<unsigned long long>(wait_low),
             static_cast<unsigned long long>(wait_high));
  bench.check(burst_sent >= start + kStartBeforeBurst && last_write < timing.offer_low,
              "%s: the retunes were not all written between the common start and the offer", name);
  bench.check(wait_low <= kResultWaitBound, "%s: the result waited at least %llu cycles, bound %llu", name,
              static_cast<unsigned long long>(wait_low), static_cast<unsigned long long>(kResultWaitBound));

  // the acquire done on its handoff sample, which lay a full start lead past the take
  const auto& status = bench.records.status[kHandoffChan];
  const bool done = status.size() == 1 && status.back().tag == trial.tag && status.back().completion == LAO_DONE;
  const uint64_t handoff = done ? status.back().time : 0;
  const int64_t lead_at_take = static_cast<int64_t>(handoff - timing.sent_by_take);
  bench.check(done, "%s: %zu status records, last completion %d reason %d, expected done", name, status.size(),
              status.empty() ? -1 : status.back().completion, status.empty() ? -1 : status.back().reason);
  bench.note("%s: handoff sample %llu, at least %lld samples ahead at the take", name,
             static_cast<unsigned long long>(handoff), static_cast<long long>(lead_at_take));
  bench.check(!done || lead_at_take >= static_cast<int64_t>(kStartLead),
              "%s: the take came within %lld samples of the handoff sample, which the ports cannot place against "
              "the start lead", name, static_cast<long long>(lead_at_take));
  const uint32_t state = state_word(bench, kHandoffChan);
  bench.check(LAO_STATE_STATE(state) == LAO_PULL_IN && LAO_STATE_MODE(state) == 0,
              "%s: STATE 0x%05x, expected PULL_IN joint", name, state);
  if (trial.held) {
    bench.check(bench.acq.compared() == compared && results.empty(),
                "%s: %zu acquisition records after the stream was released", name, results.size());
  } else {
    const bool seen = results.size() == 1 && results.front().detected && results.front().tag == trial.tag;
    bench.check(seen && bench.acq.compared() == compared + 1 && bench.acq.mismatches() == mismatches,
                "%s: %zu acquisition records, %u compared with the model, %u mismatches", name, results.size(),
                bench.acq.compared() - compared, bench.acq.mismatches() - mismatches);
    bench.check(seen && started && results.front().time_at == handoff,
                "%s: record out at sample %llu, model started %u, handoff sample %llu in the record", name,
                static_cast<unsigned long long>(record_sent), unsigned(started),
                seen ? static_cast<unsigned long long>(results.front().time_at) : 0ull);
  }

  // retunes done on the boundary the model committed them on
  std::map<unsigned, uint64_t> commits;
  for (const auto& commit : model.take_commits()) {
    if (commit.kind == lao::COMMIT_RETUNE) commits[static_cast<unsigned>(commit.chan)] = commit.time;
  }
  for (unsigned chan : others) {
    const auto& list = bench.records.status[chan];
    const bool committed = list.size() == 2 && list.back().opcode == LAO_OP_RETUNE && commits.count(chan) &&
                           list.back().time == commits[chan];
    bench.check(committed, "%s: channel %u retune completed at %llu, model commit at %llu", name, chan,
                list.empty() ? 0ull : static_cast<unsigned long long>(list.back().time),
                commits.count(chan) ? static_cast<unsigned long long>(commits[chan]) : 0ull);
  }

  // every dump and every measurement sent against the model, and the dropped ones counted
  const auto dumps = model.take_dumps();
  const auto meas = model.take_meas();
  unsigned dump_count = 0;
  unsigned meas_count = 0;
  unsigned meas_missing = 0;
  for (unsigned chan = 0; chan < channels; ++chan) {
    dump_count += tests::compare_dumps(bench, chan, dumps_of(dumps, chan));
    std::vector<lao::Meas> sent;
    const auto expected = tests::meas_of(meas, chan);
    for (const auto& latch : expected) {
      const auto& got = bench.records.meas[chan];
      const bool present = std::any_of(got.begin(), got.end(), [&](const tb::MeasRecord& record) {
        return record.time == latch.time;
      });
      if (present) {
        sent.push_back(latch);
      } else {
        ++meas_missing;
      }
    }
    meas_count += tests::compare_meas(bench, chan, sent);
    for (const auto& latch : bench.records.meas[chan]) {
      bench.check(latch.state == LAO_PULL_IN && latch.mode == 0,
                  "%s: channel %u measurement at %llu shows state %u mode %u, expected PULL_IN joint", name, chan,
                  static_cast<unsigned long long>(latch.time), latch.state, latch.mode);
    }
  }
  const uint32_t meas_drops = bench.read(LAO_DROP_MEAS) - meas_drops_before;
  bench.check(meas_missing == meas_drops && (trial.held ? meas_drops > 0 : meas_drops == 0),
              "%s: %u measurements missing from the stream, DROP_MEAS up by %u", name, meas_missing, meas_drops);
  bench.check(trial.held || !bench.records.meas[kHandoffChan].empty(),
              "%s: no measurement of the handoff start", name);
  const uint32_t dump_drops = bench.read(LAO_DROP_DUMP);
  bench.check(dump_drops == 0 && bench.read(LAO_OVERRUN_COUNT) == 0 && bench.read(LAO_LATE_CHANNELS) == 0,
              "%s: %u dumps dropped, or an overrun or late update", name, dump_drops);
  bench.note("%s: %u dumps and %u measurements compared, %u measurements dropped", name, dump_count, meas_count,
             meas_drops);
  tests::drain_commands(bench, 0xEE);
}

// The retune writes end just before the offer, or begin about one round of 14-cycle turns ahead of it.
LAO_TEST(review_handoff_retunes, "top-review-handoff-retunes") {
  const OnTimeRun run = handoff_on_time(bench, true);
  const BacklogTrial trials[] = {{140, false, 0xC0}, {330, false, 0xD0}, {140, true, 0xE0}};
  for (const BacklogTrial& trial : trials) handoff_backlog(bench, run, trial);
}

// TIME LOAD AROUND AN ACQUIRE
// Channel 14 searches the strong signal of the handoff tests. A time load well before the acquire
// changes nothing: the handoff start dumps exactly as the model started on the record. A load in the
// middle of the replay fails the acquire with reason 7, on the signal and on noise alone, while the
// record is still sent and the channel stays IDLE with nothing armed. An acquire after the failure
// hands off as usual. Each load sits halfway between the end of the capture and the result, whose
// distance the first search measures. A load after the result is taken drops the armed handoff
// start, also with reason 7.

constexpr uint64_t kLoadBefore = 0x0000000712340000ull;
constexpr uint64_t kLoadOnSignal = 0x0000000200000000ull;
constexpr uint64_t kLoadOnNoise = 0x0000000000005000ull;
constexpr uint64_t kLoadAfterTake = 0x00000003FFFF0000ull;
constexpr uint64_t kLoadClear = 600;  // samples from a load to the capture end and to the result

struct TimeLoadRun {
  explicit TimeLoadRun(Bench& bench)
      : model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, false),
        setup(handoff_setup()),
        generator(setup.config, setup.codes) {}

  lao::Model model;
  HandoffSetup setup;
  lao::SignalGenerator generator;
  std::vector<AcqRecord> results;
  bool start_model = false;  // start the model on the next detected record
  uint64_t search_span = 0;  // samples from the first capture sample to the record
};

uint64_t period_of(uint32_t code_rate) {
  return static_cast<uint64_t>(std::llround(kAcqCodeLen * kTwo32 / std::max<uint32_t>(code_rate, 1)));
}

// Sample number of a receiver time since the last load.
uint64_t ordinal_of(const lao::Model& model, uint64_t time) {
  return time - model.receiver_time() + model.samples_issued();
}

void stop_samples(Bench& bench) {
  bench.samples.spacing = 0;
  bench.run(30);
}

// Loads the time between two samples, so that the design and the model place the mark alike.
void load_time(Bench& bench, lao::Model& model, uint64_t value) {
  stop_samples(bench);
  bench.write_ok(LAO_TIME_LOAD_LO, static_cast<uint32_t>(value));
  bench.write_ok(LAO_TIME_LOAD_HI, static_cast<uint32_t>(value >> 32));
  bench.write_ok(LAO_CTRL, LAO_CTRL_TIME_LOAD);
  model.time_load(value);
  bench.samples.forced = {true};
  bench.run(30);
  const uint64_t now = tests::receiver_time(bench);
  bench.check(now == value + 1 && model.receiver_time() == value + 1,
              "time load of 0x%016llx: receiver time 0x%016llx, model 0x%016llx after one sample",
              static_cast<unsigned long long>(value), static_cast<unsigned long long>(now),
              static_cast<unsigned long long>(model.receiver_time()));
  bench.samples.spacing = 3;
}

// Acquires on the signal, expects done and compares the handoff start's dumps with the model, then
// releases the channel.
void hand_off(Bench& bench, TimeLoadRun& run, uint8_t tag) {
  const unsigned chan = kHandoffChan;
  const unsigned compared = bench.acq.compared();
  const unsigned mismatches = bench.acq.mismatches();
  const unsigned captures = bench.acq.captures_seen();
  run.results.clear();
  run.start_model = true;
  stage_handoff(bench, run.setup, run.generator);
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
  bench.command(chan, LAO_OP_ACQUIRE, tag, tests::acquire_completion(false, true, false, false));
  shadow_settings(bench, chan, run.setup.settings);
  bench.wait_for([&] { return bench.acq.captures_seen() > captures; }, 200000, "the capture");
  const uint64_t capture_at = bench.samples.sent;
  bench.wait_for([&] { return !run.results.empty(); }, 600000, "the acquisition record");
  if (!run.results.empty()) run.search_span = bench.samples.sent - capture_at;
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "the handoff start");

  // three code periods after the handoff sample
  const bool detected = !run.results.empty() && run.results.front().detected;
  if (detected) {
    const AcqRecord& record = run.results.front();
    const uint64_t period = period_of(record.code_rate);
    const uint64_t until = ordinal_of(run.model, record.time_at) + 3 * period + 100;
    bench.wait_for([&] { return bench.samples.sent >= until; }, 12 * period + 20000, "dumps after the handoff");
  }
  stop_samples(bench);
  bench.run(3000);
  run.start_model = false;

  bench.check(run.results.size() == 1 && detected && run.results.front().tag == tag,
              "acquire 0x%02x: %zu acquisition records, detected %u", tag, run.results.size(),
              unsigned(detected));
  bench.check(bench.acq.compared() == compared + 1 && bench.acq.mismatches() == mismatches,
              "acquire 0x%02x: %u acquisition records compared with the model, %u mismatches", tag,
              bench.acq.compared() - compared, bench.acq.mismatches() - mismatches);
  const uint32_t last = bench.read(LAO_CH_BASE(chan) + LAO_CH_LAST_STATUS);
  bench.check(LAO_LAST_TAG(last) == tag && LAO_LAST_OPCODE(last) == LAO_OP_ACQUIRE &&
                  LAO_LAST_COMPLETION(last) == LAO_DONE && LAO_LAST_REASON(last) == 0,
              "acquire 0x%02x: LAST_STATUS 0x%05x, expected done", tag, last);
  const unsigned state = LAO_STATE_STATE(state_word(bench, chan));
  bench.check(state == LAO_PULL_IN, "acquire 0x%02x: channel state %u, expected PULL_IN", tag, state);
  const auto expected = dumps_of(run.model.take_dumps(), chan);
  bench.check(expected.size() >= 2, "acquire 0x%02x: the model gave only %zu dumps", tag, expected.size());
  const unsigned dumps = tests::compare_dumps(bench, chan, expected);
  bench.note("acquire 0x%02x: search span %llu samples, %u dumps compared", tag,
             static_cast<unsigned long long>(run.search_span), dumps);

  bench.command(chan, LAO_OP_RELEASE, static_cast<uint8_t>(tag + 1), Expect::done());
  bench.wait_for([&] { return bench.records.all_complete(); }, 5000, "the release");
  run.model.release(static_cast<int>(chan), run.model.samples_issued());
  run.model.take_dumps();
  run.model.take_meas();
  bench.records.dumps[chan].clear();
  bench.samples.spacing = 3;
}

// Acquires on the signal or on noise and loads the time halfway through the replay.
void acquire_with_load(Bench& bench, TimeLoadRun& run, uint8_t tag, uint64_t value, bool on_signal) {
  const unsigned chan = kHandoffChan;
  const uint32_t base = LAO_CH_BASE(chan);
  uint32_t code_rate = 0;
  if (on_signal) {
    code_rate = stage_handoff(bench, run.setup, run.generator);
  } else {
    code_rate = static_cast<uint32_t>(std::llround(lao::E5_CHIP_RATE / kSampleRate * kTwo32));
    const uint8_t no_phase[4] = {};
    Search search;
    search.bins = 3;
    stage_search(bench, chan, search, kAcqCodeLen, run.setup.settings.sec_len, 0, code_rate, kBinStep, 10,
                 no_phase, false);
  }
  bench.write_ok(base + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
  bench.write_ok(LAO_IRQ_STATUS, LAO_IRQ_COMPLETION);
  const uint32_t count = bench.read(base + LAO_CH_CPL_COUNT);
  const unsigned compared = bench.acq.compared();
  const unsigned mismatches = bench.acq.mismatches();
  const unsigned loads = bench.acq.loads_in_flight();
  const unsigned captures = bench.acq.captures_seen();
  const size_t statuses = bench.records.status[chan].size();
  run.results.clear();
  bench.command(chan, LAO_OP_ACQUIRE, tag, tests::acquire_completion(false, on_signal, true, false));
  shadow_settings(bench, chan, run.setup.settings);

  // the load, clear of the capture end and of the result
  const uint64_t capture_samples = (uint64_t(kAcqCodeLen) << 32) / code_rate + 1;
  bench.check(run.search_span >= capture_samples + 2 * kLoadClear,
              "acquire 0x%02x: a search span of %llu samples leaves no room for the load", tag,
              static_cast<unsigned long long>(run.search_span));
  bench.wait_for([&] { return bench.acq.captures_seen() > captures; }, 200000, "the capture");
  const uint64_t capture_at = bench.samples.sent;
  const uint64_t load_at = capture_at + (capture_samples + run.search_span) / 2;
  bench.wait_for([&] { return bench.samples.sent >= load_at; }, 6 * run.search_span + 20000, "the middle of the replay");
  bench.check(run.results.empty() && (bench.read(LAO_ACQ_STATUS) & 1) != 0,
              "acquire 0x%02x: the search ended before the time load", tag);
  const uint64_t loaded_at = bench.samples.sent;
  load_time(bench, run.model, value);
  bench.wait_for([&] { return !run.results.empty(); }, 600000, "the acquisition record");
  const uint64_t record_at = bench.samples.sent;
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "the acquire completion");
  bench.note("acquire 0x%02x on %s: capture from sample %llu, time load at %llu, record at %llu", tag,
             on_signal ? "the signal" : "noise", static_cast<unsigned long long>(capture_at),
             static_cast<unsigned long long>(loaded_at), static_cast<unsigned long long>(record_at));
  bench.check(loaded_at >= capture_at + capture_samples + kLoadClear && record_at >= loaded_at + kLoadClear,
              "acquire 0x%02x: time load within %llu samples of the capture end or the result", tag,
              static_cast<unsigned long long>(kLoadClear));

  // past the sample a handoff would have started on, with a measurement strobe after it
  const uint32_t strobes = bench.read(LAO_MEAS_COUNT);
  bench.samples.strobe_samples.insert(record_at + 600);
  const uint64_t until = record_at + 2 * period_of(code_rate) + 800;
  bench.wait_for([&] { return bench.samples.sent >= until; }, 6 * (until - record_at) + 20000,
                 "samples past the handoff");
  stop_samples(bench);
  bench.run(3000);
  bench.samples.strobe_samples.clear();

  // record sent, compared on its search fields
  const bool detected = !run.results.empty() && run.results.front().detected;
  bench.check(run.results.size() == 1 && run.results.front().tag == tag && detected == on_signal,
              "acquire 0x%02x: %zu acquisition records, detected %u, expected one record detected %u", tag,
              run.results.size(), unsigned(detected), unsigned(on_signal));
  bench.check(bench.acq.loads_in_flight() == loads + 1 && bench.acq.compared() == compared + 1 &&
                  bench.acq.mismatches() == mismatches,
              "acquire 0x%02x: %u results after a time load, %u records compared with the model, %u mismatches",
              tag, bench.acq.loads_in_flight() - loads, bench.acq.compared() - compared,
              bench.acq.mismatches() - mismatches);

  // failed on the time load, channel IDLE and silent
  const auto& status = bench.records.status[chan];
  bench.check(status.size() == statuses + 1 && status.back().tag == tag && status.back().completion == LAO_FAILED &&
                  status.back().reason == LAO_RSN_TIME_LOAD,
              "acquire 0x%02x: %zu status records, last completion %d reason %d, expected failed (3) reason 7",
              tag, status.size() - statuses, status.empty() ? -1 : status.back().completion,
              status.empty() ? -1 : status.back().reason);
  const uint32_t last = bench.read(base + LAO_CH_LAST_STATUS);
  bench.check(LAO_LAST_TAG(last) == tag && LAO_LAST_OPCODE(last) == LAO_OP_ACQUIRE &&
                  LAO_LAST_COMPLETION(last) == LAO_FAILED && LAO_LAST_REASON(last) == LAO_RSN_TIME_LOAD,
              "acquire 0x%02x: LAST_STATUS 0x%05x, expected failed reason 7", tag, last);
  const uint32_t count_after = bench.read(base + LAO_CH_CPL_COUNT);
  bench.check(count_after == count + 1, "acquire 0x%02x: CPL_COUNT %u, expected %u", tag, count_after, count + 1);
  bench.check((bench.read(LAO_IRQ_STATUS) & LAO_IRQ_COMPLETION) != 0,
              "acquire 0x%02x: completion status bit clear", tag);
  const uint32_t state = state_word(bench, chan);
  bench.check(LAO_STATE_STATE(state) == LAO_IDLE && !(state & LAO_STATE_IN_FLIGHT) && LAO_STATE_QUEUED(state) == 0,
              "acquire 0x%02x: STATE 0x%05x, expected IDLE with nothing queued or in flight", tag, state);
  const uint32_t strobes_after = bench.read(LAO_MEAS_COUNT);
  bench.check(strobes_after == strobes + 1, "acquire 0x%02x: MEAS_COUNT %u, expected %u", tag, strobes_after,
              strobes + 1);
  bench.check(bench.records.dumps[chan].empty() && bench.records.meas[chan].empty(),
              "acquire 0x%02x: channel %u sent %zu dumps and %zu measurement records after the failure", tag, chan,
              bench.records.dumps[chan].size(), bench.records.meas[chan].size());

  // A channel left running would refuse the next acquire, so it is released to keep the later
  // steps meaningful.
  if (LAO_STATE_STATE(state) != LAO_IDLE) {
    bench.command(chan, LAO_OP_RELEASE, static_cast<uint8_t>(tag + 1), Expect::done());
    bench.wait_for([&] { return bench.records.all_complete(); }, 5000, "the release");
  }
  bench.records.dumps[chan].clear();
  bench.records.meas[chan].clear();
  run.model.take_dumps();
  run.model.take_meas();
  bench.samples.spacing = 3;
}

// Acquires on the signal and loads the time as soon as the record is out, while the handoff start
// is armed. The start is dropped as any armed start is, which the model started on the record
// must show as well.
void load_after_take(Bench& bench, TimeLoadRun& run, uint8_t tag, uint64_t value) {
  const unsigned chan = kHandoffChan;
  const uint32_t base = LAO_CH_BASE(chan);
  const uint32_t code_rate = stage_handoff(bench, run.setup, run.generator);
  bench.write_ok(base + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
  const unsigned compared = bench.acq.compared();
  const unsigned mismatches = bench.acq.mismatches();
  run.results.clear();
  run.start_model = true;
  run.model.take_commits();
  bench.command(chan, LAO_OP_ACQUIRE, tag, Expect::failed(LAO_RSN_TIME_LOAD));
  shadow_settings(bench, chan, run.setup.settings);
  bench.wait_for([&] { return !run.results.empty(); }, 600000, "the acquisition record");
  const bool detected = !run.results.empty() && run.results.front().detected;
  const uint64_t time_at = detected ? run.results.front().time_at : 0;
  const uint64_t ahead = time_at - run.model.receiver_time();
  bench.check(detected && ahead >= 2 * kStartLead && ahead <= 256,
              "acquire 0x%02x: detected %u with the handoff sample %llu samples ahead at the record", tag,
              unsigned(detected), static_cast<unsigned long long>(ahead));
  load_time(bench, run.model, value);
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "the acquire completion");
  const uint64_t until = bench.samples.sent + 2 * period_of(code_rate) + 800;
  bench.samples.strobe_samples.insert(bench.samples.sent + 600);
  const uint32_t strobes = bench.read(LAO_MEAS_COUNT);
  bench.wait_for([&] { return bench.samples.sent >= until; }, 6 * 2 * period_of(code_rate) + 20000,
                 "samples past the handoff");
  stop_samples(bench);
  bench.run(3000);
  bench.samples.strobe_samples.clear();
  run.start_model = false;

  unsigned dropped = 0;
  for (const auto& commit : run.model.take_commits()) {
    dropped += commit.chan == static_cast<int>(chan) && commit.kind == lao::COMMIT_START_FAILED;
  }
  bench.check(dropped == 1, "acquire 0x%02x: the model dropped %u handoff starts, expected 1", tag, dropped);
  bench.check(bench.acq.compared() == compared + 1 && bench.acq.mismatches() == mismatches,
              "acquire 0x%02x: %u acquisition records compared with the model, %u mismatches", tag,
              bench.acq.compared() - compared, bench.acq.mismatches() - mismatches);
  const uint32_t last = bench.read(base + LAO_CH_LAST_STATUS);
  bench.check(LAO_LAST_TAG(last) == tag && LAO_LAST_OPCODE(last) == LAO_OP_ACQUIRE &&
                  LAO_LAST_COMPLETION(last) == LAO_FAILED && LAO_LAST_REASON(last) == LAO_RSN_TIME_LOAD,
              "acquire 0x%02x: LAST_STATUS 0x%05x, expected failed reason 7", tag, last);
  const uint32_t state = state_word(bench, chan);
  bench.check(LAO_STATE_STATE(state) == LAO_IDLE && !(state & LAO_STATE_IN_FLIGHT),
              "acquire 0x%02x: STATE 0x%05x, expected IDLE with no command in flight", tag, state);
  const auto expected_dumps = dumps_of(run.model.take_dumps(), chan);
  const auto expected_meas = tests::meas_of(run.model.take_meas(), chan);
  bench.check(bench.read(LAO_MEAS_COUNT) == strobes + 1 && expected_dumps.empty() && expected_meas.empty() &&
                  bench.records.dumps[chan].empty() && bench.records.meas[chan].empty(),
              "acquire 0x%02x: channel %u sent %zu dumps and %zu measurement records, model %zu and %zu", tag, chan,
              bench.records.dumps[chan].size(), bench.records.meas[chan].size(), expected_dumps.size(),
              expected_meas.size());
  if (LAO_STATE_STATE(state) != LAO_IDLE) {
    bench.command(chan, LAO_OP_RELEASE, static_cast<uint8_t>(tag + 1), Expect::done());
    bench.wait_for([&] { return bench.records.all_complete(); }, 5000, "the release");
  }
  bench.records.dumps[chan].clear();
  bench.records.meas[chan].clear();
  bench.samples.spacing = 3;
}

LAO_TEST(review_tload_acq, "top-review-tload-acq") {
  fresh_start(bench);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  TimeLoadRun run(bench);
  run.model.set_intake(0, 2, 12);
  tests::load_codes(bench, kHandoffChan, run.setup.codes);
  run.model.load_codes(static_cast<int>(kHandoffChan), run.setup.codes.primary, run.setup.codes.secondary);

  // the model starts on a detected record, well before its handoff sample
  listen(bench, run.results, [&](const AcqRecord& record) {
    if (record.chan != kHandoffChan || !record.detected || !run.start_model) return;
    lao::ChannelSettings s = run.setup.settings;
    s.start = record.time_at;
    s.carr_freq = record.carr_freq;
    s.code_chip = static_cast<uint16_t>(record.chip);
    s.code_frac = record.frac;
    s.code_rate = record.code_rate;
    bench.check(run.model.receiver_time() < record.time_at,
                "record left at receiver time %llu, after its handoff sample %llu",
                static_cast<unsigned long long>(run.model.receiver_time()),
                static_cast<unsigned long long>(record.time_at));
    run.model.start(static_cast<int>(kHandoffChan), s);
    run.start_model = false;
  });
  attach(bench, &run.model, &run.generator);
  bench.samples.spacing = 3;
  bench.wait_for([&] { return bench.samples.sent >= 2000; }, 20000, "samples before the load");

  // load well before the acquire
  load_time(bench, run.model, kLoadBefore);
  bench.wait_for([&] { return bench.samples.sent >= 4000; }, 20000, "samples after the load");
  hand_off(bench, run, 0xC1);

  // load during a search that detects, then a fresh acquire on the channel
  acquire_with_load(bench, run, 0xC3, kLoadOnSignal, true);
  hand_off(bench, run, 0xC5);

  // load once the result is taken, with the handoff start armed
  load_after_take(bench, run, 0xC9, kLoadAfterTake);

  // load during a search on noise
  attach(bench, &run.model, nullptr);
  acquire_with_load(bench, run, 0xC7, kLoadOnNoise, false);

  detach(bench);
  stop_listening(bench);
  tests::drain_commands(bench, 0xEE);
}

// CODE WRITE AGAINST COMMAND EVALUATION
// One IDLE channel gets a start command and a code burst into its pilot code at a swept cycle offset
// between the CMD write and the burst's AW handshake. Every burst must be answered OKAY and be read
// back whole, or answered SLVERR and leave the old code whole. A track-joint start must then dump
// exactly as the model does on the code read back. An acquire on noise must give the acquisition
// record that the model computes on that code. Offsets below 0 put the burst before the command
// could be evaluated, and offsets of 32 and more after a lone command's evaluation bound. Some races
// put releases for the other channels just ahead of the CMD write, which moves the evaluation later.

constexpr unsigned kEvalChan = 1;
constexpr unsigned kEvalCode = 1;  // E5a-Q, the pilot the search reads
constexpr int kOkayBefore = 0;
constexpr int kSlverrFrom = 32;

struct EvalTrial {
  unsigned opcode;
  int target;     // cycles from posting the CMD write to posting the burst
  unsigned beats;
  int gap;        // longest gap between beats
  bool others;    // releases for the other channels go just ahead of the CMD write
};

struct EvalOutcome {
  int offset = 0;  // AW handshake less CMD acceptance, cycles
  uint8_t bresp = 0;
};

std::vector<uint64_t> read_code(Bench& bench, unsigned beats) {
  auto burst = bench.axi.post_read(LAO_CODE_ADDR(kEvalChan, kEvalCode, 0), beats, 3);
  bench.wait_burst(burst);
  bool okay = true;
  for (const auto resp : burst->rresp) okay = okay && resp == 0;
  bench.check(okay && burst->rdata.size() == beats, "code read-back answered an error");
  return burst->rdata;
}

// Posts the CMD write and the burst `target` cycles apart and returns when both are answered.
EvalOutcome race(Bench& bench, unsigned opcode, uint8_t tag, const Expect& expect, int target, bool others,
                 const std::vector<uint64_t>& data) {
  tb::AxilOpPtr op;
  tb::AxiBurstPtr burst;
  const auto post_burst = [&] {
    bench.axi.zero_gap_next = true;
    burst = bench.axi.post_write(LAO_CODE_ADDR(kEvalChan, kEvalCode, 0), data, {}, 7);
  };
  if (target < 0) {
    post_burst();
    bench.run(static_cast<uint64_t>(-target));
  }
  if (others) {
    for (unsigned chan = 0; chan < bench.build.channels(); ++chan) {
      if (chan == kEvalChan) continue;
      bench.axil.zero_gap_next = true;
      bench.post_command(chan, LAO_OP_RELEASE, tag, Expect::done());
    }
  }
  bench.axil.zero_gap_next = true;
  op = bench.post_command(kEvalChan, opcode, tag, expect);
  if (target >= 0) {
    bench.run(static_cast<uint64_t>(target));
    post_burst();
  }
  bench.wait_op(op);
  bench.wait_burst(burst);
  EvalOutcome outcome;
  outcome.offset = static_cast<int>(int64_t(burst->aw_cycle) - int64_t(op->accept_cycle));
  outcome.bresp = burst->bresp;
  bench.check(op->resp == 0, "CMD write answered %u", op->resp);
  return outcome;
}

// Checks the response and the read-back, updates `code` to what the channel holds and returns false
// on a broken rule.
bool check_burst(Bench& bench, const EvalTrial& trial, const EvalOutcome& outcome,
                 const std::vector<uint64_t>& data, std::vector<uint64_t>& code, bool& okay_seen,
                 bool& slverr_seen) {
  const char* op_name = trial.opcode == LAO_OP_ACQUIRE ? "acquire" : "track-joint";
  const std::vector<uint64_t> readback = read_code(bench, static_cast<unsigned>(code.size()));
  std::vector<uint64_t> updated = code;
  std::copy(data.begin(), data.end(), updated.begin());
  bool good = true;
  if (outcome.bresp == 0) {
    okay_seen = true;
    good = readback == updated;
    bench.check(good, "code write rule: %s, burst of %u beats at offset %d answered OKAY but the read-back "
                "is not the new code", op_name, trial.beats, outcome.offset);
    code = updated;
  } else if (outcome.bresp == 2) {
    slverr_seen = true;
    good = readback == code;
    bench.check(good, "code write rule: %s, burst of %u beats at offset %d answered SLVERR but the code "
                "changed", op_name, trial.beats, outcome.offset);
  } else {
    good = false;
    bench.check(false, "code write rule: %s, burst at offset %d answered %u", op_name, outcome.offset,
                outcome.bresp);
  }
  if (readback != code) code = readback;
  if (outcome.offset < kOkayBefore) {
    bench.check(outcome.bresp == 0, "code write rule: %s, burst of %u beats accepted %d cycles before the "
                "CMD write answered %u", op_name, trial.beats, -outcome.offset, outcome.bresp);
  }
  if (outcome.offset >= kSlverrFrom && !trial.others) {
    bench.check(outcome.bresp == 2, "code write rule: %s, burst of %u beats accepted %d cycles after the "
                "CMD write, past the evaluation bound, answered %u", op_name, trial.beats, outcome.offset,
                outcome.bresp);
  }
  return good;
}

LAO_TEST(review_code_eval, "top-review-code-eval") {
  fresh_start(bench);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  lao::Model model(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, false);
  model.set_intake(0, 2, 12);

  // codes of the longer search length, the start uses their first 256 chips
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  lao::ChannelCodes codes = lao::make_channel_codes(0xC0DE, kAcqCodeLen, sec_len);
  tests::load_codes(bench, kEvalChan, codes);
  const unsigned words = (kAcqCodeLen + 63) / 64;
  std::vector<uint64_t> code = read_code(bench, words);
  attach(bench, &model, nullptr);

  lao::ChannelSettings s;
  tests::open_loop(s);
  s.code_len = 256;
  for (unsigned k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.n_int = 1;
  s.n_ext = 1;
  s.sec_valid = true;
  s.code_rate = rate_for(256, 1, 4200);
  s.carr_freq = 1234567;
  s.code_chip = 250;

  const uint32_t rate = static_cast<uint32_t>(std::llround(lao::E5_CHIP_RATE / kSampleRate * kTwo32));
  const uint8_t no_phase[4] = {};
  Search search;

  // Dense around the evaluation, where a burst with long gaps between its beats is still open when
  // the command is taken.
  std::vector<EvalTrial> trials;
  const EvalTrial shapes[4] = {{0, 0, 1, 3, false}, {0, 0, 4, 10, true}, {0, 0, 16, 3, true}, {0, 0, 16, 10, false}};
  for (int target = -8; target <= 48;) {
    const bool dense = target >= -2 && target <= 6;
    for (unsigned n = 0; n < (dense ? 4u : 1u); ++n) {
      const EvalTrial& shape = shapes[dense ? n : (target + 8) / 4 % 4];
      trials.push_back({LAO_OP_TRACK_JOINT, target, shape.beats, shape.gap, shape.others});
    }
    target += dense || target == -4 ? (target == -4 ? 2 : 1) : 4;
  }
  for (const int target : {-8, -2, 0, 2, 4, 6, 16, 40}) {
    trials.push_back({LAO_OP_ACQUIRE, target, 16, target % 4 == 0 ? 10 : 3, target == 16});
  }

  bool okay_seen[2] = {false, false}, slverr_seen[2] = {false, false};
  int lowest = 1000, highest = -1000;
  unsigned broken = 0;
  uint8_t tag = 0;
  for (size_t index = 0; index < trials.size(); ++index) {
    const EvalTrial& trial = trials[index];
    const bool acquire = trial.opcode == LAO_OP_ACQUIRE;
    bench.axi.max_gap = trial.gap;
    std::vector<uint64_t> data(trial.beats);
    for (auto& word : data) word = bench.rng();
    ++tag;
    EvalOutcome outcome;
    if (acquire) {
      stage_search(bench, kEvalChan, search, kAcqCodeLen, sec_len, 0, rate, kBinStep, 10, no_phase, false);
      const unsigned compared = bench.acq.compared();
      const unsigned mismatches = bench.acq.mismatches();
      outcome = race(bench, LAO_OP_ACQUIRE, tag, Expect::accepted(), trial.target, trial.others, data);
      if (!check_burst(bench, trial, outcome, data, code, okay_seen[1], slverr_seen[1])) ++broken;
      bench.samples.spacing = 3;
      bench.wait_for([&] { return bench.records.pending(kEvalChan) == 0; }, 2000000, "the search");
      bench.samples.spacing = 0;
      bench.run(30);
      bench.check(bench.acq.compared() == compared + 1 && bench.acq.mismatches() == mismatches,
                  "code write rule: acquire, burst at offset %d answered %u: the acquisition record does not "
                  "match the model on the code read back", outcome.offset, outcome.bresp);
      const uint32_t state = state_word(bench, kEvalChan);
      if (LAO_STATE_STATE(state) != LAO_IDLE) bench.command(kEvalChan, LAO_OP_RELEASE, ++tag, Expect::done());
    } else {
      const uint64_t now = model.samples_issued();
      s.start = now + 100;
      tests::write_settings(bench, kEvalChan, s);
      bench.write_ok(LAO_CH_BASE(kEvalChan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
      outcome = race(bench, LAO_OP_TRACK_JOINT, tag, Expect::accepted(), trial.target, trial.others, data);
      if (!check_burst(bench, trial, outcome, data, code, okay_seen[0], slverr_seen[0])) ++broken;
      codes.primary[kEvalCode].assign(kAcqCodeLen, 0);
      for (unsigned chip = 0; chip < kAcqCodeLen; ++chip) {
        codes.primary[kEvalCode][chip] = static_cast<uint8_t>((code[chip / 64] >> (chip % 64)) & 1);
      }
      model.load_codes(static_cast<int>(kEvalChan), codes.primary, codes.secondary);
      model.start(static_cast<int>(kEvalChan), s);
      for (auto& queue : bench.records.dumps) queue.clear();
      const uint64_t dump_end = s.start + 4600;
      run_samples(bench, dump_end);
      bench.run(2000);
      model.release(static_cast<int>(kEvalChan), model.samples_issued());
      const auto expected = dumps_of(model.take_dumps(), kEvalChan);
      const unsigned errors = bench.errors();
      bench.check(!expected.empty(), "the model gave no dump");
      tests::compare_dumps(bench, kEvalChan, expected);
      if (bench.errors() != errors) {
        bench.check(false, "code write rule: track-joint, burst of %u beats at offset %d answered %u: dumps "
                    "differ from the model on the code read back", trial.beats, outcome.offset, outcome.bresp);
      }
      bench.command(kEvalChan, LAO_OP_RELEASE, ++tag, Expect::done());
      bench.wait_for([&] { return bench.records.pending(kEvalChan) == 0; }, 20000, "the release");
    }
    lowest = std::min(lowest, outcome.offset);
    highest = std::max(highest, outcome.offset);
    bench.note("%s%s, burst of %u beats, gaps up to %d, at offset %d answered %s", acquire ? "acquire" : "track-joint",
               trial.others ? " behind releases" : "", trial.beats, trial.gap, outcome.offset,
               outcome.bresp == 0 ? "OKAY" : "SLVERR");
  }
  detach(bench);
  bench.axi.max_gap = 3;

  // the sweep must straddle the evaluation
  bench.check(lowest < kOkayBefore && highest >= kSlverrFrom, "offsets %d to %d do not span the evaluation",
              lowest, highest);
  for (unsigned kind = 0; kind < 2; ++kind) {
    bench.check(okay_seen[kind] && slverr_seen[kind], "%s sweep saw OKAY %u SLVERR %u, expected both",
                kind ? "acquire" : "track-joint", okay_seen[kind], slverr_seen[kind]);
  }
  bench.note("%zu races, %u broke the code write rule", trials.size(), broken);
  tests::drain_commands(bench, 0xEE);
}

// CMD WRITE WITH PARTIAL STROBES
// A CMD write with any byte strobe clear answers SLVERR and queues nothing: no completion, no status
// record and LAST_STATUS kept. A full write afterwards completes as usual.

LAO_TEST(review_cmd_strobe, "top-review-cmd-strobe") {
  fresh_start(bench);
  const unsigned chan = 6;
  bench.command(chan, LAO_OP_RELEASE, 0x11, Expect::done());
  bench.wait_for([&] { return bench.records.all_complete(); }, 5000, "the first release");

  const uint32_t words[3] = {LAO_CMD(LAO_OP_RELEASE, 0x5A), LAO_CMD(LAO_OP_TRACK_JOINT, 0x5B),
                             LAO_CMD(LAO_OP_ACQUIRE, 0x5C)};
  unsigned tried = 0;
  for (uint8_t strb = 0; strb < 0xF; ++strb) {
    for (const uint32_t word : words) {
      const uint32_t count = bench.read(LAO_CH_BASE(chan) + LAO_CH_CPL_COUNT);
      const uint32_t last = bench.read(LAO_CH_BASE(chan) + LAO_CH_LAST_STATUS);
      const size_t records = bench.records.status[chan].size();
      const uint8_t resp = bench.write(LAO_CH_BASE(chan) + LAO_CH_CMD, word, strb);
      bench.run(400);
      const uint32_t state = state_word(bench, chan);
      const uint32_t count_after = bench.read(LAO_CH_BASE(chan) + LAO_CH_CPL_COUNT);
      const uint32_t last_after = bench.read(LAO_CH_BASE(chan) + LAO_CH_LAST_STATUS);
      bench.check(resp == 2, "CMD strobe rule: write 0x%08x with strobes 0x%x answered %u, expected SLVERR", word,
                  strb, resp);
      bench.check(count_after == count && last_after == last && bench.records.status[chan].size() == records,
                  "CMD strobe rule: write 0x%08x with strobes 0x%x gave a completion: CPL_COUNT %u to %u, "
                  "LAST_STATUS 0x%05x to 0x%05x, %zu status records",
                  word, strb, count, count_after, last, last_after, bench.records.status[chan].size() - records);
      bench.check(LAO_STATE_STATE(state) == LAO_IDLE && LAO_STATE_QUEUED(state) == 0 &&
                      !(state & LAO_STATE_IN_FLIGHT),
                  "CMD strobe rule: write 0x%08x with strobes 0x%x left STATE 0x%05x", word, strb, state);
      ++tried;
    }
  }

  // a full write afterwards
  const uint32_t count = bench.read(LAO_CH_BASE(chan) + LAO_CH_CPL_COUNT);
  bench.command(chan, LAO_OP_RELEASE, 0x22, Expect::done());
  bench.wait_for([&] { return bench.records.all_complete(); }, 5000, "the full release");
  const uint32_t last = bench.read(LAO_CH_BASE(chan) + LAO_CH_LAST_STATUS);
  bench.check(bench.read(LAO_CH_BASE(chan) + LAO_CH_CPL_COUNT) == count + 1 && LAO_LAST_TAG(last) == 0x22 &&
                  LAO_LAST_OPCODE(last) == LAO_OP_RELEASE && LAO_LAST_COMPLETION(last) == LAO_DONE,
              "CMD strobe rule: full release after the partial writes, LAST_STATUS 0x%05x", last);
  bench.note("%u partial CMD writes", tried);
  bench.records.check_all_complete();
}

}  // namespace
