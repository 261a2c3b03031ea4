#include "lao_ifm_test_util.h"

namespace itb {

// DUTY LIMIT
IFM_TEST(test_duty, "ifm-top-duty") {
  start(bench);
  auto stimulus = std::make_shared<Stimulus>(bench.rng());
  stimulus->noise = 6;
  stimulus->pulse_period = 300;
  stimulus->pulse_length = 40;
  stimulus->pulse_amplitude = 100;
  use(bench, stimulus);

  // fixed threshold at 30 input LSB, windows of 256 output samples with at most 40 blanked
  bench.write(R_BLANK_CFG, blank_cfg(true, true, 4, 0x50));
  bench.write(R_BLANK_THR, 30 * 64);
  bench.write(R_BLANK_WIN, 10u | (10u << 16));
  bench.write(R_DUTY_CFG, 8u | (40u << 8));
  bench.write(R_STAT_CFG, 9);
  apply(bench);
  bench.samples.spacing = 3;
  bench.samples.strobe_probability = 0.005;

  bool limited_seen = false;
  for (int round = 0; round < 40; ++round) {
    stream_for(bench, 150 + bench.rng() % 300);
    bench.drain();
    limited_seen |= bench.score.front.duty_limited();
    read_live(bench);
    bench.samples.spacing = 3;
  }
  // limit of zero: nothing is blanked, every wanted sample is refused
  bench.write(R_DUTY_CFG, 8u);
  apply(bench);
  stream_for(bench, 3000);
  // blanking disabled: hits still counted
  bench.write(R_BLANK_CFG, blank_cfg(false, true, 4, 0x50));
  apply(bench);
  stream_for(bench, 3000);
  bench.drain();
  read_live(bench);

  uint32_t duty = 0, blanked = 0;
  for (const auto& snap : bench.score.front.snapshots()) duty += snap.duty, blanked += snap.blanked;
  require(bench, duty >= 10, "10 duty-limit events");
  require(bench, blanked >= 1000, "1000 blanked samples");
  require(bench, limited_seen, "STATUS.DUTY_LIMITED read at a quiet stream");
}

// SATURATION IN THE NOTCH STAGES AND AT THE OUTPUT
// Tones seeded in every stage with a long pole, then flipped in phase, drive each stage's output
// to about twice its input, and the output gain is raised until the output clips. The notch
// clamps are not reached from 8-bit samples: y stays within about twice the largest input (23,000
// of 32,767) and x1 within 2^r times it, so the saturation counts are compared at zero here and
// the clamps themselves are left to the notch unit test and the model checks.
IFM_TEST(test_saturation, "ifm-top-saturation") {
  start(bench);
  auto stimulus = std::make_shared<Stimulus>(bench.rng());
  stimulus->tones = {Tone{60, 0.05, 0, 0}, Tone{60, -0.15, 0, 0.5}};
  stimulus->noise = 1;
  stimulus->flip_period = 2500;
  use(bench, stimulus);

  bench.write(R_NOTCH_CFG, notch_cfg(10, 20, 15, bench.num_notch));
  bench.write(R_NOTCH_THR, 0x1000u | (0x0800u << 16));
  bench.write(R_NOTCH_COUNT, 1u | (65535u << 16));
  bench.write(R_STAT_CFG, 10);
  bench.write(R_BLANK_CFG, blank_cfg(false, true, 4, 0x50));
  apply(bench);
  bench.samples.spacing = 3;
  bench.samples.strobe_probability = 0.003;
  wait_status_clear(bench, 1);
  const double frequencies[] = {0.05, -0.15, 0.05, -0.15};
  for (int k = 0; k < bench.num_notch; ++k) {
    seed(bench, k, 0.999 * std::cos(2 * M_PI * frequencies[k]), 0.999 * std::sin(2 * M_PI * frequencies[k]));
  }
  stream_for(bench, 12000);
  read_snapshot(bench);

  // output clip: gain 255 x 2^(6 - 7), then back to unity
  bench.write(R_OUT_GAIN, 255u | (7u << 8));
  apply(bench);
  stream_for(bench, 3000);
  bench.write(R_OUT_GAIN, 128u | (13u << 8));
  apply(bench);
  stream_for(bench, 2000);
  bench.drain();
  read_live(bench);

  uint32_t clips = 0, saturations = 0;
  for (const auto& snap : bench.score.front.snapshots()) {
    clips += snap.clip;
    for (uint32_t s : snap.sat) saturations += s;
  }
  bench.note("model: %u output clips, %u notch saturations", clips, saturations);
  require(bench, clips >= 100, "100 output clips");
}

// RESET IN MID-STREAM
IFM_TEST(test_reset, "ifm-top-reset") {
  start(bench);
  auto stimulus = std::make_shared<Stimulus>(bench.rng());
  stimulus->tones = {Tone{40, 0.0123, 0, 0}};
  stimulus->noise = 4;
  use(bench, stimulus);
  bench.samples.spacing = 3;
  bench.samples.spacing_max = 4;
  bench.samples.strobe_probability = 0.02;

  uint64_t first_access_checked = 0;
  for (int round = 0; round < 40; ++round) {
    bench.samples.spacing = 0;
    bench.write(R_STAT_CFG, 8);
    bench.write(R_OUT_GAIN, 150u | (13u << 8));
    bench.write(R_CTRL, 1);
    bench.samples.spacing = 3;
    stream_for(bench, 300 + bench.rng() % 300);

    // back-to-back transfers into the reset, so that some complete at E0
    bench.axil.zero_gap = true;
    bench.axil.ready_probability = 1.0;
    for (int n = 0; n < 6; ++n) {
      bench.axil.post_read(R_NOTCH_CFG);
      bench.axil.post_write(R_BLANK_THR, uint32_t(bench.rng() & 0xFFFF));
    }
    bench.run(bench.rng() % 6);
    bench.set_reset(true);
    bench.run(3 + bench.rng() % 4);
    bench.set_reset(false);
    // every other round the samples run on through the exit, so that sample 0 is taken at E2
    if (round % 2 == 1) bench.samples.spacing = 0;

    // an access presented in the first cycle after the reset
    AxilOpPtr first = bench.axil.post_read(R_ID);
    bench.wait_op(first);
    bench.check(first->accept_edge >= bench.exit_e0 + 3, "transfer accepted at edge %llu, before E3 (%llu) of the exit",
                (unsigned long long)first->accept_edge, (unsigned long long)(bench.exit_e0 + 3));
    ++first_access_checked;
    bench.axil.zero_gap = false;
    bench.axil.ready_probability = 0.7;
    bench.write(R_IRQ_ENABLE, 0x7F);
    if (bench.score.accepted_at_e0 > 0 && bench.score.marks_lost > 0 && round >= 12) break;
  }
  stream_for(bench, 2000);
  bench.drain();
  read_live(bench);
  require(bench, bench.score.accepted_at_e0 > 0, "a transfer accepted at E0 of a reset");
  require(bench, bench.score.marks_lost > 0, "a mark in flight at a reset");
  require(bench, first_access_checked >= 12, "12 resets");
}

// MEASUREMENT STROBE
IFM_TEST(test_strobe, "ifm-top-strobe") {
  start(bench);
  auto stimulus = std::make_shared<Stimulus>(bench.rng());
  stimulus->noise = 20;
  use(bench, stimulus);
  bench.write(R_STAT_CFG, 8);
  apply(bench);

  // random edges, often several between two samples, with overruns
  const unsigned spacings[] = {3, 4, 7};
  for (unsigned spacing : spacings) {
    bench.samples.spacing = spacing;
    bench.samples.overrun_probability = 0.1;
    bench.samples.strobe_probability = 0.3;
    stream_for(bench, 3000);
  }

  // edges at fixed offsets from a sample, and a strobe held high
  bench.samples.spacing = 0;
  bench.samples.strobe_probability = 0;
  bench.samples.overrun_probability = 0;
  bench.run(10);
  for (int offset = -3; offset <= 3; ++offset) {
    for (int repeat = 0; repeat < 3; ++repeat) {
      std::deque<bool> valid(20, false), strobe(20, false);
      valid[8] = true;
      valid[9 + repeat] = repeat > 0;  // a dropped sample one or two cycles later
      valid[14] = true;
      strobe[size_t(8 + offset)] = true;
      bench.samples.forced = valid;
      bench.samples.forced_strobe = strobe;
      bench.run(20);
    }
  }
  bench.samples.forced_strobe = std::deque<bool>(300, true);
  bench.samples.spacing = 3;
  stream_for(bench, 200);
  bench.samples.forced_strobe.clear();
  bench.samples.strobe_probability = 0.05;
  stream_for(bench, 400);
  bench.drain();
  read_live(bench);

  require(bench, bench.score.strobe_on_sample >= 50, "50 edges at the edge of a taken sample");
  require(bench, bench.score.strobe_on_drop >= 20, "20 edges at the edge of a dropped sample");
  require(bench, bench.score.strobe_merged >= 50, "50 merged edges");
  require(bench, bench.score.marks_checked >= 500, "500 marks");
}

// OVERRUN
IFM_TEST(test_overrun, "ifm-top-overrun") {
  start(bench);
  auto stimulus = std::make_shared<Stimulus>(bench.rng());
  stimulus->noise = 20;
  use(bench, stimulus);
  bench.write(R_STAT_CFG, 8);
  apply(bench);
  bench.samples.spacing = 3;
  bench.samples.spacing_max = 4;
  bench.samples.overrun_probability = 0.2;
  bench.samples.strobe_probability = 0.01;

  for (int round = 0; round < 400 && (round < 80 || bench.score.clear_at_drop == 0); ++round) {
    bench.write(R_OVERRUN_COUNT, uint32_t(bench.rng()));
    bench.write(R_IRQ_STATUS, IRQ_OVERRUN);
    bench.write(R_STICKY, STICKY_OVERRUN);
    stream_for(bench, 20 + bench.rng() % 50);
    if (round % 8 == 0) {
      bench.drain();
      read_live(bench);
      bench.samples.spacing = 3;
    }
  }
  bench.drain();
  read_live(bench);
  require(bench, bench.score.samples_dropped >= 500, "500 dropped samples");
  require(bench, bench.score.clear_at_drop > 0, "an OVERRUN_COUNT write at the edge of a drop");
}

// REGISTER ACCESS RULES
IFM_TEST(test_access, "ifm-top-access") {
  start(bench);
  const int nn = bench.num_notch;

  // reset values and read-only words
  const uint32_t all[] = {R_ID, R_BUILD, R_CTRL, R_STATUS, R_IRQ_STATUS, R_IRQ_ENABLE, R_STICKY,
                          R_OVERRUN_COUNT, R_NOTCH_CFG, R_NOTCH_THR, R_NOTCH_COUNT, R_SEED_RE,
                          R_SEED_IM, R_STAGE_CMD, R_BLANK_CFG, R_BLANK_THR, R_BLANK_WIN, R_DUTY_CFG,
                          R_OUT_GAIN, R_STAT_CFG};
  for (uint32_t addr : all) bench.read(addr);
  read_live(bench);

  // unmapped words, SNAP_SAT and stage pages beyond the build
  std::vector<uint32_t> unmapped = {0x020, 0x03C, 0x058, 0x05C, 0x070, 0x07C, 0x088, 0x0FC, 0x130,
                                    0x140, 0x1FC, 0x20C, 0x21C, 0x240, 0x300, 0x800, 0xFFC};
  for (int k = nn; k < 4; ++k) {
    unmapped.push_back(R_SNAP_SAT + 4u * uint32_t(k));
    for (uint32_t offset = 0; offset <= 8; offset += 4) unmapped.push_back(stage_reg(k, offset));
  }
  for (uint32_t addr : unmapped) {
    bench.read(addr);
    bench.write(addr, 0xFFFFFFFF);
  }

  // every word of the map read, and every word that no register occupies written
  auto mapped = [nn](uint32_t addr) {
    if (addr <= R_OVERRUN_COUNT || (addr >= R_NOTCH_CFG && addr <= R_STAGE_CMD)) return true;
    if ((addr >= R_BLANK_CFG && addr <= R_DUTY_CFG) || addr == R_OUT_GAIN || addr == R_STAT_CFG) return true;
    if (addr >= R_SNAP_SEQ && addr <= R_SNAP_DUTY) return true;
    if (addr >= R_SNAP_SAT && addr < R_SNAP_SAT + 4u * uint32_t(nn)) return true;
    return addr >= R_STAGE && addr < R_STAGE + 0x10u * uint32_t(nn) && (addr & 0xC) != 0xC;
  };
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    bench.read(addr);
    if (!mapped(addr)) bench.write(addr, uint32_t(bench.rng()));
  }

  // read-only words ignore writes
  const uint32_t read_only[] = {R_ID, R_BUILD, R_STATUS, R_SNAP_SEQ, R_SNAP_IN_POWER, R_SNAP_DUTY,
                                R_SNAP_SAT, R_STAGE, R_STAGE + 4, R_STAGE + 8};
  for (uint32_t addr : read_only) {
    bench.write(addr, 0xFFFFFFFF);
    bench.read(addr);
  }

  // reserved bits, fields out of range stored as written, and byte strobes
  const uint32_t shadows[] = {R_NOTCH_CFG, R_NOTCH_THR, R_NOTCH_COUNT, R_SEED_RE, R_SEED_IM,
                              R_BLANK_CFG, R_BLANK_THR, R_BLANK_WIN, R_DUTY_CFG, R_OUT_GAIN,
                              R_STAT_CFG, R_IRQ_ENABLE};
  for (uint32_t addr : shadows) {
    bench.write(addr, 0xFFFFFFFF);
    bench.read(addr);
    for (uint8_t strb = 0; strb < 16; ++strb) {
      bench.write(addr, uint32_t(bench.rng()), strb);
      bench.read(addr);
    }
  }

  // a read and a write of one address accepted at one edge: the read returns the old value
  bench.axil.zero_gap = true;
  for (int n = 0; n < 200 && bench.axil.same_edge_same_address < 5; ++n) {
    const uint32_t addr = shadows[n % 4];
    AxilOpPtr write = bench.axil.post_write(addr, uint32_t(bench.rng()));
    AxilOpPtr read = bench.axil.post_read(addr);
    bench.wait_op(write);
    bench.wait_op(read);
  }
  bench.axil.zero_gap = false;
  require(bench, bench.axil.same_edge_same_address >= 5, "a read and a write of one address at one edge five times");

  // CTRL and STAGE_CMD need every strobe
  for (uint8_t strb = 0; strb < 15; ++strb) {
    bench.write(R_CTRL, 1, strb);
    bench.write(R_STAGE_CMD, stage_cmd(0, 1), strb);
  }
  bench.read(R_STATUS);

  // out-of-range settings applied: the stream runs with the clamped values
  bench.write(R_NOTCH_CFG, 0xFFFFFFFF);
  bench.write(R_NOTCH_COUNT, 0);
  bench.write(R_BLANK_CFG, 0xFFFFFFFF);
  bench.write(R_BLANK_WIN, 0xFFFFFFFF);
  bench.write(R_DUTY_CFG, 0xFFFFFFFF);
  bench.write(R_OUT_GAIN, 0x1F80);
  bench.write(R_STAT_CFG, 0);
  auto stimulus = std::make_shared<Stimulus>(bench.rng());
  stimulus->noise = 15;
  stimulus->pulse_period = 500;
  stimulus->pulse_length = 10;
  stimulus->pulse_amplitude = 100;
  use(bench, stimulus);
  bench.samples.spacing = 3;
  bench.samples.strobe_probability = 0.01;
  apply(bench);
  stream_for(bench, 4000);
  bench.write(R_STAT_CFG, 31);
  bench.write(R_OUT_GAIN, 0x0080);
  bench.write(R_BLANK_CFG, blank_cfg(true, false, 0, 0x50));
  bench.write(R_NOTCH_CFG, notch_cfg(0, 0, 0, 0));
  bench.write(R_DUTY_CFG, 0x00000100);
  apply(bench);
  stream_for(bench, 2000);

  // W1C by byte, and an interrupt level that follows status and enable
  bench.drain();
  read_live(bench);
  for (uint8_t strb = 0; strb < 16; ++strb) {
    bench.write(R_IRQ_ENABLE, uint32_t(bench.rng()), strb);
    bench.run(6);
    bench.write(R_IRQ_STATUS, uint32_t(bench.rng()), strb);
    bench.write(R_STICKY, uint32_t(bench.rng()), strb);
    bench.run(6);
    bench.read(R_IRQ_STATUS);
    bench.read(R_STICKY);
  }
  bench.write(R_OVERRUN_COUNT, 0, 0);
  read_live(bench);
}

}  // namespace itb
