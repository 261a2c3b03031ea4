// Loop processor: loop queue, loop state RAM and the sequenced loop datapath.
module lao_trk
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
  parameter int unsigned NUM_ENGINES  = 8,
  parameter bit          DATA_TAPS_EN = 1'b1,
  // The loop reads no very-early or very-late tap, so this build flag has nothing to remove here.
  /* verilator lint_off UNUSEDPARAM */
  parameter bit          VEVL_TAPS_EN = 1'b1
  /* verilator lint_on UNUSEDPARAM */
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
  localparam int unsigned QUEUE_TAPS = NUM_PILOT_TAPS + (DATA_TAPS_EN ? 2 : 0);

  // The loop queue holds only the dump fields that the datapath reads. Synthesis would otherwise
  // remove the register file columns of the unread fields, and the netlist would no longer match
  // the RAM grid of the RTL.
  typedef struct packed {
    logic [CHAN_W-1:0]               chan;
    logic [GEN_W-1:0]                gen;
    logic                            first;
    logic                            sec_wipe;
    logic [CNT_W-1:0]                count;
    logic [TIME_W-1:0]               time_at;
    logic [NUM_CODES-1:0][SEC_W-1:0] sec_idx;
    logic signed [CARR_W-1:0]        carr_freq;
    logic [RATE_W-1:0]               code_rate;
    acc_t [QUEUE_TAPS-1:0]           taps;       // pilot taps, then the data taps
  } queue_word_t;

  // dump tap of each queued tap
  function automatic logic [TAP_W-1:0] queued_tap(input int unsigned index);
    if (index < NUM_PILOT_TAPS) begin
      return PILOT_TAP[index];
    end
    return (index == NUM_PILOT_TAPS) ? TAP_W'(TAP_AD_P) : TAP_W'(TAP_BD_P);
  endfunction

  logic                     rst_n_q;
  logic                     push;
  logic                     head_valid;
  dump_t                    head;
  logic                     head_pop;
  // Queue fill and overflow are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  QPTR_W:0] occupancy;
  logic                     overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     state_re;
  logic        [ADDR_W-1:0] state_raddr;
  trk_state_t               state_rdata;
  logic                     state_we;
  logic        [ADDR_W-1:0] state_waddr;
  trk_state_t               state_wdata;
  queue_word_t              push_word;
  queue_word_t              head_word;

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
  always_comb begin
    push_word.chan      = dump_in.dump.chan;
    push_word.gen       = dump_in.dump.gen;
    push_word.first     = dump_in.dump.first;
    push_word.sec_wipe  = dump_in.dump.sec_wipe;
    push_word.count     = dump_in.dump.count;
    push_word.time_at   = dump_in.dump.time_at;
    push_word.sec_idx   = dump_in.dump.sec_idx;
    push_word.carr_freq = dump_in.dump.carr_freq;
    push_word.code_rate = dump_in.dump.code_rate;
    for (int t = 0; t < QUEUE_TAPS; t++) begin
      push_word.taps[t] = dump_in.dump.taps[queued_tap(t)];
    end
  end

  lao_trk_queue #(
    .DEPTH(QUEUE_DEPTH),
    .WIDTH($bits(queue_word_t))
  ) u_queue (
    .clk       (clk),
    .rst_n     (rst_n_q),
    .push      (push),
    .push_dump (push_word),
    .head_valid(head_valid),
    .head      (head_word),
    .pop       (head_pop),
    .occupancy (occupancy),
    .overflow  (overflow)
  );

  // Fields that are not queued reach the datapath as zero.
  always_comb begin
    head           = '0;
    head.chan      = head_word.chan;
    head.gen       = head_word.gen;
    head.first     = head_word.first;
    head.sec_wipe  = head_word.sec_wipe;
    head.count     = head_word.count;
    head.time_at   = head_word.time_at;
    head.sec_idx   = head_word.sec_idx;
    head.carr_freq = head_word.carr_freq;
    head.code_rate = head_word.code_rate;
    for (int t = 0; t < QUEUE_TAPS; t++) begin
      head.taps[queued_tap(t)] = head_word.taps[t];
    end
  end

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
