#include "lao_loop_model.h"

namespace lao {

// FIXED-POINT HELPERS

namespace loop {

const int CORDIC_ANGLE[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
const int LOG_CORRECTION[16] = {3, 9, 14, 17, 20, 21, 22, 22, 21, 20, 18, 16, 13, 10, 6, 2};

int64_t clamp(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

int64_t sat40(int64_t value) { return clamp(value, -(int64_t(1) << 39), (int64_t(1) << 39) - 1); }

int32_t wrap16(int64_t angle) { return int32_t(int16_t(uint16_t(uint64_t(angle) & 0xFFFFu))); }

int32_t fold(int32_t angle) {
  if (angle >= (1 << 14)) return angle - (1 << 15);
  if (angle < -(1 << 14)) return angle + (1 << 15);
  return angle;
}

int bitlen(uint64_t value) {
  int length = 0;
  while (value) {
    ++length;
    value >>= 1;
  }
  return length;
}

int64_t divide(int64_t y, int64_t x) {
  const int64_t limit = (int64_t(1) << 28) - 1;
  if (x == 0) return y < 0 ? -limit : limit;
  int64_t magnitude = y < 0 ? -y : y;
  int64_t quotient = magnitude / x;
  if (quotient > limit) quotient = limit;
  return y < 0 ? -quotient : quotient;
}

uint32_t log2_88(uint64_t value) {
  if (value == 0) return 0;
  int k = bitlen(value) - 1;
  uint32_t m = k >= 8 ? uint32_t((value >> (k - 8)) & 255u) : uint32_t((value << (8 - k)) & 255u);
  return uint32_t(256 * k) + m + uint32_t(LOG_CORRECTION[m >> 4]);
}

Vector cordic(int64_t x, int64_t y) {
  int32_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = -(1 << 15);
  }
  for (int i = 0; i < 14; ++i) {
    int64_t x_old = x, y_old = y;
    if (y_old >= 0) {
      x = x_old + (y_old >> i);
      y = y_old - (x_old >> i);
      z = wrap16(z + CORDIC_ANGLE[i]);
    } else {
      x = x_old - (y_old >> i);
      y = y_old + (x_old >> i);
      z = wrap16(z - CORDIC_ANGLE[i]);
    }
  }
  return {z, x};
}

int64_t code_error(int64_t early, int64_t late, int half_spacing) {
  int64_t sum = early + late;
  int64_t q = 0;
  if (sum != 0) {
    int shift = bitlen(uint64_t(sum)) - 24;
    if (shift < 0) shift = 0;
    int64_t e = early >> shift;
    int64_t l = late >> shift;
    q = divide((e - l) * 65536, e + l);
  }
  return (q * (256 - half_spacing)) >> 8;
}

}  // namespace loop

LoopSettings::LoopSettings(const ChannelSettings& s) {
  k1 = uint16_t(s.loop[0]);
  k2 = uint16_t(s.loop[0] >> 16);
  k3 = uint16_t(s.loop[1]);
  f1 = uint16_t(s.loop[1] >> 16);
  c1 = uint16_t(s.loop[2]);
  c2 = uint16_t(s.loop[2] >> 16);
  aid = uint16_t(s.loop[3]);
  wl = int((s.loop[3] >> 16) & 15u);
  if (wl > 8) wl = 8;
  sync_th = uint8_t(s.loop[3] >> 24);
  pth = uint16_t(s.loop[4]);
  fth = uint16_t(s.loop[4] >> 16);
  cth = uint16_t(s.loop[5]);
  spth = uint16_t(s.loop[5] >> 16);
}

// DUMP PROCESSING

void LoopModel::reinitialise(LoopState& st, const Dump& dump) {
  st = LoopState();
  st.w2 = int64_t(dump.carr_freq) * 256;
  st.carr_base = dump.carr_freq;
  st.rate_base = dump.code_rate;
  st.last_carr = dump.carr_freq;
  st.last_rate = dump.code_rate;
  st.stage = dump.sec_wipe;
  st.flock = true;
}

void LoopModel::sum_symbols(LoopState& st, const Dump& dump, const ChannelSettings& settings, LoopOutput& out) {
  if (!data_taps_ || !settings.data_en || !dump.sec_wipe) {
    st.sym_open[0] = st.sym_open[1] = false;
    return;
  }
  const int taps[2] = {TAP_AD_P, TAP_BD_P};
  const int codes[2] = {0, 2};
  for (int j = 0; j < 2; ++j) {
    int64_t tap_i = dump.tap_i[taps[j]];
    int64_t tap_q = dump.tap_q[taps[j]];
    if (dump.sec_idx[codes[j]] == 0) {
      if (st.sym_open[j]) {
        out.symbols.push_back({dump.chan, dump.gen, j, st.sym_time[j], st.sym_i[j], st.sym_q[j]});
      }
      st.sym_time[j] = dump.time;
      st.sym_i[j] = tap_i;
      st.sym_q[j] = tap_q;
      st.sym_open[j] = true;
    } else if (st.sym_open[j]) {
      st.sym_i[j] += tap_i;
      st.sym_q[j] += tap_q;
    }
  }
}

LoopOutput LoopModel::process(const Dump& dump, const ChannelSettings& settings,
                              const std::array<std::vector<uint8_t>, 4>& secondary) {
  LoopState& st = states_.at(dump.chan);
  LoopSettings gains(settings);
  LoopOutput out{};
  out.update.chan = dump.chan;
  out.update.gen = dump.gen;

  // Reinitialisation and stage
  if (dump.first) reinitialise(st, dump);
  if (dump.sec_wipe != st.stage) {
    st.stage = dump.sec_wipe;
    st.prev_valid = false;
    st.ext_cnt = 0;
    st.ext_count = 0;
    for (auto& pair : st.ext_sum) pair[0] = pair[1] = 0;
  }

  sum_symbols(st, dump, settings, out);

  // Input sums
  bool pilot = dump.sec_wipe;
  int64_t tap_i[NUM_TAPS], tap_q[NUM_TAPS];
  uint32_t n;
  if (pilot) {
    for (int t : {1, 2, 3, 5, 6, 7, 8, 9, 10}) {
      st.ext_sum[t][0] += dump.tap_i[t];
      st.ext_sum[t][1] += dump.tap_q[t];
    }
    st.ext_count += dump.count;
    st.ext_cnt++;
    if (st.ext_cnt < settings.n_ext) {
      out.held = true;
      out.update.carr_freq = st.last_carr;
      out.update.code_rate = st.last_rate;
      return out;
    }
    for (int t = 0; t < NUM_TAPS; ++t) {
      tap_i[t] = st.ext_sum[t][0];
      tap_q[t] = st.ext_sum[t][1];
    }
    n = st.ext_count;
    st.ext_cnt = 0;
    st.ext_count = 0;
    for (auto& pair : st.ext_sum) pair[0] = pair[1] = 0;
  } else {
    for (int t = 0; t < NUM_TAPS; ++t) {
      tap_i[t] = dump.tap_i[t];
      tap_q[t] = dump.tap_q[t];
    }
    n = dump.count;
  }

  // Tap selection
  auto magnitude = [&](int t) { return loop::cordic(tap_i[t], tap_q[t]).magnitude; };
  int mode = settings.mode;
  int prompt_tap, half;
  int64_t early, late;
  if (!pilot) {
    half = settings.off_sb;
    if (mode == 2) {
      prompt_tap = TAP_B_P;
      early = magnitude(TAP_B_E);
      late = magnitude(TAP_B_L);
    } else {
      prompt_tap = TAP_A_P;
      early = magnitude(TAP_A_E) + (mode == 0 ? magnitude(TAP_B_E) : 0);
      late = magnitude(TAP_A_L) + (mode == 0 ? magnitude(TAP_B_L) : 0);
    }
  } else if (mode == 0) {
    prompt_tap = TAP_FB_P;
    half = settings.off_fb;
    early = magnitude(TAP_FB_E);
    late = magnitude(TAP_FB_L);
  } else if (mode == 1) {
    prompt_tap = TAP_A_P;
    half = settings.off_sb;
    early = magnitude(TAP_A_E);
    late = magnitude(TAP_A_L);
  } else {
    prompt_tap = TAP_B_P;
    half = settings.off_sb;
    early = magnitude(TAP_B_E);
    late = magnitude(TAP_B_L);
  }
  loop::Vector prompt = loop::cordic(tap_i[prompt_tap], tap_q[prompt_tap]);

  // Discriminators
  bool prev_valid = st.prev_valid;
  int32_t phi = prompt.phi;
  int32_t e = pilot ? phi : loop::fold(phi);
  int32_t dd = loop::wrap16(int64_t(phi) - st.phi_prev);
  int32_t f = prev_valid ? loop::fold(dd) : 0;
  int64_t d = loop::code_error(early, late, half);
  int64_t e_n = loop::divide(int64_t(e) * (1 << 24), n);
  int64_t f_n = loop::divide(int64_t(f) * (1 << 24), n);
  int64_t d_n = loop::divide(d * (1 << 24), n);

  // Secondary sync search
  if (!pilot && settings.sync_en && !settings.sec_valid && !st.synced) {
    int p = mode == 2 ? 3 : 1;
    int length = settings.sec_len[p];
    if (prev_valid) {
      bool transition = dd >= (1 << 14) || dd < -(1 << 14);
      int s = dump.sec_idx[p];
      st.hist[s] = transition;
      st.hist_valid[s] = true;
    }
    bool complete = true;
    for (int s = 0; s < length; ++s) complete = complete && st.hist_valid[s];
    if (complete) {
      const std::vector<uint8_t>& chips = secondary[p];
      int best_delta = 0, best_score = -1;
      for (int delta = 0; delta < length; ++delta) {
        int score = 0;
        for (int s = 0; s < length; ++s) {
          int i = (s + delta) % length;
          bool expected = chips[i] ^ chips[(i - 1 + length) % length];
          if (st.hist[s] == expected) ++score;
        }
        if (score > best_score) {
          best_score = score;
          best_delta = delta;
        }
      }
      if (best_score >= gains.sync_th) {
        st.synced = true;
        out.update.sync = true;
        for (int k = 0; k < 4; ++k) out.update.sec_adj[k] = uint8_t(best_delta % settings.sec_len[k]);
        out.reports.push_back({dump.chan, dump.gen, REPORT_SYNC, uint32_t(best_delta), dump.time});
      }
    }
  }

  // Filters
  bool fll_on = !st.flock;
  st.w3 = loop::sat40(st.w3 + ((int64_t(gains.k3) * e_n) >> 16));
  int64_t fll = fll_on ? (int64_t(gains.f1) * f_n) >> 16 : 0;
  st.w2 = loop::sat40(st.w2 + (st.w3 >> 16) + ((int64_t(gains.k2) * e_n) >> 24) + fll);
  int64_t carr = loop::clamp((loop::sat40(st.w2 + ((int64_t(gains.k1) * e_n) >> 16)) + 128) >> 8,
                             -(int64_t(1) << 31), (int64_t(1) << 31) - 1);

  st.v2 = loop::sat40(st.v2 + ((int64_t(gains.c2) * d_n) >> 24));
  int64_t dc = loop::clamp(carr - st.carr_base, -(int64_t(1) << 31), (int64_t(1) << 31) - 1);
  int64_t aid = (dc * gains.aid) >> 14;
  int64_t rate = loop::clamp((int64_t(st.rate_base) * 256 + aid + st.v2 + ((int64_t(gains.c1) * d_n) >> 16) + 128) >> 8,
                             0, (int64_t(1) << 32) - 1);
  out.update.carr_freq = int32_t(carr);
  out.update.code_rate = uint32_t(rate);
  st.last_carr = int32_t(carr);
  st.last_rate = uint32_t(rate);

  // Lock window
  st.a_sum += uint64_t(prompt.magnitude);
  if (prev_valid) {
    int64_t change = prompt.magnitude - st.mag_prev;
    st.d_sum += uint64_t(change < 0 ? -change : change);
  }
  int64_t prompt_i = tap_i[prompt_tap], prompt_q = tap_q[prompt_tap];
  st.i_sum += pilot ? prompt_i : (prompt_i < 0 ? -prompt_i : prompt_i) - (prompt_q < 0 ? -prompt_q : prompt_q);
  st.fe_sum += uint32_t(f < 0 ? -f : f);
  st.ce_sum += uint32_t(d < 0 ? -d : d);
  st.win_cnt++;

  // Side-peak monitor
  if (pilot && mode == 0) {
    int64_t sb_early = magnitude(TAP_A_E) + magnitude(TAP_B_E);
    int64_t sb_late = magnitude(TAP_A_L) + magnitude(TAP_B_L);
    int64_t d_sb = loop::code_error(sb_early, sb_late, settings.off_sb);
    st.sp_sum += int32_t(d_sb - d);
    st.sp_cnt++;
  }

  uint32_t window = 1u << gains.wl;
  Report lock_report{};
  bool lock_report_valid = false;
  if (st.win_cnt >= window) {
    int64_t x = 2 * (int64_t(loop::log2_88(st.a_sum)) - int64_t(loop::log2_88(st.d_sum))) + 5795 -
                int64_t(loop::log2_88(n)) - int64_t(loop::log2_88(dump.code_rate)) + 8192;
    st.cn0 = uint16_t(loop::clamp((x * 49321) >> 14, 0, 65535));

    st.side = false;
    if (st.sp_cnt == window) {
      int32_t m = st.sp_sum >> gains.wl;
      int32_t abs_m = m < 0 ? -m : m;
      if (abs_m >= gains.spth) {
        int64_t k = (int64_t(abs_m) * settings.sc_ratio + (int64_t(1) << 26)) >> 27;
        if (k == 0) k = 1;
        int64_t hp = loop::divide(int64_t(1) << 35, settings.sc_ratio);
        int64_t step = k * hp;
        if (step > (1 << 24)) step = 1 << 24;
        out.update.slew = int32_t(m < 0 ? -step : step);
        out.update.half_cycle = (k % 2) != 0;
        out.reports.push_back({dump.chan, dump.gen, REPORT_SIDE, uint32_t(int32_t(m < 0 ? -k : k)), dump.time});
        st.side = true;
      }
    }

    int64_t margin = int64_t(loop::log2_88(st.a_sum)) - int64_t(loop::log2_88(uint64_t(st.i_sum > 0 ? st.i_sum : 0)));
    st.plock = (st.i_sum > 0 && margin <= gains.pth) || gains.pth == 0xFFFF;
    st.phase_margin = int32_t(st.i_sum > 0 ? margin : 99999);
    st.code_mean = st.ce_sum >> gains.wl;
    st.side_mean = st.sp_cnt == window ? st.sp_sum >> gains.wl : 0;
    bool freq_ok = (st.fe_sum >> gains.wl) <= gains.fth;
    st.flock = st.plock || freq_ok || (!st.missed && st.cn0 < loop::CN0_FLL);
    st.missed = !st.plock && !freq_ok;
    st.clock = (st.ce_sum >> gains.wl) <= gains.cth;

    // Main-peak confirmation
    bool full = st.sp_cnt == window;
    bool strong = st.cn0 >= loop::CN0_FLL;
    if (st.side) {
      st.sp_main = false;
      st.sp_run = 0;
      st.sp_wins = 0;
    } else if (!full) {
      st.sp_run = 0;
      st.sp_wins = 0;
    } else if (strong) {
      st.sp_main = true;
      st.sp_run = 0;
      st.sp_wins = 0;
    } else if (st.sp_wins + 1 == loop::SIDE_RUN) {
      int64_t run = st.sp_run + st.sp_sum;
      st.sp_main = (run < 0 ? -run : run) < ((3 * int64_t(gains.spth)) << (gains.wl + 1));
      st.sp_run = 0;
      st.sp_wins = 0;
    } else {
      st.sp_run += st.sp_sum;
      st.sp_wins++;
    }
    bool confirmed = st.sp_cnt == 0 || st.sp_main;

    bool lock = st.plock && st.clock && !st.side && (st.locked || confirmed);
    uint32_t bits = (st.plock ? 1u : 0u) | (st.flock ? 2u : 0u) | (st.clock ? 4u : 0u) | (st.side ? 8u : 0u);
    if (lock != st.locked) {
      lock_report = {dump.chan, dump.gen, lock ? REPORT_LOCK : REPORT_LOSS, bits, dump.time};
      lock_report_valid = true;
    }
    st.locked = lock;

    st.win_cnt = 0;
    st.sp_cnt = 0;
    st.a_sum = 0;
    st.d_sum = 0;
    st.i_sum = 0;
    st.fe_sum = 0;
    st.ce_sum = 0;
    st.sp_sum = 0;
    if (lock_report_valid) out.reports.push_back(lock_report);
    out.reports.push_back({dump.chan, dump.gen, REPORT_CN0, st.cn0, dump.time});
  }

  st.phi_prev = phi;
  st.mag_prev = prompt.magnitude;
  st.prev_valid = true;
  return out;
}

void LoopModel::attach(Model& model) {
  model.set_loop([this](const Dump& dump, const ChannelSettings& settings,
                        const std::array<std::vector<uint8_t>, 4>& secondary) {
    LoopOutput out = process(dump, settings, secondary);
    reports_.insert(reports_.end(), out.reports.begin(), out.reports.end());
    symbols_.insert(symbols_.end(), out.symbols.begin(), out.symbols.end());
    return out.update;
  });
}

std::vector<Report> LoopModel::take_reports() {
  std::vector<Report> out;
  out.swap(reports_);
  return out;
}

std::vector<Symbol> LoopModel::take_symbols() {
  std::vector<Symbol> out;
  out.swap(symbols_);
  return out;
}

}  // namespace lao
