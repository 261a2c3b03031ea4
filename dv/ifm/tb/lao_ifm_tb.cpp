#include "lao_ifm_tb.h"

#include <cstdio>
#include <cstring>

namespace itb {

namespace {
std::vector<std::string> arguments;
}

void set_arguments(int argc, char** argv) {
  arguments.assign(argv + 1, argv + argc);
}

std::string plusarg(const std::string& key, const std::string& fallback) {
  const std::string prefix = "+" + key + "=";
  for (const auto& arg : arguments) {
    if (arg.compare(0, prefix.size(), prefix) == 0) return arg.substr(prefix.size());
  }
  return fallback;
}

uint64_t plusarg_u64(const std::string& key, uint64_t fallback) {
  const std::string value = plusarg(key, "");
  return value.empty() ? fallback : std::strtoull(value.c_str(), nullptr, 0);
}

std::map<std::string, TestCase>& test_registry() {
  static std::map<std::string, TestCase> registry;
  return registry;
}

// BENCH

Bench::Bench(VerilatedContext* context, uint64_t seed, int notches, int look)
    : dut(new Vlao_ifm_top{context}),
      num_notch(notches),
      lookahead(look),
      latency(9 + 6 * notches),
      rng(seed),
      axil(*this),
      samples(*this),
      score(*this),
      context_(context) {
  dut->clk = 0;
  dut->rst_n = 0;
}

Bench::~Bench() {
  dut->final();
  delete dut;
}

void Bench::set_reset(bool asserted) { reset_next_ = asserted; }

bool Bench::inputs_taken(uint64_t t) const {
  if (!ever_reset) return false;
  if (reset_asserted_) return t < entry_e0 + 2;
  return t >= exit_e0 + 2;
}

void Bench::step() {
  const bool was_reset = reset_asserted_;
  reset_asserted_ = reset_next_;
  if (!was_reset && reset_asserted_) entry_e0 = cycle;
  if (was_reset && !reset_asserted_) {
    exit_e0 = cycle;
    ever_reset = true;
  }
  if (cycle == 0) entry_e0 = 0;
  dut->rst_n = !reset_asserted_;

  // The master still drives at E0 of an entry, so that a transfer can complete there, and then
  // drops every transfer that has not completed.
  const bool entry = !was_reset && reset_asserted_;
  axil.drive(dut, reset_asserted_ && !entry);
  samples.drive(dut, reset_asserted_);

  context_->timeInc(1);
  dut->clk = 0;
  dut->eval();

  check_reset_ports(cycle);
  score.edge_inputs(dut, cycle);
  axil.sample(dut, cycle);
  if (entry) axil.abort();
  score.edge_outputs(dut, cycle);

  context_->timeInc(1);
  dut->clk = 1;
  dut->eval();
  ++cycle;

  if (cycle > cycle_limit) fatal("cycle limit %llu reached", (unsigned long long)cycle_limit);
  if (context_->gotError()) fatal("assertion failure or $error in the design");
  if (context_->gotFinish()) fatal("$finish or $stop in the design");
}

void Bench::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) step();
}

void Bench::reset(unsigned cycles) {
  set_reset(true);
  run(cycles);
  set_reset(false);
  run(3);
}

// Handshake outputs are low from E1 of an entry up to E2 of the exit, and irq from E3 of the
// entry. A run starts in reset, so its first edge is E0.
void Bench::check_reset_ports(uint64_t t) {
  const bool handshake_low = reset_asserted_ ? t >= entry_e0 + 1 : t <= exit_e0 + 2;
  const bool irq_low = reset_asserted_ ? t >= entry_e0 + 3 : t <= exit_e0 + 2;
  if (!ever_reset && !reset_asserted_) return;
  if (handshake_low && (reset_asserted_ || ever_reset)) {
    check(!dut->s_axil_awready && !dut->s_axil_wready && !dut->s_axil_arready &&
              !dut->s_axil_bvalid && !dut->s_axil_rvalid,
          "edge %llu: AXI4-Lite ready or valid high in reset (entry E0 %llu, exit E0 %llu)",
          (unsigned long long)t, (unsigned long long)entry_e0, (unsigned long long)exit_e0);
  }
  if (irq_low) check(!dut->irq, "edge %llu: irq high in reset", (unsigned long long)t);
  if (reset_asserted_ && t >= entry_e0 + 3) {
    check(!dut->out_valid && !dut->out_strobe, "edge %llu: out_valid or out_strobe high in reset",
          (unsigned long long)t);
  }
}

// REGISTER ACCESS

void Bench::wait_op(const AxilOpPtr& op, uint64_t limit) {
  for (uint64_t n = 0; n < limit && !op->done && !op->aborted; ++n) step();
  if (!op->done && !op->aborted) {
    fatal("%s of 0x%03x not answered within %llu cycles", op->write ? "write" : "read", op->addr,
          (unsigned long long)limit);
  }
}

uint8_t Bench::write(uint32_t addr, uint32_t data, uint8_t strb) {
  AxilOpPtr op = axil.post_write(addr, data, strb);
  wait_op(op);
  return op->resp;
}

uint32_t Bench::read(uint32_t addr, uint8_t* resp) {
  AxilOpPtr op = axil.post_read(addr);
  wait_op(op);
  if (resp) *resp = op->resp;
  return op->rdata;
}

bool Bench::wait_for(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t n = 0; n < limit; ++n) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  check(false, "timed out after %llu cycles waiting for %s", (unsigned long long)limit, what);
  return false;
}

void Bench::drain() {
  samples.spacing = 0;
  samples.forced.clear();
  run(uint64_t(latency) + 8);
}

void Bench::wait_idle(uint64_t cycles_after) {
  wait_for([this] { return !axil.busy(); }, 5000, "the register transfers to finish");
  run(cycles_after);
}

// CHECKS

void Bench::check(bool condition, const char* format, ...) {
  if (condition) return;
  ++errors_;
  if (errors_ > error_print_limit) return;
  va_list args;
  va_start(args, format);
  std::printf("ERROR cycle %llu: ", (unsigned long long)cycle);
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

void Bench::fatal(const char* format, ...) {
  ++errors_;
  va_list args;
  va_start(args, format);
  std::printf("FATAL cycle %llu: ", (unsigned long long)cycle);
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  throw Abort("fatal");
}

void Bench::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("note: ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

}  // namespace itb
