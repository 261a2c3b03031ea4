#include "lao_tb_agents.h"

#include "lao_tb.h"

namespace tb {

static bool chance(std::mt19937_64& rng, double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

// A request goes valid once its gap has run out and stays valid until it is taken.
static void raise_valid(bool& valid, int& gap_left, bool pending) {
  if (valid || !pending) return;
  if (gap_left > 0) {
    --gap_left;
  } else {
    valid = true;
  }
}

// AXI4-LITE MASTER

int AxilMaster::gap() {
  if (zero_gap_next || max_gap <= 0) return 0;
  return static_cast<int>(bench_.rng() % static_cast<unsigned>(max_gap + 1));
}

AxilOpPtr AxilMaster::post_write(uint32_t addr, uint32_t data, uint8_t strb) {
  auto op = std::make_shared<AxilOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  aw_queue_.push_back(op);
  w_queue_.push_back(op);
  b_queue_.push_back(op);
  return op;
}

AxilOpPtr AxilMaster::post_read(uint32_t addr) {
  auto op = std::make_shared<AxilOp>();
  op->addr = addr;
  ar_queue_.push_back(op);
  r_queue_.push_back(op);
  return op;
}

bool AxilMaster::busy() const { return !b_queue_.empty() || !r_queue_.empty(); }

void AxilMaster::drive(Vlao_top* dut, bool in_reset) {
  if (in_reset) {
    dut->s_axil_awvalid = 0;
    dut->s_axil_wvalid = 0;
    dut->s_axil_arvalid = 0;
    dut->s_axil_bready = 0;
    dut->s_axil_rready = 0;
    return;
  }

  if (zero_gap_next) aw_gap_ = w_gap_ = ar_gap_ = 0;
  raise_valid(aw_valid_, aw_gap_, !aw_queue_.empty());
  raise_valid(w_valid_, w_gap_, !w_queue_.empty());
  raise_valid(ar_valid_, ar_gap_, !ar_queue_.empty());
  zero_gap_next = false;

  dut->s_axil_awvalid = aw_valid_;
  dut->s_axil_awaddr = aw_valid_ ? aw_queue_.front()->addr : bench_.rng() & 0x3FFF;
  dut->s_axil_wvalid = w_valid_;
  dut->s_axil_wdata = w_valid_ ? w_queue_.front()->data : static_cast<uint32_t>(bench_.rng());
  dut->s_axil_wstrb = w_valid_ ? w_queue_.front()->strb : bench_.rng() & 0xF;
  dut->s_axil_arvalid = ar_valid_;
  dut->s_axil_araddr = ar_valid_ ? ar_queue_.front()->addr : bench_.rng() & 0x3FFF;
  bready_ = chance(bench_.rng, ready_probability);
  rready_ = chance(bench_.rng, ready_probability);
  dut->s_axil_bready = bready_;
  dut->s_axil_rready = rready_;
}

void AxilMaster::sample(Vlao_top* dut) {
  if (bench_.ports_closed()) return;
  const uint64_t now = bench_.cycle;

  // responses must hold while stalled
  if (b_stall_) {
    bench_.check(dut->s_axil_bvalid && dut->s_axil_bresp == last_bresp_,
                 "AXI4-Lite B changed while stalled");
  }
  if (r_stall_) {
    bench_.check(dut->s_axil_rvalid && dut->s_axil_rresp == last_rresp_ &&
                     dut->s_axil_rdata == last_rdata_,
                 "AXI4-Lite R changed while stalled");
  }
  b_stall_ = dut->s_axil_bvalid && !bready_;
  r_stall_ = dut->s_axil_rvalid && !rready_;
  last_bresp_ = dut->s_axil_bresp;
  last_rresp_ = dut->s_axil_rresp;
  last_rdata_ = dut->s_axil_rdata;

  auto accepted = [&](const AxilOpPtr& op) {
    op->accept_cycle = now;
    if (op->addr == LAO_CTRL && (op->strb & 1) && (op->data & LAO_CTRL_MEAS)) {
      bench_.samples.arm_mark();
    }
  };
  if (aw_valid_ && dut->s_axil_awready) {
    auto op = aw_queue_.front();
    aw_queue_.pop_front();
    op->aw_done = true;
    op->aw_cycle = now;
    if (op->w_done) accepted(op);
    aw_valid_ = false;
    aw_gap_ = gap();
    bench_.activity();
  }
  if (w_valid_ && dut->s_axil_wready) {
    auto op = w_queue_.front();
    w_queue_.pop_front();
    op->w_done = true;
    op->w_cycle = now;
    if (op->aw_done) accepted(op);
    w_valid_ = false;
    w_gap_ = gap();
    bench_.activity();
  }
  if (dut->s_axil_bvalid && bready_) {
    bench_.activity();
    if (b_queue_.empty() || !b_queue_.front()->aw_done || !b_queue_.front()->w_done) {
      bench_.check(false, "AXI4-Lite B without an accepted write");
    } else {
      auto op = b_queue_.front();
      b_queue_.pop_front();
      op->resp = dut->s_axil_bresp;
      op->done = true;
      op->done_cycle = now;
    }
  }
  if (ar_valid_ && dut->s_axil_arready) {
    auto op = ar_queue_.front();
    ar_queue_.pop_front();
    op->aw_done = true;
    op->aw_cycle = now;
    op->accept_cycle = now;
    ar_valid_ = false;
    ar_gap_ = gap();
    bench_.activity();
  }
  if (dut->s_axil_rvalid && rready_) {
    bench_.activity();
    if (r_queue_.empty() || !r_queue_.front()->aw_done) {
      bench_.check(false, "AXI4-Lite R without an accepted read");
    } else {
      auto op = r_queue_.front();
      r_queue_.pop_front();
      op->rdata = dut->s_axil_rdata;
      op->resp = dut->s_axil_rresp;
      op->done = true;
      op->done_cycle = now;
    }
  }
}

void AxilMaster::abort() {
  for (auto* queue : {&b_queue_, &r_queue_}) {
    for (auto& op : *queue) {
      op->aborted = true;
      op->done = true;
    }
  }
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  ar_queue_.clear();
  r_queue_.clear();
  aw_valid_ = w_valid_ = ar_valid_ = false;
  b_stall_ = r_stall_ = false;
  aw_gap_ = w_gap_ = ar_gap_ = 0;
}

// AXI4 MASTER

template <typename Id, typename Addr, typename Len, typename Size, typename Kind>
static void drive_address(const AxiBurst& burst, Id& id, Addr& addr, Len& len, Size& size,
                          Kind& kind) {
  id = burst.id;
  addr = burst.addr;
  len = burst.len;
  size = burst.size;
  kind = burst.burst;
}

int AxiMaster::gap() {
  if (zero_gap_next || max_gap <= 0) return 0;
  return static_cast<int>(bench_.rng() % static_cast<unsigned>(max_gap + 1));
}

AxiBurstPtr AxiMaster::post_write(uint32_t addr, const std::vector<uint64_t>& data,
                                  const std::vector<uint8_t>& strb, uint8_t id) {
  auto burst = std::make_shared<AxiBurst>();
  burst->write = true;
  burst->id = id;
  burst->addr = addr;
  burst->len = static_cast<uint8_t>(data.size() - 1);
  burst->data = data;
  burst->strb = strb.empty() ? std::vector<uint8_t>(data.size(), 0xFF) : strb;
  return post(burst);
}

AxiBurstPtr AxiMaster::post_read(uint32_t addr, unsigned beats, uint8_t id) {
  auto burst = std::make_shared<AxiBurst>();
  burst->id = id;
  burst->addr = addr;
  burst->len = static_cast<uint8_t>(beats - 1);
  return post(burst);
}

AxiBurstPtr AxiMaster::post(const AxiBurstPtr& burst) {
  if (burst->write) {
    aw_queue_.push_back(burst);
    w_queue_.push_back(burst);
    b_queue_.push_back(burst);
  } else {
    ar_queue_.push_back(burst);
    r_queue_.push_back(burst);
  }
  return burst;
}

bool AxiMaster::busy() const { return !b_queue_.empty() || !r_queue_.empty(); }

void AxiMaster::drive(Vlao_top* dut, bool in_reset) {
  if (in_reset) {
    dut->s_axi_awvalid = 0;
    dut->s_axi_wvalid = 0;
    dut->s_axi_arvalid = 0;
    dut->s_axi_bready = 0;
    dut->s_axi_rready = 0;
    return;
  }

  if (zero_gap_next) aw_gap_ = w_gap_ = ar_gap_ = 0;
  raise_valid(aw_valid_, aw_gap_, !aw_queue_.empty());
  raise_valid(w_valid_, w_gap_, !w_queue_.empty());
  raise_valid(ar_valid_, ar_gap_, !ar_queue_.empty());
  zero_gap_next = false;

  if (aw_valid_) {
    drive_address(*aw_queue_.front(), dut->s_axi_awid, dut->s_axi_awaddr, dut->s_axi_awlen,
                  dut->s_axi_awsize, dut->s_axi_awburst);
  }
  dut->s_axi_awvalid = aw_valid_;

  if (w_valid_) {
    const auto& burst = w_queue_.front();
    const size_t beat = burst->beats_sent;
    dut->s_axi_wdata = burst->data[beat];
    dut->s_axi_wstrb = burst->strb[beat];
    dut->s_axi_wlast = beat == burst->len;
  } else {
    dut->s_axi_wdata = bench_.rng();
    dut->s_axi_wstrb = bench_.rng() & 0xFF;
    dut->s_axi_wlast = bench_.rng() & 1;
  }
  dut->s_axi_wvalid = w_valid_;

  if (ar_valid_) {
    drive_address(*ar_queue_.front(), dut->s_axi_arid, dut->s_axi_araddr, dut->s_axi_arlen,
                  dut->s_axi_arsize, dut->s_axi_arburst);
  }
  dut->s_axi_arvalid = ar_valid_;

  bready_ = chance(bench_.rng, ready_probability);
  rready_ = chance(bench_.rng, ready_probability);
  dut->s_axi_bready = bready_;
  dut->s_axi_rready = rready_;
}

void AxiMaster::sample(Vlao_top* dut) {
  if (bench_.ports_closed()) return;
  const uint64_t now = bench_.cycle;

  if (b_stall_) {
    bench_.check(dut->s_axi_bvalid && dut->s_axi_bid == last_bid_ &&
                     dut->s_axi_bresp == last_bresp_,
                 "AXI4 B changed while stalled");
  }
  if (r_stall_) {
    bench_.check(dut->s_axi_rvalid && dut->s_axi_rid == last_rid_ &&
                     dut->s_axi_rresp == last_rresp_ && dut->s_axi_rdata == last_rdata_ &&
                     dut->s_axi_rlast == last_rlast_,
                 "AXI4 R changed while stalled");
  }
  b_stall_ = dut->s_axi_bvalid && !bready_;
  r_stall_ = dut->s_axi_rvalid && !rready_;
  last_bid_ = dut->s_axi_bid;
  last_bresp_ = dut->s_axi_bresp;
  last_rid_ = dut->s_axi_rid;
  last_rresp_ = dut->s_axi_rresp;
  last_rdata_ = dut->s_axi_rdata;
  last_rlast_ = dut->s_axi_rlast;

  if (aw_valid_ && dut->s_axi_awready) take_address(aw_queue_, aw_valid_, aw_gap_, now);
  if (w_valid_ && dut->s_axi_wready) {
    auto burst = w_queue_.front();
    if (burst->beats_sent == 0) burst->w_first_cycle = now;
    ++burst->beats_sent;
    if (burst->beats_sent > burst->len) w_queue_.pop_front();
    w_valid_ = false;
    w_gap_ = gap();
    bench_.activity();
  }
  if (dut->s_axi_bvalid && bready_) {
    bench_.activity();
    if (b_queue_.empty()) {
      bench_.check(false, "AXI4 B with no write outstanding");
    } else {
      auto burst = b_queue_.front();
      bench_.check(burst->aw_done && burst->beats_sent == burst->len + 1u,
                   "AXI4 B before the last beat of its burst (addr 0x%05x)", burst->addr);
      bench_.check(dut->s_axi_bid == burst->id, "AXI4 BID %u, expected %u", dut->s_axi_bid,
                   burst->id);
      burst->bresp = dut->s_axi_bresp;
      finish(b_queue_, now);
    }
  }
  if (ar_valid_ && dut->s_axi_arready) take_address(ar_queue_, ar_valid_, ar_gap_, now);
  if (dut->s_axi_rvalid && rready_) {
    bench_.activity();
    if (r_queue_.empty() || !r_queue_.front()->aw_done) {
      bench_.check(false, "AXI4 R with no read accepted");
    } else {
      auto burst = r_queue_.front();
      bench_.check(dut->s_axi_rid == burst->id, "AXI4 RID %u, expected %u", dut->s_axi_rid,
                   burst->id);
      burst->rdata.push_back(dut->s_axi_rdata);
      burst->rresp.push_back(dut->s_axi_rresp);
      const bool last = burst->rdata.size() == burst->len + 1u;
      bench_.check(dut->s_axi_rlast == last, "AXI4 RLAST %u on beat %zu of %u",
                   dut->s_axi_rlast, burst->rdata.size(), burst->len + 1u);
      if (last) finish(r_queue_, now);
    }
  }
}

void AxiMaster::take_address(std::deque<AxiBurstPtr>& queue, bool& valid, int& gap_left,
                             uint64_t now) {
  queue.front()->aw_done = true;
  queue.front()->aw_cycle = now;
  queue.pop_front();
  valid = false;
  gap_left = gap();
  bench_.activity();
}

void AxiMaster::finish(std::deque<AxiBurstPtr>& queue, uint64_t now) {
  queue.front()->done = true;
  queue.front()->done_cycle = now;
  queue.pop_front();
}

void AxiMaster::abort() {
  for (auto* queue : {&b_queue_, &r_queue_}) {
    for (auto& burst : *queue) {
      burst->aborted = true;
      burst->done = true;
    }
  }
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  ar_queue_.clear();
  r_queue_.clear();
  aw_valid_ = w_valid_ = ar_valid_ = false;
  b_stall_ = r_stall_ = false;
  aw_gap_ = w_gap_ = ar_gap_ = 0;
}

// AXI4-STREAM SINK

void StreamSink::drive(Vlao_top* dut, bool in_reset) {
  tready_ = !in_reset && chance(bench_.rng, ready_probability);
  dut->m_axis_tready = in_reset ? (bench_.rng() & 1) : tready_;
}

void StreamSink::sample(Vlao_top* dut) {
  if (bench_.ports_closed()) return;
  if (stall_) {
    bench_.check(dut->m_axis_tvalid && dut->m_axis_tdata == last_tdata_ &&
                     dut->m_axis_tlast == last_tlast_,
                 "stream word changed while stalled");
  }
  stall_ = dut->m_axis_tvalid && !tready_;
  last_tdata_ = dut->m_axis_tdata;
  last_tlast_ = dut->m_axis_tlast;
  if (dut->m_axis_tvalid) ++bench_.records.stream_busy_cycles;

  if (dut->m_axis_tvalid && tready_) {
    bench_.activity();
    ++words_accepted;
    words_.push_back(dut->m_axis_tdata);
    if (dut->m_axis_tlast) {
      std::vector<uint64_t> packet;
      packet.swap(words_);
      if (on_packet) on_packet(packet, bench_.cycle);
    } else if (words_.size() > 256) {
      bench_.fatal("stream packet of more than 256 words without tlast");
    }
  }
}

void StreamSink::abort() {
  words_.clear();
  stall_ = false;
}

// SAMPLES AND MEASUREMENT STROBE

// Samples and strobe edges count from E2 after reset, the first edge at which the intake takes them.
void SampleDriver::drive(Vlao_top* dut, bool /*in_reset*/) {
  const bool ignored = bench_.inputs_ignored();
  bool valid;
  if (!forced.empty()) {
    valid = forced.front();
    forced.pop_front();
  } else if (spacing == 0) {
    valid = false;
  } else {
    valid = count_ == phase;
    count_ = (count_ + 1) % spacing;
  }

  // strobe pin, raised in the cycle of a listed sample when it was low before
  if (valid && !ignored && strobe_samples.count(sent) && !strobe_level_) strobe_pending_ = 1;
  strobe_prev_ = strobe_level_;
  if (!forced_strobe.empty()) {
    strobe_level_ = forced_strobe.front();
    forced_strobe.pop_front();
  } else if (strobe_pending_ > 0) {
    strobe_level_ = true;
    --strobe_pending_;
  } else {
    strobe_level_ = false;
  }
  dut->meas_strobe = strobe_level_;
  if (!ignored && strobe_level_ && !strobe_prev_) mark_armed_ = true;

  int8_t i = static_cast<int8_t>(bench_.rng());
  int8_t q = static_cast<int8_t>(bench_.rng());
  if (valid && !ignored) {
    if (source) source(i, q);
    const bool mark = mark_armed_;
    mark_armed_ = false;
    if (mark) ++meas_marked;
    ++sent;
    if (on_sample) on_sample(i, q, mark);
  }
  dut->smp_valid = valid;
  dut->smp_i = static_cast<uint8_t>(i);
  dut->smp_q = static_cast<uint8_t>(q);
}

void SampleDriver::abort() {
  mark_armed_ = false;
  strobe_pending_ = 0;
}

}  // namespace tb
