#include "lao_model.h"

#include <stdexcept>

namespace lao {

namespace {

constexpr int32_t ACC_MAX = (1 << (ACC_BITS - 1)) - 1;
constexpr int32_t ACC_MIN = -(1 << (ACC_BITS - 1));
constexpr uint32_t SCP_MASK = (1u << 28) - 1;

int chip_sign(uint8_t bit) { return bit ? -1 : 1; }

}  // namespace

uint32_t IntakeState::dc_est() const {
  uint32_t low = uint32_t(dc_i >> 8) & 0xFFFFu;
  uint32_t high = uint32_t(dc_q >> 8) & 0xFFFFu;
  return low | (high << 16);
}

// FIXED-POINT STEPS

namespace arith {

const int WIPE_COS[16] = {3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1, 1, 2, 2, 3};
const int WIPE_SIN[16] = {1, 2, 2, 3, 3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1};

int dc_remove(int x, int32_t& estimate, int shift) {
  if (shift == 0) {
    estimate = 0;
    return x;
  }
  int y = x - (estimate >> 16);
  int32_t difference = int32_t(x) * 65536 - estimate;
  estimate += difference >> shift;
  return y;
}

int requantize(int y, int shift) {
  int r = (y + (shift > 0 ? 1 << (shift - 1) : 0)) >> shift;
  if (r < -8) r = -8;
  if (r > 7) r = 7;
  return r;
}

Pair wipe(int xi, int xq, int phase_index) {
  int c = WIPE_COS[phase_index & 15];
  int s = WIPE_SIN[phase_index & 15];
  return {xi * c + xq * s, xq * c - xi * s};
}

TapChip tap_chip(uint32_t chip, uint32_t frac, int offset, uint32_t code_len) {
  int t = int(frac >> 24) + offset;
  int d = t >> 8;
  int64_t u = int64_t(chip) + d;
  if (u < 0) return {code_len - 1, -1};
  if (u >= int64_t(code_len)) return {0, 1};
  return {uint32_t(u), 0};
}

int wrap_index(int index, int length) {
  if (index < 0) return index + length;
  if (index >= length) return index - length;
  return index;
}

uint32_t subcarrier_phase(uint32_t chip, uint32_t frac, uint16_t ratio) {
  uint64_t x = (uint64_t(chip) << 16) | (frac >> 16);
  return uint32_t((x * ratio) & SCP_MASK);
}

uint32_t tap_subcarrier_phase(uint32_t prompt_phase, int offset, uint16_t ratio) {
  int64_t shifted = int64_t(prompt_phase) + int64_t(offset) * ratio * 256;
  return uint32_t(uint64_t(shifted) & SCP_MASK);
}

void subcarrier_levels(int index, int outer, int inner, int& a, int& b) {
  static const int shape[8] = {2, 1, -1, -2, -2, -1, 1, 2};
  auto level = [outer, inner](int code) {
    int magnitude = (code == 2 || code == -2) ? outer : inner;
    return code < 0 ? -magnitude : magnitude;
  };
  a = level(shape[index & 7]);
  b = level(shape[(index + 6) & 7]);
}

Pair replica(TapGroup group, int sc_index, int outer, int inner, const int chips[4]) {
  int a, b;
  subcarrier_levels(sc_index, outer, inner, a, b);
  int da = chips[0], pa = chips[1], db = chips[2], pb = chips[3];
  switch (group) {
    case GROUP_FULL_BAND: return {b * (pa - pb), a * (pa + pb)};
    case GROUP_A_PILOT: return {pa * b, pa * a};
    case GROUP_B_PILOT: return {-pb * b, pb * a};
    case GROUP_A_DATA: return {da * a, -da * b};
    case GROUP_B_DATA: return {db * a, db * b};
  }
  return {0, 0};
}

Pair product(Pair wiped, Pair replica_value) {
  return {wiped.i * replica_value.i + wiped.q * replica_value.q,
          wiped.q * replica_value.i - wiped.i * replica_value.q};
}

int32_t saturating_add(int32_t sum, int32_t value, bool& saturated) {
  int64_t result = int64_t(sum) + value;
  if (result > ACC_MAX) {
    saturated = true;
    return ACC_MAX;
  }
  if (result < ACC_MIN) {
    saturated = true;
    return ACC_MIN;
  }
  return int32_t(result);
}

void apply_slew(ExtendedPhase& phase, int32_t slew, uint32_t code_len, const uint8_t sec_len[4]) {
  int64_t sum = int64_t(phase.frac) + int64_t(slew) * 256;
  int carry = 0;
  if (sum >= (int64_t(1) << 32)) {
    carry = 1;
    sum -= int64_t(1) << 32;
  } else if (sum < 0) {
    carry = -1;
    sum += int64_t(1) << 32;
  }
  phase.frac = uint32_t(sum);

  int64_t chip = int64_t(phase.chip) + carry;
  int epoch_step = 0;
  if (chip >= int64_t(code_len)) {
    chip = 0;
    epoch_step = 1;
  } else if (chip < 0) {
    chip = code_len - 1;
    epoch_step = -1;
  }
  phase.chip = uint32_t(chip);
  if (epoch_step != 0) {
    phase.epochs += uint32_t(epoch_step);
    for (int k = 0; k < 4; ++k) phase.sec[k] = uint8_t(wrap_index(phase.sec[k] + epoch_step, sec_len[k]));
  }
}

TapGroup tap_group(int tap) {
  if (tap <= TAP_FB_VL) return GROUP_FULL_BAND;
  if (tap <= TAP_A_L) return GROUP_A_PILOT;
  if (tap <= TAP_B_L) return GROUP_B_PILOT;
  if (tap == TAP_AD_P) return GROUP_A_DATA;
  return GROUP_B_DATA;
}

int tap_offset(int tap, int off_fb, int off_sb, int off_vel) {
  switch (tap) {
    case TAP_FB_VE: return off_vel;
    case TAP_FB_E: return off_fb;
    case TAP_FB_L: return -off_fb;
    case TAP_FB_VL: return -off_vel;
    case TAP_A_E:
    case TAP_B_E: return off_sb;
    case TAP_A_L:
    case TAP_B_L: return -off_sb;
    default: return 0;
  }
}

}  // namespace arith

// CONSTRUCTION AND COMMANDS

Model::Model(int num_engines, bool data_taps, bool vevl_taps, bool closed_loop)
    : data_taps_(data_taps), vevl_taps_(vevl_taps), closed_loop_(closed_loop) {
  if (num_engines < 1 || num_engines > 8) throw std::invalid_argument("NUM_ENGINES outside 1 to 8");
  channels_.resize(3 * num_engines);
}

bool Model::tap_present(int tap) const {
  if (tap == TAP_FB_VE || tap == TAP_FB_VL) return vevl_taps_;
  if (tap == TAP_AD_P || tap == TAP_BD_P) return data_taps_;
  return tap >= 0 && tap < NUM_TAPS;
}

void Model::set_intake(int dc_shift, int rq_shift, int hist_log2) {
  intake_.dc_shift = dc_shift & 15;
  intake_.rq_shift = rq_shift & 7;
  intake_.hist_log2 = hist_log2 & 31;
}

void Model::load_codes(int chan, const std::array<std::vector<uint8_t>, 4>& primary,
                       const std::array<std::vector<uint8_t>, 4>& secondary) {
  Channel& ch = channels_.at(chan);
  ch.primary = primary;
  ch.secondary = secondary;
}

void Model::start(int chan, const ChannelSettings& s) {
  Channel& ch = channels_.at(chan);
  for (int k = 0; k < 4; ++k) {
    if (ch.primary[k].size() < s.code_len || ch.secondary[k].size() < s.sec_len[k]) {
      throw std::invalid_argument("codes shorter than the start settings");
    }
  }
  ch.armed = true;
  ch.armed_settings = s;
}

void Model::mode_change(int chan, const ChannelSettings& s, uint64_t armed_after_sample) {
  scheduled_.push_back({armed_after_sample + 1, chan, PENDING_MODE, s});
  apply_scheduled();
}

void Model::retune(int chan, const ChannelSettings& s, uint64_t armed_after_sample) {
  scheduled_.push_back({armed_after_sample + 1, chan, PENDING_RETUNE, s});
  apply_scheduled();
}

void Model::release(int chan, uint64_t at_sample) {
  scheduled_.push_back({at_sample, chan, -1, ChannelSettings()});
  apply_scheduled();
}

void Model::push_update(const Update& update) {
  Channel& ch = channels_.at(update.chan);
  ch.update = update;
  ch.update_pending = true;
  ch.awaiting_update = false;
}

void Model::time_load(uint64_t value) {
  time_load_armed_ = true;
  time_load_value_ = value;
}

void Model::apply_scheduled() {
  for (size_t n = 0; n < scheduled_.size();) {
    Scheduled& item = scheduled_[n];
    if (item.ordinal > ordinal_) {
      ++n;
      continue;
    }
    if (item.kind < 0) {
      do_release(item.chan);
    } else {
      Channel& ch = channels_.at(item.chan);
      ch.pending = PendingKind(item.kind);
      ch.pending_settings = item.settings;
    }
    scheduled_.erase(scheduled_.begin() + n);
  }
}

void Model::do_release(int chan) {
  Channel& ch = channels_.at(chan);
  set_wipe_flag(chan, ch, false);
  ch.running = false;
  ch.integrating = false;
  ch.armed = false;
  ch.pending = PENDING_NONE;
  ch.update_pending = false;
  ch.awaiting_update = false;
  ch.gen = uint8_t(ch.gen + 1);
  commits_.push_back({chan, COMMIT_RELEASE, ch.gen, time_});
}

// SAMPLE PROCESSING

void Model::sample(int8_t i, int8_t q, bool meas) {
  apply_scheduled();

  // Intake
  int yi = arith::dc_remove(i, intake_.dc_i, intake_.dc_shift);
  int yq = arith::dc_remove(q, intake_.dc_q, intake_.dc_shift);
  int xi = arith::requantize(yi, intake_.rq_shift);
  int xq = arith::requantize(yq, intake_.rq_shift);

  if (intake_.window_fill == 0) {
    int n = intake_.hist_log2;
    intake_.window_log2 = n < 8 ? 8 : (n > 24 ? 24 : n);
  }
  intake_.hist_live[xi < 0 ? (-xi > 7 ? 7 : -xi) : xi]++;
  intake_.hist_live[xq < 0 ? (-xq > 7 ? 7 : -xq) : xq]++;
  if (++intake_.window_fill == (uint64_t(1) << intake_.window_log2)) {
    for (int b = 0; b < 8; ++b) {
      intake_.hist_bank[b] = intake_.hist_live[b];
      intake_.hist_live[b] = 0;
    }
    intake_.hist_seq++;
    intake_.window_fill = 0;
  }

  // Receiver time
  bool time_load_mark = time_load_armed_;
  if (time_load_mark) {
    time_ = time_load_value_;
    time_load_armed_ = false;
  }
  // A mark within the measurement holdoff of the previous measurement sample is ignored.
  meas = meas && meas_gap_ >= kMeasHoldoff;
  if (meas) {
    meas_gap_ = 1;
    meas_count_++;
  } else if (meas_gap_ < kMeasHoldoff) {
    meas_gap_++;
  }

  for (int chan = 0; chan < num_channels(); ++chan) {
    process(chan, channels_[chan], xi, xq, meas, time_load_mark);
  }

  time_++;
  ordinal_++;
}

bool Model::aligned(const Channel& ch, uint32_t n) const {
  if (!ch.cfg.data_en) return true;
  return ch.phase.sec[0] % n == 0 && ch.phase.sec[2] % n == 0;
}

void Model::take_settings(Channel& ch, const ChannelSettings& s) {
  uint32_t code_len = ch.cfg.code_len;
  uint8_t sec_len[4];
  for (int k = 0; k < 4; ++k) sec_len[k] = ch.cfg.sec_len[k];
  ch.cfg = s;
  ch.cfg.code_len = code_len;
  for (int k = 0; k < 4; ++k) ch.cfg.sec_len[k] = sec_len[k];
}

void Model::apply_update(Channel& ch, const Update& update) {
  ch.carr_freq = update.carr_freq;
  ch.code_rate = update.code_rate;
  arith::apply_slew(ch.phase, update.slew, ch.cfg.code_len, ch.cfg.sec_len);
  if (update.half_cycle) ch.carrier += uint64_t(1) << 31;
  if (update.sync && ch.sync_wait) {
    for (int k = 0; k < 4; ++k) {
      ch.phase.sec[k] = uint8_t((ch.phase.sec[k] + update.sec_adj[k]) % ch.cfg.sec_len[k]);
    }
    ch.sync_wait = false;
    ch.sec_wipe = true;
    ch.n_target = ch.cfg.n_int;
  }
}

void Model::begin_integration(Channel& ch) {
  for (int t = 0; t < NUM_TAPS; ++t) {
    ch.acc_i[t] = 0;
    ch.acc_q[t] = 0;
  }
  ch.sat = false;
  ch.count = 0;
  ch.first_time = time_;
  for (int k = 0; k < 4; ++k) ch.first_sec[k] = ch.phase.sec[k];
  ch.first_wipe = ch.sec_wipe;
  ch.dump_first = ch.first;
  ch.first = false;
  ch.dump_gen = ch.gen;
  ch.dump_freq = ch.carr_freq;
  ch.dump_rate = ch.code_rate;
}

void Model::emit_dump(int chan, Channel& ch) {
  Dump dump{};
  dump.chan = chan;
  dump.gen = ch.dump_gen;
  dump.first = ch.dump_first;
  dump.sat = ch.sat;
  dump.sec_wipe = ch.first_wipe;
  dump.count = ch.count;
  dump.time = ch.first_time;
  for (int k = 0; k < 4; ++k) dump.sec_idx[k] = ch.first_sec[k];
  dump.carr_freq = ch.dump_freq;
  dump.code_rate = ch.dump_rate;
  for (int t = 0; t < NUM_TAPS; ++t) {
    dump.tap_i[t] = tap_present(t) ? ch.acc_i[t] : 0;
    dump.tap_q[t] = tap_present(t) ? ch.acc_q[t] : 0;
  }
  dumps_.push_back(dump);
  if (dump.sec_wipe) set_wipe_flag(chan, ch, true);
}

void Model::accumulate(Channel& ch, int xi, int xq) {
  int phase_index = int((ch.carrier >> 28) & 15);
  arith::Pair wiped = arith::wipe(xi, xq, phase_index);
  uint32_t prompt_sc = arith::subcarrier_phase(ch.phase.chip, ch.phase.frac, ch.cfg.sc_ratio);

  for (int t = 0; t < NUM_TAPS; ++t) {
    if (!tap_present(t)) continue;
    int offset = arith::tap_offset(t, ch.cfg.off_fb, ch.cfg.off_sb, ch.cfg.off_vel);
    arith::TapChip tap = arith::tap_chip(ch.phase.chip, ch.phase.frac, offset, ch.cfg.code_len);

    int chips[4];
    for (int k = 0; k < 4; ++k) {
      chips[k] = chip_sign(ch.primary[k][tap.chip]);
      if (ch.sec_wipe) {
        int index = arith::wrap_index(ch.phase.sec[k] + tap.wrap, ch.cfg.sec_len[k]);
        chips[k] *= chip_sign(ch.secondary[k][index]);
      }
    }

    uint32_t tap_sc = arith::tap_subcarrier_phase(prompt_sc, offset, ch.cfg.sc_ratio);
    int sc_index = int(tap_sc >> 25);
    arith::Pair rep = arith::replica(arith::tap_group(t), sc_index, ch.cfg.sc_outer, ch.cfg.sc_inner, chips);
    arith::Pair prod = arith::product(wiped, rep);
    ch.acc_i[t] = arith::saturating_add(ch.acc_i[t], prod.i, ch.sat);
    ch.acc_q[t] = arith::saturating_add(ch.acc_q[t], prod.q, ch.sat);
  }
  ch.count++;
}

void Model::latch(int chan, const Channel& ch) {
  Meas m{};
  m.chan = chan;
  m.running = ch.running;
  m.gen = ch.gen;
  m.time = time_;
  m.carr_phase = uint32_t(ch.carrier);
  m.carr_cycles = int32_t(uint32_t(ch.carrier >> 32));
  m.carr_freq = ch.carr_freq;
  m.chip = uint16_t(ch.phase.chip);
  m.frac = ch.phase.frac;
  m.code_rate = ch.code_rate;
  m.epochs = ch.phase.epochs;
  for (int k = 0; k < 4; ++k) m.sec_idx[k] = ch.phase.sec[k];
  m.sec_wipe = ch.sec_wipe;
  m.wipe_flag = ch.wipe_flag;
  m.wipe_settled = ordinal_ - ch.wipe_flag_sample >= kWipeFlagLag;
  meas_.push_back(m);
  meas_samples_.push_back(ordinal_);
}

// Control's secondary-wipe flag follows the commit notice of a start and the dumps of the channel.
// Records latched shortly before a change may show either value.
void Model::set_wipe_flag(int chan, Channel& ch, bool on) {
  if (ch.wipe_flag == on) return;
  ch.wipe_flag = on;
  ch.wipe_flag_sample = ordinal_;
  for (size_t n = meas_.size(); n-- > 0;) {
    if (ordinal_ - meas_samples_[n] >= kWipeFlagLag) break;
    if (meas_[n].chan == chan) meas_[n].wipe_settled = false;
  }
}

void Model::advance(Channel& ch) {
  ch.carrier += uint64_t(int64_t(ch.carr_freq));
  uint64_t frac = uint64_t(ch.phase.frac) + ch.code_rate;
  ch.phase.frac = uint32_t(frac);
  ch.epoch = false;
  if (frac >> 32) {
    ch.phase.chip++;
    if (ch.phase.chip >= ch.cfg.code_len) {
      ch.phase.chip = 0;
      ch.phase.epochs++;
      for (int k = 0; k < 4; ++k) ch.phase.sec[k] = uint8_t(arith::wrap_index(ch.phase.sec[k] + 1, ch.cfg.sec_len[k]));
      ch.epoch = true;
    }
  }
}

void Model::process(int chan, Channel& ch, int xi, int xq, bool meas, bool time_load_mark) {
  // Start
  if (ch.armed && time_load_mark) {
    ch.armed = false;
    commits_.push_back({chan, COMMIT_START_FAILED, ch.gen, time_});
  }
  if (ch.armed && time_ >= ch.armed_settings.start) {
    const ChannelSettings& s = ch.armed_settings;
    ch.armed = false;
    ch.running = true;
    ch.integrating = false;
    ch.cfg = s;
    ch.carrier = s.carr_phase;
    ch.carr_freq = s.carr_freq;
    ch.code_rate = s.code_rate;
    ch.phase.chip = s.code_chip;
    ch.phase.frac = s.code_frac;
    ch.phase.epochs = 0;
    for (int k = 0; k < 4; ++k) ch.phase.sec[k] = s.sec_valid ? s.sec_phase[k] : 0;
    ch.epoch = false;
    ch.sync_wait = s.sync_en && !s.sec_valid;
    ch.sec_wipe = s.sec_valid;
    set_wipe_flag(chan, ch, s.sec_valid);
    ch.n_force = ch.sync_wait ? 1 : s.n_int;
    ch.n_target = ch.n_force;
    ch.pending = PENDING_NONE;
    ch.update_pending = false;
    ch.awaiting_update = false;
    ch.first = true;
    ch.gen = uint8_t(ch.gen + 1);
    commits_.push_back({chan, COMMIT_START, ch.gen, time_});
  }

  if (!ch.running) {
    if (meas) latch(chan, ch);
    return;
  }

  // Boundary
  bool boundary = ch.integrating && int32_t(ch.phase.epochs - ch.e0) >= int32_t(ch.n_force);
  if (boundary) {
    emit_dump(chan, ch);
    Dump emitted = dumps_.back();
    ch.e0 = ch.phase.epochs;

    if (ch.pending != PENDING_NONE) {
      bool is_retune = ch.pending == PENDING_RETUNE;
      const ChannelSettings& s = ch.pending_settings;
      take_settings(ch, s);
      ch.cfg.sec_valid = ch.sec_wipe;
      if (is_retune) {
        ch.carr_freq = s.carr_freq;
        ch.code_rate = s.code_rate;
        arith::apply_slew(ch.phase, s.slew, ch.cfg.code_len, ch.cfg.sec_len);
      }
      ch.n_target = ch.sync_wait ? 1 : ch.cfg.n_int;
      ch.gen = uint8_t(ch.gen + 1);
      ch.first = true;
      ch.update_pending = false;
      ch.pending = PENDING_NONE;
      commits_.push_back({chan, is_retune ? COMMIT_RETUNE : COMMIT_MODE, ch.gen, time_});
    } else if (ch.update_pending) {
      if (ch.update.gen == ch.gen) apply_update(ch, ch.update);
      ch.update_pending = false;
    } else if (ch.awaiting_update) {
      ch.late = true;
    }

    if (ch.n_target != ch.n_force && aligned(ch, ch.n_target)) ch.n_force = ch.n_target;

    // Without a loop model the harness delivers the update through push_update.
    if (closed_loop_) {
      ch.awaiting_update = true;
      if (loop_) {
        Update next = loop_(emitted, ch.cfg, ch.secondary);
        next.chan = chan;
        push_update(next);
      }
    }
    begin_integration(ch);
  } else if (!ch.integrating && ch.epoch && aligned(ch, ch.n_force)) {
    ch.integrating = true;
    ch.e0 = ch.phase.epochs;
    begin_integration(ch);
  }

  if (ch.integrating) accumulate(ch, xi, xq);
  if (meas) latch(chan, ch);
  advance(ch);
}

// RESULTS

std::vector<Dump> Model::take_dumps() {
  std::vector<Dump> out;
  out.swap(dumps_);
  return out;
}

std::vector<Meas> Model::take_meas() {
  std::vector<Meas> out;
  out.swap(meas_);
  meas_samples_.clear();
  return out;
}

std::vector<Commit> Model::take_commits() {
  std::vector<Commit> out;
  out.swap(commits_);
  return out;
}

uint32_t Model::late_channels() const {
  uint32_t bits = 0;
  for (int c = 0; c < num_channels(); ++c) {
    if (channels_[c].late) bits |= 1u << c;
  }
  return bits;
}

}  // namespace lao
