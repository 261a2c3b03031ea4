// NCO unit: slot sequencer, receiver time and one lane of three channels per engine.
module lao_nco
  import lao_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8
) (
    input logic              clk,
    input logic              rst_n,
          lao_sample_if.dst  smp_in,
          lao_slot_if.nco    slot_out,
          lao_nco_ctl_if.nco ctl,
          lao_upd_if.dst     upd
);

  localparam int unsigned NUM_CHANNELS = SLOTS * NUM_ENGINES;
  localparam int unsigned ENGINE_W = 3;
  localparam int unsigned SLOT_DELAY = 4;  // slot cycle to registered tick

  typedef struct packed {
    logic                valid;
    logic [ENGINE_W-1:0] engine;
    logic [SLOT_W-1:0]   slot;
  } place_t;

  // Channel number to engine and slot by comparison, to keep a divider out of the request path.
  function automatic place_t place_of(input logic [CHAN_W-1:0] chan);
    place_t place;
    place = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (chan == CHAN_W'(SLOTS * e + s)) begin
          place.valid  = 1'b1;
          place.engine = ENGINE_W'(e);
          place.slot   = SLOT_W'(s);
        end
      end
    end
    return place;
  endfunction

  // RESET
  logic rst_n_q;
  logic port_open;

  lao_reset #(
      .STAGES(2)
  ) u_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n    (rst_n_q),
      .port_open(port_open)
  );

  // SLOT SEQUENCER
  logic              seq_valid;
  logic [SLOT_W-1:0] seq_slot;
  smp_t              seq_smp;
  logic [TIME_W-1:0] seq_time;
  logic              seq_meas;
  logic              seq_tload;

  lao_nco_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n_q),
      .smp_in         (smp_in),
      .time_load_value(ctl.time_load_value),
      .seq_valid      (seq_valid),
      .seq_slot       (seq_slot),
      .seq_smp        (seq_smp),
      .seq_time       (seq_time),
      .seq_meas       (seq_meas),
      .seq_tload      (seq_tload),
      .time_now       (ctl.time_now),
      .tload_issued   (ctl.tload_issued)
  );

  // slot bus delayed to meet the ticks
  slot_t slot_pipe[SLOT_DELAY];

  always_ff @(posedge clk) begin
    slot_pipe[0].valid   <= seq_valid;
    slot_pipe[0].slot    <= seq_slot;
    slot_pipe[0].smp     <= seq_smp;
    slot_pipe[0].time_at <= seq_time;
    for (int i = 1; i < SLOT_DELAY; i++) slot_pipe[i] <= slot_pipe[i-1];
    if (!rst_n_q) begin
      for (int i = 0; i < SLOT_DELAY; i++) slot_pipe[i].valid <= 1'b0;
    end
  end

  assign slot_out.slot = slot_pipe[SLOT_DELAY-1];

  // REQUEST AND UPDATE ROUTING
  logic   ready_q;
  logic   req_accept;
  place_t req_place;
  place_t upd_place;

  always_ff @(posedge clk) begin
    if (!rst_n_q) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign ctl.req_ready = ready_q && port_open;
  assign req_accept    = ctl.req_valid && ctl.req_ready;
  assign req_place     = place_of(ctl.req.chan);
  assign upd_place     = place_of(upd.upd.chan);

  // LANES
  logic   [NUM_ENGINES-1:0][       1:0]             lane_rsp_result;
  logic   [NUM_ENGINES-1:0][ GEN_W-1:0]             lane_rsp_gen;
  logic   [NUM_ENGINES-1:0][TIME_W-1:0]             lane_rsp_time;
  logic   [NUM_ENGINES-1:0][ SLOTS-1:0]             lane_notice_pend;
  logic   [NUM_ENGINES-1:0][ SLOTS-1:0]             lane_notice_failed;
  logic   [NUM_ENGINES-1:0][ SLOTS-1:0][ GEN_W-1:0] lane_notice_gen;
  logic   [NUM_ENGINES-1:0][ SLOTS-1:0][TIME_W-1:0] lane_notice_time;
  logic   [NUM_ENGINES-1:0][ SLOTS-1:0]             lane_notice_clear;
  logic   [NUM_ENGINES-1:0][ SLOTS-1:0]             lane_running;
  logic   [NUM_ENGINES-1:0][ SLOTS-1:0]             lane_late;
  meas_t  [NUM_ENGINES-1:0]                         lane_meas;
  place_t                                           meas_place;

  assign meas_place = place_of(ctl.meas_rd_chan);

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_lane
    lao_nco_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n_q),
        .seq_valid    (seq_valid),
        .seq_slot     (seq_slot),
        .seq_time     (seq_time),
        .seq_meas     (seq_meas),
        .seq_tload    (seq_tload),
        .req_hit      (req_accept && req_place.valid && req_place.engine == ENGINE_W'(e)),
        .req_slot     (req_place.slot),
        .req_kind     (ctl.req.kind),
        .req_cfg      (ctl.req.cfg),
        .rsp_result_q (lane_rsp_result[e]),
        .rsp_gen_q    (lane_rsp_gen[e]),
        .rsp_time_q   (lane_rsp_time[e]),
        .upd_hit      (upd.valid && upd_place.valid && upd_place.engine == ENGINE_W'(e)),
        .upd_slot     (upd_place.slot),
        .upd_in       (upd.upd),
        .notice_pend  (lane_notice_pend[e]),
        .notice_failed(lane_notice_failed[e]),
        .notice_gen   (lane_notice_gen[e]),
        .notice_time  (lane_notice_time[e]),
        .notice_clear (lane_notice_clear[e]),
        .running      (lane_running[e]),
        .late_pulse   (lane_late[e]),
        .meas_rd_slot (meas_place.slot),
        .meas_rd_data (lane_meas[e]),
        .tick         (slot_out.tick[e]),
        .tick_cfg     (slot_out.cfg[e])
    );
  end

  // ANSWERS
  // The lanes register their answers, and the engine is picked one cycle later, so an answer
  // leaves two cycles after its request.
  logic                rsp_pend;
  logic [  CHAN_W-1:0] rsp_chan;
  logic                rsp_known;  // the channel is in the build
  logic [ENGINE_W-1:0] rsp_engine;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      rsp_pend      <= 1'b0;
      ctl.rsp_valid <= 1'b0;
    end else begin
      rsp_pend      <= req_accept;
      ctl.rsp_valid <= rsp_pend;
    end
    rsp_chan        <= ctl.req.chan;
    rsp_known       <= req_place.valid;
    rsp_engine      <= req_place.engine;
    ctl.rsp.chan    <= rsp_chan;
    ctl.rsp.result  <= NRSP_CANCELLED;
    ctl.rsp.gen     <= '0;
    ctl.rsp.time_at <= '0;
    if (rsp_known) begin
      ctl.rsp.result  <= lane_rsp_result[rsp_engine];
      ctl.rsp.gen     <= lane_rsp_gen[rsp_engine];
      ctl.rsp.time_at <= lane_rsp_time[rsp_engine];
    end
  end

  // COMMIT NOTICES
  // Many channels can commit on one sample, so each keeps its notice until it is picked here. The
  // lowest pending channel is picked as a one-hot vector, so every payload is read by a constant
  // engine and slot.
  logic [NUM_CHANNELS-1:0] notice_flat;
  logic [NUM_CHANNELS-1:0] notice_pick;
  logic                    notice_any;
  logic [      CHAN_W-1:0] notice_chan;
  logic [       GEN_W-1:0] notice_gen;
  logic                    notice_failed;
  logic [      TIME_W-1:0] notice_time;

  assign notice_flat = lane_notice_pend;
  assign notice_pick = notice_flat & (~notice_flat + 1'b1);
  assign notice_any  = notice_flat != '0;

  always_comb begin
    notice_chan   = '0;
    notice_gen    = '0;
    notice_failed = 1'b0;
    notice_time   = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (notice_pick[c]) begin
        notice_chan |= CHAN_W'(c);
        notice_gen |= lane_notice_gen[c/SLOTS][c%SLOTS];
        notice_failed |= lane_notice_failed[c/SLOTS][c%SLOTS];
        notice_time |= lane_notice_time[c/SLOTS][c%SLOTS];
      end
    end
  end

  assign lane_notice_clear = notice_pick;

  always_ff @(posedge clk) begin
    if (!rst_n_q) ctl.commit_valid <= 1'b0;
    else ctl.commit_valid <= notice_any;
    ctl.commit.chan    <= notice_chan;
    ctl.commit.gen     <= notice_gen;
    ctl.commit.failed  <= notice_failed;
    ctl.commit.time_at <= notice_time;
  end

  // MEASUREMENT
  logic [       1:0] meas_last;
  logic [TIME_W-1:0] meas_time_pipe[2];

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      meas_last     <= '0;
      ctl.meas_done <= 1'b0;
    end else begin
      meas_last     <= {meas_last[0], seq_valid && seq_meas && seq_slot == SLOT_W'(SLOTS - 1)};
      ctl.meas_done <= meas_last[1];
    end
    meas_time_pipe[0] <= seq_time;
    meas_time_pipe[1] <= meas_time_pipe[0];
    if (meas_last[1]) ctl.meas_time <= meas_time_pipe[1];
    ctl.meas_rd_data <= meas_place.valid ? lane_meas[meas_place.engine] : '0;
  end

  // STATUS
  always_comb begin
    ctl.running                       = '0;
    ctl.late_update                   = '0;
    ctl.running[NUM_CHANNELS-1:0]     = lane_running;
    ctl.late_update[NUM_CHANNELS-1:0] = lane_late;
  end

endmodule
