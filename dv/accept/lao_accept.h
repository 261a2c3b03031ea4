#ifndef LAO_ACCEPT_H
#define LAO_ACCEPT_H

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "lao_siggen.h"
#include "lao_test_model.h"

namespace accept {

using tests::kTwo32;

inline bool full_length() { return tb::plusarg("length", "short") == "full"; }

// Line-buffered output, so that a run of several hours can be followed in its log. Must be called
// before the first line is printed.
inline void line_buffered() { std::setvbuf(stdout, nullptr, _IOLBF, 0); }

inline uint64_t by_length(uint64_t short_value, uint64_t full_value) {
  return full_length() ? full_value : short_value;
}

// CHANNEL SETTINGS AND MODEL OUTPUT
using tests::code_error;
using tests::loop_gains;
using tests::start_on_signal;
using tests::dumps_of;
using tests::meas_of;

// Checks what every finished scenario must show at the ports.
inline void check_clean(tb::Bench& bench) {
  bench.check(bench.read(LAO_OVERRUN_COUNT) == 0, "overruns: %u", bench.read(LAO_OVERRUN_COUNT));
  bench.check((bench.read(LAO_STICKY) & LAO_STICKY_OVERRUN) == 0, "overrun sticky flag set");
  bench.check(bench.read(LAO_DROP_DUMP) == 0 && bench.read(LAO_DROP_MEAS) == 0 &&
                  bench.read(LAO_DROP_EVENT) == 0,
              "records dropped with the stream always ready");
  bench.check(bench.read(LAO_LATE_CHANNELS) == 0, "late updates on channels 0x%06x",
              bench.read(LAO_LATE_CHANNELS));
}

}  // namespace accept

#endif
