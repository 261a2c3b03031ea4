#include <algorithm>

#include "lao_ifm_tb.h"

namespace itb {

namespace {

uint32_t byte_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

uint32_t merge(uint32_t old_value, uint32_t data, uint8_t strb, uint32_t fields) {
  const uint32_t mask = byte_mask(strb) & fields;
  return (old_value & ~mask) | (data & mask);
}

int32_t sign20(uint32_t v) { return int32_t(v << 12) >> 12; }

// writable fields of the shadow registers
const uint32_t kNotchCfgFields = 0x070F1F0F;
const uint32_t kBlankCfgFields = 0x000FF1F3;
const uint32_t kBlankThrFields = 0x0000FFFF;
const uint32_t kBlankWinFields = 0x0FFF007F;
const uint32_t kDutyCfgFields = 0x01FFFF1F;
const uint32_t kOutGainFields = 0x00001FFF;
const uint32_t kStatCfgFields = 0x0000001F;
const uint32_t kSeedFields = 0x000FFFFF;
const uint32_t kIrqFields = 0x7F;
const uint32_t kStickyFields = 0xF;

}  // namespace

Scoreboard::Scoreboard(Bench& bench) : front(bench.num_notch, bench.lookahead), bench_(bench) {
  reset_model();
}

void Scoreboard::reset_model() {
  front.reset();
  shadow = ifm::reset_words(bench_.num_notch);
  staged_ = ifm::clamp_cfg(shadow, bench_.num_notch, bench_.lookahead);
  staged_cmd_ = ifm::StageCmd();
  seed_re = seed_im = irq_enable = 0;
  apply_tag_waiting_ = cmd_tag_waiting_ = false;
  apply_state = cmd_state = Pending();
  apply_history_.clear();
  cmd_history_.clear();
  snaps_.clear();
  snaps_.push_back(SnapAt{0, ifm::Snapshot()});
  irq_status_ = irq_unknown_ = sticky_ = sticky_unknown_ = 0;
  overrun_count_ = 0;
  overrun_unknown_ = false;
  z_im_captured_.fill(0);
  z_im_known_.fill(true);
  strobe_edge_waiting_ = false;
  taken_count_ = 0;
  have_last_taken_ = false;
  any_taken = false;
}

bool Scoreboard::pending_at(const Pending& p, uint64_t e) const {
  return p.active && e >= p.set_edge && (!p.cleared || e <= p.clear_edge);
}

bool Scoreboard::drop_near(uint64_t from, uint64_t to) const {
  for (auto it = drop_edges_.rbegin(); it != drop_edges_.rend(); ++it) {
    if (*it + 3 < from) break;
    if (*it <= to + 1) return true;
  }
  return false;
}

bool Scoreboard::quiet(uint64_t from, uint64_t to) const {
  if (any_taken && last_taken_edge + uint64_t(bench_.latency) + 4 >= from) return false;
  return !drop_near(from, to);
}

void Scoreboard::set_events(uint32_t irq_bits, uint32_t sticky_bits) {
  irq_status_ |= irq_bits;
  irq_unknown_ &= ~irq_bits;
  sticky_ |= sticky_bits;
  sticky_unknown_ &= ~sticky_bits;
}

// PORTS AT ONE EDGE

void Scoreboard::edge_inputs(Vlao_ifm_top* dut, uint64_t t) {
  const bool strobe = dut->in_strobe;
  const bool strobe_edge = strobe && !strobe_prev_;
  strobe_prev_ = strobe;

  // reset entry: outputs due after E2 never appear, and the model restarts at E2
  if (bench_.in_reset()) {
    const uint64_t cut = bench_.entry_e0 + 3;
    while (!expected_.empty() && expected_.back().due >= cut) {
      marks_lost += expected_.back().mark;
      expected_.pop_back();
    }
    if (t == bench_.entry_e0 + 2) reset_model();
  }

  if (bench_.inputs_taken(t)) {
    if (strobe_edge) {
      if (strobe_edge_waiting_) ++strobe_merged;
      strobe_edge_waiting_ = true;
    }
    if (dut->in_valid) {
      if (have_last_taken_ && t - stream_last_taken_ < 3) {
        if (strobe_edge) ++strobe_on_drop;
        ++samples_dropped;
        drop_edges_.push_back(t);
        overrun_count_ = overrun_count_ == 0xFFFFFFFFu ? overrun_count_ : overrun_count_ + 1;
        set_events(IRQ_OVERRUN, STICKY_OVERRUN);
      } else {
        if (strobe_edge) ++strobe_on_sample;
        take_sample(int8_t(dut->in_i), int8_t(dut->in_q), t);
      }
    }
  }
  if (bench_.in_reset()) {
    const uint64_t cut = bench_.entry_e0 + 3;
    while (!expected_.empty() && expected_.back().due >= cut) expected_.pop_back();
  }
}

void Scoreboard::edge_outputs(Vlao_ifm_top* dut, uint64_t t) {
  if (!bench_.ever_reset) return;  // outputs of the random initial state

  // output stream
  const bool due_now = !expected_.empty() && expected_.front().due == t;
  if (dut->out_valid) {
    if (!due_now) {
      bench_.check(false, "edge %llu: out_valid high with no output sample due (next due %s)",
                   (unsigned long long)t,
                   expected_.empty() ? "none" : std::to_string(expected_.front().due).c_str());
    } else {
      const Expected e = expected_.front();
      expected_.pop_front();
      ++outputs_checked;
      const int8_t i = int8_t(dut->out_i), q = int8_t(dut->out_q);
      bench_.check(i == e.i && q == e.q,
                   "edge %llu: output sample %lld is (%d, %d), model (%d, %d)",
                   (unsigned long long)t, (long long)e.n, i, q, e.i, e.q);
      bench_.check(bool(dut->out_strobe) == e.mark, "edge %llu: out_strobe %d on output sample %lld, model %d",
                   (unsigned long long)t, int(dut->out_strobe), (long long)e.n, int(e.mark));
      if (e.mark) ++marks_checked;
    }
  } else {
    bench_.check(!dut->out_strobe, "edge %llu: out_strobe high without out_valid",
                 (unsigned long long)t);
    if (due_now) {
      bench_.check(false, "edge %llu: output sample %lld due but out_valid low",
                   (unsigned long long)t, (long long)expected_.front().n);
      expected_.pop_front();
    }
  }
  while (!expected_.empty() && expected_.front().due < t) expected_.pop_front();

  check_irq(dut, t);
}

void Scoreboard::take_sample(int8_t i, int8_t q, uint64_t t) {
  ifm::Tags tags;
  tags.mark = strobe_edge_waiting_;
  strobe_edge_waiting_ = false;
  if (apply_tag_waiting_ && t >= apply_w_ + 3) {
    tags.apply = true;
    ++apply_offsets[t - apply_w_];
    apply_tag_waiting_ = false;
    apply_state.tagged = true;
  }
  if (cmd_tag_waiting_ && t >= cmd_w_ + 3) {
    tags.command = true;
    cmd_tag_waiting_ = false;
    cmd_state.tagged = true;
  }

  if (tags.apply && tags.command) ++both_tags;
  const ifm::OutStage::Out out = front.step(i, q, tags, staged_, staged_cmd_);
  const int64_t n = int64_t(taken_count_) - bench_.lookahead;
  const uint64_t due = t + uint64_t(bench_.latency);
  expected_.push_back(Expected{due, n, out.i, out.q, out.mark, out.tags.apply, out.tags.command});
  if (out.tags.apply) {
    apply_state.cleared = true;
    apply_state.clear_edge = due;
  }
  if (out.tags.command) {
    cmd_state.cleared = true;
    cmd_state.clear_edge = due;
  }

  const ifm::Front::Events ev = front.events();
  uint32_t irq_bits = 0, sticky_bits = 0;
  if (ev.engage) irq_bits |= IRQ_ENGAGE;
  if (ev.disengage) irq_bits |= IRQ_DISENGAGE;
  if (ev.duty) irq_bits |= IRQ_DUTY, sticky_bits |= STICKY_DUTY;
  if (ev.clip) irq_bits |= IRQ_CLIP, sticky_bits |= STICKY_CLIP;
  if (ev.saturation) irq_bits |= IRQ_SATURATION, sticky_bits |= STICKY_SATURATION;
  if (ev.snapshot) {
    irq_bits |= IRQ_SNAPSHOT;
    snaps_.push_back(SnapAt{due, front.snapshots().back()});
  }
  set_events(irq_bits, sticky_bits);

  ++taken_count_;
  ++samples_taken;
  have_last_taken_ = true;
  stream_last_taken_ = t;
  last_taken_edge = t;
  any_taken = true;
}

// The level is checked only where it is settled: a quiet stream, no bit in doubt and the last
// write of status or enable at least four edges back. The specification does not say at which
// edge an accepted write reaches its register, and irq follows one edge after that.
void Scoreboard::check_irq(Vlao_ifm_top* dut, uint64_t t) {
  if (bench_.in_reset() || !bench_.ever_reset || t <= bench_.exit_e0 + 2) return;
  if (!quiet(t, t) || t < irq_changed_edge_ + 4) return;
  if ((irq_unknown_ & irq_enable) != 0) return;
  const bool expect = (irq_status_ & irq_enable) != 0;
  bench_.check(bool(dut->irq) == expect, "edge %llu: irq %d, expected %d (status 0x%02x, enable 0x%02x)",
               (unsigned long long)t, int(dut->irq), int(expect), irq_status_, irq_enable);
}

// REGISTER TRAFFIC

void Scoreboard::on_accept(const AxilOpPtr& op, uint64_t t) {
  if (bench_.in_reset() && t == bench_.entry_e0) ++accepted_at_e0;
  if (op->write) {
    op->expect_resp = write_effect(*op, t);
    op->expect_known = true;
    return;
  }
  uint32_t value = 0;
  bool known = false;
  op->expect_resp = read_expect(*op, t, value, known) ? RESP_OKAY : RESP_SLVERR;
  op->expect_known = true;
  op->expect_data = value;
  op->capture_known = known;
}

uint8_t Scoreboard::write_effect(const AxilOp& op, uint64_t t) {
  const uint32_t addr = op.addr & 0xFFF;
  const uint32_t mask = byte_mask(op.strb);
  const int nn = bench_.num_notch;
  switch (addr) {
    case R_ID:
    case R_BUILD:
    case R_STATUS:
      return RESP_OKAY;
    case R_CTRL:
      if (op.strb != 0xF) return RESP_SLVERR;
      if (op.data & 1) {
        if (pending_at(apply_state, t)) {
          ++applies_refused;
          return RESP_SLVERR;
        }
        ++applies;
        staged_ = ifm::clamp_cfg(shadow, nn, bench_.lookahead);
        if (apply_state.active) apply_history_.push_back(apply_state);
        apply_state = Pending();
        apply_state.active = true;
        apply_state.set_edge = t + 1;
        apply_tag_waiting_ = true;
        apply_w_ = t;
      }
      return RESP_OKAY;
    case R_IRQ_STATUS: {
      const uint32_t clear = op.data & mask & kIrqFields;
      // an event in flight may land on either side of the clear
      uint32_t doubtful = quiet(t, t) ? 0 : clear;
      if (drop_near(t, t)) doubtful |= clear & IRQ_OVERRUN;
      bool drop_now = !drop_edges_.empty() && drop_edges_.back() == t;
      uint32_t keep = drop_now ? IRQ_OVERRUN : 0;
      irq_status_ &= ~(clear & ~keep);
      irq_unknown_ = (irq_unknown_ & ~clear) | (doubtful & ~keep);
      irq_changed_edge_ = t;
      return RESP_OKAY;
    }
    case R_IRQ_ENABLE:
      irq_enable = merge(irq_enable, op.data, op.strb, kIrqFields);
      irq_changed_edge_ = t;
      return RESP_OKAY;
    case R_STICKY: {
      const uint32_t clear = op.data & mask & kStickyFields;
      uint32_t doubtful = quiet(t, t) ? 0 : clear;
      if (drop_near(t, t)) doubtful |= clear & STICKY_OVERRUN;
      bool drop_now = !drop_edges_.empty() && drop_edges_.back() == t;
      uint32_t keep = drop_now ? STICKY_OVERRUN : 0;
      sticky_ &= ~(clear & ~keep);
      sticky_unknown_ = (sticky_unknown_ & ~clear) | (doubtful & ~keep);
      return RESP_OKAY;
    }
    case R_OVERRUN_COUNT: {
      const bool drop_now = !drop_edges_.empty() && drop_edges_.back() == t;
      clear_at_drop += drop_now;
      overrun_count_ = drop_now ? 1 : 0;
      overrun_unknown_ = false;
      return RESP_OKAY;
    }
    case R_NOTCH_CFG:
      shadow.notch_cfg = merge(shadow.notch_cfg, op.data, op.strb, kNotchCfgFields);
      return RESP_OKAY;
    case R_NOTCH_THR:
      shadow.notch_thr = merge(shadow.notch_thr, op.data, op.strb, 0xFFFFFFFF);
      return RESP_OKAY;
    case R_NOTCH_COUNT:
      shadow.notch_count = merge(shadow.notch_count, op.data, op.strb, 0xFFFFFFFF);
      return RESP_OKAY;
    case R_SEED_RE:
      seed_re = merge(seed_re, op.data, op.strb, kSeedFields);
      return RESP_OKAY;
    case R_SEED_IM:
      seed_im = merge(seed_im, op.data, op.strb, kSeedFields);
      return RESP_OKAY;
    case R_STAGE_CMD: {
      if (op.strb != 0xF) return RESP_SLVERR;
      const int stage = int(op.data & 3);
      const int code = int((op.data >> 4) & 7);
      if (code == 0 || code >= 5 || stage >= nn) return RESP_SLVERR;
      if (pending_at(cmd_state, t)) {
        ++commands_refused;
        return RESP_SLVERR;
      }
      ++commands;
      staged_cmd_.stage = stage;
      staged_cmd_.op = ifm::Op(code);
      staged_cmd_.seed_re = sign20(seed_re);
      staged_cmd_.seed_im = sign20(seed_im);
      if (cmd_state.active) cmd_history_.push_back(cmd_state);
      cmd_state = Pending();
      cmd_state.active = true;
      cmd_state.set_edge = t + 1;
      cmd_tag_waiting_ = true;
      cmd_w_ = t;
      return RESP_OKAY;
    }
    case R_BLANK_CFG:
      shadow.blank_cfg = merge(shadow.blank_cfg, op.data, op.strb, kBlankCfgFields);
      return RESP_OKAY;
    case R_BLANK_THR:
      shadow.blank_thr = merge(shadow.blank_thr, op.data, op.strb, kBlankThrFields);
      return RESP_OKAY;
    case R_BLANK_WIN:
      shadow.blank_win = merge(shadow.blank_win, op.data, op.strb, kBlankWinFields);
      return RESP_OKAY;
    case R_DUTY_CFG:
      shadow.duty_cfg = merge(shadow.duty_cfg, op.data, op.strb, kDutyCfgFields);
      return RESP_OKAY;
    case R_OUT_GAIN:
      shadow.out_gain = merge(shadow.out_gain, op.data, op.strb, kOutGainFields);
      return RESP_OKAY;
    case R_STAT_CFG:
      shadow.stat_cfg = merge(shadow.stat_cfg, op.data, op.strb, kStatCfgFields);
      return RESP_OKAY;
    default:
      break;
  }
  if (addr >= R_SNAP_SEQ && addr <= R_SNAP_DUTY && (addr & 3) == 0) return RESP_OKAY;
  if (addr >= R_SNAP_SAT && addr < R_SNAP_SAT + 16 && (addr & 3) == 0) {
    return int((addr - R_SNAP_SAT) / 4) < nn ? RESP_OKAY : RESP_SLVERR;
  }
  if (addr >= R_STAGE && addr < R_STAGE + 0x40) {
    const int k = int((addr - R_STAGE) / 16);
    const uint32_t offset = (addr - R_STAGE) % 16;
    return (k < nn && offset <= 8 && (offset & 3) == 0) ? RESP_OKAY : RESP_SLVERR;
  }
  return RESP_SLVERR;
}

// Values fixed at the accept edge. Registers that move with the stream are judged when the data
// returns, in check_read.
bool Scoreboard::read_expect(const AxilOp& op, uint64_t t, uint32_t& value, bool& known) {
  const uint32_t addr = op.addr & 0xFFF;
  const int nn = bench_.num_notch;
  known = true;
  value = 0;
  switch (addr) {
    case R_ID: value = 0x4C49464D; return true;
    case R_BUILD: value = uint32_t(nn) | (uint32_t(bench_.lookahead) << 8) | (0x0100u << 16); return true;
    case R_CTRL: return true;
    case R_STAGE_CMD: return true;
    case R_IRQ_ENABLE: value = irq_enable; return true;
    case R_NOTCH_CFG: value = shadow.notch_cfg; return true;
    case R_NOTCH_THR: value = shadow.notch_thr; return true;
    case R_NOTCH_COUNT: value = shadow.notch_count; return true;
    case R_SEED_RE: value = seed_re; return true;
    case R_SEED_IM: value = seed_im; return true;
    case R_BLANK_CFG: value = shadow.blank_cfg; return true;
    case R_BLANK_THR: value = shadow.blank_thr; return true;
    case R_BLANK_WIN: value = shadow.blank_win; return true;
    case R_DUTY_CFG: value = shadow.duty_cfg; return true;
    case R_OUT_GAIN: value = shadow.out_gain; return true;
    case R_STAT_CFG: value = shadow.stat_cfg; return true;
    case R_STATUS:
    case R_IRQ_STATUS:
    case R_STICKY:
    case R_OVERRUN_COUNT:
      known = false;
      return true;
    default:
      break;
  }
  if (addr >= R_SNAP_SEQ && addr <= R_SNAP_DUTY && (addr & 3) == 0) {
    known = false;
    return true;
  }
  if (addr >= R_SNAP_SAT && addr < R_SNAP_SAT + 16 && (addr & 3) == 0) {
    known = int((addr - R_SNAP_SAT) / 4) >= nn;
    return !known;
  }
  if (addr >= R_STAGE && addr < R_STAGE + 0x40) {
    const int k = int((addr - R_STAGE) / 16);
    const uint32_t offset = (addr - R_STAGE) % 16;
    if (k >= nn || offset > 8 || (offset & 3) != 0) return false;
    const bool settled = quiet(t, t);
    const ifm::NotchStage& stage = front.stage(k);
    if (offset == 0) {
      known = settled;
      value = uint32_t(stage.zero_re());
      z_im_known_[size_t(k)] = settled;
      z_im_captured_[size_t(k)] = stage.zero_im();
    } else if (offset == 4) {
      known = z_im_known_[size_t(k)];
      value = uint32_t(int32_t(z_im_captured_[size_t(k)]));
    } else {
      known = settled;
      value = uint32_t(stage.engaged()) | (uint32_t(stage.frozen()) << 1) | (stage.zero_mag() << 16);
    }
    return true;
  }
  return false;
}

ifm::Snapshot Scoreboard::snapshot_at(uint64_t e) const {
  ifm::Snapshot snap;
  for (const auto& s : snaps_) {
    if (s.edge <= e) snap = s.snap;
  }
  return snap;
}

uint32_t Scoreboard::status_live() const {
  uint32_t value = front.duty_limited() ? 4u : 0u;
  for (int k = 0; k < bench_.num_notch; ++k) {
    if (front.stage(k).engaged()) value |= 1u << (8 + k);
    if (front.stage(k).frozen()) value |= 1u << (12 + k);
  }
  return value;
}

void Scoreboard::on_done(const AxilOpPtr& op, uint64_t t) {
  (void)t;
  if (!op->expect_known) {
    bench_.check(false, "response to 0x%03x that was never seen accepted", op->addr);
    return;
  }
  bench_.check(op->resp == op->expect_resp, "%s 0x%03x (data 0x%08x, strobes 0x%x) answered %s, expected %s",
               op->write ? "write" : "read", op->addr, op->data, op->strb,
               op->resp == RESP_OKAY ? "OKAY" : op->resp == RESP_SLVERR ? "SLVERR" : "other",
               op->expect_resp == RESP_OKAY ? "OKAY" : "SLVERR");
  if (!op->write) check_read(op);
}

void Scoreboard::check_read(const AxilOpPtr& op) {
  const uint32_t addr = op->addr & 0xFFF;
  const uint64_t a = op->accept_edge, r = op->done_edge;
  const uint32_t seen = op->rdata;
  if (op->expect_resp == RESP_SLVERR) {
    bench_.check(seen == 0, "read of unmapped 0x%03x returned 0x%08x", addr, seen);
    ++reads_checked;
    return;
  }
  if (op->capture_known) {
    bench_.check(seen == op->expect_data, "read 0x%03x at edge %llu: 0x%08x, expected 0x%08x", addr,
                 (unsigned long long)a, seen, op->expect_data);
    ++reads_checked;
    return;
  }

  if (addr >= R_STAGE) {
    ++reads_loose;  // live stage register read while the stream moves
    ++reads_checked;
    return;
  }
  const bool settled = quiet(a, r);
  if (addr == R_STATUS) {
    bool pending_ok = false;
    for (uint64_t e = a; e <= r && !pending_ok; ++e) {
      const uint32_t bits = uint32_t(pending_at(apply_state, e) ||
                                     std::any_of(apply_history_.begin(), apply_history_.end(),
                                                 [&](const Pending& p) { return pending_at(p, e); })) |
                            (uint32_t(pending_at(cmd_state, e) ||
                                      std::any_of(cmd_history_.begin(), cmd_history_.end(),
                                                  [&](const Pending& p) { return pending_at(p, e); }))
                             << 1);
      pending_ok = (seen & 3u) == bits;
    }
    bench_.check(pending_ok, "STATUS read at edge %llu: pending bits 0x%x not those of any edge up to %llu",
                 (unsigned long long)a, seen & 3u, (unsigned long long)r);
    bench_.check((seen & ~0xFF07u) == 0, "STATUS reserved bits set: 0x%08x", seen);
    if (settled && model_live_checks) {
      bench_.check((seen & 0xFF04u) == status_live(), "STATUS at a quiet stream: 0x%08x, model 0x%08x",
                   seen & 0xFF04u, status_live());
    } else {
      ++reads_loose;
    }
    ++reads_checked;
    return;
  }
  if (addr == R_IRQ_STATUS || addr == R_STICKY) {
    const bool irq = addr == R_IRQ_STATUS;
    const uint32_t value = irq ? irq_status_ : sticky_;
    const uint32_t unknown = irq ? irq_unknown_ : sticky_unknown_;
    const uint32_t fields = irq ? kIrqFields : kStickyFields;
    bench_.check((seen & ~fields) == 0, "%s reserved bits set: 0x%08x", irq ? "IRQ_STATUS" : "STICKY", seen);
    if (settled) {
      bench_.check((seen & ~unknown) == (value & ~unknown), "%s at a quiet stream: 0x%02x, expected 0x%02x (bits 0x%02x in doubt)",
                   irq ? "IRQ_STATUS" : "STICKY", seen, value, unknown);
    } else {
      ++reads_loose;
    }
    ++reads_checked;
    return;
  }
  if (addr == R_OVERRUN_COUNT) {
    if (!drop_near(a, r) && !overrun_unknown_) {
      bench_.check(seen == overrun_count_, "OVERRUN_COUNT 0x%08x, expected 0x%08x", seen, overrun_count_);
    } else {
      ++reads_loose;
    }
    ++reads_checked;
    return;
  }

  // snapshot registers: the value of some edge from two before the accept to one after the data
  const uint64_t from = a >= 2 ? a - 2 : 0;
  bool ok = false;
  uint32_t last = 0;
  for (uint64_t e = from; e <= r + 1 && !ok; ++e) {
    const ifm::Snapshot snap = snapshot_at(e);
    uint32_t value = 0;
    switch (addr) {
      case R_SNAP_SEQ: value = snap.seq; break;
      case R_SNAP_IN_POWER: value = snap.in_power; break;
      case R_SNAP_OUT_POWER: value = snap.out_power; break;
      case R_SNAP_CLIP: value = snap.clip; break;
      case R_SNAP_HITS: value = snap.hits; break;
      case R_SNAP_PULSES: value = snap.pulses; break;
      case R_SNAP_BLANKED: value = snap.blanked; break;
      case R_SNAP_DUTY: value = snap.duty; break;
      default: value = snap.sat[size_t((addr - R_SNAP_SAT) / 4)]; break;
    }
    last = value;
    ok = seen == value;
  }
  bench_.check(ok, "snapshot register 0x%03x read at edge %llu: 0x%08x, model 0x%08x", addr,
               (unsigned long long)a, seen, last);
  ++reads_checked;
}

}  // namespace itb
