#ifndef LAO_TEST_MODEL_H
#define LAO_TEST_MODEL_H

#include <cstdint>
#include <vector>

#include "lao_codes.h"
#include "lao_model.h"
#include "lao_test_util.h"

namespace tests {

// Loop settings that leave the NCO as commanded: every gain and the aiding are zero, lock can
// never be declared and the side-peak monitor never fires.
inline void open_loop(lao::ChannelSettings& settings) {
  for (auto& word : settings.loop) word = 0;
  settings.loop[3] = (80u << 24) | (5u << 16);
  settings.loop[5] = 0xFFFFu << 16;
  settings.sync_en = false;
}

inline uint64_t receiver_time(tb::Bench& bench) {
  const uint32_t low = bench.read(LAO_TIME_LO);
  return low | (uint64_t(bench.read(LAO_TIME_HI)) << 32);
}

inline void write_settings(tb::Bench& bench, unsigned chan, const lao::ChannelSettings& s) {
  const uint32_t base = LAO_CH_BASE(chan);
  bench.write_ok(base + LAO_CH_CODE_LEN, s.code_len);
  bench.write_ok(base + LAO_CH_SEC_LEN, LAO_SEC_LEN(s.sec_len[0], s.sec_len[1], s.sec_len[2], s.sec_len[3]));
  bench.write_ok(base + LAO_CH_SC_RATIO, s.sc_ratio);
  bench.write_ok(base + LAO_CH_SC_LEVEL, LAO_SC_LEVEL(s.sc_outer, s.sc_inner));
  bench.write_ok(base + LAO_CH_SPACING, LAO_SPACING(s.off_fb, s.off_sb, s.off_vel));
  bench.write_ok(base + LAO_CH_INTEG, LAO_INTEG(s.n_int, s.n_ext, s.sync_en, s.data_en));
  for (unsigned n = 0; n < 8; ++n) bench.write_ok(base + LAO_CH_LOOP(n), s.loop[n]);
  bench.write_ok(base + LAO_CH_PULL_IN, s.pull_in);
  bench.write_ok(base + LAO_CH_ST_START_LO, static_cast<uint32_t>(s.start));
  bench.write_ok(base + LAO_CH_ST_START_HI, static_cast<uint32_t>(s.start >> 32));
  bench.write_ok(base + LAO_CH_ST_CARR_FREQ, static_cast<uint32_t>(s.carr_freq));
  bench.write_ok(base + LAO_CH_ST_CARR_PHASE, s.carr_phase);
  bench.write_ok(base + LAO_CH_ST_CODE_CHIP, s.code_chip);
  bench.write_ok(base + LAO_CH_ST_CODE_FRAC, s.code_frac);
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, s.code_rate);
  bench.write_ok(base + LAO_CH_ST_SEC_PHASE,
                 LAO_SEC_PHASE(s.sec_phase[0], s.sec_phase[1], s.sec_phase[2], s.sec_phase[3]));
  bench.write_ok(base + LAO_CH_ST_FLAGS, s.sec_valid ? LAO_ST_FLAGS_SEC_VALID : 0);
  bench.write_ok(base + LAO_CH_ST_SLEW, static_cast<uint32_t>(s.slew) & 0x3FFFFFF);
}

inline unsigned track_opcode(const lao::ChannelSettings& s) { return LAO_OP_TRACK_JOINT + s.mode; }

// COMPLETION OF AN ACQUIRE
// A time load between the hand-over of the request and the take of its result decides ahead of the
// detection and the late-handoff check. Only a range error, where no search ran, comes first.
inline tb::Expect acquire_completion(bool range_error, bool detected, bool time_loaded, bool late) {
  if (range_error) return tb::Expect::rejected(LAO_RSN_RANGE);
  if (time_loaded) return tb::Expect::failed(LAO_RSN_TIME_LOAD);
  if (!detected) return tb::Expect::failed(LAO_RSN_NO_DETECTION);
  if (late) return tb::Expect::failed(LAO_RSN_HANDOFF_LATE);
  return tb::Expect::done();
}

// START RACING A TIME LOAD
// The start sample is chosen outside the window of the loaded time. A start evaluated after the
// load took effect is then rejected as out of range, and one whose evaluation began before it must
// fail with reason 7 whatever window check it passed. Around the race either is legal.
enum class LoadOrder { LOAD_FIRST, RACE, START_FIRST };

inline bool start_completion_allowed(LoadOrder order, int completion, int reason) {
  const bool time_load = completion == LAO_FAILED && reason == LAO_RSN_TIME_LOAD;
  const bool range = completion == LAO_REJECTED && reason == LAO_RSN_RANGE;
  if (order == LoadOrder::LOAD_FIRST) return range;
  if (order == LoadOrder::START_FIRST) return time_load;
  return time_load || range;
}

// Loads a channel's codes over AXI4 in bursts that stay within a 2 KiB page.
inline void load_codes(tb::Bench& bench, unsigned chan, const lao::ChannelCodes& codes) {
  const auto bursts = lao::split_bursts(lao::channel_beats(static_cast<int>(chan), codes),
                                        1 + static_cast<int>(bench.rng() % 256));
  std::vector<tb::AxiBurstPtr> posted;
  for (const auto& burst : bursts) {
    std::vector<uint64_t> data;
    for (const auto& beat : burst) data.push_back(beat.data);
    posted.push_back(bench.axi.post_write(burst.front().address, data, {},
                                          static_cast<uint8_t>(bench.rng() & 0xF)));
  }
  for (const auto& burst : posted) {
    bench.wait_burst(burst);
    bench.check(burst->bresp == 0, "code load at 0x%05x answered %u", burst->addr, burst->bresp);
  }
}

// Compares the stream's dumps of one channel with the model's, in order.
inline unsigned compare_dumps(tb::Bench& bench, unsigned chan, const std::vector<lao::Dump>& expected) {
  auto& got = bench.records.dumps[chan];
  unsigned compared = 0;
  bench.check(got.size() == expected.size(), "channel %u sent %zu dumps, model %zu", chan,
              got.size(), expected.size());
  const size_t count = std::min(got.size(), expected.size());
  for (size_t n = 0; n < count; ++n) {
    const auto& record = got[n];
    const auto& model = expected[n];
    bool same = record.header.gen == model.gen && record.first == model.first &&
                record.sat == model.sat && record.sec_wipe == model.sec_wipe &&
                record.count == model.count && record.time == model.time &&
                record.carr_freq == model.carr_freq && record.code_rate == model.code_rate;
    for (unsigned k = 0; k < 4; ++k) same = same && record.sec[k] == model.sec_idx[k];
    unsigned slot = 0;
    for (int tap = 0; tap < lao::NUM_TAPS; ++tap) {
      if (tap == lao::TAP_FB_VE || tap == lao::TAP_FB_VL) {
        if (!bench.build.vevl_taps) continue;
      }
      if (tap == lao::TAP_AD_P || tap == lao::TAP_BD_P) {
        if (!bench.build.data_taps) continue;
      }
      if (slot < record.tap_i.size()) {
        if (record.tap_i[slot] != model.tap_i[tap] || record.tap_q[slot] != model.tap_q[tap]) {
          if (same) {
            bench.check(false, "channel %u dump %zu tap %d (%d, %d), model (%d, %d)", chan, n, tap,
                        record.tap_i[slot], record.tap_q[slot], model.tap_i[tap], model.tap_q[tap]);
          }
          same = false;
        }
      }
      ++slot;
    }
    bench.check(same,
                "channel %u dump %zu: gen %u/%u first %u/%u sat %u/%u wipe %u/%u count %u/%u "
                "time %llu/%llu freq %d/%d rate %u/%u sec %u,%u,%u,%u/%u,%u,%u,%u (record/model)",
                chan, n, record.header.gen, model.gen, record.first, model.first, record.sat,
                model.sat, record.sec_wipe, model.sec_wipe, record.count, model.count,
                static_cast<unsigned long long>(record.time),
                static_cast<unsigned long long>(model.time), record.carr_freq, model.carr_freq,
                record.code_rate, model.code_rate, record.sec[0], record.sec[1], record.sec[2],
                record.sec[3], model.sec_idx[0], model.sec_idx[1], model.sec_idx[2],
                model.sec_idx[3]);
    ++compared;
  }
  return compared;
}

inline unsigned compare_meas(tb::Bench& bench, unsigned chan, const std::vector<lao::Meas>& expected) {
  auto& got = bench.records.meas[chan];
  bench.check(got.size() == expected.size(), "channel %u sent %zu measurement records, model %zu",
              chan, got.size(), expected.size());
  const size_t count = std::min(got.size(), expected.size());
  for (size_t n = 0; n < count; ++n) {
    const auto& record = got[n];
    const auto& model = expected[n];
    bool same = record.header.gen == model.gen && record.time == model.time &&
                record.carr_phase == model.carr_phase &&
                record.carr_cycles == static_cast<uint32_t>(model.carr_cycles) &&
                record.frac == model.frac && record.chip == model.chip &&
                record.carr_freq == model.carr_freq && record.code_rate == model.code_rate &&
                record.epochs == model.epochs &&
                (record.sec_wipe == model.wipe_flag || !model.wipe_settled);
    for (unsigned k = 0; k < 4; ++k) same = same && record.sec[k] == model.sec_idx[k];
    bench.check(same,
                "channel %u measurement %zu: gen %u/%u time %llu/%llu phase %u/%u cycles %u/%d "
                "chip %u/%u frac %u/%u epochs %u/%u wipe %u/%u%s (record/model)",
                chan, n, record.header.gen, model.gen, static_cast<unsigned long long>(record.time),
                static_cast<unsigned long long>(model.time), record.carr_phase, model.carr_phase,
                record.carr_cycles, model.carr_cycles, record.chip, model.chip, record.frac,
                model.frac, record.epochs, model.epochs, record.sec_wipe, model.wipe_flag,
                model.wipe_settled ? "" : " either");
  }
  return static_cast<unsigned>(count);
}

}  // namespace tests

#endif
