#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "lao_accept.h"
#include "lao_loop_model.h"

using tb::Bench;
using tb::Expect;

namespace {

constexpr double kSampleRate = 120e6;
// The signal code length must be even. The generator restarts the subcarrier with every code
// period, so with an odd length the sideband seen by the acquisition mixer steps half a cycle at
// each epoch.
constexpr uint32_t kSignalCodeLen = 1022;
// short data secondary codes give a data symbol every 4 and every 2 epochs
const uint8_t kSignalSecLen[4] = {4, 100, 2, 100};

// COMMAND CROSS
enum ParamClass { CLASS_LEGAL, CLASS_RESERVED, CLASS_RANGE, CLASS_COUNT };
const char* const kClassNames[CLASS_COUNT] = {"legal", "reserved", "range"};
const char* const kStateNames[4] = {"IDLE", "ACQUIRING", "PULL_IN", "TRACKING"};
constexpr unsigned kReservedOpcode = 7;
const unsigned kOpcodes[7] = {LAO_OP_ACQUIRE, LAO_OP_TRACK_JOINT, LAO_OP_TRACK_E5A, LAO_OP_TRACK_E5B,
                              LAO_OP_RETUNE, LAO_OP_RELEASE, kReservedOpcode};

unsigned opcode_slot(unsigned opcode) { return opcode == kReservedOpcode ? 6 : opcode - 1; }

// Release has no range check, so its range cell does not exist.
bool cell_exists(unsigned opcode, ParamClass cls) {
  return !(opcode == LAO_OP_RELEASE && cls == CLASS_RANGE);
}

bool is_track(unsigned opcode) { return opcode >= LAO_OP_TRACK_JOINT && opcode <= LAO_OP_TRACK_E5B; }

// Completion of a command that is rejected, from the command tables: reserved before legality,
// legality before range. Returns false when the command is accepted.
bool rejection(unsigned opcode, ParamClass cls, unsigned state, bool acq_built, int& reason) {
  if (opcode == kReservedOpcode || cls == CLASS_RESERVED) {
    reason = LAO_RSN_RESERVED;
    return true;
  }
  const bool running = state == LAO_PULL_IN || state == LAO_TRACKING;
  const bool legal = (opcode == LAO_OP_ACQUIRE && !running) || is_track(opcode) ||
                     (opcode == LAO_OP_RETUNE && running) || opcode == LAO_OP_RELEASE;
  if (!legal) {
    reason = LAO_RSN_ILLEGAL;
    return true;
  }
  if (opcode == LAO_OP_ACQUIRE && !acq_built) {
    reason = LAO_RSN_NO_ACQ;
    return true;
  }
  if (cls == CLASS_RANGE) {
    reason = LAO_RSN_RANGE;
    return true;
  }
  return false;
}

struct Channel {
  lao::ChannelSettings settings;
  lao::ChannelCodes codes;
  bool closed = false;  // follows the signal with real loop gains
  std::vector<lao::Dump> dumps;
  std::vector<lao::Meas> meas;
  std::deque<uint8_t> modes_to_commit;  // modes of the commands the model still has to commit
  std::map<unsigned, uint8_t> mode_by_gen;
  uint64_t integration_start = 0;  // first sample of the integration in progress, model side
  uint32_t dump_length = 0;
};

struct SymbolRecord {
  unsigned chan;
  uint64_t time;
  unsigned code;
  int64_t sum_i, sum_q;
};

int64_t sign_extend40(uint64_t value) {
  value &= (1ull << 40) - 1;
  const int64_t signed_value = static_cast<int64_t>(value);
  return (value & (1ull << 39)) ? signed_value - (int64_t(1) << 40) : signed_value;
}

class LoadScenario {
 public:
  explicit LoadScenario(Bench& bench)
      : bench_(bench),
        model_(static_cast<int>(bench.build.engines), bench.build.data_taps, bench.build.vevl_taps, true),
        loop_(bench.build.data_taps),
        channels_(bench.build.channels()),
        acq_compared_before_(bench.acq.compared()),
        acq_mismatches_before_(bench.acq.mismatches()) {
    loop_.attach(model_);
  }

  void run();

 private:
  // SAMPLES AND TRAFFIC
  void advance(uint64_t samples);
  void collect();
  void register_traffic();
  bool safe_to_arm(unsigned chan, uint64_t margin = 1500) const;
  void wait_safe(unsigned chan);
  unsigned state_of(unsigned chan);
  void wait_state(unsigned chan, unsigned state, uint64_t samples, const char* what);
  void wait_idle_queue(unsigned chan);

  // COMMANDS
  void cover(unsigned opcode, unsigned state, ParamClass cls);
  void probe(unsigned chan, unsigned opcode, ParamClass cls);
  void start(unsigned chan, unsigned opcode, uint64_t lead);
  void retune(unsigned chan, double rate_scale, int32_t freq_step, int32_t slew, bool at_boundary);
  void mode_change(unsigned chan, unsigned opcode);
  void release(unsigned chan);
  void acquire(unsigned chan, bool present, unsigned bins, unsigned steps, unsigned periods,
               const Expect& expect);

  // SETUP AND CHECKS
  void plan(unsigned chan, unsigned variant);
  void plan_closed(unsigned chan);
  void plan_on_absent_code(unsigned chan, unsigned variant);
  void check_results();

  Bench& bench_;
  lao::Model model_;
  lao::LoopModel loop_;
  std::vector<Channel> channels_;
  std::unique_ptr<lao::SignalGenerator> generator_;
  lao::ChannelCodes signal_codes_;
  lao::ChannelCodes absent_codes_;
  std::vector<lao::Symbol> model_symbols_;
  std::vector<lao::Report> reports_;
  std::vector<SymbolRecord> symbols_;
  std::vector<tb::AxilOpPtr> reads_;
  std::map<unsigned, unsigned> read_kinds_;
  unsigned cross_[7][4][CLASS_COUNT] = {};
  uint8_t tag_ = 1;
  unsigned traffic_phase_ = 0;
  uint64_t next_traffic_ = 0;
  bool acq_record_seen_ = false;
  bool acq_detected_ = false;
  unsigned acq_records_ = 0;
  unsigned acq_compared_before_;    // scoreboard counts of the earlier passes
  unsigned acq_mismatches_before_;
};

// SAMPLES AND TRAFFIC

void LoadScenario::advance(uint64_t samples) {
  const uint64_t target = bench_.samples.sent + samples;
  while (bench_.samples.sent < target) {
    const uint64_t slice = std::min<uint64_t>(target - bench_.samples.sent, 150);
    const uint64_t goal = bench_.samples.sent + slice;
    bench_.wait_for([&] { return bench_.samples.sent >= goal; }, slice * 3 + 5000, "samples");
    if (bench_.samples.sent >= next_traffic_) {
      register_traffic();
      next_traffic_ = bench_.samples.sent + 150;
    }
  }
  collect();
}

void LoadScenario::collect() {
  for (const auto& dump : model_.take_dumps()) {
    auto& channel = channels_[dump.chan];
    channel.dumps.push_back(dump);
    channel.integration_start = dump.time + dump.count;
    channel.dump_length = dump.count;
  }
  for (const auto& latch : model_.take_meas()) {
    if (latch.running) channels_[latch.chan].meas.push_back(latch);
  }
  for (const auto& symbol : loop_.take_symbols()) model_symbols_.push_back(symbol);
  for (const auto& report : loop_.take_reports()) reports_.push_back(report);

  // generation of every start, retune and mode change, with the mode it runs in
  for (const auto& commit : model_.take_commits()) {
    if (commit.kind == lao::COMMIT_RELEASE) continue;
    auto& channel = channels_[commit.chan];
    if (channel.modes_to_commit.empty()) {
      bench_.check(false, "channel %d: model commit of kind %d with no command", commit.chan, commit.kind);
      continue;
    }
    if (commit.kind != lao::COMMIT_START_FAILED) {
      channel.mode_by_gen[commit.gen] = channel.modes_to_commit.front();
    }
    channel.modes_to_commit.pop_front();
  }
}

// One register read every slice, over global, intake and channel registers, checked where the
// value is known.
void LoadScenario::register_traffic() {
  static const uint32_t globals[] = {LAO_ID, LAO_BUILD, LAO_TIME_LO, LAO_IRQ_STATUS, LAO_HIST_SEQ,
                                     LAO_DC_EST, LAO_MEAS_COUNT, LAO_ACQ_STATUS};
  const unsigned pick = traffic_phase_++;
  uint32_t address;
  if (pick % 2 == 0) {
    address = globals[(pick / 2) % 8];
  } else {
    const unsigned chan = (pick / 2) % bench_.build.channels();
    static const uint32_t offsets[] = {LAO_CH_STATE, LAO_CH_CN0, LAO_CH_CPL_COUNT, LAO_CH_LAST_STATUS};
    address = LAO_CH_BASE(chan) + offsets[(pick / 2) % 4];
  }
  if (pick % 16 == 5) bench_.axil.post_write(LAO_IRQ_ENABLE, pick & 0x1FF);
  reads_.push_back(bench_.axil.post_read(address));
  if (reads_.size() > 64) {
    std::vector<tb::AxilOpPtr> open;
    for (const auto& op : reads_) {
      if (!op->done) {
        open.push_back(op);
        continue;
      }
      ++read_kinds_[op->addr < 0x1000 ? op->addr : 0x1000 + (op->addr & 0xFF)];
      bench_.check(op->resp == 0, "read of 0x%04x answered %u under load", op->addr, op->resp);
      if (op->addr == LAO_ID) bench_.check(op->rdata == LAO_ID_VALUE, "ID read 0x%08x under load", op->rdata);
      if (op->addr == LAO_BUILD) {
        bench_.check(LAO_BUILD_CHANNELS(op->rdata) == bench_.build.channels(), "BUILD read 0x%08x under load",
                     op->rdata);
      }
      if (op->addr >= 0x1000 && (op->addr & 0xFF) == LAO_CH_STATE) {
        bench_.check((op->rdata & ~0x7FFFFu) == 0, "STATE read 0x%08x has reserved bits", op->rdata);
      }
    }
    reads_.swap(open);
  }
}

bool LoadScenario::safe_to_arm(unsigned chan, uint64_t margin) const {
  const auto& channel = channels_[chan];
  if (channel.dump_length == 0) return false;
  const uint64_t now = bench_.samples.sent;
  const uint64_t into = now - channel.integration_start;
  return now >= channel.integration_start && into >= 300 && into + margin < channel.dump_length;
}

void LoadScenario::wait_safe(unsigned chan) {
  for (unsigned n = 0; n < 400 && !safe_to_arm(chan); ++n) advance(50);
  bench_.check(safe_to_arm(chan), "channel %u never reached a point away from its boundaries", chan);
}

unsigned LoadScenario::state_of(unsigned chan) {
  return LAO_STATE_STATE(bench_.read(LAO_CH_BASE(chan) + LAO_CH_STATE));
}

void LoadScenario::wait_state(unsigned chan, unsigned state, uint64_t samples, const char* what) {
  for (uint64_t n = 0; n < samples; n += 300) {
    if (state_of(chan) == state) return;
    advance(300);
  }
  bench_.check(state_of(chan) == state, "channel %u not %s while waiting for %s", chan, kStateNames[state],
               what);
}

// Waits until every command of the channel has completed, so that shadow values may be restored.
void LoadScenario::wait_idle_queue(unsigned chan) {
  for (unsigned n = 0; n < 200 && bench_.records.pending(chan) != 0; ++n) advance(20);
  bench_.check(bench_.records.pending(chan) == 0, "channel %u still has %u commands open", chan,
               bench_.records.pending(chan));
}

// COMMANDS

void LoadScenario::cover(unsigned opcode, unsigned state, ParamClass cls) {
  ++cross_[opcode_slot(opcode)][state][cls];
}

// A command that must be rejected, set up for its class and posted while the channel is in the state
// it reads back. An acquisition in flight ends first, so an ACQUIRING channel answers as IDLE.
void LoadScenario::probe(unsigned chan, unsigned opcode, ParamClass cls) {
  const unsigned state = state_of(chan);
  const unsigned effective = state == LAO_ACQUIRING ? unsigned(LAO_IDLE) : state;
  int reason = 0;
  const bool rejected = rejection(opcode, cls, effective, bench_.build.acq, reason);
  bench_.check(rejected, "probe of opcode %u class %s in %s would be accepted", opcode, kClassNames[cls],
               kStateNames[state]);
  const uint32_t base = LAO_CH_BASE(chan);
  const bool running = effective == LAO_PULL_IN || effective == LAO_TRACKING;
  if (cls == CLASS_RANGE) {
    if (opcode == LAO_OP_RETUNE) bench_.write_ok(base + LAO_CH_ST_SLEW, (1u << 24) + 1);
    if (is_track(opcode) && running) {
      const auto& s = channels_[chan].settings;
      bench_.write_ok(base + LAO_CH_SPACING, LAO_SPACING(7, s.off_sb, s.off_vel));
    }
    if (!running) {
      bench_.write_ok(base + LAO_CH_ST_FLAGS, LAO_ST_FLAGS_SEC_VALID);
      bench_.write_ok(base + LAO_CH_ST_SEC_PHASE, LAO_SEC_PHASE(127, 127, 127, 127));
    }
  }
  const uint32_t word = LAO_CMD(opcode, tag_) | (cls == CLASS_RESERVED ? 0x10u : 0u);
  ++tag_;
  auto op = bench_.post_command_word(chan, word, Expect::rejected(reason));
  bench_.wait_op(op);
  cover(opcode, state, cls);
  wait_idle_queue(chan);
  if (cls == CLASS_RANGE) {
    const auto& s = channels_[chan].settings;
    bench_.write_ok(base + LAO_CH_ST_SLEW, static_cast<uint32_t>(s.slew) & 0x3FFFFFF);
    bench_.write_ok(base + LAO_CH_SPACING, LAO_SPACING(s.off_fb, s.off_sb, s.off_vel));
    bench_.write_ok(base + LAO_CH_ST_FLAGS, s.sec_valid ? LAO_ST_FLAGS_SEC_VALID : 0);
    bench_.write_ok(base + LAO_CH_ST_SEC_PHASE,
                    LAO_SEC_PHASE(s.sec_phase[0], s.sec_phase[1], s.sec_phase[2], s.sec_phase[3]));
  }
}

void LoadScenario::start(unsigned chan, unsigned opcode, uint64_t lead) {
  auto& channel = channels_[chan];
  const unsigned state = state_of(chan);
  channel.settings.mode = static_cast<uint8_t>(opcode - LAO_OP_TRACK_JOINT);
  channel.settings.start = bench_.samples.sent + lead;
  if (channel.closed && generator_) {
    const lao::NcoStart truth = generator_->nco_start(channel.settings.start);
    auto& s = channel.settings;
    s.carr_phase = truth.carr_phase;
    s.carr_freq = truth.carr_freq;
    s.code_chip = truth.code_chip;
    s.code_frac = truth.code_frac;
    s.code_rate = truth.code_rate;
    for (unsigned k = 0; k < 4; ++k) s.sec_phase[k] = truth.sec_phase[k];
  }
  tests::write_settings(bench_, chan, channel.settings);
  bench_.command(chan, opcode, tag_++, Expect::accepted());
  cover(opcode, state, CLASS_LEGAL);
  model_.start(static_cast<int>(chan), channel.settings);
  channel.modes_to_commit.push_back(channel.settings.mode);
  channel.integration_start = channel.settings.start;
  channel.dump_length = 0;
}

void LoadScenario::retune(unsigned chan, double rate_scale, int32_t freq_step, int32_t slew,
                          bool at_boundary) {
  auto& s = channels_[chan].settings;
  if (!at_boundary) wait_safe(chan);
  const unsigned state = state_of(chan);
  const lao::Dump& last = channels_[chan].dumps.back();
  s.code_rate = static_cast<uint32_t>(std::llround(last.code_rate * rate_scale));
  s.carr_freq = static_cast<int32_t>(int64_t(last.carr_freq) + freq_step);
  s.slew = slew;
  const uint32_t base = LAO_CH_BASE(chan);
  bench_.write_ok(base + LAO_CH_ST_CODE_RATE, s.code_rate);
  bench_.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(s.carr_freq));
  bench_.write_ok(base + LAO_CH_ST_SLEW, static_cast<uint32_t>(slew) & 0x3FFFFFF);
  const uint64_t armed = bench_.samples.sent;
  bench_.command(chan, LAO_OP_RETUNE, tag_++, Expect::done());
  cover(LAO_OP_RETUNE, state, CLASS_LEGAL);
  model_.retune(static_cast<int>(chan), s, armed + 40);
  channels_[chan].modes_to_commit.push_back(s.mode);
}

void LoadScenario::mode_change(unsigned chan, unsigned opcode) {
  auto& s = channels_[chan].settings;
  wait_safe(chan);
  const unsigned state = state_of(chan);
  s.mode = static_cast<uint8_t>(opcode - LAO_OP_TRACK_JOINT);
  const uint64_t armed = bench_.samples.sent;
  bench_.command(chan, opcode, tag_++, Expect::accepted());
  cover(opcode, state, CLASS_LEGAL);
  model_.mode_change(static_cast<int>(chan), s, armed + 40);
  channels_[chan].modes_to_commit.push_back(s.mode);
}

void LoadScenario::release(unsigned chan) {
  wait_safe(chan);
  const unsigned state = state_of(chan);
  const uint64_t at = bench_.samples.sent;
  bench_.command(chan, LAO_OP_RELEASE, tag_++, Expect::done());
  cover(LAO_OP_RELEASE, state, CLASS_LEGAL);
  model_.release(static_cast<int>(chan), at + 40);
}

// An aided search of the signal's E5a pilot, or of a code that is not in the signal. The first
// capture starts about 60 samples after the aiding is computed, and the aided phase sits in the
// middle of the 256-delay window. The coherent sum spans the given number of code periods.
void LoadScenario::acquire(unsigned chan, bool present, unsigned bins, unsigned steps, unsigned periods,
                           const Expect& expect) {
  const unsigned state = state_of(chan);
  const uint32_t base = LAO_CH_BASE(chan);
  // a channel that is already searching keeps its code, which cannot be written outside IDLE
  if (state == LAO_IDLE) tests::load_codes(bench_, chan, present ? signal_codes_ : absent_codes_);
  const uint64_t capture = bench_.samples.sent + 60;
  const lao::NcoStart truth = generator_->nco_start(capture);
  const double window = 256.0 * 4.0 * truth.code_rate / accept::kTwo32;
  const tests::SearchStart start = tests::centred_search(truth, window, kSignalCodeLen, kSignalSecLen);
  bench_.write_ok(base + LAO_CH_CODE_LEN, kSignalCodeLen);
  bench_.write_ok(base + LAO_CH_SEC_LEN,
                  LAO_SEC_LEN(kSignalSecLen[0], kSignalSecLen[1], kSignalSecLen[2], kSignalSecLen[3]));
  bench_.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(truth.carr_freq));
  bench_.write_ok(base + LAO_CH_ST_CODE_RATE, truth.code_rate);
  // one block, two halfband stages for 120 Msps, handoff to joint tracking
  bench_.write_ok(base + LAO_CH_ST_ACQ_SEARCH,
                  ((bins - 1) << 8) | ((periods - 1) << 16) | ((steps - 1) << 20) | (2u << 24));
  bench_.write_ok(base + LAO_CH_ST_ACQ_START, start.chip);
  bench_.write_ok(base + LAO_CH_ST_ACQ_BIN,
                  static_cast<uint32_t>(std::lround(500.0 / kSampleRate * accept::kTwo32)));
  bench_.write_ok(base + LAO_CH_ST_ACQ_TEST, 0x30);
  bench_.write_ok(base + LAO_CH_ST_SEC_PHASE, LAO_SEC_PHASE(start.sec_phase[0], start.sec_phase[1], start.sec_phase[2],
                                                              start.sec_phase[3]));
  bench_.write_ok(base + LAO_CH_ST_FLAGS, LAO_ST_FLAGS_SEC_VALID);
  bench_.write_ok(base + LAO_CH_REC_EN, LAO_REC_EN_DUMP | LAO_REC_EN_MEAS);
  channels_[chan].settings.sec_valid = true;
  for (unsigned k = 0; k < 4; ++k) channels_[chan].settings.sec_phase[k] = start.sec_phase[k];
  bench_.command(chan, LAO_OP_ACQUIRE, tag_++, expect);
  cover(LAO_OP_ACQUIRE, state, CLASS_LEGAL);
}

// SETUP

// Open-loop channel with short dumps, varied lengths, spacings and secondary codes. Spacing 128
// on even variants puts the early and late taps across the code wrap once per period.
void LoadScenario::plan(unsigned chan, unsigned variant) {
  static const uint32_t lengths[] = {1, 65, 129, 1023, 4092, 2, 130, 511};
  auto& channel = channels_[chan];
  auto& s = channel.settings;
  s = lao::ChannelSettings();
  tests::open_loop(s);
  s.code_len = lengths[variant % 8];
  s.mode = static_cast<uint8_t>(variant % 3);
  const bool wide = variant % 2 == 0;
  s.off_fb = wide ? 128 : static_cast<uint8_t>(8 + bench_.rng() % 121);
  s.off_sb = wide ? 128 : static_cast<uint8_t>(8 + bench_.rng() % 121);
  s.off_vel = wide ? 128 : static_cast<uint8_t>(8 + bench_.rng() % 121);
  s.sc_outer = static_cast<uint8_t>(bench_.rng() % 5);
  s.sc_inner = static_cast<uint8_t>(bench_.rng() % 5);
  s.sc_ratio = variant % 4 == 0 ? 0x1800 : static_cast<uint16_t>(bench_.rng());
  for (auto& length : s.sec_len) length = static_cast<uint8_t>(1 + bench_.rng() % 128);
  s.sec_valid = variant % 3 != 2;
  for (unsigned k = 0; k < 4; ++k) s.sec_phase[k] = static_cast<uint8_t>(bench_.rng() % s.sec_len[k]);
  s.n_int = 1;
  s.data_en = false;
  const unsigned samples_per_dump = 4100 + static_cast<unsigned>(bench_.rng() % 500);
  s.code_rate = static_cast<uint32_t>((uint64_t(s.n_int) * s.code_len << 32) / samples_per_dump);
  s.code_chip = 0;
  s.code_frac = 0;
  s.carr_phase = static_cast<uint32_t>(bench_.rng());
  s.carr_freq = static_cast<int32_t>(bench_.rng() % 200000000) - 100000000;
  channel.codes = lao::make_channel_codes(0x10AD + chan * 31 + variant, s.code_len, s.sec_len);
  channel.closed = false;
}

// Open-loop plan on the code an acquisition left in the channel, which cannot be rewritten while
// the channel is ACQUIRING.
void LoadScenario::plan_on_absent_code(unsigned chan, unsigned variant) {
  plan(chan, variant);
  auto& s = channels_[chan].settings;
  s.code_len = kSignalCodeLen;
  for (unsigned k = 0; k < 4; ++k) {
    s.sec_len[k] = kSignalSecLen[k];
    s.sec_phase[k] = static_cast<uint8_t>(bench_.rng() % kSignalSecLen[k]);
  }
  s.code_rate = static_cast<uint32_t>((uint64_t(kSignalCodeLen) << 32) / (4100 + bench_.rng() % 500));
  channels_[chan].codes = absent_codes_;
}

// Closed-loop channel on the signal: joint pilot, data symbols on, lock window of four updates.
void LoadScenario::plan_closed(unsigned chan) {
  auto& channel = channels_[chan];
  auto& s = channel.settings;
  s = lao::ChannelSettings();
  s.code_len = kSignalCodeLen;
  for (unsigned k = 0; k < 4; ++k) s.sec_len[k] = kSignalSecLen[k];
  accept::loop_gains(s, kSignalCodeLen / lao::E5_CHIP_RATE, 2);
  s.off_fb = 13;
  s.n_int = 1;
  s.n_ext = 1;
  s.sync_en = false;
  s.data_en = true;
  s.sec_valid = true;
  channel.codes = signal_codes_;
  channel.closed = true;
}

// SCENARIO

void LoadScenario::run() {
  Bench& bench = bench_;
  bench.reset(4);
  bench.run(4);
  tests::check_build(bench);
  for (auto& queue : bench.records.dumps) queue.clear();
  for (auto& queue : bench.records.meas) queue.clear();
  for (auto& queue : bench.records.events) queue.clear();
  bench.write_ok(LAO_INTAKE_CTRL, LAO_INTAKE_DC_SHIFT(0) | LAO_INTAKE_RQ_SHIFT(3) | LAO_INTAKE_HIST_LOG2(12));
  model_.set_intake(0, 3, 12);

  bench.sink.on_packet = [this](const std::vector<uint64_t>& words, uint64_t at) {
    bench_.records.on_packet(words, at);
    const unsigned type = LAO_HDR_TYPE(words[0]);
    if (type == LAO_REC_SYMBOL && words.size() == 5) {
      symbols_.push_back({LAO_HDR_CHAN(words[0]), words[1], static_cast<unsigned>(words[2] & 1),
                          sign_extend40(words[3]), sign_extend40(words[4])});
    }
    if (type == LAO_REC_ACQ && words.size() == 6) {
      ++acq_records_;
      acq_record_seen_ = true;
      acq_detected_ = (words[4] >> 56) & 1;
    }
  };

  // SIGNAL
  signal_codes_ = lao::make_channel_codes(0x51C0, kSignalCodeLen, kSignalSecLen);
  absent_codes_ = lao::make_channel_codes(0xAB5E, kSignalCodeLen, kSignalSecLen);
  lao::SignalConfig config;
  config.sample_rate = kSampleRate;
  config.doppler = 2200.0;
  config.code_phase = 321.7;
  config.cn0 = 62.0;
  config.gain = 20.0;
  config.seed = 31;
  generator_ = std::make_unique<lao::SignalGenerator>(config, signal_codes_);

  // ROLES
  const unsigned n = bench.build.channels();
  const unsigned closed_a = n - 1;     // mode change, then the retune on its boundary
  const unsigned closed_b = n - 2;     // E5a and E5b mode changes, release in TRACKING
  const unsigned racer = 2;            // acquisition handoff against a release
  const unsigned absent = 5;           // acquisition with no signal
  const unsigned spare_idle = 8;       // probes in IDLE and ACQUIRING
  const unsigned spare_acq = 11;
  const std::vector<unsigned> retuned = {1, 4, 7};
  const std::vector<unsigned> mode_changed = {10, 13, 16};

  // FULL LOAD
  // All channels start within 200 samples of each other.
  for (unsigned chan = 0; chan < n; ++chan) {
    if (chan == closed_a || chan == closed_b) {
      plan_closed(chan);
    } else {
      plan(chan, chan);
    }
    tests::load_codes(bench, chan, channels_[chan].codes);
    model_.load_codes(static_cast<int>(chan), channels_[chan].codes.primary, channels_[chan].codes.secondary);
  }
  bench.samples.sent = 0;
  bench.samples.meas_marked = 0;
  bench.samples.source = [this](int8_t& i, int8_t& q) {
    const lao::IqSample sample = generator_->next();
    i = sample.i;
    q = sample.q;
  };
  bench.samples.on_sample = [this](int8_t i, int8_t q, bool mark) { model_.sample(i, q, mark); };
  bench.samples.spacing = 3;
  for (unsigned chan = 0; chan < n; ++chan) {
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_REC_EN,
                   LAO_REC_EN_DUMP | LAO_REC_EN_MEAS |
                       (channels_[chan].closed ? LAO_REC_EN_SYMBOL | LAO_REC_EN_EVENT : 0));
    start(chan, LAO_OP_TRACK_JOINT + chan % 3, 3000 + 2 * chan);
  }

  // Measurement strobes: one on the third code epoch of a channel started at chip 0, one anywhere.
  {
    const auto& s = channels_[3].settings;
    const uint64_t span = uint64_t(3) * s.code_len << 32;
    const uint64_t epoch = s.start + (span + s.code_rate - 1) / s.code_rate;
    bench.samples.strobe_samples.insert(epoch);
    bench.samples.strobe_samples.insert(s.start + 9001);
  }
  advance(30000);
  bench.check(bench.read(LAO_OVERRUN_COUNT) == 0, "overruns with every channel running");
  for (unsigned chan = 0; chan < n; ++chan) {
    bench.check(state_of(chan) >= LAO_PULL_IN, "channel %u not running under full load", chan);
  }

  // RETUNES AND MODE CHANGES ON OPEN-LOOP CHANNELS
  retune(retuned[0], 1.001, 12345, 0, false);
  retune(retuned[1], 0.999, -54321, 3 << 22, false);
  retune(retuned[2], 1.0, 777, -(1 << 24), false);
  for (unsigned k = 0; k < mode_changed.size(); ++k) mode_change(mode_changed[k], LAO_OP_TRACK_JOINT + k);
  advance(12000);

  // PROBES IN PULL_IN
  for (unsigned opcode : kOpcodes) {
    for (ParamClass cls : {CLASS_RESERVED, CLASS_RANGE}) {
      if (!cell_exists(opcode, cls) && opcode != kReservedOpcode) continue;
      probe(retuned[0], opcode, cls);
    }
    probe(retuned[1], LAO_OP_ACQUIRE, CLASS_LEGAL);
  }
  probe(retuned[1], kReservedOpcode, CLASS_LEGAL);

  // PROBES IN TRACKING
  wait_state(closed_a, LAO_TRACKING, 200000, "lock");
  wait_state(closed_b, LAO_TRACKING, 200000, "lock");
  for (unsigned opcode : kOpcodes) {
    for (ParamClass cls : {CLASS_RESERVED, CLASS_RANGE}) {
      if (!cell_exists(opcode, cls)) continue;
      if (state_of(closed_b) == LAO_TRACKING) probe(closed_b, opcode, cls);
    }
  }
  if (state_of(closed_b) == LAO_TRACKING) probe(closed_b, LAO_OP_ACQUIRE, CLASS_LEGAL);
  if (state_of(closed_b) == LAO_TRACKING) probe(closed_b, kReservedOpcode, CLASS_LEGAL);

  // LEGAL COMMANDS IN TRACKING
  // A mode change, then after lock a retune posted on the sample that ends a dump, so that its
  // evaluation meets that dump in the loop processor and the update from it must be dropped.
  mode_change(closed_a, LAO_OP_TRACK_JOINT);
  mode_change(closed_b, LAO_OP_TRACK_E5A);
  advance(15000);
  wait_state(closed_b, LAO_TRACKING, 200000, "lock in E5a");
  mode_change(closed_b, LAO_OP_TRACK_E5B);
  advance(15000);
  wait_state(closed_a, LAO_TRACKING, 200000, "lock after the mode change");
  {
    const uint64_t boundary = channels_[closed_a].integration_start;
    while (channels_[closed_a].integration_start == boundary) advance(1);
    retune(closed_a, 1.0, 0, 0, true);
  }
  advance(15000);

  // CHANNELS LEAVE FOR ACQUISITION WORK
  for (unsigned chan : {racer, absent, spare_idle, spare_acq}) release(chan);
  advance(1000);

  // Handoff against a release: the release goes out as soon as the detection is seen.
  // The search sums four code periods coherently. With one period of the 1022-chip code the
  // peak stands only two to four times above the second peak at 62 dB-Hz, so whether it passes
  // the ratio of 3 depends on where the capture falls in the code.
  acq_record_seen_ = false;
  acquire(racer, true, 1, 1, 4, Expect::accepted());
  for (unsigned k = 0; k < 8000 && !acq_record_seen_; ++k) advance(10);
  bench.check(acq_record_seen_, "no acquisition record for the racing search");
  bench.check(acq_detected_, "the racing search did not detect a 62 dB-Hz signal");
  const unsigned racer_state = state_of(racer);
  bench.command(racer, LAO_OP_RELEASE, tag_++, Expect::done());
  cover(LAO_OP_RELEASE, racer_state, CLASS_LEGAL);
  bench.note("racing release posted in %s", kStateNames[racer_state]);
  advance(3000);
  bench.check(state_of(racer) == LAO_IDLE, "racing channel not IDLE after the release");
  const size_t racer_dumps = bench.records.dumps[racer].size();

  acq_record_seen_ = false;
  acquire(absent, false, 2, 1, 1, Expect::failed(LAO_RSN_NO_DETECTION));
  for (unsigned k = 0; k < 4000 && !acq_record_seen_; ++k) advance(10);
  bench.check(acq_record_seen_ && !acq_detected_, "the search without signal did not end undetected");

  // PROBES IN IDLE
  for (unsigned opcode : kOpcodes) {
    for (ParamClass cls : {CLASS_LEGAL, CLASS_RESERVED, CLASS_RANGE}) {
      if (!cell_exists(opcode, cls)) continue;
      int reason = 0;
      if (!rejection(opcode, cls, LAO_IDLE, bench.build.acq, reason)) continue;
      probe(spare_idle, opcode, cls);
    }
  }
  bench.command(spare_idle, LAO_OP_RELEASE, tag_++, Expect::done());
  cover(LAO_OP_RELEASE, LAO_IDLE, CLASS_LEGAL);

  // PROBES IN ACQUIRING
  // Every probe ends the search first. A long search with no signal keeps the channel ACQUIRING.
  for (unsigned opcode : kOpcodes) {
    for (ParamClass cls : {CLASS_LEGAL, CLASS_RESERVED, CLASS_RANGE}) {
      if (!cell_exists(opcode, cls)) continue;
      int reason = 0;
      if (!rejection(opcode, cls, LAO_IDLE, bench.build.acq, reason)) continue;
      acquire(spare_acq, false, 32, 8, 1, Expect::superseded());
      wait_state(spare_acq, LAO_ACQUIRING, 3000, "the search");
      probe(spare_acq, opcode, cls);
    }
  }
  acquire(spare_acq, false, 32, 8, 1, Expect::superseded());
  wait_state(spare_acq, LAO_ACQUIRING, 3000, "the search");
  acquire(spare_acq, false, 32, 8, 1, Expect::superseded());
  advance(300);
  const unsigned spare_state = state_of(spare_acq);
  bench.command(spare_acq, LAO_OP_RELEASE, tag_++, Expect::done());
  cover(LAO_OP_RELEASE, spare_state, CLASS_LEGAL);
  advance(1000);

  // RESTART UNDER LOAD
  // Starts from IDLE and from ACQUIRING, the latter ending a search first.
  plan(spare_idle, 1);
  tests::load_codes(bench, spare_idle, channels_[spare_idle].codes);
  model_.load_codes(static_cast<int>(spare_idle), channels_[spare_idle].codes.primary,
                    channels_[spare_idle].codes.secondary);
  start(spare_idle, LAO_OP_TRACK_E5B, 2000);
  for (unsigned opcode : {LAO_OP_TRACK_JOINT, LAO_OP_TRACK_E5A, LAO_OP_TRACK_E5B}) {
    acquire(spare_acq, false, 32, 8, 1, Expect::superseded());
    wait_state(spare_acq, LAO_ACQUIRING, 3000, "the search");
    plan_on_absent_code(spare_acq, opcode);
    model_.load_codes(static_cast<int>(spare_acq), channels_[spare_acq].codes.primary,
                      channels_[spare_acq].codes.secondary);
    start(spare_acq, opcode, 2000);
    advance(9000);
    release(spare_acq);
    advance(500);
  }
  advance(14000);

  // RELEASE IN TRACKING, THEN THE END
  wait_state(closed_b, LAO_TRACKING, 200000, "lock before the release");
  release(closed_b);
  advance(5000);
  bench.samples.spacing = 0;
  bench.samples.on_sample = nullptr;
  bench.samples.source = nullptr;
  bench.samples.strobe_samples.clear();
  bench.run(20000);
  collect();

  bench.check(bench.records.dumps[racer].size() == racer_dumps,
              "racing channel sent dumps after the release");
  check_results();
  bench.sink.on_packet = [&bench](const std::vector<uint64_t>& words, uint64_t at) {
    bench.records.on_packet(words, at);
  };
}

void LoadScenario::check_results() {
  Bench& bench = bench_;
  unsigned dumps = 0, latches = 0, statuses = 0;
  for (unsigned chan = 0; chan < channels_.size(); ++chan) {
    dumps += tests::compare_dumps(bench, chan, channels_[chan].dumps);
    latches += tests::compare_meas(bench, chan, channels_[chan].meas);
    statuses +=
        bench.records.check_meas_status(chan, channels_[chan].dumps, reports_, channels_[chan].mode_by_gen);
  }

  // symbols of the closed-loop channels, in order per channel
  for (unsigned chan = 0; chan < channels_.size(); ++chan) {
    std::vector<SymbolRecord> got;
    for (const auto& symbol : symbols_) {
      if (symbol.chan == chan) got.push_back(symbol);
    }
    std::vector<lao::Symbol> want;
    for (const auto& symbol : model_symbols_) {
      if (symbol.chan == static_cast<int>(chan)) want.push_back(symbol);
    }
    bench.check(got.size() == want.size(), "channel %u: %zu symbol records, model %zu", chan, got.size(),
                want.size());
    for (size_t k = 0; k < std::min(got.size(), want.size()); ++k) {
      bench.check(got[k].time == want[k].time && got[k].code == unsigned(want[k].code) &&
                      got[k].sum_i == want[k].sum_i && got[k].sum_q == want[k].sum_q,
                  "channel %u symbol %zu: time %llu/%llu code %u/%d I %lld/%lld Q %lld/%lld (record/model)",
                  chan, k, static_cast<unsigned long long>(got[k].time),
                  static_cast<unsigned long long>(want[k].time), got[k].code, want[k].code,
                  static_cast<long long>(got[k].sum_i), static_cast<long long>(want[k].sum_i),
                  static_cast<long long>(got[k].sum_q), static_cast<long long>(want[k].sum_q));
    }
  }
  // the data sign is read from the larger component, as the carrier phase is free
  unsigned flips = 0;
  std::map<std::pair<int, int>, bool> last_sign;
  for (const auto& symbol : model_symbols_) {
    const int64_t value = std::llabs(symbol.sum_i) >= std::llabs(symbol.sum_q) ? symbol.sum_i : symbol.sum_q;
    const auto key = std::make_pair(symbol.chan, symbol.code);
    const auto found = last_sign.find(key);
    flips += found != last_sign.end() && found->second != (value < 0);
    last_sign[key] = value < 0;
  }
  bench.check(flips > 0, "no data sign flip among %zu symbols", model_symbols_.size());

  accept::check_clean(bench);
  bench.check(bench.read(LAO_MEAS_COUNT) == bench.samples.meas_marked, "MEAS_COUNT %u, strobes %llu",
              bench.read(LAO_MEAS_COUNT), static_cast<unsigned long long>(bench.samples.meas_marked));
  bench.check(acq_records_ >= 2, "%u acquisition records", acq_records_);
  const unsigned compared = bench.acq.compared() - acq_compared_before_;
  const unsigned mismatches = bench.acq.mismatches() - acq_mismatches_before_;
  bench.check(compared == acq_records_ && mismatches == 0,
              "%u of %u acquisition records compared with the acquisition model, %u mismatches", compared,
              acq_records_, mismatches);

  // the cross of command, state and parameter class
  unsigned cells = 0, covered = 0;
  for (unsigned slot = 0; slot < 7; ++slot) {
    for (unsigned state = 0; state < 4; ++state) {
      char line[160];
      int used = std::snprintf(line, sizeof line, "CROSS opcode %u %-9s", kOpcodes[slot], kStateNames[state]);
      for (unsigned cls = 0; cls < CLASS_COUNT; ++cls) {
        const bool exists = cell_exists(kOpcodes[slot], static_cast<ParamClass>(cls));
        cells += exists;
        covered += exists && cross_[slot][state][cls] > 0;
        used += std::snprintf(line + used, sizeof line - used, " %s %s", kClassNames[cls],
                              !exists ? "n/a" : cross_[slot][state][cls] ? "hit" : "MISSED");
      }
      bench.note("%s", line);
    }
  }
  bench.note("LOAD %u dumps, %u measurements, %zu symbols bit-exact, %u measurement states and C/N0 checked; "
             "cross %u of %u cells",
             dumps, latches, symbols_.size(), statuses, covered, cells);
  bench.check(covered == cells, "command cross: %u of %u cells covered", covered, cells);
  tests::drain_commands(bench, 0xEE);
}

}  // namespace

// The release length repeats the scenario with fresh random plans.
LAO_TEST(accept_load, "accept-load") {
  accept::line_buffered();
  const unsigned repeats = static_cast<unsigned>(accept::by_length(1, 5));
  for (unsigned repeat = 0; repeat < repeats; ++repeat) {
    LoadScenario scenario(bench);
    scenario.run();
  }
}
