#include <algorithm>
#include <cstdint>
#include <map>
#include <memory>
#include <utility>
#include <vector>

#include "lao_loop_model.h"
#include "lao_siggen.h"
#include "lao_test_model.h"

using tb::Bench;
using tb::Expect;

namespace {

using tests::dumps_of;
using tests::meas_of;
using tests::state_word;

// Track-E5a with SYNC_EN and no secondary phase, 600 chips at 8 samples per chip and secondary
// codes of 2 chips, so the search can sync on the third dump of a generation.
constexpr unsigned kChan = 0;
constexpr double kSampleRate = 120e6;
constexpr uint32_t kCodeLen = 600;
constexpr uint64_t kEpoch = 4800;
constexpr uint8_t kMode = 1;
constexpr uint8_t kSyncTh = 2;

constexpr uint64_t kChunk = 200;        // samples between looks at the model
constexpr uint64_t kReportAfter = 300;  // samples past the sync dump's boundary

// A measurement this far from the end of the first dump of the wipe has one value of w6 [20].
constexpr uint64_t kMeasClear = 1200;

class WipeRun {
 public:
  explicit WipeRun(Bench& bench)
      : bench_(bench),
        model_(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, true),
        loop_(bench.build.data_taps) {}

  void start();
  void step_to(uint64_t sample);
  uint64_t now() const { return model_.samples_issued(); }
  uint64_t last_boundary() const;
  uint64_t hunt_sync(uint8_t gen, unsigned max_dumps);
  void wait_sync_event(uint8_t gen);
  void next_epoch();
  void read_state(const char* where);
  uint64_t measure();
  void expect_meas_wipe(uint64_t sample, bool flag, bool wipe) { meas_wipe_.push_back({sample, flag, wipe}); }
  unsigned gen_dumps_to_sync(uint8_t gen) const;
  uint64_t wipe_from() const;
  uint64_t first_wiped_dump() const;
  void wipe_comes_on(uint64_t sync_boundary, bool measure_first_dump);
  void finish(const std::map<unsigned, uint8_t>& modes);

  lao::Model& model() { return model_; }
  const lao::ChannelSettings& settings() const { return settings_; }

 private:
  void collect();
  void check_meas_wipe(uint64_t sample, bool flag, bool wipe);

  Bench& bench_;
  lao::Model model_;
  lao::LoopModel loop_;
  std::unique_ptr<lao::SignalGenerator> generator_;
  lao::ChannelSettings settings_;
  std::vector<lao::Dump> dumps_;
  std::vector<lao::Meas> meas_;
  std::vector<lao::Report> reports_;
  unsigned reads_ = 0;
  unsigned reads_on_ = 0;
  uint64_t read_boundary_ = 0;  // last boundary before the latest STATE read
  struct MeasWipe {
    uint64_t sample;
    bool flag;
    bool wipe;
  };
  std::vector<MeasWipe> meas_wipe_;
};

void WipeRun::start() {
  tests::fresh_start(bench_);
  loop_.attach(model_);
  bench_.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(2) | LAO_INTAKE_HIST_LOG2(12));
  model_.set_intake(0, 2, 12);

  // E5a-Q must change sign between its two chips, or the search sees no transition to sync on
  const uint8_t sec_len[4] = {2, 2, 2, 2};
  lao::ChannelCodes codes;
  uint64_t seed = 0x5A;
  for (;; ++seed) {
    codes = lao::make_channel_codes(seed, kCodeLen, sec_len);
    if (codes.secondary[1][0] != codes.secondary[1][1]) break;
  }
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.chip_rate = kCodeLen * kSampleRate / kEpoch;
  config.doppler = 1300.0;
  config.code_phase = 211.6;
  config.cn0 = 75.0;
  config.gain = 5.0;
  config.seed = seed;
  generator_ = std::make_unique<lao::SignalGenerator>(config, codes);

  // The channel counts secondary indices from 0 at S and a 2-chip search always answers delta 0,
  // so S is put in a code period of index 0 for the wipe to match the signal after the sync.
  uint64_t start = 300;
  lao::ChannelSettings s = tests::start_on_signal(*generator_, sec_len, start, kSampleRate, 0.0, 0.0);
  if (s.sec_phase[1] != 0) {
    start += kEpoch;
    s = tests::start_on_signal(*generator_, sec_len, start, kSampleRate, 0.0, 0.0);
  }
  bench_.check(s.sec_phase[1] == 0, "no start in a period of E5a-Q index 0");
  tests::loop_gains(s, kEpoch / kSampleRate, 2);
  s.loop[3] = (s.loop[3] & 0x00FFFFFFu) | (uint32_t(kSyncTh) << 24);
  s.sec_valid = false;
  for (auto& index : s.sec_phase) index = 0;
  s.sync_en = true;
  s.data_en = false;
  s.n_int = 1;
  s.n_ext = 1;
  s.mode = kMode;
  settings_ = s;

  tests::load_codes(bench_, kChan, codes);
  model_.load_codes(static_cast<int>(kChan), codes.primary, codes.secondary);
  tests::write_settings(bench_, kChan, s);
  bench_.write_ok(LAO_CH_BASE(kChan) + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS | LAO_REC_EN_EVENT);
  bench_.command(kChan, tests::track_opcode(s), 0x41, Expect::accepted());
  model_.start(static_cast<int>(kChan), s);

  lao::SignalGenerator* generator = generator_.get();
  bench_.samples.source = [generator](int8_t& i, int8_t& q) {
    const lao::IqSample sample = generator->next();
    i = sample.i;
    q = sample.q;
  };
  bench_.samples.on_sample = [this](int8_t i, int8_t q, bool mark) { model_.sample(i, q, mark); };
}

void WipeRun::collect() {
  for (const auto& dump : model_.take_dumps()) dumps_.push_back(dump);
  for (const auto& latch : model_.take_meas()) meas_.push_back(latch);
  for (const auto& report : loop_.take_reports()) reports_.push_back(report);
}

// Sends samples up to `sample`, then stops them.
void WipeRun::step_to(uint64_t sample) {
  if (bench_.samples.sent < sample) {
    const uint64_t limit = (sample - bench_.samples.sent) * 6 + 2000;
    bench_.samples.spacing = 3;
    bench_.wait_for([&] { return bench_.samples.sent >= sample; }, limit, "samples");
    bench_.samples.spacing = 0;
    bench_.run(30);
  }
  collect();
}

// Runs to the middle of the next dump.
void WipeRun::next_epoch() {
  const uint64_t target = last_boundary() + kEpoch + kEpoch / 2;
  step_to(target > now() ? target : now() + kEpoch);
}

uint64_t WipeRun::last_boundary() const {
  for (auto dump = dumps_.rbegin(); dump != dumps_.rend(); ++dump) {
    if (dump->chan == static_cast<int>(kChan)) return dump->time + dump->count;
  }
  return settings_.start;
}

// Runs until the model's loop reports sync for the generation and returns the boundary that ends
// the dump behind the report, or 0 when it has not synced within `max_dumps` of its dumps. STATE
// is read once in every dump on the way, from its middle on.
uint64_t WipeRun::hunt_sync(uint8_t gen, unsigned max_dumps) {
  const uint64_t limit = std::max(now(), last_boundary()) + (max_dumps + 1) * kEpoch + kEpoch / 2;
  while (now() < limit) {
    const uint64_t into = now() - std::min(now(), last_boundary());
    if (into >= kEpoch / 2 && read_boundary_ != last_boundary()) read_state("while searching");
    for (const auto& report : reports_) {
      if (report.chan != static_cast<int>(kChan) || report.gen != gen || report.kind != lao::REPORT_SYNC) continue;
      for (const auto& dump : dumps_) {
        if (dump.chan == report.chan && dump.gen == gen && dump.time == report.time) return dump.time + dump.count;
      }
    }
    step_to(now() + kChunk);
  }
  bench_.check(false, "the model's loop did not sync generation %u within %u dumps", gen, max_dumps);
  return 0;
}

// The event record shows that the sync report has reached control.
void WipeRun::wait_sync_event(uint8_t gen) {
  bench_.wait_for(
      [&] {
        for (const auto& event : bench_.records.events[kChan]) {
          if (event.event == LAO_EVT_SYNC && event.header.gen == gen) return true;
        }
        return false;
      },
      20000, "the sync event record");
}

// First sample of the wipe in the model, 0 while it is off.
uint64_t WipeRun::wipe_from() const {
  if (!model_.sec_wipe(static_cast<int>(kChan))) return 0;
  for (auto dump = dumps_.rbegin(); dump != dumps_.rend(); ++dump) {
    if (dump->chan != static_cast<int>(kChan)) continue;
    if (!dump->sec_wipe) return dump->time + dump->count;
  }
  return settings_.start;
}

// First sample of the first model dump that carries the wipe, 0 when none has ended.
uint64_t WipeRun::first_wiped_dump() const {
  for (const auto& dump : dumps_) {
    if (dump.chan == static_cast<int>(kChan) && dump.sec_wipe) return dump.time;
  }
  return 0;
}

// STATE [16] reads 1 once control has taken the first dump that carries the wipe, which with the
// samples stopped is certain when that dump's record has left.
void WipeRun::read_state(const char* where) {
  const bool flag = model_.wipe_flag(static_cast<int>(kChan));
  if (flag) {
    const uint64_t first = first_wiped_dump();
    bench_.wait_for(
        [&] {
          for (const auto& record : bench_.records.dumps[kChan]) {
            if (record.time == first) return true;
          }
          return false;
        },
        20000, "the first dump record with the wipe");
  }
  const uint32_t state = state_word(bench_, kChan);
  const bool bit = (state & LAO_STATE_SEC_WIPE) != 0;
  const uint8_t gen = model_.generation(static_cast<int>(kChan));
  ++reads_;
  reads_on_ += flag;
  read_boundary_ = last_boundary();
  bench_.check(LAO_STATE_GEN(state) == gen && LAO_STATE_MODE(state) == kMode,
               "STATE 0x%08x %s at sample %llu: generation %u, mode %u expected", state, where,
               static_cast<unsigned long long>(now()), gen, kMode);
  bench_.check(bit == flag, "STATE 0x%08x %s at sample %llu: secondary wipe %u, expected %u (NCO unit wipe %s)",
               state, where, static_cast<unsigned long long>(now()), bit, flag,
               model_.sec_wipe(static_cast<int>(kChan)) ? "on" : "off");
}

// CTRL.MEAS with the samples stopped marks the next sample, whose number is returned.
uint64_t WipeRun::measure() {
  bench_.write_ok(LAO_CTRL, LAO_CTRL_MEAS);
  bench_.run(40);
  const uint64_t marked = bench_.samples.sent;
  step_to(marked + 1);
  return marked;
}

// The flag and the NCO unit's wipe the model gives for the sample are what the test set out to
// measure, and the record must carry that flag.
void WipeRun::check_meas_wipe(uint64_t sample, bool flag, bool wipe) {
  const lao::Meas* latch = nullptr;
  for (const auto& candidate : meas_) {
    if (candidate.chan == static_cast<int>(kChan) && candidate.time == sample) latch = &candidate;
  }
  bench_.check(latch && latch->wipe_settled && latch->wipe_flag == flag && latch->sec_wipe == wipe,
               "the model latched no measurement with flag %u and wipe %u on sample %llu", flag, wipe,
               static_cast<unsigned long long>(sample));
  bool found = false;
  for (const auto& record : bench_.records.meas[kChan]) {
    if (record.time != sample) continue;
    found = true;
    bench_.check(record.sec_wipe == flag,
                 "measurement on sample %llu: w6 [20] secondary wipe %u, expected %u (NCO unit wipe %s, epochs "
                 "%u, E5a-Q index %u)",
                 static_cast<unsigned long long>(sample), record.sec_wipe, flag, wipe ? "on" : "off",
                 record.epochs, record.sec[1]);
  }
  bench_.check(found, "no measurement record for sample %llu", static_cast<unsigned long long>(sample));
}

// The wipe comes on at the boundary after the sync dump that ends on `sync_boundary`, and control
// sees it with the dump that starts there. With `measure_first_dump` a measurement is also taken
// inside that dump, where w6 [20] must still read 0.
void WipeRun::wipe_comes_on(uint64_t sync_boundary, bool measure_first_dump) {
  next_epoch();
  const uint64_t from = wipe_from();
  bench_.check(from > sync_boundary && from < sync_boundary + kEpoch + kEpoch / 4,
               "the model's wipe came on at %llu, the sync dump of generation %u ended at %llu",
               static_cast<unsigned long long>(from), unsigned(model_.generation(static_cast<int>(kChan))),
               static_cast<unsigned long long>(sync_boundary));
  read_state("in the first dump of the wipe");
  if (measure_first_dump) expect_meas_wipe(measure(), false, true);
  step_to(from + kEpoch + kReportAfter);
  read_state("after the first dump of the wipe");
  step_to(from + kEpoch + kMeasClear);
  expect_meas_wipe(measure(), true, true);
  for (int n = 0; n < 3; ++n) {
    next_epoch();
    read_state("with the wipe on");
  }
}

// Dumps of the generation up to and including the one behind its sync report.
unsigned WipeRun::gen_dumps_to_sync(uint8_t gen) const {
  unsigned count = 0;
  for (const auto& dump : dumps_) {
    if (dump.chan != static_cast<int>(kChan) || dump.gen != gen) continue;
    ++count;
    for (const auto& report : reports_) {
      if (report.chan == dump.chan && report.gen == gen && report.kind == lao::REPORT_SYNC &&
          report.time == dump.time) {
        return count;
      }
    }
  }
  return 0;
}

// Every dump, measurement and sync or side-peak event against the models.
void WipeRun::finish(const std::map<unsigned, uint8_t>& modes) {
  bench_.samples.spacing = 0;
  bench_.run(3000);
  bench_.samples.source = nullptr;
  bench_.samples.on_sample = nullptr;
  collect();

  bench_.note("%u STATE reads, %u of them with the flag expected on; %zu dumps, %zu measurements", reads_,
              reads_on_, dumps_of(dumps_, kChan).size(), meas_of(meas_, kChan).size());
  tests::compare_dumps(bench_, kChan, dumps_of(dumps_, kChan));
  tests::compare_meas(bench_, kChan, meas_of(meas_, kChan));
  bench_.records.check_meas_status(kChan, dumps_, reports_, modes);
  for (const auto kind : {lao::REPORT_SYNC, lao::REPORT_SIDE}) {
    const unsigned code = kind == lao::REPORT_SYNC ? LAO_EVT_SYNC : LAO_EVT_SIDE_PEAK;
    std::vector<std::pair<unsigned, uint32_t>> expected;
    for (const auto& report : reports_) {
      if (report.chan == static_cast<int>(kChan) && report.kind == kind) expected.push_back({report.gen, report.value});
    }
    std::vector<std::pair<unsigned, uint32_t>> seen;
    for (const auto& record : bench_.records.events[kChan]) {
      if (record.event == code) seen.push_back({record.header.gen, record.value});
    }
    bench_.check(seen == expected, "%zu events of kind %u, model %zu, or their generations or values differ",
                 seen.size(), code, expected.size());
  }
  bench_.check(bench_.read(LAO_LATE_CHANNELS) == 0, "late updates");
  for (const auto& item : meas_wipe_) check_meas_wipe(item.sample, item.flag, item.wipe);

  for (auto& queue : bench_.records.dumps) queue.clear();
  for (auto& queue : bench_.records.meas) queue.clear();
  for (auto& queue : bench_.records.events) queue.clear();
  tests::drain_commands(bench_, 0xEE);
}

}  // namespace

// SECONDARY WIPE FLAG BETWEEN THE SYNC REPORT AND ITS BOUNDARY
// The sync report reaches control about one dump before its update turns the wipe on. STATE [16]
// and the measurement record's w6 [20] must read 0 in that window and during the first dump of the
// wipe, and 1 once that dump has reached control.

LAO_TEST(review_wipe_meas, "top-review-wipe-meas") {
  WipeRun run(bench);
  run.start();
  const uint64_t report_boundary = run.hunt_sync(1, 5);
  if (report_boundary == 0) bench.fatal("no sync to test");

  run.step_to(report_boundary + kReportAfter);
  run.wait_sync_event(1);
  run.read_state("after the sync report");
  run.expect_meas_wipe(run.measure(), false, false);
  run.step_to(report_boundary + kEpoch / 2);
  run.read_state("half way to the sync update");
  bench.check(!run.model().sec_wipe(kChan), "the model applied the sync update before its boundary");

  run.wipe_comes_on(report_boundary, true);
  run.finish({{1, kMode}});
}

// RETUNE ON THE BOUNDARY OF THE SYNC UPDATE
// A retune issued between the sync report and its boundary commits there and drops the sync
// update, so the wipe stays off. The new generation must search again, sync within a few dumps
// and then turn the wipe on.

LAO_TEST(review_wipe_retune, "top-review-wipe-retune") {
  WipeRun run(bench);
  run.start();
  const uint64_t report_boundary = run.hunt_sync(1, 5);
  if (report_boundary == 0) bench.fatal("no sync to test");
  run.step_to(report_boundary + kReportAfter);
  run.wait_sync_event(1);
  run.read_state("after the sync report");

  // the live carrier frequency and code rate, no slew
  lao::ChannelSettings retune = run.settings();
  retune.carr_freq = run.model().carr_freq(kChan);
  retune.code_rate = run.model().code_rate(kChan);
  retune.slew = 0;
  bench.write_ok(LAO_CH_BASE(kChan) + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(retune.carr_freq));
  bench.write_ok(LAO_CH_BASE(kChan) + LAO_CH_ST_CODE_RATE, retune.code_rate);
  bench.write_ok(LAO_CH_BASE(kChan) + LAO_CH_ST_SLEW, 0);
  bench.command(kChan, LAO_OP_RETUNE, 0x42, Expect::done());
  bench.wait_for([&] { return LAO_STATE_QUEUED(state_word(bench, kChan)) == 0; }, 4000, "evaluation");
  bench.run(300);
  run.model().retune(static_cast<int>(kChan), retune, run.model().samples_issued() - 1);
  if (run.now() + kEpoch / 4 > report_boundary + kEpoch) bench.fatal("retune armed too close to the boundary");
  run.read_state("with the retune armed");

  // the commit takes the update's boundary and the wipe stays off
  run.next_epoch();
  uint64_t commit = 0;
  for (const auto& item : run.model().take_commits()) {
    if (item.chan == static_cast<int>(kChan) && item.kind == lao::COMMIT_RETUNE && item.gen == 2) commit = item.time;
  }
  bench.check(run.model().generation(kChan) == 2 && !run.model().sec_wipe(kChan) && commit > report_boundary &&
                  commit < report_boundary + kEpoch + kEpoch / 4,
              "the model did not commit the retune with the wipe off on the boundary after %llu",
              static_cast<unsigned long long>(report_boundary));
  bench.wait_for([&] { return !bench.records.status[kChan].empty() && bench.records.status[kChan].back().tag == 0x42; },
                 20000, "the retune's completion");
  bench.check(bench.records.status[kChan].back().time == commit, "retune completed at %llu, committed at %llu",
              static_cast<unsigned long long>(bench.records.status[kChan].back().time),
              static_cast<unsigned long long>(commit));
  run.read_state("after the retune");
  run.expect_meas_wipe(run.measure(), false, false);

  const uint64_t resync_boundary = run.hunt_sync(2, 5);
  const unsigned search_dumps = run.gen_dumps_to_sync(2);
  bench.note("generation 2 synced on its dump %u", search_dumps);
  bench.check(resync_boundary != 0 && search_dumps <= 5, "generation 2 synced on dump %u", search_dumps);
  run.step_to(resync_boundary + kReportAfter);
  run.wait_sync_event(2);
  run.read_state("after the second sync report");
  run.wipe_comes_on(resync_boundary, false);
  run.finish({{1, kMode}, {2, kMode}});
}
