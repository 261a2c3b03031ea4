#include <algorithm>
#include <cmath>
#include <cstdio>
#include <vector>

#include "lao_accept.h"

using tb::Bench;
using tb::Expect;

namespace {

// SCENARIOS
// The shortened scenario searches at 40 Msps, the highest rate without a halfband stage, with one
// bin and 512 delays around the true phase. The release scenario searches at 120 Msps through both
// stages with the window a user sets for aided acquisition (1,024 delays, 8 bins of 125 Hz) and
// draws the true phase and Doppler in it for every trial. Its 4 ms coherent length and 5
// noncoherent steps are the fewest steps that met 95 % detection and 1 % false detection on the
// acquisition model (make model-acq-curve). Samples are driven every three cycles at
// either rate, which the block cannot tell apart.
struct Scenario {
  double sample_rate;
  unsigned stages;
  unsigned blocks;
  unsigned bins;
  unsigned coherent;      // code periods
  unsigned noncoherent;
  double bin_spacing;     // Hz
  uint8_t ratio;          // Q4.4
  bool random_truth;
};

constexpr Scenario kShort = {40e6, 0, 2, 1, 4, 4, 125.0, 0x18, false};
constexpr Scenario kRelease = {120e6, 2, 4, 8, 4, 5, 125.0, 0x18, true};

constexpr uint32_t kCodeLen = 10230;
constexpr double kCn0 = 42.0;
constexpr double kHandoffTolerance = 0.5;  // chips

// The first capture starts once the 160 words of the pilot code have been read, between about 100
// and 430 samples after the CMD write. The aided phase is placed at least 64 delays inside the
// window, which covers that spread with two stages.
constexpr uint64_t kCaptureLead = 270;  // samples
constexpr double kEdgeDelays = 64.0;

using tb::AcqRecord;

struct Trial {
  bool present = false;
  bool detected = false;
  bool correct = false;
  double handoff_error = 0.0;
  double doppler_error = 0.0;  // Hz, aided against true
  double delay = 0.0;          // true phase in delays from the window start
  AcqRecord record;
};

uint32_t search_word(const Scenario& scenario) {
  return (scenario.blocks - 1) | ((scenario.bins - 1) << 8) | ((scenario.coherent - 1) << 16) |
         ((scenario.noncoherent - 1) << 20) | (scenario.stages << 24) | (0u << 26) | (0u << 28);
}

double uniform(uint64_t& state) { return double(lao::splitmix64(state) >> 11) * 0x1.0p-53; }

void run_trial(Bench& bench, const Scenario& scenario, Trial& trial, unsigned number) {
  bench.reset(4);
  bench.run(4);
  tests::check_build(bench);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(3) | LAO_INTAKE_HIST_LOG2(12));

  bool seen = false;
  AcqRecord record;
  bench.sink.on_packet = [&](const std::vector<uint64_t>& words, uint64_t at) {
    const unsigned chan = LAO_HDR_CHAN(words[0]) & 31;
    const size_t before = bench.records.acq[chan].size();
    bench.records.on_packet(words, at);
    if (bench.records.acq[chan].size() > before) {
      seen = true;
      record = bench.records.acq[chan].back();
    }
  };

  // SIGNAL
  // Signal-absent trials search for a code that is not in the signal.
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0xACC0 + number, kCodeLen, sec_len);
  const lao::ChannelCodes other = lao::make_channel_codes(0xAB5E + number, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = scenario.sample_rate;
  config.doppler = -3000.0 + 97.0 * number;
  config.cn0 = kCn0;
  config.gain = 20.0;
  config.code_phase = 1500.0 + 71.3 * number;
  config.carrier_phase = 0.19 * number;
  config.seed = 7000 + number;
  lao::SignalGenerator generator(config, codes);

  const unsigned chan = number % bench.build.channels();
  tests::load_codes(bench, chan, trial.present ? codes : other);

  bench.samples.sent = 0;
  bench.samples.source = [&](int8_t& i, int8_t& q) {
    const lao::IqSample sample = generator.next();
    i = sample.i;
    q = sample.q;
  };
  bench.samples.spacing = 3;

  // AIDING
  // The shortened scenario aids with the true phase in the middle of the window and a Doppler error
  // of at most 50 Hz, which costs at most 0.6 dB over 4 ms, so one bin is searched. The release
  // scenario draws the error across the eight bins and the phase across the delays.
  bench.wait_for([&] { return bench.samples.sent >= 2000; }, 10000, "samples before the command");
  const uint64_t capture = bench.samples.sent + kCaptureLead;
  const lao::NcoStart truth = generator.nco_start(capture);
  const double rate = truth.code_rate / accept::kTwo32;
  const double delay_chips = rate * (1u << scenario.stages);
  const unsigned delays = 256 * scenario.blocks;
  uint64_t draw = 0xACDA7A00ull + number;
  if (scenario.random_truth) {
    const double half = scenario.bins / 2;
    trial.doppler_error = (uniform(draw) * scenario.bins - half - 0.5) * scenario.bin_spacing;
    trial.delay = kEdgeDelays + uniform(draw) * (delays - 2 * kEdgeDelays);
  } else {
    trial.doppler_error = static_cast<double>((number * 37) % 101) - 50.0;
    trial.delay = 0.5 * delays;
  }
  // the true phase sits trial.delay delays into the window, not always in its middle
  const tests::SearchStart start = tests::search_start(truth, trial.delay * delay_chips, kCodeLen, sec_len);
  const double freq_error = trial.doppler_error / scenario.sample_rate * accept::kTwo32;
  const int32_t carr_freq = static_cast<int32_t>(truth.carr_freq - std::lround(freq_error));
  const uint32_t code_rate =
      scenario.random_truth ? static_cast<uint32_t>(int64_t(truth.code_rate) - std::lround(freq_error / 116.5))
                            : truth.code_rate;
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_CODE_LEN, kCodeLen);
  bench.write_ok(base + LAO_CH_SEC_LEN, LAO_SEC_LEN(sec_len[0], sec_len[1], sec_len[2], sec_len[3]));
  bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(carr_freq));
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, code_rate);
  bench.write_ok(base + LAO_CH_ST_ACQ_SEARCH, search_word(scenario));
  bench.write_ok(base + LAO_CH_ST_ACQ_START, start.chip);
  bench.write_ok(base + LAO_CH_ST_ACQ_BIN,
                 static_cast<uint32_t>(std::lround(scenario.bin_spacing / scenario.sample_rate * accept::kTwo32)));
  bench.write_ok(base + LAO_CH_ST_ACQ_TEST, scenario.ratio);
  bench.write_ok(base + LAO_CH_ST_SEC_PHASE,
                 LAO_SEC_PHASE(start.sec_phase[0], start.sec_phase[1], start.sec_phase[2], start.sec_phase[3]));
  bench.write_ok(base + LAO_CH_ST_FLAGS, LAO_ST_FLAGS_SEC_VALID);
  bench.write_ok(base + LAO_CH_REC_EN, 0);
  const uint8_t tag = static_cast<uint8_t>(0xA0 + number % 64);
  const unsigned compared = bench.acq.compared();
  const unsigned mismatches = bench.acq.mismatches();
  bench.command(chan, LAO_OP_ACQUIRE, tag,
                trial.present ? Expect::accepted() : Expect::failed(LAO_RSN_NO_DETECTION));

  // captures of the coherent length and passes of one decimated sample per cycle
  const uint64_t capture_cycles = 3 * uint64_t(scenario.coherent) * 1050 * scenario.sample_rate / 1e6;
  const uint64_t pass_cycles = capture_cycles / (3 << scenario.stages) + 2000;
  const uint64_t limit =
      scenario.noncoherent * (capture_cycles + scenario.bins * scenario.blocks * pass_cycles) * 5 / 4 + 200000;
  bench.wait_for([&] { return seen; }, limit, "the acquisition record");
  trial.record = record;
  bench.check(!record.range_error, "trial %u answered a range error", number);
  bench.check(record.tag == tag, "trial %u record tag 0x%02x, command 0x%02x", number, record.tag, tag);
  bench.check(bench.acq.compared() == compared + 1 && bench.acq.mismatches() == mismatches,
              "trial %u: %u records compared with the acquisition model, %u mismatches", number,
              bench.acq.compared() - compared, bench.acq.mismatches() - mismatches);
  trial.detected = record.detected;
  if (record.detected) {
    trial.handoff_error = accept::code_error(generator, record.time_at, record.chip, record.frac);
    trial.correct = trial.present && std::fabs(trial.handoff_error) <= kHandoffTolerance;
  }

  // a detection hands the channel over to tracking, which the release ends
  bench.wait_for([&] { return bench.records.all_complete(); }, 20000, "the acquire completion");
  bench.samples.spacing = 0;
  bench.samples.source = nullptr;
  bench.run(200);
  bench.check(bench.read(LAO_DROP_ACQ) == 0, "acquisition records dropped");
  bench.check(bench.read(LAO_ACQ_COUNT) == 1, "ACQ_COUNT %u after one search", bench.read(LAO_ACQ_COUNT));
  bench.note("ACQ trial %u signal %s: %s, peak %u second %u delay %u bin %u (true delay %.1f, Doppler "
             "%+.0f Hz from the aiding), handoff error %+.3f chip",
             number, trial.present ? "present" : "absent", record.detected ? "detected" : "not detected",
             record.peak, record.second, record.delay, record.bin, trial.delay, trial.doppler_error,
             trial.handoff_error);
  std::printf("ACQ-TRIAL %u %s %s\n", number, trial.present ? "present" : "absent",
              !record.detected ? "missed" : (trial.present && !trial.correct ? "misplaced" : "detected"));
  tests::drain_commands(bench, 0xEE);
  bench.sink.on_packet = [&bench](const std::vector<uint64_t>& words, uint64_t at) {
    bench.records.on_packet(words, at);
  };
}

}  // namespace

// Aided acquisition at 42 dB-Hz with the secondary phase supplied: at least 90 % detection with the
// handoff phase within half a chip of the truth, and at most 4 % false detections without the
// signal (45 of 50 and 2 of 50 at release length). At release length +first and +count select a
// batch of trial pairs, whose counts make accept-acq-full adds up.
LAO_TEST(accept_acq, "accept-acq") {
  accept::line_buffered();
  const bool full = accept::full_length();
  const Scenario& scenario = full ? kRelease : kShort;
  const unsigned total = full ? 50 : 1;
  const unsigned first = static_cast<unsigned>(tb::plusarg_u64("first", 0));
  const unsigned count = static_cast<unsigned>(tb::plusarg_u64("count", total));
  const bool batch = first != 0 || count != total;
  if (full) bench.cycle_limit = UINT64_MAX;

  unsigned detections = 0, misplaced = 0, false_detections = 0;
  for (unsigned n = first; n < first + count && n < total; ++n) {
    Trial present;
    present.present = true;
    run_trial(bench, scenario, present, 2 * n);
    detections += present.correct;
    misplaced += present.detected && !present.correct;
    Trial absent;
    absent.present = false;
    run_trial(bench, scenario, absent, 2 * n + 1);
    false_detections += absent.detected;
  }
  const unsigned trials = std::min(first + count, total) - std::min(first, total);
  const unsigned needed = (trials * 9 + 9) / 10;
  const unsigned allowed = trials * 2 / 50;
  bench.note("ACQ %u of %u detected (%u more detected away from the truth), %u false detections in %u "
             "signal-absent runs, %u records compared with the acquisition model",
             detections, trials, misplaced, false_detections, trials, bench.acq.compared());
  if (batch) return;
  bench.check(detections >= needed, "%u of %u detections, %u needed", detections, trials, needed);
  bench.check(false_detections <= allowed, "%u false detections, at most %u allowed", false_detections,
              allowed);
}
