#ifndef LAO_CODES_H
#define LAO_CODES_H

#include <array>
#include <cstdint>
#include <vector>

namespace lao {

// One chip per byte, 0 or 1. Chip bit b stands for the value 1 - 2b.
using ChipVector = std::vector<uint8_t>;

constexpr int NUM_CODES = 4;
constexpr uint32_t MAX_CODE_LEN = 16384;
constexpr uint32_t MAX_SEC_LEN = 128;

constexpr int CODE_AI_INDEX = 0;
constexpr int CODE_AQ_INDEX = 1;
constexpr int CODE_BI_INDEX = 2;
constexpr int CODE_BQ_INDEX = 3;

struct ChannelCodes {
  std::array<ChipVector, NUM_CODES> primary;    // 0 E5a-I, 1 E5a-Q, 2 E5b-I, 3 E5b-Q
  std::array<ChipVector, NUM_CODES> secondary;
};

// One AXI4 write beat of code memory
struct CodeBeat {
  uint32_t address;
  uint64_t data;
};

uint64_t splitmix64(uint64_t& state);

ChipVector make_code(uint64_t seed, uint32_t length);

ChannelCodes make_channel_codes(uint64_t seed, uint32_t code_len, const uint8_t sec_len[NUM_CODES]);

inline int chip_value(uint8_t bit) { return bit ? -1 : 1; }

// AXI4 CODE MEMORY MAP
constexpr uint32_t primary_address(int chan, int code, int word) {
  return 0x00000u + 0x2000u * chan + 0x800u * code + 8u * word;
}

constexpr uint32_t secondary_address(int chan, int code, int half) {
  return 0x40000u + 0x40u * chan + 0x10u * code + 8u * half;
}

// Chip n goes to bit n % 64 of word n / 64; chips past the end are 0.
std::vector<uint64_t> pack_words(const ChipVector& chips);

std::vector<CodeBeat> primary_beats(int chan, int code, const ChipVector& chips);
std::vector<CodeBeat> secondary_beats(int chan, int code, const ChipVector& chips);
std::vector<CodeBeat> channel_beats(int chan, const ChannelCodes& codes);

// Bursts of consecutive beats that stay inside one 2 KiB page, at most max_beats long
std::vector<std::vector<CodeBeat>> split_bursts(const std::vector<CodeBeat>& beats,
                                                int max_beats = 256);

}  // namespace lao

#endif
