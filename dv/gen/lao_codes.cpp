#include "lao_codes.h"

#include <stdexcept>

namespace lao {

uint64_t splitmix64(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

ChipVector make_code(uint64_t seed, uint32_t length) {
  if (length == 0) throw std::invalid_argument("code length 0");

  // xorshift64, seeded through splitmix so that nearby seeds give unrelated codes
  uint64_t mix = seed;
  uint64_t state = splitmix64(mix);
  if (state == 0) state = 1;

  ChipVector chips(length);
  uint64_t word = 0;
  for (uint32_t n = 0; n < length; ++n) {
    if (n % 64 == 0) {
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      word = state;
    }
    chips[n] = (word >> (n % 64)) & 1u;
  }
  return chips;
}

ChannelCodes make_channel_codes(uint64_t seed, uint32_t code_len, const uint8_t sec_len[NUM_CODES]) {
  if (code_len < 1 || code_len > MAX_CODE_LEN) throw std::invalid_argument("code length");

  ChannelCodes codes;
  uint64_t mix = seed ^ 0x4C414F45ull;
  for (int k = 0; k < NUM_CODES; ++k) {
    if (sec_len[k] < 1 || sec_len[k] > MAX_SEC_LEN) throw std::invalid_argument("secondary length");
    codes.primary[k] = make_code(splitmix64(mix), code_len);
    codes.secondary[k] = make_code(splitmix64(mix), sec_len[k]);
  }
  return codes;
}

std::vector<uint64_t> pack_words(const ChipVector& chips) {
  std::vector<uint64_t> words((chips.size() + 63) / 64, 0);
  for (size_t n = 0; n < chips.size(); ++n) {
    if (chips[n]) words[n / 64] |= uint64_t(1) << (n % 64);
  }
  return words;
}

std::vector<CodeBeat> primary_beats(int chan, int code, const ChipVector& chips) {
  std::vector<CodeBeat> beats;
  std::vector<uint64_t> words = pack_words(chips);
  for (size_t w = 0; w < words.size(); ++w) {
    beats.push_back({primary_address(chan, code, int(w)), words[w]});
  }
  return beats;
}

std::vector<CodeBeat> secondary_beats(int chan, int code, const ChipVector& chips) {
  std::vector<CodeBeat> beats;
  std::vector<uint64_t> words = pack_words(chips);
  for (size_t h = 0; h < words.size(); ++h) {
    beats.push_back({secondary_address(chan, code, int(h)), words[h]});
  }
  return beats;
}

std::vector<CodeBeat> channel_beats(int chan, const ChannelCodes& codes) {
  std::vector<CodeBeat> beats;
  for (int k = 0; k < NUM_CODES; ++k) {
    std::vector<CodeBeat> part = primary_beats(chan, k, codes.primary[k]);
    beats.insert(beats.end(), part.begin(), part.end());
  }
  for (int k = 0; k < NUM_CODES; ++k) {
    std::vector<CodeBeat> part = secondary_beats(chan, k, codes.secondary[k]);
    beats.insert(beats.end(), part.begin(), part.end());
  }
  return beats;
}

std::vector<std::vector<CodeBeat>> split_bursts(const std::vector<CodeBeat>& beats, int max_beats) {
  std::vector<std::vector<CodeBeat>> bursts;
  for (const CodeBeat& beat : beats) {
    bool start_new = bursts.empty();
    if (!start_new) {
      const std::vector<CodeBeat>& last = bursts.back();
      bool consecutive = beat.address == last.back().address + 8;
      bool same_page = (beat.address >> 11) == (last.front().address >> 11);
      start_new = !consecutive || !same_page || int(last.size()) >= max_beats;
    }
    if (start_new) bursts.emplace_back();
    bursts.back().push_back(beat);
  }
  return bursts;
}

}  // namespace lao
