#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vlao_ifm_top.h"
#include "lao_ifm_model.h"
#include "lao_ifm_regs.h"
#include "verilated.h"

namespace {

constexpr uint32_t RESP_OKAY = 0;
constexpr uint32_t RESP_SLVERR = 2;

struct OutSample {
  int i, q;
  bool strobe;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vlao_ifm_top(context)) {
    top_->clk = 0;
    top_->rst_n = 1;
    idle();
    top_->eval();
  }

  ~Bench() { top_->final(); }

  // One rising edge with the inputs as set. Outputs seen after the edge are those sampled at the
  // next one, so samples are collected here.
  void tick() {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    ++edges_;
    if (top_->out_valid) {
      outs_.push_back({int8_t(top_->out_i), int8_t(top_->out_q), bool(top_->out_strobe)});
    } else if (top_->out_strobe) {
      fail("out_strobe without out_valid");
    }
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
  }

  void idle() {
    top_->in_valid = 0;
    top_->s_axil_awvalid = 0;
    top_->s_axil_wvalid = 0;
    top_->s_axil_bready = 0;
    top_->s_axil_arvalid = 0;
    top_->s_axil_rready = 0;
  }

  void reset() {
    top_->rst_n = 0;
    for (int n = 0; n < 5; ++n) tick();
    top_->rst_n = 1;
    for (int n = 0; n < 3; ++n) tick();
    outs_.clear();  // the output flops hold any value until the reset reaches them
  }

  uint32_t read(uint32_t addr, uint32_t* resp) {
    top_->s_axil_araddr = addr;
    top_->s_axil_arvalid = 1;
    for (int n = 0; !top_->s_axil_arready; ++n) {
      if (n > 100) fail("arready timeout");
      tick();
    }
    tick();
    top_->s_axil_arvalid = 0;
    top_->s_axil_rready = 1;
    for (int n = 0; !top_->s_axil_rvalid; ++n) {
      if (n > 100) fail("rvalid timeout");
      tick();
    }
    uint32_t data = top_->s_axil_rdata;
    *resp = top_->s_axil_rresp;
    tick();
    top_->s_axil_rready = 0;
    return data;
  }

  uint32_t write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    top_->s_axil_awaddr = addr;
    top_->s_axil_awvalid = 1;
    top_->s_axil_wdata = data;
    top_->s_axil_wstrb = strb;
    top_->s_axil_wvalid = 1;
    for (int n = 0; top_->s_axil_awvalid || top_->s_axil_wvalid; ++n) {
      if (n > 100) fail("write handshake timeout");
      bool aw = top_->s_axil_awvalid && top_->s_axil_awready;
      bool w = top_->s_axil_wvalid && top_->s_axil_wready;
      tick();
      if (aw) top_->s_axil_awvalid = 0;
      if (w) top_->s_axil_wvalid = 0;
    }
    top_->s_axil_bready = 1;
    for (int n = 0; !top_->s_axil_bvalid; ++n) {
      if (n > 100) fail("bvalid timeout");
      tick();
    }
    uint32_t resp = top_->s_axil_bresp;
    tick();
    top_->s_axil_bready = 0;
    return resp;
  }

  // One sample at the next edge, with the strobe level, then gap - 1 idle edges.
  void sample(int8_t i, int8_t q, bool strobe, int gap) {
    top_->in_valid = 1;
    top_->in_i = uint8_t(i);
    top_->in_q = uint8_t(q);
    top_->in_strobe = strobe;
    tick();
    top_->in_valid = 0;
    for (int n = 1; n < gap; ++n) tick();
  }

  void strobe_level(bool level) { top_->in_strobe = level; }

  [[noreturn]] void fail(const std::string& what) {
    std::printf("FAIL ifm-regs-smoke at edge %llu: %s\n", (unsigned long long)edges_, what.c_str());
    std::exit(1);
  }

  std::deque<OutSample>& outs() { return outs_; }
  bool irq() const { return top_->irq; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vlao_ifm_top> top_;
  uint64_t edges_ = 0;
  std::deque<OutSample> outs_;
};

int errors = 0;

void expect(bool ok, const char* what, uint32_t seen, uint32_t want) {
  if (!ok) {
    ++errors;
    if (errors < 20) std::printf("mismatch %s: seen 0x%08x, expected 0x%08x\n", what, seen, want);
  }
}

void expect_read(Bench& bench, uint32_t addr, uint32_t want, uint32_t want_resp, const char* name) {
  uint32_t resp = 0;
  uint32_t data = bench.read(addr, &resp);
  char what[96];
  std::snprintf(what, sizeof what, "%s (0x%03x) data", name, addr);
  expect(data == want, what, data, want);
  std::snprintf(what, sizeof what, "%s (0x%03x) response", name, addr);
  expect(resp == want_resp, what, resp, want_resp);
}

int plusarg_int(const char* name, int fallback) {
  const char* text = Verilated::commandArgsPlusMatch(name);
  std::string match(text ? text : "");
  std::string key = std::string("+") + name + "=";
  if (match.rfind(key, 0) != 0) return fallback;
  return std::atoi(match.c_str() + key.size());
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const int num_notch = plusarg_int("num_notch", 4);
  const int lookahead = plusarg_int("lookahead", 128);
  const int seed = plusarg_int("seed", 1);
  std::mt19937 rng{uint32_t(seed)};

  Bench bench(context.get());
  bench.reset();

  // REGISTER MAP AFTER RESET
  const uint32_t build = 0x01000000u | (uint32_t(lookahead) << 8) | uint32_t(num_notch);
  expect_read(bench, LAO_IFM_ID, LAO_IFM_ID_VALUE, RESP_OKAY, "ID");
  expect_read(bench, LAO_IFM_BUILD, build, RESP_OKAY, "BUILD");
  expect_read(bench, LAO_IFM_CTRL, 0, RESP_OKAY, "CTRL");
  expect_read(bench, LAO_IFM_STATUS, 0, RESP_OKAY, "STATUS");
  expect_read(bench, LAO_IFM_IRQ_STATUS, 0, RESP_OKAY, "IRQ_STATUS");
  expect_read(bench, LAO_IFM_IRQ_ENABLE, 0, RESP_OKAY, "IRQ_ENABLE");
  expect_read(bench, LAO_IFM_STICKY, 0, RESP_OKAY, "STICKY");
  expect_read(bench, LAO_IFM_OVERRUN_COUNT, 0, RESP_OKAY, "OVERRUN_COUNT");
  expect_read(bench, LAO_IFM_NOTCH_CFG, 0x00040F06u + (uint32_t(num_notch) << 24), RESP_OKAY,
              "NOTCH_CFG");
  expect_read(bench, LAO_IFM_NOTCH_THR, 0x8000C000u, RESP_OKAY, "NOTCH_THR");
  expect_read(bench, LAO_IFM_NOTCH_COUNT, 0x10000400u, RESP_OKAY, "NOTCH_COUNT");
  expect_read(bench, LAO_IFM_SEED_RE, 0, RESP_OKAY, "SEED_RE");
  expect_read(bench, LAO_IFM_SEED_IM, 0, RESP_OKAY, "SEED_IM");
  expect_read(bench, LAO_IFM_STAGE_CMD, 0, RESP_OKAY, "STAGE_CMD");
  expect_read(bench, LAO_IFM_BLANK_CFG, 0x000500C1u, RESP_OKAY, "BLANK_CFG");
  expect_read(bench, LAO_IFM_BLANK_THR, 0x00001000u, RESP_OKAY, "BLANK_THR");
  expect_read(bench, LAO_IFM_BLANK_WIN, 0x00700070u, RESP_OKAY, "BLANK_WIN");
  expect_read(bench, LAO_IFM_DUTY_CFG, 0x00400010u, RESP_OKAY, "DUTY_CFG");
  expect_read(bench, LAO_IFM_OUT_GAIN, 0x00000D80u, RESP_OKAY, "OUT_GAIN");
  expect_read(bench, LAO_IFM_STAT_CFG, 0x00000010u, RESP_OKAY, "STAT_CFG");
  for (uint32_t addr = LAO_IFM_SNAP_SEQ; addr <= LAO_IFM_SNAP_DUTY; addr += 4) {
    expect_read(bench, addr, 0, RESP_OKAY, "SNAP");
  }
  for (int k = 0; k < 4; ++k) {
    uint32_t resp = k < num_notch ? RESP_OKAY : RESP_SLVERR;
    expect_read(bench, LAO_IFM_SNAP_SAT(k), 0, resp, "SNAP_SAT");
    expect_read(bench, LAO_IFM_STAGE_Z_RE(k), 0, resp, "STAGE_Z_RE");
    expect_read(bench, LAO_IFM_STAGE_Z_IM(k), 0, resp, "STAGE_Z_IM");
    expect_read(bench, LAO_IFM_STAGE_STATUS(k), 0, resp, "STAGE_STATUS");
    expect_read(bench, LAO_IFM_STAGE_STATUS(k) + 4, 0, RESP_SLVERR, "stage page gap");
  }
  const uint32_t unmapped[] = {0x020, 0x03C, 0x058, 0x05C, 0x070, 0x088, 0x0FC, 0x130, 0x1FC,
                               0x240, 0x400, 0xFFC};
  for (uint32_t addr : unmapped) expect_read(bench, addr, 0, RESP_SLVERR, "unmapped");

  // WRITES: STROBES, RESERVED BITS, REFUSALS
  expect(bench.write(LAO_IFM_NOTCH_THR, 0x12345678u, 0x5) == RESP_OKAY, "NOTCH_THR write", 0, 0);
  expect_read(bench, LAO_IFM_NOTCH_THR, 0x8034C078u, RESP_OKAY, "NOTCH_THR by bytes");
  expect(bench.write(LAO_IFM_NOTCH_THR, 0x8000C000u) == RESP_OKAY, "NOTCH_THR restore", 0, 0);
  expect(bench.write(LAO_IFM_BLANK_WIN, 0xFFFFFFFFu) == RESP_OKAY, "BLANK_WIN write", 0, 0);
  expect_read(bench, LAO_IFM_BLANK_WIN, 0x0FFF007Fu, RESP_OKAY, "BLANK_WIN reserved bits");
  expect(bench.write(LAO_IFM_BLANK_WIN, 0x00700070u) == RESP_OKAY, "BLANK_WIN restore", 0, 0);
  expect(bench.write(LAO_IFM_ID, 0) == RESP_OKAY, "ID write answer", 0, 0);
  expect_read(bench, LAO_IFM_ID, LAO_IFM_ID_VALUE, RESP_OKAY, "ID after write");
  uint32_t resp = bench.write(LAO_IFM_CTRL, LAO_IFM_CTRL_APPLY, 0x7);
  expect(resp == RESP_SLVERR, "CTRL partial strobes", resp, RESP_SLVERR);
  resp = bench.write(LAO_IFM_STAGE_CMD, LAO_IFM_STAGE_CMD_WORD(0, 0));
  expect(resp == RESP_SLVERR, "STAGE_CMD op 0", resp, RESP_SLVERR);
  resp = bench.write(LAO_IFM_STAGE_CMD, LAO_IFM_STAGE_CMD_WORD(0, 5));
  expect(resp == RESP_SLVERR, "STAGE_CMD op 5", resp, RESP_SLVERR);
  if (num_notch < 4) {
    resp = bench.write(LAO_IFM_STAGE_CMD, LAO_IFM_STAGE_CMD_WORD(num_notch, LAO_IFM_OP_FREEZE));
    expect(resp == RESP_SLVERR, "STAGE_CMD stage beyond the build", resp, RESP_SLVERR);
  }
  resp = bench.write(0x058, 1);
  expect(resp == RESP_SLVERR, "unmapped write", resp, RESP_SLVERR);
  expect_read(bench, LAO_IFM_STATUS, 0, RESP_OKAY, "STATUS after refused writes");

  // STREAM WITH THREE APPLIES
  // Each apply is written while the stream is stopped, so the next sample taken carries its tag.
  // One sample is presented one edge after another to be dropped.
  ifm::Front model(num_notch, lookahead);
  ifm::RegWords words = ifm::reset_words(num_notch);
  ifm::Cfg staged = ifm::clamp_cfg(words, num_notch, lookahead);
  ifm::StageCmd no_cmd;
  std::deque<ifm::OutStage::Out> expected;
  bool strobe = false;
  bool strobe_last = false;
  bool mark_wait = false;
  uint64_t taken = 0;

  auto run = [&](int count, bool tag_first) {
    std::normal_distribution<double> noise(0.0, 12.0);
    for (int n = 0; n < count; ++n) {
      if (rng() % 40 == 0) strobe = !strobe;
      bool edge = strobe && !strobe_last;
      strobe_last = strobe;
      // a tone in noise, with a short strong burst every 700 samples for the blanker
      double burst = (taken % 700) < 4 ? 110.0 : 0.0;
      auto part = [&]() {
        long v = std::lround(noise(rng) + 40.0 * std::sin(0.7 * double(taken)) + burst);
        return int8_t(v < -128 ? -128 : (v > 127 ? 127 : v));
      };
      int8_t i = part();
      int8_t q = part();
      ifm::Tags tags;
      tags.mark = mark_wait || edge;
      tags.apply = tag_first && n == 0;
      mark_wait = false;
      expected.push_back(model.step(i, q, tags, staged, no_cmd));
      ++taken;
      bench.sample(i, q, strobe, 3 + int(rng() % 3));
    }
  };

  // The first apply shortens the statistics window. It tags sample 0, which starts a window.
  words.stat_cfg = 8;
  expect(bench.write(LAO_IFM_STAT_CFG, words.stat_cfg) == RESP_OKAY, "STAT_CFG write", 0, 0);
  expect(bench.write(LAO_IFM_CTRL, LAO_IFM_CTRL_APPLY) == RESP_OKAY, "apply", 0, 0);
  expect_read(bench, LAO_IFM_STATUS, LAO_IFM_STATUS_APPLY_PENDING, RESP_OKAY, "STATUS pending");
  resp = bench.write(LAO_IFM_CTRL, LAO_IFM_CTRL_APPLY);
  expect(resp == RESP_SLVERR, "second apply while pending", resp, RESP_SLVERR);
  staged = ifm::clamp_cfg(words, num_notch, lookahead);
  run(3 * lookahead + 500, true);

  // dropped sample: the strobe level is held, so no edge is lost with it
  bench.sample(5, 5, strobe, 1);
  bench.sample(7, 7, strobe, 1);
  for (int n = 0; n < 4; ++n) bench.tick();
  {
    ifm::Tags tags;
    tags.mark = mark_wait;
    mark_wait = false;
    expected.push_back(model.step(5, 5, tags, staged, no_cmd));
    ++taken;
  }

  // The second apply changes the gain in mid-stream.
  words.out_gain = LAO_IFM_OUT_GAIN_WORD(200, 14);
  expect(bench.write(LAO_IFM_OUT_GAIN, words.out_gain) == RESP_OKAY, "OUT_GAIN write", 0, 0);
  expect(bench.write(LAO_IFM_CTRL, LAO_IFM_CTRL_APPLY) == RESP_OKAY, "second apply", 0, 0);
  staged = ifm::clamp_cfg(words, num_notch, lookahead);
  run(5000, true);

  // The third apply sets the largest gain, so that most samples clip.
  words.out_gain = LAO_IFM_OUT_GAIN_WORD(255, 7);
  expect(bench.write(LAO_IFM_OUT_GAIN, words.out_gain) == RESP_OKAY, "OUT_GAIN write", 0, 0);
  expect(bench.write(LAO_IFM_CTRL, LAO_IFM_CTRL_APPLY) == RESP_OKAY, "third apply", 0, 0);
  staged = ifm::clamp_cfg(words, num_notch, lookahead);
  run(1000, true);
  for (int n = 0; n < 60; ++n) bench.tick();

  // OUTPUT AGAINST THE MODEL
  auto& outs = bench.outs();
  expect(outs.size() == expected.size(), "output sample count", uint32_t(outs.size()),
         uint32_t(expected.size()));
  size_t compared = 0;
  while (!outs.empty() && !expected.empty()) {
    OutSample seen = outs.front();
    ifm::OutStage::Out want = expected.front();
    outs.pop_front();
    expected.pop_front();
    if (seen.i != want.i || seen.q != want.q || seen.strobe != want.mark) {
      char what[64];
      std::snprintf(what, sizeof what, "output sample %zu (i, q, strobe)", compared);
      expect(false, what, (uint32_t(uint8_t(seen.i)) << 16) | (uint32_t(uint8_t(seen.q)) << 8) |
             seen.strobe, (uint32_t(uint8_t(want.i)) << 16) | (uint32_t(uint8_t(want.q)) << 8) |
             want.mark);
    }
    ++compared;
  }

  // STATUS, OVERRUN AND SNAPSHOTS AT A QUIET STREAM
  expect_read(bench, LAO_IFM_STATUS, 0, RESP_OKAY, "STATUS after the apply left");
  expect_read(bench, LAO_IFM_OVERRUN_COUNT, 1, RESP_OKAY, "OVERRUN_COUNT");
  uint32_t sticky = bench.read(LAO_IFM_STICKY, &resp);
  expect((sticky & LAO_IFM_STICKY_OVERRUN) != 0, "STICKY overrun", sticky, LAO_IFM_STICKY_OVERRUN);
  const auto& snaps = model.snapshots();
  expect_read(bench, LAO_IFM_SNAP_SEQ, uint32_t(snaps.size()), RESP_OKAY, "SNAP_SEQ");
  if (!snaps.empty()) {
    const ifm::Snapshot& last = snaps.back();
    expect_read(bench, LAO_IFM_SNAP_IN_POWER, last.in_power, RESP_OKAY, "SNAP_IN_POWER");
    expect_read(bench, LAO_IFM_SNAP_OUT_POWER, last.out_power, RESP_OKAY, "SNAP_OUT_POWER");
    expect_read(bench, LAO_IFM_SNAP_CLIP, last.clip, RESP_OKAY, "SNAP_CLIP");
    expect_read(bench, LAO_IFM_SNAP_HITS, last.hits, RESP_OKAY, "SNAP_HITS");
    expect_read(bench, LAO_IFM_SNAP_PULSES, last.pulses, RESP_OKAY, "SNAP_PULSES");
    expect_read(bench, LAO_IFM_SNAP_BLANKED, last.blanked, RESP_OKAY, "SNAP_BLANKED");
    expect_read(bench, LAO_IFM_SNAP_DUTY, last.duty, RESP_OKAY, "SNAP_DUTY");
    for (int k = 0; k < num_notch; ++k) {
      expect_read(bench, LAO_IFM_SNAP_SAT(k), last.sat[size_t(k)], RESP_OKAY, "SNAP_SAT");
    }
  } else {
    expect(false, "model snapshots", 0, 1);
  }
  uint32_t irq_status = bench.read(LAO_IFM_IRQ_STATUS, &resp);
  expect((irq_status & (LAO_IFM_IRQ_OVERRUN | LAO_IFM_IRQ_SNAPSHOT)) ==
             (LAO_IFM_IRQ_OVERRUN | LAO_IFM_IRQ_SNAPSHOT),
         "IRQ_STATUS overrun and snapshot", irq_status, LAO_IFM_IRQ_OVERRUN | LAO_IFM_IRQ_SNAPSHOT);
  expect(!bench.irq(), "irq with nothing enabled", bench.irq(), 0);
  bench.write(LAO_IFM_IRQ_ENABLE, LAO_IFM_IRQ_OVERRUN);
  bench.tick();
  expect(bench.irq(), "irq with overrun enabled", bench.irq(), 1);
  bench.write(LAO_IFM_IRQ_STATUS, LAO_IFM_IRQ_OVERRUN);
  bench.tick();
  expect(!bench.irq(), "irq after the W1C clear", bench.irq(), 0);

  if (errors != 0 || compared == 0) {
    std::printf("FAIL ifm-regs-smoke seed %d: %d mismatches, %zu samples compared\n", seed, errors,
                compared);
    return 1;
  }
  uint32_t hits = 0, blanked = 0, clips = 0;
  for (const auto& snap : snaps) {
    hits += snap.hits;
    blanked += snap.blanked;
    clips += snap.clip;
  }
  std::printf("PASS ifm-regs-smoke seed %d: %zu samples compared, %zu snapshots, %u hits, "
              "%u blanked, %u clipped\n", seed, compared, snaps.size(), hits, blanked, clips);
  return 0;
}
