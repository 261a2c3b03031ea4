#include <cstdio>
#include <string>

#include "lao_ifm_model.h"

namespace {

int failures = 0;
int checks = 0;

void expect(const std::string& what, long long seen, long long expected) {
  ++checks;
  if (seen != expected) {
    ++failures;
    std::printf("MISMATCH %s: expected %lld, seen %lld\n", what.c_str(), expected, seen);
  }
}

ifm::Sample stream(int32_t re, int32_t im) {
  ifm::Sample s;
  s.x = ifm::Cplx{re, im};
  return s;
}

ifm::StageCmd command(ifm::Op op, int32_t seed_re = 0, int32_t seed_im = 0) {
  ifm::StageCmd cmd;
  cmd.stage = 0;
  cmd.op = op;
  cmd.seed_re = seed_re;
  cmd.seed_im = seed_im;
  return cmd;
}

// ROUNDING OF THE POLE PRODUCT
// Each expected value is worked out by hand from the arithmetic note in the comment above its
// check. A unit takes the settings given to step only with an apply tag, so the first sample of
// each case carries one.
void check_rounding() {
  const ifm::NotchCfg cfg;  // r = 6
  const ifm::StageCmd none;

  // s0 with z = 0 leaves x1 = x = (1, 0). s1 seeds z and feeds x = 0, so x1 = q.
  // z = +0.5 (2^17): p = rnd(2^17 * 1, 18) = (2^17 + 2^17) >> 18 = 1, q = 1 - (1 >> 6) = 1.
  // z = -0.5: p = (-2^17 + 2^17) >> 18 = 0, q = 0, so the half rounds up on both sides.
  // z = -0.5 - 2^-18: p = (-2^17 - 1 + 2^17) >> 18 = -1, q = -1 - (-1 >> 6) = -1 + 1 = 0.
  const int32_t seeds[3] = {131072, -131072, -131073};
  const int32_t x1_expected[3] = {1, 0, 0};
  for (int c = 0; c < 3; ++c) {
    ifm::NotchStage stage(0);
    stage.step(stream(1, 0), cfg, none);
    expect("rounding: x1 after the first sample", stage.state().re, 1);
    ifm::Sample in = stream(0, 0);
    in.tags.command = true;
    stage.step(in, cfg, command(ifm::Op::seed, seeds[c], 0));
    expect("rounding: seed taken", stage.zero_re(), seeds[c]);
    expect("rounding: x1 re, case " + std::to_string(c), stage.state().re, x1_expected[c]);
    expect("rounding: x1 im, case " + std::to_string(c), stage.state().im, 0);
  }
}

// ZERO LIMIT
void check_zero_limit() {
  ifm::NotchCfg cfg;
  cfg.step_shift = 8;
  const ifm::StageCmd none;

  // ZLIM = 2^36 - 2^24. 262112 = 2^18 - 32 squares to 2^36 - 2^24 + 1024, at the limit, so the
  // seed is refused, the zero stays 0 and the updates in flight are still cleared.
  {
    ifm::NotchStage stage(0);
    ifm::Sample in = stream(0, 0);
    in.tags.command = true;
    stage.step(in, cfg, command(ifm::Op::seed, 262112, 0));
    expect("limit: seed at ZLIM refused", stage.zero_re(), 0);
  }

  // 262111 = 2^18 - 33 squares to 2^36 - 66 x 2^18 + 1089, below the limit, so it is taken.
  ifm::NotchStage stage(0);
  ifm::Sample in = stream(64, 0);
  in.tags.apply = true;
  in.tags.command = true;
  stage.step(in, cfg, command(ifm::Op::seed, 262111, 0));
  expect("limit: seed below ZLIM taken", stage.zero_re(), 262111);
  // zz = 68702176321 >> 20 = 65519
  expect("limit: squared magnitude", stage.zero_mag(), 65519);

  // s1, x = (64, 0), x1p = (64, 0): p = rnd(262111 x 64, 18) = (16775104 + 131072) >> 18 = 64,
  // q = 64 - 1 = 63, x1 = 127, y = 127 - 64 = 63. pw is 1 after s0 (m = 1), so pw >> 8 = 0,
  // there is no pulse and e = lead(0) = 0. The shift is s + e - 6 = 2, g = 63 x 64 = 4032,
  // rnd(4032, 2) = 1008, clamped to 16. The imaginary gradient is 0.
  stage.step(stream(64, 0), cfg, none);
  expect("limit: x1 after s1", stage.state().re, 127);
  expect("limit: zero after s1", stage.zero_re(), 262111);

  // s2 moves the update into dz2; s3 adds it: 262111 + 16 = 262127.
  stage.step(stream(0, 0), cfg, none);
  expect("limit: zero after s2", stage.zero_re(), 262111);
  stage.step(stream(0, 0), cfg, none);
  expect("limit: update reaches the zero after s3", stage.zero_re(), 262127);
  expect("limit: imaginary part unchanged", stage.zero_im(), 0);

  // s4: 262127 >= 262112, so the zero shrinks by 262127 >> 14 = 15 to 262112, and the update in
  // flight is not added. s5: 262112 is still at the limit, 262112 >> 14 = 15 gives 262097.
  stage.step(stream(0, 0), cfg, none);
  expect("limit: shrink after s4", stage.zero_re(), 262112);
  stage.step(stream(0, 0), cfg, none);
  expect("limit: shrink after s5", stage.zero_re(), 262097);
}

// SATURATION OF THE OUTPUT AND PULSE FREEZE
void check_output_saturation() {
  ifm::NotchCfg cfg;
  cfg.pole_shift = 2;
  cfg.on_thr = 0;
  cfg.eng_count = 1;
  cfg.dis_count = 65535;
  const ifm::StageCmd none;

  // s0 seeds z = -0.5 with x = (-32768, 0). x1p = 0, so p = 0, x1 = y = x. zz = 2^34 >> 20 =
  // 16384 >= 0 counts once and engages the stage, which passes y. m = 2^30 >> 12 = 2^18, no
  // pulse because pw >> 8 = 0, and pw becomes (2^18 << 8) >> 8 = 262144.
  ifm::NotchStage stage(0);
  ifm::Sample in = stream(-32768, 0);
  in.tags.apply = true;
  in.tags.command = true;
  ifm::Sample out = stage.step(in, cfg, command(ifm::Op::seed, -131072, 0));
  expect("sat: engaged after s0", stage.engaged(), 1);
  expect("sat: engage event on s0", stage.engage_event(), 1);
  expect("sat: s0 output", out.x.re, -32768);
  expect("sat: s0 not saturated", stage.saturated(), 0);
  expect("sat: pw after s0", stage.power(), 262144);

  // s1, x = (-30000, 0): p = rnd(-2^17 x -32768, 18) = (2^32 + 2^17) >> 18 = 16384,
  // q = 16384 - 4096 = 12288, x1 = -17712, y = -17712 - 16384 = -34096, clamped to -32768.
  // m = 9 x 10^8 >> 12 = 219726 > (262144 >> 8) << 4 = 16384, a pulse, so pw stays.
  out = stage.step(stream(-30000, 0), cfg, none);
  expect("sat: s1 x1", stage.state().re, -17712);
  expect("sat: s1 output clamped", out.x.re, -32768);
  expect("sat: s1 imaginary", out.x.im, 0);
  expect("sat: s1 saturated", stage.saturated(), 1);
  expect("sat: pw frozen by the pulse", stage.power(), 262144);
  expect("sat: count", stage.window_count(), 1);
  expect("sat: still engaged", stage.engaged(), 1);

  // x1 clamp from a loaded state: z = (185000, -185000) has |z|^2 = 6.845e10 < ZLIM, and with
  // x1p = (2^27 - 1, 2^27 - 1) the real product is 370000 x (2^27 - 1) / 2^18, above 1.41 x
  // (2^27 - 1), so q = p - (p >> 6) is above 2^27 and x1 re clamps to 2^27 - 1. The imaginary
  // product is 0, so x1 im = x im = 0, and y re = x1 re - p re clamps to -32768.
  ifm::NotchStage loaded(0);
  loaded.load(ifm::Cplx{185000, -185000}, ifm::Cplx{134217727, 134217727});
  ifm::NotchCfg plain;
  plain.on_thr = 0;
  plain.eng_count = 1;
  ifm::Sample first = stream(0, 0);
  first.tags.apply = true;
  out = loaded.step(first, plain, none);
  expect("x1 clamp: real part", loaded.state().re, 134217727);
  expect("x1 clamp: imaginary part", loaded.state().im, 0);
  expect("x1 clamp: saturated", loaded.saturated(), 1);
  expect("x1 clamp: output", out.x.re, -32768);
}

// PULSE RUN LIMIT
void check_pulse_run() {
  const ifm::StageCmd none;
  ifm::NotchStage stage(0);

  // s0, x = (1024, 0): m = 2^20 >> 12 = 256, no pulse at pw = 0, pw = (256 << 8) >> 8 = 256.
  stage.step(stream(1024, 0), ifm::NotchCfg(), none);
  expect("run: pw after s0", stage.power(), 256);

  // From s1 on x = (4096, 0): m = 4096 > (256 >> 8) << 4 = 16, over the level. Samples 1 to
  // 1023 are pulses and leave pw at 256. On s1024 the run reaches 1024, the sample counts as
  // signal and pw = 256 + ((4096 << 8) - 256) >> 8 = 256 + 4095 = 4351. s1025 is still over
  // (4096 > 16 << 4 = 256) with the run held at 1024, so pw = 4351 + (1048576 - 4351) >> 8 =
  // 4351 + 4079 = 8430.
  for (int n = 1; n <= 1023; ++n) stage.step(stream(4096, 0), ifm::NotchCfg(), none);
  expect("run: pw frozen through 1023 pulses", stage.power(), 256);
  expect("run: run length", stage.pulse_run(), 1023);
  stage.step(stream(4096, 0), ifm::NotchCfg(), none);
  expect("run: pw follows on the 1024th", stage.power(), 4351);
  stage.step(stream(4096, 0), ifm::NotchCfg(), none);
  expect("run: pw follows after the limit", stage.power(), 8430);
  expect("run: run held", stage.pulse_run(), 1024);
}

// CASCADE RULES
void check_cascade() {
  // ON_THR 0 and ENG_COUNT 1 engage a stage on its first counted sample, and with z = 0 (zz = 0
  // below OFF_THR) and DIS_COUNT 1 it disengages on the next, so stage 0 alternates. Stage 1
  // follows it: engaged with it on s0, reset by its disengagement on s1 (old_engaged 1 and
  // was_reset give the disengage event, and up_engaged 0 holds it off), engaged again on s2.
  // Stage 2 is beyond STAGES = 2: it passes x and sends down_engaged 0 and down_reset 1.
  ifm::NotchCfg cfg;
  cfg.on_thr = 0;
  cfg.eng_count = 1;
  cfg.dis_count = 1;
  cfg.stages = 2;
  const ifm::StageCmd none;
  ifm::NotchStage s0(0), s1(1), s2(2);
  const int expected_engaged[3] = {1, 0, 1};
  for (int n = 0; n < 3; ++n) {
    ifm::Sample in = stream(100 + n, -7);
    in.tags.apply = n == 0;
    const ifm::Sample a = s0.step(in, cfg, none);
    const ifm::Sample b = s1.step(a, cfg, none);
    const ifm::Sample c = s2.step(b, cfg, none);
    const std::string at = " on s" + std::to_string(n);
    expect("cascade: stage 0 engaged" + at, s0.engaged(), expected_engaged[n]);
    expect("cascade: stage 1 engaged" + at, s1.engaged(), expected_engaged[n]);
    expect("cascade: stage 0 down_reset" + at, a.reset_down, n == 1);
    expect("cascade: stage 1 disengage event" + at, s1.disengage_event(), n == 1);
    expect("cascade: stage 1 engage event" + at, s1.engage_event(), n != 1);
    expect("cascade: disabled stage passes x" + at, c.x.re, 100 + n);
    expect("cascade: disabled stage down_engaged" + at, c.engaged, 0);
    expect("cascade: disabled stage down_reset" + at, c.reset_down, 1);
  }
}

// BLANKING WINDOW
void check_window() {
  const int lookahead = 16;
  ifm::BlankCfg cfg;
  cfg.fixed = true;
  cfg.thr = 500;
  cfg.floor_shift = 4;
  cfg.pre = 3;
  cfg.post = 2;

  // Apply on sample 0. Hits (mag 1000 > 500) on samples 20 and 21, every other sample is 100.
  // Sample 20 opens post = 2, and sample 21 sets max(2 - 1, 2) = 2, so 22 and 23 are in the
  // post window. The pre of 3 from sample 20 covers 17 to 19 and from 21 covers 18 to 20.
  // Samples 17 to 23 are blanked, each once. Output n leaves at step n + 16.
  ifm::Blanker blanker(lookahead);
  int blanked = 0;
  for (int h = 0; h < 60; ++h) {
    ifm::Sample in = stream((h == 20 || h == 21) ? 1000 : 100, 0);
    in.tags.apply = h == 0;
    in.tags.mark = h == 19;
    const ifm::Sample out = blanker.step(in, cfg);
    const int n = h - lookahead;
    if (n < 0) {
      expect("window: fill sample " + std::to_string(h), out.x.re, 0);
      expect("window: fill mark", out.tags.mark, 0);
      continue;
    }
    const bool want = n >= 17 && n <= 23;
    const int level = (n == 20 || n == 21) ? 1000 : 100;
    expect("window: output " + std::to_string(n), out.x.re, want ? 0 : level);
    expect("window: mark kept " + std::to_string(n), out.tags.mark, n == 19);
    blanked += want;
  }
  expect("window: blanked outputs", blanked, 7);
  expect("window: blanked count", blanker.blanked_count(), 7);
  expect("window: hits", blanker.hits(), 2);
  expect("window: pulses", blanker.pulses(), 1);
}

// DUTY LIMIT
void check_duty() {
  const int lookahead = 16;
  ifm::BlankCfg cfg;
  cfg.fixed = true;
  cfg.thr = 500;
  cfg.floor_shift = 4;
  cfg.pre = 0;
  cfg.post = 0;
  cfg.duty_shift = 8;
  cfg.duty_max = 2;

  // The apply on sample 0 takes the duty settings when sample 0 leaves (step 16) and restarts
  // the duty window there, so window 0 holds outputs 0 to 255 and window 1 starts at 256.
  // Hits on 20, 22, 24, 26, 260, 262: 20 and 22 are blanked, 24 is the first refused sample
  // and counts one duty event, 26 is refused silently, and 260 and 262 are blanked again.
  ifm::Blanker blanker(lookahead);
  int events = 0;
  bool limited_after_22 = false;
  for (int h = 0; h < 300; ++h) {
    const bool hit = h == 20 || h == 22 || h == 24 || h == 26 || h == 260 || h == 262;
    ifm::Sample in = stream(hit ? 1000 : 100, 0);
    in.tags.apply = h == 0;
    const ifm::Sample out = blanker.step(in, cfg);
    const int n = h - lookahead;
    events += blanker.duty_event();
    if (n == 22) limited_after_22 = blanker.duty_limited();
    if (n == 20 || n == 22 || n == 260 || n == 262) {
      expect("duty: blanked " + std::to_string(n), out.x.re, 0);
    }
    if (n == 24 || n == 26) expect("duty: passed " + std::to_string(n), out.x.re, 1000);
    if (n == 24) expect("duty: event on 24", blanker.duty_event(), 1);
  }
  expect("duty: events", events, 1);
  expect("duty: limited once two are blanked", limited_after_22, 1);
}

// GAIN ROUNDING
void check_gain() {
  struct Case {
    uint32_t mant;
    int shift;
    int32_t x;
    int expected;
    bool clip;
  };
  // unity (128, 13): o = (x x 128 + 4096) >> 13 = (x + 32) >> 6
  //   x = 32 -> 1, x = -32 -> 0, x = -33 -> -1 (half rounds up)
  //   x = 8160 -> 8192 >> 6 = 128, clamped to 127; x = -8224 -> -128 exactly;
  //   x = -8225 -> -8193 >> 6 = -129, clamped to -128
  // 181 at shift 13: x = 64 -> (11584 + 4096) >> 13 = 1, x = 320 -> (57920 + 4096) >> 13 = 7
  // 255 at shift 20: x = 32767 -> (8355585 + 524288) >> 20 = 8
  const Case cases[] = {
      {128, 13, 32, 1, false},     {128, 13, -32, 0, false},   {128, 13, -33, -1, false},
      {128, 13, 8160, 127, true},  {128, 13, -8224, -128, false},
      {128, 13, -8225, -128, true}, {181, 13, 64, 1, false},   {181, 13, 320, 7, false},
      {255, 20, 32767, 8, false},
  };
  int c = 0;
  for (const Case& k : cases) {
    ifm::OutStage stage;
    stage.reset();
    ifm::OutCfg cfg;
    cfg.mant = k.mant;
    cfg.shift = k.shift;
    ifm::Sample in = stream(k.x, 0);
    in.tags.apply = true;
    const ifm::OutStage::Out out = stage.step(in, cfg);
    expect("gain: case " + std::to_string(c) + " re", out.i, k.expected);
    expect("gain: case " + std::to_string(c) + " clip", out.clip, k.clip);
    ++c;
  }

  // window counts: two unity samples of (1, -1) and (127, -127 clamped) give 2 + 2 x 127^2
  ifm::OutStage stage;
  stage.reset();
  stage.step(stream(64, -64), ifm::OutCfg());
  stage.step(stream(8160, -8160), ifm::OutCfg());
  expect("gain: power", stage.power(), 2 + 2 * 127 * 127);
  expect("gain: clips", stage.clips(), 1);
}

// WHOLE FRONT END
void check_front() {
  // One stage disabled by STAGES = 0 and a 256-sample window, both applied on sample 0, input
  // (1, -2) throughout: every window sum is 256 x 5 = 1280 in and out at unity gain. The floor
  // is still warm (2^12 samples), so there are no hits. Sample 0 leaves at step 16, the window
  // end (sample 255) at step 271, where the snapshot is taken. The mark on sample 5 leaves on
  // step 21.
  ifm::Front front(1, 16);
  ifm::Cfg staged;
  staged.notch.stages = 0;
  staged.stat_shift = 8;
  const ifm::StageCmd none;
  for (int h = 0; h < 272; ++h) {
    ifm::Tags tags;
    tags.apply = h == 0;
    tags.mark = h == 5;
    const ifm::OutStage::Out out = front.step(1, -2, tags, staged, none);
    const bool fill = h < 16;
    expect("front: output i " + std::to_string(h), out.i, fill ? 0 : 1);
    expect("front: output q " + std::to_string(h), out.q, fill ? 0 : -2);
    expect("front: mark " + std::to_string(h), out.mark, h == 21);
    if (h < 271) expect("front: no snapshot yet", long(front.snapshots().size()), 0);
  }
  expect("front: snapshots", long(front.snapshots().size()), 1);
  if (front.snapshots().size() == 1) {
    const ifm::Snapshot& snap = front.snapshots()[0];
    expect("front: seq", snap.seq, 1);
    expect("front: in power", snap.in_power, 1280);
    expect("front: out power", snap.out_power, 1280);
    expect("front: clip", snap.clip, 0);
    expect("front: hits", snap.hits, 0);
    expect("front: blanked", snap.blanked, 0);
    expect("front: saturation", snap.sat[0], 0);
  }
  expect("front: snapshot event", front.events().snapshot, 1);
}

// REGISTER WORDS
void check_words() {
  // reset words of a two-stage build with a look-ahead of 64: PRE 112 is used as 63
  const ifm::RegWords words = ifm::reset_words(2);
  expect("words: NOTCH_CFG", words.notch_cfg, 0x02040F06);
  const ifm::Cfg cfg = ifm::clamp_cfg(words, 2, 64);
  expect("words: stages", cfg.notch.stages, 2);
  expect("words: pre", cfg.blank.pre, 63);
  expect("words: post", cfg.blank.post, 112);
  expect("words: ratio", cfg.blank.ratio, 0x50);
  expect("words: floor shift", cfg.blank.floor_shift, 12);
  expect("words: duty max", cfg.blank.duty_max, 16384);

  // out of range: r 15 -> 10, s 31 -> 20, STAGES 7 -> 2, counts 0 -> 1, K 0 -> 4,
  // DUTY_SHIFT 31 -> 16, DUTY_MAX 0x1FFFF -> 65536, GAIN_SHIFT 0 -> 7, STAT_SHIFT 0 -> 8
  ifm::RegWords wild = words;
  wild.notch_cfg = 0x07001F0F;
  wild.notch_count = 0;
  wild.blank_cfg = 0;
  wild.duty_cfg = 0x01FFFF1F;
  wild.out_gain = 0;
  wild.stat_cfg = 0;
  const ifm::Cfg clamped = ifm::clamp_cfg(wild, 2, 64);
  expect("clamp: pole shift", clamped.notch.pole_shift, 10);
  expect("clamp: step shift", clamped.notch.step_shift, 20);
  expect("clamp: stages", clamped.notch.stages, 2);
  expect("clamp: eng count", clamped.notch.eng_count, 1);
  expect("clamp: dis count", clamped.notch.dis_count, 1);
  expect("clamp: floor shift", clamped.blank.floor_shift, 4);
  expect("clamp: duty shift", clamped.blank.duty_shift, 16);
  expect("clamp: duty max", clamped.blank.duty_max, 65536);
  expect("clamp: gain shift", clamped.gain.shift, 7);
  expect("clamp: stat shift", clamped.stat_shift, 8);
}

}  // namespace

int main() {
  check_rounding();
  check_zero_limit();
  check_output_saturation();
  check_pulse_run();
  check_cascade();
  check_window();
  check_duty();
  check_gain();
  check_front();
  check_words();
  std::printf("%d checks, %d failures\n", checks, failures);
  std::printf("%s\n", failures == 0 ? "PASSED" : "FAILED");
  return failures == 0 ? 0 : 1;
}
