#include "lao_acq_model.h"

#include <algorithm>
#include <cstdlib>

#include "lao_model.h"

namespace lao {

namespace {

constexpr uint64_t kTwo32 = uint64_t(1) << 32;
constexpr uint32_t kSnapshotSamples = 163840;
constexpr int64_t kRateStepScale = 144010;  // round(2^25 / 233)
constexpr unsigned kHandoffLead = 256;
constexpr unsigned kCorrelators = 256;

int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) --quotient;
  return quotient;
}

int requantized(int value) {
  const int magnitude = std::abs(value) >= 8 ? 3 : 1;
  return value < 0 ? -magnitude : magnitude;
}

// One halfband stage on one component
std::vector<int> halfband(const std::vector<int>& input) {
  const size_t outputs = input.size() / 2;
  std::vector<int> output(outputs);
  const auto at = [&input](int64_t n) { return n < 0 ? 0 : input[size_t(n)]; };
  for (size_t m = 0; m < outputs; ++m) {
    const int64_t base = 2 * int64_t(m);
    const int y = -at(base + 1) + 9 * at(base - 1) + 16 * at(base - 2) + 9 * at(base - 3) - at(base - 5);
    output[m] = (y + 16) >> 5;
  }
  return output;
}

unsigned bit_length(uint64_t value) {
  unsigned bits = 0;
  while (value) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

}  // namespace

// REQUEST

AcqRequest AcqRequest::from_registers(unsigned chan, uint8_t tag, uint32_t search, uint32_t start,
                                      uint32_t carr_freq, uint32_t bin_step, uint32_t code_rate,
                                      uint32_t test, uint32_t flags, uint32_t sec_phase,
                                      uint32_t sec_len, uint32_t code_len) {
  AcqRequest request;
  request.chan = chan;
  request.tag = tag;
  request.blocks_m1 = search & 3;
  request.bins_m1 = (search >> 8) & 0x3F;
  request.tcoh_m1 = (search >> 16) & 3;
  request.nnc_m1 = (search >> 20) & 7;
  request.stages = (search >> 24) & 3;
  request.sideband = (search >> 26) & 1;
  request.mode = (search >> 28) & 3;
  request.start_chip = start & 0x3FFF;
  request.carr_freq = int32_t(carr_freq);
  request.bin_step = int32_t(bin_step);
  request.code_rate = code_rate;
  request.ratio = uint8_t(test);
  request.sec_valid = flags & 1;
  const unsigned shift = request.sideband ? 24 : 8;
  request.sec_phase = (sec_phase >> shift) & 0x7F;
  request.sec_len = (sec_len >> shift) & 0xFF;
  request.code_len = code_len & 0x7FFF;
  return request;
}

// DERIVED QUANTITIES AND RANGE CHECKS

AcqModel::AcqModel(const AcqRequest& request, unsigned num_channels) : request_(request) {
  const AcqRequest& q = request_;
  const int64_t sigma = q.sideband ? 1 : -1;
  const uint64_t rate = q.code_rate;
  const uint64_t offset = rate + (rate >> 1);
  mix_word_ = uint32_t(int64_t(q.carr_freq) + sigma * int64_t(offset));
  rate_step_ = int32_t((int64_t(q.bin_step) * kRateStepScale) >> 24);
  half_ = bins() / 2;

  const uint64_t largest = uint64_t(half_) * uint64_t(std::llabs(rate_step_));
  const uint64_t length = q.code_len;
  const uint64_t scale = uint64_t(1) << q.stages;
  const uint64_t periods = q.tcoh_m1 + 1;
  bool bad = q.chan >= num_channels;
  bad = bad || length == 0 || length > 16384;
  bad = bad || q.start_chip >= length;
  bad = bad || (q.sec_valid && (q.sec_len == 0 || q.sec_len > 128 || q.sec_phase >= q.sec_len));
  bad = bad || q.stages == 3 || q.mode == 3;
  bad = bad || largest >= rate;
  bad = bad || (rate + largest) * scale >= (uint64_t(1) << 32);
  bad = bad || periods * length * kTwo32 > 163839 * rate * scale;
  bad = bad || uint64_t(blocks()) * 256 * (rate + largest) * scale > length * kTwo32;
  bad = bad || largest >= 32 * length;
  range_error_ = bad;
}

unsigned AcqModel::group_delay() const {
  static const unsigned delay[3] = {0, 2, 6};
  return request_.stages < 3 ? delay[request_.stages] : 0;
}

int32_t AcqModel::bin_rate_offset(unsigned bin) const {
  return int32_t((int64_t(bin) - int64_t(half_)) * rate_step_);
}

uint32_t AcqModel::bin_rate(unsigned bin) const {
  return uint32_t(int64_t(request_.code_rate) + bin_rate_offset(bin));
}

int32_t AcqModel::bin_freq(unsigned bin) const {
  const uint32_t offset = uint32_t((int64_t(bin) - int64_t(half_)) * int64_t(request_.bin_step));
  return int32_t(uint32_t(request_.carr_freq) + offset);
}

uint32_t AcqModel::bin_wipe_word(unsigned bin) const {
  const int64_t sigma = request_.sideband ? 1 : -1;
  const uint32_t carrier = uint32_t((int64_t(bin) - int64_t(half_)) * int64_t(request_.bin_step));
  const int64_t rate = bin_rate_offset(bin);
  const int64_t word = int64_t(carrier) + sigma * (rate + (rate >> 1));
  return uint32_t(uint64_t(word) << request_.stages);
}

// CODE PHASES

// Adds a signed number of chips times 2^32, with one conditional wrap at L.
void AcqModel::add(AcqPhase& phase, int64_t chips_2_32) const {
  const int64_t length = request_.code_len;
  const int64_t total = phase.chip * int64_t(kTwo32) + int64_t(phase.frac) + chips_2_32;
  int64_t chip = floor_div(total, int64_t(kTwo32));
  phase.frac = uint32_t(uint64_t(total));
  const uint32_t sec_len = request_.sec_len ? request_.sec_len : 1;
  if (chip >= length) {
    chip -= length;
    phase.sec = (phase.sec + 1) % sec_len;
  } else if (chip < 0) {
    chip += length;
    phase.sec = (phase.sec + sec_len - 1) % sec_len;
  }
  phase.chip = chip;
}

AcqPhase AcqModel::realtime_phase(uint64_t t) const {
  const unsigned __int128 total =
      ((unsigned __int128)request_.start_chip << 32) + (unsigned __int128)(t - t0_) * request_.code_rate;
  const uint64_t chips = uint64_t(total >> 32);
  AcqPhase phase;
  phase.chip = int64_t(chips % request_.code_len);
  phase.frac = uint32_t(total);
  if (request_.sec_valid) {
    phase.sec = uint32_t((request_.sec_phase + chips / request_.code_len) % request_.sec_len);
  }
  return phase;
}

uint64_t AcqModel::capture_length(uint64_t start) const {
  const uint64_t count = uint64_t(request_.tcoh_m1 + 1) * request_.code_len * kTwo32;
  const uint64_t needed = count - realtime_phase(start).frac;
  return (needed + request_.code_rate - 1) / request_.code_rate;
}

// CAPTURE
// Mixer, halfband stages and 2-bit requantization of one capture.

void AcqModel::capture(uint64_t start, const AcqSamples& samples, std::vector<int8_t>& xi,
                       std::vector<int8_t>& xq) const {
  const uint64_t inputs = capture_length(start);
  std::vector<int> ui(inputs), uq(inputs);
  uint32_t theta = 0;
  for (uint64_t n = 0; n < inputs; ++n) {
    const uint64_t index = start + n - samples.first;
    const arith::Pair wiped = arith::wipe(samples.i[index], samples.q[index], int(theta >> 28));
    ui[n] = wiped.i;
    uq[n] = wiped.q;
    theta += mix_word_;
  }
  for (unsigned stage = 0; stage < request_.stages; ++stage) {
    ui = halfband(ui);
    uq = halfband(uq);
  }
  const size_t decimated = size_t(inputs >> request_.stages);
  xi.resize(decimated);
  xq.resize(decimated);
  for (size_t m = 0; m < decimated; ++m) {
    xi[m] = int8_t(requantized(ui[m]));
    xq[m] = int8_t(requantized(uq[m]));
  }
}

// SEARCH PASS
// One bin and code block over the snapshot, added into the grid.

void AcqModel::pass(unsigned step, uint64_t start, unsigned bin, unsigned block,
                    const std::vector<int8_t>& xi, const std::vector<int8_t>& xq) {
  const size_t count = xi.size();
  const uint32_t length = request_.code_len;
  const uint32_t sec_len = request_.sec_len ? request_.sec_len : 1;
  const int64_t rate_offset = bin_rate_offset(bin);
  const uint64_t decimated_rate = uint64_t(bin_rate(bin)) << request_.stages;

  // replay code NCO
  AcqPhase phase = realtime_phase(start);
  add(phase, rate_offset * int64_t(start - t0_));
  add(phase, int64_t(block) * kCorrelators * int64_t(decimated_rate));
  std::vector<int8_t> replica(count + kCorrelators - 1);
  uint64_t chip = uint64_t(phase.chip);
  uint64_t frac = phase.frac;
  uint32_t sec = phase.sec;
  for (size_t i = 0; i < replica.size(); ++i) {
    int value = codes_.primary[chip] ? -1 : 1;
    if (request_.sec_valid && codes_.secondary[sec]) value = -value;
    replica[i] = int8_t(value);
    frac += decimated_rate;
    if (frac >= kTwo32) {
      frac -= kTwo32;
      if (++chip == length) {
        chip = 0;
        sec = (sec + 1) % sec_len;
      }
    }
  }

  // bin wipeoff
  std::vector<int16_t> wi(count), wq(count);
  const uint32_t word = bin_wipe_word(bin);
  uint32_t phi = 0;
  for (size_t m = 0; m < count; ++m) {
    const arith::Pair wiped = arith::wipe(xi[m], xq[m], int(phi >> 28));
    wi[m] = int16_t(wiped.i);
    wq[m] = int16_t(wiped.q);
    phi += word;
  }

  // correlators and grid
  const unsigned shift = bit_length(count);
  uint32_t* cells = &grid_[(size_t(bin) * blocks() + block) * kCorrelators];
  for (unsigned n = 0; n < kCorrelators; ++n) {
    const int8_t* chips = &replica[n];
    int32_t sum_i = 0, sum_q = 0;
    for (size_t m = 0; m < count; ++m) {
      sum_i += wi[m] * chips[m];
      sum_q += wq[m] * chips[m];
    }
    const uint64_t energy = (uint64_t(int64_t(sum_i) * sum_i) + uint64_t(int64_t(sum_q) * sum_q)) >> shift;
    const uint64_t total = (step == 0 ? 0 : cells[n]) + energy;
    cells[n] = uint32_t(std::min<uint64_t>(total, 65535));
  }
}

bool AcqModel::search(const std::vector<uint64_t>& captures, const AcqSamples& samples) {
  if (range_error_ || captures.size() != steps()) return range_error_;
  t0_ = captures.front();
  for (unsigned k = 0; k < steps(); ++k) {
    const uint64_t end = captures[k] + capture_length(captures[k]);
    if (captures[k] < samples.first || end > samples.first + samples.count) return false;
    if (((end - captures[k]) >> request_.stages) > kSnapshotSamples) return false;
  }
  if (codes_.primary.size() < request_.code_len) return false;
  if (request_.sec_valid && codes_.secondary.size() < request_.sec_len) return false;

  grid_.assign(size_t(bins()) * blocks() * kCorrelators, 0);
  std::vector<int8_t> xi, xq;
  for (unsigned k = 0; k < steps(); ++k) {
    capture(captures[k], samples, xi, xq);
    for (unsigned bin = 0; bin < bins(); ++bin) {
      for (unsigned block = 0; block < blocks(); ++block) pass(k, captures[k], bin, block, xi, xq);
    }
    capture_end_ = captures[k] + capture_length(captures[k]);
  }
  decide();
  return true;
}

// PEAK AND DETECTION

void AcqModel::decide() {
  const unsigned delays = blocks() * kCorrelators;
  peak_ = 0;
  peak_delay_ = 0;
  peak_bin_ = 0;
  bool first = true;
  for (unsigned bin = 0; bin < bins(); ++bin) {
    for (unsigned delay = 0; delay < delays; ++delay) {
      const uint32_t value = grid_[size_t(bin) * delays + delay];
      if (first || value > peak_) {
        peak_ = value;
        peak_delay_ = delay;
        peak_bin_ = bin;
        first = false;
      }
    }
  }
  second_ = 0;
  for (unsigned bin = 0; bin < bins(); ++bin) {
    for (unsigned delay = 0; delay < delays; ++delay) {
      const bool inside = std::abs(int(delay) - int(peak_delay_)) <= 2 && std::abs(int(bin) - int(peak_bin_)) <= 1;
      if (!inside) second_ = std::max(second_, grid_[size_t(bin) * delays + delay]);
    }
  }
  detected_ = uint64_t(peak_) * 16 >= uint64_t(request_.ratio) * second_;
}

// RESULT AND HANDOFF

AcqResult AcqModel::result(uint64_t time_at) const {
  AcqResult result;
  result.chan = request_.chan;
  result.tag = request_.tag;
  if (range_error_) {
    result.range_err = true;
    return result;
  }
  result.detected = detected_;
  result.peak = peak_;
  result.second = second_;
  result.peak_delay = peak_delay_;
  result.peak_bin = peak_bin_;
  if (!detected_) return result;

  const int64_t rate_offset = bin_rate_offset(peak_bin_);
  const int64_t rate = bin_rate(peak_bin_);
  AcqPhase phase = realtime_phase(time_at - kHandoffLead);
  add(phase, int64_t(request_.code_rate) * kHandoffLead);
  add(phase, int64_t(peak_delay_) * (rate << request_.stages));
  add(phase, int64_t(group_delay()) * rate);
  add(phase, rate_offset * int64_t(time_at - t0_));
  result.code_chip = uint32_t(phase.chip);
  result.code_frac = phase.frac;
  result.carr_freq = bin_freq(peak_bin_);
  result.code_rate = uint32_t(rate);
  result.time_at = time_at;
  return result;
}

}  // namespace lao
