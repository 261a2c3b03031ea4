#ifndef LAO_LOOP_MODEL_H
#define LAO_LOOP_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

#include "lao_model.h"

namespace lao {

namespace loop {

int64_t sat40(int64_t value);
int64_t clamp(int64_t value, int64_t low, int64_t high);
int32_t wrap16(int64_t angle);
int32_t fold(int32_t angle);
int bitlen(uint64_t value);
int64_t divide(int64_t y, int64_t x);               // DIV(y, x)
uint32_t log2_88(uint64_t value);                   // L2(v)

struct Vector {
  int32_t phi;                                      // 2^-16 cycle
  int64_t magnitude;
};
Vector cordic(int64_t x, int64_t y);

// Code error in 2^-16 chip from early and late magnitudes and the half spacing in 1/256 chip
int64_t code_error(int64_t early, int64_t late, int half_spacing);

// Window C/N0 estimate, 40 dB-Hz in 8.8, at which a first window without lock starts the FLL
constexpr uint16_t CN0_FLL = 10240;

// Full joint pilot windows in a main-peak confirmation run below that estimate
constexpr uint32_t SIDE_RUN = 32;

extern const int CORDIC_ANGLE[14];
extern const int LOG_CORRECTION[16];

}  // namespace loop

struct LoopSettings {
  uint16_t k1, k2, k3, f1, c1, c2, aid;
  int wl;                                           // clamped to 8
  uint8_t sync_th;
  uint16_t pth, fth, cth, spth;
  explicit LoopSettings(const ChannelSettings& s);
};

struct LoopState {
  int64_t w2 = 0, w3 = 0, v2 = 0;
  int32_t carr_base = 0;
  uint32_t rate_base = 0;
  int32_t last_carr = 0;
  uint32_t last_rate = 0;
  bool stage = false;
  bool prev_valid = false;
  int32_t phi_prev = 0;
  int64_t mag_prev = 0;
  uint32_t ext_cnt = 0, ext_count = 0;
  int64_t ext_sum[NUM_TAPS][2] = {};
  uint32_t win_cnt = 0, sp_cnt = 0;
  uint64_t a_sum = 0, d_sum = 0;
  int64_t i_sum = 0;
  uint32_t fe_sum = 0, ce_sum = 0;
  int32_t sp_sum = 0;
  int64_t sp_run = 0;                               // side-peak sums of the confirmation run
  uint32_t sp_wins = 0;
  bool sp_main = false;                             // main peak confirmed
  bool plock = false, flock = false, clock = false, locked = false;
  bool side = false;
  bool missed = false;                              // last window showed neither phase nor frequency lock
  int32_t phase_margin = 0;                         // of the last window, for diagnostics
  uint32_t code_mean = 0;
  int32_t side_mean = 0;
  bool synced = false;
  bool hist[128] = {}, hist_valid[128] = {};
  bool sym_open[2] = {};
  uint64_t sym_time[2] = {};
  int64_t sym_i[2] = {}, sym_q[2] = {};
  uint16_t cn0 = 0;
};

struct LoopOutput {
  Update update;
  bool held;
  std::vector<Report> reports;
  std::vector<Symbol> symbols;
};

class LoopModel {
 public:
  explicit LoopModel(bool data_taps) : data_taps_(data_taps), states_(3 * 8) {}

  LoopOutput process(const Dump& dump, const ChannelSettings& settings,
                     const std::array<std::vector<uint8_t>, 4>& secondary);
  const LoopState& state(int chan) const { return states_.at(chan); }

  // Closes the loop of a model; reports and symbols collect here
  void attach(Model& model);
  std::vector<Report> take_reports();
  std::vector<Symbol> take_symbols();

 private:
  void reinitialise(LoopState& st, const Dump& dump);
  void sum_symbols(LoopState& st, const Dump& dump, const ChannelSettings& settings, LoopOutput& out);

  bool data_taps_;
  std::vector<LoopState> states_;
  std::vector<Report> reports_;
  std::vector<Symbol> symbols_;
};

}  // namespace lao

#endif
