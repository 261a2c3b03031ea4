#pragma once
#include <cstdint>
#include <vector>

namespace trk {

struct Settings {
  uint32_t word[8];
  int mode;  // 0 joint, 1 E5a, 2 E5b
  int n_ext;
  bool sync_en, data_en, sec_valid;
  int off_fb, off_sb;
  uint32_t ratio;
  int sec_len[4];
};

struct Dump {
  int chan, gen;
  bool first, sec_wipe;
  uint32_t count;
  uint64_t time_at;
  int sec_idx[4];
  int32_t carr_freq;
  uint32_t code_rate;
  int64_t tap_i[13], tap_q[13];
};

struct Update {
  int32_t carr_freq;
  uint32_t code_rate;
  int32_t slew;
  int half_cycle, sync;
  int sec_adj[4];
};

struct Report {
  int kind;
  uint32_t value;
};

struct Symbol {
  int code;
  uint64_t time_at;
  int64_t sum_i, sum_q;
};

struct Result {
  Update upd;
  std::vector<Report> reports;
  std::vector<Symbol> symbols;
};

// Loop processor reference written from the note Loop processor arithmetic.
class LoopModel {
 public:
  explicit LoopModel(bool data_taps);
  // pilot_code[0] holds E5a-Q and pilot_code[1] E5b-Q, bit n is chip n
  Result dump(const Dump &d, const Settings &s, const uint8_t pilot_code[2][128]);

  // main-peak confirmation runs that ended with and without the main peak
  int runs_confirmed = 0;
  int runs_rejected = 0;

  static void cordic(int64_t x, int64_t y, int32_t &phi, uint64_t &mag);
  static int64_t div(int64_t y, uint64_t x);
  static uint32_t log2q(uint64_t v);

 private:
  struct Chan {
    int64_t w2, w3, v2;
    int32_t carr_base, last_carr;
    uint32_t rate_base, last_rate;
    bool stage, prev_valid;
    int32_t phi_prev;
    uint64_t mag_prev;
    int ext_cnt;
    uint64_t ext_count;
    int64_t ext_i[9], ext_q[9];
    int win_cnt, sp_cnt;
    uint64_t a_sum, d_sum, fe_sum, ce_sum;
    int64_t i_sum;
    int64_t sp_sum;
    int64_t run_sum;  // side-peak confirmation run
    int run_windows;
    bool main_seen;
    bool plock, flock, clock, locked, missed;
    bool synced;
    int hist[128], hist_valid[128];
    bool sym_open[2];
    uint64_t sym_time[2];
    int64_t sym_i[2], sym_q[2];
  };
  bool data_taps_;
  Chan ch_[32];
};

}  // namespace trk
