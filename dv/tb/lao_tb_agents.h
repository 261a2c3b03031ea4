#ifndef LAO_TB_AGENTS_H
#define LAO_TB_AGENTS_H

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vlao_top.h"

namespace tb {

class Bench;

// AXI4-LITE MASTER
struct AxilOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  bool aw_done = false;
  bool w_done = false;
  bool done = false;
  bool aborted = false;
  uint32_t rdata = 0;
  uint8_t resp = 0;
  uint64_t accept_cycle = 0;  // write: later of AW and W, read: AR
  uint64_t aw_cycle = 0;      // AW, or AR of a read
  uint64_t w_cycle = 0;
  uint64_t done_cycle = 0;
};
using AxilOpPtr = std::shared_ptr<AxilOp>;

class AxilMaster {
 public:
  explicit AxilMaster(Bench& bench) : bench_(bench) {}

  AxilOpPtr post_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  AxilOpPtr post_read(uint32_t addr);
  void drive(Vlao_top* dut, bool in_reset);
  void sample(Vlao_top* dut);
  void abort();
  bool busy() const;

  int max_gap = 3;              // cycles between requests on one channel
  double ready_probability = 0.7;  // bready and rready
  bool zero_gap_next = false;   // next request goes out with no gap

 private:
  Bench& bench_;
  std::deque<AxilOpPtr> aw_queue_, w_queue_, b_queue_, ar_queue_, r_queue_;
  int aw_gap_ = 0, w_gap_ = 0, ar_gap_ = 0;
  bool aw_valid_ = false, w_valid_ = false, ar_valid_ = false;
  bool bready_ = false, rready_ = false;
  bool b_stall_ = false, r_stall_ = false;
  uint8_t last_bresp_ = 0;
  uint8_t last_rresp_ = 0;
  uint32_t last_rdata_ = 0;
  int gap();
};

// AXI4 MASTER FOR CODE LOADS
struct AxiBurst {
  bool write = false;
  uint8_t id = 0;
  uint32_t addr = 0;
  uint8_t len = 0;    // beats - 1
  uint8_t size = 3;
  uint8_t burst = 1;  // INCR
  std::vector<uint64_t> data;
  std::vector<uint8_t> strb;
  bool aw_done = false;
  size_t beats_sent = 0;
  bool done = false;
  bool aborted = false;
  uint8_t bresp = 0;
  std::vector<uint64_t> rdata;
  std::vector<uint8_t> rresp;
  uint64_t aw_cycle = 0;       // AW, or AR of a read
  uint64_t w_first_cycle = 0;  // first W beat
  uint64_t done_cycle = 0;
};
using AxiBurstPtr = std::shared_ptr<AxiBurst>;

class AxiMaster {
 public:
  explicit AxiMaster(Bench& bench) : bench_(bench) {}

  AxiBurstPtr post_write(uint32_t addr, const std::vector<uint64_t>& data,
                         const std::vector<uint8_t>& strb, uint8_t id);
  AxiBurstPtr post_read(uint32_t addr, unsigned beats, uint8_t id);
  AxiBurstPtr post(const AxiBurstPtr& burst);
  void drive(Vlao_top* dut, bool in_reset);
  void sample(Vlao_top* dut);
  void abort();
  bool busy() const;
  bool write_burst_open() const { return !w_queue_.empty() && w_queue_.front()->beats_sent > 0; }

  int max_gap = 3;
  double ready_probability = 0.7;
  bool zero_gap_next = false;

 private:
  Bench& bench_;
  std::deque<AxiBurstPtr> aw_queue_, w_queue_, b_queue_, ar_queue_, r_queue_;
  int aw_gap_ = 0, w_gap_ = 0, ar_gap_ = 0;
  bool aw_valid_ = false, w_valid_ = false, ar_valid_ = false;
  bool bready_ = false, rready_ = false;
  bool b_stall_ = false, r_stall_ = false;
  uint8_t last_bid_ = 0, last_bresp_ = 0, last_rid_ = 0, last_rresp_ = 0;
  uint64_t last_rdata_ = 0;
  bool last_rlast_ = false;
  int gap();
  void take_address(std::deque<AxiBurstPtr>& queue, bool& valid, int& gap_left, uint64_t now);
  void finish(std::deque<AxiBurstPtr>& queue, uint64_t now);
};

// AXI4-STREAM SINK
class StreamSink {
 public:
  explicit StreamSink(Bench& bench) : bench_(bench) {}

  void drive(Vlao_top* dut, bool in_reset);
  void sample(Vlao_top* dut);
  void abort();
  bool mid_packet() const { return !words_.empty(); }

  double ready_probability = 1.0;  // 0 holds the stream off
  uint64_t words_accepted = 0;
  std::function<void(const std::vector<uint64_t>&, uint64_t)> on_packet;

 private:
  Bench& bench_;
  std::vector<uint64_t> words_;
  bool tready_ = false;
  bool stall_ = false;
  uint64_t last_tdata_ = 0;
  bool last_tlast_ = false;
};

// SAMPLE AND STROBE DRIVERS
class SampleDriver {
 public:
  explicit SampleDriver(Bench& bench) : bench_(bench) {}

  void drive(Vlao_top* dut, bool in_reset);
  void abort();

  // samples go out every `spacing` cycles while enabled; 0 disables
  unsigned spacing = 0;
  unsigned phase = 0;
  std::function<void(int8_t&, int8_t&)> source;
  std::function<void(int8_t, int8_t, bool)> on_sample;  // sample, measurement mark
  uint64_t sent = 0;
  uint64_t meas_marked = 0;

  // measurement strobe pin
  void strobe(unsigned high_cycles = 1) { strobe_pending_ = high_cycles; }
  void arm_mark() { mark_armed_ = true; }  // CTRL.MEAS accepted
  bool strobe_level() const { return strobe_level_; }
  std::deque<bool> forced;         // one entry per cycle, overrides the spacing
  std::deque<bool> forced_strobe;  // one entry per cycle, overrides the strobe pin
  std::set<uint64_t> strobe_samples;  // sample numbers that get a strobe edge of their own

 private:
  Bench& bench_;
  unsigned count_ = 0;
  unsigned strobe_pending_ = 0;
  bool strobe_level_ = false;
  bool strobe_prev_ = false;
  bool mark_armed_ = false;
};

}  // namespace tb

#endif
