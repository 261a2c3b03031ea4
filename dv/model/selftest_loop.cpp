#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "lao_codes.h"
#include "lao_float.h"
#include "lao_loop_model.h"
#include "lao_model.h"
#include "lao_siggen.h"

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string format(const char* pattern, double a, double b = 0.0, double c = 0.0) {
  char text[256];
  std::snprintf(text, sizeof(text), pattern, a, b, c);
  return text;
}

uint64_t next_random(uint64_t& state) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

constexpr double PI = 3.14159265358979323846;

// RESET GAINS

void test_reset_gains() {
  lao::ChannelSettings reset;
  lao::LoopSettings gains(reset);
  const double update = 1e-3;

  // Third-order PLL with a3 = 1.1, b3 = 2.4 at 10 Hz
  double a3 = 1.1, b3 = 2.4;
  double bn_over_w0 = (a3 * b3 * b3 + a3 * a3 - b3) / (4.0 * (a3 * b3 - 1.0));
  double w0 = 10.0 / bn_over_w0;
  check(std::abs(gains.k1 - b3 * w0 * update * 65536.0) <= 1.0, "K1 for a 10 Hz PLL");
  check(std::abs(gains.k2 - a3 * std::pow(w0 * update, 2) * 16777216.0) <= 1.0, "K2 for a 10 Hz PLL");
  check(std::abs(gains.k3 / (std::pow(w0 * update, 3) * 4294967296.0) - 1.0) < 1e-3, "K3 for a 10 Hz PLL");

  double bn_dll = 5.0;
  check(std::abs(gains.c1 - 4.0 * bn_dll * update / (1.0 + 2.0 * bn_dll * update) * 65536.0) <= 1.0,
        "C1 for a 5 Hz DLL");
  check(gains.c2 == 0 && gains.f1 == 2048, "first-order DLL and FLL gain");
  check(std::abs(gains.aid - 4194304.0 / 116.5) <= 1.0, "carrier aiding ratio");
  check(gains.wl == 5 && gains.sync_th == 80, "window and sync threshold");
  check(std::abs(gains.pth - 256.0 * std::log2(1.6467602581 / 0.5)) <= 1.0 &&
            std::abs(gains.fth - 65536.0 / 32.0) <= 1.0 && std::abs(gains.cth - 0.35 * 65536.0) <= 1.0,
        "lock thresholds");

  const uint32_t words[6] = {0x0BB707D5u, 0x080022C0u, 0x00000512u, 0x50058CA3u, 0x080001B8u, 0x2400599Au};
  bool same = true;
  for (int n = 0; n < 6; ++n) same = same && reset.loop[n] == words[n];
  check(same && reset.loop[6] == 0 && reset.loop[7] == 0, "reset loop words");
}

// CORDIC, DIVISION AND LOGARITHM

void test_cordic() {
  uint64_t state = 17;
  int worst_angle = 0;
  double worst_gain = 0.0;
  for (int trial = 0; trial < 200000; ++trial) {
    int shift = 16 + int(next_random(state) % 24);
    int64_t x = int64_t(next_random(state) >> (64 - shift)) - (int64_t(1) << (shift - 1));
    int64_t y = int64_t(next_random(state) >> (64 - shift)) - (int64_t(1) << (shift - 1));
    double length = std::hypot(double(x), double(y));
    if (length < 65536.0) continue;
    lao::loop::Vector v = lao::loop::cordic(x, y);
    double angle = std::atan2(double(y), double(x)) / (2.0 * PI) * 65536.0;
    int error = int(std::lround(std::remainder(v.phi - angle, 65536.0)));
    worst_angle = std::max(worst_angle, std::abs(error));
    worst_gain = std::max(worst_gain, std::abs(double(v.magnitude) / length / 1.6467602581 - 1.0));
  }
  check(worst_angle <= 4, "CORDIC angle within 4 / 2^16 cycle", std::to_string(worst_angle));
  check(worst_gain < 1e-3, "CORDIC magnitude gain 1.6468", format("%g", worst_gain));

  lao::loop::Vector negative = lao::loop::cordic(-(int64_t(1) << 39), 0);
  check(std::abs(std::abs(negative.phi) - 32768) <= 2 && negative.magnitude > 0, "CORDIC half cycle");
}

void test_divide() {
  uint64_t state = 23;
  bool ok = true;
  for (int trial = 0; trial < 500000; ++trial) {
    int64_t y = int64_t(next_random(state) % (uint64_t(1) << 41)) * ((trial & 1) ? -1 : 1);
    int64_t x = int64_t(next_random(state) % (uint64_t(1) << (1 + trial % 27)));
    __int128 magnitude = y < 0 ? -__int128(y) : __int128(y);
    __int128 quotient = x == 0 ? ((__int128(1) << 28) - 1) : magnitude / x;
    if (quotient > (__int128(1) << 28) - 1) quotient = (__int128(1) << 28) - 1;
    int64_t expected = int64_t(quotient) * (y < 0 ? -1 : 1);
    if (y == 0 && x != 0) expected = 0;
    if (lao::loop::divide(y, x) != expected) ok = false;
  }
  check(ok, "DIV against exact division");
  check(lao::loop::divide(int64_t(1) << 35, 0x1800) == 5592405, "half subcarrier period at ratio 1.5");
}

void test_log2() {
  double worst = 0.0;
  for (uint64_t v = 1; v < (1u << 20); ++v) {
    worst = std::max(worst, std::abs(lao::loop::log2_88(v) - 256.0 * std::log2(double(v))));
  }
  uint64_t state = 31;
  for (int trial = 0; trial < 100000; ++trial) {
    uint64_t v = next_random(state) >> (12 + trial % 40);
    if (v == 0) continue;
    worst = std::max(worst, std::abs(lao::loop::log2_88(v) - 256.0 * std::log2(double(v))));
  }
  // Sixteen correction steps leave at most about 4.4 / 256 of slope error within a step
  check(worst < 5.0, "L2 within 5 / 256 of log2", format("%g", worst));
  check(lao::loop::log2_88(0) == 0, "L2 of zero");
}

// A triangular correlation makes d equal to the code error.
void test_code_error() {
  double worst = 0.0;
  for (int half : {8, 13, 32, 64, 128}) {
    double h = half / 256.0;
    for (double scale : {1e5, 3e7, 4e11}) {
      for (int step = -20; step <= 20; ++step) {
        double error = h * step / 21.0;
        double early = scale * (1.0 - std::abs(h - error));
        double late = scale * (1.0 - std::abs(h + error));
        int64_t d = lao::loop::code_error(int64_t(early), int64_t(late), half);
        worst = std::max(worst, std::abs(d - error * 65536.0));
      }
    }
  }
  check(worst <= 3.0, "code discriminator on a triangle", format("worst %g / 2^16 chip", worst));
  check(lao::loop::code_error(0, 0, 13) == 0, "code discriminator without signal");
}

// CLOSED LOOP

struct Scenario {
  uint32_t code_len = 10230;
  uint8_t sec_len[4] = {20, 100, 4, 100};
  double sample_rate = 20e6;
  double doppler = 1500.0;
  double cn0 = 45.0;
  bool noise = true;
  double code_offset = 0.0;       // chips the replica starts ahead of the signal
  double doppler_offset = 0.0;    // Hz the carrier NCO starts above the signal
  bool sec_supplied = true;
  bool data_en = false;
  uint8_t mode = 0;
  uint8_t n_ext = 1;
  uint64_t samples = 0;
  uint64_t seed = 3;
};

struct Outcome {
  std::vector<lao::Dump> dumps;
  std::vector<lao::Report> reports;
  std::vector<lao::Symbol> symbols;
  lao::Meas last;
  lao::Truth truth;
  double code_error;              // chips, replica minus signal
  double doppler_error;           // Hz, mean over the last 100 dumps
  int epoch_offset;               // NCO epoch count minus the signal's epochs since the start
};

Outcome run_closed_loop(const Scenario& scenario, lao::SignalGenerator** keep = nullptr) {
  lao::ChannelCodes codes = lao::make_channel_codes(scenario.seed * 7 + 1, scenario.code_len, scenario.sec_len);
  lao::SignalConfig config;
  config.sample_rate = scenario.sample_rate;
  config.doppler = scenario.doppler;
  config.noise = scenario.noise;
  config.cn0 = scenario.cn0;
  config.amplitude = 1.0;
  config.gain = 10.0;
  config.code_phase = 37 * double(scenario.code_len) + 1234.5 * scenario.code_len / 10230.0;
  config.carrier_phase = 0.2;
  config.seed = scenario.seed;
  static lao::SignalGenerator* last = nullptr;
  delete last;
  last = new lao::SignalGenerator(config, codes);
  lao::SignalGenerator& generator = *last;
  if (keep) *keep = last;

  const uint64_t start = 1000;
  lao::SignalConfig shifted = config;
  shifted.code_phase += scenario.code_offset;
  shifted.doppler += scenario.doppler_offset;
  lao::NcoStart words = lao::SignalGenerator(shifted, codes).nco_start(start);

  lao::ChannelSettings s;
  s.code_len = scenario.code_len;
  for (int k = 0; k < 4; ++k) s.sec_len[k] = scenario.sec_len[k];
  s.mode = scenario.mode;
  s.n_int = 1;
  s.n_ext = scenario.n_ext;
  s.sync_en = !scenario.sec_supplied;
  s.data_en = scenario.data_en;
  s.start = start;
  s.carr_phase = words.carr_phase;
  s.carr_freq = words.carr_freq;
  s.code_chip = words.code_chip;
  s.code_frac = words.code_frac;
  s.code_rate = words.code_rate;
  s.sec_valid = scenario.sec_supplied;
  for (int k = 0; k < 4; ++k) s.sec_phase[k] = words.sec_phase[k];

  const int chan = 2;
  lao::Model model(1, true, true, true);
  lao::LoopModel loop(true);
  loop.attach(model);
  model.set_intake(0, 2, 12);
  model.load_codes(chan, codes.primary, codes.secondary);
  model.start(chan, s);

  for (uint64_t n = 0; n < scenario.samples; ++n) {
    lao::IqSample x = generator.next();
    model.sample(x.i, x.q, n + 1 == scenario.samples);
  }

  Outcome out;
  out.dumps = model.take_dumps();
  out.reports = loop.take_reports();
  out.symbols = loop.take_symbols();
  for (const lao::Meas& m : model.take_meas()) {
    if (m.chan == chan) out.last = m;
  }
  out.truth = generator.truth(out.last.time);
  lao::Truth at_start = generator.truth(start);
  double replica = out.last.chip + out.last.frac / 4294967296.0;
  double signal = out.truth.chip + out.truth.chip_fraction;
  double error = replica - signal;
  int wrap = 0;
  double half_period = double(scenario.code_len) / 2.0;
  if (error > half_period) {
    error -= scenario.code_len;
    wrap = -1;
  } else if (error < -half_period) {
    error += scenario.code_len;
    wrap = 1;
  }
  out.code_error = error;
  double doppler_sum = 0.0;
  size_t averaged = std::min<size_t>(100, out.dumps.size());
  for (size_t d = out.dumps.size() - averaged; d < out.dumps.size(); ++d) {
    const lao::Dump& dump = out.dumps[d];
    doppler_sum += dump.carr_freq / 4294967296.0 * scenario.sample_rate - generator.truth(dump.time).doppler;
  }
  out.doppler_error = averaged ? doppler_sum / averaged : 1e9;
  out.epoch_offset = int(int64_t(out.last.epochs) + wrap - (out.truth.epoch - at_start.epoch));
  return out;
}

int count_reports(const Outcome& out, lao::ReportKind kind) {
  int count = 0;
  for (const lao::Report& r : out.reports) count += r.kind == kind ? 1 : 0;
  return count;
}

// Noiseless pull-in from a small code and Doppler offset. The PLL pulls in alone, because the FLL
// stays off once the first window shows phase lock, and its slowest mode decays at 1.9 per second,
// so the run is 1.2 s long.
void test_tracking() {
  Scenario scenario;
  scenario.noise = false;
  scenario.code_offset = 0.03;
  scenario.doppler_offset = 5.0;
  scenario.samples = 20000ull * 1200;
  Outcome out = run_closed_loop(scenario);

  check(out.dumps.size() >= 1198, "one dump per epoch", std::to_string(out.dumps.size()));
  check(std::abs(out.code_error) < 0.01, "DLL settles on the code", format("%g chip", out.code_error));
  check(std::abs(out.doppler_error) < 0.5, "PLL settles on the Doppler", format("%g Hz", out.doppler_error));
  check(out.epoch_offset == 0, "epoch count follows the signal", std::to_string(out.epoch_offset));
  check(count_reports(out, lao::REPORT_LOCK) >= 1, "lock reported");
  for (const lao::Dump& dump : out.dumps) {
    check(dump.sec_wipe && dump.gen == 1 && !dump.sat, "pilot-stage dumps");
  }
  std::printf("noiseless tracking: code %.4f chip, Doppler %.3f Hz\n", out.code_error, out.doppler_error);

  // The full-band pilot carries half of the composite power
  Scenario noisy;
  noisy.samples = 20000ull * 300;
  Outcome measured = run_closed_loop(noisy);
  double cn0 = 0.0;
  int estimates = 0;
  for (const lao::Report& r : measured.reports) {
    if (r.kind == lao::REPORT_CN0) {
      cn0 += r.value / 256.0;
      ++estimates;
    }
  }
  cn0 = estimates ? cn0 / estimates : 0.0;
  check(estimates == 300 / 32, "one C/N0 report per window", std::to_string(estimates));
  check(cn0 > 39.0 && cn0 < 43.0, "C/N0 estimate near 42 dB-Hz", format("%g dB-Hz", cn0));
  check(std::abs(measured.code_error) < 0.03, "DLL holds the code at 45 dB-Hz", format("%g chip", measured.code_error));
  std::printf("45 dB-Hz tracking: code %.4f chip, Doppler %.3f Hz, C/N0 %.2f dB-Hz\n", measured.code_error,
              measured.doppler_error, cn0);
}

void test_sync() {
  Scenario scenario;
  scenario.code_len = 1023;
  scenario.sec_supplied = false;
  scenario.cn0 = 55.0;
  scenario.samples = 2000ull * 200;
  lao::SignalGenerator* generator = nullptr;
  Outcome out = run_closed_loop(scenario, &generator);

  int syncs = 0;
  uint32_t delta = 0;
  for (const lao::Report& r : out.reports) {
    if (r.kind == lao::REPORT_SYNC) {
      ++syncs;
      delta = r.value;
    }
  }
  int64_t start_epoch = generator->truth(1000).epoch;
  check(syncs == 1, "one sync report", std::to_string(syncs));
  check(delta == uint32_t(start_epoch % 100), "sync finds the pilot secondary phase",
        format("delta %g expected %g", delta, double(start_epoch % 100)));
  for (int k = 0; k < 4; ++k) {
    check(out.last.sec_idx[k] == generator->secondary_index(k, out.truth.epoch), "secondary index after sync",
          format("code %g: %g", k, out.last.sec_idx[k]));
  }
  check(out.last.sec_wipe && !out.dumps.front().sec_wipe && out.dumps.back().sec_wipe, "wipe turns on at sync");
}

void test_symbols() {
  Scenario scenario;
  scenario.data_en = true;
  scenario.samples = 20000ull * 130;
  lao::SignalGenerator* generator = nullptr;
  Outcome out = run_closed_loop(scenario, &generator);

  int e5a = 0, e5b = 0, wrong = 0;
  for (const lao::Symbol& symbol : out.symbols) {
    lao::Truth truth = generator->truth(symbol.time);
    int code = symbol.code == 0 ? 0 : 2;
    int sign = symbol.sum_i > 0 ? 1 : -1;
    if (sign != generator->data_symbol(code, truth.epoch)) ++wrong;
    if (generator->secondary_index(code, truth.epoch) != 0) ++wrong;
    (symbol.code == 0 ? e5a : e5b)++;
  }
  check(e5a >= 5 && e5b >= 30, "symbols sent", format("E5a %g E5b %g", e5a, e5b));
  check(wrong == 0, "symbol signs and starts", std::to_string(wrong));
}

void test_side_peak() {
  Scenario scenario;
  scenario.noise = false;
  scenario.code_offset = 1.0 / 3.0;
  scenario.samples = 20000ull * 400;
  Outcome out = run_closed_loop(scenario);
  int side = count_reports(out, lao::REPORT_SIDE);
  int32_t multiple = 0;
  for (const lao::Report& r : out.reports) {
    if (r.kind == lao::REPORT_SIDE) multiple = int32_t(r.value);
  }
  check(side >= 1, "side-peak correction issued", std::to_string(side));
  check(multiple == -1, "correction of one half period back", std::to_string(multiple));
  check(std::abs(out.code_error) < 0.02, "main peak after correction", format("%g chip", out.code_error));
  std::printf("side peak: %d corrections, last %d, code %.4f chip\n", side, multiple, out.code_error);
}

// With N_EXT = 4 three dumps of four give held updates. The update of dump 4m + 3 applies on the
// boundary after the one that emitted it, so the words may change only on dumps 4m + 1.
void test_extended_sums() {
  Scenario scenario;
  scenario.noise = false;
  scenario.code_offset = 0.02;
  scenario.n_ext = 4;
  scenario.samples = 20000ull * 400;
  Outcome out = run_closed_loop(scenario);

  int early_changes = 0;
  for (size_t d = 1; d < out.dumps.size(); ++d) {
    bool changed = out.dumps[d].carr_freq != out.dumps[d - 1].carr_freq ||
                   out.dumps[d].code_rate != out.dumps[d - 1].code_rate;
    if (changed && d % 4 != 1) ++early_changes;
  }
  check(out.dumps.size() >= 398 && early_changes == 0, "held updates keep the NCO words",
        std::to_string(early_changes));
  check(std::abs(out.code_error) < 0.01, "extended-sum DLL settles", format("%g chip", out.code_error));
}

// The floating-point tracker pulls in from the same start errors as the fixed-point loop.
void test_float_tracker() {
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  lao::ChannelCodes codes = lao::make_channel_codes(5, 10230, sec_len);
  lao::SignalConfig config;
  config.sample_rate = 20e6;
  config.doppler = -2200.0;
  config.noise = false;
  config.gain = 10.0;
  config.code_phase = 12 * 10230.0 + 4321.0;
  lao::SignalGenerator generator(config, codes);

  lao::SignalConfig shifted = config;
  shifted.code_phase += 0.03;
  shifted.doppler += 5.0;
  lao::NcoStart words = lao::SignalGenerator(shifted, codes).nco_start(500);
  lao::ChannelSettings s;
  s.code_len = 10230;
  s.sync_en = false;
  s.start = 500;
  s.carr_phase = words.carr_phase;
  s.carr_freq = words.carr_freq;
  s.code_chip = words.code_chip;
  s.code_frac = words.code_frac;
  s.code_rate = words.code_rate;
  s.sec_valid = true;
  for (int k = 0; k < 4; ++k) s.sec_phase[k] = words.sec_phase[k];
  lao::FloatTracker tracker(s, codes);

  const uint64_t samples = 20000ull * 600;
  for (uint64_t n = 0; n < samples; ++n) {
    lao::IqSample x = generator.next();
    tracker.sample(std::complex<double>(x.i, x.q), n + 1 == samples);
  }
  std::vector<lao::FloatMeas> meas = tracker.take_meas();
  std::vector<lao::FloatDump> dumps = tracker.take_dumps();
  check(meas.size() == 1 && dumps.size() >= 598, "float tracker ran");
  if (meas.empty() || dumps.empty()) return;
  lao::Truth truth = generator.truth(meas[0].time);
  double error = meas[0].code_phase - (truth.chip + truth.chip_fraction);
  double doppler = dumps.back().carr_freq * 20e6 - generator.truth(dumps.back().time).doppler;
  check(std::abs(error) < 0.01, "float DLL settles", format("%g chip", error));
  check(std::abs(doppler) < 1.0, "float PLL settles", format("%g Hz", doppler));
  check(dumps.back().locked, "float lock detector");
  std::printf("float tracking: code %.4f chip, Doppler %.3f Hz\n", error, doppler);
}

}  // namespace

int main() {
  test_reset_gains();
  test_cordic();
  test_divide();
  test_log2();
  test_code_error();
  test_tracking();
  test_sync();
  test_symbols();
  test_side_peak();
  test_extended_sums();
  test_float_tracker();

  std::printf("%d checks, %d failed\n", checks, failures);
  if (failures != 0) {
    std::printf("FAILED\n");
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}
