#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>

#include "trk_model.h"

namespace {

const int kMaxChannels = 24;
const uint32_t kSamples = 40920;            // one 10,230-chip epoch at 40.92 Msps
const uint32_t kCodeRate = 1u << 30;        // 0.25 chip per sample
const double kSampleRate = 40.92e6;
const double kWord = 4294967296.0;
const int kSecLen[4] = {20, 100, 4, 100};
const uint32_t kLoopReset[8] = {0x0BB707D5u, 0x080022C0u, 0x00000512u, 0x50058CA3u,
                                0x080001B8u, 0x2400599Au, 0u, 0u};
const int kWatchRound = 240;                 // after the reset round, with 90 rounds left
const int kConfirmDumps = 32 * 32;          // a main-peak confirmation run of the reset window
const int kFadeRound = 60;                   // fading channels start, 170 rounds before the reset
const int kFadeWl = 2;

struct Channel {
  trk::Settings set;
  int gen;
  bool first;
  // replica side
  double carr_phase, code_phase;  // cycles, chips
  int32_t carr_freq;
  uint32_t code_rate;
  int sec_idx[4];
  bool wipe;
  // signal side
  double sig_phase, sig_freq, sig_code, sig_rate;  // per sample
  int sec_offset;                                  // true index minus replica index, pilot period
  double amplitude, noise;
  int data_bits[2];
  // lock watch of a weak or absent signal
  int watch;                                       // 0 none, 1 weak signal, 2 must never lock, 3 faded
  bool fade;                                       // amplitude alternates between 1 and 0.3
  int dumps, lock_at;
  // update waiting for its boundary
  bool pending;
  trk::Update pending_upd;
  int pending_gen;
};

struct Expected {
  int chan, gen;
  trk::Result res;
  uint64_t time_at;
};

std::mt19937_64 rng;
std::normal_distribution<double> gauss(0.0, 1.0);
trk::LoopModel *model;
int num_channels;
Channel chans[kMaxChannels];
uint8_t sec_code[kMaxChannels][4][128];
uint64_t now_samples;
std::deque<Expected> expect_upd;
std::deque<std::pair<Expected, trk::Report>> expect_rpt;
std::deque<std::pair<Expected, trk::Symbol>> expect_sym;
trk::Dump cur;
int errors;
int updates_checked, reports_seen[8], symbols_checked, restarts, resets;
bool data_taps;

double chip_value(int ch, int code, int idx) { return sec_code[ch][code][idx] ? -1.0 : 1.0; }

double corr_sideband(double tau) { return std::fabs(tau) >= 1.0 ? 0.0 : 1.0 - std::fabs(tau); }

double corr_fullband(double tau) {
  if (std::fabs(tau) >= 1.0) return 0.0;
  return (1.0 - std::fabs(tau)) * std::cos(3.0 * M_PI * tau);
}

void start_channel(int ch, int mode, bool sync_en, bool sec_valid, bool data_en, int n_ext, double code_error,
                   double freq_error_hz) {
  Channel &c = chans[ch];
  c.set = {};
  for (int i = 0; i < 8; i++) c.set.word[i] = kLoopReset[i];
  c.set.mode = mode;
  c.set.n_ext = n_ext;
  c.set.sync_en = sync_en;
  c.set.data_en = data_en;
  c.set.sec_valid = sec_valid;
  c.set.off_fb = 13;
  c.set.off_sb = 64;
  c.set.ratio = 0x1800;
  for (int k = 0; k < 4; k++) c.set.sec_len[k] = kSecLen[k];
  c.gen = (c.gen + 1) & 0xFF;
  c.first = true;
  c.pending = false;

  double doppler_hz = 1500.0 * ((ch % 7) - 3);
  c.sig_freq = doppler_hz / kSampleRate;
  c.sig_rate = 0.25 * (1.0 + doppler_hz / 1191.795e6);
  c.carr_freq = int32_t(std::lround((doppler_hz + freq_error_hz) / kSampleRate * kWord));
  c.code_rate = uint32_t(std::lround(c.sig_rate / 0.25 * double(kCodeRate)));  // aided from acquisition
  c.carr_phase = 0.0;
  c.sig_phase = double(rng() % 1000) / 1000.0;
  c.code_phase = c.sig_code + code_error;
  c.wipe = sec_valid;
  if (sec_valid) {
    c.sec_offset = 0;
  } else {
    c.sec_offset = int(rng() % 100);
  }
  for (int k = 0; k < 4; k++) c.sec_idx[k] = 0;
  // 45 dB-Hz at 1 ms
  c.noise = 8.0 * std::sqrt(double(kSamples));
  c.amplitude = c.noise * std::sqrt(2.0 * std::pow(10.0, 4.5) * 1e-3);
  c.watch = 0;
  c.fade = false;
  c.dumps = 0;
  c.lock_at = 0;
  restarts++;
}

// Joint pilot tracking of a composite signal at 35 dB-Hz, half of it in the pilots that the
// full-band prompt sees, or of noise alone. Both start on the true code phase and Doppler.
void start_watched(int ch, bool signal) {
  Channel &c = chans[ch];
  start_channel(ch, 0, false, true, false, 1, 0.0, 0.0);
  c.amplitude = signal ? c.noise * std::sqrt(2.0 * 0.5 * std::pow(10.0, 3.5) * 1e-3) : 0.0;
  c.watch = signal ? 1 : 2;
}

// A noise-free joint pilot signal whose amplitude alternates from dump to dump, so that its C/N0
// estimate stays near 27 dB-Hz and every window adds to a main-peak confirmation run. SPTH is set
// above the side-peak response, so that a channel on the side peak is never corrected and its run
// must find the side peak instead.
void start_faded(int ch, double code_error) {
  Channel &c = chans[ch];
  start_channel(ch, 0, false, true, false, 1, code_error, 0.0);
  c.noise = 0.0;
  c.fade = true;
  c.watch = code_error == 0.0 ? 3 : 2;
  c.set.word[3] = (c.set.word[3] & ~0x000F0000u) | (uint32_t(kFadeWl) << 16);
  c.set.word[5] = (c.set.word[5] & 0xFFFFu) | (30000u << 16);
}

// Restarts a channel at the edges of the arithmetic: a noise-free signal against the top of the
// carrier and code words with the largest gains, or no signal at all.
void start_edge(int ch, int kind) {
  Channel &c = chans[ch];
  start_channel(ch, 0, false, true, true, 1, kind == 1 ? -0.3 : 0.3, 200.0);
  c.set.word[0] = 0xFFFFFFFFu;
  c.set.word[1] = 0x0000FFFFu;
  c.set.word[2] = 0x0000FFFFu;
  c.noise = 0.0;
  c.amplitude = kind == 0 ? 0.0 : 3.0e7;
  if (kind == 1) {
    c.carr_freq = 0x7FFFFF00;
    c.code_rate = 0xFFFFFF00u;
  } else if (kind == 2) {
    c.carr_freq = int32_t(0x80000100u);
    c.code_rate = 0x100u;
  }
}

void apply_update(Channel &c) {
  if (!c.pending) return;
  c.pending = false;
  if (c.pending_gen != c.gen) return;
  c.carr_freq = c.pending_upd.carr_freq;
  c.code_rate = c.pending_upd.code_rate;
  c.code_phase += double(c.pending_upd.slew) / 16777216.0;
  if (c.pending_upd.half_cycle) c.carr_phase += 0.5;
  if (c.pending_upd.sync) {
    for (int k = 0; k < 4; k++) c.sec_idx[k] = (c.sec_idx[k] + c.pending_upd.sec_adj[k]) % kSecLen[k];
    c.sec_offset -= c.pending_upd.sec_adj[1];
    c.wipe = true;
  }
}

int64_t quantize(double v) { return int64_t(std::llround(v)); }

void make_dump(int ch) {
  Channel &c = chans[ch];
  const double n = double(kSamples);
  const double carr_step = double(c.carr_freq) / kWord;
  const double rate = double(c.code_rate) / kWord;

  double phase_err = (c.sig_phase + c.sig_freq * n / 2) - (c.carr_phase + carr_step * n / 2);
  double freq_err = c.sig_freq - carr_step;
  double x = M_PI * freq_err * n;
  double atten = std::fabs(x) < 1e-9 ? 1.0 : std::sin(x) / x;
  double tau = (c.code_phase + rate * n / 2) - (c.sig_code + c.sig_rate * n / 2);

  // secondary chips seen by the taps, true index = replica index + offset for the pilots
  auto true_idx = [&](int k) { return ((c.sec_idx[k] + c.sec_offset) % kSecLen[k] + kSecLen[k]) % kSecLen[k]; };
  double sign[4];
  for (int k = 0; k < 4; k++) {
    sign[k] = chip_value(ch, k, true_idx(k));
    if (c.wipe) sign[k] *= chip_value(ch, k, c.sec_idx[k]);
  }
  double data_a = sign[0] * (c.data_bits[0] ? -1.0 : 1.0);
  double data_b = sign[2] * (c.data_bits[1] ? -1.0 : 1.0);

  const double h_fb = c.set.off_fb / 256.0, h_sb = c.set.off_sb / 256.0;
  const double offset[13] = {0.25, h_fb, 0.0, -h_fb, -0.25, h_sb, 0.0, -h_sb, h_sb, 0.0, -h_sb, 0.0, 0.0};
  trk::Dump &d = cur;
  d.chan = ch;
  d.gen = c.gen;
  d.first = c.first;
  d.sec_wipe = c.wipe;
  d.count = kSamples;
  d.time_at = now_samples;
  for (int k = 0; k < 4; k++) d.sec_idx[k] = c.sec_idx[k];
  d.carr_freq = c.carr_freq;
  d.code_rate = c.code_rate;
  // The early, prompt and late taps of one band share noise as their replicas overlap, which keeps
  // the code discriminator noise near that of a real correlator.
  double noise_i[13], noise_q[13];
  for (int t = 0; t < 13; t++) {
    noise_i[t] = gauss(rng);
    noise_q[t] = gauss(rng);
  }
  auto correlate = [&](double *z, int first, double r1, double r2) {
    const double l22 = std::sqrt(1.0 - r1 * r1);
    const double l32 = (r1 - r2 * r1) / l22;
    const double l33 = std::sqrt(1.0 - r2 * r2 - l32 * l32);
    const double e = z[first], p = z[first + 1], l = z[first + 2];
    z[first + 1] = r1 * e + l22 * p;
    z[first + 2] = r2 * e + l32 * p + l33 * l;
  };
  for (double *z : {noise_i, noise_q}) {
    correlate(z, 1, corr_fullband(h_fb), corr_fullband(2.0 * h_fb));
    correlate(z, 5, corr_sideband(h_sb), corr_sideband(2.0 * h_sb));
    correlate(z, 8, corr_sideband(h_sb), corr_sideband(2.0 * h_sb));
  }
  for (int t = 0; t < 13; t++) {
    double g;
    if (t <= 4) {
      g = 0.5 * (sign[1] + sign[3]) * corr_fullband(tau + offset[t]);
    } else if (t <= 7) {
      g = 0.5 * sign[1] * corr_sideband(tau + offset[t]);
    } else if (t <= 10) {
      g = 0.5 * sign[3] * corr_sideband(tau + offset[t]);
    } else {
      g = 0.5 * (t == 11 ? data_a : data_b) * corr_sideband(tau);
    }
    double a = c.amplitude * (c.fade && (c.dumps & 1) ? 0.3 : 1.0) * atten * g;
    double re = a * std::cos(2 * M_PI * phase_err) + c.noise * noise_i[t];
    double im = a * std::sin(2 * M_PI * phase_err) + c.noise * noise_q[t];
    d.tap_i[t] = quantize(re);
    d.tap_q[t] = quantize(im);
    if (!data_taps && t >= 11) d.tap_i[t] = d.tap_q[t] = 0;
  }

  // reference result, in arrival order
  uint8_t pilots[2][128];
  for (int i = 0; i < 128; i++) {
    pilots[0][i] = sec_code[ch][1][i];
    pilots[1][i] = sec_code[ch][3][i];
  }
  Expected e{ch, c.gen, model->dump(d, c.set, pilots), d.time_at};
  expect_upd.push_back(e);
  for (auto &r : e.res.reports) expect_rpt.push_back({e, r});
  for (auto &s : e.res.symbols) expect_sym.push_back({e, s});

  // boundary: advance both sides, then apply the update of the previous dump
  c.first = false;
  c.dumps++;
  c.carr_phase += carr_step * n;
  c.code_phase += rate * n;
  c.sig_phase += c.sig_freq * n;
  c.sig_code += c.sig_rate * n;
  c.sig_freq += 2.0e-3 / kSampleRate;  // 2 Hz/s of dynamics
  c.carr_phase -= std::floor(c.carr_phase);
  c.sig_phase -= std::floor(c.sig_phase);
  for (int k = 0; k < 4; k++) {
    c.sec_idx[k] = (c.sec_idx[k] + 1) % kSecLen[k];
    if (c.sec_idx[k] == 0 && (k == 0 || k == 2)) c.data_bits[k / 2] = int(rng() & 1);
  }
  apply_update(c);
}

}  // namespace

extern "C" {

void trk_tb_init(int seed, int with_data_taps, int channels) {
  rng.seed(uint64_t(seed) * 7919u + 17u);
  data_taps = with_data_taps != 0;
  num_channels = channels;
  model = new trk::LoopModel(data_taps);
  for (int ch = 0; ch < num_channels; ch++) {
    for (int k = 0; k < 4; k++)
      for (int i = 0; i < 128; i++) sec_code[ch][k][i] = uint8_t(rng() & 1);
    chans[ch].gen = int(rng() % 256);
    chans[ch].sig_code = 0.0;
  }
  if (num_channels < kMaxChannels) {
    // a small build: one secondary search, one side peak and one extended sum
    start_channel(0, 0, true, false, true, 1, 0.05, 15.0);
    start_channel(1, 0, false, true, true, 1, 1.0 / 3.0, 2.0);
    start_channel(2, 2, true, true, true, 4, -0.04, 5.0);
    return;
  }
  // joint, E5a and E5b channels that search the secondary phase together
  for (int ch = 0; ch < 16; ch++) start_channel(ch, ch < 8 ? 0 : (ch < 12 ? 1 : 2), true, false, true, 1, 0.05, 15.0);
  // supplied secondary phase with extended sums
  const int ext[4] = {1, 2, 4, 3};
  for (int ch = 16; ch < 20; ch++) start_channel(ch, 0, true, true, true, ext[ch - 16], -0.04, 5.0);
  // started on the nearest side peak
  start_channel(20, 0, false, true, false, 1, 1.0 / 3.0, 2.0);
  start_channel(21, 0, false, true, true, 1, -1.0 / 3.0, 2.0);
  start_channel(22, 1, false, true, true, 1, 0.02, 3.0);
  // no secondary search and no wipe, Costas only
  start_channel(23, 2, false, false, false, 1, 0.0, 8.0);
}

// Scenario events before a round: new generations on a few channels.
void trk_tb_round(int round) {
  if (round == kWatchRound) {
    start_watched(1, true);
    start_watched(2, false);
  }
  if (num_channels < kMaxChannels) {
    if (round == 180) start_channel(0, 1, true, false, true, 1, -0.1, 10.0);
    return;
  }
  if (round == kFadeRound) {
    start_faded(4, 0.0);
    start_faded(5, 1.0 / 3.0);
  }
  if (round == 180) {
    start_channel(3, 0, true, false, true, 1, 0.1, -20.0);
    start_channel(17, 0, true, true, true, 2, 0.0, 4.0);
  }
  if (round == 260) start_channel(9, 1, true, false, true, 1, -0.1, 10.0);
  if (round == 290) {
    start_edge(21, 2);
    start_edge(22, 1);
    start_edge(23, 0);
  }
}

int trk_tb_cfg_word(int ch, int i) { return int(chans[ch].set.word[i]); }

int trk_tb_cfg_field(int ch, int field) {
  const trk::Settings &s = chans[ch].set;
  switch (field) {
    case 0: return s.mode;
    case 1: return 1;  // N_INT
    case 2: return s.n_ext;
    case 3: return s.sync_en;
    case 4: return s.data_en;
    case 5: return s.sec_valid;
    case 6: return s.off_fb;
    case 7: return s.off_sb;
    case 8: return int(s.ratio);
    default: return s.sec_len[field - 9];
  }
}

int trk_tb_sec_word(int ch, int code, int word) {
  uint32_t v = 0;
  for (int b = 0; b < 32; b++) v |= uint32_t(sec_code[ch][code][word * 32 + b]) << b;
  return int(v);
}

void trk_tb_make_dump(int ch) { make_dump(ch); }

void trk_tb_next_time() { now_samples += kSamples; }

long long trk_tb_dump_field(int field) {
  switch (field) {
    case 0: return cur.chan;
    case 1: return cur.gen;
    case 2: return cur.first;
    case 3: return cur.sec_wipe;
    case 4: return cur.count;
    case 5: return (long long)cur.time_at;
    case 6: return cur.carr_freq;
    case 7: return cur.code_rate;
    default: return cur.sec_idx[field - 8];
  }
}

long long trk_tb_dump_tap(int tap, int comp) { return comp ? cur.tap_q[tap] : cur.tap_i[tap]; }

void trk_tb_check_update(int chan, int gen, int carr, int rate, int slew, int half, int sync, int adj) {
  if (expect_upd.empty()) {
    printf("ERROR update for channel %d with none expected\n", chan);
    errors++;
    return;
  }
  Expected e = expect_upd.front();
  expect_upd.pop_front();
  const trk::Update &u = e.res.upd;
  int adj_exp = u.sec_adj[0] | (u.sec_adj[1] << 7) | (u.sec_adj[2] << 14) | (u.sec_adj[3] << 21);
  bool ok = chan == e.chan && gen == e.gen && carr == u.carr_freq && uint32_t(rate) == u.code_rate &&
            slew == u.slew && half == u.half_cycle && sync == u.sync && (!sync || adj == adj_exp);
  if (!ok) {
    if (errors < 20)
      printf("ERROR update ch %d/%d gen %d/%d carr %d/%d rate %u/%u slew %d/%d half %d/%d sync %d/%d adj %x/%x\n",
             chan, e.chan, gen, e.gen, carr, u.carr_freq, uint32_t(rate), u.code_rate, slew, u.slew, half,
             u.half_cycle, sync, u.sync, adj, adj_exp);
    errors++;
  }
  updates_checked++;
  Channel &c = chans[chan];
  c.pending = true;
  c.pending_gen = gen;
  c.pending_upd = u;
}

void trk_tb_check_report(int chan, int gen, int kind, int value, long long time_at) {
  if (expect_rpt.empty()) {
    printf("ERROR report kind %d for channel %d with none expected\n", kind, chan);
    errors++;
    return;
  }
  auto p = expect_rpt.front();
  expect_rpt.pop_front();
  bool ok = chan == p.first.chan && gen == p.first.gen && kind == p.second.kind &&
            uint32_t(value) == p.second.value && uint64_t(time_at) == p.first.time_at;
  if (!ok) {
    if (errors < 20)
      printf("ERROR report ch %d/%d kind %d/%d value %08x/%08x\n", chan, p.first.chan, kind, p.second.kind,
             uint32_t(value), p.second.value);
    errors++;
  }
  if (kind >= 0 && kind < 8) reports_seen[kind]++;
  Channel &c = chans[chan];
  if (c.watch != 0 && gen == c.gen && kind == 1 && c.lock_at == 0) c.lock_at = c.dumps;
}

void trk_tb_check_symbol(int chan, int gen, int code, long long time_at, long long sum_i, long long sum_q) {
  if (expect_sym.empty()) {
    printf("ERROR symbol for channel %d with none expected\n", chan);
    errors++;
    return;
  }
  auto p = expect_sym.front();
  expect_sym.pop_front();
  bool ok = chan == p.first.chan && gen == p.first.gen && code == p.second.code &&
            uint64_t(time_at) == p.second.time_at && sum_i == p.second.sum_i && sum_q == p.second.sum_q;
  if (!ok) {
    if (errors < 20)
      printf("ERROR symbol ch %d code %d/%d i %lld/%lld q %lld/%lld\n", chan, code, p.second.code, sum_i,
             (long long)p.second.sum_i, sum_q, (long long)p.second.sum_q);
    errors++;
  }
  symbols_checked++;
}

// The DUT was reset: results in flight are lost and every channel restarts with a first dump.
void trk_tb_reset() {
  expect_upd.clear();
  expect_rpt.clear();
  expect_sym.clear();
  for (int ch = 0; ch < num_channels; ch++) {
    chans[ch].first = true;
    chans[ch].pending = false;
  }
  resets++;
}

int trk_tb_outstanding() { return int(expect_upd.size() + expect_rpt.size() + expect_sym.size()); }

// Final checks: nothing left over, and every result kind was exercised.
int trk_tb_finish() {
  if (trk_tb_outstanding() != 0) {
    printf("ERROR %zu updates, %zu reports and %zu symbols never arrived\n", expect_upd.size(), expect_rpt.size(),
           expect_sym.size());
    errors++;
  }
  printf("updates %d, reports lock %d loss %d sync %d side %d cn0 %d, symbols %d, generations %d, resets %d\n",
         updates_checked, reports_seen[1], reports_seen[2], reports_seen[3], reports_seen[4], reports_seen[5],
         symbols_checked, restarts, resets);
  const int need[4] = {1, 3, 4, 5};
  for (int k : need) {
    if (reports_seen[k] == 0) {
      printf("ERROR no report of kind %d was produced\n", k);
      errors++;
    }
  }
  for (int ch = 0; ch < num_channels; ch++) {
    const Channel &c = chans[ch];
    // Below 40 dB-Hz a joint pilot channel must not lock before its confirmation run has ended.
    if (c.watch == 1 && c.lock_at != 0 && c.lock_at < kConfirmDumps) {
      printf("ERROR channel %d at 35 dB-Hz reported lock at dump %d, before its confirmation run\n", ch, c.lock_at);
      errors++;
    }
    if (c.watch == 2 && c.lock_at != 0) {
      printf("ERROR channel %d on noise alone or on a side peak reported lock at dump %d\n", ch, c.lock_at);
      errors++;
    }
    if (c.watch == 3 && (c.lock_at == 0 || c.lock_at < (32 << kFadeWl))) {
      printf("ERROR faded channel %d on the main peak: lock at dump %d, expected at the end of its run\n", ch,
             c.lock_at);
      errors++;
    }
    if (c.watch != 0) printf("watched channel %d: %d dumps, lock at %d\n", ch, c.dumps, c.lock_at);
  }
  printf("confirmation runs: %d found the main peak, %d did not\n", model->runs_confirmed, model->runs_rejected);
  if (num_channels == kMaxChannels && (model->runs_confirmed == 0 || model->runs_rejected == 0)) {
    printf("ERROR the faded channels did not end a confirmation run each way\n");
    errors++;
  }
  if (data_taps && symbols_checked == 0) {
    printf("ERROR no symbol was produced\n");
    errors++;
  }
  return errors;
}

}  // extern "C"
