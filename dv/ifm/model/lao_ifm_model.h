// Bit-exact fixed-point model of the interference mitigation front end, at sample granularity,
// written from the notes Interference mitigation arithmetic and the interface specification.
#pragma once

#include <array>
#include <cstdint>
#include <cstdlib>
#include <deque>
#include <vector>

namespace ifm {

struct Cplx {
  int32_t re = 0;
  int32_t im = 0;
};

struct Tags {
  bool mark = false;
  bool apply = false;
  bool command = false;
  bool win_end = false;
};

// Settings as used by the units, already clamped to their ranges (see clamp_cfg).
struct NotchCfg {
  int pole_shift = 6, step_shift = 15, pulse_shift = 4, stages = 4;
  uint32_t on_thr = 0xC000, off_thr = 0x8000, eng_count = 1024, dis_count = 4096;
};
struct BlankCfg {
  bool enable = true, fixed = false;
  int floor_shift = 12;
  uint32_t ratio = 0x50, thr = 0x1000, pre = 112, post = 112;
  int duty_shift = 16;
  uint32_t duty_max = 16384;
};
struct OutCfg {
  uint32_t mant = 128;
  int shift = 13;
};
struct Cfg {
  NotchCfg notch;
  BlankCfg blank;
  OutCfg gain;
  int stat_shift = 16;
};

// Register words as written (shadow copies), and their clamped form.
struct RegWords {
  uint32_t notch_cfg, notch_thr, notch_count, blank_cfg, blank_thr, blank_win, duty_cfg, out_gain,
      stat_cfg;
};
RegWords reset_words(int num_notch);
Cfg clamp_cfg(const RegWords& words, int num_notch, int lookahead);

enum class Op { none = 0, freeze = 1, release = 2, seed = 3, reset = 4 };
struct StageCmd {
  int stage = 0;
  Op op = Op::none;
  int32_t seed_re = 0, seed_im = 0;  // 20-bit two's complement values, sign-extended
};

struct Sample {
  Cplx x;
  Tags tags;
  bool engaged = true;      // cascade input of a stage: stage before is engaged
  bool reset_down = false;  // cascade input of a stage: reset with this sample
};

class NotchStage {
 public:
  explicit NotchStage(int index);
  void reset();
  // One sample through the stage. staged and cmd are the settings and command in the register
  // file, taken only when the sample carries the matching tag.
  Sample step(const Sample& in, const NotchCfg& staged, const StageCmd& cmd);
  bool saturated() const;  // last step saturated
  bool engage_event() const, disengage_event() const;
  bool engaged() const, frozen() const;
  int32_t zero_re() const, zero_im() const;
  uint32_t zero_mag() const;
  uint32_t window_count() const;  // saturations counted in the open window

  // Further state for unit testbenches. After a step whose sample ends a window, window_count
  // still holds the completed count, and it restarts with the next step.
  uint32_t power() const;
  uint32_t engage_count() const;
  uint32_t pulse_run() const;
  Cplx state() const;
  const NotchCfg& active() const;

  // Loads the zero and the filter state directly. Only the model's own checks use it, because no
  // zero inside the limit drives x1 into its clamp.
  void load(const Cplx& zero, const Cplx& state);

 private:
  void clear_state();

  int index_;
  NotchCfg cfg_;
  Cplx z_, x1p_, dz1_, dz2_;
  uint32_t pw_ = 0, count_ = 0, run_ = 0, sat_count_ = 0;
  bool engaged_ = false, frozen_ = false, restart_count_ = false;
  bool saturated_ = false, engage_event_ = false, disengage_event_ = false;
};

class Blanker {
 public:
  explicit Blanker(int lookahead);
  void reset();
  // One sample in; returns the sample that leaves the delay line (fill samples are zero).
  Sample step(const Sample& in, const BlankCfg& staged);
  bool duty_event() const, duty_limited() const;

  // Further state. The window counts behave like NotchStage::window_count, hits and pulses for
  // the window of the entering sample, blanked and duty events for the window of the leaving one.
  bool hit() const, blanked() const;
  uint32_t floor() const, post_count() const;
  uint32_t hits() const, pulses() const, blanked_count() const, duty_events() const;
  uint32_t duty_count() const;
  const BlankCfg& detect_cfg() const;
  const BlankCfg& duty_cfg() const;
  static uint32_t magnitude(const Cplx& x);

 private:
  struct Slot {
    Sample sample;
    bool blank = false;
  };

  int lookahead_;
  std::vector<Slot> line_;
  BlankCfg detect_, duty_;
  uint32_t fl_ = 0, index_ = 0, post_cnt_ = 0, fill_ = 0;
  uint64_t index_abs_ = 0;
  uint32_t duty_pos_ = 0, duty_count_ = 0;
  bool duty_seen_ = false, prev_hit_ = false;
  uint32_t hits_ = 0, pulses_ = 0, blanked_count_ = 0, duty_events_ = 0;
  bool restart_detect_ = false, restart_output_ = false;
  bool duty_event_ = false, limited_ = false, hit_ = false, blanked_ = false;
};

class OutStage {
 public:
  void reset();
  struct Out {
    int8_t i = 0, q = 0;
    bool mark = false;
    bool clip = false;
    Tags tags;
  };
  Out step(const Sample& in, const OutCfg& staged);

  // window counts, as for NotchStage::window_count
  uint32_t clips() const;
  uint32_t power() const;
  const OutCfg& active() const;

 private:
  OutCfg cfg_;
  uint32_t clips_ = 0, power_ = 0;
  bool restart_ = false;
};

// Snapshot of one statistics window, as the SNAP_* registers show it.
struct Snapshot {
  uint32_t seq = 0, in_power = 0, out_power = 0, clip = 0, hits = 0, pulses = 0, blanked = 0,
           duty = 0;
  std::array<uint32_t, 4> sat{};
};

// Whole front end. The caller decides which sample carries which tag (the cycle rules of the
// interface specification live in the testbench), and gives the staged settings and command.
class Front {
 public:
  Front(int num_notch, int lookahead);
  void reset();
  // One taken input sample; returns the output sample that leaves for it.
  OutStage::Out step(int8_t in_i, int8_t in_q, const Tags& tags, const Cfg& staged,
                     const StageCmd& cmd);
  // Snapshots completed so far, oldest first, and event flags of the last step.
  const std::vector<Snapshot>& snapshots() const;
  struct Events {
    bool engage = false, disengage = false, duty = false, clip = false, saturation = false;
    bool snapshot = false;
  };
  Events events() const;
  const NotchStage& stage(int k) const;
  bool duty_limited() const;

  const Blanker& blanker() const;
  const OutStage& out_stage() const;
  int num_notch() const;
  int lookahead() const;

 private:
  int num_notch_, lookahead_;
  std::vector<NotchStage> stages_;
  Blanker blanker_;
  OutStage out_;
  int stat_shift_ = 16, window_shift_ = 16;
  uint32_t window_pos_ = 0, in_power_ = 0, seq_ = 0;
  std::deque<Snapshot> pending_;
  std::vector<Snapshot> snapshots_;
  Events events_;
};

}  // namespace ifm
