#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "lao_siggen.h"
#include "lao_test_model.h"

using tb::Bench;
using tb::Expect;

namespace {

using tests::fresh_start;
using tests::load_test_codes;
using tests::rate_for;
using tests::state_word;

constexpr double kTwo32 = 4294967296.0;

// HELPERS




uint64_t epoch_sample(const lao::ChannelSettings& s, uint64_t k) {
  const uint64_t span = k * s.code_len << 32;
  return s.start + (span + s.code_rate - 1) / s.code_rate;
}

using tb::AcqRecord;

// Keeps every acquisition record besides the usual record checks.
void listen(Bench& bench, std::vector<AcqRecord>& results) {
  bench.sink.on_packet = [&bench, &results](const std::vector<uint64_t>& words, uint64_t at) {
    const size_t before = bench.records.acq[LAO_HDR_CHAN(words[0]) & 31].size();
    bench.records.on_packet(words, at);
    const auto& kept = bench.records.acq[LAO_HDR_CHAN(words[0]) & 31];
    if (kept.size() > before) results.push_back(kept.back());
  };
}

void stop_listening(Bench& bench) {
  bench.sink.on_packet = [&bench](const std::vector<uint64_t>& words,
                                  uint64_t at) { bench.records.on_packet(words, at); };
}

struct Search {
  unsigned blocks = 1;
  unsigned bins = 1;
  unsigned coherent = 1;
  unsigned steps = 1;
  unsigned stages = 2;
  unsigned sideband = 0;
  unsigned mode = 0;
  uint32_t word() const {
    return (blocks - 1) | ((bins - 1) << 8) | ((coherent - 1) << 16) | ((steps - 1) << 20) | (stages << 24) |
           (sideband << 26) | (mode << 28);
  }
};

// staging registers of an aided search
void stage_search(Bench& bench, unsigned chan, const Search& search, uint32_t code_len,
                  const uint8_t sec_len[4],
                  int32_t carr_freq, uint32_t code_rate, int32_t bin_step, uint32_t start_chip,
                  const uint8_t sec_phase[4], bool sec_valid) {
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_CODE_LEN, code_len);
  bench.write_ok(base + LAO_CH_SEC_LEN, LAO_SEC_LEN(sec_len[0], sec_len[1], sec_len[2], sec_len[3]));
  bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(carr_freq));
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, code_rate);
  bench.write_ok(base + LAO_CH_ST_ACQ_SEARCH, search.word());
  bench.write_ok(base + LAO_CH_ST_ACQ_START, start_chip);
  bench.write_ok(base + LAO_CH_ST_ACQ_BIN, static_cast<uint32_t>(bin_step));
  bench.write_ok(base + LAO_CH_ST_ACQ_TEST, 0x20);
  bench.write_ok(base + LAO_CH_ST_SEC_PHASE, LAO_SEC_PHASE(sec_phase[0], sec_phase[1], sec_phase[2],
                                                           sec_phase[3]));
  bench.write_ok(base + LAO_CH_ST_FLAGS, sec_valid ? LAO_ST_FLAGS_SEC_VALID : 0);
}

// Aiding for a signal `offset_bins` bins above the aided values: chip phase of delay 0 and the
// secondary indices at the expected first capture.
struct Aiding {
  int32_t carr_freq;
  uint32_t code_rate;
  tests::SearchStart start;
};

int32_t rate_step_of(int32_t bin_step) { return static_cast<int32_t>((int64_t(bin_step) * 144010) >> 24); }

Aiding aid(const lao::SignalGenerator& generator, uint64_t capture, const uint8_t sec_len[4],
           int32_t bin_step,
           int offset_bins, double window_chips) {
  const lao::NcoStart truth = generator.nco_start(capture);
  Aiding aiding;
  aiding.carr_freq = truth.carr_freq - offset_bins * bin_step;
  const int64_t rate_offset = offset_bins * int64_t(rate_step_of(bin_step));
  aiding.code_rate = static_cast<uint32_t>(int64_t(truth.code_rate) - rate_offset);
  aiding.start = tests::centred_search(truth, window_chips, generator.code_len(), sec_len);
  return aiding;
}

double code_error(const lao::SignalGenerator& generator, uint64_t sample, uint16_t chip, uint32_t frac) {
  const lao::Truth truth = generator.truth(sample);
  const double length = generator.code_len();
  double error = chip + frac / kTwo32 - (truth.chip + truth.chip_fraction);
  if (error > length / 2.0) error -= length;
  if (error < -length / 2.0) error += length;
  return error;
}

void feed(Bench& bench, lao::SignalGenerator* generator) {
  bench.samples.source = [generator](int8_t& i, int8_t& q) {
    if (!generator) return;
    const lao::IqSample sample = generator->next();
    i = sample.i;
    q = sample.q;
  };
  bench.samples.spacing = 3;
}

void stop_feed(Bench& bench) {
  bench.samples.spacing = 0;
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(30);
}

constexpr double kSampleRate = 120e6;
constexpr uint32_t kCodeLen = 1022;
constexpr int32_t kBinStep = 116499;  // about 3.26 kHz at 120 Msps, a code-rate step of 999

// AIDED SEARCH ON A GENERATED SIGNAL
// The code length must be even: the generator restarts the subcarrier with every code period, so
// with an odd length the sideband seen by the acquisition mixer jumps by half a cycle at each epoch.

struct SearchRun {
  double sample_rate;
  uint32_t code_len;
  Search search;
  int offset_bins;  // signal bin above the aided one
  double cn0;
  uint64_t seed;
  unsigned chan;
  uint8_t tag;
};

struct SearchOutcome {
  bool seen = false;
  AcqRecord record;
  double drift = 0.0;  // chips the signal ran from the aided rate between command and result
  double error = 0.0;  // handoff phase against the signal, chips
};

// HANDOFF INTO THE CHANNEL
// A measurement strobe shortly after the handoff sample latches the started channel before its
// first dump, so the latch must hold the model's handoff phase run on at the handoff rate, and a
// carrier run on from phase 0 at the handoff sample. The search stages a carrier phase, which the
// handoff must not take.

constexpr uint64_t kMeasLag = 64;  // samples after the handoff sample

void measure_after_handoff(Bench& bench, unsigned chan, const AcqRecord& record) {
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_MEAS);
  bench.samples.strobe_samples.insert(record.time_at + kMeasLag);
}

void check_handoff(Bench& bench, unsigned chan, uint8_t tag) {
  const tb::AcqHandoff* handoff = nullptr;
  for (const auto& entry : bench.acq.handoffs()) {
    if (entry.chan == chan && entry.tag == tag) handoff = &entry;
  }
  bench.check(handoff != nullptr, "channel %u tag 0x%02x: no handoff from the model", chan, tag);
  if (!handoff) return;
  const uint64_t at = handoff->time_at + kMeasLag;
  const tb::MeasRecord* latch = nullptr;
  for (const auto& record : bench.records.meas[chan]) {
    if (record.time == at) latch = &record;
  }
  bench.check(latch != nullptr, "channel %u: no measurement record at sample %llu after the handoff", chan,
              static_cast<unsigned long long>(at));
  if (!latch) return;
  uint32_t chip = 0, frac = 0, epochs = 0;
  tb::AcqScoreboard::handoff_phase(*handoff, at, chip, frac, epochs);
  const uint64_t carrier = uint64_t(int64_t(handoff->carr_freq)) * (at - handoff->time_at);
  bench.check(latch->carr_phase == static_cast<uint32_t>(carrier) &&
                  latch->carr_cycles == static_cast<uint32_t>(carrier >> 32),
              "channel %u after the handoff: carrier cycles %d phase 0x%08x, expected %d 0x%08x", chan,
              static_cast<int32_t>(latch->carr_cycles), latch->carr_phase, static_cast<int32_t>(carrier >> 32),
              static_cast<uint32_t>(carrier));
  bench.check(latch->chip == chip && latch->frac == frac && latch->epochs == epochs &&
                  latch->carr_freq == handoff->carr_freq && latch->code_rate == handoff->code_rate,
              "channel %u after the handoff: chip %u/%u frac %u/%u epochs %u/%u freq %d/%d rate %u/%u "
              "(record/model)",
              chan, latch->chip, chip, latch->frac, frac, latch->epochs, epochs, latch->carr_freq,
              handoff->carr_freq, latch->code_rate, handoff->code_rate);
}

SearchOutcome run_search(Bench& bench, const SearchRun& run) {
  fresh_start(bench);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  std::vector<AcqRecord> results;
  listen(bench, results);

  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(run.seed, run.code_len, sec_len);
  lao::SignalConfig config;
  config.sample_rate = run.sample_rate;
  config.doppler = 41000.0;
  config.code_phase = 612.4;
  config.cn0 = run.cn0;
  config.gain = 5.0;
  config.seed = run.seed;
  lao::SignalGenerator generator(config, codes);
  tests::load_codes(bench, run.chan, codes);
  feed(bench, &generator);
  bench.wait_for([&] { return bench.samples.sent >= 3000; }, 20000, "samples before the command");

  const uint64_t command_time = bench.samples.sent;
  const double rate_chips = generator.nco_start(command_time).code_rate / kTwo32;
  const double window = 256.0 * run.search.blocks * (1 << run.search.stages) * rate_chips;
  const Aiding aiding = aid(generator, command_time + 100, sec_len, kBinStep, run.offset_bins, window);
  stage_search(bench, run.chan, run.search, run.code_len, sec_len, aiding.carr_freq, aiding.code_rate,
               kBinStep,
               aiding.start.chip, aiding.start.sec_phase, true);
  bench.write_ok(LAO_CH_BASE(run.chan) + LAO_CH_ST_CARR_PHASE, 0x9E3779B9u ^ (uint32_t(run.tag) << 24));
  bench.write_ok(LAO_CH_BASE(run.chan) + LAO_CH_REC_EN, 0);
  const unsigned compared = bench.acq.compared();
  bench.command(run.chan, LAO_OP_ACQUIRE, run.tag, Expect::done());

  SearchOutcome outcome;
  bench.wait_for([&] { return !results.empty(); }, 30000000, "the acquisition record");
  const uint64_t result_time = bench.samples.sent;
  if (!results.empty() && results.front().detected) measure_after_handoff(bench, run.chan, results.front());
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "the handoff start");
  if (!results.empty() && results.front().detected) {
    const uint64_t latched = results.front().time_at + kMeasLag + 8;
    bench.wait_for([&] { return bench.samples.sent >= latched; }, 10000, "the measurement after the handoff");
    bench.run(2000);
  }
  stop_feed(bench);
  stop_listening(bench);

  bench.check(results.size() == 1, "%zu acquisition records", results.size());
  bench.check(bench.acq.compared() == compared + 1 && bench.acq.mismatches() == 0,
              "%u acquisition records compared with the model, %u mismatches", bench.acq.compared() - compared,
              bench.acq.mismatches());
  bench.check(bench.acq.receiver_time() == bench.samples.sent, "scoreboard at sample %llu, %llu sent",
              static_cast<unsigned long long>(bench.acq.receiver_time()),
              static_cast<unsigned long long>(bench.samples.sent));
  if (results.empty()) return outcome;
  outcome.seen = true;
  outcome.record = results.front();
  const AcqRecord& record = outcome.record;
  const unsigned half = run.search.bins / 2;
  const int32_t rate_step = rate_step_of(kBinStep);
  outcome.drift = double(result_time - command_time) * run.offset_bins * rate_step / kTwo32;
  bench.note("detected %u bin %u delay %u peak %u second %u", record.detected, record.bin, record.delay,
             record.peak, record.second);
  bench.check(record.detected && !record.range_error && record.tag == run.tag,
              "record detected %u range %u tag 0x%02x", record.detected, record.range_error, record.tag);
  if (!record.detected) return outcome;

  // against the generator: the signal's bin, half a bin in Doppler, half a delay step in phase
  bench.check(record.bin == half + run.offset_bins, "peak in bin %u, signal in bin %u", record.bin,
              half + run.offset_bins);
  const lao::NcoStart truth = generator.nco_start(record.time_at);
  const double doppler_error = double(record.carr_freq) - double(truth.carr_freq);
  bench.check(std::fabs(doppler_error) <= std::fabs(double(kBinStep)) / 2.0,
              "handoff carrier word %d, signal %d", record.carr_freq, truth.carr_freq);
  outcome.error = code_error(generator, record.time_at, record.chip, record.frac);
  const double step_chips = double(record.code_rate) * (1 << run.search.stages) / kTwo32;
  bench.note("handoff at %llu off the signal by %+.3f chip, %+.0f Hz (delay step %.3f chip)",
             static_cast<unsigned long long>(record.time_at), outcome.error,
             doppler_error / kTwo32 * run.sample_rate, step_chips);
  bench.check(std::fabs(outcome.error) <= step_chips / 2.0 + 0.1, "handoff phase %+.3f chip off the signal",
              outcome.error);
  check_handoff(bench, run.chan, run.tag);
  bench.check(LAO_STATE_STATE(state_word(bench, run.chan)) == LAO_PULL_IN,
              "channel not running after the handoff");
  tests::drain_commands(bench, 0xEE);
  return outcome;
}

// CODE DRIFT AND GROUP DELAY
// A search of eight noncoherent steps with two halfband stages at 120 Msps, for a signal 4, 20 or 30
// bins above the aided Doppler. Between the first capture and the handoff the signal's code runs
// away from the aided rate (several chips at 20 bins), and the two stages delay the decimated
// samples by 6 input samples (about half a chip). The peak must sit in the signal's bin, and the
// handoff phase must hold on its sample to within half a decimated sample. The 20-bin case runs 64
// bins on the default build. The 4 and 30 bin cases run on one engine with the fewest bins that
// reach them (9 and 61), and the 4-bin case drifts less than a fifth of a chip.

void drift_search(Bench& bench, unsigned bins, int offset_bins, double least_drift, uint64_t seed,
                  unsigned chan, uint8_t tag) {
  SearchRun run{120e6, 1022, Search(), offset_bins, 65.0, seed, chan, tag};
  run.search.bins = bins;
  run.search.steps = 8;
  run.search.stages = 2;
  const SearchOutcome outcome = run_search(bench, run);
  bench.note("code drift over the search %.2f chips", outcome.drift);
  bench.check(outcome.seen && outcome.drift > least_drift, "the signal drifted only %.2f chips during the search",
              outcome.drift);
}

LAO_TEST(review_drift, "top-review-drift") { drift_search(bench, 64, 20, 2.0, 0xD81F, 9, 0xA1); }

LAO_TEST(review_drift_4, "top-review-drift-4") { drift_search(bench, 9, 4, 0.05, 0xD804, 1, 0xA4); }

LAO_TEST(review_drift_30, "top-review-drift-30") { drift_search(bench, 61, 30, 3.0, 0xD830, 2, 0xAE); }

// SNAPSHOT CAPACITY
// Four code periods of the 10,230-chip code coherent: 163,680 samples at 40 Msps without a stage,
// which fills the ten snapshot RAMs, and 120,000 decimated samples at 120 Msps with two stages.

LAO_TEST(review_rates, "top-review-rates") {
  SearchRun full{40e6, 10230, Search(), 0, 55.0, 0x5A40, 2, 0xC1};
  full.search.coherent = 4;
  full.search.stages = 0;
  run_search(bench, full);
  SearchRun fast{120e6, 10230, Search(), 0, 55.0, 0x5A78, 20, 0xC2};
  fast.search.coherent = 4;
  fast.search.stages = 2;
  run_search(bench, fast);
}

// SAMPLE RATES AT THE STAGE LIMITS
// 4 ms coherent on the 10,230-chip code at the lowest rate and on either side of the one-stage
// range (40.96 to 81.92 Msps), with three bins and the signal one bin off the aided Doppler. At
// 80 Msps one stage leaves 160,000 decimated samples, just inside the snapshot.

void rate_search(Bench& bench, double sample_rate, unsigned stages, int offset_bins, uint64_t seed,
                 unsigned chan, uint8_t tag) {
  SearchRun run{sample_rate, 10230, Search(), offset_bins, 55.0, seed, chan, tag};
  run.search.coherent = 4;
  run.search.bins = 3;
  run.search.stages = stages;
  run.search.steps = 1;
  run_search(bench, run);
}

LAO_TEST(review_rates_20, "top-review-rates-20") { rate_search(bench, 20e6, 0, 1, 0x5A14, 0, 0xC3); }

LAO_TEST(review_rates_41, "top-review-rates-41") { rate_search(bench, 41e6, 1, -1, 0x5A29, 1, 0xC4); }

LAO_TEST(review_rates_80, "top-review-rates-80") { rate_search(bench, 80e6, 1, 1, 0x5A50, 2, 0xC5); }

LAO_TEST(review_rates_82, "top-review-rates-82") { rate_search(bench, 82e6, 2, -1, 0x5A52, 0, 0xC6); }

// RELEASE JUST AFTER A HANDOFF START
// The release is written as soon as the acquisition record leaves, so it is evaluated while the
// handoff start is armed and before its start sample. The acquire is superseded, and the channel
// must never run: no dump and no measurement record from it afterwards.

LAO_TEST(review_handoff_release, "top-review-handoff-release") {
  fresh_start(bench);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  std::vector<AcqRecord> results;
  listen(bench, results);

  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0x4A4D, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = -7000.0;
  config.code_phase = 77.7;
  config.cn0 = 60.0;
  config.gain = 5.0;
  config.seed = 505;
  lao::SignalGenerator generator(config, codes);

  const unsigned chan = 14;
  tests::load_codes(bench, chan, codes);
  feed(bench, &generator);
  bench.wait_for([&] { return bench.samples.sent >= 2000; }, 20000, "samples before the command");

  Search search;
  search.bins = 3;
  search.steps = 1;
  const uint64_t command_time = bench.samples.sent;
  const double window = 256.0 * 4 * generator.nco_start(command_time).code_rate / kTwo32;
  const Aiding aiding = aid(generator, command_time + 100, sec_len, kBinStep, 0, window);
  stage_search(bench, chan, search, kCodeLen, sec_len, aiding.carr_freq, aiding.code_rate, kBinStep,
               aiding.start.chip, aiding.start.sec_phase, true);
  bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
  bench.command(chan, LAO_OP_ACQUIRE, 0xB1, Expect::superseded());

  bench.wait_for([&] { return !results.empty(); }, 400000, "the acquisition record");
  bench.axil.zero_gap_next = true;
  bench.post_command(chan, LAO_OP_RELEASE, 0xB2, Expect::done());
  bench.wait_for([&] { return bench.records.all_complete(); }, 5000, "the release");
  const uint64_t released_at = bench.samples.sent;
  bench.check(!results.empty() && results.front().detected, "no detection to hand off");
  if (results.empty() || !results.front().detected) {
    stop_feed(bench);
    stop_listening(bench);
    return;
  }
  const AcqRecord& record = results.front();
  bench.note("record at cycle %llu, handoff sample %llu, release completed at sample %llu",
             static_cast<unsigned long long>(record.cycle), static_cast<unsigned long long>(record.time_at),
             static_cast<unsigned long long>(released_at));
  bench.check(released_at < record.time_at, "release completed after the handoff sample");

  // strobes after the handoff sample, then three code periods
  const uint64_t period = static_cast<uint64_t>(std::llround(kCodeLen * kTwo32 / record.code_rate));
  bench.samples.strobe_samples.insert(record.time_at + 10);
  bench.samples.strobe_samples.insert(record.time_at + 2 * period);
  bench.wait_for([&] { return bench.samples.sent >= record.time_at + 3 * period; }, 9 * period + 10000,
                 "samples past the handoff");
  stop_feed(bench);
  bench.run(3000);
  bench.check(bench.read(LAO_MEAS_COUNT) == 2, "MEAS_COUNT %u, 2 strobes", bench.read(LAO_MEAS_COUNT));
  bench.check(bench.records.dumps[chan].empty() && bench.records.meas[chan].empty(),
              "released channel sent %zu dumps and %zu measurements", bench.records.dumps[chan].size(),
              bench.records.meas[chan].size());
  bench.check(LAO_STATE_STATE(state_word(bench, chan)) == LAO_IDLE, "channel not IDLE");
  bench.check(bench.acq.compared() == 1 && bench.acq.mismatches() == 0,
              "%u acquisition records compared with the model, %u mismatches", bench.acq.compared(),
              bench.acq.mismatches());
  stop_listening(bench);
  tests::drain_commands(bench, 0xEE);
}

// ACQUIRE ENDED BY A RELEASE
// A long search is released in the middle of its replay. The engine must free the channel's code
// memory and the queue: the release completes within a short bound, a code burst into the channel
// is accepted at once, and a short search on another channel runs to its result. A queued request
// is dropped by its release, and a second acquire on a searching channel replaces the first.

LAO_TEST(review_acq_cancel, "top-review-acq-cancel") {
  fresh_start(bench);
  std::vector<AcqRecord> results;
  listen(bench, results);
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const uint8_t no_phase[4] = {};
  for (unsigned chan : {3u, 5u, 6u}) {
    tests::load_codes(bench, chan, lao::make_channel_codes(0xCA0 + chan, kCodeLen, sec_len));
  }
  feed(bench, nullptr);

  const uint32_t rate = static_cast<uint32_t>(std::llround(lao::E5_CHIP_RATE / kSampleRate * kTwo32));
  Search longer;
  longer.bins = 64;
  longer.steps = 8;
  Search shorter;
  shorter.bins = 1;
  for (unsigned chan : {3u, 6u}) stage_search(bench, chan, longer, kCodeLen, sec_len, 0, rate, kBinStep, 10,
                                              no_phase, false);
  stage_search(bench, 5, shorter, kCodeLen, sec_len, 0, rate, kBinStep, 10, no_phase, false);
  const auto acq_status = [&] { return bench.read(LAO_ACQ_STATUS); };

  // release in the middle of the replay
  bench.command(3, LAO_OP_ACQUIRE, 0x31, Expect::superseded());
  bench.wait_for([&] { return LAO_STATE_STATE(state_word(bench,
                                                         3)) == LAO_ACQUIRING && (acq_status() & 1); }, 4000,
                 "search under way");
  bench.run(60000);
  bench.check(acq_status() & 1, "search finished before the release");
  bench.command(3, LAO_OP_RELEASE, 0x32, Expect::done());
  const uint64_t posted = bench.cycle;
  bench.wait_for([&] { return bench.records.all_complete(); }, 2000, "the release");
  bench.note("release of a searching channel completed %llu cycles after its CMD write",
             static_cast<unsigned long long>(bench.cycle - posted));
  bench.check(bench.cycle - posted < 200, "release took %llu cycles",
              static_cast<unsigned long long>(bench.cycle - posted));
  bench.check(LAO_STATE_STATE(state_word(bench, 3)) == LAO_IDLE, "channel 3 not IDLE after the release");
  bench.run(20);
  bench.check(acq_status() == 0, "ACQ_STATUS 0x%08x with nothing to search", acq_status());

  std::vector<uint64_t> words(64);
  for (auto& word : words) word = bench.rng();
  auto burst = bench.axi.post_write(LAO_CODE_ADDR(3, 1, 0), words, {}, 5);
  bench.wait_burst(burst);
  bench.check(burst->bresp == 0, "code burst into the released channel answered %u", burst->bresp);

  // a short search on another channel must run to its result
  bench.command(5, LAO_OP_ACQUIRE, 0x51, Expect::accepted());
  bench.wait_for([&] { return results.size() == 1; }, 200000, "the short search");
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "the short search completion");
  bench.check(results.size() == 1 && results.front().chan == 5 && results.front().tag == 0x51,
              "short search answered %zu records", results.size());
  tests::drain_commands(bench, 0x5F);

  // a queued request dropped by its release
  bench.command(6, LAO_OP_ACQUIRE, 0x61, Expect::superseded());
  bench.wait_for([&] { return (acq_status() & 1) != 0; }, 4000, "channel 6 searching");
  bench.command(5, LAO_OP_ACQUIRE, 0x52, Expect::superseded());
  bench.run(200);
  bench.check(((acq_status() >> 16) & 0x1F) == 2, "ACQ_STATUS 0x%08x with two requests", acq_status());
  bench.command(5, LAO_OP_RELEASE, 0x53, Expect::done());
  bench.wait_for([&] { return bench.records.pending(5) == 0; }, 2000, "release of the queued request");
  bench.run(20);
  bench.check(((acq_status() >> 16) & 0x1F) == 1 && (acq_status() & 1),
              "ACQ_STATUS 0x%08x after dropping the queued request", acq_status());

  // a second acquire on the searching channel replaces the first
  bench.command(6, LAO_OP_ACQUIRE, 0x62, Expect::superseded());
  bench.wait_for([&] { return bench.records.pending(6) == 1; }, 2000, "the first acquire to end");
  bench.run(200);
  const unsigned state = LAO_STATE_STATE(state_word(bench, 6));
  bench.check(state == LAO_ACQUIRING && ((acq_status() >> 16) & 0x1F) == 1,
              "after a second acquire: state %u, ACQ_STATUS 0x%08x", state, acq_status());
  tests::drain_commands(bench, 0x6F);
  bench.run(20);
  bench.check(acq_status() == 0 && results.size() == 1, "ACQ_STATUS 0x%08x and %zu records at the end",
              acq_status(), results.size());
  bench.check(bench.acq.compared() == 1 && bench.acq.mismatches() == 0,
              "%u acquisition records compared with the model, %u mismatches", bench.acq.compared(),
              bench.acq.mismatches());
  stop_feed(bench);
  stop_listening(bench);
}

// A COMMAND MEETING A PENDING COMMIT
// Each channel gets a retune, then straight after it a second retune that ends the first. The pair
// lands at a different cycle before one of four boundaries on every channel, so the end of the
// first retune meets its commit from well before to just after. The first retune completes done
// exactly when a dump of its generation carries its frequency, and superseded otherwise.

LAO_TEST(review_cancel, "top-review-cancel") {
  fresh_start(bench);
  const unsigned channels = bench.build.channels();
  load_test_codes(bench, channels);

  lao::ChannelSettings s;
  tests::open_loop(s);
  s.code_len = 65;
  s.sec_valid = false;
  s.code_rate = rate_for(65, 1, 4200);
  s.carr_freq = 5555;
  s.start = 300;
  for (unsigned chan = 0; chan < channels; ++chan) {
    tests::write_settings(bench, chan, s);
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP);
    bench.command(chan, LAO_OP_TRACK_JOINT, 0x10, Expect::superseded());
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_CARR_FREQ, 1000 + chan);
  }

  const unsigned groups = 4;
  const unsigned per_group = channels / groups;
  feed(bench, nullptr);
  std::vector<bool> first_done(channels, false);
  std::vector<int> offsets(channels, 0);
  for (unsigned group = 0; group < groups; ++group) {
    const uint64_t boundary = epoch_sample(s, 2 + 2 * group);
    const uint64_t lead = 40;
    bench.wait_for([&] { return bench.samples.sent >= boundary - lead; }, 200000, "approach to the boundary");
    const uint64_t boundary_cycle = bench.cycle + 3 * lead + 2;
    for (unsigned k = 0; k < per_group; ++k) {
      const unsigned chan = group * per_group + k;
      offsets[chan] = -75 + 3 * static_cast<int>(groups * k + group);
      const uint64_t at = boundary_cycle + offsets[chan];
      if (bench.cycle < at) bench.run(at - bench.cycle);
      bench.axil.zero_gap_next = true;
      bench.wait_op(bench.post_command(chan, LAO_OP_RETUNE, 0x20, Expect::accepted()));
      bench.axil.zero_gap_next = true;
      bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_CARR_FREQ, 5000 + chan);
      bench.axil.zero_gap_next = true;
      bench.post_command(chan, LAO_OP_RETUNE, 0x21, Expect::done());
    }
  }
  bench.wait_for([&] { return bench.samples.sent > epoch_sample(s, 2 * groups + 4); }, 400000,
                 "the last commit");
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "every retune");
  stop_feed(bench);
  bench.run(3000);

  unsigned done = 0;
  for (unsigned chan = 0; chan < channels; ++chan) {
    bool first_committed = false;
    bool second_committed = false;
    for (const auto& dump : bench.records.dumps[chan]) {
      if (!dump.first) continue;
      first_committed = first_committed || dump.carr_freq == static_cast<int32_t>(1000 + chan);
      second_committed = second_committed || dump.carr_freq == static_cast<int32_t>(5000 + chan);
    }
    int completion = -1;
    for (const auto& record : bench.records.status[chan]) {
      if (record.tag == 0x20) completion = record.completion;
    }
    done += completion == LAO_DONE;
    bench.check(second_committed, "channel %u: second retune never committed", chan);
    bench.check((completion == LAO_DONE && first_committed) ||
                    (completion == LAO_SUPERSEDED && !first_committed),
                "channel %u, pair %d cycles from the boundary: first retune completed %d, committed %u", chan,
                offsets[chan], completion, first_committed);
  }
  bench.note("%u of %u first retunes committed before the second ended them", done, channels);
  bench.check(done > 0 && done < channels, "all %u first retunes had the same outcome", channels);
  tests::drain_commands(bench, 0xEE);
}

}  // namespace

