#include "lao_tb.h"

#include <cstdio>

namespace tb {

Bench::Bench(VerilatedContext* context, uint64_t seed, const BuildInfo& build_info)
    : dut(new Vlao_top{context}),
      build(build_info),
      rng(seed),
      axil(*this),
      axi(*this),
      sink(*this),
      samples(*this),
      records(*this),
      acq(*this),
      context_(context) {
  sink.on_packet = [this](const std::vector<uint64_t>& words, uint64_t at) {
    records.on_packet(words, at);
  };
  dut->clk = 0;
  dut->rst_n = 0;
}

Bench::~Bench() {
  dut->final();
  delete dut;
}

// CLOCK AND RESET

void Bench::set_reset(bool asserted) { reset_next_ = asserted; }

// The ports close one edge after the reset is first sampled, so the agents keep driving and sampling
// through E0 of an entry, and what they have not finished there is abandoned after it.
void Bench::step() {
  const bool was_reset = reset_asserted_;
  reset_asserted_ = reset_next_;
  const bool entry = !was_reset && reset_asserted_;
  if (was_reset && !reset_asserted_) reset_release_cycle = cycle;
  if (entry) reset_entry_cycle = cycle;
  ports_closed_ = reset_asserted_ && !entry;
  dut->rst_n = !reset_asserted_;

  axil.drive(dut, ports_closed_);
  axi.drive(dut, ports_closed_);
  sink.drive(dut, ports_closed_);
  samples.drive(dut, reset_asserted_);

  context_->timeInc(1);
  dut->clk = 0;
  dut->eval();

  // Without the edge-exact checks, registered outputs are checked once a reset cycle has been
  // clocked.
  if (check_reset_outputs && check_reset_timing) {
    check_reset_edges();
  } else if (reset_asserted_ && was_reset && cycle > 0 && check_reset_outputs) {
    check_outputs_in_reset();
  }
  axil.sample(dut);
  axi.sample(dut);
  sink.sample(dut);
  acq.sample_ports(dut, reset_asserted_);

  context_->timeInc(1);
  dut->clk = 1;
  dut->eval();
  ++cycle;

  if (entry) {
    records.on_reset();
    axil.abort();
    axi.abort();
    sink.abort();
    samples.abort();
  }

  // watchdog
  const bool pending = axil.busy() || axi.busy() || sink.mid_packet();
  if (!pending || reset_asserted_) last_activity_ = cycle;
  if (cycle - last_activity_ > stall_limit) {
    fatal("no progress on any port for %llu cycles with transfers pending",
          static_cast<unsigned long long>(stall_limit));
  }
  if (cycle > cycle_limit) {
    fatal("cycle limit %llu reached", static_cast<unsigned long long>(cycle_limit));
  }
  if (context_->gotError()) fatal("assertion failure or $error in the design");
  if (context_->gotFinish()) fatal("$finish or $stop in the design");
}

bool Bench::inputs_ignored() const {
  return reset_asserted_ || cycle < reset_release_cycle + 2;
}

void Bench::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) step();
}

void Bench::reset(unsigned cycles) {
  set_reset(true);
  run(cycles);
  set_reset(false);
}

bool Bench::wait_for(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t n = 0; n < limit; ++n) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  check(false, "timed out after %llu cycles waiting for %s",
        static_cast<unsigned long long>(limit), what);
  return false;
}

void Bench::check_outputs_in_reset() {
  check(!dut->s_axil_awready && !dut->s_axil_wready && !dut->s_axil_arready &&
            !dut->s_axil_bvalid && !dut->s_axil_rvalid,
        "AXI4-Lite ready or valid high in reset");
  check(!dut->s_axi_awready && !dut->s_axi_wready && !dut->s_axi_arready && !dut->s_axi_bvalid &&
            !dut->s_axi_rvalid,
        "AXI4 ready or valid high in reset");
  check(!dut->m_axis_tvalid, "m_axis_tvalid high in reset");
  check(!dut->irq, "irq high in reset");
}

bool Bench::handshake_outputs_low() const {
  return !dut->s_axil_awready && !dut->s_axil_wready && !dut->s_axil_arready &&
         !dut->s_axil_bvalid && !dut->s_axil_rvalid && !dut->s_axi_awready && !dut->s_axi_wready &&
         !dut->s_axi_arready && !dut->s_axi_bvalid && !dut->s_axi_rvalid && !dut->m_axis_tvalid;
}

// Runs before the rising edge, so `cycle` is the number of the edge that samples the outputs.
void Bench::check_reset_edges() {
  const bool exit_window = !reset_asserted_ && cycle <= reset_release_cycle + 2;
  // The first edge after power-up sees the outputs of unknown reset stages.
  if ((ports_closed_ && cycle > 0) || exit_window) {
    const bool low = handshake_outputs_low();
    const char* side = reset_asserted_ ? "entry" : "exit";
    const uint64_t edge = cycle - (reset_asserted_ ? reset_entry_cycle : reset_release_cycle);
    if (!low) {
      check(false,
            "handshake output high at E%llu of reset %s: axil aw/w/ar %u%u%u b/r %u%u, axi aw/w/ar "
            "%u%u%u b/r %u%u, tvalid %u",
            static_cast<unsigned long long>(edge), side, dut->s_axil_awready, dut->s_axil_wready,
            dut->s_axil_arready, dut->s_axil_bvalid, dut->s_axil_rvalid, dut->s_axi_awready,
            dut->s_axi_wready, dut->s_axi_arready, dut->s_axi_bvalid, dut->s_axi_rvalid,
            dut->m_axis_tvalid);
    }
  }
  const bool irq_window = cycle >= reset_entry_cycle + 3 && (reset_asserted_ || exit_window);
  if (irq_window) {
    check(!dut->irq, "irq high %llu cycles after reset entry",
          static_cast<unsigned long long>(cycle - reset_entry_cycle));
  }
}

// REGISTER ACCESS

void Bench::wait_op(const AxilOpPtr& op) {
  char what[64];
  std::snprintf(what, sizeof what, "AXI4-Lite %s of 0x%04x", op->write ? "write" : "read",
                op->addr);
  if (!wait_for([&] { return op->done; }, 5000, what)) fatal("register access hung");
}

void Bench::wait_burst(const AxiBurstPtr& burst) {
  char what[64];
  std::snprintf(what, sizeof what, "AXI4 %s burst at 0x%05x", burst->write ? "write" : "read",
                burst->addr);
  if (!wait_for([&] { return burst->done; }, 20000, what)) fatal("code access hung");
}

uint8_t Bench::write(uint32_t addr, uint32_t data, uint8_t strb) {
  auto op = axil.post_write(addr, data, strb);
  wait_op(op);
  return op->resp;
}

uint8_t Bench::read(uint32_t addr, uint32_t& data) {
  auto op = axil.post_read(addr);
  wait_op(op);
  data = op->rdata;
  return op->resp;
}

uint32_t Bench::read(uint32_t addr) {
  uint32_t data = 0;
  const uint8_t resp = read(addr, data);
  check(resp == 0, "read of 0x%04x answered %u", addr, resp);
  return data;
}

void Bench::write_ok(uint32_t addr, uint32_t data) {
  const uint8_t resp = write(addr, data);
  check(resp == 0, "write of 0x%08x to 0x%04x answered %u", data, addr, resp);
}

// COMMANDS

AxilOpPtr Bench::post_command(unsigned chan, unsigned opcode, uint8_t tag, const Expect& expect) {
  auto op = axil.post_write(chan_reg(chan, LAO_CH_CMD), LAO_CMD(opcode, tag));
  records.expect_command(chan, static_cast<uint8_t>(opcode & 0xF), tag, expect, op);
  return op;
}

AxilOpPtr Bench::post_command_word(unsigned chan, uint32_t word, const Expect& expect) {
  auto op = axil.post_write(chan_reg(chan, LAO_CH_CMD), word);
  records.expect_command(chan, static_cast<uint8_t>(word & 0xF), static_cast<uint8_t>(word >> 8),
                         expect, op);
  return op;
}

uint8_t Bench::command(unsigned chan, unsigned opcode, uint8_t tag, const Expect& expect) {
  auto op = post_command(chan, opcode, tag, expect);
  wait_op(op);
  return op->resp;
}

// CHECKS

void Bench::vcheck(bool condition, const char* format, va_list args) {
  if (condition) return;
  if (muted_) {
    ++muted_errors;
    std::printf("expected error [cycle %llu] ", static_cast<unsigned long long>(cycle));
    std::vprintf(format, args);
    std::printf("\n");
    return;
  }
  ++errors_;
  if (errors_ <= error_print_limit) {
    std::printf("ERROR [cycle %llu] ", static_cast<unsigned long long>(cycle));
    std::vprintf(format, args);
    std::printf("\n");
  }
}

void Bench::check(bool condition, const char* format, ...) {
  va_list args;
  va_start(args, format);
  vcheck(condition, format, args);
  va_end(args);
}

void Bench::fatal(const char* format, ...) {
  muted_ = false;
  va_list args;
  va_start(args, format);
  vcheck(false, format, args);
  va_end(args);
  throw Abort("fatal");
}

void Bench::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("[cycle %llu] ", static_cast<unsigned long long>(cycle));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

// TEST REGISTRY AND OPTIONS

std::map<std::string, TestCase>& test_registry() {
  static std::map<std::string, TestCase> registry;
  return registry;
}

static std::vector<std::string>& arguments() {
  static std::vector<std::string> list;
  return list;
}

void set_arguments(int argc, char** argv) {
  for (int n = 1; n < argc; ++n) arguments().push_back(argv[n]);
}

std::string plusarg(const std::string& key, const std::string& fallback) {
  const std::string prefix = "+" + key + "=";
  for (const auto& argument : arguments()) {
    if (argument.compare(0, prefix.size(), prefix) == 0) return argument.substr(prefix.size());
  }
  return fallback;
}

uint64_t plusarg_u64(const std::string& key, uint64_t fallback) {
  const std::string value = plusarg(key, "");
  return value.empty() ? fallback : std::stoull(value, nullptr, 0);
}

}  // namespace tb
