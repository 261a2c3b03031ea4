#include <string>
#include <vector>

#include "lao_ifm_test_util.h"
#include "lao_test_fields.h"

namespace itb {

namespace {

using register_fields::field_mask;
using register_fields::Kind;
using register_fields::Word;

// FIELD TABLE
// Typed from the register table of the front end's interface specification.
// CTRL and STAGE_CMD are left out because their writes tag samples with an apply or a stage command.
// IRQ_STATUS, STICKY and OVERRUN_COUNT are written only with all ones and zeros, which clear them.
std::vector<Word> words(int num_notch, int lookahead) {
  std::vector<Word> table = {
      {0x000, "ID", Kind::ReadOnly, 0x4C49464D, {{31, 0}}},
      {0x004, "BUILD", Kind::ReadOnly, uint32_t(num_notch) | (uint32_t(lookahead) << 8) | (0x0100u << 16),
       {{2, 0}, {15, 8}, {31, 16}}},
      {0x00C, "STATUS", Kind::ReadOnly, 0, {{0, 0}, {1, 1}, {2, 2}, {11, 8}, {15, 12}}},
      {0x010, "IRQ_STATUS", Kind::ReadOnly, 0, {{6, 0}}},
      {0x014, "IRQ_ENABLE", Kind::Stored, 0, {{6, 0}}},
      {0x018, "STICKY", Kind::ReadOnly, 0, {{3, 0}}},
      {0x01C, "OVERRUN_COUNT", Kind::ReadOnly, 0, {{31, 0}}},
      {0x040, "NOTCH_CFG", Kind::Stored, 0x00040F06u + (uint32_t(num_notch) << 24),
       {{3, 0}, {12, 8}, {19, 16}, {26, 24}}},
      {0x044, "NOTCH_THR", Kind::Stored, 0x8000C000, {{15, 0}, {31, 16}}},
      {0x048, "NOTCH_COUNT", Kind::Stored, 0x10000400, {{15, 0}, {31, 16}}},
      {0x04C, "SEED_RE", Kind::Stored, 0, {{19, 0}}},
      {0x050, "SEED_IM", Kind::Stored, 0, {{19, 0}}},
      {0x060, "BLANK_CFG", Kind::Stored, 0x000500C1, {{0, 0}, {1, 1}, {8, 4}, {19, 12}}},
      {0x064, "BLANK_THR", Kind::Stored, 0x00001000, {{15, 0}}},
      {0x068, "BLANK_WIN", Kind::Stored, 0x00700070, {{6, 0}, {27, 16}}},
      {0x06C, "DUTY_CFG", Kind::Stored, 0x00400010, {{4, 0}, {24, 8}}},
      {0x080, "OUT_GAIN", Kind::Stored, 0x00000D80, {{7, 0}, {12, 8}}},
      {0x084, "STAT_CFG", Kind::Stored, 0x00000010, {{4, 0}}},
      {0x100, "SNAP_SEQ", Kind::ReadOnly, 0, {{31, 0}}},
      {0x104, "SNAP_IN_POWER", Kind::ReadOnly, 0, {{31, 0}}},
      {0x108, "SNAP_OUT_POWER", Kind::ReadOnly, 0, {{31, 0}}},
      {0x10C, "SNAP_CLIP", Kind::ReadOnly, 0, {{31, 0}}},
      {0x110, "SNAP_HITS", Kind::ReadOnly, 0, {{31, 0}}},
      {0x114, "SNAP_PULSES", Kind::ReadOnly, 0, {{31, 0}}},
      {0x118, "SNAP_BLANKED", Kind::ReadOnly, 0, {{31, 0}}},
      {0x11C, "SNAP_DUTY", Kind::ReadOnly, 0, {{31, 0}}},
  };
  for (int k = 0; k < num_notch; ++k) {
    const std::string stage = std::to_string(k);
    table.push_back({0x120u + 4u * uint32_t(k), "SNAP_SAT" + stage, Kind::ReadOnly, 0, {{31, 0}}});
    table.push_back({0x200u + 0x10u * uint32_t(k), "STAGE_Z_RE" + stage, Kind::ReadOnly, 0, {{31, 0}}});
    table.push_back({0x204u + 0x10u * uint32_t(k), "STAGE_Z_IM" + stage, Kind::ReadOnly, 0, {{31, 0}}});
    table.push_back(
        {0x208u + 0x10u * uint32_t(k), "STAGE_STATUS" + stage, Kind::ReadOnly, 0, {{0, 0}, {1, 1}, {31, 16}}});
  }
  return table;
}

class RegisterWalk {
 public:
  explicit RegisterWalk(Bench& bench) : bench_(bench) {}

  unsigned mismatches = 0;

  void expect(const Word& word, const char* step, uint32_t expected, const uint32_t* written) {
    uint8_t resp = 0;
    const uint32_t value = bench_.read(word.offset, &resp);
    const bool good = resp == RESP_OKAY && value == expected;
    if (!good) ++mismatches;
    if (written) {
      bench_.check(good, "%s 0x%03x %s: wrote 0x%08x, read 0x%08x resp %u, expected 0x%08x",
                   word.name.c_str(), word.offset, step, *written, value, resp, expected);
    } else {
      bench_.check(good, "%s 0x%03x %s: read 0x%08x resp %u, expected 0x%08x", word.name.c_str(),
                   word.offset, step, value, resp, expected);
    }
  }

  void write(const Word& word, uint32_t data, uint8_t strb = 0xF) {
    const uint8_t resp = bench_.write(word.offset, data, strb);
    bench_.check(resp == RESP_OKAY, "%s 0x%03x: write of 0x%08x strobe 0x%x answered %u",
                 word.name.c_str(), word.offset, data, strb, resp);
  }

  void write_expect(const Word& word, uint32_t data, uint32_t expected, const char* step,
                    uint8_t strb = 0xF) {
    write(word, data, strb);
    expect(word, step, expected, &data);
  }

  // all ones, all zeros, then each bit alone and each bit cleared alone
  void walk(const Word& word) {
    const uint32_t mask = field_mask(word.fields);
    write_expect(word, 0xFFFFFFFF, mask, "all ones");
    write_expect(word, 0, 0, "all zeros");
    for (unsigned bit = 0; bit < 32; ++bit) {
      const uint32_t one = 1u << bit;
      write_expect(word, one, one & mask, "single bit");
      write_expect(word, ~one, ~one & mask, "single bit clear");
    }
  }

  // Reserved bits written along with unchanged fields, then one byte lane at a time.
  void keep_fields(const Word& word) {
    const uint32_t mask = field_mask(word.fields);
    const uint32_t pattern = uint32_t(bench_.rng()) & mask;
    write_expect(word, pattern, pattern, "field pattern");
    write_expect(word, pattern | ~mask, pattern, "reserved bits with the fields");
    uint32_t held = pattern;
    for (unsigned lane = 0; lane < 4; ++lane) {
      const uint32_t lanes = 0xFFu << (8 * lane);
      const uint32_t data = ~held;
      held = ((held & ~lanes) | (data & lanes)) & mask;
      write_expect(word, data, held, "one byte lane", uint8_t(1u << lane));
    }
  }

 private:
  Bench& bench_;
};

}  // namespace

// RESERVED AND WRITABLE BITS
IFM_TEST(test_regs_reserved, "ifm-top-regs-reserved") {
  bench.reset(4);
  const std::vector<Word> table = words(bench.num_notch, bench.lookahead);
  RegisterWalk walk(bench);

  for (const auto& word : table) walk.expect(word, "reset value", word.reset, nullptr);

  for (const auto& word : table) {
    if (word.kind == Kind::Stored) {
      walk.walk(word);
    } else {
      for (uint32_t data : {0xFFFFFFFFu, 0u}) walk.write_expect(word, data, word.reset, "read-only");
    }
  }
  for (const auto& word : table) {
    if (word.kind == Kind::Stored) walk.keep_fields(word);
  }

  // every stored word with a value of its own, read back after all were written
  for (const auto& word : table) {
    if (word.kind == Kind::Stored) walk.write(word, 0xC3000000u ^ (word.offset << 8) ^ 0x3C3Cu);
  }
  for (const auto& word : table) {
    const uint32_t data = 0xC3000000u ^ (word.offset << 8) ^ 0x3C3Cu;
    if (word.kind == Kind::Stored) {
      walk.expect(word, "own value", data & field_mask(word.fields), &data);
    } else {
      walk.expect(word, "untouched", word.reset, nullptr);
    }
  }

  bench.run(50);
  bench.check(!bench.dut->irq, "irq high after register writes");
  bench.note("%u register mismatches", walk.mismatches);
}

}  // namespace itb
