// Control unit: registers, command queues, channel state machines and the record stream.
module lao_ctl
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter int unsigned NUM_ENGINES  = 8,
    parameter bit          ACQ_EN       = 1'b1,
    parameter bit          DATA_TAPS_EN = 1'b1,
    parameter bit          VEVL_TAPS_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

           lao_axil_if.slave  axil,
           lao_axis_if.master axis,
    output logic              irq,

    lao_intake_csr_if.ctl intake_csr,
    lao_nco_ctl_if.ctl    nco,
    lao_code_ctl_if.ctl   code_ctl,
    lao_dump_if.rec       dump_in,
    lao_report_if.dst     rpt_in,
    lao_loop_cfg_if.ctl   loop_cfg,
    lao_acq_ctl_if.ctl    acq
);

  localparam int unsigned NUM_CH = 3 * NUM_ENGINES;
  localparam int unsigned FIFO_DEPTH = 512;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);

  // RESET
  // The port itself only gates the handshake outputs, so they fall with it. The registered copy
  // gates them too, because the flops behind them are reset only at the edge after the port rises.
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

  // REGISTER FILE
  logic       [NUM_CH-1:0][RW_WORDS-1:0][31:0] page;
  logic                                        push_valid;
  logic       [CHAN_W-1:0]                     push_chan;
  cmd_t                                        push_entry;
  logic       [NUM_CH-1:0][  QCNT_W-1:0]       queue_count;
  chan_view_t [NUM_CH-1:0]                     view;
  logic                                        cpl_event;
  logic                                        lock_event;
  logic                                        acq_event;
  logic                                        drop_event;
  logic       [       4:0][        31:0]       drop_count;
  logic       [       4:0]                     drop_clear;
  logic       [       4:0]                     acq_queued;
  logic       [      31:0]                     acq_count;

  lao_ctl_regs #(
      .NUM_ENGINES (NUM_ENGINES),
      .ACQ_EN      (ACQ_EN),
      .DATA_TAPS_EN(DATA_TAPS_EN),
      .VEVL_TAPS_EN(VEVL_TAPS_EN)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n_q),
      .port_open      (port_open),
      .axil           (axil),
      .page           (page),
      .push_valid     (push_valid),
      .push_chan      (push_chan),
      .push_entry     (push_entry),
      .queue_count    (queue_count),
      .view           (view),
      .cpl_event      (cpl_event),
      .lock_event     (lock_event),
      .acq_event      (acq_event),
      .drop_event     (drop_event),
      .drop_count     (drop_count),
      .drop_clear     (drop_clear),
      .acq_busy       (ACQ_EN ? acq.busy : 1'b0),
      .acq_queued     (acq_queued),
      .acq_count      (acq_count),
      .time_now       (nco.time_now),
      .time_load_value(nco.time_load_value),
      .meas_done      (nco.meas_done),
      .late_update    (nco.late_update),
      .intake_csr     (intake_csr),
      .irq            (irq)
  );

  shadow_t [NUM_CH-1:0]      shadow;
  logic    [NUM_CH-1:0][3:0] rec_en;
  logic    [NUM_CH-1:0]      event_en;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_shadow
    assign shadow[c]   = shadow_of(page[c]);
    assign rec_en[c]   = page[c][W_REC_EN][3:0];
    assign event_en[c] = page[c][W_REC_EN][3];
  end

  // COMMAND QUEUES
  logic              queue_head_req;
  logic [CHAN_W-1:0] queue_head_chan;
  logic              queue_read_valid;
  logic [CHAN_W-1:0] queue_read_chan;
  cmd_t              queue_entry;
  logic              queue_pop;
  logic [CHAN_W-1:0] queue_pop_chan;

  lao_ctl_cmdq #(
      .NUM_CH(NUM_CH)
  ) u_cmdq (
      .clk       (clk),
      .rst_n     (rst_n_q),
      .push_valid(push_valid),
      .push_chan (push_chan),
      .push_entry(push_entry),
      .head_req  (queue_head_req),
      .head_chan (queue_head_chan),
      .read_valid(queue_read_valid),
      .read_chan (queue_read_chan),
      .read_entry(queue_entry),
      .pop_valid (queue_pop),
      .pop_chan  (queue_pop_chan),
      .count     (queue_count)
  );

  // ACQUISITION SIDE
  // The evaluator's requests go nowhere in a build without the engine.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  acq_req_valid;
  acq_req_t              acq_req;
  logic                  acq_cancel_valid;
  logic     [CHAN_W-1:0] acq_cancel_chan;
  logic     [ TAG_W-1:0] acq_cancel_tag;
  logic                  acq_res_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  acq_req_ready;
  logic                  acq_cancel_ready;
  logic                  acq_ack_valid;
  logic     [CHAN_W-1:0] acq_ack_chan;
  logic                  acq_res_valid;
  acq_res_t              acq_res;

  if (ACQ_EN) begin : g_acq
    assign acq.req_valid    = acq_req_valid;
    assign acq.req          = acq_req;
    assign acq.cancel_valid = acq_cancel_valid;
    assign acq.cancel_chan  = acq_cancel_chan;
    assign acq.cancel_tag   = acq_cancel_tag;
    assign acq.res_ready    = acq_res_ready;
    assign acq_req_ready    = acq.req_ready;
    assign acq_cancel_ready = acq.cancel_ready;
    assign acq_ack_valid    = acq.ack_valid;
    assign acq_ack_chan     = acq.ack_chan;
    assign acq_res_valid    = acq.res_valid;
    assign acq_res          = acq.res;
  end else begin : g_no_acq
    assign acq.req_valid    = 1'b0;
    assign acq.req          = '0;
    assign acq.cancel_valid = 1'b0;
    assign acq.cancel_chan  = '0;
    assign acq.cancel_tag   = '0;
    assign acq.res_ready    = 1'b0;
    assign acq_req_ready    = 1'b0;
    assign acq_cancel_ready = 1'b0;
    assign acq_ack_valid    = 1'b0;
    assign acq_ack_chan     = '0;
    assign acq_res_valid    = 1'b0;
    assign acq_res          = '0;
  end

  // CHANNEL STATE MACHINES
  logic                    dump_fire;
  logic                    loop_stage_valid;
  logic       [CHAN_W-1:0] loop_stage_chan;
  loop_cfg_t               loop_stage_data;
  logic       [NUM_CH-1:0] loop_commit;
  logic       [NUM_CH-1:0] cpl_valid;
  cpl_t       [NUM_CH-1:0] cpl;
  logic       [NUM_CH-1:0] cpl_take;
  logic                    evt_valid;
  event_rec_t              evt;
  logic                    acq_rec_valid;
  acq_res_t                acq_rec;
  logic       [ GEN_W-1:0] acq_rec_gen;
  logic                    acq_rec_take;
  logic       [NUM_CH-1:0] code_idle;

  lao_ctl_eval #(
      .NUM_CH(NUM_CH),
      .ACQ_EN(ACQ_EN)
  ) u_eval (
      .clk             (clk),
      .rst_n           (rst_n_q),
      .shadow          (shadow),
      .event_en        (event_en),
      .queue_count     (queue_count),
      .queue_head_req  (queue_head_req),
      .queue_head_chan (queue_head_chan),
      .queue_read_valid(queue_read_valid),
      .queue_read_chan (queue_read_chan),
      .queue_entry     (queue_entry),
      .queue_pop       (queue_pop),
      .queue_pop_chan  (queue_pop_chan),
      .nco_req_valid   (nco.req_valid),
      .nco_req_ready   (nco.req_ready),
      .nco_req         (nco.req),
      .nco_rsp_valid   (nco.rsp_valid),
      .nco_rsp         (nco.rsp),
      .nco_commit_valid(nco.commit_valid),
      .nco_commit      (nco.commit),
      .time_now        (nco.time_now),
      .time_load       (intake_csr.time_load),
      .tload_issued    (nco.tload_issued),
      .code_idle       (code_idle),
      .code_busy       (code_ctl.code_busy[NUM_CH-1:0]),
      .rpt_valid       (rpt_in.rpt_valid),
      .rpt             (rpt_in.rpt),
      .dump_fire       (dump_fire),
      .dump_chan       (dump_in.dump.chan),
      .dump_gen        (dump_in.dump.gen),
      .dump_rate       (dump_in.dump.code_rate),
      .dump_wipe       (dump_in.dump.sec_wipe),
      .loop_stage_valid(loop_stage_valid),
      .loop_stage_chan (loop_stage_chan),
      .loop_stage_data (loop_stage_data),
      .loop_commit     (loop_commit),
      .acq_req_valid   (acq_req_valid),
      .acq_req_ready   (acq_req_ready),
      .acq_req         (acq_req),
      .acq_cancel_valid(acq_cancel_valid),
      .acq_cancel_ready(acq_cancel_ready),
      .acq_cancel_chan (acq_cancel_chan),
      .acq_cancel_tag  (acq_cancel_tag),
      .acq_ack_valid   (acq_ack_valid),
      .acq_ack_chan    (acq_ack_chan),
      .acq_res_valid   (acq_res_valid),
      .acq_res_ready   (acq_res_ready),
      .acq_res         (acq_res),
      .cpl_valid       (cpl_valid),
      .cpl             (cpl),
      .cpl_take        (cpl_take),
      .evt_valid       (evt_valid),
      .evt             (evt),
      .acq_rec_valid   (acq_rec_valid),
      .acq_rec         (acq_rec),
      .acq_rec_gen     (acq_rec_gen),
      .acq_rec_take    (acq_rec_take),
      .view            (view),
      .cpl_event       (cpl_event),
      .lock_event      (lock_event),
      .acq_event       (acq_event),
      .acq_queued      (acq_queued),
      .acq_count       (acq_count)
  );

  always_comb begin
    code_ctl.code_idle             = '0;
    code_ctl.code_idle[NUM_CH-1:0] = code_idle;
  end

  // LOOP SETTINGS
  lao_ctl_loop #(
      .NUM_CH(NUM_CH)
  ) u_loop (
      .clk        (clk),
      .rst_n      (rst_n_q),
      .stage_valid(loop_stage_valid),
      .stage_chan (loop_stage_chan),
      .stage_data (loop_stage_data),
      .commit     (loop_commit),
      .loop_cfg   (loop_cfg)
  );

  // RECORDS
  logic               write_valid;
  logic [       63:0] write_data;
  logic               write_last;
  logic [COUNT_W-1:0] free;

  lao_ctl_rec #(
      .NUM_CH      (NUM_CH),
      .DATA_TAPS_EN(DATA_TAPS_EN),
      .VEVL_TAPS_EN(VEVL_TAPS_EN),
      .FIFO_DEPTH  (FIFO_DEPTH)
  ) u_rec (
      .clk         (clk),
      .rst_n       (rst_n_q),
      .port_open   (port_open),
      .rec_en      (rec_en),
      .view        (view),
      .dump_in     (dump_in),
      .dump_fire   (dump_fire),
      .sym_valid   (rpt_in.sym_valid),
      .sym         (rpt_in.sym),
      .evt_valid   (evt_valid),
      .evt         (evt),
      .cpl_valid   (cpl_valid),
      .cpl         (cpl),
      .cpl_take    (cpl_take),
      .acq_valid   (acq_rec_valid),
      .acq         (acq_rec),
      .acq_gen     (acq_rec_gen),
      .acq_take    (acq_rec_take),
      .meas_done   (nco.meas_done),
      .meas_time   (nco.meas_time),
      .meas_rd_chan(nco.meas_rd_chan),
      .meas_rd_data(nco.meas_rd_data),
      .write_valid (write_valid),
      .write_data  (write_data),
      .write_last  (write_last),
      .free        (free),
      .drop_count  (drop_count),
      .drop_clear  (drop_clear),
      .drop_event  (drop_event)
  );

  lao_ctl_ofifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_ofifo (
      .clk        (clk),
      .rst_n      (rst_n_q),
      .port_open  (port_open),
      .write_valid(write_valid),
      .write_data (write_data),
      .write_last (write_last),
      .free       (free),
      .axis       (axis)
  );

endmodule
