// Bit-exact fixed-point model of the interference mitigation front end, at sample granularity,
// written from the notes Interference mitigation arithmetic and the interface specification.
#pragma once

#include <array>
#include <cstdint>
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
};

class Blanker {
 public:
  explicit Blanker(int lookahead);
  void reset();
  // One sample in; returns the sample that leaves the delay line (fill samples are zero).
  Sample step(const Sample& in, const BlankCfg& staged);
  bool duty_event() const, duty_limited() const;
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
  };
  Events events() const;
  const NotchStage& stage(int k) const;
  bool duty_limited() const;
};

}  // namespace ifm
