#include <cmath>
#include <cstdio>
#include <vector>

#include "lao_accept.h"

using tb::Bench;
using tb::Expect;

namespace {

// 40 Msps is the highest rate searched without a halfband stage. The samples are driven every
// three cycles, which the block cannot tell from a 120 Msps stream.
constexpr double kSampleRate = 40e6;
constexpr uint32_t kCodeLen = 10230;
constexpr double kCn0 = 42.0;
constexpr double kHandoffTolerance = 0.5;  // chips

// SEARCH
constexpr unsigned kBlocks = 2;
constexpr unsigned kBins = 1;
constexpr unsigned kCoherent = 4;     // code periods
constexpr unsigned kNoncoherent = 4;
constexpr double kBinSpacing = 125.0;  // Hz, no effect with one bin
constexpr uint32_t kRatio = 0x18;      // 1.5 in Q4.4

// The first capture starts once the 160 words of the pilot code have been read, between about 100
// and 430 samples after the CMD write. The aided phase is placed in the middle of the delay window,
// 256 samples from either end.
constexpr uint64_t kCaptureLead = 270;  // samples
constexpr double kWindowPlacement = 0.5;

struct AcqRecord {
  bool seen = false;
  uint64_t time_at = 0;
  uint16_t chip = 0;
  uint32_t frac = 0;
  int32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint16_t peak = 0, second = 0;
  unsigned delay = 0, bin = 0;
  bool detected = false, range_error = false;
  uint8_t tag = 0;
};

struct Trial {
  bool present = false;
  bool detected = false;
  bool correct = false;
  double handoff_error = 0.0;
  AcqRecord record;
};

uint32_t search_word() {
  return (kBlocks - 1) | ((kBins - 1) << 8) | ((kCoherent - 1) << 16) | ((kNoncoherent - 1) << 20) |
         (0u << 24) | (0u << 26) | (0u << 28);
}

void run_trial(Bench& bench, Trial& trial, unsigned number) {
  bench.reset(4);
  bench.run(4);
  tests::check_build(bench);
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(3) | LAO_INTAKE_HIST_LOG2(12));

  AcqRecord record;
  bench.sink.on_packet = [&](const std::vector<uint64_t>& words, uint64_t at) {
    bench.records.on_packet(words, at);
    if (LAO_HDR_TYPE(words[0]) != LAO_REC_ACQ || words.size() != 6) return;
    record.seen = true;
    record.time_at = words[1];
    record.chip = static_cast<uint16_t>(words[2] & 0x3FFF);
    record.frac = static_cast<uint32_t>(words[2] >> 32);
    record.carr_freq = static_cast<int32_t>(words[3]);
    record.code_rate = static_cast<uint32_t>(words[3] >> 32);
    record.peak = static_cast<uint16_t>(words[4]);
    record.second = static_cast<uint16_t>(words[4] >> 16);
    record.delay = static_cast<unsigned>((words[4] >> 32) & 0x3FF);
    record.bin = static_cast<unsigned>((words[4] >> 48) & 0x3F);
    record.detected = (words[4] >> 56) & 1;
    record.range_error = (words[4] >> 57) & 1;
    record.tag = static_cast<uint8_t>(words[5]);
  };

  // SIGNAL
  // Signal-absent trials search for a code that is not in the signal.
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const lao::ChannelCodes codes = lao::make_channel_codes(0xACC0 + number, kCodeLen, sec_len);
  const lao::ChannelCodes other = lao::make_channel_codes(0xAB5E + number, kCodeLen, sec_len);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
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
  // Aiding from the truth at the expected first capture sample, with a Doppler error of at most
  // 50 Hz. That costs at most 0.6 dB over a 4 ms coherent sum, so a single bin is searched.
  bench.wait_for([&] { return bench.samples.sent >= 2000; }, 10000, "samples before the command");
  const uint64_t capture = bench.samples.sent + kCaptureLead;
  const lao::NcoStart truth = generator.nco_start(capture);
  const double doppler_error = static_cast<double>((number * 37) % 101) - 50.0;
  const double rate = truth.code_rate / accept::kTwo32;
  const double window = 256.0 * kBlocks * rate;
  double first = truth.code_chip + truth.code_frac / accept::kTwo32 - kWindowPlacement * window;
  int sec_shift = 0;
  if (first < 0) {
    first += kCodeLen;
    sec_shift = -1;
  }
  const int32_t freq_error = static_cast<int32_t>(std::lround(doppler_error / kSampleRate * accept::kTwo32));
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_CODE_LEN, kCodeLen);
  bench.write_ok(base + LAO_CH_SEC_LEN, LAO_SEC_LEN(sec_len[0], sec_len[1], sec_len[2], sec_len[3]));
  bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(truth.carr_freq + freq_error));
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, truth.code_rate);
  bench.write_ok(base + LAO_CH_ST_ACQ_SEARCH, search_word());
  bench.write_ok(base + LAO_CH_ST_ACQ_START, static_cast<uint32_t>(first));
  bench.write_ok(base + LAO_CH_ST_ACQ_BIN,
                 static_cast<uint32_t>(std::lround(kBinSpacing / kSampleRate * accept::kTwo32)));
  bench.write_ok(base + LAO_CH_ST_ACQ_TEST, kRatio);
  uint8_t sec_phase[4];
  for (unsigned k = 0; k < 4; ++k) {
    sec_phase[k] = static_cast<uint8_t>((truth.sec_phase[k] + sec_shift + sec_len[k]) % sec_len[k]);
  }
  bench.write_ok(base + LAO_CH_ST_SEC_PHASE,
                 LAO_SEC_PHASE(sec_phase[0], sec_phase[1], sec_phase[2], sec_phase[3]));
  bench.write_ok(base + LAO_CH_ST_FLAGS, LAO_ST_FLAGS_SEC_VALID);
  bench.write_ok(base + LAO_CH_REC_EN, 0);
  const uint8_t tag = static_cast<uint8_t>(0xA0 + number % 64);
  bench.command(chan, LAO_OP_ACQUIRE, tag,
                trial.present ? Expect::accepted() : Expect::failed(LAO_RSN_NO_DETECTION));

  // about 4.2 ms of samples per capture and 160,000 cycles per pass
  const uint64_t limit = kNoncoherent * (3 * 4400 * 40 + kBins * kBlocks * 170000) + 200000;
  bench.wait_for([&] { return record.seen; }, limit, "the acquisition record");
  trial.record = record;
  bench.check(!record.range_error, "trial %u answered a range error", number);
  bench.check(record.tag == tag, "trial %u record tag 0x%02x, command 0x%02x", number, record.tag, tag);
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
  bench.note("ACQ trial %u signal %s: %s, peak %u second %u delay %u bin %u (aided delay %u), "
             "handoff error %+.3f chip",
             number, trial.present ? "present" : "absent", record.detected ? "detected" : "not detected",
             record.peak, record.second, record.delay, record.bin,
             static_cast<unsigned>(kWindowPlacement * 256 * kBlocks), trial.handoff_error);
  tests::drain_commands(bench, 0xEE);
  bench.sink.on_packet = [&bench](const std::vector<uint64_t>& words, uint64_t at) {
    bench.records.on_packet(words, at);
  };
}

}  // namespace

// Aided acquisition at 42 dB-Hz with the secondary phase supplied: at least 90 % detection with the
// handoff phase within half a chip of the truth, and at most 4 % false detections without the
// signal (45 of 50 and 2 of 50 at release length).
LAO_TEST(accept_acq, "accept-acq") {
  accept::line_buffered();
  const bool full = accept::full_length();
  const unsigned trials = full ? 50 : 1;
  if (full) bench.cycle_limit = UINT64_MAX;

  unsigned detections = 0, misplaced = 0, false_detections = 0;
  for (unsigned n = 0; n < trials; ++n) {
    Trial present;
    present.present = true;
    run_trial(bench, present, 2 * n);
    detections += present.correct;
    misplaced += present.detected && !present.correct;
    Trial absent;
    absent.present = false;
    run_trial(bench, absent, 2 * n + 1);
    false_detections += absent.detected;
  }
  const unsigned needed = (trials * 9 + 9) / 10;
  const unsigned allowed = trials * 2 / 50;
  bench.note("ACQ %u of %u detected (%u needed, %u more detected away from the truth), %u false "
             "detections in %u signal-absent runs (%u allowed)",
             detections, trials, needed, misplaced, false_detections, trials, allowed);
  bench.check(detections >= needed, "%u of %u detections, %u needed", detections, trials, needed);
  bench.check(false_detections <= allowed, "%u false detections, at most %u allowed", false_detections,
              allowed);
}
