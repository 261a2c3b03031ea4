#include "lao_tb_records.h"

#include <cstdio>
#include <string>

#include "lao_tb.h"

namespace tb {

Header decode_header(uint64_t word) {
  Header header;
  header.type = LAO_HDR_TYPE(word);
  header.reserved = static_cast<unsigned>(word >> 56) & 0xFu;
  header.length = LAO_HDR_LEN(word);
  header.chan = LAO_HDR_CHAN(word);
  header.gen = LAO_HDR_GEN(word);
  header.seq = LAO_HDR_SEQ(word);
  return header;
}

std::array<uint8_t, 4> unpack_sec(uint32_t field) {
  std::array<uint8_t, 4> sec;
  for (unsigned k = 0; k < 4; ++k) sec[k] = (field >> (7 * k)) & 0x7F;
  return sec;
}

static int32_t tap_value(Bench& bench, uint32_t word, const char* what, unsigned tap) {
  const int32_t value = static_cast<int32_t>(word);
  bench.check(value >= -(1 << 27) && value < (1 << 27),
              "dump tap %u %s 0x%08x is not a sign-extended 28-bit sum", tap, what, word);
  return value;
}

void RecordChecker::on_packet(const std::vector<uint64_t>& words, uint64_t cycle) {
  const Header header = decode_header(words[0]);
  ++record_count;
  ++record_count_by_type[header.type];

  // header and sequence
  bench_.check(header.reserved == 0, "record header reserved bits 0x%x", header.reserved);
  bench_.check(header.length == words.size(), "record type %u length field %u, packet of %zu words",
               header.type, header.length, words.size());
  bench_.check(header.chan < bench_.build.channels(), "record type %u for channel %u",
               header.type, header.chan);
  if (seq_started_) {
    bench_.check(header.seq == next_seq_, "record sequence %u, expected %u", header.seq,
                 next_seq_);
  } else {
    bench_.check(header.seq == 0, "first record after reset has sequence %u", header.seq);
  }
  seq_started_ = true;
  next_seq_ = header.seq + 1;
  if (header.length != words.size() || header.chan >= 32) return;

  const unsigned chan = header.chan;
  switch (header.type) {
    case LAO_REC_DUMP: {
      bench_.check(words.size() == 4 + bench_.build.taps(), "dump record of %zu words",
                   words.size());
      if (words.size() != 4 + bench_.build.taps()) return;
      DumpRecord record;
      record.header = header;
      record.cycle = cycle;
      record.time = words[1];
      record.count = words[2] & 0xFFFFF;
      record.first = (words[2] >> 20) & 1;
      record.sat = (words[2] >> 21) & 1;
      record.sec_wipe = (words[2] >> 22) & 1;
      record.sec = unpack_sec(static_cast<uint32_t>(words[2] >> 32) & 0xFFFFFFF);
      record.carr_freq = static_cast<int32_t>(words[3]);
      record.code_rate = static_cast<uint32_t>(words[3] >> 32);
      for (size_t n = 4; n < words.size(); ++n) {
        record.tap_i.push_back(tap_value(bench_, static_cast<uint32_t>(words[n]), "I", n - 4));
        record.tap_q.push_back(tap_value(bench_, static_cast<uint32_t>(words[n] >> 32), "Q", n - 4));
      }
      if (keep_dumps) dumps[chan].push_back(record);
      break;
    }
    case LAO_REC_MEAS: {
      bench_.check(words.size() == 7, "measurement record of %zu words", words.size());
      if (words.size() != 7) return;
      MeasRecord record;
      record.header = header;
      record.cycle = cycle;
      record.time = words[1];
      record.carr_phase = static_cast<uint32_t>(words[2]);
      record.carr_cycles = static_cast<uint32_t>(words[2] >> 32);
      record.frac = static_cast<uint32_t>(words[3]);
      record.chip = (words[3] >> 32) & 0x3FFF;
      record.carr_freq = static_cast<int32_t>(words[4]);
      record.code_rate = static_cast<uint32_t>(words[4] >> 32);
      record.epochs = static_cast<uint32_t>(words[5]);
      record.sec = unpack_sec(static_cast<uint32_t>(words[5] >> 32) & 0xFFFFFFF);
      record.cn0 = words[6] & 0xFFFF;
      record.state = (words[6] >> 16) & 3;
      record.mode = (words[6] >> 18) & 3;
      record.sec_wipe = (words[6] >> 20) & 1;
      meas[chan].push_back(record);
      break;
    }
    case LAO_REC_STATUS: {
      bench_.check(words.size() == 3, "status record of %zu words", words.size());
      if (words.size() != 3) return;
      StatusRecord record;
      record.header = header;
      record.cycle = cycle;
      record.tag = words[1] & 0xFF;
      record.opcode = (words[1] >> 8) & 0xF;
      record.completion = (words[1] >> 12) & 0xF;
      record.reason = (words[1] >> 16) & 0xF;
      record.count = static_cast<uint32_t>(words[1] >> 32);
      record.time = words[2];
      status[chan].push_back(record);
      on_status(record);
      break;
    }
    case LAO_REC_SYMBOL:
      bench_.check(words.size() == 5, "symbol record of %zu words", words.size());
      break;
    case LAO_REC_EVENT: {
      bench_.check(words.size() == 3, "event record of %zu words", words.size());
      if (words.size() != 3) return;
      EventRecord record;
      record.header = header;
      record.cycle = cycle;
      record.time = words[1];
      record.event = words[2] & 0xFF;
      record.value = static_cast<uint32_t>(words[2] >> 32);
      bench_.check(record.event >= LAO_EVT_LOCK && record.event <= LAO_EVT_LATE_UPDATE,
                   "event record with event %u", record.event);
      events[chan].push_back(record);
      break;
    }
    case LAO_REC_ACQ: {
      bench_.check(bench_.build.acq, "acquisition record in a build without the engine");
      bench_.check(words.size() == 6, "acquisition record of %zu words", words.size());
      if (words.size() != 6) return;
      const AcqRecord record = decode_acq(words, cycle);
      acq[chan].push_back(record);
      bench_.acq.on_record(record);
      break;
    }
    default:
      bench_.check(false, "record of unknown type %u", header.type);
  }
}

void RecordChecker::expect_command(unsigned chan, uint8_t opcode, uint8_t tag,
                                   const Expect& expect, const AxilOpPtr& op) {
  PendingCommand command;
  command.tag = tag;
  command.opcode = opcode;
  command.expect = expect;
  command.op = op;
  command.stream_busy = stream_busy_cycles;
  commands_[chan].push_back(command);
}

void RecordChecker::on_status(const StatusRecord& record) {
  const unsigned chan = record.header.chan;
  ++completions[chan];
  bench_.acq.on_status(chan, record.tag, record.opcode);
  bench_.check(record.count == completions[chan], "channel %u status record count %u, expected %u",
               chan, record.count, completions[chan]);
  // A CMD write whose response has not arrived yet may still turn out to be a queue-full
  // rejection, so the completion is matched by tag past such entries.
  prune();
  auto& queue = commands_[chan];
  size_t match = 0;
  while (match < queue.size() && queue[match].tag != record.tag) ++match;
  if (match == queue.size()) {
    bench_.check(false, "channel %u completion (tag %u opcode %u) with no command outstanding",
                 chan, record.tag, record.opcode);
    return;
  }
  for (size_t n = 0; n < match; ++n) {
    bench_.check(!queue[n].op->done, "channel %u tag %u completed before tag %u", chan,
                 record.tag, queue[n].tag);
  }
  const PendingCommand command = queue[match];
  queue.erase(queue.begin() + static_cast<long>(match));
  bench_.check(command.op->aw_done && command.op->w_done,
               "channel %u tag %u completed before its CMD write was accepted", chan, record.tag);
  bench_.check(record.tag == command.tag && record.opcode == command.opcode,
               "channel %u completion for tag %u opcode %u, expected tag %u opcode %u", chan,
               record.tag, record.opcode, command.tag, command.opcode);
  if (command.expect.completion >= 0) {
    bench_.check(record.completion == command.expect.completion &&
                     (command.expect.reason < 0 || record.reason == command.expect.reason),
                 "channel %u tag %u opcode %u completed %u reason %u, expected %d reason %d", chan,
                 record.tag, record.opcode, record.completion, record.reason,
                 command.expect.completion, command.expect.reason);
  }
  bench_.check(!command.expect.not_rejected || record.completion != LAO_REJECTED,
               "channel %u tag %u opcode %u rejected with reason %u", chan, record.tag,
               record.opcode, record.reason);
  bench_.check(record.completion <= LAO_FAILED && record.reason <= LAO_RSN_HANDOFF_LATE,
               "channel %u completion %u reason %u out of encoding", chan, record.completion,
               record.reason);

  const uint64_t start_cycle = bound_start(chan, command);
  const uint64_t allowed = allowed_cycles(chan, command);
  if (command.expect.prompt) {
    bench_.check(record.cycle - start_cycle <= allowed,
                 "channel %u tag %u completed after %llu cycles, bound %llu", chan, record.tag,
                 static_cast<unsigned long long>(record.cycle - start_cycle),
                 static_cast<unsigned long long>(allowed));
  }
  last_completion_cycle_[chan] = record.cycle;
  last_completion_busy_[chan] = stream_busy_cycles;
}

// The bound runs from the later of the CMD write and the previous completion, and grows by
// every cycle in which the stream had a word waiting.
uint64_t RecordChecker::bound_start(unsigned chan, const PendingCommand& command) const {
  return std::max(command.op->accept_cycle, last_completion_cycle_[chan]);
}

uint64_t RecordChecker::allowed_cycles(unsigned chan, const PendingCommand& command) const {
  const uint64_t start_busy = std::max(command.stream_busy, last_completion_busy_[chan]);
  return evaluation_bound + bound_margin + (stream_busy_cycles - start_busy);
}

void RecordChecker::on_reset() {
  // Runs after E0 of the entry, the last edge at which a record can leave.
  const uint64_t last_edge = bench_.cycle - 1;
  prune();
  for (unsigned chan = 0; chan < commands_.size(); ++chan) {
    bool head = true;
    for (const auto& command : commands_[chan]) {
      const auto& op = command.op;
      if (!op->aw_done || !op->w_done || !op->done) {
        ++abandoned_at_reset;
        continue;
      }
      // Only the head of a channel's queue is timed, since the others wait for it.
      const bool timed = head && command.expect.prompt;
      head = false;
      if (timed && last_edge - bound_start(chan, command) > allowed_cycles(chan, command)) {
        ++overdue_at_reset;
        bench_.check(false,
                     "channel %u tag %u opcode %u was due %llu cycles after its CMD write and had "
                     "not completed when reset began %llu cycles after it",
                     chan, command.tag, command.opcode,
                     static_cast<unsigned long long>(allowed_cycles(chan, command)),
                     static_cast<unsigned long long>(last_edge - bound_start(chan, command)));
      } else {
        ++discarded_at_reset;
      }
    }
  }
  if (bench_.sink.mid_packet()) ++packets_cut_at_reset;

  for (auto& queue : dumps) queue.clear();
  for (auto& queue : meas) queue.clear();
  for (auto& queue : events) queue.clear();
  for (auto& queue : status) queue.clear();
  seq_started_ = false;
  next_seq_ = 0;
  for (auto& queue : commands_) queue.clear();
  completions.fill(0);
  last_completion_cycle_.fill(0);
  last_completion_busy_.fill(0);
}

void RecordChecker::set_expect(unsigned chan, uint8_t tag, const Expect& expect) {
  for (auto& command : commands_[chan]) {
    if (command.tag == tag) {
      command.expect = expect;
      return;
    }
  }
  bench_.check(false, "channel %u tag %u is not outstanding", chan, tag);
}

void RecordChecker::prune() {
  for (auto& queue : commands_) {
    for (size_t n = 0; n < queue.size();) {
      const auto& op = queue[n].op;
      if (op->done && (op->aborted || op->resp != 0)) {
        queue.erase(queue.begin() + static_cast<long>(n));
      } else {
        ++n;
      }
    }
  }
}

bool RecordChecker::all_complete() {
  prune();
  for (const auto& queue : commands_) {
    if (!queue.empty()) return false;
  }
  return true;
}

void RecordChecker::check_all_complete() {
  prune();
  for (unsigned chan = 0; chan < 32; ++chan) {
    for (const auto& command : commands_[chan]) {
      bench_.check(false, "channel %u tag %u opcode %u never completed", chan, command.tag,
                   command.opcode);
    }
    commands_[chan].clear();
  }
}

// MEASUREMENT STATUS

unsigned RecordChecker::check_meas_status(unsigned chan, const std::vector<lao::Dump>& dumps,
                                          const std::vector<lao::Report>& reports,
                                          const std::map<unsigned, uint8_t>& mode_by_gen,
                                          uint64_t report_lag) {
  struct Timed {
    uint8_t gen;
    lao::ReportKind kind;
    uint32_t value;
    uint64_t end;  // sample after the last one of the dump behind the report
  };
  std::vector<Timed> timed;
  for (const auto& report : reports) {
    if (report.chan != static_cast<int>(chan)) continue;
    if (report.kind != lao::REPORT_LOCK && report.kind != lao::REPORT_LOSS &&
        report.kind != lao::REPORT_CN0) {
      continue;
    }
    const lao::Dump* dump = nullptr;
    for (const auto& candidate : dumps) {
      if (candidate.chan == report.chan && candidate.gen == report.gen &&
          candidate.time == report.time) {
        dump = &candidate;
        break;
      }
    }
    if (!dump) {
      bench_.check(false, "channel %u report of kind %d at %llu has no model dump", chan,
                   report.kind, static_cast<unsigned long long>(report.time));
      continue;
    }
    timed.push_back({report.gen, report.kind, report.value, dump->time + dump->count});
  }

  struct Status {
    bool cn0_known;
    uint16_t cn0;
    uint8_t state;
  };
  unsigned checked = 0;
  for (const auto& record : meas[chan]) {
    const unsigned gen = record.header.gen;
    const auto mode = mode_by_gen.find(gen);
    bench_.check(mode != mode_by_gen.end() && record.mode == mode->second,
                 "channel %u measurement at %llu: mode %u, generation %u commanded %d", chan,
                 static_cast<unsigned long long>(record.time), record.mode, gen,
                 mode == mode_by_gen.end() ? -1 : mode->second);

    // The C/N0 before the generation's first estimate is not specified. The value left by an
    // earlier generation and the reset value 0 are both taken.
    uint16_t carried = 0;
    for (const auto& report : timed) {
      if (report.gen < gen && report.kind == lao::REPORT_CN0) carried = static_cast<uint16_t>(report.value);
    }

    Status status{false, 0, LAO_PULL_IN};
    std::vector<Status> candidates;
    bool matched = false;
    auto consider = [&](const Status& candidate) {
      candidates.push_back(candidate);
      const bool cn0_ok = candidate.cn0_known
                              ? record.cn0 == candidate.cn0
                              : (record.cn0 == carried || record.cn0 == 0);
      matched = matched || (cn0_ok && record.state == candidate.state);
    };
    const uint64_t early = record.time > report_lag ? record.time - report_lag : 0;
    bool open = true;
    for (const auto& report : timed) {
      if (report.gen != gen) continue;
      if (report.end > early && open) {
        consider(status);
        open = false;
      }
      if (report.end > record.time + report_lag) break;
      if (report.kind == lao::REPORT_CN0) {
        status.cn0_known = true;
        status.cn0 = static_cast<uint16_t>(report.value);
      } else {
        status.state = report.kind == lao::REPORT_LOCK ? LAO_TRACKING : LAO_PULL_IN;
      }
      if (!open) consider(status);
    }
    if (open) consider(status);

    if (!matched) {
      std::string seen;
      for (const auto& candidate : candidates) {
        char text[48];
        std::snprintf(text, sizeof text, " (%s%u, %u)", candidate.cn0_known ? "" : "carried ",
                      candidate.cn0_known ? candidate.cn0 : carried, candidate.state);
        seen += text;
      }
      bench_.check(false,
                   "channel %u measurement at %llu generation %u: C/N0 %u state %u, model "
                   "(C/N0, state) one of%s",
                   chan, static_cast<unsigned long long>(record.time), gen, record.cn0,
                   record.state, seen.c_str());
    }
    ++checked;
  }
  return checked;
}

}  // namespace tb
