#include <string>
#include <vector>

#include "lao_ifm_test_util.h"

namespace itb {

namespace {

// FIELD TABLE
// Typed from the register table of the front end's interface specification.
struct Field {
  unsigned high;
  unsigned low;
};

struct Word {
  uint32_t addr;
  std::string name;
  bool stored;  // RW, otherwise RO
  uint32_t reset;
  std::vector<Field> fields;
};

uint32_t field_mask(const std::vector<Field>& fields) {
  uint32_t mask = 0;
  for (const auto& field : fields) {
    const unsigned width = field.high - field.low + 1;
    const uint32_t ones = width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1);
    mask |= ones << field.low;
  }
  return mask;
}

// CTRL and STAGE_CMD are left out because their writes tag samples with an apply or a stage command.
// IRQ_STATUS, STICKY and OVERRUN_COUNT are written only with all ones and zeros, which clear them.
std::vector<Word> words(int num_notch, int lookahead) {
  std::vector<Word> table = {
      {0x000, "ID", false, 0x4C49464D, {{31, 0}}},
      {0x004, "BUILD", false, uint32_t(num_notch) | (uint32_t(lookahead) << 8) | (0x0100u << 16),
       {{2, 0}, {15, 8}, {31, 16}}},
      {0x00C, "STATUS", false, 0, {{0, 0}, {1, 1}, {2, 2}, {11, 8}, {15, 12}}},
      {0x010, "IRQ_STATUS", false, 0, {{6, 0}}},
      {0x014, "IRQ_ENABLE", true, 0, {{6, 0}}},
      {0x018, "STICKY", false, 0, {{3, 0}}},
      {0x01C, "OVERRUN_COUNT", false, 0, {{31, 0}}},
      {0x040, "NOTCH_CFG", true, 0x00040F06u + (uint32_t(num_notch) << 24),
       {{3, 0}, {12, 8}, {19, 16}, {26, 24}}},
      {0x044, "NOTCH_THR", true, 0x8000C000, {{15, 0}, {31, 16}}},
      {0x048, "NOTCH_COUNT", true, 0x10000400, {{15, 0}, {31, 16}}},
      {0x04C, "SEED_RE", true, 0, {{19, 0}}},
      {0x050, "SEED_IM", true, 0, {{19, 0}}},
      {0x060, "BLANK_CFG", true, 0x000500C1, {{0, 0}, {1, 1}, {8, 4}, {19, 12}}},
      {0x064, "BLANK_THR", true, 0x00001000, {{15, 0}}},
      {0x068, "BLANK_WIN", true, 0x00700070, {{6, 0}, {27, 16}}},
      {0x06C, "DUTY_CFG", true, 0x00400010, {{4, 0}, {24, 8}}},
      {0x080, "OUT_GAIN", true, 0x00000D80, {{7, 0}, {12, 8}}},
      {0x084, "STAT_CFG", true, 0x00000010, {{4, 0}}},
      {0x100, "SNAP_SEQ", false, 0, {{31, 0}}},
      {0x104, "SNAP_IN_POWER", false, 0, {{31, 0}}},
      {0x108, "SNAP_OUT_POWER", false, 0, {{31, 0}}},
      {0x10C, "SNAP_CLIP", false, 0, {{31, 0}}},
      {0x110, "SNAP_HITS", false, 0, {{31, 0}}},
      {0x114, "SNAP_PULSES", false, 0, {{31, 0}}},
      {0x118, "SNAP_BLANKED", false, 0, {{31, 0}}},
      {0x11C, "SNAP_DUTY", false, 0, {{31, 0}}},
  };
  for (int k = 0; k < num_notch; ++k) {
    const std::string stage = std::to_string(k);
    table.push_back({0x120u + 4u * uint32_t(k), "SNAP_SAT" + stage, false, 0, {{31, 0}}});
    table.push_back({0x200u + 0x10u * uint32_t(k), "STAGE_Z_RE" + stage, false, 0, {{31, 0}}});
    table.push_back({0x204u + 0x10u * uint32_t(k), "STAGE_Z_IM" + stage, false, 0, {{31, 0}}});
    table.push_back(
        {0x208u + 0x10u * uint32_t(k), "STAGE_STATUS" + stage, false, 0, {{0, 0}, {1, 1}, {31, 16}}});
  }
  return table;
}

class RegisterWalk {
 public:
  explicit RegisterWalk(Bench& bench) : bench_(bench) {}

  unsigned mismatches = 0;

  void expect(const Word& word, const char* step, uint32_t expected, const uint32_t* written) {
    uint8_t resp = 0;
    const uint32_t value = bench_.read(word.addr, &resp);
    const bool good = resp == RESP_OKAY && value == expected;
    if (!good) ++mismatches;
    if (written) {
      bench_.check(good, "%s 0x%03x %s: wrote 0x%08x, read 0x%08x resp %u, expected 0x%08x",
                   word.name.c_str(), word.addr, step, *written, value, resp, expected);
    } else {
      bench_.check(good, "%s 0x%03x %s: read 0x%08x resp %u, expected 0x%08x", word.name.c_str(),
                   word.addr, step, value, resp, expected);
    }
  }

  void write(const Word& word, uint32_t data, uint8_t strb = 0xF) {
    const uint8_t resp = bench_.write(word.addr, data, strb);
    bench_.check(resp == RESP_OKAY, "%s 0x%03x: write of 0x%08x strobe 0x%x answered %u",
                 word.name.c_str(), word.addr, data, strb, resp);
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
    if (word.stored) {
      walk.walk(word);
    } else {
      for (uint32_t data : {0xFFFFFFFFu, 0u}) walk.write_expect(word, data, word.reset, "read-only");
    }
  }
  for (const auto& word : table) {
    if (word.stored) walk.keep_fields(word);
  }

  // every stored word with a value of its own, read back after all were written
  for (const auto& word : table) {
    if (word.stored) walk.write(word, 0xC3000000u ^ (word.addr << 8) ^ 0x3C3Cu);
  }
  for (const auto& word : table) {
    const uint32_t data = 0xC3000000u ^ (word.addr << 8) ^ 0x3C3Cu;
    if (word.stored) {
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
