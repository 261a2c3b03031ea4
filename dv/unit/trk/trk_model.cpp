#include "trk_model.h"

#include <algorithm>
#include <cstdlib>
#include <cstring>

namespace trk {

namespace {

const int kPilotTap[9] = {1, 2, 3, 5, 6, 7, 8, 9, 10};
const int kAtan[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
const int kLogCorr[16] = {3, 9, 14, 17, 20, 21, 22, 22, 21, 20, 18, 16, 13, 10, 6, 2};

enum { kRptLock = 1, kRptLoss = 2, kRptSync = 3, kRptSide = 4, kRptCn0 = 5 };
const int64_t kCn0Fll = 10240;
const int kRunWindows = 32;

int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : (x > hi ? hi : x); }
int64_t sat40(int64_t x) { return clamp(x, -(int64_t(1) << 39), (int64_t(1) << 39) - 1); }
int32_t wrap16(int64_t a) { return int32_t(int16_t(uint16_t(a & 0xFFFF))); }

int32_t fold(int32_t a) {
  if (a >= (1 << 14)) return a - (1 << 15);
  if (a < -(1 << 14)) return a + (1 << 15);
  return a;
}

// arithmetic shift right of a signed value, rounding towards minus infinity
int64_t asr(int64_t x, int n) { return x >> n; }
int64_t absv(int64_t x) { return x < 0 ? -x : x; }

int bitlen(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

// code error in 2^-16 chip from early and late magnitudes
int64_t code_error(uint64_t early, uint64_t late, int half) {
  uint64_t sum = early + late;
  int64_t q = 0;
  if (sum != 0) {
    int sh = std::max(0, bitlen(sum) - 24);
    uint64_t e = early >> sh, l = late >> sh;
    q = LoopModel::div((int64_t(e) - int64_t(l)) * 65536, e + l);
  }
  return asr(q * (256 - half), 8);
}

}  // namespace

LoopModel::LoopModel(bool data_taps) : data_taps_(data_taps) { std::memset(ch_, 0, sizeof(ch_)); }

void LoopModel::cordic(int64_t x, int64_t y, int32_t &phi, uint64_t &mag) {
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = -(1 << 15);
  }
  for (int i = 0; i < 14; i++) {
    int64_t xs = asr(x, i), ys = asr(y, i);
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      z = z + kAtan[i];
    } else {
      x = x - ys;
      y = y + xs;
      z = z - kAtan[i];
    }
  }
  phi = wrap16(z);
  mag = uint64_t(x);
}

int64_t LoopModel::div(int64_t y, uint64_t x) {
  const uint64_t qmax = (uint64_t(1) << 28) - 1;
  uint64_t a = uint64_t(absv(y));
  uint64_t q = x == 0 ? qmax : std::min(a / x, qmax);
  return y < 0 ? -int64_t(q) : int64_t(q);
}

uint32_t LoopModel::log2q(uint64_t v) {
  if (v == 0) return 0;
  int k = bitlen(v) - 1;
  uint32_t m = k >= 8 ? uint32_t((v >> (k - 8)) & 255) : uint32_t((v << (8 - k)) & 255);
  return 256 * k + m + kLogCorr[m >> 4];
}

Result LoopModel::dump(const Dump &d, const Settings &s, const uint8_t pilot_code[2][128]) {
  Result res;
  Chan &c = ch_[d.chan];

  const uint32_t k1 = s.word[0] & 0xFFFF, k2 = s.word[0] >> 16;
  const uint32_t k3 = s.word[1] & 0xFFFF, f1 = s.word[1] >> 16;
  const uint32_t c1 = s.word[2] & 0xFFFF, c2 = s.word[2] >> 16;
  const uint32_t aid = s.word[3] & 0xFFFF;
  const int wl = std::min<int>((s.word[3] >> 16) & 15, 8);
  const uint32_t sync_th = s.word[3] >> 24;
  const uint32_t pth = s.word[4] & 0xFFFF, fth = s.word[4] >> 16;
  const uint32_t cth = s.word[5] & 0xFFFF, spth = s.word[5] >> 16;
  const bool joint = s.mode != 1 && s.mode != 2;
  const bool mode_b = s.mode == 2;

  // Reinitialisation
  if (d.first) {
    std::memset(&c, 0, sizeof(c));
    c.w2 = int64_t(d.carr_freq) * 256;
    c.carr_base = c.last_carr = d.carr_freq;
    c.rate_base = c.last_rate = d.code_rate;
    c.stage = d.sec_wipe;
    c.flock = true;
  }
  if (d.sec_wipe != c.stage) {
    c.stage = d.sec_wipe;
    c.prev_valid = false;
    c.ext_cnt = 0;
    c.ext_count = 0;
    std::memset(c.ext_i, 0, sizeof(c.ext_i));
    std::memset(c.ext_q, 0, sizeof(c.ext_q));
  }

  // Symbols
  const bool sym_en = data_taps_ && s.data_en && d.sec_wipe;
  for (int j = 0; j < 2; j++) {
    int idx = d.sec_idx[j == 0 ? 0 : 2];
    int tap = j == 0 ? 11 : 12;
    if (!sym_en) {
      c.sym_open[j] = false;
    } else if (idx == 0) {
      if (c.sym_open[j]) res.symbols.push_back({j, c.sym_time[j], c.sym_i[j], c.sym_q[j]});
      c.sym_open[j] = true;
      c.sym_time[j] = d.time_at;
      c.sym_i[j] = d.tap_i[tap];
      c.sym_q[j] = d.tap_q[tap];
    } else if (c.sym_open[j]) {
      c.sym_i[j] += d.tap_i[tap];
      c.sym_q[j] += d.tap_q[tap];
    }
  }

  // Extended sums
  int64_t in_i[9], in_q[9];
  uint64_t n;
  const bool pilot = d.sec_wipe;
  if (pilot) {
    for (int t = 0; t < 9; t++) {
      c.ext_i[t] += d.tap_i[kPilotTap[t]];
      c.ext_q[t] += d.tap_q[kPilotTap[t]];
    }
    c.ext_count += d.count;
    c.ext_cnt++;
    if (c.ext_cnt < s.n_ext) {
      res.upd = {c.last_carr, c.last_rate, 0, 0, 0, {0, 0, 0, 0}};
      return res;
    }
    for (int t = 0; t < 9; t++) {
      in_i[t] = c.ext_i[t];
      in_q[t] = c.ext_q[t];
      c.ext_i[t] = c.ext_q[t] = 0;
    }
    n = c.ext_count;
    c.ext_count = 0;
    c.ext_cnt = 0;
  } else {
    for (int t = 0; t < 9; t++) {
      in_i[t] = d.tap_i[kPilotTap[t]];
      in_q[t] = d.tap_q[kPilotTap[t]];
    }
    n = d.count;
  }

  // Tap selection, pilot-list positions: 0 FB E, 1 FB P, 2 FB L, 3 A E, 4 A P, 5 A L, 6 B E, 7 B P, 8 B L
  auto mag_of = [&](int pos) {
    int32_t phi;
    uint64_t m;
    cordic(in_i[pos], in_q[pos], phi, m);
    return m;
  };
  int p_pos = (pilot && joint) ? 1 : (mode_b ? 7 : 4);
  int32_t phi;
  uint64_t mag_p;
  cordic(in_i[p_pos], in_q[p_pos], phi, mag_p);

  uint64_t early, late;
  int half;
  if (pilot && joint) {
    early = mag_of(0);
    late = mag_of(2);
    half = s.off_fb;
  } else if (mode_b) {
    early = mag_of(6);
    late = mag_of(8);
    half = s.off_sb;
  } else if (joint) {
    early = mag_of(3) + mag_of(6);
    late = mag_of(5) + mag_of(8);
    half = s.off_sb;
  } else {
    early = mag_of(3);
    late = mag_of(5);
    half = s.off_sb;
  }

  // Discriminators
  const bool prev_valid = c.prev_valid;
  int32_t e = pilot ? phi : fold(phi);
  int32_t dd = wrap16(int64_t(phi) - c.phi_prev);
  int32_t f = prev_valid ? fold(dd) : 0;
  int64_t dcode = code_error(early, late, half);
  int64_t e_n = div(int64_t(e) * (int64_t(1) << 24), n);
  int64_t f_n = div(int64_t(f) * (int64_t(1) << 24), n);
  int64_t d_n = div(dcode * (int64_t(1) << 24), n);

  // Sync history
  const int pcode = mode_b ? 3 : 1;
  const int ls = s.sec_len[pcode];
  const bool sync_needed = s.sync_en && !s.sec_valid && !c.synced && !pilot;
  if (sync_needed && prev_valid) {
    int sidx = d.sec_idx[pcode];
    c.hist[sidx] = (dd >= (1 << 14) || dd < -(1 << 14)) ? 1 : 0;
    c.hist_valid[sidx] = 1;
  }

  // Filters
  int64_t fll = c.flock ? 0 : asr(int64_t(f1) * f_n, 16);
  c.w3 = sat40(c.w3 + asr(int64_t(k3) * e_n, 16));
  c.w2 = sat40(c.w2 + asr(c.w3, 16) + asr(int64_t(k2) * e_n, 24) + fll);
  int64_t carr = clamp(asr(sat40(c.w2 + asr(int64_t(k1) * e_n, 16)) + 128, 8), INT32_MIN, INT32_MAX);
  c.v2 = sat40(c.v2 + asr(int64_t(c2) * d_n, 24));
  int64_t dc = clamp(carr - c.carr_base, INT32_MIN, INT32_MAX);
  int64_t aid_term = asr(dc * int64_t(aid), 14);
  int64_t rate = clamp(asr(int64_t(c.rate_base) * 256 + aid_term + c.v2 + asr(int64_t(c1) * d_n, 16) + 128, 8), 0,
                       int64_t(0xFFFFFFFFu));
  res.upd = {int32_t(carr), uint32_t(rate), 0, 0, 0, {0, 0, 0, 0}};
  c.last_carr = int32_t(carr);
  c.last_rate = uint32_t(rate);

  // Window
  c.a_sum += mag_p;
  if (prev_valid) c.d_sum += mag_p >= c.mag_prev ? mag_p - c.mag_prev : c.mag_prev - mag_p;
  c.i_sum += pilot ? in_i[p_pos] : absv(in_i[p_pos]) - absv(in_q[p_pos]);
  c.fe_sum += absv(f);
  c.ce_sum += absv(dcode);
  if (pilot && joint) {
    early = mag_of(3) + mag_of(6);
    late = mag_of(5) + mag_of(8);
    int64_t d_sb = code_error(early, late, s.off_sb);
    c.sp_sum += d_sb - dcode;
    c.sp_cnt++;
  }
  c.win_cnt++;
  c.phi_prev = phi;
  c.mag_prev = mag_p;
  c.prev_valid = true;

  Report side{0, 0}, lock{0, 0}, cn0r{0, 0};
  const int w = 1 << wl;
  if (c.win_cnt == w) {
    int64_t x = 2 * (int64_t(log2q(c.a_sum)) - int64_t(log2q(c.d_sum))) + 5795 - log2q(n) - log2q(d.code_rate) + 8192;
    int64_t cn0 = clamp(asr(x * 49321, 14), 0, 65535);
    cn0r = {kRptCn0, uint32_t(cn0)};

    bool peak = false;
    if (c.sp_cnt == w) {
      int64_t m = asr(c.sp_sum, wl);
      if (uint64_t(absv(m)) >= spth) {
        int64_t k = (absv(m) * int64_t(s.ratio) + (int64_t(1) << 26)) >> 27;
        if (k == 0) k = 1;
        int64_t hp = div(int64_t(1) << 35, s.ratio);
        int64_t mag = std::min<int64_t>(k * hp, int64_t(1) << 24);
        res.upd.slew = int32_t(m < 0 ? -mag : mag);
        res.upd.half_cycle = int(k & 1);
        side = {kRptSide, uint32_t(int32_t(m < 0 ? -k : k))};
        peak = true;
      }
    }

    bool plock = (c.i_sum > 0 && int64_t(log2q(c.a_sum)) - int64_t(log2q(uint64_t(c.i_sum))) <= int64_t(pth)) ||
                 pth == 0xFFFF;
    bool freq = (c.fe_sum >> wl) <= fth;
    bool flock = plock || freq || (!c.missed && cn0 < kCn0Fll);
    c.missed = !plock && !freq;
    bool clock = (c.ce_sum >> wl) <= cth;

    // The main peak is confirmed by a strong window, or by a run of 32 full windows whose mean
    // stays below 3 SPTH / 16. A correction or a window that is not wholly joint pilot ends the run.
    bool full = c.sp_cnt == w;
    bool run_end = peak || !full || cn0 >= kCn0Fll || c.run_windows == kRunWindows - 1;
    if (peak) {
      c.main_seen = false;
    } else if (full && cn0 >= kCn0Fll) {
      c.main_seen = true;
    } else if (full && c.run_windows == kRunWindows - 1) {
      c.main_seen = absv(c.run_sum + c.sp_sum) * 16 < int64_t(spth) * 3 * (int64_t(kRunWindows) << wl);
      (c.main_seen ? runs_confirmed : runs_rejected)++;
    }
    if (run_end) {
      c.run_sum = 0;
      c.run_windows = 0;
    } else {
      c.run_sum += c.sp_sum;
      c.run_windows++;
    }
    bool now = plock && clock && !peak && (c.locked || c.sp_cnt == 0 || c.main_seen);
    uint32_t bits = (plock ? 1 : 0) | (flock ? 2 : 0) | (clock ? 4 : 0) | (peak ? 8 : 0);
    if (now && !c.locked) lock = {kRptLock, bits};
    if (!now && c.locked) lock = {kRptLoss, bits};
    c.locked = now;
    c.plock = plock;
    c.flock = flock;
    c.clock = clock;
    c.win_cnt = c.sp_cnt = 0;
    c.a_sum = c.d_sum = c.fe_sum = c.ce_sum = 0;
    c.i_sum = 0;
    c.sp_sum = 0;
  }

  // Secondary sync search
  Report sync{0, 0};
  if (sync_needed) {
    bool all = true;
    for (int i = 0; i < ls; i++) all = all && c.hist_valid[i];
    if (all) {
      const uint8_t *code = pilot_code[pcode == 3 ? 1 : 0];
      int t[128];
      for (int i = 0; i < ls; i++) t[i] = code[i] ^ code[(i - 1 + ls) % ls];
      int best = -1, best_delta = 0;
      for (int delta = 0; delta < ls; delta++) {
        int score = 0;
        for (int si = 0; si < ls; si++) score += c.hist[si] == t[(si + delta) % ls];
        if (score > best) {
          best = score;
          best_delta = delta;
        }
      }
      if (best >= int(sync_th)) {
        c.synced = true;
        res.upd.sync = 1;
        for (int k = 0; k < 4; k++) res.upd.sec_adj[k] = best_delta % s.sec_len[k];
        sync = {kRptSync, uint32_t(best_delta)};
      }
    }
  }

  if (sync.kind) res.reports.push_back(sync);
  if (side.kind) res.reports.push_back(side);
  if (lock.kind) res.reports.push_back(lock);
  if (cn0r.kind) res.reports.push_back(cn0r);
  return res;
}

}  // namespace trk
