#include <map>
#include <vector>

#include "lao_test_util.h"

using tb::AxiBurstPtr;
using tb::Bench;
using tb::Expect;

namespace {

// Shadow of the code memory, word address to contents, for words written in this test.
class CodeShadow {
 public:
  explicit CodeShadow(Bench& bench) : bench_(bench) {}

  AxiBurstPtr write(uint32_t addr, const std::vector<uint64_t>& data,
                    const std::vector<uint8_t>& strb) {
    auto burst = bench_.axi.post_write(addr, data, strb, static_cast<uint8_t>(bench_.rng() & 0xF));
    pending_.push_back({burst, true});
    return burst;
  }

  // Applies a completed OKAY burst to the shadow, in the order the bursts were posted.
  void settle() {
    while (!pending_.empty() && pending_.front().burst->done) {
      const auto& burst = pending_.front().burst;
      if (pending_.front().expect_ok) {
        bench_.check(burst->bresp == 0, "code write at 0x%05x answered %u", burst->addr,
                     burst->bresp);
      }
      if (burst->bresp == 0) {
        for (size_t beat = 0; beat < burst->data.size(); ++beat) {
          const uint32_t word = burst->addr + 8 * static_cast<uint32_t>(beat);
          const uint64_t lanes = tests::strobe_mask64(burst->strb[beat]);
          auto found = memory_.find(word);
          if (found == memory_.end() && lanes != ~0ull) continue;
          const uint64_t old = found == memory_.end() ? 0 : found->second;
          memory_[word] = (old & ~lanes) | (burst->data[beat] & lanes);
        }
      }
      pending_.erase(pending_.begin());
    }
  }

  void check_read(const AxiBurstPtr& burst) {
    for (size_t beat = 0; beat < burst->rdata.size(); ++beat) {
      const uint32_t word = burst->addr + 8 * static_cast<uint32_t>(beat);
      bench_.check(burst->rresp[beat] == 0, "code read at 0x%05x answered %u", word,
                   burst->rresp[beat]);
      auto found = memory_.find(word);
      if (found == memory_.end()) continue;
      bench_.check(burst->rdata[beat] == found->second,
                   "code word 0x%05x reads 0x%016llx, written 0x%016llx", word,
                   static_cast<unsigned long long>(burst->rdata[beat]),
                   static_cast<unsigned long long>(found->second));
      ++words_checked;
    }
  }

  bool known(uint32_t word) const { return memory_.count(word) != 0; }
  uint64_t words_checked = 0;

 private:
  struct Pending {
    AxiBurstPtr burst;
    bool expect_ok;
  };
  Bench& bench_;
  std::map<uint32_t, uint64_t> memory_;
  std::vector<Pending> pending_;
};

uint32_t random_code_address(Bench& bench, unsigned& max_beats) {
  const unsigned channels = bench.build.channels();
  if (bench.rng() % 4 == 0) {
    // secondary codes: one 2 KiB page holds every channel
    const unsigned first = static_cast<unsigned>(bench.rng() % (channels * 8));
    max_beats = channels * 8 - first;
    return 0x40000 + 8 * first;
  }
  const unsigned chan = static_cast<unsigned>(bench.rng() % channels);
  const unsigned code = static_cast<unsigned>(bench.rng() % 4);
  const unsigned word = static_cast<unsigned>(bench.rng() % 256);
  max_beats = 256 - word;
  return LAO_CODE_ADDR(chan, code, word);
}

unsigned random_beats(Bench& bench, unsigned max_beats) {
  const unsigned pick = static_cast<unsigned>(bench.rng() % 4);
  if (pick == 0) return max_beats;
  if (pick == 1) return 1;
  return 1 + static_cast<unsigned>(bench.rng() % max_beats);
}

// Writes pipeline with writes and reads with reads; the order between a read and a write that
// overlap is free, so the test switches direction only when the port is empty.
void random_traffic(Bench& bench, CodeShadow& shadow, unsigned bursts) {
  std::vector<AxiBurstPtr> reads;
  bool reading = false;
  auto drain = [&] {
    bench.wait_for([&] { return !bench.axi.busy(); }, 100000, "code traffic to finish");
    shadow.settle();
    for (const auto& read : reads) shadow.check_read(read);
    reads.clear();
  };
  for (unsigned n = 0; n < bursts; ++n) {
    unsigned max_beats = 0;
    const uint32_t addr = random_code_address(bench, max_beats);
    const unsigned beats = random_beats(bench, max_beats);
    const bool write = bench.rng() % 3 != 0;
    if (write == reading) drain();
    reading = !write;
    if (write) {
      std::vector<uint64_t> data(beats);
      std::vector<uint8_t> strb(beats);
      const bool full = bench.rng() % 2 == 0;
      for (unsigned beat = 0; beat < beats; ++beat) {
        data[beat] = bench.rng();
        strb[beat] = full ? 0xFF : static_cast<uint8_t>(bench.rng());
      }
      shadow.write(addr, data, strb);
    } else {
      reads.push_back(bench.axi.post_read(addr, beats, static_cast<uint8_t>(bench.rng() & 0xF)));
    }
    bench.run(bench.rng() % 20);
    shadow.settle();
  }
  drain();
}

void read_back(Bench& bench, CodeShadow& shadow, uint32_t addr, unsigned beats) {
  auto burst = bench.axi.post_read(addr, beats, 3);
  bench.wait_burst(burst);
  shadow.check_read(burst);
}

void expect_error(Bench& bench, const AxiBurstPtr& burst, const char* what) {
  bench.wait_burst(burst);
  if (burst->write) {
    bench.check(burst->bresp == 2, "%s write at 0x%05x answered %u", what, burst->addr,
                burst->bresp);
    return;
  }
  bench.check(burst->rdata.size() == burst->len + 1u, "%s read returned %zu beats", what,
              burst->rdata.size());
  for (size_t beat = 0; beat < burst->rdata.size(); ++beat) {
    bench.check(burst->rresp[beat] == 2 && burst->rdata[beat] == 0,
                "%s read at 0x%05x beat %zu answered %u with 0x%016llx", what, burst->addr, beat,
                burst->rresp[beat], static_cast<unsigned long long>(burst->rdata[beat]));
  }
}

AxiBurstPtr odd_burst(bool write, uint32_t addr, unsigned beats, uint8_t size, uint8_t type,
                      Bench& bench) {
  auto burst = std::make_shared<tb::AxiBurst>();
  burst->write = write;
  burst->id = static_cast<uint8_t>(bench.rng() & 0xF);
  burst->addr = addr;
  burst->len = static_cast<uint8_t>(beats - 1);
  burst->size = size;
  burst->burst = type;
  if (write) {
    for (unsigned beat = 0; beat < beats; ++beat) {
      burst->data.push_back(bench.rng());
      burst->strb.push_back(0xFF);
    }
  }
  return bench.axi.post(burst);
}

void error_cases(Bench& bench, CodeShadow& shadow) {
  const unsigned channels = bench.build.channels();
  struct Case {
    uint32_t addr;
    unsigned beats;
    uint8_t size;
    uint8_t type;
    const char* what;
  };
  const std::vector<Case> cases = {
      {LAO_CODE_ADDR(0, 0, 0), 4, 3, 0, "FIXED"},
      {LAO_CODE_ADDR(1, 1, 8), 4, 3, 2, "WRAP"},
      {LAO_CODE_ADDR(2, 2, 16), 2, 3, 3, "reserved type"},
      {LAO_CODE_ADDR(3, 3, 0), 4, 2, 1, "4-byte size"},
      {LAO_CODE_ADDR(4, 0, 4), 2, 0, 1, "1-byte size"},
      {LAO_CODE_ADDR(5, 1, 252), 8, 3, 1, "2 KiB crossing"},
      {LAO_CODE_ADDR(6, 3, 255), 2, 3, 1, "channel crossing"},
      {LAO_SEC_ADDR(0, 0, 0) - 8, 2, 3, 1, "secondary crossing"},
      {LAO_CODE_ADDR(channels, 0, 0), 4, 3, 1, "channel beyond the build"},
      {LAO_SEC_ADDR(channels, 0, 0), 2, 3, 1, "secondary beyond the build"},
      {0x41000, 1, 3, 1, "outside the map"},
      {0xFFFF8, 1, 3, 1, "top of the map"},
  };
  for (const auto& item : cases) {
    const bool in_map = item.addr < LAO_CODE_ADDR(channels, 0, 0);
    // make the target words known so that a stray write shows
    if (in_map) {
      const uint32_t page = item.addr & ~0x7FFu;
      std::vector<uint64_t> data(256);
      for (auto& word : data) word = bench.rng();
      shadow.write(page, data, {});
      bench.wait_for([&] { return !bench.axi.busy(); }, 20000, "page fill");
      shadow.settle();
    }
    expect_error(bench, odd_burst(true, item.addr, item.beats, item.size, item.type, bench),
                 item.what);
    expect_error(bench, odd_burst(false, item.addr, item.beats, item.size, item.type, bench),
                 item.what);
    if (in_map) read_back(bench, shadow, item.addr & ~0x7FFu, 256);
  }
  bench.note("AXI4 error cases done");
}

// Starts a channel so that it leaves IDLE; the start sample lies far ahead.
void start_channel(Bench& bench, unsigned chan, uint8_t tag) {
  const uint32_t base = LAO_CH_BASE(chan);
  const uint64_t now = bench.read(LAO_TIME_LO) | (uint64_t(bench.read(LAO_TIME_HI)) << 32);
  const uint64_t start = now + 100000;
  bench.write_ok(base + LAO_CH_ST_CODE_RATE, 366153395);  // 10.23 Mchip/s at 120 Msps
  bench.write_ok(base + LAO_CH_ST_START_LO, static_cast<uint32_t>(start));
  bench.write_ok(base + LAO_CH_ST_START_HI, static_cast<uint32_t>(start >> 32));
  bench.command(chan, LAO_OP_TRACK_JOINT, tag, Expect::superseded());
  bench.wait_for([&] { return LAO_STATE_STATE(bench.read(base + LAO_CH_STATE)) == LAO_PULL_IN; },
                 2000, "channel in PULL_IN");
}

void write_to_busy_channel(Bench& bench, CodeShadow& shadow) {
  const unsigned chan = 2;
  std::vector<uint64_t> fill(64);
  for (auto& word : fill) word = bench.rng();
  shadow.write(LAO_CODE_ADDR(chan, 1, 0), fill, {});
  shadow.write(LAO_SEC_ADDR(chan, 0, 0), {bench.rng(), bench.rng()}, {});
  bench.wait_for([&] { return !bench.axi.busy(); }, 20000, "fill");
  shadow.settle();

  start_channel(bench, chan, 0x20);
  std::vector<uint64_t> data(16, 0x5A5A5A5A5A5A5A5Aull);
  expect_error(bench, bench.axi.post_write(LAO_CODE_ADDR(chan, 1, 0), data, {}, 4),
               "busy channel");
  expect_error(bench, bench.axi.post_write(LAO_SEC_ADDR(chan, 0, 0), {1, 2}, {}, 4),
               "busy channel secondary");
  read_back(bench, shadow, LAO_CODE_ADDR(chan, 1, 0), 64);
  read_back(bench, shadow, LAO_SEC_ADDR(chan, 0, 0), 2);

  // a neighbour on the same engine still loads
  shadow.write(LAO_CODE_ADDR(chan + 1, 1, 0), data, {});
  bench.wait_for([&] { return !bench.axi.busy(); }, 20000, "neighbour load");
  shadow.settle();
  read_back(bench, shadow, LAO_CODE_ADDR(chan + 1, 1, 0), 16);

  bench.command(chan, LAO_OP_RELEASE, 0x21, Expect::done().now());
  bench.wait_for([&] { return bench.records.all_complete(); }, 4000, "release");
  shadow.write(LAO_CODE_ADDR(chan, 1, 0), data, {});
  bench.wait_for([&] { return !bench.axi.busy(); }, 20000, "load after release");
  shadow.settle();
  read_back(bench, shadow, LAO_CODE_ADDR(chan, 1, 0), 16);
}

}  // namespace

LAO_TEST(top_codes, "top-codes") {
  bench.reset(4);
  bench.run(4);
  tests::check_build(bench);
  CodeShadow shadow(bench);

  // full load of a few channels with unbroken bursts, then random traffic
  for (unsigned chan : {0u, 7u, bench.build.channels() - 1}) {
    for (unsigned code = 0; code < 4; ++code) {
      std::vector<uint64_t> data(256);
      for (auto& word : data) word = bench.rng();
      shadow.write(LAO_CODE_ADDR(chan, code, 0), data, {});
    }
  }
  bench.wait_for([&] { return !bench.axi.busy(); }, 50000, "full load");
  shadow.settle();
  for (unsigned chan : {0u, 7u, bench.build.channels() - 1}) {
    for (unsigned code = 0; code < 4; ++code) read_back(bench, shadow, LAO_CODE_ADDR(chan, code, 0), 256);
  }

  for (double ready : {1.0, 0.5, 0.1}) {
    bench.axi.ready_probability = ready;
    bench.axi.max_gap = ready < 0.5 ? 6 : 2;
    random_traffic(bench, shadow, 60);
  }
  bench.axi.ready_probability = 0.7;
  bench.axi.max_gap = 3;

  error_cases(bench, shadow);
  write_to_busy_channel(bench, shadow);
  bench.check(shadow.words_checked > 3000, "only %llu code words compared",
              static_cast<unsigned long long>(shadow.words_checked));
  tests::drain_commands(bench, 0xEE);
}
