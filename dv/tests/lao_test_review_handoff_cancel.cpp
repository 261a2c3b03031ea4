#include <algorithm>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "lao_siggen.h"
#include "lao_test_model.h"

using tb::AcqRecord;
using tb::AxilOpPtr;
using tb::Bench;
using tb::Expect;

namespace {

using tests::fresh_start;
using tests::state_word;

// RELEASE AGAINST THE END OF A SEARCH
// Channel 0 runs a short aided search of two bins and is released with its CMD write accepted on one
// cycle of a window that starts before the search decides and ends after its acquisition record has
// left the stream. One variant searches the code of the signal and detects it in the bin off the
// aided one, so its handoff has a bin correction. The other searches a code that is not in the
// signal, with the same timing up to the decision, and does not detect. Every trial starts from
// reset with the bench's random stream reseeded and a fixed sample pattern, so that the search ends
// on the same cycle as in the uncancelled reference. Whatever the release meets, channel 0 must end
// IDLE with nothing armed, and a new search on channel 0 and one on channel 1 must then match the
// acquisition model.

constexpr double kSampleRate = 20e6;
constexpr uint32_t kCodeLen = 256;
constexpr int32_t kBinStep = 900000;  // a code-rate step of 7725, just under 32 L
constexpr uint32_t kRatio = 0x20;
constexpr uint64_t kBenchSeed = 0xCA4C0DE;
constexpr uint64_t kSignalSeed = 0x5EED;
constexpr uint64_t kOtherSeed = 0x0BAD;
constexpr unsigned kSpacing = 3;
constexpr uint64_t kAcquireAt = 400;      // cycles after the reset release
constexpr uint64_t kCaptureSample = 160;  // first capture expected near this sample
constexpr uint64_t kMeasLag = 64;         // strobe after the handoff sample
constexpr uint64_t kPatternCycles = 60000;
const uint8_t kSecLen[4] = {20, 100, 4, 100};

// A release evaluated before the result exists must stop the search. The evaluator takes a lone
// command within 17 cycles. The busy flag is read on a probe run of its own, because the reads move
// the record by a few cycles, so each read is allowed a few cycles of slack.
constexpr int64_t kEvaluationBound = 17;
constexpr int64_t kReadSkew = 4;

// The sweep starts where the evaluation bound of the release ends this many cycles before the busy
// flag of the search without a detection falls, which is where the detecting search decides and
// begins its handoff. It ends this many cycles after the record.
constexpr int64_t kLeadBefore = 16;
constexpr int64_t kTailAfter = 8;

constexpr uint8_t kTagAcquire = 0xA1;
constexpr uint8_t kTagRelease = 0xA9;
constexpr uint8_t kTagAgain = 0xA2;
constexpr uint8_t kTagOther = 0xB1;
constexpr uint8_t kTagEnd = 0xEE;

struct Variant {
  const char* name;
  bool detect;  // channel 0 holds the codes of the signal
  uint64_t code_seed;
};

struct Aiding {
  int32_t carr_freq = 0;
  uint32_t code_rate = 0;
  tests::SearchStart start = {};
};

int32_t rate_step() { return static_cast<int32_t>((int64_t(kBinStep) * 144010) >> 24); }

// Aiding with the signal `offset` bins above the aided bin and in the middle of the delay window of
// a capture that starts near `sample`.
Aiding aid(const lao::SignalGenerator& generator, uint64_t sample, int offset) {
  const lao::NcoStart truth = generator.nco_start(sample);
  Aiding aiding;
  aiding.carr_freq = truth.carr_freq - offset * kBinStep;
  aiding.code_rate = static_cast<uint32_t>(int64_t(truth.code_rate) - int64_t(offset) * rate_step());
  const double window = 256.0 * truth.code_rate / tests::kTwo32;
  aiding.start = tests::centred_search(truth, window, kCodeLen, kSecLen);
  return aiding;
}

lao::SignalGenerator make_generator(const lao::ChannelCodes& codes) {
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = 2500.0;
  config.code_phase = 100.3;
  config.cn0 = 85.0;
  config.gain = 5.0;
  config.seed = 77;
  return lao::SignalGenerator(config, codes);
}

void configure(Bench& bench, unsigned chan) {
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_CODE_LEN, kCodeLen);
  bench.write_ok(base + LAO_CH_SEC_LEN, LAO_SEC_LEN(kSecLen[0], kSecLen[1], kSecLen[2], kSecLen[3]));
  bench.write_ok(base + LAO_CH_INTEG, LAO_INTEG(16, 1, 0, 0));
}

void stage(Bench& bench, unsigned chan, unsigned bins, const Aiding& aiding) {
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(aiding.carr_freq));
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, aiding.code_rate);
  bench.write_ok(base + LAO_CH_ST_ACQ_SEARCH, (bins - 1) << 8);
  bench.write_ok(base + LAO_CH_ST_ACQ_START, aiding.start.chip);
  bench.write_ok(base + LAO_CH_ST_ACQ_BIN, static_cast<uint32_t>(kBinStep));
  bench.write_ok(base + LAO_CH_ST_ACQ_TEST, kRatio);
  bench.write_ok(base + LAO_CH_ST_SEC_PHASE, LAO_SEC_PHASE(aiding.start.sec_phase[0], aiding.start.sec_phase[1],
                                                           aiding.start.sec_phase[2], aiding.start.sec_phase[3]));
  bench.write_ok(base + LAO_CH_ST_FLAGS, LAO_ST_FLAGS_SEC_VALID);
}

const AcqRecord* find_record(const Bench& bench, unsigned chan, uint8_t tag) {
  const AcqRecord* found = nullptr;
  for (const auto& record : bench.records.acq[chan]) {
    if (record.tag == tag) found = &record;
  }
  return found;
}

const tb::StatusRecord* find_status(const Bench& bench, unsigned chan, uint8_t tag) {
  const tb::StatusRecord* found = nullptr;
  for (const auto& record : bench.records.status[chan]) {
    if (record.tag == tag) found = &record;
  }
  return found;
}

const lao::AcqResult* model_result(const Bench& bench, unsigned chan, uint8_t tag) {
  const lao::AcqResult* found = nullptr;
  for (const auto& result : bench.acq.expected()) {
    if (result.chan == chan && result.tag == tag) found = &result;
  }
  return found;
}

enum class Run { PROBE, REFERENCE, CANCEL };

// Measured on the uncancelled search, cycles counted from the accept of its CMD write.
struct Reference {
  uint64_t acquire_cycle = 0;  // accept after the reset release
  int64_t last_busy = 0;       // ACQ_STATUS read that last showed busy, on the probe run
  int64_t first_idle = 0;      // the read after it
  int64_t record = 0;          // last word of the acquisition record, without reads
  uint64_t record_sample = 0;  // samples sent when the record arrived
  uint64_t time_at = 0;
  bool detected = false;
};

struct Outcome {
  int64_t offset = 0;         // release accept after the acquire accept
  bool record = false;
  int64_t record_cycle = 0;   // after the acquire accept
  int completion = -1;
  int reason = -1;
  uint64_t release_time = 0;  // receiver time in the release's status record
  uint32_t acq_count = 0;     // after the release
  bool failed = false;        // any check of the trial failed
};

// One trial. The probe reads the busy flag until the record, and the reference runs without a release.
Outcome run_trial(Bench& bench, const Variant& variant, Run run, int64_t offset, Reference& reference) {
  const bool cancel = run == Run::CANCEL;
  Outcome outcome;
  const unsigned errors = bench.errors();
  const unsigned compared = bench.acq.compared();
  const unsigned mismatches = bench.acq.mismatches();

  bench.rng.seed(kBenchSeed);
  fresh_start(bench);
  for (auto& list : bench.records.acq) list.clear();
  const uint64_t released = bench.reset_release_cycle;

  // samples on every third cycle from a fixed point after the reset
  const lao::ChannelCodes signal_codes = lao::make_channel_codes(kSignalSeed, kCodeLen, kSecLen);
  auto generator = std::make_shared<lao::SignalGenerator>(make_generator(signal_codes));
  bench.samples.spacing = 0;
  bench.samples.forced.clear();
  for (uint64_t n = 0; n < kPatternCycles; ++n) bench.samples.forced.push_back(n % kSpacing == 0);
  bench.samples.source = [generator](int8_t& i, int8_t& q) {
    const lao::IqSample sample = generator->next();
    i = sample.i;
    q = sample.q;
  };

  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  tests::load_codes(bench, 0, lao::make_channel_codes(variant.code_seed, kCodeLen, kSecLen));
  tests::load_codes(bench, 1, signal_codes);
  configure(bench, 0);
  configure(bench, 1);
  bench.write_ok(LAO_CH_BASE(0) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
  // The signal lies three bins below the aided bin, so bin 0 is the nearer one and takes the peak.
  stage(bench, 0, 2, aid(*generator, kCaptureSample, -3));

  // acquire on a fixed cycle
  const uint64_t at = released + kAcquireAt;
  bench.check(bench.cycle < at, "setup ran to cycle %llu, past the acquire at %llu",
              static_cast<unsigned long long>(bench.cycle - released), static_cast<unsigned long long>(kAcquireAt));
  if (bench.cycle < at) bench.run(at - bench.cycle);
  bench.axil.zero_gap_next = true;
  const AxilOpPtr acquire = bench.post_command(0, LAO_OP_ACQUIRE, kTagAcquire, Expect::accepted());
  bench.wait_op(acquire);
  const uint64_t start = acquire->accept_cycle;
  if (run == Run::PROBE) {
    reference.acquire_cycle = start - released;
  } else {
    bench.check(start - released == reference.acquire_cycle,
                "%s offset %lld: acquire accepted %llu cycles after reset, %llu in the reference", variant.name,
                static_cast<long long>(offset), static_cast<unsigned long long>(start - released),
                static_cast<unsigned long long>(reference.acquire_cycle));
  }

  if (run == Run::PROBE) {
    bool seen_busy = false;
    for (;;) {
      const AxilOpPtr read = bench.axil.post_read(LAO_ACQ_STATUS);
      bench.wait_op(read);
      const int64_t when = static_cast<int64_t>(read->aw_cycle - start);
      if (read->rdata & 1) {
        seen_busy = true;
        reference.last_busy = when;
      } else if (seen_busy) {
        reference.first_idle = when;
        break;
      }
      if (bench.cycle - start > 40000) bench.fatal("%s: the search never ended", variant.name);
    }
    bench.wait_for([&] { return find_record(bench, 0, kTagAcquire) != nullptr; }, 5000, "the acquisition record");
    bench.samples.forced.clear();
    bench.samples.source = nullptr;
    return outcome;
  }
  if (run == Run::REFERENCE) {
    bench.wait_for([&] { return find_record(bench, 0, kTagAcquire) != nullptr; }, 10000, "the acquisition record");
    const AcqRecord* record = find_record(bench, 0, kTagAcquire);
    if (!record) bench.fatal("%s: no acquisition record from the reference search", variant.name);
    reference.record = static_cast<int64_t>(record->cycle - start);
    reference.record_sample = bench.samples.sent;
    reference.time_at = record->time_at;
    reference.detected = record->detected;
  } else {
    // release on the swept cycle
    const uint64_t target = start + static_cast<uint64_t>(offset);
    if (bench.cycle < target) bench.run(target - bench.cycle);
    bench.axil.zero_gap_next = true;
    const AxilOpPtr release = bench.post_command(0, LAO_OP_RELEASE, kTagRelease, Expect::done());
    bench.wait_op(release);
    outcome.offset = static_cast<int64_t>(release->accept_cycle - start);
  }

  // strobe after the handoff sample of the reference, or as late after a record without one
  const uint64_t strobe = reference.detected ? reference.time_at + kMeasLag : reference.record_sample + 320;
  bench.samples.strobe_samples.clear();
  bench.samples.strobe_samples.insert(strobe);

  bench.wait_for([&] { return bench.records.pending(0) == 0 || (!cancel && bench.samples.sent > strobe + 8); },
                 20000, "the completions of channel 0");
  const AcqRecord* record = find_record(bench, 0, kTagAcquire);
  const tb::StatusRecord* acquired = find_status(bench, 0, kTagAcquire);
  outcome.record = record != nullptr;
  if (record) outcome.record_cycle = static_cast<int64_t>(record->cycle - start);
  if (const tb::StatusRecord* release = find_status(bench, 0, kTagRelease)) outcome.release_time = release->time;
  outcome.completion = acquired ? acquired->completion : -1;
  outcome.reason = acquired ? acquired->reason : -1;

  if (!cancel) {
    // the reference hands off or fails, then channel 0 is released
    bench.wait_for([&] { return bench.samples.sent > strobe + 8; }, 20000, "the measurement strobe");
    bench.wait_for([&] { return bench.records.pending(0) == 0; }, 20000, "the reference acquire");
    if (const tb::StatusRecord* status = find_status(bench, 0, kTagAcquire)) {
      outcome.completion = status->completion;
      outcome.reason = status->reason;
    }
    const Expect expect = tests::acquire_completion(false, reference.detected, false, false);
    bench.check(outcome.completion == expect.completion && outcome.reason == expect.reason,
                "%s reference: acquire completed %d reason %d, expected %d reason %d", variant.name,
                outcome.completion, outcome.reason, expect.completion, expect.reason);
    const tb::MeasRecord* latch = nullptr;
    for (const auto& meas : bench.records.meas[0]) {
      if (meas.time == strobe) latch = &meas;
    }
    if (reference.detected) {
      const tb::AcqHandoff* handoff = nullptr;
      for (const auto& entry : bench.acq.handoffs()) {
        if (entry.chan == 0 && entry.tag == kTagAcquire) handoff = &entry;
      }
      bench.check(handoff && latch, "%s reference: handoff from the model %u, measurement at the strobe %u",
                  variant.name, handoff != nullptr, latch != nullptr);
      if (handoff && latch) {
        uint32_t chip = 0, frac = 0, epochs = 0;
        tb::AcqScoreboard::handoff_phase(*handoff, strobe, chip, frac, epochs);
        bench.check(latch->chip == chip && latch->frac == frac && latch->epochs == epochs &&
                        latch->carr_freq == handoff->carr_freq && latch->code_rate == handoff->code_rate,
                    "%s reference after the handoff: chip %u/%u frac %u/%u epochs %u/%u freq %d/%d rate %u/%u "
                    "(record/model)",
                    variant.name, latch->chip, chip, latch->frac, frac, latch->epochs, epochs, latch->carr_freq,
                    handoff->carr_freq, latch->code_rate, handoff->code_rate);
      }
    } else {
      bench.check(latch == nullptr, "%s reference: measurement record from channel 0 after no detection",
                  variant.name);
    }
    bench.command(0, LAO_OP_RELEASE, kTagRelease, Expect::done());
    bench.wait_for([&] { return bench.records.pending(0) == 0; }, 3000, "the release of channel 0");
  }

  // channel 0 and the engine after the release
  const uint32_t state = state_word(bench, 0);
  bench.run(20);
  const uint32_t acq_status = bench.read(LAO_ACQ_STATUS);
  outcome.acq_count = bench.read(LAO_ACQ_COUNT);
  bench.check(LAO_STATE_STATE(state) == LAO_IDLE && LAO_STATE_QUEUED(state) == 0 &&
                  (state & LAO_STATE_IN_FLIGHT) == 0,
              "%s offset %lld: STATE 0x%08x after the release, expected IDLE with nothing queued or in flight",
              variant.name, static_cast<long long>(offset), state);
  bench.check(acq_status == 0, "%s offset %lld: ACQ_STATUS 0x%08x after the release", variant.name,
              static_cast<long long>(offset), acq_status);

  // a new search on channel 0, then one on channel 1 released once its record is out
  const uint8_t tags[2] = {kTagAgain, kTagOther};
  const unsigned chans[2] = {0, 1};
  for (unsigned n = 0; n < 2; ++n) {
    stage(bench, chans[n], 1, aid(*generator, bench.samples.sent + 40, 0));
    bench.command(chans[n], LAO_OP_ACQUIRE, tags[n], Expect::accepted());
    bench.wait_for([&] { return find_record(bench, chans[n], tags[n]) != nullptr; }, 20000, "a later search");
  }
  bench.axil.zero_gap_next = true;
  bench.command(1, LAO_OP_RELEASE, kTagOther + 8, Expect::done());
  bench.wait_for([&] { return bench.records.all_complete() && bench.samples.sent > strobe + 8; }, 20000,
                 "the later searches");
  bench.records.check_all_complete();
  const uint32_t state_again = state_word(bench, 0);
  const uint32_t acq_count = bench.read(LAO_ACQ_COUNT);
  const uint32_t meas_count = bench.read(LAO_MEAS_COUNT);

  // The search on channel 1 is released after its record and long before its handoff sample.
  for (unsigned n = 0; n < 2; ++n) {
    const lao::AcqResult* model = model_result(bench, chans[n], tags[n]);
    const tb::StatusRecord* status = find_status(bench, chans[n], tags[n]);
    bench.check(model && status, "%s offset %lld: channel %u tag 0x%02x model result %u status %u", variant.name,
                static_cast<long long>(offset), chans[n], tags[n], model != nullptr, status != nullptr);
    if (!model || !status) continue;
    Expect expect = tests::acquire_completion(model->range_err, model->detected, false, false);
    if (chans[n] == 1 && expect.completion == LAO_DONE) expect = Expect::superseded();
    bench.check(status->completion == expect.completion && status->reason == expect.reason,
                "%s offset %lld: channel %u acquire completed %u reason %u, model %d reason %d", variant.name,
                static_cast<long long>(offset), chans[n], status->completion, status->reason, expect.completion,
                expect.reason);
    if (chans[n] == 0) {
      const unsigned now = LAO_STATE_STATE(state_again);
      bench.check(model->detected ? now == LAO_PULL_IN || now == LAO_TRACKING : now == LAO_IDLE,
                  "%s offset %lld: channel 0 in state %u after a search that detected %u", variant.name,
                  static_cast<long long>(offset), now, model->detected);
    }
  }
  const unsigned records_expected = 2 + (outcome.record ? 1 : 0);
  bench.check(bench.acq.compared() - compared == records_expected && bench.acq.mismatches() == mismatches,
              "%s offset %lld: %u acquisition records compared with the model, %u expected, %u mismatches",
              variant.name, static_cast<long long>(offset), bench.acq.compared() - compared, records_expected,
              bench.acq.mismatches() - mismatches);
  bench.check(acq_count == outcome.acq_count + 2, "%s offset %lld: ACQ_COUNT %u after the release, %u at the end",
              variant.name, static_cast<long long>(offset), outcome.acq_count, acq_count);

  // nothing of the cancelled search ran on channel 0
  if (cancel) {
    const AcqRecord* again = find_record(bench, 0, kTagAgain);
    const uint64_t again_at = again && again->detected ? again->time_at : UINT64_MAX;
    bench.check(meas_count == 1, "%s offset %lld: MEAS_COUNT %u, 1 strobe", variant.name,
                static_cast<long long>(offset), meas_count);
    for (const auto& meas : bench.records.meas[0]) {
      bench.check(meas.time >= again_at, "%s offset %lld: measurement record of channel 0 at sample %llu",
                  variant.name, static_cast<long long>(offset), static_cast<unsigned long long>(meas.time));
    }
    for (const auto& dump : bench.records.dumps[0]) {
      bench.check(dump.time >= again_at, "%s offset %lld: dump of channel 0 at sample %llu", variant.name,
                  static_cast<long long>(offset), static_cast<unsigned long long>(dump.time));
    }
  }

  bench.samples.forced.clear();
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  outcome.failed = bench.errors() != errors;
  return outcome;
}

std::string ranges(const std::vector<int64_t>& offsets) {
  std::string text;
  for (size_t n = 0; n < offsets.size();) {
    size_t end = n;
    while (end + 1 < offsets.size() && offsets[end + 1] == offsets[end] + 1) ++end;
    text += " " + std::to_string(offsets[n]);
    if (end > n) text += ".." + std::to_string(offsets[end]);
    n = end + 1;
  }
  return text.empty() ? " none" : text;
}

void measure(Bench& bench, const Variant& variant, Reference& reference) {
  run_trial(bench, variant, Run::PROBE, 0, reference);
  run_trial(bench, variant, Run::REFERENCE, 0, reference);
  bench.note("%s reference: acquire accepted %llu cycles after reset, ACQ_STATUS busy last read at +%lld and "
             "idle at +%lld, record at +%lld, detected %u, handoff sample %llu",
             variant.name, static_cast<unsigned long long>(reference.acquire_cycle),
             static_cast<long long>(reference.last_busy), static_cast<long long>(reference.first_idle),
             static_cast<long long>(reference.record), reference.detected,
             static_cast<unsigned long long>(reference.time_at));
  bench.check(reference.detected == variant.detect, "%s: the reference search detected %u", variant.name,
              reference.detected);
  if (variant.detect) {
    const AcqRecord* record = find_record(bench, 0, kTagAcquire);
    bench.check(record && record->bin == 0, "%s: the reference peak is in bin %d, not bin 0", variant.name,
                record ? static_cast<int>(record->bin) : -1);
  }
}

void sweep(Bench& bench, const Variant& variant, Reference& reference, int64_t first, int64_t last) {
  std::vector<int64_t> with_record, without_record, failed;
  unsigned counted_without = 0;
  for (int64_t offset = first; offset <= last; ++offset) {
    const Outcome outcome = run_trial(bench, variant, Run::CANCEL, offset, reference);
    const unsigned errors = bench.errors();
    bench.check(outcome.offset == offset, "%s: release accepted at +%lld, swept to +%lld", variant.name,
                static_cast<long long>(outcome.offset), static_cast<long long>(offset));

    // evaluated before the result was written, or written after the record had left
    if (offset + kEvaluationBound + kReadSkew <= reference.last_busy) {
      bench.check(!outcome.record, "%s: release at +%lld, evaluated before the result was written, but the "
                  "record was sent at +%lld", variant.name, static_cast<long long>(offset),
                  static_cast<long long>(outcome.record_cycle));
    }
    if (offset > reference.record) {
      bench.check(outcome.record && outcome.record_cycle == reference.record,
                  "%s: release at +%lld after the record, record %u at +%lld, reference at +%lld", variant.name,
                  static_cast<long long>(offset), outcome.record, static_cast<long long>(outcome.record_cycle),
                  static_cast<long long>(reference.record));
    }

    // A release after the take stops a handoff start that has not reached its sample, and a search
    // without a detection has already failed at the take.
    int completion = LAO_SUPERSEDED, reason = LAO_RSN_NONE;
    if (outcome.record && !variant.detect) {
      completion = LAO_FAILED;
      reason = LAO_RSN_NO_DETECTION;
    }
    bench.check(outcome.completion == completion && outcome.reason == reason,
                "%s: release at +%lld, record %u at +%lld, ACQ_COUNT %u, acquire completed %d reason %d, expected "
                "%d reason %d",
                variant.name, static_cast<long long>(offset), outcome.record,
                static_cast<long long>(outcome.record_cycle), outcome.acq_count, outcome.completion, outcome.reason,
                completion, reason);
    if (variant.detect) {
      bench.check(outcome.release_time < reference.time_at,
                  "%s: release at +%lld completed on sample %llu, not before the handoff sample %llu",
                  variant.name, static_cast<long long>(offset),
                  static_cast<unsigned long long>(outcome.release_time),
                  static_cast<unsigned long long>(reference.time_at));
    }
    if (outcome.record) {
      bench.check(outcome.acq_count == 1, "%s: release at +%lld after a taken result, ACQ_COUNT %u",
                  variant.name, static_cast<long long>(offset), outcome.acq_count);
    } else {
      counted_without += outcome.acq_count != 0;
    }

    (outcome.record ? with_record : without_record).push_back(offset);
    if (outcome.failed || bench.errors() != errors) failed.push_back(offset);
  }

  unsigned changes = 0;
  for (int64_t offset = first + 1; offset <= last; ++offset) {
    const bool before = std::count(with_record.begin(), with_record.end(), offset - 1) != 0;
    const bool now = std::count(with_record.begin(), with_record.end(), offset) != 0;
    changes += before != now;
  }
  bench.note("%s: releases at +%lld to +%lld after the acquire, %zu trials", variant.name,
             static_cast<long long>(first), static_cast<long long>(last), with_record.size() + without_record.size());
  bench.note("%s: no record and no handoff at%s", variant.name, ranges(without_record).c_str());
  bench.note("%s: record sent at%s", variant.name, ranges(with_record).c_str());
  bench.note("%s: %u changes of outcome along the sweep, ACQ_COUNT 1 after %u of the cancels without a record",
             variant.name, changes, counted_without);
  bench.note("%s: trials with a failed check at%s", variant.name, ranges(failed).c_str());
}

LAO_TEST(review_acq_cancel_handoff, "top-review-acq-cancel-handoff") {
  bench.check(bench.build.acq && bench.build.channels() >= 2, "the build has no engine for channels 0 and 1");
  if (bench.errors() != 0) return;
  bench.cycle_limit = 20000000;
  const Variant found{"detection", true, kSignalSeed};
  const Variant plain{"no detection", false, kOtherSeed};

  // Both searches take the same time up to the decision, so the difference of their records is
  // the time the handoff takes.
  Reference without, with;
  measure(bench, plain, without);
  measure(bench, found, with);
  bench.note("the record with a handoff comes %lld cycles after the one without",
             static_cast<long long>(with.record - without.record));
  if (bench.errors() != 0) return;

  const int64_t first = without.last_busy - kEvaluationBound - kLeadBefore;
  sweep(bench, found, with, first, with.record + kTailAfter);
  sweep(bench, plain, without, first, without.record + kTailAfter);
  tests::drain_commands(bench, kTagEnd);
}

}  // namespace
