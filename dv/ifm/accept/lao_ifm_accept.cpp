#include "lao_ifm_accept.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <random>

#include "lao_codes.h"
#include "lao_ifm_float.h"

namespace ifm {

namespace {

constexpr uint64_t kWindowShift = 16;  // STAT_SHIFT at reset
constexpr double kTwoCwSpan = 0.11;    // seconds of drift allowed for, the release length and more

std::string format(const char* fmt, double a, double b) {
  char text[200];
  std::snprintf(text, sizeof text, fmt, a, b);
  return text;
}

// The engaged stages form a prefix that holds a stage for every tone. A case without tones allows
// none, and a tone's residual after its stage may hold the next stages.
bool mask_ok(unsigned mask, const CaseTargets& target) {
  if (mask & (mask + 1)) return false;
  if (target.mask == 0) return mask == 0;
  return (mask & target.mask) == target.mask;
}

// Output gain of software: the output back to half the input's rms level, never below unity,
// with the finest mantissa of at most 8 bits.
void choose_gain(double input_power, double output_power, uint32_t& mant, uint32_t& shift) {
  mant = 128;
  shift = 13;
  if (output_power <= 0.0) return;
  const double gain = 0.5 * std::sqrt(input_power / output_power);
  if (gain < 1.5) return;
  for (int t = 20; t >= 7; --t) {
    const double m = std::round(gain * std::ldexp(1.0, t - 6));
    if (m <= 255.0) {
      mant = uint32_t(m);
      shift = uint32_t(t);
      return;
    }
  }
  mant = 255;
  shift = 7;
}

}  // namespace

std::vector<std::string> case_names() { return {"none", "cw", "twocw", "dme", "cwdme"}; }

CaseSetup make_case(const std::string& name, uint64_t seed) {
  CaseSetup setup;
  setup.name = name;

  // signal and noise depend on the seed alone, so every case shares its reference
  uint64_t mix = seed * 0x9E3779B97F4A7C15ull + 0x1F;
  std::mt19937_64 rng(lao::splitmix64(mix));
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  GenConfig& gen = setup.gen;
  gen.noise_seed = seed;
  gen.code_phase = std::floor(unit(rng) * gen.code_length);
  gen.doppler = (unit(rng) - 0.5) * 10e3;
  gen.carrier_phase = unit(rng);

  // interference from its own stream
  uint64_t case_mix = seed * 0xD1B54A32D192ED03ull;
  for (char c : name) case_mix = case_mix * 131 + uint64_t(c);
  gen.interference_seed = lao::splitmix64(case_mix);
  std::mt19937_64 interference(gen.interference_seed);
  auto uniform = [&](double low, double high) {
    return low + (high - low) * std::uniform_real_distribution<double>(0.0, 1.0)(interference);
  };
  const double edge = 0.45 * gen.sample_rate;

  CaseTargets& target = setup.target;
  if (name == "none") {
    target.loss = 0.2;
    target.clean = true;
  } else if (name == "cw" || name == "cwdme") {
    gen.tones.push_back(Tone{30.0, uniform(-edge, edge), 0.0, uniform(0.0, 1.0)});
    target.loss = name == "cw" ? 1.0 : 1.5;
    target.check_engage = name == "cw";
    target.mask = 1;
  } else if (name == "twocw") {
    // the drifting tone stays in band and at least 2 MHz from the other over the whole run
    const double drift = 10e6;
    const double sweep = drift * kTwoCwSpan;
    const double fixed = uniform(-edge, edge);
    double start = 0.0;
    do {
      start = uniform(-edge, edge - sweep);
    } while (std::max(fixed - (start + sweep), start - fixed) < 2e6);
    gen.tones.push_back(Tone{25.0, fixed, 0.0, uniform(0.0, 1.0)});
    gen.tones.push_back(Tone{25.0, start, drift, uniform(0.0, 1.0)});
    target.loss = 1.5;
    target.mask = 3;
  } else if (name != "dme") {
    throw std::invalid_argument("unknown case " + name);
  }
  if (name == "dme" || name == "cwdme") {
    gen.pulses.enabled = true;
    if (name == "dme") target.loss = 1.0;
  }
  return setup;
}

Result run_case(const CaseSetup& setup, const RunLength& length, Dut* dut, Front* fixed) {
  Result result;
  GenConfig clean = setup.gen;
  clean.tones.clear();
  clean.pulses.enabled = false;
  SignalGen gen(setup.gen);
  SignalGen reference(clean);
  Adc adc(AdcConfig(), gen.mean_power());
  Adc reference_adc(AdcConfig(), reference.mean_power());

  const int lookahead = dut ? dut->lookahead() : 128;
  const int num_notch = dut ? dut->num_notch() : 4;
  FloatFront model(num_notch, lookahead);

  const uint64_t block = static_cast<uint64_t>(std::llround(setup.gen.sample_rate * 1e-3));
  const uint64_t measured_end = length.warm_samples + length.blocks * block;
  const uint64_t total = measured_end + uint64_t(lookahead);
  Cn0Meter reference_meter(reference, length.warm_samples, length.blocks);
  Cn0Meter float_meter(gen, length.warm_samples, length.blocks);
  Cn0Meter dut_meter(gen, length.warm_samples, length.blocks);
  Cn0Meter fixed_meter(gen, length.warm_samples, length.blocks);
  std::deque<IqSample> fixed_outputs;

  // whole statistics windows inside the measured span
  const uint64_t window = uint64_t(1) << kWindowShift;
  const uint64_t first_window = (length.warm_samples + window - 1) / window;
  const uint64_t end_window = measured_end / window;
  std::vector<uint64_t> float_blanked(end_window + 1, 0);

  // moves of stage 0's zero across each pulse and across as long a stretch before it
  constexpr size_t kHistory = 8192;
  std::vector<Complex> history(kHistory);
  uint64_t pulse_start = 0;
  bool in_pulse = false;
  uint64_t settle = 0;

  uint64_t dut_outputs = 0;
  IqSample out;
  auto take_dut_outputs = [&]() {
    while (dut->pop(out)) {
      const uint64_t k = dut_outputs++;
      if (k >= uint64_t(lookahead)) dut_meter.add(k - lookahead, out.i, out.q);
      if (!fixed) continue;
      if (fixed_outputs.empty()) {
        ++result.mismatches;
        continue;
      }
      const IqSample expected = fixed_outputs.front();
      fixed_outputs.pop_front();
      if (expected.i != out.i || expected.q != out.q) {
        if (result.mismatches++ < 5) {
          std::printf("output sample %llu: design (%d, %d), bit-exact model (%d, %d)\n", (unsigned long long)k,
                      out.i, out.q, expected.i, expected.q);
        }
      }
    }
  };

  // power over the window ahead of the gain setting
  const uint64_t gain_sample = length.warm_samples / 2;
  const uint64_t power_start = gain_sample > window ? gain_sample - window : 0;
  double input_power = 0.0, output_power = 0.0;
  Cfg staged;
  bool apply = false;

  for (uint64_t n = 0; n < total; ++n) {
    if (n == gain_sample) {
      choose_gain(input_power, output_power, result.gain_mant, result.gain_shift);
      if (result.gain_shift != 13 || result.gain_mant != 128) {
        staged.gain.mant = result.gain_mant;
        staged.gain.shift = int(result.gain_shift);
        apply = true;
        if (dut) dut->apply_gain(result.gain_mant, result.gain_shift);
      }
    }
    if (apply && n == gain_sample + uint64_t(lookahead)) model.set_cfg(staged);

    const IqSample sample = adc.convert(gen.next());
    if (n >= power_start && n + lookahead < gain_sample) input_power += double(sample.i) * sample.i + double(sample.q) * sample.q;
    const IqSample clean_sample = reference_adc.convert(reference.next());
    reference_meter.add(n, clean_sample.i, clean_sample.q);

    history[n % kHistory] = model.stage(0).zero();
    const FloatFront::Out step = model.step(sample.i, sample.q);
    if (n >= uint64_t(lookahead)) {
      const uint64_t source = n - lookahead;
      float_meter.add(source, step.x.real(), step.x.imag());
      if (source >= power_start && source < gain_sample) output_power += std::norm(step.x);
      if (step.blanked && (source >> kWindowShift) <= end_window) ++float_blanked[source >> kWindowShift];
    }
    if (n >= length.warm_samples) {
      for (int k = 0; k < num_notch; ++k) result.measured_disengage += model.stage(k).disengage_event();
    }

    if (setup.gen.pulses.enabled && n >= length.warm_samples) {
      if (gen.in_pulse() && !in_pulse) pulse_start = n;
      if (!gen.in_pulse() && in_pulse) settle = n + 4;
      if (settle && n == settle) {
        const uint64_t span = n - pulse_start;
        if (span + 300 < kHistory && pulse_start > span + 300) {
          const Complex before = history[pulse_start % kHistory];
          const Complex after = model.stage(0).zero();
          const Complex quiet_end = history[(pulse_start - 200) % kHistory];
          const Complex quiet_start = history[(pulse_start - 200 - span) % kHistory];
          result.pulse_zero_step = std::max(result.pulse_zero_step, std::abs(after - before));
          result.quiet_zero_step = std::max(result.quiet_zero_step, std::abs(quiet_end - quiet_start));
          ++result.pulse_spans;
        }
        settle = 0;
      }
      in_pulse = gen.in_pulse();
    }

    if (fixed) {
      Tags tags;
      tags.apply = apply && n == gain_sample;
      const OutStage::Out expected = fixed->step(sample.i, sample.q, tags, staged, StageCmd());
      fixed_outputs.push_back(IqSample{expected.i, expected.q});
      if (n >= uint64_t(lookahead)) fixed_meter.add(n - lookahead, expected.i, expected.q);
    }
    if (dut) {
      dut->push(sample);
      take_dut_outputs();
    }
  }
  if (dut) {
    dut->finish();
    take_dut_outputs();
  }
  result.adc_clipped = adc.clipped();

  // figures
  result.ref_cn0 = reference_meter.cn0();
  result.float_loss = result.ref_cn0 - float_meter.cn0();
  if (fixed) result.fixed_loss = result.ref_cn0 - fixed_meter.cn0();
  result.float_mask = model.engaged_mask();
  result.float_engage = model.first_engage[0];
  for (int k = 0; k < num_notch; ++k) {
    result.float_engage_events += model.engage_events[k];
    result.float_disengage_events += model.disengage_events[k];
  }
  uint64_t float_sum = 0;
  for (uint64_t j = first_window; j < end_window; ++j) float_sum += float_blanked[j];
  const uint64_t windows = end_window > first_window ? end_window - first_window : 0;
  result.float_blanked = windows ? double(float_sum) / double(windows * window) : -1.0;

  auto fail = [&](const std::string& text) {
    result.pass = false;
    result.failures.push_back(text);
  };
  if (!reference_meter.complete() || !float_meter.complete()) fail("the C/N0 meters did not fill");
  if (windows == 0) fail("no whole statistics window in the measured span");

  // checks of the floating-point model
  const CaseTargets& target = setup.target;
  if (!mask_ok(result.float_mask, target)) fail(format("float engaged mask %.0f, expected %.0f and more stages after it", result.float_mask, target.mask));
  if (result.float_engage_events != unsigned(__builtin_popcount(result.float_mask)) || result.float_disengage_events != 0) {
    fail(format("float engage events %.0f, disengage events %.0f", double(result.float_engage_events),
                double(result.float_disengage_events)));
  }
  if (target.check_engage && (result.float_engage < 0 || result.float_engage > target.engage_limit)) {
    fail(format("float engaged at sample %.0f, limit %.0f", double(result.float_engage), double(target.engage_limit)));
  }
  if (target.clean && result.float_blanked > 1e-4) fail(format("float blanked fraction %.2e, limit %.0e", result.float_blanked, 1e-4));
  if (setup.gen.pulses.enabled && result.pulse_spans == 0) fail("no pulse measured");
  const double half_width = std::ldexp(1.0, -Cfg().notch.pole_shift);
  if (setup.gen.pulses.enabled && target.mask && result.pulse_zero_step > half_width) {
    fail(format("stage 0's zero moved %.2e across a pulse, over the notch half-width %.2e", result.pulse_zero_step, half_width));
  }
  if (target.clean && result.float_loss > target.loss) fail(format("float loss %.2f dB, target %.2f dB", result.float_loss, target.loss));

  if (!dut) return result;

  // checks of the design
  result.dut_loss = result.ref_cn0 - dut_meter.cn0();
  result.dut_mask = dut->engaged_mask();
  result.dut_engage = dut->first_engage();
  result.dut_engage_irqs = dut->engage_irqs();
  result.dut_disengage_irqs = dut->disengage_irqs();
  int64_t dut_sum = 0;
  bool all_windows = true;
  for (uint64_t j = first_window; j < end_window; ++j) {
    const int64_t count = dut->window_blanked(j);
    if (count < 0) all_windows = false;
    else dut_sum += count;
  }
  result.dut_blanked = windows ? double(dut_sum) / double(windows * window) : -1.0;

  if (dut->errors()) fail(format("%.0f errors at the ports%.0s", dut->errors(), 0.0));
  if (!dut_meter.complete()) fail("the design gave too few output samples");
  if (!all_windows) fail("a snapshot of the measured span was not read");
  if (std::fabs(result.dut_loss - result.float_loss) > target.model_diff) {
    fail(format("design loss %.2f dB against float %.2f dB", result.dut_loss, result.float_loss));
  }
  if (!mask_ok(result.dut_mask, target)) fail(format("design engaged mask %.0f, expected %.0f and more stages after it", result.dut_mask, target.mask));
  if (result.dut_engage_irqs != unsigned(__builtin_popcount(result.dut_mask)) || result.dut_disengage_irqs != 0) {
    fail(format("design engage interrupts %.0f, disengage interrupts %.0f", result.dut_engage_irqs,
                result.dut_disengage_irqs));
  }
  if (target.check_engage && (result.dut_engage < 0 || result.dut_engage > target.engage_limit)) {
    fail(format("design engaged after %.0f samples, limit %.0f", double(result.dut_engage), double(target.engage_limit)));
  }
  if (fixed) {
    if (result.mismatches || !fixed_outputs.empty()) {
      fail(format("%.0f output samples differ from the bit-exact model, %.0f left over", double(result.mismatches),
                  double(fixed_outputs.size())));
    }
    const auto& snapshots = fixed->snapshots();
    for (size_t j = 0; j < snapshots.size(); ++j) {
      const int64_t count = dut->window_blanked(j);
      if (count >= 0 && uint32_t(count) != snapshots[j].blanked) ++result.snapshot_mismatches;
    }
    if (result.snapshot_mismatches) fail(format("SNAP_BLANKED differs from the bit-exact model in %.0f windows%.0s", double(result.snapshot_mismatches), 0.0));
  }
  if (target.clean && result.dut_blanked > 1e-4) fail(format("design blanked fraction %.2e, limit %.0e", result.dut_blanked, 1e-4));
  if (target.clean && result.dut_loss > target.loss) fail(format("design loss %.2f dB, target %.2f dB", result.dut_loss, target.loss));
  return result;
}

void print_result(const CaseSetup& setup, uint64_t seed, const Result& result) {
  std::printf(
      "FIGURES case=%s seed=%llu ref_cn0=%.3f dut_loss=%.3f float_loss=%.3f fixed_loss=%.3f diff=%.3f target_loss=%.2f "
      "dut_mask=%u float_mask=%u dut_engage=%lld float_engage=%lld dut_engage_irqs=%u "
      "dut_disengage_irqs=%u float_engage_events=%llu float_disengage_events=%llu "
      "dut_blanked=%.3e float_blanked=%.3e pulse_zero_step=%.3e quiet_zero_step=%.3e pulse_spans=%llu "
      "adc_clipped=%llu mismatches=%llu gain=%u/2^%u float_disengage_measured=%llu\n",
      setup.name.c_str(), (unsigned long long)seed, result.ref_cn0, result.dut_loss, result.float_loss,
      result.fixed_loss, result.dut_loss - result.float_loss, setup.target.loss, result.dut_mask, result.float_mask,
      (long long)result.dut_engage, (long long)result.float_engage, result.dut_engage_irqs,
      result.dut_disengage_irqs, (unsigned long long)result.float_engage_events,
      (unsigned long long)result.float_disengage_events, result.dut_blanked, result.float_blanked,
      result.pulse_zero_step, result.quiet_zero_step, (unsigned long long)result.pulse_spans,
      (unsigned long long)result.adc_clipped, (unsigned long long)result.mismatches, result.gain_mant,
      result.gain_shift - 6, (unsigned long long)result.measured_disengage);
  for (const std::string& text : result.failures) std::printf("check failed: %s\n", text.c_str());
}

}  // namespace ifm
