#ifndef LAO_TEST_FIELDS_H
#define LAO_TEST_FIELDS_H

#include <cstdint>
#include <string>
#include <vector>

namespace register_fields {

// REGISTER TABLE ROWS
struct Field {
  unsigned high;
  unsigned low;
};

enum class Kind { Stored, ReadOnly };

struct Word {
  uint32_t offset;
  std::string name;
  Kind kind;
  uint32_t reset;
  std::vector<Field> fields;
};

// bits that the fields of a word hold
inline uint32_t field_mask(const std::vector<Field>& fields) {
  uint32_t mask = 0;
  for (const auto& field : fields) {
    const unsigned width = field.high - field.low + 1;
    const uint32_t ones = width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1);
    mask |= ones << field.low;
  }
  return mask;
}

}  // namespace register_fields

#endif
