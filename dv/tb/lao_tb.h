#ifndef LAO_TB_H
#define LAO_TB_H

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vlao_top.h"
#include "lao_regs.h"
#include "lao_tb_acq.h"
#include "lao_tb_agents.h"
#include "lao_tb_records.h"
#include "verilated.h"

namespace tb {

// Raised by a fatal check; the test ends and is reported as failed.
struct Abort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct BuildInfo {
  unsigned engines = 8;
  bool acq = true;
  bool data_taps = true;
  bool vevl_taps = true;
  unsigned channels() const { return 3 * engines; }
  unsigned taps() const { return 13 - (data_taps ? 0 : 2) - (vevl_taps ? 0 : 2); }
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed, const BuildInfo& build);
  ~Bench();

  Vlao_top* dut;
  BuildInfo build;
  std::mt19937_64 rng;
  uint64_t cycle = 0;

  AxilMaster axil;
  AxiMaster axi;
  StreamSink sink;
  SampleDriver samples;
  RecordChecker records;
  AcqScoreboard acq;

  // CLOCK AND RESET
  void step();
  void run(uint64_t cycles);
  void reset(unsigned cycles = 4);
  void set_reset(bool asserted);  // held from the next cycle on
  bool in_reset() const { return reset_asserted_; }
  bool ports_closed() const { return ports_closed_; }  // from E1 of an entry to E0 of the exit
  bool inputs_ignored() const;  // samples and strobes in this cycle are not taken
  bool wait_for(const std::function<bool()>& done, uint64_t limit, const char* what);
  uint64_t reset_entry_cycle = 0;    // E0 of the last entry, first cycle with rst_n low
  uint64_t reset_release_cycle = 0;  // E0 of the last exit, first cycle with rst_n high

  // REGISTER ACCESS
  uint8_t write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  uint8_t read(uint32_t addr, uint32_t& data);
  uint32_t read(uint32_t addr);
  void write_ok(uint32_t addr, uint32_t data);
  void wait_op(const AxilOpPtr& op);
  void wait_burst(const AxiBurstPtr& burst);
  static uint32_t chan_reg(unsigned chan, uint32_t offset) { return LAO_CH_BASE(chan) + offset; }

  // COMMANDS
  // Writes CMD, registers the command with the completion scoreboard and returns the response.
  uint8_t command(unsigned chan, unsigned opcode, uint8_t tag, const Expect& expect = Expect());
  AxilOpPtr post_command(unsigned chan, unsigned opcode, uint8_t tag, const Expect& expect = Expect());
  AxilOpPtr post_command_word(unsigned chan, uint32_t word, const Expect& expect);

  // CHECKS
  void check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  [[noreturn]] void fatal(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  unsigned errors() const { return errors_; }
  unsigned error_print_limit = 50;

  // watchdog: a test that shows no port activity for this long while traffic is pending stalls
  uint64_t stall_limit = 20000;
  uint64_t cycle_limit = 50000000;
  void activity() { last_activity_ = cycle; }

  // reset-time checks of the outputs run every cycle
  bool check_reset_outputs = true;
  // Edge-exact reset checks: handshake outputs low from E1 of an entry and until E2 of an exit,
  // irq low from E3 of an entry to E2 of the exit. Cleared, the older check of every output from
  // the second reset cycle on runs instead.
  bool check_reset_timing = true;

  // Failed checks inside a muted stretch are counted here instead of failing the test, so that a
  // test can prove that a checker fires.
  void mute_errors(bool muted) { muted_ = muted; }
  unsigned muted_errors = 0;

 private:
  VerilatedContext* context_;
  bool reset_asserted_ = true;
  bool reset_next_ = true;
  bool ports_closed_ = true;
  bool muted_ = false;
  unsigned errors_ = 0;
  uint64_t last_activity_ = 0;
  void check_outputs_in_reset();
  void check_reset_edges();
  bool handshake_outputs_low() const;
  void vcheck(bool condition, const char* format, va_list args);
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

#define LAO_TEST(symbol, name)                                                  \
  static void symbol(tb::Bench&);                                               \
  static tb::TestRegistration symbol##_registration(name, &symbol);             \
  static void symbol(tb::Bench& bench)

// run-time options given as +key=value
std::string plusarg(const std::string& key, const std::string& fallback);
uint64_t plusarg_u64(const std::string& key, uint64_t fallback);

}  // namespace tb

#endif
