#include <cstdint>
#include <string>
#include <vector>

#include "lao_acq_model.h"
#include "lao_test_model.h"

using tb::AxilOpPtr;
using tb::Bench;
using tb::Expect;

namespace {

using tests::fresh_start;
using tests::state_word;

// QUEUED SEARCH AFTER ABORTED ONES
// Channels 0 to 3 queue the same legal search with the stream paused: one block, one bin, one code
// period, one step and no stage on a 1,050-chip code at four samples per chip. The release of
// channel 0 aborts the first search while it waits for samples, and a new acquire on channel 1
// aborts the second. A release of channel 2 then lands `delay` cycles after that acquire, so its
// cancel meets channel 2's search anywhere from before its start to its wait for samples. The
// queued search of channel 3 must pass its own range checks, read its code and wait for samples.
// The new acquire on channel 1 stages a code rate of 0 and must be rejected as out of range when
// its own turn comes, after channel 3.

constexpr unsigned kChannels = 4;
constexpr uint32_t kCodeLen = 1050;
constexpr uint32_t kRate = 1u << 30;
constexpr uint32_t kRatio = 0x18;
constexpr int32_t kBinStep = 116499;
constexpr uint64_t kApart = 50;   // cycles between the acquires and the first release
constexpr uint64_t kSettle = 200;  // cycles after the release of channel 2 before STATE is read

// Release delays swept, in cycles after the CMD write of the new acquire on channel 1. The new
// acquire is evaluated within 31 cycles and the abort it causes is acknowledged within 16, channel
// 2's range checks take at most 48 cycles and its 17 code reads, four at a time on a port that
// answers within 8 cycles, about 40 more. The release itself needs its own evaluation, so 160
// cycles reach past the wait for samples.
constexpr unsigned kLastDelay = 160;

// The reported sequence releases channel 2 about 10 cycles after the new acquire on channel 1. On
// this harness the cancel meets a multiply issue of channel 2's range checks with 25 cycles between
// the two CMD writes.
constexpr unsigned kFirstDelay = 25;

// Cycles between the release of channel 0 and the new acquire on channel 1. A gap of 30 ends
// channel 1's search sooner after its start than the reported 50, which moves the start of channel
// 2's search against the acquire.
constexpr unsigned kGaps[] = {50, 30};

constexpr uint8_t kTagAcquire[kChannels] = {0xA0, 0xB0, 0xC0, 0xD0};
constexpr uint8_t kTagRelease0 = 0xA1;
constexpr uint8_t kTagReacquire1 = 0xB1;
constexpr uint8_t kTagRelease2 = 0xC1;
constexpr uint8_t kTagRelease3 = 0xD1;

uint32_t start_chip(unsigned chan) { return 97 + 211 * chan; }
uint32_t carr_freq(unsigned chan) { return 0x00800000u + 0x1357u * chan; }

void stage(Bench& bench, unsigned chan, uint32_t code_rate) {
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_CODE_LEN, kCodeLen);
  bench.write_ok(base + LAO_CH_ST_CARR_FREQ, carr_freq(chan));
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, code_rate);
  bench.write_ok(base + LAO_CH_ST_ACQ_SEARCH, 0);
  bench.write_ok(base + LAO_CH_ST_ACQ_START, start_chip(chan));
  bench.write_ok(base + LAO_CH_ST_ACQ_BIN, static_cast<uint32_t>(kBinStep));
  bench.write_ok(base + LAO_CH_ST_ACQ_TEST, kRatio);
  bench.write_ok(base + LAO_CH_ST_FLAGS, 0);
}

// range check of the staged request by the acquisition model
bool model_range_error(const Bench& bench, unsigned chan, uint32_t code_rate) {
  const lao::AcqRequest request = lao::AcqRequest::from_registers(
      chan, 0, 0, start_chip(chan), carr_freq(chan), static_cast<uint32_t>(kBinStep), code_rate, kRatio, 0, 0,
      0x64046414, kCodeLen);
  return lao::AcqModel(request, bench.build.channels()).range_error();
}

AxilOpPtr post_at(Bench& bench, uint64_t at, unsigned chan, unsigned opcode, uint8_t tag, const Expect& expect) {
  if (bench.cycle < at) bench.run(at - bench.cycle);
  bench.axil.zero_gap_next = true;
  return bench.post_command(chan, opcode, tag, expect);
}

struct Trial {
  uint64_t acquire_cycle = 0;   // CMD write of the new acquire on channel 1 accepted
  uint64_t release_cycle = 0;   // CMD write of the release of channel 2 accepted
  unsigned state = 0;           // channel 3 after the release
  uint32_t acq_status = 0;
  bool range_error = false;     // acquisition record of channel 3 with the range-error bit
  bool rejected = false;        // channel 3's acquire rejected
  int reason = -1;
  uint64_t rejected_cycle = 0;
};

// Runs the sequence up to the judgement of channel 3 and leaves the stream paused. The new acquire
// on channel 1 follows the release of channel 0 by `gap` cycles.
Trial abort_sequence(Bench& bench, unsigned gap, unsigned delay) {
  Trial trial;
  const size_t records_before = bench.records.acq[3].size();
  const uint64_t t0 = bench.cycle + 10;
  std::vector<AxilOpPtr> ops;

  // acquires queued, channel 0 searching
  for (unsigned chan = 0; chan < kChannels; ++chan) {
    const Expect expect = chan == 3 ? Expect::accepted() : Expect::superseded();
    ops.push_back(post_at(bench, t0 + kApart * chan, chan, LAO_OP_ACQUIRE, kTagAcquire[chan], expect));
  }

  // channel 0 aborted, then channel 1 by a new acquire
  ops.push_back(post_at(bench, t0 + kApart * kChannels, 0, LAO_OP_RELEASE, kTagRelease0, Expect::done()));
  bench.wait_op(ops.back());
  bench.write_ok(LAO_CH_BASE(1) + LAO_CH_ST_CODE_RATE, 0);
  const Expect range{LAO_REJECTED, LAO_RSN_RANGE, false, false};  // answered only after channel 3
  const uint64_t reacquire_at = t0 + kApart * kChannels + gap;
  ops.push_back(post_at(bench, reacquire_at, 1, LAO_OP_ACQUIRE, kTagReacquire1, range));
  const AxilOpPtr reacquire = ops.back();

  // release of channel 2 while its search starts, checks or reads
  ops.push_back(post_at(bench, reacquire_at + delay, 2, LAO_OP_RELEASE, kTagRelease2, Expect::done()));
  const AxilOpPtr release = ops.back();
  for (const auto& op : ops) {
    bench.wait_op(op);
    bench.check(op->resp == 0, "CMD write to 0x%04x answered %u", op->addr, op->resp);
  }
  trial.acquire_cycle = reacquire->accept_cycle;
  trial.release_cycle = release->accept_cycle;
  bench.wait_for([&] { return bench.records.pending(0) == 0 && bench.records.pending(2) == 0; }, 3000,
                 "the ends of channels 0 and 2");
  bench.run(kSettle);

  // channel 3 judged from its state, the engine's status and the records
  trial.state = LAO_STATE_STATE(state_word(bench, 3));
  trial.acq_status = bench.read(LAO_ACQ_STATUS);
  for (size_t n = records_before; n < bench.records.acq[3].size(); ++n) {
    trial.range_error = trial.range_error || bench.records.acq[3][n].range_error;
  }
  for (const auto& record : bench.records.status[3]) {
    if (record.tag == kTagAcquire[3] && record.completion == LAO_REJECTED) {
      trial.rejected = true;
      trial.reason = record.reason;
      trial.rejected_cycle = record.cycle;
    }
  }
  return trial;
}

bool check_trial(Bench& bench, const Trial& trial, unsigned gap, unsigned delay) {
  const unsigned outstanding = (trial.acq_status >> 16) & 0x1F;
  const bool searching = trial.state == LAO_ACQUIRING && !trial.range_error && !trial.rejected;
  bench.check(searching,
              "gap %u, release of channel 2 %u cycles after the acquire on channel 1 (CMD writes accepted at "
              "cycles %llu and %llu): channel 3 state %u, range-error record %u, rejected %u reason %d at cycle "
              "%llu, expected ACQUIRING with its search waiting for samples",
              gap, delay, static_cast<unsigned long long>(trial.acquire_cycle),
              static_cast<unsigned long long>(trial.release_cycle), trial.state, trial.range_error, trial.rejected,
              trial.reason, static_cast<unsigned long long>(trial.rejected_cycle));
  bench.check((trial.acq_status & 1) && outstanding == 2,
              "gap %u, delay %u: ACQ_STATUS 0x%08x, expected busy with channel 3 searching and channel 1 queued",
              gap, delay, trial.acq_status);
  return searching;
}

void setup(Bench& bench) {
  fresh_start(bench);
  bench.samples.spacing = 0;
  for (unsigned chan = 0; chan < kChannels; ++chan) stage(bench, chan, kRate);
}

LAO_TEST(review_acq_abort, "top-review-acq-abort") {
  bench.check(bench.build.acq && bench.build.channels() >= kChannels, "the build has no engine for channels 0 to 3");
  bench.check(!model_range_error(bench, 3, kRate) && model_range_error(bench, 1, 0),
              "the model does not take the staged search as legal and a code rate of 0 as out of range");
  if (bench.errors() != 0) return;
  const unsigned compared = bench.acq.compared();

  // SEQUENCE AS FIRST SEEN
  // Channel 3's search runs on random samples once judged, and its record goes to the model, as
  // does the range error of the new acquire on channel 1 after it.
  setup(bench);
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  for (unsigned chan = 0; chan < kChannels; ++chan) {
    tests::load_codes(bench, chan, lao::make_channel_codes(0xAB0 + chan, kCodeLen, sec_len));
  }
  const Trial first = abort_sequence(bench, kApart, kFirstDelay);
  bench.note("release of channel 2 at cycle %llu, %llu cycles after the acquire on channel 1: channel 3 state %u, "
             "ACQ_STATUS 0x%08x",
             static_cast<unsigned long long>(first.release_cycle),
             static_cast<unsigned long long>(first.release_cycle - first.acquire_cycle), first.state,
             first.acq_status);
  check_trial(bench, first, kApart, kFirstDelay);

  bench.samples.source = nullptr;
  bench.samples.spacing = 3;
  bench.wait_for([&] { return bench.records.pending(1) == 0 && bench.records.pending(3) == 0; }, 200000,
                 "the searches of channels 3 and 1");
  bench.samples.spacing = 0;
  bench.run(100);
  const lao::AcqResult* model3 = nullptr;
  const lao::AcqResult* model1 = nullptr;
  for (const auto& result : bench.acq.expected()) {
    if (result.chan == 3 && result.tag == kTagAcquire[3]) model3 = &result;
    if (result.chan == 1 && result.tag == kTagReacquire1) model1 = &result;
  }
  bench.check(model3 && !model3->range_err, "no model result without a range error for channel 3");
  bench.check(model1 && model1->range_err, "no model result with a range error for the new acquire on channel 1");
  if (model3) {
    const Expect expect = tests::acquire_completion(model3->range_err, model3->detected, false, false);
    int completion = -1, reason = -1;
    for (const auto& record : bench.records.status[3]) {
      if (record.tag == kTagAcquire[3]) {
        completion = record.completion;
        reason = record.reason;
      }
    }
    bench.note("channel 3 detected %u peak %u second %u, completed %d reason %d", model3->detected, model3->peak,
               model3->second, completion, reason);
    bench.check(completion == expect.completion && reason == expect.reason,
                "channel 3 acquire completed %d reason %d, model %d reason %d", completion, reason,
                expect.completion, expect.reason);
  }
  bench.check(bench.acq.compared() == compared + 2 && bench.acq.mismatches() == 0,
              "%u acquisition records compared with the model, %u mismatches, 2 expected",
              bench.acq.compared() - compared, bench.acq.mismatches());
  tests::drain_commands(bench, 0xEE);
  bench.check(bench.read(LAO_ACQ_STATUS) == 0, "ACQ_STATUS 0x%08x with nothing to search",
              bench.read(LAO_ACQ_STATUS));

  // RELEASE DELAY SWEPT
  // Each trial runs from a fresh reset. Channel 3 is released once judged, which ends its search and
  // lets the new acquire on channel 1 take its range error.
  for (unsigned gap : kGaps) {
    std::string failed, erred;
    for (unsigned delay = 0; delay <= kLastDelay; ++delay) {
      const unsigned errors = bench.errors();
      const unsigned before = bench.acq.compared();
      const unsigned mismatches = bench.acq.mismatches();
      setup(bench);
      const Trial trial = abort_sequence(bench, gap, delay);
      const bool passed = check_trial(bench, trial, gap, delay);
      if (!passed) failed += " " + std::to_string(delay);

      if (passed) bench.records.set_expect(3, kTagAcquire[3], Expect::superseded());
      bench.command(3, LAO_OP_RELEASE, kTagRelease3, Expect::done());
      bench.wait_for([&] { return bench.records.all_complete(); }, 3000, "every completion");
      bench.records.check_all_complete();
      bench.run(20);
      const uint32_t status = bench.read(LAO_ACQ_STATUS);
      bench.check(status == 0, "gap %u, delay %u: ACQ_STATUS 0x%08x at the end", gap, delay, status);
      const unsigned expected = passed ? 1 : 2;
      bench.check(bench.acq.compared() == before + expected && bench.acq.mismatches() == mismatches,
                  "gap %u, delay %u: %u acquisition records compared with the model, %u mismatches", gap, delay,
                  bench.acq.compared() - before, bench.acq.mismatches() - mismatches);
      if (bench.errors() != errors) erred += " " + std::to_string(delay);
    }
    bench.note("gap %u, release delays 0 to %u with channel 3 not searching:%s", gap, kLastDelay,
               failed.empty() ? " none" : failed.c_str());
    bench.note("gap %u, release delays with any failed check:%s", gap, erred.empty() ? " none" : erred.c_str());
  }
}

}  // namespace
