#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <thread>
#include <vector>

#include "lao_acq_model.h"
#include "lao_codes.h"
#include "lao_model.h"
#include "lao_regs.h"
#include "lao_siggen.h"

namespace {

constexpr double kTwo32 = 4294967296.0;
constexpr double kSampleRate = 120e6;
constexpr double kCn0 = 42.0;
constexpr uint32_t kCodeLen = 10230;
constexpr unsigned kStages = 2;
constexpr unsigned kBlocks = 4;
constexpr unsigned kBins = 8;
constexpr double kBinSpacing = 125.0;
constexpr uint8_t kRatio = 0x18;
constexpr double kEdgeDelays = 64.0;
constexpr double kHandoffTolerance = 0.5;
constexpr unsigned kHandoffLead = 256;
constexpr uint64_t kCaptureNominal = 2270;  // samples
constexpr int kCaptureSpread = 165;         // samples either side

struct Outcome {
  bool detected = false;
  bool correct = false;
};

double uniform(uint64_t& state) { return double(lao::splitmix64(state) >> 11) * 0x1.0p-53; }

uint32_t search_word(unsigned coherent, unsigned steps) {
  return (kBlocks - 1) | ((kBins - 1) << 8) | ((coherent - 1) << 16) | ((steps - 1) << 20) | (kStages << 24);
}

// Searches of 1 to the largest step count on the bit-exact model, all on the same signal and
// captures. The truth is drawn within the window as in the release scenario, and the captures follow
// each other as the engine takes them, one capture and its passes per step.
std::vector<Outcome> trial(unsigned coherent, const std::vector<unsigned>& step_list, unsigned number,
                           bool present) {
  const unsigned most = *std::max_element(step_list.begin(), step_list.end());
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  const uint64_t base = 0xC0DE0000ull + 2ull * number + (present ? 0 : 1);
  const lao::ChannelCodes codes = lao::make_channel_codes(0xACC0000 + base, kCodeLen, sec_len);
  const lao::ChannelCodes other = lao::make_channel_codes(0xAB5E000 + base, kCodeLen, sec_len);
  uint64_t draw = 0x5EA4C000ull + base;

  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = -4000.0 + 8000.0 * uniform(draw);
  config.cn0 = kCn0;
  config.gain = 20.0;
  config.code_phase = uniform(draw) * kCodeLen;
  config.carrier_phase = uniform(draw);
  config.seed = 0x7000 + base;
  const lao::SignalGenerator generator(config, codes);

  // aiding on the nominal capture sample, the engine starting within the spread around it
  const lao::NcoStart truth = generator.nco_start(kCaptureNominal);
  const double rate = truth.code_rate / kTwo32;
  const double delay_chips = rate * (1u << kStages);
  const unsigned delays = 256 * kBlocks;
  const double doppler_error = (uniform(draw) * kBins - kBins / 2 - 0.5) * kBinSpacing;
  const double delay = kEdgeDelays + uniform(draw) * (delays - 2 * kEdgeDelays);
  const uint64_t t0 = kCaptureNominal - kCaptureSpread + uint64_t(uniform(draw) * (2 * kCaptureSpread + 1));
  double first = truth.code_chip + truth.code_frac / kTwo32 - delay * delay_chips;
  int sec_shift = 0;
  if (first < 0) {
    first += kCodeLen;
    sec_shift = -1;
  }
  const double freq_error = doppler_error / kSampleRate * kTwo32;
  const int32_t carr_freq = static_cast<int32_t>(truth.carr_freq - std::lround(freq_error));
  const uint32_t code_rate = static_cast<uint32_t>(int64_t(truth.code_rate) - std::lround(freq_error / 116.5));
  uint8_t sec_phase[4];
  for (unsigned k = 0; k < 4; ++k) {
    sec_phase[k] = static_cast<uint8_t>((truth.sec_phase[k] + sec_shift + sec_len[k]) % sec_len[k]);
  }
  const uint32_t bin_step = static_cast<uint32_t>(std::lround(kBinSpacing / kSampleRate * kTwo32));
  const lao::ChannelCodes& searched = present ? codes : other;
  lao::AcqCodes pilot;
  const auto request_of = [&](unsigned steps) {
    return lao::AcqRequest::from_registers(
        0, 0xA5, search_word(coherent, steps), static_cast<uint32_t>(first), static_cast<uint32_t>(carr_freq),
        bin_step, code_rate, kRatio, LAO_ST_FLAGS_SEC_VALID,
        LAO_SEC_PHASE(sec_phase[0], sec_phase[1], sec_phase[2], sec_phase[3]),
        LAO_SEC_LEN(sec_len[0], sec_len[1], sec_len[2], sec_len[3]), kCodeLen);
  };
  const lao::AcqRequest longest = request_of(most);
  pilot.primary = searched.primary[longest.pilot_code()];
  pilot.secondary = searched.secondary[longest.pilot_code()];

  // capture starts: each step waits for its 32 passes of one decimated sample per cycle, three
  // cycles to a sample
  lao::AcqModel timing(longest, 3);
  std::vector<uint64_t> captures;
  uint64_t start = t0;
  for (unsigned k = 0; k < most; ++k) {
    captures.push_back(start);
    const uint64_t length = timing.capture_length(start);
    const uint64_t pass_samples = ((length >> kStages) + 2000) / 3;
    start += length + kBins * kBlocks * pass_samples;
  }

  // Only the captured samples are generated, each capture by a generator started on the true
  // state of its first sample with noise of its own. The lengths above are taken before the model
  // knows its first capture, so a few samples more are generated than they add up to.
  const uint64_t end = captures.back() + timing.capture_length(captures.back()) + 64;
  std::vector<int8_t> xi(end), xq(end);
  for (unsigned k = 0; k < most; ++k) {
    const lao::Truth state = generator.truth(captures[k]);
    lao::SignalConfig piece = config;
    piece.code_phase = double(state.code_phase);
    piece.carrier_phase = double(state.carrier_phase - std::floor(state.carrier_phase));
    piece.seed = config.seed * 16 + k + 1;
    lao::SignalGenerator segment(piece, codes);
    const uint64_t stop = std::min<uint64_t>(end, captures[k] + timing.capture_length(captures[k]) + 64);
    int32_t dc_i = 0, dc_q = 0;
    for (uint64_t n = captures[k]; n < stop; ++n) {
      const lao::IqSample sample = segment.next();
      xi[n] = static_cast<int8_t>(lao::arith::requantize(lao::arith::dc_remove(sample.i, dc_i, 0), 3));
      xq[n] = static_cast<int8_t>(lao::arith::requantize(lao::arith::dc_remove(sample.q, dc_q, 0), 3));
    }
  }
  lao::AcqSamples samples;
  samples.i = xi.data();
  samples.q = xq.data();
  samples.first = 0;
  samples.count = end;

  std::vector<Outcome> outcomes;
  for (unsigned steps : step_list) {
    lao::AcqModel model(request_of(steps), 3);
    model.set_codes(pilot);
    const std::vector<uint64_t> mine(captures.begin(), captures.begin() + steps);
    if (model.range_error() || !model.search(mine, samples)) {
      std::printf("no search for coherent %u steps %u\n", coherent, steps);
      std::exit(1);
    }
    Outcome outcome;
    const uint64_t time_at = model.capture_end() + kHandoffLead + 64;
    const lao::AcqResult result = model.result(time_at);
    outcome.detected = result.detected;
    if (result.detected && present) {
      const lao::Truth now = generator.truth(time_at);
      double error = result.code_chip + result.code_frac / kTwo32 - (now.chip + now.chip_fraction);
      if (error > kCodeLen / 2.0) error -= kCodeLen;
      if (error < -(kCodeLen / 2.0)) error += kCodeLen;
      outcome.correct = std::fabs(error) <= kHandoffTolerance;
    }
    outcomes.push_back(outcome);
  }
  return outcomes;
}

}  // namespace

// acq_curve COHERENT TRIALS JOBS STEPS...
// Detection and false-detection rates of aided acquisition at 42 dB-Hz for each step count, on
// TRIALS searches with the signal and TRIALS without. A detection with the signal counts only at the
// right phase, and any detection without it is false. The fewest steps with at least 95 % detections
// and at most 1 % false detections are chosen.
int main(int argc, char** argv) {
  if (argc < 5) {
    std::printf("usage: acq_curve COHERENT TRIALS JOBS STEPS...\n");
    return 1;
  }
  const unsigned coherent = unsigned(std::atoi(argv[1]));
  const unsigned trials = unsigned(std::atoi(argv[2]));
  const unsigned jobs = unsigned(std::atoi(argv[3]));
  std::vector<unsigned> step_list;
  for (int n = 4; n < argc; ++n) step_list.push_back(unsigned(std::atoi(argv[n])));
  std::sort(step_list.begin(), step_list.end());

  const size_t points = step_list.size();
  std::vector<std::atomic<unsigned>> detected(points), misplaced(points), false_detected(points);
  std::atomic<unsigned> next{0}, done{0};
  std::vector<std::thread> workers;
  for (unsigned j = 0; j < jobs; ++j) {
    workers.emplace_back([&] {
      for (unsigned n = next++; n < trials; n = next++) {
        const auto with = trial(coherent, step_list, n, true);
        const auto without = trial(coherent, step_list, n, false);
        for (size_t p = 0; p < points; ++p) {
          detected[p] += with[p].correct;
          misplaced[p] += with[p].detected && !with[p].correct;
          false_detected[p] += without[p].detected;
        }
        const unsigned finished = ++done;
        if (finished % 100 == 0) {
          for (size_t p = 0; p < points; ++p) {
            std::printf("after about %u trial pairs, steps %u: %u detected, %u false\n", finished, step_list[p],
                        detected[p].load(), false_detected[p].load());
          }
          std::fflush(stdout);
        }
      }
    });
  }
  for (auto& worker : workers) worker.join();

  bool chosen = false;
  for (size_t p = 0; p < points; ++p) {
    const double detection = 100.0 * detected[p] / trials;
    const double false_rate = 100.0 * false_detected[p] / trials;
    const bool meets = detection >= 95.0 && false_rate <= 1.0;
    std::printf("CURVE coherent %u ms steps %u: detected %u of %u (%.1f %%), %u misplaced, "
                "false %u of %u (%.1f %%)%s\n",
                coherent, step_list[p], detected[p].load(), trials, detection, misplaced[p].load(),
                false_detected[p].load(), trials, false_rate, meets ? ", meets the goal" : "");
    if (meets && !chosen) {
      std::printf("CHOSEN coherent %u ms steps %u\n", coherent, step_list[p]);
      chosen = true;
    }
  }
  std::printf(chosen ? "PASSED\n" : "FAILED\n");
  return chosen ? 0 : 1;
}
