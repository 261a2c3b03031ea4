#include <algorithm>
#include <functional>
#include <memory>
#include <set>
#include <vector>

#include "lao_test_util.h"

using tb::Bench;
using tb::Expect;

namespace {

// `skip` lists registers that the accesses from E0 of the exit have changed.
void check_reset_values(Bench& bench, const char* when, const std::set<uint32_t>& skip = {}) {
  auto check_page = [&](uint32_t base, const std::vector<tests::Register>& table) {
    for (const auto& reg : table) {
      if (!reg.check_reset || skip.count(base + reg.offset)) continue;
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
  const unsigned chan = std::min(3u, bench.build.channels() - 1);
  bench.write_ok(LAO_IRQ_ENABLE, LAO_IRQ_COMPLETION);
  bench.check(!bench.dut->irq, "irq high with no status set");
  bench.command(chan, 0, 0x51, Expect::rejected(LAO_RSN_RESERVED));
  bench.wait_for([&] { return bench.records.all_complete(); }, 2000, "reserved-opcode completion");
  bench.run(4);
  bench.check(bench.dut->irq, "irq low after a completion with the completion bit enabled");
  bench.check(bench.read(LAO_IRQ_STATUS) & LAO_IRQ_COMPLETION, "completion status bit clear");
  bench.write_ok(LAO_IRQ_STATUS, LAO_IRQ_COMPLETION);
  bench.run(4);
  bench.check(!bench.dut->irq, "irq high after the status bit was cleared");
  bench.check(!(bench.read(LAO_IRQ_STATUS) & LAO_IRQ_COMPLETION), "completion bit not cleared");
  const uint32_t last = bench.read(LAO_CH_BASE(chan) + LAO_CH_LAST_STATUS);
  bench.check(LAO_LAST_TAG(last) == 0x51 && LAO_LAST_OPCODE(last) == 0 &&
                  LAO_LAST_COMPLETION(last) == LAO_REJECTED &&
                  LAO_LAST_REASON(last) == LAO_RSN_RESERVED,
              "LAST_STATUS 0x%08x after a reserved opcode", last);
  bench.check(bench.read(LAO_CH_BASE(chan) + LAO_CH_CPL_COUNT) == 1, "CPL_COUNT after one completion");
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

// ACCESSES FROM E0 OF A RESET EXIT
// Every request is presented from E0, the first edge with rst_n high. Addresses must be taken at
// exactly E3, write data not before E3, and samples and strobe edges count from E2.
struct FirstAccess {
  tb::AxilOpPtr write, read;
  tb::AxiBurstPtr burst, fetch;
  std::vector<uint64_t> words;
  uint32_t time_load = 0;
};

struct SamplePattern {
  std::vector<bool> valid;   // from E0
  std::vector<bool> strobe;  // from E0
  uint32_t samples;          // taken from E2 on
  uint32_t marks;
};

const SamplePattern kPatterns[] = {
    {{true, true, false}, {false, true, false}, 0, 0},
    {{false, false, true}, {false, false, true}, 1, 1},
    {{true, true, true}, {true, false, false}, 1, 0},
};

FirstAccess post_first_access(Bench& bench, const SamplePattern& pattern) {
  FirstAccess access;
  bench.axil.zero_gap_next = true;
  bench.axi.zero_gap_next = true;
  bench.axil.ready_probability = 1.0;
  bench.axi.ready_probability = 1.0;
  bench.sink.ready_probability = 1.0;
  access.time_load = static_cast<uint32_t>(bench.rng());
  access.write = bench.axil.post_write(LAO_TIME_LOAD_LO, access.time_load);
  access.read = bench.axil.post_read(LAO_ID);
  access.words = {bench.rng()};
  const unsigned chan = static_cast<unsigned>(bench.rng() % bench.build.channels());
  access.burst = bench.axi.post_write(LAO_CODE_ADDR(chan, 2, 3), access.words, {}, 5);
  access.fetch = bench.axi.post_read(LAO_CODE_ADDR(0, 0, 0), 1, 6);
  bench.samples.forced.assign(pattern.valid.begin(), pattern.valid.end());
  bench.samples.forced_strobe.assign(pattern.strobe.begin(), pattern.strobe.end());
  return access;
}

void check_first_access(Bench& bench, const FirstAccess& access, const SamplePattern& pattern) {
  bench.wait_op(access.write);
  bench.wait_op(access.read);
  bench.wait_burst(access.burst);
  bench.wait_burst(access.fetch);

  const uint64_t e3 = bench.reset_release_cycle + 3;
  auto edge = [&](uint64_t cycle) {
    return static_cast<long long>(cycle) - static_cast<long long>(bench.reset_release_cycle);
  };
  bench.check(access.write->aw_cycle == e3, "AXI4-Lite AW taken at E%lld, expected E3",
              edge(access.write->aw_cycle));
  bench.check(access.write->w_cycle >= e3, "AXI4-Lite W taken at E%lld, before E3",
              edge(access.write->w_cycle));
  bench.check(access.read->aw_cycle == e3, "AXI4-Lite AR taken at E%lld, expected E3",
              edge(access.read->aw_cycle));
  bench.check(access.burst->aw_cycle == e3, "AXI4 AW taken at E%lld, expected E3",
              edge(access.burst->aw_cycle));
  bench.check(access.burst->w_first_cycle >= e3, "AXI4 W taken at E%lld, before E3",
              edge(access.burst->w_first_cycle));
  bench.check(access.fetch->aw_cycle == e3, "AXI4 AR taken at E%lld, expected E3",
              edge(access.fetch->aw_cycle));
  bench.check(access.write->resp == 0 && access.read->resp == 0 &&
                  access.read->rdata == LAO_ID_VALUE,
              "first register access answered %u/%u with ID 0x%08x", access.write->resp,
              access.read->resp, access.read->rdata);
  bench.check(access.burst->bresp == 0 && access.fetch->rresp.size() == 1 &&
                  access.fetch->rresp[0] == 0,
              "first code access answered %u/%u", access.burst->bresp,
              access.fetch->rresp.empty() ? 9u : access.fetch->rresp[0]);
  bench.check(bench.read(LAO_TIME_LOAD_LO) == access.time_load, "first register write lost");

  bench.run(16);
  const uint32_t time = bench.read(LAO_TIME_LO);
  bench.check(time == pattern.samples && bench.read(LAO_TIME_HI) == 0,
              "receiver time %u after the first edges, %u samples taken from E2", time,
              pattern.samples);
  const uint32_t marks = bench.read(LAO_MEAS_COUNT);
  bench.check(marks == pattern.marks, "MEAS_COUNT %u after the first edges, %u strobe edges from E2",
              marks, pattern.marks);
  const uint32_t status = bench.read(LAO_IRQ_STATUS) & ~LAO_IRQ_MEAS_DONE;
  bench.check(status == 0, "IRQ_STATUS 0x%03x after the first edges", status);
  bench.check(bench.samples.sent == pattern.samples, "driver counted %llu samples, %u expected",
              static_cast<unsigned long long>(bench.samples.sent), pattern.samples);

  const unsigned chan = (access.burst->addr >> 13) & 0x1F;
  auto readback = bench.axi.post_read(LAO_CODE_ADDR(chan, 2, 3), 1, 7);
  bench.wait_burst(readback);
  bench.check(readback->rdata.size() == 1 && readback->rdata[0] == access.words[0],
              "first code write reads back 0x%016llx",
              readback->rdata.empty() ? 0ull : static_cast<unsigned long long>(readback->rdata[0]));
}

// A reset of `length` cycles with the accesses presented from E0 of its exit.
void reset_with_first_access(Bench& bench, unsigned length, const SamplePattern& pattern) {
  bench.samples.spacing = 0;
  bench.set_reset(true);
  bench.run(length);
  bench.samples.sent = 0;
  const FirstAccess access = post_first_access(bench, pattern);
  bench.set_reset(false);
  check_first_access(bench, access, pattern);
}

// RESET IN MID-TRAFFIC
// Traffic on one port at a time or on all, then a reset at a random point inside it.
enum Traffic { REGISTERS = 1, CODES = 2, STREAM = 4, SAMPLES = 8 };

void reset_under_traffic(Bench& bench, unsigned round, unsigned traffic) {
  const unsigned channels = bench.build.channels();
  bench.sink.ready_probability = 0.3;
  bench.axil.ready_probability = 0.7;
  bench.axi.ready_probability = 0.7;

  // every interrupt source enabled, so irq is high when a completion or an overrun comes in
  bench.write_ok(LAO_IRQ_ENABLE, 0x1FF);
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
  if (traffic & SAMPLES) {
    bench.samples.spacing = 1 + static_cast<unsigned>(bench.rng() % 3);
    for (uint64_t n = 1; n < 40; n += 7) bench.samples.strobe_samples.insert(bench.samples.sent + n);
  }

  const uint64_t delay = 10 + bench.rng() % 120;
  bench.run(delay);
  const unsigned length = 3 + static_cast<unsigned>(bench.rng() % 6);
  bench.note("reset of %u cycles after %llu cycles of traffic %u, irq %u", length,
             static_cast<unsigned long long>(delay), traffic, bench.dut->irq);
  const unsigned overdue = bench.records.overdue_at_reset;
  reset_with_first_access(bench, length, kPatterns[round % 3]);
  bench.samples.strobe_samples.clear();
  bench.check(bench.records.overdue_at_reset == overdue, "a completion due before the reset was lost");

  // nothing more leaves the ports with nothing requested
  for (unsigned n = 0; n < 40; ++n) {
    bench.step();
    bench.check(!bench.dut->s_axil_bvalid && !bench.dut->s_axil_rvalid && !bench.dut->s_axi_bvalid &&
                    !bench.dut->s_axi_rvalid && !bench.dut->m_axis_tvalid && !bench.dut->irq,
                "a response, record or interrupt after reset with nothing requested");
  }
  check_reset_values(bench, "after reset in traffic",
                     {LAO_TIME_LO, LAO_TIME_HI, LAO_TIME_LOAD_LO, LAO_MEAS_COUNT, LAO_DC_EST,
                      LAO_IRQ_STATUS});
}

// RECORDS AT RESET
// Completions held in the output FIFO by a stalled stream are discarded by a reset and never sent
// afterwards. A completion that was due before the reset and never came must fail the test, which
// the checker is shown to do on an injected expectation.
void records_at_reset(Bench& bench) {
  bench.sink.ready_probability = 0.0;
  const unsigned channels = bench.build.channels();
  const unsigned count = channels < 6 ? channels : 6;
  std::vector<tb::AxilOpPtr> writes;
  for (unsigned chan = 0; chan < count; ++chan) {
    writes.push_back(bench.post_command(chan, 0, static_cast<uint8_t>(0xA0 + chan),
                                        Expect::rejected(LAO_RSN_RESERVED)));
  }
  for (const auto& op : writes) {
    bench.wait_op(op);
    bench.check(op->resp == 0, "CMD write answered %u", op->resp);
  }
  bench.run(300);
  bench.check(bench.dut->m_axis_tvalid, "no completion waiting with the stream held off");

  const unsigned discarded = bench.records.discarded_at_reset;
  const unsigned overdue = bench.records.overdue_at_reset;
  bench.reset(3);
  bench.check(bench.records.discarded_at_reset - discarded == count,
              "%u completions discarded by the reset, %u were waiting",
              bench.records.discarded_at_reset - discarded, count);
  bench.check(bench.records.overdue_at_reset == overdue, "completions lost before the reset");
  bench.sink.ready_probability = 1.0;
  const uint64_t records = bench.records.record_count;
  bench.run(500);
  bench.check(bench.records.record_count == records, "%llu records sent after the reset",
              static_cast<unsigned long long>(bench.records.record_count - records));
  for (unsigned chan = 0; chan < count; ++chan) {
    bench.check(bench.read(LAO_CH_BASE(chan) + LAO_CH_CPL_COUNT) == 0,
                "channel %u CPL_COUNT not cleared by the reset", chan);
  }

  // a prompt completion, written long ago and never sent
  auto lost = std::make_shared<tb::AxilOp>();
  lost->write = true;
  lost->aw_done = lost->w_done = lost->done = true;
  lost->accept_cycle = bench.cycle - 1000;
  bench.records.expect_command(1, 0, 0x5A, Expect::rejected(LAO_RSN_RESERVED), lost);
  const unsigned muted = bench.muted_errors;
  bench.mute_errors(true);
  bench.set_reset(true);
  bench.step();
  bench.mute_errors(false);
  bench.run(2);
  bench.set_reset(false);
  bench.check(bench.records.overdue_at_reset == overdue + 1 && bench.muted_errors == muted + 1,
              "a completion due before the reset and never sent passed unnoticed");
  bench.run(8);
}

// TRANSFERS AT E0 OF AN ENTRY
// Each handshake gets a reset of its own, entered so that the handshake completes at E0. The ports
// close from E1. A transfer that completed there is kept, and one whose response was still to come
// is abandoned.
uint64_t enter_reset(Bench& bench) {
  bench.set_reset(true);
  bench.step();
  return bench.reset_entry_cycle;
}

void leave_reset(Bench& bench) {
  bench.run(3);
  bench.set_reset(false);
  bench.run(8);
}

// Waits until the outputs after an edge let the next edge complete the handshake.
void wait_handshake(Bench& bench, const std::function<bool()>& ready, const char* what) {
  if (!bench.wait_for(ready, 3000, what)) bench.fatal("no handshake to place at E0");
}

void check_ports_quiet(Bench& bench, const char* when) {
  for (unsigned n = 0; n < 40; ++n) {
    bench.step();
    bench.check(!bench.dut->s_axil_bvalid && !bench.dut->s_axil_rvalid && !bench.dut->s_axi_bvalid &&
                    !bench.dut->s_axi_rvalid && !bench.dut->m_axis_tvalid,
                "a response or record after %s", when);
  }
}

uint64_t read_code(Bench& bench, uint32_t addr) {
  auto fetch = bench.axi.post_read(addr, 1, 3);
  bench.wait_burst(fetch);
  bench.check(!fetch->aborted && fetch->rresp.size() == 1 && fetch->rresp[0] == 0,
              "code read of 0x%05x not answered OKAY", addr);
  return fetch->rdata.empty() ? 0 : fetch->rdata[0];
}

void write_code(Bench& bench, uint32_t addr, uint64_t word) {
  auto burst = bench.axi.post_write(addr, {word}, {}, 4);
  bench.wait_burst(burst);
  bench.check(!burst->aborted && burst->bresp == 0, "code write of 0x%05x not answered OKAY", addr);
}

void register_transfers_at_entry(Bench& bench) {
  Vlao_top* dut = bench.dut;

  // AW and W taken at E0, so the B response is abandoned and the register is reset
  const uint32_t value = static_cast<uint32_t>(bench.rng()) | 1;
  wait_handshake(bench, [&] { return dut->s_axil_awready && dut->s_axil_wready; }, "AXI4-Lite AW and W ready");
  auto write = bench.axil.post_write(LAO_TIME_LOAD_LO, value);
  uint64_t e0 = enter_reset(bench);
  bench.check(write->aw_done && write->w_done && write->aw_cycle == e0 && write->w_cycle == e0,
              "AXI4-Lite AW and W not both taken at E0 (%d%d)", write->aw_done, write->w_done);
  bench.check(write->aborted, "AXI4-Lite write taken at E0 was answered");
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4-Lite write taken at E0");
  bench.check(bench.read(LAO_TIME_LOAD_LO) == 0, "TIME_LOAD_LO kept a write taken at E0 over the reset");

  // AR taken at E0, so the read data is abandoned
  wait_handshake(bench, [&] { return dut->s_axil_arready; }, "AXI4-Lite AR ready");
  auto read = bench.axil.post_read(LAO_ID);
  e0 = enter_reset(bench);
  bench.check(read->aw_done && read->aw_cycle == e0, "AXI4-Lite AR not taken at E0");
  bench.check(read->aborted, "AXI4-Lite read taken at E0 was answered");
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4-Lite read taken at E0");

  // B completes at E0
  write = bench.axil.post_write(LAO_TIME_LOAD_LO, value);
  wait_handshake(bench, [&] { return write->w_done && write->aw_done && dut->s_axil_bvalid; },
                 "AXI4-Lite B");
  e0 = enter_reset(bench);
  bench.check(write->done && !write->aborted && write->done_cycle == e0 && write->resp == 0,
              "AXI4-Lite B not taken OKAY at E0 (done %d, aborted %d, resp %u)", write->done,
              write->aborted, write->resp);
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4-Lite B taken at E0");

  // R completes at E0 with the register's value
  read = bench.axil.post_read(LAO_ID);
  wait_handshake(bench, [&] { return read->aw_done && dut->s_axil_rvalid; }, "AXI4-Lite R");
  e0 = enter_reset(bench);
  bench.check(read->done && !read->aborted && read->done_cycle == e0 && read->resp == 0 &&
                  read->rdata == LAO_ID_VALUE,
              "AXI4-Lite R at E0: done %d, aborted %d, resp %u, ID 0x%08x", read->done,
              read->aborted, read->resp, read->rdata);
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4-Lite R taken at E0");
}

// Code memory is not reset. A code write whose B completed at E0 must be in the memory after the
// reset, and one that was abandoned leaves each word either old or new.
void code_transfers_at_entry(Bench& bench) {
  Vlao_top* dut = bench.dut;
  const unsigned chan = static_cast<unsigned>(bench.rng() % bench.build.channels());
  const uint32_t addr = LAO_CODE_ADDR(chan, 1, 5);
  uint64_t old_word = bench.rng();
  uint64_t new_word = ~old_word;
  write_code(bench, addr, old_word);

  // AW taken at E0
  wait_handshake(bench, [&] { return dut->s_axi_awready; }, "AXI4 AW ready");
  auto burst = bench.axi.post_write(addr, {new_word}, {}, 5);
  uint64_t e0 = enter_reset(bench);
  bench.check(burst->aw_done && burst->aw_cycle == e0, "AXI4 AW not taken at E0");
  bench.check(burst->aborted, "AXI4 write with AW at E0 was answered");
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4 AW taken at E0");
  uint64_t word = read_code(bench, addr);
  bench.check(word == old_word || word == new_word, "code word 0x%016llx after an AW at E0",
              static_cast<unsigned long long>(word));
  bench.note("code write with AW at E0 %s", word == new_word ? "written" : "dropped");

  // W beat taken at E0, the second of two
  old_word = word;
  new_word = bench.rng();
  const std::vector<uint64_t> pair = {bench.rng(), new_word};
  const uint64_t first_old = read_code(bench, addr - 8);
  burst = bench.axi.post_write(addr - 8, pair, {}, 6);
  wait_handshake(bench, [&] { return burst->aw_done && burst->beats_sent == 1 && dut->s_axi_wready; },
                 "AXI4 second W beat");
  e0 = enter_reset(bench);
  bench.check(burst->beats_sent == 2, "AXI4 last W beat not taken at E0");
  bench.check(burst->aborted, "AXI4 write with its last beat at E0 was answered");
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4 W taken at E0");
  const uint64_t first = read_code(bench, addr - 8);
  word = read_code(bench, addr);
  bench.check((first == first_old || first == pair[0]) && (word == old_word || word == new_word),
              "code words 0x%016llx 0x%016llx after a W at E0", static_cast<unsigned long long>(first),
              static_cast<unsigned long long>(word));
  bench.note("code write with its last W at E0: first word %s, second %s",
             first == pair[0] ? "written" : "dropped", word == new_word ? "written" : "dropped");

  // B completes at E0, so the write is in the memory
  new_word = bench.rng();
  burst = bench.axi.post_write(addr, {new_word}, {}, 7);
  wait_handshake(bench, [&] { return burst->beats_sent == 1 && dut->s_axi_bvalid; }, "AXI4 B");
  e0 = enter_reset(bench);
  bench.check(burst->done && !burst->aborted && burst->done_cycle == e0 && burst->bresp == 0,
              "AXI4 B not taken OKAY at E0 (done %d, aborted %d, resp %u)", burst->done,
              burst->aborted, burst->bresp);
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4 B taken at E0");
  word = read_code(bench, addr);
  bench.check(word == new_word, "code write answered at E0 reads back 0x%016llx, wrote 0x%016llx",
              static_cast<unsigned long long>(word), static_cast<unsigned long long>(new_word));

  // AR taken at E0
  wait_handshake(bench, [&] { return dut->s_axi_arready; }, "AXI4 AR ready");
  auto fetch = bench.axi.post_read(addr, 1, 8);
  e0 = enter_reset(bench);
  bench.check(fetch->aw_done && fetch->aw_cycle == e0, "AXI4 AR not taken at E0");
  bench.check(fetch->aborted, "AXI4 read with AR at E0 was answered");
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4 AR taken at E0");

  // R completes at E0 with the word
  fetch = bench.axi.post_read(addr, 1, 9);
  wait_handshake(bench, [&] { return fetch->aw_done && dut->s_axi_rvalid; }, "AXI4 R");
  e0 = enter_reset(bench);
  bench.check(fetch->done && !fetch->aborted && fetch->done_cycle == e0 && fetch->rdata.size() == 1 &&
                  fetch->rdata[0] == new_word,
              "AXI4 R at E0: done %d, aborted %d, %zu words", fetch->done, fetch->aborted,
              fetch->rdata.size());
  leave_reset(bench);
  check_ports_quiet(bench, "an AXI4 R taken at E0");
}

// A record word taken at E0 is delivered. The rest of its record is discarded by the reset.
void stream_transfer_at_entry(Bench& bench) {
  bench.sink.ready_probability = 0.0;
  bench.post_command(0, 0, 0xB0, Expect::rejected(LAO_RSN_RESERVED));
  wait_handshake(bench, [&] { return bench.dut->m_axis_tvalid != 0; }, "a record word");
  const uint64_t words = bench.sink.words_accepted;
  const uint64_t records = bench.records.record_count;
  const unsigned cut = bench.records.packets_cut_at_reset;
  const bool last = bench.dut->m_axis_tlast;
  bench.sink.ready_probability = 1.0;
  enter_reset(bench);
  bench.check(bench.sink.words_accepted == words + 1, "record word not taken at E0");
  bench.check(last ? bench.records.record_count == records + 1
                   : bench.records.packets_cut_at_reset == cut + 1,
              "record %s at E0 not %s", last ? "end" : "word", last ? "delivered" : "cut");
  leave_reset(bench);
  check_ports_quiet(bench, "a record word taken at E0");
  bench.check(bench.sink.words_accepted == words + 1, "record words sent after the reset");
}

void transfers_at_entry(Bench& bench) {
  bench.axil.max_gap = 0;
  bench.axi.max_gap = 0;
  bench.axil.ready_probability = 1.0;
  bench.axi.ready_probability = 1.0;
  bench.sink.ready_probability = 1.0;
  register_transfers_at_entry(bench);
  code_transfers_at_entry(bench);
  stream_transfer_at_entry(bench);
  bench.axil.max_gap = 3;
  bench.axi.max_gap = 3;
}

}  // namespace

LAO_TEST(top_reset, "top-reset") {
  bench.check_reset_timing = true;
  bench.reset(3 + bench.rng() % 8);
  bench.run(8);
  check_reset_values(bench, "after power-up reset");
  check_read_write(bench);
  check_unmapped(bench);
  check_interrupt(bench);
  check_overrun(bench);

  const unsigned traffic[] = {REGISTERS, CODES, STREAM, SAMPLES, REGISTERS | CODES | STREAM | SAMPLES};
  for (unsigned round = 0; round < 10; ++round) reset_under_traffic(bench, round, traffic[round % 5]);
  for (unsigned length : {3u, 4u, 8u}) {
    for (const auto& pattern : kPatterns) reset_with_first_access(bench, length, pattern);
  }
  records_at_reset(bench);
  transfers_at_entry(bench);

  bench.reset(3);
  tests::drain_commands(bench, 0xEE);
}
