#include "lao_ifm_test_util.h"

namespace itb {
namespace {

// Two tones, noise and pulses. Stage 0 and 1 are seeded next to the tones so that they engage
// within a short test, and the later stages adapt from zero.
std::shared_ptr<Stimulus> interference(Bench& bench) {
  auto stimulus = std::make_shared<Stimulus>(bench.rng());
  stimulus->tones = {Tone{40, 0.0123, 1e-9, 0}, Tone{25, -0.21, -2e-9, 1}};
  stimulus->noise = 4;
  stimulus->pulse_period = 3000;
  stimulus->pulse_length = 20;
  stimulus->pulse_amplitude = 100;
  return stimulus;
}

void configure(Bench& bench) {
  bench.write(R_NOTCH_COUNT, 32u | (512u << 16));
  bench.write(R_BLANK_CFG, blank_cfg(true, false, 8, 0x50));
  bench.write(R_STAT_CFG, 10);
  bench.write(R_CTRL, 1);
}

void seed_tones(Bench& bench) {
  seed(bench, 0, 0.98 * std::cos(2 * M_PI * 0.0123), 0.98 * std::sin(2 * M_PI * 0.0123));
  if (bench.num_notch > 1) seed(bench, 1, 0.98 * std::cos(2 * M_PI * -0.21), 0.98 * std::sin(2 * M_PI * -0.21));
}

}  // namespace

// BIT-EXACT STREAM AT 120 MSPS
IFM_TEST(test_stream, "ifm-top-stream") {
  start(bench);
  bench.check(bench.read(R_BUILD) == (uint32_t(bench.num_notch) | (uint32_t(bench.lookahead) << 8) | 0x01000000u),
              "BUILD does not match the build parameters given");
  use(bench, interference(bench));
  configure(bench);
  bench.samples.spacing = 3;
  bench.samples.strobe_probability = 0.002;
  stream_for(bench, 200);
  seed_tones(bench);

  // past 2^16 samples, where the blanker's count of samples since reset stops
  bool engaged = false;
  for (int round = 0; round < 14; ++round) {
    stream_for(bench, 5000);
    read_snapshot(bench);
    bench.read(R_STATUS);
    engaged |= bench.score.front.stage(0).engaged();
  }
  bench.drain();
  read_live(bench);

  require(bench, engaged, "an engaged notch stage");
  require(bench, bench.score.front.snapshots().size() >= 30, "30 statistics windows");
  require(bench, bench.score.marks_checked >= 20, "20 marks");
  bool hits = false;
  for (const auto& snap : bench.score.front.snapshots()) hits |= snap.hits > 0;
  require(bench, hits, "a blanker hit");
}

// LOWER SAMPLE RATES
IFM_TEST(test_rates, "ifm-top-rates") {
  start(bench);
  use(bench, interference(bench));
  configure(bench);
  bench.samples.strobe_probability = 0.003;
  bench.samples.spacing = 3;
  stream_for(bench, 100);
  seed_tones(bench);

  const unsigned spacings[][2] = {{4, 4}, {7, 7}, {3, 12}, {24, 24}, {5, 9}};
  for (const auto& spacing : spacings) {
    bench.samples.spacing = spacing[0];
    bench.samples.spacing_max = spacing[1];
    stream_for(bench, spacing[0] > 10 ? 800 : 3000);
    read_snapshot(bench);
    bench.samples.spacing = 0;
    bench.run(500);
    read_live(bench);
  }
  require(bench, bench.score.front.snapshots().size() >= 10, "10 statistics windows");
  require(bench, bench.score.marks_checked >= 20, "20 marks");
}

// REGISTER TRAFFIC DURING STREAMING
IFM_TEST(test_traffic, "ifm-top-traffic") {
  start(bench);
  use(bench, interference(bench));
  configure(bench);
  bench.samples.spacing = 3;
  bench.samples.spacing_max = 5;
  bench.samples.strobe_probability = 0.002;
  stream_for(bench, 100);
  seed_tones(bench);

  const uint32_t shadows[] = {R_NOTCH_CFG, R_NOTCH_THR, R_NOTCH_COUNT, R_SEED_RE, R_SEED_IM,
                              R_BLANK_CFG, R_BLANK_THR, R_BLANK_WIN, R_DUTY_CFG, R_OUT_GAIN,
                              R_STAT_CFG, R_IRQ_ENABLE};
  std::vector<uint32_t> readable = {R_ID, R_BUILD, R_CTRL, R_STATUS, R_IRQ_STATUS, R_IRQ_ENABLE,
                                    R_STICKY, R_OVERRUN_COUNT, R_STAGE_CMD, 0x020, 0x0FC};
  for (uint32_t addr : shadows) readable.push_back(addr);
  for (uint32_t addr = R_SNAP_SEQ; addr <= R_SNAP_DUTY; addr += 4) readable.push_back(addr);
  for (int k = 0; k < 4; ++k) {
    readable.push_back(R_SNAP_SAT + 4u * uint32_t(k));
    for (uint32_t offset = 0; offset <= 12; offset += 4) readable.push_back(stage_reg(k, offset));
  }

  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::vector<AxilOpPtr> open;
  for (int n = 0; n < 1500; ++n) {
    const double pick = uniform(bench.rng);
    if (pick < 0.45) {
      open.push_back(bench.axil.post_read(readable[bench.rng() % readable.size()]));
    } else if (pick < 0.75) {
      const uint32_t addr = shadows[bench.rng() % (sizeof(shadows) / sizeof(shadows[0]))];
      uint32_t data = uint32_t(bench.rng());
      // keep the gain and the window length near their defaults most of the time
      if (addr == R_OUT_GAIN && uniform(bench.rng) < 0.8) data = (data & 0xFF) | (13u << 8);
      if (addr == R_STAT_CFG) data = 8 + uint32_t(bench.rng() % 4);
      open.push_back(bench.axil.post_write(addr, data, uint8_t(uniform(bench.rng) < 0.8 ? 0xF : bench.rng() & 0xF)));
    } else if (pick < 0.85) {
      open.push_back(bench.axil.post_write(R_CTRL, 1));
    } else if (pick < 0.92) {
      const int op = 1 + int(bench.rng() % 4);
      open.push_back(bench.axil.post_write(R_STAGE_CMD, stage_cmd(int(bench.rng() % uint64_t(bench.num_notch)), op)));
    } else {
      const uint32_t addr = uniform(bench.rng) < 0.5 ? R_IRQ_STATUS : R_STICKY;
      open.push_back(bench.axil.post_write(addr, uint32_t(bench.rng())));
    }
    // up to four transfers in flight
    if (open.size() >= 1 + bench.rng() % 4) {
      for (auto& op : open) bench.wait_op(op);
      open.clear();
      bench.run(bench.rng() % 60);
    }
  }
  for (auto& op : open) bench.wait_op(op);
  bench.drain();
  read_live(bench);
  require(bench, bench.score.applies >= 20, "20 applies");
  require(bench, bench.score.applies_refused >= 5, "5 refused applies");
  require(bench, bench.score.commands >= 10, "10 stage commands");
}

// APPLY AT EVERY CYCLE OFFSET
IFM_TEST(test_apply, "ifm-top-apply") {
  start(bench);
  use(bench, interference(bench));
  configure(bench);
  bench.samples.strobe_probability = 0.002;
  bench.samples.spacing = 3;
  stream_for(bench, 100);
  seed_tones(bench);

  // The gain and the blanker's window change on every apply, so a tag on the wrong sample shows
  // in the output data. Spacings 3 to 6 move the accept edge over every offset from a sample.
  const unsigned spacings[] = {3, 4, 5, 6, 3};
  for (unsigned spacing : spacings) {
    bench.samples.spacing = spacing;
    for (int n = 0; n < 24; ++n) {
      bench.write(R_OUT_GAIN, (100u + uint32_t(bench.rng() % 100)) | (13u << 8));
      bench.write(R_BLANK_WIN, uint32_t(bench.rng() % 128) | (uint32_t(bench.rng() % 64) << 16));
      bench.write(R_NOTCH_CFG, notch_cfg(4 + int(bench.rng() % 4), 12, 4, bench.num_notch));
      bench.axil.zero_gap = bench.rng() % 2;
      AxilOpPtr first = bench.axil.post_write(R_CTRL, 1);
      AxilOpPtr second;
      if (n % 3 == 0) second = bench.axil.post_write(R_CTRL, 1);  // refused while pending
      bench.wait_op(first);
      if (second) bench.wait_op(second);
      bench.axil.zero_gap = false;
      wait_status_clear(bench, 1);
      if (n % 4 == 1) {
        // apply again as soon as the pending bit reads clear
        bench.write(R_CTRL, 1);
      }
    }
  }

  // held stream: the apply stays pending, and a second one is refused
  bench.samples.spacing = 0;
  bench.run(200);
  bench.write(R_CTRL, 1);
  bench.run(300);
  bench.read(R_STATUS);
  bench.write(R_CTRL, 1);
  bench.samples.spacing = 3;
  wait_status_clear(bench, 1);
  bench.drain();
  read_live(bench);

  for (uint64_t offset = 3; offset <= 8; ++offset) {
    bench.check(bench.score.apply_offsets.count(offset) > 0,
                "stimulus did not reach: an apply tagged %llu edges after its accept edge", (unsigned long long)offset);
  }
  require(bench, bench.score.applies_refused >= 20, "20 refused applies");
}

// STAGE COMMANDS
IFM_TEST(test_commands, "ifm-top-commands") {
  start(bench);
  use(bench, interference(bench));
  configure(bench);
  bench.samples.strobe_probability = 0.002;
  bench.samples.spacing = 3;
  stream_for(bench, 100);
  seed_tones(bench);
  stream_for(bench, 3000);

  const int nn = bench.num_notch;
  const int rounds = nn == 1 ? 8 : 3;
  for (int round = 0; round < rounds; ++round) {
    for (int stage = 0; stage < 4; ++stage) {
      for (int op = 1; op <= 4; ++op) {
        if (op == 3) {
          // inside the limit, or at the corner beyond it, which the stage refuses
          const bool outside = bench.rng() % 3 == 0;
          const double angle = 2 * M_PI * (bench.rng() % 1000) / 1000.0;
          const double mag = outside ? 1.0 : 0.5 + 0.49 * (bench.rng() % 100) / 100.0;
          bench.write(R_SEED_RE, outside ? 0x3FFFF : seed_part(mag * std::cos(angle)));
          bench.write(R_SEED_IM, outside ? 0x3FFFF : seed_part(mag * std::sin(angle)));
        }
        // An apply right behind, sometimes disabling the stage. Writes are accepted a few cycles
        // apart, so a slower stream puts both tags on one sample more often.
        bench.samples.spacing = 3 + unsigned(bench.rng() % 10);
        const bool with_apply = bench.rng() % 2 == 0;
        if (with_apply) bench.write(R_NOTCH_CFG, notch_cfg(6, 12, 4, bench.rng() % 3 == 0 ? stage : nn));
        bench.axil.zero_gap = true;
        AxilOpPtr cmd = bench.axil.post_write(R_STAGE_CMD, stage_cmd(stage, op));
        AxilOpPtr again, both;
        if (with_apply) both = bench.axil.post_write(R_CTRL, 1);
        if (bench.rng() % 4 == 0) again = bench.axil.post_write(R_STAGE_CMD, stage_cmd(stage, 1));
        bench.wait_op(cmd);
        bench.axil.zero_gap = false;
        if (again) bench.wait_op(again);
        if (both) bench.wait_op(both);
        wait_status_clear(bench, 3);
        stream_for(bench, 200 + bench.rng() % 400);
      }
      bench.drain();
      read_live(bench);
      bench.samples.spacing = 3;
    }
    bench.write(R_NOTCH_CFG, notch_cfg(6, 12, 4, nn));
    apply(bench);
    seed_tones(bench);
  }

  // more commands with an apply right behind until three pairs have shared a sample
  bench.samples.spacing = 12;
  for (int n = 0; n < 60 && bench.score.both_tags < 3; ++n) {
    bench.axil.zero_gap = true;
    AxilOpPtr cmd = bench.axil.post_write(R_STAGE_CMD, stage_cmd(0, 1 + n % 2));
    AxilOpPtr both = bench.axil.post_write(R_CTRL, 1);
    bench.wait_op(cmd);
    bench.wait_op(both);
    bench.axil.zero_gap = false;
    wait_status_clear(bench, 3);
  }
  bench.samples.spacing = 3;

  // refused commands: bad op, strobes, stage beyond the build
  for (int op : {0, 5, 6, 7}) bench.write(R_STAGE_CMD, stage_cmd(0, op));
  bench.write(R_STAGE_CMD, stage_cmd(0, 1), 0x7);
  bench.write(R_STAGE_CMD, stage_cmd(0, 1), 0x1);
  for (int stage = nn; stage < 4; ++stage) bench.write(R_STAGE_CMD, stage_cmd(stage, 1));
  bench.drain();
  read_live(bench);

  require(bench, bench.score.commands >= 30, "30 stage commands");
  require(bench, bench.score.both_tags >= 3, "an apply and a command on one sample three times");
  require(bench, bench.score.commands_refused >= 3, "3 commands refused while pending");
}

}  // namespace itb
