#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>

#include "Vlao_ifm_top.h"
#include "lao_ifm_accept.h"
#include "verilated.h"

namespace {

// REGISTERS
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kOutGain = 0x080;
constexpr uint32_t kSnapSeq = 0x100;
constexpr uint32_t kSnapBlanked = 0x118;

constexpr uint32_t kIrqEngaged = 1u << 0;
constexpr uint32_t kIrqDisengaged = 1u << 1;
constexpr uint32_t kIrqSnapshot = 1u << 6;

std::string plusarg(int argc, char** argv, const std::string& key, const std::string& fallback) {
  const std::string prefix = "+" + key + "=";
  for (int k = 1; k < argc; ++k) {
    if (std::strncmp(argv[k], prefix.c_str(), prefix.size()) == 0) return argv[k] + prefix.size();
  }
  return fallback;
}

// One AXI4-Lite access at a time, driven between clock edges.
struct Access {
  bool write = false;
  uint32_t address = 0, data = 0;
  std::function<void(uint32_t, unsigned)> done;  // read data and response
};

class RtlDut : public ifm::Dut {
 public:
  explicit RtlDut(VerilatedContext* context) : dut_(new Vlao_ifm_top(context)) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->in_valid = 0;
    dut_->in_strobe = 0;
    idle_bus();
    dut_->eval();
    for (int k = 0; k < 4; ++k) cycle();
    in_reset_ = false;
    dut_->rst_n = 1;
    for (int k = 0; k < 6; ++k) cycle();

    const uint32_t id = read_now(kId);
    const uint32_t build = read_now(kBuild);
    if (id != 0x4C49464Du || (build >> 16) != 0x0100u) error("ID 0x%08x or BUILD 0x%08x", id, build);
    num_notch_ = int(build & 7u);
    lookahead_ = int((build >> 8) & 0xFFu);
    if (num_notch_ < 1 || num_notch_ > 4 || lookahead_ < 16 || lookahead_ > 128) {
      error("BUILD 0x%08x out of range", build);
      num_notch_ = 4;
      lookahead_ = 128;
    }
    write_now(kIrqEnable, kIrqEngaged | kIrqDisengaged | kIrqSnapshot);
  }
  ~RtlDut() override { dut_->final(); }

  int num_notch() const override { return num_notch_; }
  int lookahead() const override { return lookahead_; }

  void push(ifm::IqSample in) override {
    dut_->in_valid = 1;
    dut_->in_i = uint8_t(in.i);
    dut_->in_q = uint8_t(in.q);
    cycle();
    dut_->in_valid = 0;
    ++pushed_;
    cycle();
    cycle();
  }

  bool pop(ifm::IqSample& out) override {
    if (outputs_.empty()) return false;
    out = outputs_.front();
    outputs_.pop_front();
    return true;
  }

  void finish() override {
    for (int k = 0; k < 200 || busy(); ++k) {
      cycle();
      if (k > 20000) {
        error("register accesses still pending at the end");
        break;
      }
    }
    if (received_ != pushed_) {
      error("%llu output samples for %llu input samples", (unsigned long long)received_,
            (unsigned long long)pushed_);
    }
    mask_ = (read_now(kStatus) >> 8) & 0xFu;
  }

  void apply_gain(uint32_t mant, uint32_t shift) override {
    write_now(kOutGain, mant | (shift << 8));
    write_now(kCtrl, 1);
    for (int k = 0; k < 3; ++k) cycle();
  }

  unsigned engaged_mask() const override { return mask_; }
  int64_t first_engage() const override { return first_engage_; }
  unsigned engage_irqs() const override { return engage_irqs_; }
  unsigned disengage_irqs() const override { return disengage_irqs_; }
  int64_t window_blanked(uint64_t window) const override {
    auto found = blanked_.find(window);
    return found == blanked_.end() ? -1 : int64_t(found->second);
  }
  unsigned errors() const override { return errors_; }

 private:
  void idle_bus() {
    dut_->s_axil_awvalid = 0;
    dut_->s_axil_wvalid = 0;
    dut_->s_axil_bready = 0;
    dut_->s_axil_arvalid = 0;
    dut_->s_axil_rready = 0;
    dut_->s_axil_wstrb = 0xF;
  }

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    ++errors_;
    if (errors_ > 20) return;
    va_list args;
    va_start(args, format);
    std::printf("ERROR cycle %llu: ", (unsigned long long)cycles_);
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }

  bool busy() const { return active_ || !queue_.empty() || handling_irq_; }

  // Starts the next access once the bus is free. Address and data go out together.
  void drive() {
    if (active_ || queue_.empty()) return;
    current_ = queue_.front();
    queue_.pop_front();
    active_ = true;
    started_ = cycles_;
    if (current_.write) {
      dut_->s_axil_awvalid = 1;
      dut_->s_axil_awaddr = current_.address;
      dut_->s_axil_wvalid = 1;
      dut_->s_axil_wdata = current_.data;
      dut_->s_axil_wstrb = 0xF;
      dut_->s_axil_bready = 1;
    } else {
      dut_->s_axil_arvalid = 1;
      dut_->s_axil_araddr = current_.address;
      dut_->s_axil_rready = 1;
    }
  }

  void cycle() {
    drive();

    // handshakes at this edge
    const bool aw = dut_->s_axil_awvalid && dut_->s_axil_awready;
    const bool w = dut_->s_axil_wvalid && dut_->s_axil_wready;
    const bool b = dut_->s_axil_bvalid && dut_->s_axil_bready;
    const bool ar = dut_->s_axil_arvalid && dut_->s_axil_arready;
    const bool r = dut_->s_axil_rvalid && dut_->s_axil_rready;
    const uint32_t rdata = dut_->s_axil_rdata;
    const unsigned rresp = dut_->s_axil_rresp;
    const unsigned bresp = dut_->s_axil_bresp;

    dut_->clk = 1;
    dut_->eval();
    ++cycles_;
    // From a random initial state out_valid may be high until the cycle after E2 of the reset.
    if (in_reset_) {
      if (dut_->out_valid && cycles_ > 3) error("out_valid high after E2 of the reset");
    } else if (dut_->out_valid) {
      outputs_.push_back(ifm::IqSample{int8_t(dut_->out_i), int8_t(dut_->out_q)});
      ++received_;
    }
    const bool irq = dut_->irq;
    dut_->clk = 0;
    dut_->eval();

    // access progress
    if (active_) {
      if (aw) dut_->s_axil_awvalid = 0;
      if (w) dut_->s_axil_wvalid = 0;
      if (ar) dut_->s_axil_arvalid = 0;
      if ((current_.write && b) || (!current_.write && r)) {
        const unsigned resp = current_.write ? bresp : rresp;
        if (resp != 0) error("%s of 0x%03x answered %u", current_.write ? "write" : "read", current_.address, resp);
        active_ = false;
        idle_bus();
        if (current_.done) current_.done(rdata, resp);
      } else if (cycles_ - started_ > 1000) {
        error("access to 0x%03x not answered in 1000 cycles", current_.address);
        active_ = false;
        idle_bus();
      }
    }

    // interrupt service: status, clear, snapshot
    if (irq && !irq_seen_) irq_rise_samples_ = pushed_;
    irq_seen_ = irq;
    if (irq && !handling_irq_ && !active_ && queue_.empty() && dut_->rst_n) service_irq();
  }

  void service_irq() {
    handling_irq_ = true;
    const uint64_t rise = irq_rise_samples_;
    queue_.push_back(Access{false, kIrqStatus, 0, [this, rise](uint32_t status, unsigned) {
      if (status & kIrqEngaged) {
        ++engage_irqs_;
        if (first_engage_ < 0) first_engage_ = int64_t(rise);
      }
      disengage_irqs_ += (status & kIrqDisengaged) != 0;
      queue_.push_back(Access{true, kIrqStatus, status, nullptr});
      if (status & kIrqSnapshot) {
        queue_.push_back(Access{false, kSnapSeq, 0, [this](uint32_t seq, unsigned) { seq_ = seq; }});
        queue_.push_back(Access{false, kSnapBlanked, 0, [this](uint32_t count, unsigned) { count_ = count; }});
        queue_.push_back(Access{false, kSnapSeq, 0, [this](uint32_t seq, unsigned) {
          if (seq == seq_ && seq > 0) blanked_[seq - 1] = count_;
          handling_irq_ = false;
        }});
      } else {
        queue_.push_back(Access{false, kIrqStatus, 0, [this](uint32_t, unsigned) { handling_irq_ = false; }});
      }
    }});
  }

  uint32_t read_now(uint32_t address) {
    uint32_t value = 0;
    bool done = false;
    queue_.push_back(Access{false, address, 0, [&](uint32_t data, unsigned) { value = data, done = true; }});
    for (int k = 0; k < 2000 && !done; ++k) cycle();
    if (!done) error("read of 0x%03x not answered", address);
    return value;
  }

  void write_now(uint32_t address, uint32_t data) {
    bool done = false;
    queue_.push_back(Access{true, address, data, [&](uint32_t, unsigned) { done = true; }});
    for (int k = 0; k < 2000 && !done; ++k) cycle();
    if (!done) error("write of 0x%03x not answered", address);
  }

  std::unique_ptr<Vlao_ifm_top> dut_;
  int num_notch_ = 4, lookahead_ = 128;
  bool in_reset_ = true;
  uint64_t cycles_ = 0, pushed_ = 0, received_ = 0;
  std::deque<ifm::IqSample> outputs_;

  std::deque<Access> queue_;
  Access current_;
  bool active_ = false;
  uint64_t started_ = 0;

  bool irq_seen_ = false, handling_irq_ = false;
  uint64_t irq_rise_samples_ = 0;
  int64_t first_engage_ = -1;
  unsigned engage_irqs_ = 0, disengage_irqs_ = 0, mask_ = 0;
  uint32_t seq_ = 0, count_ = 0;
  std::map<uint64_t, uint32_t> blanked_;
  unsigned errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  const std::string name = plusarg(argc, argv, "case", "none");
  const uint64_t seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  const bool full = plusarg(argc, argv, "length", "short") == "full";

  // release length: 100 ms after 5 ms of convergence; shortened: 4 ms after 2 ms
  ifm::RunLength length{full ? 600000u : 240000u, full ? 100u : 4u};
  const std::string test = "ifm-accept-" + name;

  try {
    const ifm::CaseSetup setup = ifm::make_case(name, seed);
    RtlDut dut(context.get());
    ifm::Front fixed(dut.num_notch(), dut.lookahead());
    const ifm::Result result = ifm::run_case(setup, length, &dut, &fixed);
    ifm::print_result(setup, seed, result);
    std::printf("%s %s seed %llu length %s\n", result.pass ? "PASS" : "FAIL", test.c_str(),
                (unsigned long long)seed, full ? "full" : "short");
    return result.pass ? 0 : 1;
  } catch (const std::exception& failure) {
    std::printf("FAIL %s seed %llu: %s\n", test.c_str(), (unsigned long long)seed, failure.what());
    return 1;
  }
}
