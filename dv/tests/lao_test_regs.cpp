#include <cstdint>
#include <set>
#include <string>
#include <vector>

#include "lao_test_fields.h"
#include "lao_test_util.h"

using tb::Bench;

namespace {

using register_fields::field_mask;
using register_fields::Kind;
using register_fields::Word;

// FIELD TABLES
// Typed from the register tables of the interface specification and of the loop processor note,
// apart from the register header, so that a mask that is wrong in the design is not copied here.
constexpr uint32_t kChannelBase = 0x1000;
constexpr uint32_t kChannelStride = 0x100;
constexpr uint32_t kBuildOffset = 0x004;
constexpr uint32_t kIdValue = 0x4C414F45;

// CMD (0x80) is left out because every write to it queues a command. The command tests cover it.
const std::vector<Word>& channel_words() {
  static const std::vector<Word> table = {
      {0x00, "CODE_LEN", Kind::Stored, 10230, {{14, 0}}},
      {0x04, "SEC_LEN", Kind::Stored, 0x64046414, {{7, 0}, {15, 8}, {23, 16}, {31, 24}}},
      {0x08, "SC_RATIO", Kind::Stored, 0x1800, {{15, 0}}},
      {0x0C, "SC_LEVEL", Kind::Stored, 0x24, {{2, 0}, {6, 4}}},
      {0x10, "SPACING", Kind::Stored, 0x0040400D, {{7, 0}, {15, 8}, {23, 16}}},
      {0x14, "INTEG", Kind::Stored, 0x00010101, {{7, 0}, {15, 8}, {16, 16}, {17, 17}}},
      {0x18, "LOOP0", Kind::Stored, 0x0BB707D5, {{15, 0}, {31, 16}}},
      {0x1C, "LOOP1", Kind::Stored, 0x080022C0, {{15, 0}, {31, 16}}},
      {0x20, "LOOP2", Kind::Stored, 0x00000512, {{15, 0}, {31, 16}}},
      {0x24, "LOOP3", Kind::Stored, 0x50058CA3, {{15, 0}, {19, 16}, {31, 24}}},
      {0x28, "LOOP4", Kind::Stored, 0x080001B8, {{15, 0}, {31, 16}}},
      {0x2C, "LOOP5", Kind::Stored, 0x2400599A, {{15, 0}, {31, 16}}},
      {0x30, "LOOP6", Kind::Stored, 0, {{31, 0}}},  // reserved, read as written
      {0x34, "LOOP7", Kind::Stored, 0, {{31, 0}}},
      {0x38, "REC_EN", Kind::Stored, 0, {{0, 0}, {1, 1}, {2, 2}, {3, 3}}},
      {0x3C, "PULL_IN", Kind::Stored, 0, {{15, 0}}},
      {0x40, "ST_START_LO", Kind::Stored, 0, {{31, 0}}},
      {0x44, "ST_START_HI", Kind::Stored, 0, {{31, 0}}},
      {0x48, "ST_CARR_FREQ", Kind::Stored, 0, {{31, 0}}},
      {0x4C, "ST_CARR_PHASE", Kind::Stored, 0, {{31, 0}}},
      {0x50, "ST_CODE_CHIP", Kind::Stored, 0, {{13, 0}}},
      {0x54, "ST_CODE_FRAC", Kind::Stored, 0, {{31, 0}}},
      {0x58, "ST_CODE_RATE", Kind::Stored, 0, {{31, 0}}},
      {0x5C, "ST_SEC_PHASE", Kind::Stored, 0, {{6, 0}, {14, 8}, {22, 16}, {30, 24}}},
      // reserved bits 31:1 are kept so that a command can be rejected for them
      {0x60, "ST_FLAGS", Kind::Stored, 0, {{0, 0}, {31, 1}}},
      {0x64, "ST_SLEW", Kind::Stored, 0, {{25, 0}}},
      {0x68,
       "ST_ACQ_SEARCH",
       Kind::Stored,
       0,
       {{1, 0}, {13, 8}, {17, 16}, {22, 20}, {25, 24}, {26, 26}, {29, 28}}},
      {0x6C, "ST_ACQ_START", Kind::Stored, 0, {{13, 0}}},
      {0x70, "ST_ACQ_BIN", Kind::Stored, 0, {{31, 0}}},
      {0x74, "ST_ACQ_TEST", Kind::Stored, 0, {{7, 0}}},
      {0x90, "STATE", Kind::ReadOnly, 0, {{18, 0}}},
      {0x94, "LAST_STATUS", Kind::ReadOnly, 0, {{19, 0}}},
      {0x98, "CPL_COUNT", Kind::ReadOnly, 0, {{31, 0}}},
      {0x9C, "CN0", Kind::ReadOnly, 0, {{15, 0}}},
  };
  return table;
}

// Global words that hold still without samples, strobes or commands. CTRL is left out because its
// bits strobe a measurement and a time load, and TIME_LO and TIME_HI because the receiver time may
// run on its own.
const std::vector<Word>& global_words() {
  static const std::vector<Word> table = {
      {0x000, "ID", Kind::ReadOnly, kIdValue, {{31, 0}}},
      {0x018, "TIME_LOAD_LO", Kind::Stored, 0, {{31, 0}}},
      {0x01C, "TIME_LOAD_HI", Kind::Stored, 0, {{31, 0}}},
      {0x020, "IRQ_STATUS", Kind::ReadOnly, 0, {{8, 0}}},
      {0x024, "IRQ_ENABLE", Kind::Stored, 0, {{8, 0}}},
      {0x028, "STICKY", Kind::ReadOnly, 0, {{3, 0}}},
      {0x030, "DROP_DUMP", Kind::ReadOnly, 0, {{31, 0}}},
      {0x034, "DROP_MEAS", Kind::ReadOnly, 0, {{31, 0}}},
      {0x038, "DROP_SYMBOL", Kind::ReadOnly, 0, {{31, 0}}},
      {0x03C, "DROP_EVENT", Kind::ReadOnly, 0, {{31, 0}}},
      {0x040, "DROP_ACQ", Kind::ReadOnly, 0, {{31, 0}}},
      {0x044, "MEAS_COUNT", Kind::ReadOnly, 0, {{31, 0}}},
      {0x048, "LATE_CHANNELS", Kind::ReadOnly, 0, {{23, 0}}},
      {0x100, "INTAKE_CTRL", Kind::Stored, 0x000C0300, {{3, 0}, {10, 8}, {20, 16}}},
      {0x104, "OVERRUN_COUNT", Kind::ReadOnly, 0, {{31, 0}}},
      {0x108, "HIST_SEQ", Kind::ReadOnly, 0, {{31, 0}}},
      {0x10C, "DC_EST", Kind::ReadOnly, 0, {{15, 0}, {31, 16}}},
      {0x110, "HIST_BIN0", Kind::ReadOnly, 0, {{31, 0}}},
      {0x114, "HIST_BIN1", Kind::ReadOnly, 0, {{31, 0}}},
      {0x118, "HIST_BIN2", Kind::ReadOnly, 0, {{31, 0}}},
      {0x11C, "HIST_BIN3", Kind::ReadOnly, 0, {{31, 0}}},
      {0x120, "HIST_BIN4", Kind::ReadOnly, 0, {{31, 0}}},
      {0x124, "HIST_BIN5", Kind::ReadOnly, 0, {{31, 0}}},
      {0x128, "HIST_BIN6", Kind::ReadOnly, 0, {{31, 0}}},
      {0x12C, "HIST_BIN7", Kind::ReadOnly, 0, {{31, 0}}},
  };
  return table;
}

const std::vector<Word>& acq_words() {
  static const std::vector<Word> table = {
      {0x200, "ACQ_STATUS", Kind::ReadOnly, 0, {{0, 0}, {20, 16}}},
      {0x204, "ACQ_COUNT", Kind::ReadOnly, 0, {{31, 0}}},
  };
  return table;
}

// BUILD as the specification lays it out, from the parameters the harness was built with
uint32_t build_word(const tb::BuildInfo& build) {
  return (build.engines & 0xF) | (build.acq ? 1u << 4 : 0) | (build.data_taps ? 1u << 5 : 0) |
         (build.vevl_taps ? 1u << 6 : 0) | ((build.channels() & 0xFF) << 8) | (0x0100u << 16);
}

struct Target {
  uint32_t addr;
  std::string name;
  const Word* word;
};

class RegisterWalk {
 public:
  explicit RegisterWalk(Bench& bench) : bench_(bench) {}

  unsigned mismatches = 0;

  void expect(const Target& target, uint32_t written, uint32_t expected, const char* step) {
    uint32_t value = 0;
    const uint8_t resp = bench_.read(target.addr, value);
    const bool good = resp == 0 && value == expected;
    if (!good) ++mismatches;
    bench_.check(good, "%s 0x%04x %s: wrote 0x%08x, read 0x%08x resp %u, expected 0x%08x",
                 target.name.c_str(), target.addr, step, written, value, resp, expected);
  }

  void expect_unwritten(const Target& target, uint32_t expected, const char* step) {
    uint32_t value = 0;
    const uint8_t resp = bench_.read(target.addr, value);
    const bool good = resp == 0 && value == expected;
    if (!good) ++mismatches;
    bench_.check(good, "%s 0x%04x %s: read 0x%08x resp %u, expected 0x%08x", target.name.c_str(),
                 target.addr, step, value, resp, expected);
  }

  void write(const Target& target, uint32_t data, uint8_t strb = 0xF) {
    const uint8_t resp = bench_.write(target.addr, data, strb);
    bench_.check(resp == 0, "%s 0x%04x: write of 0x%08x strobe 0x%x answered %u",
                 target.name.c_str(), target.addr, data, strb, resp);
  }

  // all ones, all zeros, then each bit alone and each bit cleared alone
  void walk(const Target& target) {
    const uint32_t mask = field_mask(target.word->fields);
    write(target, 0xFFFFFFFF);
    expect(target, 0xFFFFFFFF, mask, "all ones");
    write(target, 0);
    expect(target, 0, 0, "all zeros");
    for (unsigned bit = 0; bit < 32; ++bit) {
      const uint32_t one = 1u << bit;
      write(target, one);
      expect(target, one, one & mask, "single bit");
      write(target, ~one);
      expect(target, ~one, ~one & mask, "single bit clear");
    }
  }

  // Reserved bits written along with unchanged fields, then one byte lane at a time, leave the
  // fields as the table says.
  void keep_fields(const Target& target) {
    const uint32_t mask = field_mask(target.word->fields);
    const uint32_t pattern = static_cast<uint32_t>(bench_.rng()) & mask;
    write(target, pattern);
    expect(target, pattern, pattern, "field pattern");
    write(target, pattern | ~mask);
    expect(target, pattern | ~mask, pattern, "reserved bits with the fields");

    uint32_t held = pattern;
    for (unsigned lane = 0; lane < 4; ++lane) {
      const uint8_t strb = static_cast<uint8_t>(1u << lane);
      const uint32_t lanes = 0xFFu << (8 * lane);
      const uint32_t data = ~held;
      write(target, data, strb);
      held = ((held & ~lanes) | (data & lanes)) & mask;
      const std::string step = "strobe lane " + std::to_string(lane);
      expect(target, data, held, step.c_str());
    }
  }

  // A read-only word keeps its reset value through writes of all ones and all zeros.
  void hold(const Target& target) {
    for (uint32_t data : {0xFFFFFFFFu, 0u}) {
      bench_.write(target.addr, data);
      expect(target, data, target.word->reset, "read-only");
    }
  }

 private:
  Bench& bench_;
};

}  // namespace

LAO_TEST(top_regs_reserved, "top-regs-reserved") {
  tests::fresh_start(bench);

  // CHANNELS FROM BUILD
  const uint32_t build = bench.read(kBuildOffset);
  const uint32_t expected_build = build_word(bench.build);
  bench.check(build == expected_build, "BUILD 0x%08x, expected 0x%08x", build, expected_build);
  const unsigned channels = (build >> 8) & 0xFF;
  if (channels == 0) bench.fatal("BUILD 0x%08x gives no channel", build);

  std::set<unsigned> covered = {0, channels / 2, channels - 1};
  auto channel_target = [&](unsigned chan, const Word& word) {
    return Target{kChannelBase + kChannelStride * chan + word.offset,
                  "ch" + std::to_string(chan) + " " + word.name, &word};
  };

  std::vector<Target> globals;
  for (const auto& word : global_words()) globals.push_back({word.offset, word.name, &word});
  if (bench.build.acq) {
    for (const auto& word : acq_words()) globals.push_back({word.offset, word.name, &word});
  }
  std::vector<Target> channel_targets;
  for (unsigned chan : covered) {
    for (const auto& word : channel_words()) channel_targets.push_back(channel_target(chan, word));
  }

  RegisterWalk walk(bench);

  // RESET VALUES
  for (const auto* list : {&globals, &channel_targets}) {
    for (const auto& target : *list) walk.expect_unwritten(target, target.word->reset, "reset value");
  }
  for (unsigned chan : covered) {
    const Target cmd{kChannelBase + kChannelStride * chan + 0x80, "ch" + std::to_string(chan) + " CMD",
                     nullptr};
    walk.expect_unwritten(cmd, 0, "write-only");
  }

  // BIT WALK
  for (const auto* list : {&globals, &channel_targets}) {
    for (const auto& target : *list) {
      if (target.word->kind == Kind::Stored) {
        walk.walk(target);
      } else {
        walk.hold(target);
      }
    }
  }

  // RESERVED BITS AND BYTE LANES
  for (const auto* list : {&globals, &channel_targets}) {
    for (const auto& target : *list) {
      if (target.word->kind == Kind::Stored) walk.keep_fields(target);
    }
  }

  // Every stored word of the covered channels gets its own value, and every other channel must
  // still read its reset values, so that no write has landed on another word or page.
  auto marker = [](unsigned chan, uint32_t offset) {
    return 0xA5000000u ^ (chan << 16) ^ (offset << 4) ^ 0x5A5Au;
  };
  for (const auto& target : channel_targets) {
    if (target.word->kind != Kind::Stored) continue;
    const unsigned chan = (target.addr - kChannelBase) / kChannelStride;
    walk.write(target, marker(chan, target.word->offset));
  }
  for (unsigned chan = 0; chan < channels; ++chan) {
    for (const auto& word : channel_words()) {
      const Target target = channel_target(chan, word);
      const uint32_t mask = field_mask(word.fields);
      if (covered.count(chan) && word.kind == Kind::Stored) {
        const uint32_t data = marker(chan, word.offset);
        walk.expect(target, data, data & mask, "own value");
      } else {
        walk.expect_unwritten(target, word.reset, "untouched");
      }
    }
  }

  // no record, completion or interrupt from the writes
  bench.run(200);
  bench.records.check_all_complete();
  bench.check(!bench.dut->irq, "irq high after register writes");
  bench.note("%u register mismatches", walk.mismatches);
}
