#include <vector>

#include "lao_test_util.h"

using tb::Bench;
using tb::Expect;

namespace {

void check_reset_values(Bench& bench, const char* when) {
  auto check_page = [&](uint32_t base, const std::vector<tests::Register>& table) {
    for (const auto& reg : table) {
      if (!reg.check_reset) continue;
      uint32_t value = 0;
      const uint8_t resp = bench.read(base + reg.offset, value);
      bench.check(resp == 0 && value == reg.reset, "%s: %s at 0x%04x reads 0x%08x resp %u, reset 0x%08x",
                  when, reg.name, base + reg.offset, value, resp, reg.reset);
    }
  };
  tests::check_build(bench);
  check_page(0, tests::global_registers());
  check_page(0, tests::intake_bins());
  if (bench.build.acq) check_page(0, tests::acq_registers());
  for (unsigned chan = 0; chan < bench.build.channels(); ++chan) {
    check_page(LAO_CH_BASE(chan), tests::channel_registers());
  }
}

// Every RW register takes random data under a random strobe and reads back the merge.
void check_read_write(Bench& bench) {
  struct Target {
    uint32_t addr;
    uint32_t mask;
    uint32_t value;
  };
  std::vector<Target> targets;
  for (const auto& reg : tests::global_registers()) {
    if (reg.access == tests::RW) targets.push_back({reg.offset, reg.mask, reg.reset});
  }
  for (unsigned chan = 0; chan < bench.build.channels(); ++chan) {
    for (const auto& reg : tests::channel_registers()) {
      if (reg.access == tests::RW) {
        targets.push_back({LAO_CH_BASE(chan) + reg.offset, reg.mask, reg.reset});
      }
    }
  }

  for (unsigned pass = 0; pass < 3; ++pass) {
    for (auto& target : targets) {
      const uint32_t data = static_cast<uint32_t>(bench.rng());
      const uint8_t strb = pass == 0 ? 0xF : bench.rng() & 0xF;
      const uint8_t resp = bench.write(target.addr, data, strb);
      bench.check(resp == 0, "write to 0x%04x answered %u", target.addr, resp);
      const uint32_t lanes = tests::strobe_mask(strb);
      target.value = ((target.value & ~lanes) | (data & lanes)) & target.mask;
    }
    for (const auto& target : targets) {
      const uint32_t value = bench.read(target.addr) & target.mask;
      bench.check(value == target.value, "0x%04x reads 0x%08x after writes, expected 0x%08x",
                  target.addr, value, target.value);
    }
  }

  // read-only and write-only registers keep their values
  bench.check(bench.write(LAO_ID, 0) == 0, "write to ID not answered OKAY");
  bench.check(bench.read(LAO_ID) == LAO_ID_VALUE, "write to ID changed it");
  bench.check(bench.write(LAO_CTRL, 0) == 0, "write of 0 to CTRL not answered OKAY");
  bench.check(bench.read(LAO_CTRL) == 0, "CTRL does not read 0");
  bench.check(bench.read(LAO_CH_BASE(0) + LAO_CH_CMD) == 0, "CMD does not read 0");
}

void check_unmapped(Bench& bench) {
  std::vector<uint32_t> addresses = {0x00C, 0x02C, 0x04C, 0x0FC, 0x130, 0x1FC, 0x208, 0xFFC};
  if (!bench.build.acq) {
    addresses.push_back(LAO_ACQ_STATUS);
    addresses.push_back(LAO_ACQ_COUNT);
  }
  for (unsigned chan = 0; chan < bench.build.channels(); chan += 5) {
    for (uint32_t offset : {0x78u, 0x7Cu, 0x84u, 0x8Cu, 0xA0u, 0xFCu}) {
      addresses.push_back(LAO_CH_BASE(chan) + offset);
    }
  }
  for (unsigned chan = bench.build.channels(); chan < 48; chan += 3) {
    addresses.push_back(LAO_CH_BASE(chan) + LAO_CH_CODE_LEN);
    addresses.push_back(LAO_CH_BASE(chan) + LAO_CH_CMD);
  }
  addresses.push_back(0x3FFC);

  // Pages beyond the build alias onto real channels if the decode drops address bits.
  const uint32_t marker = 0x1234;
  for (unsigned chan = 0; chan < bench.build.channels(); ++chan) {
    bench.write_ok(LAO_CH_BASE(chan) + LAO_CH_ST_CODE_CHIP, marker);
  }
  for (uint32_t addr : addresses) {
    uint32_t data = 0xFFFFFFFF;
    uint8_t resp = bench.read(addr, data);
    bench.check(resp == 2 && data == 0, "read of unmapped 0x%04x answered %u with 0x%08x", addr,
                resp, data);
    resp = bench.write(addr, 0x0000002A, static_cast<uint8_t>(bench.rng() | 1));
    bench.check(resp == 2, "write to unmapped 0x%04x answered %u", addr, resp);
  }
  for (unsigned chan = 0; chan < bench.build.channels(); ++chan) {
    const uint32_t value = bench.read(LAO_CH_BASE(chan) + LAO_CH_ST_CODE_CHIP);
    bench.check(value == marker, "channel %u ST_CODE_CHIP 0x%x after unmapped writes", chan, value);
  }
  bench.records.check_all_complete();
}

void check_interrupt(Bench& bench) {
  bench.write_ok(LAO_IRQ_ENABLE, LAO_IRQ_COMPLETION);
  bench.check(!bench.dut->irq, "irq high with no status set");
  bench.command(3, 0, 0x51, Expect::rejected(LAO_RSN_RESERVED));
  bench.wait_for([&] { return bench.records.all_complete(); }, 2000, "reserved-opcode completion");
  bench.run(4);
  bench.check(bench.dut->irq, "irq low after a completion with the completion bit enabled");
  bench.check(bench.read(LAO_IRQ_STATUS) & LAO_IRQ_COMPLETION, "completion status bit clear");
  bench.write_ok(LAO_IRQ_STATUS, LAO_IRQ_COMPLETION);
  bench.run(4);
  bench.check(!bench.dut->irq, "irq high after the status bit was cleared");
  bench.check(!(bench.read(LAO_IRQ_STATUS) & LAO_IRQ_COMPLETION), "completion bit not cleared");
  const uint32_t last = bench.read(LAO_CH_BASE(3) + LAO_CH_LAST_STATUS);
  bench.check(LAO_LAST_TAG(last) == 0x51 && LAO_LAST_OPCODE(last) == 0 &&
                  LAO_LAST_COMPLETION(last) == LAO_REJECTED &&
                  LAO_LAST_REASON(last) == LAO_RSN_RESERVED,
              "LAST_STATUS 0x%08x after a reserved opcode", last);
  bench.check(bench.read(LAO_CH_BASE(3) + LAO_CH_CPL_COUNT) == 1, "CPL_COUNT after one completion");
  bench.write_ok(LAO_IRQ_ENABLE, 0);
}

// Bursts of four are absorbed by the intake; a sample every cycle overruns it, and every sample
// is either issued or counted as dropped.
void check_overrun(Bench& bench) {
  const uint32_t time_before = bench.read(LAO_TIME_LO);
  for (unsigned burst = 0; burst < 20; ++burst) {
    for (unsigned n = 0; n < 16; ++n) bench.samples.forced.push_back(n < 4);
  }
  bench.run(20 * 16 + 20);
  bench.check(bench.read(LAO_OVERRUN_COUNT) == 0, "overrun on bursts of four samples");
  bench.check(bench.read(LAO_TIME_LO) - time_before == 80, "receiver time after 80 samples");

  const unsigned flood = 120;
  const uint32_t time_start = bench.read(LAO_TIME_LO);
  for (unsigned n = 0; n < flood; ++n) bench.samples.forced.push_back(true);
  bench.run(flood + 40);
  const uint32_t dropped = bench.read(LAO_OVERRUN_COUNT);
  const uint32_t issued = bench.read(LAO_TIME_LO) - time_start;
  bench.check(dropped + issued == flood, "%u samples issued and %u dropped of %u", issued, dropped,
              flood);
  bench.check(issued >= flood / 3 && issued <= flood / 3 + 6, "%u of %u back-to-back samples issued",
              issued, flood);
  bench.check(bench.read(LAO_STICKY) & LAO_STICKY_OVERRUN, "overrun sticky flag clear");
  bench.check(bench.read(LAO_IRQ_STATUS) & LAO_IRQ_OVERRUN, "overrun status bit clear");
  bench.write_ok(LAO_OVERRUN_COUNT, 0x1234);
  bench.run(8);
  bench.check(bench.read(LAO_OVERRUN_COUNT) == 0, "OVERRUN_COUNT not cleared by a write");
  bench.check(!(bench.read(LAO_STICKY) & LAO_STICKY_OVERRUN), "overrun sticky flag not cleared");
  bench.write_ok(LAO_STICKY, LAO_STICKY_OVERRUN);
  bench.check(!(bench.read(LAO_STICKY) & LAO_STICKY_OVERRUN), "overrun sticky flag not cleared by W1C");
  bench.write_ok(LAO_IRQ_STATUS, LAO_IRQ_OVERRUN);
  bench.check(!(bench.read(LAO_IRQ_STATUS) & LAO_IRQ_OVERRUN), "overrun status bit not cleared by W1C");
}

// Traffic on one or all of the bus ports, then a reset at a random point inside it.
enum Traffic { REGISTERS = 1, CODES = 2, STREAM = 4 };

void reset_under_traffic(Bench& bench, unsigned round, unsigned traffic) {
  const unsigned channels = bench.build.channels();
  bench.sink.ready_probability = 0.3;

  if (traffic & CODES) {
    std::vector<uint64_t> words(64);
    for (auto& word : words) word = bench.rng();
    const unsigned chan = static_cast<unsigned>(bench.rng() % channels);
    bench.axi.post_write(LAO_CODE_ADDR(chan, round % 4, 0), words, {}, 1);
    bench.axi.post_read(LAO_CODE_ADDR(chan, 0, 0), 128, 2);
  }
  for (unsigned n = 0; n < 12; ++n) {
    const unsigned target = static_cast<unsigned>(bench.rng() % channels);
    if (traffic & STREAM) {
      bench.post_command(target, 0, static_cast<uint8_t>(n), Expect::rejected(LAO_RSN_RESERVED));
    }
    if (traffic & REGISTERS) {
      bench.axil.post_write(LAO_CH_BASE(target) + LAO_CH_CODE_LEN, 77);
      bench.axil.post_read(LAO_CH_BASE(target) + LAO_CH_STATE);
    }
  }
  bench.samples.spacing = 3;

  const uint64_t delay = 10 + bench.rng() % 120;
  bench.run(delay);
  const unsigned length = 1 + static_cast<unsigned>(bench.rng() % 6);
  bench.note("reset of %u cycles after %llu cycles of traffic", length,
             static_cast<unsigned long long>(delay));
  bench.samples.spacing = 0;
  bench.reset(length);
  bench.sink.ready_probability = 1.0;

  // the ports stay idle after reset with nothing requested
  for (unsigned n = 0; n < 40; ++n) {
    bench.step();
    bench.check(!bench.dut->s_axil_bvalid && !bench.dut->s_axil_rvalid && !bench.dut->s_axi_bvalid &&
                    !bench.dut->s_axi_rvalid && !bench.dut->m_axis_tvalid,
                "a response or record after reset with nothing requested");
  }
  check_reset_values(bench, "after reset in traffic");
}

// Requests wait at every port as reset ends and must be taken in the first cycle.
void first_cycle_access(Bench& bench, unsigned length) {
  bench.set_reset(true);
  bench.run(length);
  bench.axil.zero_gap_next = true;
  bench.axi.zero_gap_next = true;
  auto write = bench.axil.post_write(LAO_TIME_LOAD_LO, 0xCAFEF00D);
  auto read = bench.axil.post_read(LAO_ID);
  std::vector<uint64_t> words = {0x0123456789ABCDEFull};
  auto burst = bench.axi.post_write(LAO_CODE_ADDR(1, 2, 3), words, {}, 5);
  auto fetch = bench.axi.post_read(LAO_CODE_ADDR(0, 0, 0), 1, 6);
  bench.sink.ready_probability = 1.0;
  bench.set_reset(false);
  bench.samples.forced = {true};
  bench.wait_op(write);
  bench.wait_op(read);
  bench.wait_burst(burst);
  bench.wait_burst(fetch);

  const uint64_t first = bench.reset_release_cycle;
  bench.check(write->accept_cycle == first, "AXI4-Lite write taken %llu cycles after reset",
              static_cast<unsigned long long>(write->accept_cycle - first));
  bench.check(read->accept_cycle == first, "AXI4-Lite read taken %llu cycles after reset",
              static_cast<unsigned long long>(read->accept_cycle - first));
  bench.check(burst->aw_cycle == first, "AXI4 write address taken %llu cycles after reset",
              static_cast<unsigned long long>(burst->aw_cycle - first));
  bench.check(fetch->aw_cycle == first, "AXI4 read address taken %llu cycles after reset",
              static_cast<unsigned long long>(fetch->aw_cycle - first));
  bench.check(write->resp == 0 && read->resp == 0 && read->rdata == LAO_ID_VALUE,
              "first-cycle register access answered %u/%u with ID 0x%08x", write->resp,
              read->resp, read->rdata);
  bench.check(burst->bresp == 0 && fetch->rresp.size() == 1 && fetch->rresp[0] == 0,
              "first-cycle code access answered %u/%u", burst->bresp,
              fetch->rresp.empty() ? 9u : fetch->rresp[0]);
  bench.check(bench.read(LAO_TIME_LOAD_LO) == 0xCAFEF00D, "first-cycle write lost");

  // the sample given in the first cycle has been issued
  bench.run(16);
  const uint32_t time = bench.read(LAO_TIME_LO);
  bench.check(time == 1 && bench.read(LAO_TIME_HI) == 0,
              "receiver time %u after one sample in the first cycle", time);

  auto readback = bench.axi.post_read(LAO_CODE_ADDR(1, 2, 3), 1, 7);
  bench.wait_burst(readback);
  bench.check(readback->rdata.size() == 1 && readback->rdata[0] == words[0],
              "first-cycle code write reads back 0x%016llx",
              readback->rdata.empty() ? 0ull : static_cast<unsigned long long>(readback->rdata[0]));
}

}  // namespace

LAO_TEST(top_reset, "top-reset") {
  bench.reset(3 + bench.rng() % 8);
  bench.run(8);
  check_reset_values(bench, "after power-up reset");
  check_read_write(bench);
  check_unmapped(bench);
  check_interrupt(bench);
  check_overrun(bench);

  const unsigned traffic[] = {REGISTERS, CODES, STREAM, REGISTERS | CODES | STREAM};
  for (unsigned round = 0; round < 8; ++round) reset_under_traffic(bench, round, traffic[round % 4]);
  for (unsigned length : {1u, 2u, 5u}) first_cycle_access(bench, length);

  bench.reset(2);
  tests::drain_commands(bench, 0xEE);
}
