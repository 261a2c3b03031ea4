#include "lao_tb_acq.h"

#include <algorithm>

#include "lao_model.h"
#include "lao_tb.h"

namespace tb {

namespace {

AcqScoreboard* active_scoreboard = nullptr;

constexpr unsigned kHandoffLead = 256;
constexpr uint64_t kKeepSamples = 4096;  // before an acquire is answered, for a late B response

uint64_t byte_mask(unsigned strb, unsigned bytes) {
  uint64_t mask = 0;
  for (unsigned b = 0; b < bytes; ++b) {
    if (strb & (1u << b)) mask |= 0xFFull << (8 * b);
  }
  return mask;
}

}  // namespace

AcqRecord decode_acq(const std::vector<uint64_t>& words, uint64_t cycle) {
  AcqRecord record;
  record.chan = LAO_HDR_CHAN(words[0]);
  record.cycle = cycle;
  record.time_at = words[1];
  record.chip = static_cast<uint16_t>(words[2] & 0x3FFF);
  record.frac = static_cast<uint32_t>(words[2] >> 32);
  record.carr_freq = static_cast<int32_t>(words[3]);
  record.code_rate = static_cast<uint32_t>(words[3] >> 32);
  record.peak = static_cast<uint16_t>(words[4]);
  record.second = static_cast<uint16_t>(words[4] >> 16);
  record.delay = static_cast<unsigned>((words[4] >> 32) & 0x3FF);
  record.bin = static_cast<unsigned>((words[4] >> 48) & 0x3F);
  record.detected = (words[4] >> 56) & 1;
  record.range_error = (words[4] >> 57) & 1;
  record.tag = static_cast<uint8_t>(words[5]);
  return record;
}

AcqScoreboard::AcqScoreboard(Bench& bench) : bench_(bench) {
  active_scoreboard = this;
  reset_registers();
  segments_.assign(1, Segment());
}

void AcqScoreboard::handoff_phase(const AcqHandoff& handoff, uint64_t t, uint32_t& chip, uint32_t& frac,
                                  uint32_t& epochs) {
  const unsigned __int128 total = ((unsigned __int128)handoff.chip << 32) + handoff.frac +
                                  (unsigned __int128)(t - handoff.time_at) * handoff.code_rate;
  const uint64_t chips = uint64_t(total >> 32);
  chip = uint32_t(chips % handoff.code_len);
  frac = uint32_t(total);
  epochs = uint32_t(chips / handoff.code_len);
}

// REGISTER SHADOW

void AcqScoreboard::reset_registers() {
  for (auto& page : page_) {
    page.fill(0);
    page[LAO_CH_CODE_LEN / 4] = 10230;
    page[LAO_CH_SEC_LEN / 4] = 0x64046414;
  }
  intake_ctrl_ = 0x000C0300;
  time_load_ = 0;
}

void AcqScoreboard::apply_lite(const LiteWrite& write) {
  const uint32_t mask = static_cast<uint32_t>(byte_mask(write.strb, 4));
  const auto merge = [&](uint32_t& target) { target = (target & ~mask) | (write.data & mask); };
  if (write.addr == LAO_INTAKE_CTRL) merge(intake_ctrl_);
  if (write.addr == LAO_TIME_LOAD_LO || write.addr == LAO_TIME_LOAD_HI) {
    uint32_t half = uint32_t(time_load_ >> (write.addr == LAO_TIME_LOAD_HI ? 32 : 0));
    merge(half);
    if (write.addr == LAO_TIME_LOAD_HI) {
      time_load_ = (time_load_ & 0xFFFFFFFFull) | (uint64_t(half) << 32);
    } else {
      time_load_ = (time_load_ & ~0xFFFFFFFFull) | half;
    }
  }
  if (write.addr == LAO_CTRL && (write.strb & 1) && (write.data & LAO_CTRL_TIME_LOAD)) {
    time_load_armed_ = true;
    ++load_writes_;
  }
  if (write.addr >= LAO_CH_BASE(0) && write.addr < LAO_CH_BASE(32)) {
    const unsigned chan = (write.addr - LAO_CH_BASE(0)) >> 8;
    const unsigned offset = write.addr & 0xFF;
    if (offset != LAO_CH_CMD) merge(page_[chan][offset / 4]);
  }
}

// CODE MEMORY SHADOW

void AcqScoreboard::apply_burst(const Burst& burst) {
  for (unsigned beat = 0; beat < burst.beats; ++beat) {
    const uint32_t addr = burst.addr + 8 * beat;
    const uint64_t mask = byte_mask(burst.strb[beat], 8);
    uint64_t* word = nullptr;
    if (addr < 0x40000) {
      word = &primary_[(addr >> 13) & 31][(addr >> 11) & 3][(addr >> 3) & 255];
    } else if (addr < 0x40800) {
      const uint32_t offset = addr - 0x40000;
      word = &secondary_[(offset >> 6) & 31][(offset >> 4) & 3][(offset >> 3) & 1];
    }
    if (word) *word = (*word & ~mask) | (burst.data[beat] & mask);
  }
}

lao::AcqCodes AcqScoreboard::pilot_codes(unsigned chan, unsigned code, uint32_t length,
                                         uint32_t sec_len) const {
  lao::AcqCodes codes;
  const unsigned row = chan & 31;
  const uint32_t chips = std::min<uint32_t>(length, 16384);
  codes.primary.resize(chips);
  for (uint32_t n = 0; n < chips; ++n) codes.primary[n] = (primary_[row][code][n >> 6] >> (n & 63)) & 1;
  const uint32_t sec_chips = std::min<uint32_t>(sec_len, 128);
  codes.secondary.resize(sec_chips);
  for (uint32_t n = 0; n < sec_chips; ++n) {
    codes.secondary[n] = (secondary_[row][code][n >> 6] >> (n & 63)) & 1;
  }
  return codes;
}

// PORTS

void AcqScoreboard::clear() {
  lite_aw_.clear();
  lite_w_.clear();
  lite_b_.clear();
  bursts_.clear();
  beats_.clear();
  for (auto& list : requests_) list.clear();
  for (auto& list : answers_) list.clear();
  captures_.clear();
  ack_since_result_ = false;
  dc_i_ = dc_q_ = 0;
  time_load_armed_ = false;
  time_ = 0;
  ordinal_ = 0;
  load_writes_ = 0;
  segments_.assign(1, Segment());
  history_first_ = 0;
  history_i_.clear();
  history_q_.clear();
}

void AcqScoreboard::sample_ports(const Vlao_top* dut, bool in_reset) {
  if (in_reset) {
    if (edges_out_of_reset_ != 0) {
      clear();
      reset_registers();
    }
    edges_out_of_reset_ = 0;
    return;
  }
  if (edges_out_of_reset_ < 3) ++edges_out_of_reset_;

  // sample port, taken from the third edge after reset
  if (dut->smp_valid && edges_out_of_reset_ >= 3) {
    take_sample(static_cast<int8_t>(dut->smp_i), static_cast<int8_t>(dut->smp_q));
  }

  // AXI4-Lite writes act when both halves are accepted, commands count once answered OKAY
  if (dut->s_axil_awvalid && dut->s_axil_awready) lite_aw_.push_back(dut->s_axil_awaddr);
  if (dut->s_axil_wvalid && dut->s_axil_wready) lite_w_.emplace_back(dut->s_axil_wdata, dut->s_axil_wstrb);
  while (!lite_aw_.empty() && !lite_w_.empty()) {
    LiteWrite write;
    write.addr = lite_aw_.front() & ~3u;
    write.data = lite_w_.front().first;
    write.strb = lite_w_.front().second;
    lite_aw_.pop_front();
    lite_w_.pop_front();
    apply_lite(write);
    lite_b_.push_back(write);
  }
  if (dut->s_axil_bvalid && dut->s_axil_bready && !lite_b_.empty()) {
    const LiteWrite write = lite_b_.front();
    lite_b_.pop_front();
    const bool channel = write.addr >= LAO_CH_BASE(0) && write.addr < LAO_CH_BASE(32);
    if (dut->s_axil_bresp == 0 && channel && (write.addr & 0xFF) == LAO_CH_CMD &&
        (write.strb & 1) && (write.data & 0xF) == LAO_OP_ACQUIRE) {
      const unsigned chan = (write.addr - LAO_CH_BASE(0)) >> 8;
      const auto& page = page_[chan];
      Request request;
      request.request = lao::AcqRequest::from_registers(
          chan, static_cast<uint8_t>(write.data >> 8), page[LAO_CH_ST_ACQ_SEARCH / 4],
          page[LAO_CH_ST_ACQ_START / 4], page[LAO_CH_ST_CARR_FREQ / 4], page[LAO_CH_ST_ACQ_BIN / 4],
          page[LAO_CH_ST_CODE_RATE / 4], page[LAO_CH_ST_ACQ_TEST / 4], page[LAO_CH_ST_FLAGS / 4],
          page[LAO_CH_ST_SEC_PHASE / 4], page[LAO_CH_SEC_LEN / 4], page[LAO_CH_CODE_LEN / 4]);
      request.codes = pilot_codes(chan, request.request.pilot_code(), request.request.code_len,
                                  request.request.sec_len);
      request.posted = ordinal_;
      request.loads = load_writes_;
      requests_[chan].push_back(request);
    }
  }

  // AXI4 code writes, in request order, applied when answered OKAY
  if (dut->s_axi_awvalid && dut->s_axi_awready) {
    Burst burst;
    burst.addr = dut->s_axi_awaddr;
    burst.beats = dut->s_axi_awlen + 1u;
    bursts_.push_back(burst);
  }
  if (dut->s_axi_wvalid && dut->s_axi_wready) beats_.emplace_back(dut->s_axi_wdata, dut->s_axi_wstrb);
  if (dut->s_axi_bvalid && dut->s_axi_bready && !bursts_.empty()) {
    Burst burst = bursts_.front();
    bursts_.pop_front();
    for (unsigned beat = 0; beat < burst.beats && !beats_.empty(); ++beat) {
      burst.data.push_back(beats_.front().first);
      burst.strb.push_back(beats_.front().second);
      beats_.pop_front();
    }
    burst.beats = static_cast<unsigned>(burst.data.size());
    if (dut->s_axi_bresp == 0) apply_burst(burst);
  }
}

// INTAKE

void AcqScoreboard::take_sample(int8_t i, int8_t q) {
  const int dc_shift = intake_ctrl_ & 0xF;
  const int rq_shift = (intake_ctrl_ >> 8) & 7;
  const int yi = lao::arith::dc_remove(i, dc_i_, dc_shift);
  const int yq = lao::arith::dc_remove(q, dc_q_, dc_shift);
  if (time_load_armed_) {
    time_load_armed_ = false;
    time_ = time_load_;
    segments_.push_back({ordinal_, time_});
  }
  history_i_.push_back(static_cast<int8_t>(lao::arith::requantize(yi, rq_shift)));
  history_q_.push_back(static_cast<int8_t>(lao::arith::requantize(yq, rq_shift)));
  ++time_;
  ++ordinal_;
  if ((ordinal_ & 0xFFFF) == 0) trim();
}

void AcqScoreboard::trim() {
  uint64_t keep = ordinal_ > kKeepSamples ? ordinal_ - kKeepSamples : 0;
  for (const auto& list : requests_) {
    for (const auto& request : list) {
      keep = std::min(keep, request.posted > kKeepSamples ? request.posted - kKeepSamples : 0);
    }
  }
  if (keep <= history_first_) return;
  const size_t drop = size_t(std::min<uint64_t>(keep - history_first_, history_i_.size()));
  history_i_.erase(history_i_.begin(), history_i_.begin() + static_cast<long>(drop));
  history_q_.erase(history_q_.begin(), history_q_.begin() + static_cast<long>(drop));
  history_first_ += drop;
  while (segments_.size() > 1 && segments_[1].ordinal <= history_first_) segments_.pop_front();
}

// The newest segment whose samples carry `time` gives its ordinal.
bool AcqScoreboard::ordinal_of(uint64_t time, uint64_t& ordinal) const {
  for (size_t n = segments_.size(); n-- > 0;) {
    const uint64_t end = n + 1 < segments_.size() ? segments_[n + 1].ordinal : ordinal_;
    if (time - segments_[n].time < end - segments_[n].ordinal) {
      ordinal = segments_[n].ordinal + (time - segments_[n].time);
      return true;
    }
  }
  return false;
}

// ENGINE EVENTS

void AcqScoreboard::on_capture(uint64_t time) {
  captures_.push_back(time);
  ++captures_seen_;
}

void AcqScoreboard::on_ack(unsigned) { ack_since_result_ = true; }

void AcqScoreboard::on_result(unsigned chan, uint8_t tag) {
  auto& list = requests_[chan & 31];
  auto found = list.end();
  for (auto it = list.begin(); it != list.end(); ++it) {
    if (it->request.tag == tag) found = it;
  }
  if (found == list.end()) {
    bench_.check(false, "acquisition result for channel %u tag 0x%02x with no acquire command", chan, tag);
    captures_.clear();
    return;
  }
  Answer answer;
  answer.model = std::make_shared<lao::AcqModel>(found->request, bench_.build.channels());
  // Codes are taken again at the result. A burst accepted before the acquire was evaluated must be
  // in the code the search reads, and a searching channel takes no code write.
  answer.model->set_codes(pilot_codes(chan & 31, found->request.pilot_code(), found->request.code_len,
                                      found->request.sec_len));
  answer.taken = time_;
  answer.time_loaded = load_writes_ != found->loads;
  if (answer.time_loaded) ++loads_in_flight_;
  list.erase(list.begin(), found + 1);

  // Captures of a search stopped by a cancel precede those of the search that answers.
  const size_t steps = answer.model->range_error() ? 0 : answer.model->steps();
  bench_.check(captures_.size() >= steps, "channel %u tag 0x%02x answered after %zu captures, %zu steps",
               chan, tag, captures_.size(), steps);
  bench_.check(captures_.size() == steps || ack_since_result_,
               "channel %u tag 0x%02x answered after %zu captures, %zu steps and no cancel", chan, tag,
               captures_.size(), steps);
  if (captures_.size() >= steps) {
    const std::vector<uint64_t> mine(captures_.end() - static_cast<long>(steps), captures_.end());
    // The model reads the history in the receiver time of the first capture.
    lao::AcqSamples samples;
    uint64_t first = 0;
    if (!mine.empty() && ordinal_of(mine.front(), first) && first >= history_first_) {
      samples.i = history_i_.data();
      samples.q = history_q_.data();
      samples.first = mine.front() - (first - history_first_);
      samples.count = history_i_.size();
    }
    answer.complete = answer.model->search(mine, samples);
    bench_.check(answer.complete, "channel %u tag 0x%02x: the model has no samples or code for the search",
                 chan, tag);
  }
  captures_.clear();
  ack_since_result_ = false;

  auto& answers = answers_[chan & 31];
  answers.erase(std::remove_if(answers.begin(), answers.end(),
                               [tag](const Answer& old) { return old.model->request().tag == tag; }),
                answers.end());
  answers.push_back(answer);
}

void AcqScoreboard::on_status(unsigned chan, uint8_t tag, uint8_t opcode) {
  if (opcode != LAO_OP_ACQUIRE) return;
  auto& list = requests_[chan & 31];
  list.erase(std::remove_if(list.begin(), list.end(),
                            [tag](const Request& request) { return request.request.tag == tag; }),
             list.end());
}

// RECORD COMPARISON

void AcqScoreboard::on_record(const AcqRecord& record) {
  auto& answers = answers_[record.chan & 31];
  auto found = std::find_if(answers.begin(), answers.end(),
                            [&](const Answer& answer) { return answer.model->request().tag == record.tag; });
  if (found == answers.end()) {
    bench_.check(false, "acquisition record of channel %u tag 0x%02x that the engine never answered",
                 record.chan, record.tag);
    ++mismatches_;
    return;
  }
  const Answer answer = *found;
  answers.erase(found);
  if (!answer.complete) {
    ++mismatches_;
    return;
  }
  const lao::AcqModel& model = *answer.model;

  // After a time load in flight the handoff sample and phase have no meaning, so only the search
  // outcome and the peak bin's rates are compared, and nothing is handed off.
  if (answer.time_loaded) {
    const lao::AcqResult expected = model.result(model.capture_end() + kHandoffLead);
    expected_.push_back(expected);
    ++compared_;
    const bool same = record.range_error == expected.range_err && record.detected == expected.detected &&
                      record.carr_freq == expected.carr_freq && record.code_rate == expected.code_rate &&
                      record.peak == expected.peak && record.second == expected.second &&
                      record.delay == expected.peak_delay && record.bin == expected.peak_bin;
    if (!same) ++mismatches_;
    bench_.check(same,
                 "channel %u tag 0x%02x acquisition record/model after a time load: range %u/%u detected %u/%u "
                 "peak %u/%u second %u/%u delay %u/%u bin %u/%u freq %d/%d rate %u/%u",
                 record.chan, record.tag, record.range_error, expected.range_err, record.detected,
                 expected.detected, record.peak, expected.peak, record.second, expected.second, record.delay,
                 expected.peak_delay, record.bin, expected.peak_bin, record.carr_freq, expected.carr_freq,
                 record.code_rate, expected.code_rate);
    return;
  }

  const lao::AcqResult expected = model.result(record.time_at);
  expected_.push_back(expected);
  ++compared_;

  // The handoff sample is the engine's choice: after the last capture and before the result.
  if (expected.detected && record.detected) {
    const uint64_t handoff = record.time_at - kHandoffLead;
    bench_.check(record.time_at >= kHandoffLead && handoff >= model.capture_end() && handoff <= answer.taken,
                 "channel %u tag 0x%02x handoff sample %llu outside the last capture end %llu and the "
                 "result at %llu",
                 record.chan, record.tag, static_cast<unsigned long long>(handoff),
                 static_cast<unsigned long long>(model.capture_end()),
                 static_cast<unsigned long long>(answer.taken));
  }
  const bool same = record.range_error == expected.range_err && record.detected == expected.detected &&
                    record.chip == expected.code_chip && record.frac == expected.code_frac &&
                    record.carr_freq == expected.carr_freq && record.code_rate == expected.code_rate &&
                    record.time_at == expected.time_at && record.peak == expected.peak &&
                    record.second == expected.second && record.delay == expected.peak_delay &&
                    record.bin == expected.peak_bin;
  if (!same) ++mismatches_;
  bench_.check(same,
               "channel %u tag 0x%02x acquisition record/model: range %u/%u detected %u/%u peak %u/%u "
               "second %u/%u delay %u/%u bin %u/%u chip %u/%u frac %u/%u freq %d/%d rate %u/%u time %llu/%llu",
               record.chan, record.tag, record.range_error, expected.range_err, record.detected,
               expected.detected, record.peak, expected.peak, record.second, expected.second, record.delay,
               expected.peak_delay, record.bin, expected.peak_bin, record.chip, expected.code_chip, record.frac,
               expected.code_frac, record.carr_freq, expected.carr_freq, record.code_rate, expected.code_rate,
               static_cast<unsigned long long>(record.time_at),
               static_cast<unsigned long long>(expected.time_at));
  if (expected.detected) {
    AcqHandoff handoff;
    handoff.chan = record.chan;
    handoff.tag = record.tag;
    handoff.time_at = expected.time_at;
    handoff.chip = expected.code_chip;
    handoff.frac = expected.code_frac;
    handoff.carr_freq = expected.carr_freq;
    handoff.code_rate = expected.code_rate;
    handoff.code_len = model.request().code_len;
    handoffs_.push_back(handoff);
  }
}

}  // namespace tb

// ENGINE HOOK
// Called from the bind module on the engine's capture and result handshakes.

extern "C" void lao_acq_hook_capture(long long time_at) {
  if (tb::active_scoreboard) tb::active_scoreboard->on_capture(static_cast<uint64_t>(time_at));
}

extern "C" void lao_acq_hook_result(int chan, int tag) {
  if (tb::active_scoreboard) tb::active_scoreboard->on_result(static_cast<unsigned>(chan), static_cast<uint8_t>(tag));
}

extern "C" void lao_acq_hook_ack(int chan) {
  if (tb::active_scoreboard) tb::active_scoreboard->on_ack(static_cast<unsigned>(chan));
}
