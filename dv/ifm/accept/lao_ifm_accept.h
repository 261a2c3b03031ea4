#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "lao_ifm_cn0.h"
#include "lao_ifm_gen.h"
#include "lao_ifm_model.h"

namespace ifm {

// The design under test as a sample stream, at one sample every three cycles.
class Dut {
 public:
  virtual ~Dut() = default;
  virtual int num_notch() const = 0;
  virtual int lookahead() const = 0;
  virtual void push(IqSample in) = 0;
  virtual bool pop(IqSample& out) = 0;  // next output sample, in order
  virtual void finish() = 0;            // drain the pipeline and read the final status
  // Writes OUT_GAIN and applies it with the stream held, so the next sample carries the tag.
  virtual void apply_gain(uint32_t mant, uint32_t shift) = 0;

  virtual unsigned engaged_mask() const = 0;  // STATUS after finish
  virtual int64_t first_engage() const = 0;   // input samples taken before the first engage irq
  virtual unsigned engage_irqs() const = 0;   // engage bits taken from IRQ_STATUS
  virtual unsigned disengage_irqs() const = 0;
  // SNAP_BLANKED of window j of 2^16 input samples, or -1 if its snapshot was not read
  virtual int64_t window_blanked(uint64_t window) const = 0;
  virtual unsigned errors() const = 0;
};

struct CaseTargets {
  double loss = 0.0;            // dB, at most
  bool check_engage = false;    // engaged within engage_limit samples
  bool clean = false;           // blanked fraction at most 1e-4
  unsigned mask = 0;            // stages that must be engaged after convergence, one a tone
  int64_t engage_limit = 20000;
  double model_diff = 0.5;      // dB, design against the floating-point model
};

struct CaseSetup {
  std::string name;
  GenConfig gen;       // with the interference
  CaseTargets target;
};

// name is one of none, cw, twocw, dme, cwdme
CaseSetup make_case(const std::string& name, uint64_t seed);
std::vector<std::string> case_names();

// Halfway through the convergence the harness sets the output gain as software would, from the
// input and output power of the last 2^16 samples, so that a stream notched far below its input
// level is not lost to the output's rounding.
struct RunLength {
  uint64_t warm_samples;  // convergence, not measured
  uint64_t blocks;        // 1 ms blocks measured
};

struct Result {
  double ref_cn0 = 0.0;
  double dut_loss = 0.0, float_loss = 0.0, fixed_loss = 0.0;
  uint64_t mismatches = 0, snapshot_mismatches = 0;  // design against the bit-exact model
  unsigned dut_mask = 0, float_mask = 0;
  int64_t dut_engage = -1, float_engage = -1;
  unsigned dut_engage_irqs = 0, dut_disengage_irqs = 0;
  uint64_t float_engage_events = 0, float_disengage_events = 0;
  double dut_blanked = -1.0, float_blanked = 0.0;
  double pulse_zero_step = 0.0, quiet_zero_step = 0.0;  // largest move of stage 0's zero
  uint64_t measured_disengage = 0;  // floating-point model, after convergence
  uint64_t pulse_spans = 0;
  uint64_t adc_clipped = 0;
  uint32_t gain_mant = 128, gain_shift = 13;  // output gain in force during the measurement
  bool pass = true;
  std::vector<std::string> failures;
};

// Runs one case and seed. A null dut runs the floating-point model alone. With a bit-exact model
// every output sample and every blanked count of the design must match it. The loss targets are
// averages over seeds and are checked per seed only for the clean case, whose loss comes from
// blanking alone.
Result run_case(const CaseSetup& setup, const RunLength& length, Dut* dut, Front* fixed = nullptr);

void print_result(const CaseSetup& setup, uint64_t seed, const Result& result);

}  // namespace ifm
