#include "lao_ifm_tb.h"

namespace itb {

// AXI4-LITE MASTER

int AxilMaster::gap() {
  if (zero_gap || max_gap <= 0) return 0;
  return int(bench_.rng() % uint64_t(max_gap + 1));
}

AxilOpPtr AxilMaster::post_write(uint32_t addr, uint32_t data, uint8_t strb) {
  auto op = std::make_shared<AxilOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  if (aw_queue_.empty()) aw_gap_ = gap();
  if (w_queue_.empty()) w_gap_ = gap();
  aw_queue_.push_back(op);
  w_queue_.push_back(op);
  return op;
}

AxilOpPtr AxilMaster::post_read(uint32_t addr) {
  auto op = std::make_shared<AxilOp>();
  op->addr = addr;
  if (ar_queue_.empty()) ar_gap_ = gap();
  ar_queue_.push_back(op);
  return op;
}

bool AxilMaster::busy() const {
  return !aw_queue_.empty() || !w_queue_.empty() || !b_queue_.empty() || !ar_queue_.empty() ||
         !r_queue_.empty();
}

void AxilMaster::abort() {
  for (auto* queue : {&aw_queue_, &w_queue_, &b_queue_, &ar_queue_, &r_queue_}) {
    for (auto& op : *queue) op->aborted = true;
    queue->clear();
  }
  aw_valid_ = w_valid_ = ar_valid_ = false;
}

void AxilMaster::drive(Vlao_ifm_top* dut, bool in_reset) {
  if (in_reset) {
    aw_valid_ = w_valid_ = ar_valid_ = false;
  } else {
    if (!aw_valid_ && !aw_queue_.empty()) {
      if (aw_gap_ > 0) --aw_gap_;
      else aw_valid_ = true;
    }
    if (!w_valid_ && !w_queue_.empty()) {
      if (w_gap_ > 0) --w_gap_;
      else w_valid_ = true;
    }
    if (!ar_valid_ && !ar_queue_.empty()) {
      if (ar_gap_ > 0) --ar_gap_;
      else ar_valid_ = true;
    }
  }
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  bready_ = uniform(bench_.rng) < ready_probability;
  rready_ = uniform(bench_.rng) < ready_probability;

  dut->s_axil_awvalid = aw_valid_;
  dut->s_axil_awaddr = aw_valid_ ? aw_queue_.front()->addr : uint32_t(bench_.rng() & 0xFFC);
  dut->s_axil_wvalid = w_valid_;
  dut->s_axil_wdata = w_valid_ ? w_queue_.front()->data : uint32_t(bench_.rng());
  dut->s_axil_wstrb = w_valid_ ? w_queue_.front()->strb : uint8_t(bench_.rng() & 0xF);
  dut->s_axil_bready = bready_;
  dut->s_axil_arvalid = ar_valid_;
  dut->s_axil_araddr = ar_valid_ ? ar_queue_.front()->addr : uint32_t(bench_.rng() & 0xFFC);
  dut->s_axil_rready = rready_;
}

void AxilMaster::sample(Vlao_ifm_top* dut, uint64_t edge) {
  // reads first, so that a read and a write accepted at one edge are ordered read first
  uint32_t read_addr = 0xFFFFFFFF;
  if (ar_valid_ && dut->s_axil_arready) {
    read_addr = ar_queue_.front()->addr;
    AxilOpPtr op = ar_queue_.front();
    ar_queue_.pop_front();
    op->accepted = true;
    op->accept_edge = edge;
    r_queue_.push_back(op);
    ar_valid_ = false;
    ar_gap_ = gap();
    bench_.score.on_accept(op, edge);
  }

  std::vector<AxilOpPtr> touched;
  if (aw_valid_ && dut->s_axil_awready) {
    AxilOpPtr op = aw_queue_.front();
    aw_queue_.pop_front();
    op->aw_done = true;
    aw_valid_ = false;
    aw_gap_ = gap();
    touched.push_back(op);
  }
  if (w_valid_ && dut->s_axil_wready) {
    AxilOpPtr op = w_queue_.front();
    w_queue_.pop_front();
    op->w_done = true;
    w_valid_ = false;
    w_gap_ = gap();
    touched.push_back(op);
  }
  for (auto& op : touched) {
    if (op->aw_done && op->w_done && !op->accepted) {
      if (op->addr == read_addr) ++same_edge_same_address;
      op->accepted = true;
      op->accept_edge = edge;
      b_queue_.push_back(op);
      bench_.score.on_accept(op, edge);
    }
  }

  // a response stays on its channel, unchanged, until it is taken
  if (!bench_.in_reset() && bench_.ever_reset) {
    if (b_held_) {
      bench_.check(dut->s_axil_bvalid && dut->s_axil_bresp == held_bresp_,
                   "edge %llu: write response dropped or changed before bready", (unsigned long long)edge);
    }
    if (r_held_) {
      bench_.check(dut->s_axil_rvalid && dut->s_axil_rresp == held_rresp_ && dut->s_axil_rdata == held_rdata_,
                   "edge %llu: read data dropped or changed before rready", (unsigned long long)edge);
    }
  }
  b_held_ = dut->s_axil_bvalid && !bready_ && !bench_.in_reset();
  held_bresp_ = dut->s_axil_bresp;
  r_held_ = dut->s_axil_rvalid && !rready_ && !bench_.in_reset();
  held_rresp_ = dut->s_axil_rresp;
  held_rdata_ = dut->s_axil_rdata;

  if (bready_ && dut->s_axil_bvalid && bench_.ever_reset) {
    if (b_queue_.empty()) {
      bench_.check(false, "write response with no write accepted");
    } else {
      AxilOpPtr op = b_queue_.front();
      b_queue_.pop_front();
      op->resp = dut->s_axil_bresp;
      op->done = true;
      op->done_edge = edge;
      bench_.score.on_done(op, edge);
    }
  }
  if (rready_ && dut->s_axil_rvalid && bench_.ever_reset) {
    if (r_queue_.empty()) {
      bench_.check(false, "read data with no read accepted");
    } else {
      AxilOpPtr op = r_queue_.front();
      r_queue_.pop_front();
      op->rdata = dut->s_axil_rdata;
      op->resp = dut->s_axil_rresp;
      op->done = true;
      op->done_edge = edge;
      bench_.score.on_done(op, edge);
    }
  }
}

// SAMPLE AND STROBE DRIVER

void SampleDriver::drive(Vlao_ifm_top* dut, bool in_reset) {
  (void)in_reset;
  bool present = false;
  if (!forced.empty()) {
    present = forced.front();
    forced.pop_front();
  } else if (spacing > 0) {
    ++count_;
    if (count_ >= next_spacing_) {
      present = true;
      count_ = 0;
      next_spacing_ = spacing;
      if (spacing_max > spacing) next_spacing_ += unsigned(bench_.rng() % (spacing_max - spacing + 1));
      std::uniform_real_distribution<double> uniform(0.0, 1.0);
      if (overrun_probability > 0 && uniform(bench_.rng) < overrun_probability) {
        next_spacing_ = 1 + unsigned(bench_.rng() % 2);
      }
    }
  }
  int8_t i = int8_t(bench_.rng()), q = int8_t(bench_.rng());
  if (present && source) source(i, q);
  if (present) ++presented;
  dut->in_valid = present;
  dut->in_i = uint8_t(i);
  dut->in_q = uint8_t(q);

  if (!forced_strobe.empty()) {
    strobe_level = forced_strobe.front();
    forced_strobe.pop_front();
  } else if (strobe_probability > 0) {
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    strobe_level = !strobe_level && uniform(bench_.rng) < strobe_probability;
  } else {
    strobe_level = false;
  }
  dut->in_strobe = strobe_level;
}

}  // namespace itb
