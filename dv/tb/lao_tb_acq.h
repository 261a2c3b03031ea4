#ifndef LAO_TB_ACQ_H
#define LAO_TB_ACQ_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "Vlao_top.h"
#include "lao_acq_model.h"

namespace tb {

class Bench;

// Acquisition record as sent on the stream
struct AcqRecord {
  unsigned chan = 0;
  uint64_t cycle = 0;
  uint64_t time_at = 0;
  uint16_t chip = 0;
  uint32_t frac = 0;
  int32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint16_t peak = 0;
  uint16_t second = 0;
  unsigned delay = 0;
  unsigned bin = 0;
  bool detected = false;
  bool range_error = false;
  uint8_t tag = 0;
};

AcqRecord decode_acq(const std::vector<uint64_t>& words, uint64_t cycle);

// Handoff expected from the model, as the channel must start with it
struct AcqHandoff {
  unsigned chan = 0;
  uint8_t tag = 0;
  uint64_t time_at = 0;
  uint32_t chip = 0;
  uint32_t frac = 0;
  int32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint32_t code_len = 0;
};

// ACQUISITION SCOREBOARD
// Shadows what software wrote (staging registers, intake settings, codes) from the port
// handshakes, keeps the 4-bit samples the intake issues, runs the acquisition model on the
// engine's capture times when a result is taken, and compares every acquisition record with it.
class AcqScoreboard {
 public:
  explicit AcqScoreboard(Bench& bench);

  void sample_ports(const Vlao_top* dut, bool in_reset);
  void on_capture(uint64_t time);
  void on_result(unsigned chan, uint8_t tag);
  void on_ack(unsigned chan);
  void on_record(const AcqRecord& record);
  void on_status(unsigned chan, uint8_t tag, uint8_t opcode);

  uint64_t receiver_time() const { return time_; }
  unsigned captures_seen() const { return captures_seen_; }
  unsigned loads_in_flight() const { return loads_in_flight_; }  // results taken after a time load
  unsigned compared() const { return compared_; }
  unsigned mismatches() const { return mismatches_; }
  const std::vector<AcqHandoff>& handoffs() const { return handoffs_; }
  const std::vector<lao::AcqResult>& expected() const { return expected_; }

  // phase, rate and epoch count a channel started by a handoff holds on sample t
  static void handoff_phase(const AcqHandoff& handoff, uint64_t t, uint32_t& chip, uint32_t& frac,
                            uint32_t& epochs);

 private:
  struct Request {
    lao::AcqRequest request;
    lao::AcqCodes codes;
    uint64_t posted = 0;             // sample ordinal when the CMD write was answered
    unsigned loads = 0;              // TIME_LOAD writes accepted before then
  };
  struct Answer {
    std::shared_ptr<lao::AcqModel> model;
    bool complete = false;           // model could run
    uint64_t taken = 0;              // receiver time of the result handshake
    bool time_loaded = false;        // a TIME_LOAD write was accepted while the acquire was in flight
  };
  struct LiteWrite {
    uint32_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0;
  };
  struct Burst {
    uint32_t addr = 0;
    unsigned beats = 0;
    std::vector<uint64_t> data;
    std::vector<uint8_t> strb;
  };

  Bench& bench_;

  // register shadow
  std::array<std::array<uint32_t, 64>, 32> page_{};
  uint32_t intake_ctrl_ = 0;
  uint64_t time_load_ = 0;
  std::deque<uint32_t> lite_aw_;
  std::deque<std::pair<uint32_t, uint8_t>> lite_w_;
  std::deque<LiteWrite> lite_b_;
  void reset_registers();
  void apply_lite(const LiteWrite& write);

  // code memory shadow
  std::array<std::array<std::array<uint64_t, 256>, 4>, 32> primary_{};
  std::array<std::array<std::array<uint64_t, 2>, 4>, 32> secondary_{};
  std::deque<Burst> bursts_;
  std::deque<std::pair<uint64_t, uint8_t>> beats_;
  void apply_burst(const Burst& burst);
  lao::AcqCodes pilot_codes(unsigned chan, unsigned code, uint32_t length, uint32_t sec_len) const;

  // intake
  // The history is kept in sample order across time loads. Each segment gives the receiver time
  // of its first sample, so a capture time maps back to a sample of the history.
  struct Segment {
    uint64_t ordinal = 0;
    uint64_t time = 0;
  };
  unsigned edges_out_of_reset_ = 0;
  int32_t dc_i_ = 0, dc_q_ = 0;
  bool time_load_armed_ = false;
  uint64_t time_ = 0;                // receiver time of the next sample
  uint64_t ordinal_ = 0;             // samples taken since reset
  unsigned load_writes_ = 0;         // TIME_LOAD writes accepted since reset
  std::deque<Segment> segments_;
  uint64_t history_first_ = 0;       // ordinal of the oldest sample kept
  std::vector<int8_t> history_i_, history_q_;
  void take_sample(int8_t i, int8_t q);
  void trim();
  bool ordinal_of(uint64_t time, uint64_t& ordinal) const;

  // searches
  std::array<std::deque<Request>, 32> requests_;
  std::array<std::deque<Answer>, 32> answers_;
  std::vector<uint64_t> captures_;
  unsigned captures_seen_ = 0;
  unsigned loads_in_flight_ = 0;
  bool ack_since_result_ = false;
  unsigned compared_ = 0;
  unsigned mismatches_ = 0;
  std::vector<AcqHandoff> handoffs_;
  std::vector<lao::AcqResult> expected_;
  void clear();
};

}  // namespace tb

#endif
