#ifndef LAO_IFM_TB_H
#define LAO_IFM_TB_H

#include <cstdarg>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vlao_ifm_top.h"
#include "lao_ifm_model.h"
#include "verilated.h"

namespace itb {

// REGISTER OFFSETS
enum : uint32_t {
  R_ID = 0x000,
  R_BUILD = 0x004,
  R_CTRL = 0x008,
  R_STATUS = 0x00C,
  R_IRQ_STATUS = 0x010,
  R_IRQ_ENABLE = 0x014,
  R_STICKY = 0x018,
  R_OVERRUN_COUNT = 0x01C,
  R_NOTCH_CFG = 0x040,
  R_NOTCH_THR = 0x044,
  R_NOTCH_COUNT = 0x048,
  R_SEED_RE = 0x04C,
  R_SEED_IM = 0x050,
  R_STAGE_CMD = 0x054,
  R_BLANK_CFG = 0x060,
  R_BLANK_THR = 0x064,
  R_BLANK_WIN = 0x068,
  R_DUTY_CFG = 0x06C,
  R_OUT_GAIN = 0x080,
  R_STAT_CFG = 0x084,
  R_SNAP_SEQ = 0x100,
  R_SNAP_IN_POWER = 0x104,
  R_SNAP_OUT_POWER = 0x108,
  R_SNAP_CLIP = 0x10C,
  R_SNAP_HITS = 0x110,
  R_SNAP_PULSES = 0x114,
  R_SNAP_BLANKED = 0x118,
  R_SNAP_DUTY = 0x11C,
  R_SNAP_SAT = 0x120,
  R_STAGE = 0x200,
};
inline uint32_t stage_reg(int k, uint32_t offset) { return R_STAGE + 0x10u * uint32_t(k) + offset; }

enum : uint32_t {
  IRQ_ENGAGE = 1u << 0,
  IRQ_DISENGAGE = 1u << 1,
  IRQ_DUTY = 1u << 2,
  IRQ_CLIP = 1u << 3,
  IRQ_OVERRUN = 1u << 4,
  IRQ_SATURATION = 1u << 5,
  IRQ_SNAPSHOT = 1u << 6,
  STICKY_OVERRUN = 1u << 0,
  STICKY_SATURATION = 1u << 1,
  STICKY_CLIP = 1u << 2,
  STICKY_DUTY = 1u << 3,
};

enum : uint8_t { RESP_OKAY = 0, RESP_SLVERR = 2 };

class Bench;

struct Abort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// AXI4-LITE MASTER
struct AxilOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  bool aw_done = false, w_done = false, accepted = false, done = false, aborted = false;
  uint32_t rdata = 0;
  uint8_t resp = 0;
  uint64_t accept_edge = 0;  // write: later of AW and W, read: AR
  uint64_t done_edge = 0;
  // filled in by the scoreboard at the accept edge
  bool expect_known = false;
  uint8_t expect_resp = 0;
  uint32_t expect_data = 0;
  bool capture_known = false;  // read: value fixed at the accept edge
};
using AxilOpPtr = std::shared_ptr<AxilOp>;

class AxilMaster {
 public:
  explicit AxilMaster(Bench& bench) : bench_(bench) {}
  AxilOpPtr post_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  AxilOpPtr post_read(uint32_t addr);
  void drive(Vlao_ifm_top* dut, bool in_reset);
  void sample(Vlao_ifm_top* dut, uint64_t edge);
  void abort();
  bool busy() const;

  int max_gap = 3;                 // idle cycles before a request on each channel
  double ready_probability = 0.7;  // bready and rready
  bool zero_gap = false;           // requests go out at once
  uint64_t same_edge_same_address = 0;  // a read and a write of one address accepted together

 private:
  Bench& bench_;
  std::deque<AxilOpPtr> aw_queue_, w_queue_, b_queue_, ar_queue_, r_queue_;
  int aw_gap_ = 0, w_gap_ = 0, ar_gap_ = 0;
  bool aw_valid_ = false, w_valid_ = false, ar_valid_ = false;
  bool bready_ = false, rready_ = false;
  bool b_held_ = false, r_held_ = false;  // valid seen without ready at the last edge
  uint8_t held_bresp_ = 0, held_rresp_ = 0;
  uint32_t held_rdata_ = 0;
  int gap();
};

// SAMPLE AND STROBE DRIVER
class SampleDriver {
 public:
  explicit SampleDriver(Bench& bench) : bench_(bench) {}
  void drive(Vlao_ifm_top* dut, bool in_reset);

  // in_valid every `spacing` cycles, or at a random spacing in [spacing, spacing_max]; 0 stops
  unsigned spacing = 0;
  unsigned spacing_max = 0;
  double overrun_probability = 0;  // chance of a presentation one or two cycles early
  std::function<void(int8_t&, int8_t&)> source;
  std::deque<bool> forced;         // one entry per cycle, overrides the spacing
  std::deque<bool> forced_strobe;  // one entry per cycle, drives in_strobe
  double strobe_probability = 0;   // chance of a rising edge in an idle cycle
  bool strobe_level = false;
  uint64_t presented = 0;

 private:
  Bench& bench_;
  unsigned count_ = 0;
  unsigned next_spacing_ = 0;
};

// SCOREBOARD
// Works out from the ports which sample is taken, marked and tagged, runs the model on it and
// checks every output sample, response and register read.
class Scoreboard {
 public:
  explicit Scoreboard(Bench& bench);
  void reset_model();
  void edge_inputs(Vlao_ifm_top* dut, uint64_t t);  // before the register transfers of t
  void edge_outputs(Vlao_ifm_top* dut, uint64_t t);
  void on_accept(const AxilOpPtr& op, uint64_t t);
  void on_done(const AxilOpPtr& op, uint64_t t);

  // quiet: no sample in the block's pipeline and no drop near edge t
  bool quiet(uint64_t from, uint64_t to) const;
  uint64_t samples_taken = 0, samples_dropped = 0, outputs_checked = 0, marks_checked = 0;
  uint64_t reads_checked = 0, reads_loose = 0, applies = 0, applies_refused = 0;
  uint64_t commands = 0, commands_refused = 0;

  // what the stimulus reached, for the tests to require
  std::map<uint64_t, uint64_t> apply_offsets;  // tagged sample edge minus accept edge
  uint64_t both_tags = 0, strobe_on_sample = 0, strobe_on_drop = 0, strobe_merged = 0;
  uint64_t clear_at_drop = 0, marks_lost = 0, accepted_at_e0 = 0;
  uint64_t last_taken_edge = 0;
  bool any_taken = false;
  ifm::Front front;
  ifm::RegWords shadow;
  uint32_t seed_re = 0, seed_im = 0, irq_enable = 0;
  bool model_live_checks = true;

  // pending apply and command as the status bits show them
  struct Pending {
    bool active = false;   // tag waiting for its sample or sample in flight
    bool tagged = false;   // a sample took the tag
    bool cleared = false;  // clear edge known
    uint64_t set_edge = 0, clear_edge = 0;
  };
  Pending apply_state, cmd_state;
  bool pending_at(const Pending& p, uint64_t e) const;

 private:
  Bench& bench_;
  struct Expected {
    uint64_t due;
    int64_t n;  // output sample number, negative for a fill sample
    int8_t i, q;
    bool mark;
    bool apply, command;
  };
  std::deque<Expected> expected_;

  ifm::Cfg staged_;
  ifm::StageCmd staged_cmd_;
  bool apply_tag_waiting_ = false, cmd_tag_waiting_ = false;
  uint64_t apply_w_ = 0, cmd_w_ = 0;

  // in-flight histories for register reads
  struct SnapAt {
    uint64_t edge;
    ifm::Snapshot snap;
  };
  std::vector<SnapAt> snaps_;
  std::vector<Pending> apply_history_, cmd_history_;
  std::vector<uint64_t> drop_edges_;

  // interrupt and sticky state: bits known to be set and bits not known either way
  uint32_t irq_status_ = 0, irq_unknown_ = 0, sticky_ = 0, sticky_unknown_ = 0;
  uint32_t overrun_count_ = 0;
  bool overrun_unknown_ = false;
  uint64_t irq_changed_edge_ = 0;
  std::array<int64_t, 4> z_im_captured_{};
  std::array<bool, 4> z_im_known_{};

  // port history
  bool strobe_prev_ = false;
  bool strobe_edge_waiting_ = false;
  uint64_t taken_count_ = 0;
  bool have_last_taken_ = false;
  uint64_t stream_last_taken_ = 0;
  bool prev_irq_ = false;

  void take_sample(int8_t i, int8_t q, uint64_t t);
  uint8_t write_effect(const AxilOp& op, uint64_t t);
  bool read_expect(const AxilOp& op, uint64_t t, uint32_t& value, bool& known);
  void check_read(const AxilOpPtr& op);
  void set_events(uint32_t irq_bits, uint32_t sticky_bits);
  void check_irq(Vlao_ifm_top* dut, uint64_t t);
  bool drop_near(uint64_t from, uint64_t to) const;
  uint32_t status_live() const;
  ifm::Snapshot snapshot_at(uint64_t e) const;
};

// BENCH
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed, int num_notch, int lookahead);
  ~Bench();

  Vlao_ifm_top* dut;
  int num_notch, lookahead, latency;
  std::mt19937_64 rng;
  uint64_t cycle = 0;  // number of the next edge

  AxilMaster axil;
  SampleDriver samples;
  Scoreboard score;

  // clock and reset
  void step();
  void run(uint64_t cycles);
  void reset(unsigned cycles = 4);
  void set_reset(bool asserted);
  bool in_reset() const { return reset_asserted_; }
  bool inputs_taken(uint64_t t) const;  // in_valid and in_strobe count at edge t
  uint64_t entry_e0 = 0, exit_e0 = 0;
  bool ever_reset = false;

  // register access
  uint8_t write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  uint32_t read(uint32_t addr, uint8_t* resp = nullptr);
  void wait_op(const AxilOpPtr& op, uint64_t limit = 2000);
  void wait_idle(uint64_t cycles_after = 0);  // stream quiet and no transfer open
  void drain();                               // stop samples and let the pipeline empty
  bool wait_for(const std::function<bool()>& done, uint64_t limit, const char* what);

  // checks
  void check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  [[noreturn]] void fatal(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  unsigned errors() const { return errors_; }
  unsigned error_print_limit = 50;
  uint64_t cycle_limit = 20000000;

 private:
  VerilatedContext* context_;
  bool reset_asserted_ = true, reset_next_ = true;
  unsigned errors_ = 0;
  void check_reset_ports(uint64_t t);
};

// TEST REGISTRY
struct TestCase {
  const char* name;
  void (*run)(Bench&);
};
std::map<std::string, TestCase>& test_registry();
struct TestRegistration {
  TestRegistration(const char* name, void (*run)(Bench&)) {
    test_registry()[name] = TestCase{name, run};
  }
};
#define IFM_TEST(symbol, name)                                      \
  static void symbol(itb::Bench&);                                  \
  static itb::TestRegistration symbol##_registration(name, &symbol); \
  static void symbol(itb::Bench& bench)

std::string plusarg(const std::string& key, const std::string& fallback);
uint64_t plusarg_u64(const std::string& key, uint64_t fallback);
void set_arguments(int argc, char** argv);

}  // namespace itb

#endif
