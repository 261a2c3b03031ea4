#ifndef LAO_TEST_UTIL_H
#define LAO_TEST_UTIL_H

#include <cmath>
#include <cstdint>
#include <vector>

#include "lao_model.h"
#include "lao_siggen.h"
#include "lao_tb.h"

namespace tests {

constexpr double kTwo32 = 4294967296.0;

enum Access { RW, RO, W1C, WO, W1P };

struct Register {
  uint32_t offset;
  const char* name;
  Access access;
  uint32_t reset;
  uint32_t mask;  // implemented bits
  bool check_reset;
};

// GLOBAL, INTAKE AND ACQUISITION PAGES
inline const std::vector<Register>& global_registers() {
  static const std::vector<Register> table = {
      {LAO_ID, "ID", RO, LAO_ID_VALUE, 0xFFFFFFFF, true},
      {LAO_CTRL, "CTRL", W1P, 0, 0x3, true},
      {LAO_TIME_LO, "TIME_LO", RO, 0, 0xFFFFFFFF, true},
      {LAO_TIME_HI, "TIME_HI", RO, 0, 0xFFFFFFFF, true},
      {LAO_TIME_LOAD_LO, "TIME_LOAD_LO", RW, 0, 0xFFFFFFFF, true},
      {LAO_TIME_LOAD_HI, "TIME_LOAD_HI", RW, 0, 0xFFFFFFFF, true},
      {LAO_IRQ_STATUS, "IRQ_STATUS", W1C, 0, 0x1FF, true},
      {LAO_IRQ_ENABLE, "IRQ_ENABLE", RW, 0, 0x1FF, true},
      {LAO_STICKY, "STICKY", W1C, 0, 0xF, true},
      {LAO_DROP_DUMP, "DROP_DUMP", RO, 0, 0xFFFFFFFF, true},
      {LAO_DROP_MEAS, "DROP_MEAS", RO, 0, 0xFFFFFFFF, true},
      {LAO_DROP_SYMBOL, "DROP_SYMBOL", RO, 0, 0xFFFFFFFF, true},
      {LAO_DROP_EVENT, "DROP_EVENT", RO, 0, 0xFFFFFFFF, true},
      {LAO_DROP_ACQ, "DROP_ACQ", RO, 0, 0xFFFFFFFF, true},
      {LAO_MEAS_COUNT, "MEAS_COUNT", RO, 0, 0xFFFFFFFF, true},
      {LAO_LATE_CHANNELS, "LATE_CHANNELS", W1C, 0, 0xFFFFFF, true},
      {LAO_INTAKE_CTRL, "INTAKE_CTRL", RW, 0x000C0300, 0x001F070F, true},
      {LAO_OVERRUN_COUNT, "OVERRUN_COUNT", RO, 0, 0xFFFFFFFF, true},
      {LAO_HIST_SEQ, "HIST_SEQ", RO, 0, 0xFFFFFFFF, true},
      {LAO_DC_EST, "DC_EST", RO, 0, 0xFFFFFFFF, true},
  };
  return table;
}

inline std::vector<Register> intake_bins() {
  std::vector<Register> table;
  for (unsigned bin = 0; bin < 8; ++bin) {
    table.push_back({LAO_HIST_BIN(bin), "HIST_BIN", RO, 0, 0xFFFFFFFF, true});
  }
  return table;
}

inline const std::vector<Register>& acq_registers() {
  static const std::vector<Register> table = {
      {LAO_ACQ_STATUS, "ACQ_STATUS", RO, 0, 0x1F1F01, true},
      {LAO_ACQ_COUNT, "ACQ_COUNT", RO, 0, 0xFFFFFFFF, true},
  };
  return table;
}

// CHANNEL PAGE
// ST_FLAGS lists bit 0 alone because a reserved bit may either read back or read 0.
inline const std::vector<Register>& channel_registers() {
  static const std::vector<Register> table = {
      {LAO_CH_CODE_LEN, "CODE_LEN", RW, 10230, 0x7FFF, true},
      {LAO_CH_SEC_LEN, "SEC_LEN", RW, 0x64046414, 0xFFFFFFFF, true},
      {LAO_CH_SC_RATIO, "SC_RATIO", RW, 0x1800, 0xFFFF, true},
      {LAO_CH_SC_LEVEL, "SC_LEVEL", RW, 0x24, 0x77, true},
      {LAO_CH_SPACING, "SPACING", RW, 0x0040400D, 0xFFFFFF, true},
      {LAO_CH_INTEG, "INTEG", RW, 0x00010101, 0x3FFFF, true},
      {LAO_CH_LOOP(0), "LOOP0", RW, 0x0BB707D5, 0xFFFFFFFF, true},
      {LAO_CH_LOOP(1), "LOOP1", RW, 0x080022C0, 0xFFFFFFFF, true},
      {LAO_CH_LOOP(2), "LOOP2", RW, 0x00000512, 0xFFFFFFFF, true},
      {LAO_CH_LOOP(3), "LOOP3", RW, 0x50058CA3, 0xFF0FFFFF, true},
      {LAO_CH_LOOP(4), "LOOP4", RW, 0x080001B8, 0xFFFFFFFF, true},
      {LAO_CH_LOOP(5), "LOOP5", RW, 0x2400599A, 0xFFFFFFFF, true},
      {LAO_CH_LOOP(6), "LOOP6", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_LOOP(7), "LOOP7", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_REC_EN, "REC_EN", RW, 0, 0xF, true},
      {LAO_CH_PULL_IN, "PULL_IN", RW, 0, 0xFFFF, true},
      {LAO_CH_ST_START_LO, "ST_START_LO", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_ST_START_HI, "ST_START_HI", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_ST_CARR_FREQ, "ST_CARR_FREQ", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_ST_CARR_PHASE, "ST_CARR_PHASE", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_ST_CODE_CHIP, "ST_CODE_CHIP", RW, 0, 0x3FFF, true},
      {LAO_CH_ST_CODE_FRAC, "ST_CODE_FRAC", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_ST_CODE_RATE, "ST_CODE_RATE", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_ST_SEC_PHASE, "ST_SEC_PHASE", RW, 0, 0x7F7F7F7F, true},
      {LAO_CH_ST_FLAGS, "ST_FLAGS", RW, 0, 0x1, true},
      {LAO_CH_ST_SLEW, "ST_SLEW", RW, 0, 0x3FFFFFF, true},
      {LAO_CH_ST_ACQ_SEARCH, "ST_ACQ_SEARCH", RW, 0, 0x37733F03, true},
      {LAO_CH_ST_ACQ_START, "ST_ACQ_START", RW, 0, 0x3FFF, true},
      {LAO_CH_ST_ACQ_BIN, "ST_ACQ_BIN", RW, 0, 0xFFFFFFFF, true},
      {LAO_CH_ST_ACQ_TEST, "ST_ACQ_TEST", RW, 0, 0xFF, true},
      {LAO_CH_CMD, "CMD", WO, 0, 0, true},
      {LAO_CH_STATE, "STATE", RO, 0, 0x7FFFF, true},
      {LAO_CH_LAST_STATUS, "LAST_STATUS", RO, 0, 0xFFFFF, true},
      {LAO_CH_CPL_COUNT, "CPL_COUNT", RO, 0, 0xFFFFFFFF, true},
      {LAO_CH_CN0, "CN0", RO, 0, 0xFFFF, true},
  };
  return table;
}

inline uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (unsigned b = 0; b < 4; ++b) {
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

inline uint64_t strobe_mask64(uint8_t strb) {
  uint64_t mask = 0;
  for (unsigned b = 0; b < 8; ++b) {
    if (strb & (1u << b)) mask |= 0xFFull << (8 * b);
  }
  return mask;
}

// Checks ID and BUILD against the parameters the binary was built with.
inline void check_build(tb::Bench& bench) {
  const uint32_t id = bench.read(LAO_ID);
  bench.check(id == LAO_ID_VALUE, "ID 0x%08x", id);
  const uint32_t build = bench.read(LAO_BUILD);
  bench.check(LAO_BUILD_ENGINES(build) == bench.build.engines &&
                  ((build & LAO_BUILD_ACQ) != 0) == bench.build.acq &&
                  ((build & LAO_BUILD_DATA_TAPS) != 0) == bench.build.data_taps &&
                  ((build & LAO_BUILD_VEVL_TAPS) != 0) == bench.build.vevl_taps &&
                  LAO_BUILD_CHANNELS(build) == bench.build.channels() &&
                  LAO_BUILD_VERSION(build) == 0x0100 && (build & 0x80) == 0,
              "BUILD 0x%08x does not match the build", build);
}

// Resets the block, checks the build and counts samples from the end of reset.
inline void fresh_start(tb::Bench& bench) {
  bench.reset(4);
  bench.run(4);
  check_build(bench);
  bench.samples.sent = 0;
}

inline uint32_t state_word(tb::Bench& bench, unsigned chan) {
  return bench.read(LAO_CH_BASE(chan) + LAO_CH_STATE);
}

// Code rate word that runs the given epochs of the code in the given samples.
inline uint32_t rate_for(uint32_t code_len, unsigned epochs, unsigned samples) {
  return static_cast<uint32_t>((uint64_t(epochs) * code_len << 32) / samples);
}

// Random primary and secondary codes, first word of each, on the first channels.
inline void load_test_codes(tb::Bench& bench, unsigned channels) {
  for (unsigned chan = 0; chan < channels; ++chan) {
    for (unsigned code = 0; code < 4; ++code) {
      bench.axi.post_write(LAO_CODE_ADDR(chan, code, 0), {bench.rng(), bench.rng()}, {}, 1);
      bench.axi.post_write(LAO_SEC_ADDR(chan, code, 0), {bench.rng(), bench.rng()}, {}, 2);
    }
  }
  bench.wait_for([&] { return !bench.axi.busy(); }, 50000, "code loads");
}

// Releases every channel and waits for every outstanding command to complete.
inline void drain_commands(tb::Bench& bench, uint8_t tag, uint64_t limit = 20000) {
  for (unsigned chan = 0; chan < bench.build.channels(); ++chan) {
    bench.command(chan, LAO_OP_RELEASE, tag, tb::Expect::done());
  }
  bench.wait_for([&] { return bench.records.all_complete(); }, limit, "every completion");
  bench.records.check_all_complete();
}

// LOOP GAINS
// Reset bandwidths (10 Hz third-order PLL, 5 Hz carrier-aided DLL, FLL removing 1/32 of the
// frequency error) recomputed for an update of `seconds`, with a window of 2^window_log2 updates.
inline void loop_gains(lao::ChannelSettings& s, double seconds, unsigned window_log2) {
  const double pll_bandwidth = 10.0;
  const double dll_bandwidth = 5.0;
  const double w0 = pll_bandwidth / 0.7845;
  const auto word = [](double value, double scale) {
    return static_cast<uint32_t>(std::lround(value * scale)) & 0xFFFFu;
  };
  const uint32_t k1 = word(2.4 * w0 * seconds, 65536.0);
  const uint32_t k2 = word(1.1 * w0 * w0 * seconds * seconds, 16777216.0);
  const uint32_t k3 = word(std::pow(w0 * seconds, 3.0), kTwo32);
  const double bt = dll_bandwidth * seconds;
  const uint32_t c1 = word(4.0 * bt / (1.0 + 2.0 * bt), 65536.0);
  s.loop[0] = k1 | (k2 << 16);
  s.loop[1] = k3 | (2048u << 16);
  s.loop[2] = c1;
  s.loop[3] = 36003u | (window_log2 << 16) | (80u << 24);
  s.loop[4] = 440u | (2048u << 16);
  s.loop[5] = 22938u | (9216u << 16);
  s.loop[6] = 0;
  s.loop[7] = 0;
}

// CHANNEL START FROM THE SIGNAL
// Settings that start a channel on sample `start` with the true NCO words of the generator,
// offset by a code error (chips, replica late when positive) and a Doppler error (Hz).
inline lao::ChannelSettings start_on_signal(const lao::SignalGenerator& generator,
                                            const uint8_t sec_len[4], uint64_t start,
                                            double sample_rate, double code_error,
                                            double doppler_error) {
  lao::ChannelSettings s;
  s.code_len = generator.code_len();
  for (unsigned k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.start = start;
  s.sec_valid = true;
  s.sync_en = false;
  s.data_en = false;
  s.n_int = 1;
  s.n_ext = 1;
  s.mode = 0;
  const lao::NcoStart truth = generator.nco_start(start);
  s.carr_phase = truth.carr_phase;
  s.carr_freq =
      truth.carr_freq + static_cast<int32_t>(std::lround(doppler_error / sample_rate * kTwo32));
  s.code_rate = truth.code_rate;
  const int64_t span = int64_t(s.code_len) << 32;
  int64_t phase = (int64_t(truth.code_chip) << 32) + truth.code_frac -
                  static_cast<int64_t>(std::llround(code_error * kTwo32));
  int64_t wraps = 0;
  while (phase < 0) {
    phase += span;
    --wraps;
  }
  while (phase >= span) {
    phase -= span;
    ++wraps;
  }
  s.code_chip = static_cast<uint16_t>(phase >> 32);
  s.code_frac = static_cast<uint32_t>(phase);
  for (unsigned k = 0; k < 4; ++k) {
    const int length = s.sec_len[k];
    s.sec_phase[k] =
        static_cast<uint8_t>(((truth.sec_phase[k] + wraps) % length + length) % length);
  }
  return s;
}

// AIDED SEARCH WINDOW
// First chip of a window that starts `lead` chips ahead of the true code phase, and the secondary
// indices of that chip. A start below chip 0 wraps into the previous code period, so every
// secondary index steps back by one.
struct SearchStart {
  uint32_t chip;
  uint8_t sec_phase[4];
};

inline SearchStart search_start(const lao::NcoStart& truth, double lead, uint32_t code_len,
                                const uint8_t sec_len[4]) {
  double first = truth.code_chip + truth.code_frac / kTwo32 - lead;
  int shift = 0;
  if (first < 0) {
    first += code_len;
    shift = -1;
  }
  SearchStart start;
  start.chip = static_cast<uint32_t>(first);
  for (unsigned k = 0; k < 4; ++k) {
    start.sec_phase[k] = static_cast<uint8_t>((truth.sec_phase[k] + shift + sec_len[k]) % sec_len[k]);
  }
  return start;
}

// window of `window` chips with the true phase in its middle
inline SearchStart centred_search(const lao::NcoStart& truth, double window, uint32_t code_len,
                                  const uint8_t sec_len[4]) {
  return search_start(truth, window / 2.0, code_len, sec_len);
}

// Code error of a measured phase against the truth, in chips, wrapped into half a code period.
inline double code_error(const lao::SignalGenerator& generator, uint64_t sample, uint16_t chip,
                         uint32_t frac) {
  const lao::Truth truth = generator.truth(sample);
  const double length = generator.code_len();
  double error = chip + frac / kTwo32 - (truth.chip + truth.chip_fraction);
  if (error > length / 2.0) error -= length;
  if (error < -length / 2.0) error += length;
  return error;
}

// MODEL OUTPUT OF ONE CHANNEL
inline std::vector<lao::Dump> dumps_of(const std::vector<lao::Dump>& all, unsigned chan) {
  std::vector<lao::Dump> out;
  for (const auto& dump : all) {
    if (dump.chan == static_cast<int>(chan)) out.push_back(dump);
  }
  return out;
}

inline std::vector<lao::Meas> meas_of(const std::vector<lao::Meas>& all, unsigned chan) {
  std::vector<lao::Meas> out;
  for (const auto& latch : all) {
    if (latch.chan == static_cast<int>(chan) && latch.running) out.push_back(latch);
  }
  return out;
}

}  // namespace tests

#endif
