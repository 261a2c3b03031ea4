// Loop processor: loop queue, loop state RAM and the sequenced loop datapath.
module lao_trk
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
  parameter int unsigned NUM_ENGINES  = 8,
  parameter bit          DATA_TAPS_EN = 1'b1,
  parameter bit          VEVL_TAPS_EN = 1'b1
) (
  input logic               clk,
  input logic               rst_n,
        lao_dump_if.loop    dump_in,
        lao_upd_if.src      upd_out,
        lao_report_if.src   rpt_out,
        lao_loop_cfg_if.trk loop_cfg,
        lao_sec_rd_if.trk   sec_rd
);

  localparam int unsigned NUM_CHANNELS = SLOTS * NUM_ENGINES;
  localparam int unsigned ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned STATE_DEPTH = 1 << ADDR_W;  // a power of two, so no read passes the end
  localparam int unsigned QUEUE_DEPTH = 32;  // one dump from every channel of the largest build
  localparam int unsigned QPTR_W = $clog2(QUEUE_DEPTH);

  logic                    rst_n_q;
  logic                    push;
  logic                    head_valid;
  dump_t                   head;
  logic                    head_pop;
  // Queue fill and overflow are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  QPTR_W:0] occupancy;
  logic                    overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    state_re;
  logic       [ADDR_W-1:0] state_raddr;
  trk_state_t              state_rdata;
  logic                    state_we;
  logic       [ADDR_W-1:0] state_waddr;
  trk_state_t              state_wdata;
  dump_t                   push_dump;

  // Taps left out of the build are stored as zero.
  always_comb begin
    push_dump = dump_in.dump;
    if (!VEVL_TAPS_EN) begin
      push_dump.taps[TAP_FB_VE] = '0;
      push_dump.taps[TAP_FB_VL] = '0;
    end
    if (!DATA_TAPS_EN) begin
      push_dump.taps[TAP_AD_P] = '0;
      push_dump.taps[TAP_BD_P] = '0;
    end
  end

  lao_reset #(
    .STAGES(2)
  ) u_reset (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n    (rst_n_q),
    .port_open()
  );

  assign push = dump_in.valid && dump_in.ready;

  // LOOP QUEUE
  lao_trk_queue #(
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk       (clk),
    .rst_n     (rst_n_q),
    .push      (push),
    .push_dump (push_dump),
    .head_valid(head_valid),
    .head      (head),
    .pop       (head_pop),
    .occupancy (occupancy),
    .overflow  (overflow)
  );

  // LOOP STATE
  lao_ram_1r1w #(
    .DEPTH(STATE_DEPTH),
    .WIDTH($bits(trk_state_t))
  ) u_state_ram (
    .clk  (clk),
    .re   (state_re),
    .raddr(state_raddr),
    .rdata(state_rdata),
    .we   (state_we),
    .waddr(state_waddr),
    .wdata(state_wdata)
  );

  // DATAPATH
  lao_trk_core #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .DATA_TAPS_EN(DATA_TAPS_EN)
  ) u_core (
    .clk          (clk),
    .rst_n        (rst_n_q),
    .head_valid   (head_valid),
    .head         (head),
    .head_pop     (head_pop),
    .cfg_chan     (loop_cfg.rd_chan),
    .cfg_data     (loop_cfg.rd_data),
    .state_re     (state_re),
    .state_raddr  (state_raddr),
    .state_rdata  (state_rdata),
    .state_we     (state_we),
    .state_waddr  (state_waddr),
    .state_wdata  (state_wdata),
    .sec_req_valid(sec_rd.req_valid),
    .sec_req_chan (sec_rd.req_chan),
    .sec_req_code (sec_rd.req_code),
    .sec_rsp_valid(sec_rd.rsp_valid),
    .sec_rsp_data (sec_rd.rsp_data),
    .upd_valid    (upd_out.valid),
    .upd          (upd_out.upd),
    .rpt_valid    (rpt_out.rpt_valid),
    .rpt          (rpt_out.rpt),
    .sym_valid    (rpt_out.sym_valid),
    .sym          (rpt_out.sym)
  );

endmodule
