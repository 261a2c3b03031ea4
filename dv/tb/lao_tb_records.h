#ifndef LAO_TB_RECORDS_H
#define LAO_TB_RECORDS_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "lao_model.h"
#include "lao_tb_acq.h"
#include "lao_tb_agents.h"

namespace tb {

class Bench;

// RECORD LAYOUTS
struct Header {
  unsigned type = 0;
  unsigned reserved = 0;
  unsigned length = 0;
  unsigned chan = 0;
  unsigned gen = 0;
  uint32_t seq = 0;
};

struct DumpRecord {
  Header header;
  uint64_t cycle = 0;
  uint64_t time = 0;
  uint32_t count = 0;
  bool first = false;
  bool sat = false;
  bool sec_wipe = false;
  std::array<uint8_t, 4> sec{};
  int32_t carr_freq = 0;
  uint32_t code_rate = 0;
  std::vector<int32_t> tap_i, tap_q;  // present taps in tap order
};

struct StatusRecord {
  Header header;
  uint64_t cycle = 0;
  uint8_t tag = 0;
  uint8_t opcode = 0;
  uint8_t completion = 0;
  uint8_t reason = 0;
  uint32_t count = 0;
  uint64_t time = 0;
};

struct MeasRecord {
  Header header;
  uint64_t cycle = 0;
  uint64_t time = 0;
  uint32_t carr_phase = 0;
  uint32_t carr_cycles = 0;
  uint32_t frac = 0;
  uint16_t chip = 0;
  int32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint32_t epochs = 0;
  std::array<uint8_t, 4> sec{};
  uint16_t cn0 = 0;
  uint8_t state = 0;
  uint8_t mode = 0;
  bool sec_wipe = false;
};

struct EventRecord {
  Header header;
  uint64_t cycle = 0;
  uint64_t time = 0;
  uint8_t event = 0;
  uint32_t value = 0;
};

Header decode_header(uint64_t word);
std::array<uint8_t, 4> unpack_sec(uint32_t field);

// COMMAND EXPECTATIONS
struct Expect {
  int completion = -1;  // -1 accepts any
  int reason = -1;
  bool prompt = false;  // must complete within the evaluation bound
  bool not_rejected = false;
  static Expect done() { return Expect{0, 0, false, false}; }
  static Expect rejected(int reason) { return Expect{1, reason, true, false}; }
  static Expect superseded() { return Expect{2, 0, false, false}; }
  static Expect failed(int reason) { return Expect{3, reason, false, false}; }
  static Expect accepted() { return Expect{-1, -1, false, true}; }
  Expect& now() {
    prompt = true;
    return *this;
  }
};

struct PendingCommand {
  uint8_t tag = 0;
  uint8_t opcode = 0;
  Expect expect;
  AxilOpPtr op;               // the CMD write
  uint64_t stream_busy = 0;  // stream busy-cycle count when posted
};

// RECORD CHECKER
// Parses every packet, checks layout and sequence numbers, matches status records to commands
// and keeps the other records for the test to compare.
class RecordChecker {
 public:
  explicit RecordChecker(Bench& bench) : bench_(bench) {}

  void on_packet(const std::vector<uint64_t>& words, uint64_t cycle);
  void on_reset();  // called before the agents drop their transfers
  void expect_command(unsigned chan, uint8_t opcode, uint8_t tag, const Expect& expect,
                      const AxilOpPtr& op);
  void prune();
  void set_expect(unsigned chan, uint8_t tag, const Expect& expect);
  bool all_complete();
  unsigned pending(unsigned chan) const { return static_cast<unsigned>(commands_[chan].size()); }
  void check_all_complete();

  // Checks the C/N0, state and mode fields of a channel's measurement records against the loop
  // model's reports and the mode commanded for each generation, and returns the records checked.
  // A report reaches control a while after its dump ends, so a record may show the status from
  // before or after any report whose dump ended within `report_lag` samples of its sample.
  unsigned check_meas_status(unsigned chan, const std::vector<lao::Dump>& dumps,
                             const std::vector<lao::Report>& reports,
                             const std::map<unsigned, uint8_t>& mode_by_gen,
                             uint64_t report_lag = 4096);

  uint64_t stream_busy_cycles = 0;  // cycles with tvalid high, kept by the bench
  unsigned evaluation_bound = 64;
  unsigned bound_margin = 24;       // pipeline from evaluation to the stream port

  std::array<std::deque<DumpRecord>, 32> dumps;
  std::array<std::deque<MeasRecord>, 32> meas;
  std::array<std::deque<EventRecord>, 32> events;
  std::array<std::deque<StatusRecord>, 32> status;  // every status record seen
  std::array<std::deque<AcqRecord>, 32> acq;
  std::array<uint32_t, 32> completions{};           // per channel since reset
  uint64_t record_count = 0;
  uint64_t record_count_by_type[16] = {};
  bool keep_dumps = true;

  // Reset discards every record not yet sent. A completion whose CMD write was answered OKAY and
  // that was still within its bound is counted as discarded; one past its bound is an error.
  unsigned discarded_at_reset = 0;
  unsigned overdue_at_reset = 0;
  unsigned abandoned_at_reset = 0;   // CMD writes not answered before the reset
  unsigned packets_cut_at_reset = 0;

 private:
  Bench& bench_;
  bool seq_started_ = false;
  uint32_t next_seq_ = 0;
  std::array<std::deque<PendingCommand>, 32> commands_;
  std::array<uint64_t, 32> last_completion_cycle_{};
  std::array<uint64_t, 32> last_completion_busy_{};
  void on_status(const StatusRecord& record);
  uint64_t allowed_cycles(unsigned chan, const PendingCommand& command) const;
  uint64_t bound_start(unsigned chan, const PendingCommand& command) const;
};

}  // namespace tb

#endif
