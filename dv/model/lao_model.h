#ifndef LAO_MODEL_H
#define LAO_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

namespace lao {

constexpr int NUM_TAPS = 13;
constexpr int ACC_BITS = 28;

enum TapIndex {
  TAP_FB_VE = 0,
  TAP_FB_E = 1,
  TAP_FB_P = 2,
  TAP_FB_L = 3,
  TAP_FB_VL = 4,
  TAP_A_E = 5,
  TAP_A_P = 6,
  TAP_A_L = 7,
  TAP_B_E = 8,
  TAP_B_P = 9,
  TAP_B_L = 10,
  TAP_AD_P = 11,
  TAP_BD_P = 12
};

enum TapGroup { GROUP_FULL_BAND, GROUP_A_PILOT, GROUP_B_PILOT, GROUP_A_DATA, GROUP_B_DATA };

// Defaults are the register reset values
struct ChannelSettings {
  uint32_t code_len = 10230;
  uint8_t sec_len[4] = {20, 100, 4, 100};
  uint16_t sc_ratio = 0x1800;
  uint8_t sc_outer = 4, sc_inner = 2;
  uint8_t off_fb = 13, off_sb = 64, off_vel = 64;
  uint8_t n_int = 1, n_ext = 1;
  bool sync_en = true, data_en = false;
  uint32_t loop[8] = {2005u | (2999u << 16), 8896u | (2048u << 16), 1298u, 36003u | (5u << 16) | (80u << 24),
                      440u | (2048u << 16), 22938u | (9216u << 16), 0u, 0u};
  uint16_t pull_in = 0;
  uint64_t start = 0;
  uint32_t carr_phase = 0;
  int32_t carr_freq = 0;
  uint16_t code_chip = 0;
  uint32_t code_frac = 0;
  uint32_t code_rate = 0;
  bool sec_valid = false;
  uint8_t sec_phase[4] = {};
  int32_t slew = 0;
  uint8_t mode = 0;                  // 0 joint, 1 E5a, 2 E5b
};

struct Dump {
  int chan;
  uint8_t gen;
  bool first, sat, sec_wipe;
  uint32_t count;
  uint64_t time;
  uint8_t sec_idx[4];
  int32_t carr_freq;
  uint32_t code_rate;
  int32_t tap_i[13], tap_q[13];      // absent taps read 0
};

struct Meas {
  int chan;
  bool running;
  uint8_t gen;
  uint64_t time;
  uint32_t carr_phase;
  int32_t carr_cycles;
  int32_t carr_freq;
  uint16_t chip;
  uint32_t frac;
  uint32_t code_rate;
  uint32_t epochs;
  uint8_t sec_idx[4];
  bool sec_wipe;                     // wipe of the NCO unit on the sample
  bool wipe_flag;                    // w6 [20], control's flag with every dump taken on its boundary
  bool wipe_settled;                 // the flag does not change within kWipeFlagLag of the sample
};

// Loop processor output for one dump
struct Update {
  int chan;
  uint8_t gen;
  int32_t carr_freq;
  uint32_t code_rate;
  int32_t slew;                      // 2^-24 chip
  bool half_cycle;
  bool sync;
  uint8_t sec_adj[4];
};

enum ReportKind { REPORT_LOCK = 1, REPORT_LOSS = 2, REPORT_SYNC = 3, REPORT_SIDE = 4, REPORT_CN0 = 5 };

// Loop processor report to control
struct Report {
  int chan;
  uint8_t gen;
  ReportKind kind;
  uint32_t value;
  uint64_t time;                     // first sample of the dump behind it
};

struct Symbol {
  int chan;
  uint8_t gen;
  int code;                          // 0 E5a-I, 1 E5b-I
  uint64_t time;                     // first sample of the symbol
  int64_t sum_i;
  int64_t sum_q;
};

enum CommitKind { COMMIT_START, COMMIT_MODE, COMMIT_RETUNE, COMMIT_START_FAILED, COMMIT_RELEASE };

// A start, commit or release that took effect on a sample
struct Commit {
  int chan;
  CommitKind kind;
  uint8_t gen;                       // generation after it
  uint64_t time;                     // receiver time of the sample, the next one for a release
};

struct IntakeState {
  int dc_shift = 0;
  int rq_shift = 3;
  int hist_log2 = 12;                // register value, clamped when a window starts
  int32_t dc_i = 0, dc_q = 0;
  uint32_t hist_live[8] = {};
  uint32_t hist_bank[8] = {};
  uint32_t hist_seq = 0;
  uint64_t window_fill = 0;
  int window_log2 = 0;
  uint32_t dc_est() const;           // DC_EST register
};

// Fixed-point steps, shared with the self-check
namespace arith {

extern const int WIPE_COS[16];
extern const int WIPE_SIN[16];

struct Pair {
  int32_t i;
  int32_t q;
};

int dc_remove(int x, int32_t& estimate, int shift);
int requantize(int y, int shift);
Pair wipe(int xi, int xq, int phase_index);

struct TapChip {
  uint32_t chip;
  int wrap;
};
TapChip tap_chip(uint32_t chip, uint32_t frac, int offset, uint32_t code_len);
int wrap_index(int index, int length);

uint32_t subcarrier_phase(uint32_t chip, uint32_t frac, uint16_t ratio);
uint32_t tap_subcarrier_phase(uint32_t prompt_phase, int offset, uint16_t ratio);
void subcarrier_levels(int index, int outer, int inner, int& a, int& b);
Pair replica(TapGroup group, int sc_index, int outer, int inner, const int chips[4]);
Pair product(Pair wiped, Pair replica_value);
int32_t saturating_add(int32_t sum, int32_t value, bool& saturated);

struct ExtendedPhase {
  uint32_t chip;
  uint32_t frac;
  uint32_t epochs;
  uint8_t sec[4];
};
void apply_slew(ExtendedPhase& phase, int32_t slew, uint32_t code_len, const uint8_t sec_len[4]);

TapGroup tap_group(int tap);
int tap_offset(int tap, int off_fb, int off_sb, int off_vel);

}  // namespace arith

class Model {
 public:
  Model(int num_engines, bool data_taps, bool vevl_taps, bool closed_loop);

  int num_channels() const { return int(channels_.size()); }
  bool tap_present(int tap) const;

  // With closed_loop every dump goes to the loop function (LoopModel::attach sets one) and its
  // update is applied on the next boundary. Without one, updates come from push_update.
  using LoopFunction = std::function<Update(const Dump&, const ChannelSettings&,
                                            const std::array<std::vector<uint8_t>, 4>& secondary)>;
  void set_loop(LoopFunction loop) { loop_ = loop; }

  void set_intake(int dc_shift, int rq_shift, int hist_log2);
  void load_codes(int chan, const std::array<std::vector<uint8_t>, 4>& primary,
                  const std::array<std::vector<uint8_t>, 4>& secondary);

  // Sample numbers below count sample() calls from 0, so receiver time equals the
  // sample number until a time load.
  void start(int chan, const ChannelSettings& s);
  void mode_change(int chan, const ChannelSettings& s, uint64_t armed_after_sample);
  void retune(int chan, const ChannelSettings& s, uint64_t armed_after_sample);
  void release(int chan, uint64_t at_sample);
  void push_update(const Update& update);     // arrives before the next sample
  void time_load(uint64_t value);
  void sample(int8_t i, int8_t q, bool meas);

  std::vector<Dump> take_dumps();
  std::vector<Meas> take_meas();
  std::vector<Commit> take_commits();

  const IntakeState& intake() const { return intake_; }
  uint64_t samples_issued() const { return ordinal_; }
  uint64_t receiver_time() const { return time_; }
  uint32_t late_channels() const;
  uint32_t meas_count() const { return meas_count_; }
  uint8_t generation(int chan) const { return channels_.at(chan).gen; }
  bool running(int chan) const { return channels_.at(chan).running; }
  bool sec_wipe(int chan) const { return channels_.at(chan).sec_wipe; }
  bool wipe_flag(int chan) const { return channels_.at(chan).wipe_flag; }
  int32_t carr_freq(int chan) const { return channels_.at(chan).carr_freq; }
  uint32_t code_rate(int chan) const { return channels_.at(chan).code_rate; }

 private:
  enum PendingKind { PENDING_NONE, PENDING_MODE, PENDING_RETUNE };

  struct Channel {
    std::array<std::vector<uint8_t>, 4> primary;
    std::array<std::vector<uint8_t>, 4> secondary;

    bool armed = false;
    ChannelSettings armed_settings;
    PendingKind pending = PENDING_NONE;
    ChannelSettings pending_settings;
    bool update_pending = false;
    Update update{};
    bool awaiting_update = false;
    bool late = false;

    bool running = false;
    bool integrating = false;
    ChannelSettings cfg;
    uint8_t gen = 0;
    uint64_t carrier = 0;            // cycles in [63:32], phase in [31:0]
    int32_t carr_freq = 0;
    uint32_t code_rate = 0;
    arith::ExtendedPhase phase{};
    bool epoch = false;
    uint32_t e0 = 0;
    uint32_t n_force = 1;
    uint32_t n_target = 1;
    bool sync_wait = false;
    bool sec_wipe = false;
    bool wipe_flag = false;          // STATE [16]
    uint64_t wipe_flag_sample = 0;   // sample of its last change
    bool first = false;

    int32_t acc_i[NUM_TAPS] = {};
    int32_t acc_q[NUM_TAPS] = {};
    bool sat = false;
    uint32_t count = 0;
    uint64_t first_time = 0;
    uint8_t first_sec[4] = {};
    bool first_wipe = false;
    bool dump_first = false;
    uint8_t dump_gen = 0;
    int32_t dump_freq = 0;
    uint32_t dump_rate = 0;
  };

  struct Scheduled {
    uint64_t ordinal;                // takes effect before this sample
    int chan;
    int kind;                        // PendingKind, or -1 for a release
    ChannelSettings settings;
  };

  void apply_scheduled();
  void do_release(int chan);
  void process(int chan, Channel& ch, int xi, int xq, bool meas, bool time_load_mark);
  void begin_integration(Channel& ch);
  void emit_dump(int chan, Channel& ch);
  void accumulate(Channel& ch, int xi, int xq);
  bool aligned(const Channel& ch, uint32_t n) const;
  void apply_update(Channel& ch, const Update& update);
  void take_settings(Channel& ch, const ChannelSettings& s);
  void latch(int chan, const Channel& ch);
  void set_wipe_flag(int chan, Channel& ch, bool on);
  void advance(Channel& ch);

  bool data_taps_;
  bool vevl_taps_;
  bool closed_loop_;
  LoopFunction loop_;
  std::vector<Channel> channels_;
  std::vector<Scheduled> scheduled_;
  IntakeState intake_;
  uint64_t ordinal_ = 0;
  uint64_t time_ = 0;
  bool time_load_armed_ = false;
  uint64_t time_load_value_ = 0;
  uint32_t meas_count_ = 0;
  static constexpr uint32_t kMeasHoldoff = 1024;   // samples from one measurement to the next
  uint32_t meas_gap_ = kMeasHoldoff;

  // Control writes a measurement record within the holdoff of its sample, and is taken to see a
  // dump within as many samples of its boundary, so a wipe flag change closer than that to a
  // measurement sample may or may not show in the record.
  static constexpr uint64_t kWipeFlagLag = kMeasHoldoff;
  std::vector<uint64_t> meas_samples_;

  std::vector<Dump> dumps_;
  std::vector<Meas> meas_;
  std::vector<Commit> commits_;
};

}  // namespace lao

#endif
