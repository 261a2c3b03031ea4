#include "lao_float.h"

#include <cmath>
#include <stdexcept>

#include "lao_siggen.h"

namespace lao {

namespace {

constexpr double TWO_PI = 6.283185307179586476925286766559;
constexpr double CORDIC_GAIN = 1.6467602581210656;
constexpr double CHIP_RATE = 10.23e6;
constexpr double CN0_FLL = 40.0;
constexpr int SIDE_RUN = 32;

double wrap_cycle(double a) { return a - std::floor(a + 0.5); }

double fold_cycle(double a) {
  if (a >= 0.25) return a - 0.5;
  if (a < -0.25) return a + 0.5;
  return a;
}

}  // namespace

FloatTracker::FloatTracker(const ChannelSettings& settings, const ChannelCodes& codes)
    : settings_(settings), codes_(codes) {
  if (!settings.sec_valid || settings.n_int != 1 || settings.mode != 0) {
    throw std::invalid_argument("float tracker covers joint pilot tracking with one epoch per dump");
  }
  k1_ = (settings.loop[0] & 0xFFFFu) / 65536.0;
  k2_ = (settings.loop[0] >> 16) / 16777216.0;
  k3_ = (settings.loop[1] & 0xFFFFu) / 4294967296.0;
  f1_ = (settings.loop[1] >> 16) / 65536.0;
  c1_ = (settings.loop[2] & 0xFFFFu) / 65536.0;
  c2_ = (settings.loop[2] >> 16) / 16777216.0;
  aid_ = (settings.loop[3] & 0xFFFFu) / 4194304.0;
  int wl = int((settings.loop[3] >> 16) & 15u);
  window_ = 1 << (wl > 8 ? 8 : wl);
  pth_ = (settings.loop[4] & 0xFFFFu) / 256.0;
  fth_ = (settings.loop[4] >> 16) / 65536.0;
  cth_ = (settings.loop[5] & 0xFFFFu) / 65536.0;
  half_spacing_ = settings.off_fb / 256.0;
}

void FloatTracker::accumulate(std::complex<double> x) {
  std::complex<double> wiped = x * std::polar(1.0, -TWO_PI * (carrier_ - std::floor(carrier_)));
  const uint32_t length = settings_.code_len;
  const double offsets[3] = {half_spacing_, 0.0, -half_spacing_};
  const double ratio = settings_.sc_ratio / 4096.0;

  for (int tap = 0; tap < 3; ++tap) {
    double position = code_ + offsets[tap];
    double whole = std::floor(position);
    int wrap = 0;
    int64_t chip = int64_t(whole);
    if (chip < 0) {
      chip += length;
      wrap = -1;
    } else if (chip >= int64_t(length)) {
      chip -= length;
      wrap = 1;
    }
    int pa = chip_value(codes_.primary[1][chip]);
    int pb = chip_value(codes_.primary[3][chip]);
    int la = int(codes_.secondary[1].size()), lb = int(codes_.secondary[3].size());
    pa *= chip_value(codes_.secondary[1][((sec_[1] + wrap) % la + la) % la]);
    pb *= chip_value(codes_.secondary[3][((sec_[3] + wrap) % lb + lb) % lb]);

    double sc_phase = position * ratio;
    sc_phase -= std::floor(sc_phase);
    std::complex<double> sc = SignalGenerator::subcarrier(int(sc_phase * 8.0) & 7);
    std::complex<double> replica = std::complex<double>(0.0, pa) * std::conj(sc) + std::complex<double>(0.0, pb) * sc;
    taps_[tap] += wiped * std::conj(replica);
  }
  ++count_;
}

void FloatTracker::update() {
  FloatDump dump{};
  dump.time = first_time_;
  dump.count = count_;
  dump.prompt = taps_[1];
  dump.carr_freq = dump_freq_;
  dump.code_rate = dump_rate_;
  double n = count_;

  // Discriminators
  double phi = std::arg(taps_[1]) / TWO_PI;
  double e = phi;
  double f = prev_valid_ ? fold_cycle(wrap_cycle(phi - phi_prev_)) : 0.0;
  double early = std::abs(taps_[0]), late = std::abs(taps_[2]);
  double d = early + late > 0.0 ? (early - late) / (early + late) * (1.0 - half_spacing_) : 0.0;
  double e_n = e / n, f_n = f / n, d_n = d / n;

  // Filters
  w3_ += k3_ * e_n;
  w2_ += w3_ + k2_ * e_n + (flock_ ? 0.0 : f1_ * f_n);
  double carr = w2_ + k1_ * e_n;
  v2_ += c2_ * d_n;
  double rate = rate_base_ + (carr - carr_base_) * aid_ + v2_ + c1_ * d_n;
  update_pending_ = true;
  pending_freq_ = carr;
  pending_rate_ = rate;

  // Lock window
  double mag = std::abs(taps_[1]);
  a_sum_ += mag;
  if (prev_valid_) d_sum_ += std::abs(mag - mag_prev_);
  mag_prev_ = mag;
  i_sum_ += taps_[1].real();
  fe_sum_ += std::abs(f);
  ce_sum_ += std::abs(d);
  if (++win_cnt_ >= window_) {
    plock_ = (i_sum_ > 0.0 && std::log2(CORDIC_GAIN * a_sum_ / i_sum_) <= pth_) || pth_ * 256.0 == 65535.0;
    bool freq_ok = fe_sum_ / window_ <= fth_;
    double cn0 = d_sum_ > 0.0 ? 10.0 * std::log10(4.0 / TWO_PI * (a_sum_ / d_sum_) * (a_sum_ / d_sum_) * CHIP_RATE /
                                                  (n * dump_rate_))
                              : 99.0;
    flock_ = plock_ || freq_ok || (!missed_ && cn0 < CN0_FLL);
    missed_ = !plock_ && !freq_ok;

    // The tracker runs on the main peak and has no side-peak monitor, so it takes the main peak as
    // confirmed where the loop processor's monitor would first decide: at a strong window, or at
    // the end of a run of weaker ones.
    if (cn0 >= CN0_FLL || ++run_windows_ == SIDE_RUN) {
      main_seen_ = true;
      run_windows_ = 0;
    }
    locked_ = plock_ && ce_sum_ / window_ <= cth_ && (locked_ || main_seen_);
    win_cnt_ = 0;
    a_sum_ = d_sum_ = i_sum_ = fe_sum_ = ce_sum_ = 0.0;
  }
  prev_valid_ = true;
  phi_prev_ = phi;

  dump.phase_error = e;
  dump.code_error = d;
  dump.locked = locked_;
  dumps_.push_back(dump);
}

void FloatTracker::sample(std::complex<double> x, bool meas) {
  const ChannelSettings& s = settings_;
  if (!running_ && time_ >= s.start) {
    running_ = true;
    carrier_ = s.carr_phase / 4294967296.0;
    carr_freq_ = s.carr_freq / 4294967296.0;
    code_ = s.code_chip + s.code_frac / 4294967296.0;
    code_rate_ = s.code_rate / 4294967296.0;
    for (int k = 0; k < NUM_CODES; ++k) sec_[k] = s.sec_phase[k];
    carr_base_ = carr_freq_;
    rate_base_ = code_rate_;
    w2_ = carr_freq_;
    epoch_ = false;
  }
  if (!running_) {
    time_++;
    return;
  }

  // Boundary on every epoch, with the update of the previous dump
  if (epoch_) {
    if (integrating_) {
      bool apply = update_pending_;
      double freq = pending_freq_, rate = pending_rate_;
      update();
      if (apply) {
        carr_freq_ = freq;
        code_rate_ = rate;
      }
    }
    integrating_ = true;
    for (auto& tap : taps_) tap = 0.0;
    count_ = 0;
    first_time_ = time_;
    dump_freq_ = carr_freq_;
    dump_rate_ = code_rate_;
  }

  if (integrating_) accumulate(x);
  if (meas) meas_.push_back({time_, code_, epochs_, carrier_});

  // Advance
  carrier_ += carr_freq_;
  code_ += code_rate_;
  epoch_ = false;
  if (code_ >= double(s.code_len)) {
    code_ -= double(s.code_len);
    epochs_++;
    for (int k = 0; k < NUM_CODES; ++k) sec_[k] = (sec_[k] + 1) % int(codes_.secondary[k].size());
    epoch_ = true;
  }
  time_++;
}

std::vector<FloatDump> FloatTracker::take_dumps() {
  std::vector<FloatDump> out;
  out.swap(dumps_);
  return out;
}

std::vector<FloatMeas> FloatTracker::take_meas() {
  std::vector<FloatMeas> out;
  out.swap(meas_);
  return out;
}

}  // namespace lao
