// Cover points of the test plan, seen on the interfaces between the units.
module lao_plan_cov
  import lao_pkg::*;
#(
  parameter int unsigned NUM_ENGINES = 8
) (
  input logic                          clk,
  input logic                          rst_n,
  input slot_t                         slot,
  input tick_t [NUM_ENGINES-1:0]       tick,
  input logic                          upd_valid,
  input upd_t                          upd,
  input logic                          rpt_valid,
  input report_t                       rpt,
  input logic                          sym_valid,
  input logic                          dump_valid,
  input logic                          dump_ready,
  input dump_t                         dump,
  input logic                          req_valid,
  input logic                          req_ready,
  input nco_req_t                      req,
  input logic                          rsp_valid,
  input nco_rsp_t                      rsp,
  input logic                          commit_valid,
  input nco_commit_t                   commit,
  input logic                          meas_done,
  input logic [TIME_W-1:0]             meas_time,
  input logic [MAX_CHANNELS-1:0]       late_update,
  input logic [MAX_CHANNELS-1:0]       code_idle,
  input logic [MAX_CHANNELS-1:0]       code_busy,
  input logic                          acq_res_valid,
  input logic                          acq_res_ready,
  input acq_res_t                      acq_res,
  input logic                          acq_cancel_valid,
  input logic                          acq_cancel_ready,
  input logic                          axis_tvalid,
  input logic                          axis_tready,
  input logic                          axil_awvalid,
  input logic                          axil_awready,
  input logic [13:0]                   axil_awaddr,
  input logic                          axil_wvalid,
  input logic                          axil_wready,
  input logic [31:0]                   axil_wdata
);

  localparam int unsigned RACE_WINDOW = 4095;
  localparam int unsigned STALL_LONG  = 256;

  // TICK EVENTS
  // Slews take effect on dump boundaries, which fall on code epochs, where the advance alone steps
  // the chip index by one. A backward slew of up to one chip therefore shows as a step of 0 on a
  // boundary tick, and as -1 only on a tick inside a dump.
  logic any_back_slew;
  logic any_fwd_slew;
  logic any_epoch_dump;
  logic any_epoch;

  always_comb begin
    any_back_slew  = 1'b0;
    any_fwd_slew   = 1'b0;
    any_epoch_dump = 1'b0;
    any_epoch      = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (slot.valid && tick[e].run) begin
        any_back_slew  |= tick[e].dump ? tick[e].chip_step == 3'sd0 : tick[e].chip_step == -3'sd1;
        any_fwd_slew   |= tick[e].chip_step == 3'sd2;
        any_epoch_dump |= tick[e].epoch && tick[e].dump;
        any_epoch      |= tick[e].epoch;
      end
    end
  end

  // MEASUREMENT ON AN EPOCH
  // The latch completes one cycle before the last slot's tick, so the measurement time is held for
  // a few cycles and compared with the time of the latest epoch tick, before or after it.
  logic [TIME_W-1:0] meas_time_held;
  logic [2:0]        meas_window;
  logic [TIME_W-1:0] epoch_time;
  logic              epoch_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meas_window    <= '0;
      meas_time_held <= '0;
      epoch_time     <= '0;
      epoch_seen     <= 1'b0;
    end else begin
      if (meas_done) begin
        meas_window    <= 3'd6;
        meas_time_held <= meas_time;
      end else if (meas_window != '0) begin
        meas_window <= meas_window - 3'd1;
      end
      if (any_epoch) begin
        epoch_time <= slot.time_at;
        epoch_seen <= 1'b1;
      end
    end
  end

  // HANDOFF AGAINST RELEASE
  // The race is open from the handoff result until its start commits on the channel.
  logic [CHAN_W-1:0] handoff_chan;
  logic [11:0]       handoff_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handoff_window <= '0;
      handoff_chan   <= '0;
    end else if (acq_res_valid && acq_res_ready && acq_res.detected) begin
      handoff_window <= 12'(RACE_WINDOW);
      handoff_chan   <= acq_res.chan;
    end else if (commit_valid && commit.chan == handoff_chan) begin
      handoff_window <= '0;
    end else if (handoff_window != '0) begin
      handoff_window <= handoff_window - 12'd1;
    end
  end

  // RELEASE WRITTEN IN THE RACE
  // AW and W of a register write may be taken in different cycles, so each is held until its
  // partner arrives.
  localparam logic [13:0] CH_PAGE_BASE = 14'h1000;
  localparam logic [7:0]  CMD_OFFSET   = 8'h80;

  logic              aw_held;
  logic              w_held;
  logic [13:0]       aw_addr_held;
  logic [31:0]       w_data_held;
  logic              aw_take;
  logic              w_take;
  logic              write_pair;
  logic [13:0]       pair_addr;
  logic [31:0]       pair_data;
  logic [CHAN_W-1:0] pair_chan;
  logic              release_pair;
  logic              release_written;

  assign aw_take      = axil_awvalid && axil_awready;
  assign w_take       = axil_wvalid && axil_wready;
  assign write_pair   = (aw_take || aw_held) && (w_take || w_held);
  assign pair_addr    = aw_held ? aw_addr_held : axil_awaddr;
  assign pair_data    = w_held ? w_data_held : axil_wdata;
  assign pair_chan    = CHAN_W'((pair_addr - CH_PAGE_BASE) >> 8);
  assign release_pair = write_pair && pair_addr >= CH_PAGE_BASE && pair_addr[7:0] == CMD_OFFSET &&
                        pair_data[3:0] == OP_RELEASE && pair_chan == handoff_chan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held         <= 1'b0;
      w_held          <= 1'b0;
      aw_addr_held    <= '0;
      w_data_held     <= '0;
      release_written <= 1'b0;
    end else begin
      if (write_pair) begin
        aw_held <= aw_take && aw_held;
        w_held  <= w_take && w_held;
      end else begin
        if (aw_take) aw_held <= 1'b1;
        if (w_take) w_held <= 1'b1;
      end
      if (aw_take && (aw_held || !write_pair)) aw_addr_held <= axil_awaddr;
      if (w_take && (w_held || !write_pair)) w_data_held <= axil_wdata;
      if (acq_res_valid && acq_res_ready && acq_res.detected) begin
        release_written <= 1'b0;
      end else if (release_pair && handoff_window != '0) begin
        release_written <= 1'b1;
      end
    end
  end

  // STREAM HELD OFF
  logic [8:0] stall_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_count <= '0;
    end else if (axis_tvalid && !axis_tready) begin
      if (stall_count != 9'(STALL_LONG)) stall_count <= stall_count + 9'd1;
    end else begin
      stall_count <= '0;
    end
  end

  // COVER POINTS
  CP_SLEW_BACKWARD: cover property (@(posedge clk) disable iff (!rst_n) any_back_slew);
  CP_SLEW_FORWARD: cover property (@(posedge clk) disable iff (!rst_n) any_fwd_slew);
  CP_EPOCH_BOUNDARY: cover property (@(posedge clk) disable iff (!rst_n) any_epoch_dump);
  CP_EPOCH_ON_MEAS:
  cover property (@(posedge clk) disable iff (!rst_n)
    meas_window != '0 && epoch_seen && epoch_time == meas_time_held);
  CP_FIRST_DUMP:
  cover property (@(posedge clk) disable iff (!rst_n) dump_valid && dump_ready && dump.first);
  CP_WIPED_DUMP:
  cover property (@(posedge clk) disable iff (!rst_n) dump_valid && dump_ready && dump.sec_wipe);
  CP_SYNC_UPDATE: cover property (@(posedge clk) disable iff (!rst_n) upd_valid && upd.sync);
  CP_LOCK:
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && rpt.kind == 3'(RPT_LOCK));
  CP_LOSS:
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && rpt.kind == 3'(RPT_LOSS));
  CP_SIDE_PEAK:
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && rpt.kind == 3'(RPT_SIDE));
  CP_SYMBOL: cover property (@(posedge clk) disable iff (!rst_n) sym_valid);
  CP_CANCEL_COMMITTED:
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp.result == 2'(NRSP_COMMITTED));
  CP_CANCEL_WITHDRAWN:
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp.result == 2'(NRSP_CANCELLED));
  CP_TIME_LOAD_START:
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && commit.failed);
  CP_RETUNE:
  cover property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_ready && req.kind == 3'(NREQ_RETUNE));
  CP_BURST_AGAINST_EVAL:
  cover property (@(posedge clk) disable iff (!rst_n) |(code_busy & ~code_idle));
  CP_ACQ_CANCEL:
  cover property (@(posedge clk) disable iff (!rst_n) acq_cancel_valid && acq_cancel_ready);
  // A release evaluated while the handoff start is armed withdraws that start with a cancel. The
  // channel never runs, so no release request reaches the NCO unit inside the window.
  CP_HANDOFF_RELEASE:
  cover property (@(posedge clk) disable iff (!rst_n)
    handoff_window != '0 && release_written && req_valid && req_ready &&
    req.kind == 3'(NREQ_CANCEL) && req.chan == handoff_chan);
  CP_STREAM_HELD: cover property (@(posedge clk) disable iff (!rst_n) stall_count == 9'(STALL_LONG));

endmodule

bind lao_top lao_plan_cov #(
  .NUM_ENGINES(NUM_ENGINES)
) u_plan_cov (
  .clk             (clk),
  .rst_n           (rst_n),
  .slot            (slot.slot),
  .tick            (slot.tick),
  .upd_valid       (update.valid),
  .upd             (update.upd),
  .rpt_valid       (report.rpt_valid),
  .rpt             (report.rpt),
  .sym_valid       (report.sym_valid),
  .dump_valid      (dump.valid),
  .dump_ready      (dump.ready),
  .dump            (dump.dump),
  .req_valid       (nco_ctl.req_valid),
  .req_ready       (nco_ctl.req_ready),
  .req             (nco_ctl.req),
  .rsp_valid       (nco_ctl.rsp_valid),
  .rsp             (nco_ctl.rsp),
  .commit_valid    (nco_ctl.commit_valid),
  .commit          (nco_ctl.commit),
  .meas_done       (nco_ctl.meas_done),
  .meas_time       (nco_ctl.meas_time),
  .late_update     (nco_ctl.late_update),
  .code_idle       (code_ctl.code_idle),
  .code_busy       (code_ctl.code_busy),
  .acq_res_valid   (acq_ctl.res_valid),
  .acq_res_ready   (acq_ctl.res_ready),
  .acq_res         (acq_ctl.res),
  .acq_cancel_valid(acq_ctl.cancel_valid),
  .acq_cancel_ready(acq_ctl.cancel_ready),
  .axis_tvalid     (m_axis_tvalid),
  .axis_tready     (m_axis_tready),
  .axil_awvalid    (s_axil_awvalid),
  .axil_awready    (s_axil_awready),
  .axil_awaddr     (s_axil_awaddr),
  .axil_wvalid     (s_axil_wvalid),
  .axil_wready     (s_axil_wready),
  .axil_wdata      (s_axil_wdata)
);
