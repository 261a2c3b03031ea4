// Code memory, code loader, chip windows and tap replicas.
module lao_rep
  import lao_pkg::*;
#(
    parameter int unsigned NUM_ENGINES  = 8,
    parameter bit          DATA_TAPS_EN = 1'b1,
    parameter bit          VEVL_TAPS_EN = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
          lao_slot_if.dst     slot_in,
          lao_rep_if.rep      rep_out,
          lao_axi_if.slave    axi,
          lao_code_ctl_if.rep code_ctl,
          lao_acq_code_if.rep acq_code,
          lao_sec_rd_if.rep   sec_rd
);

  localparam int unsigned NUM_CH = SLOTS * NUM_ENGINES;
  localparam int unsigned WORD_W = 256;
  localparam int unsigned DEPTH = 256;
  localparam int unsigned WADDR_W = 8;
  localparam int unsigned LANE_W = 64;  // one code of a word, one AXI4 beat
  localparam int unsigned SEC_CHIPS = 128;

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

  // RAM PORTS
  logic [     NUM_CH-1:0]                               ram_en;
  logic [     NUM_CH-1:0]                               ram_we;
  logic [     NUM_CH-1:0][  WADDR_W-1:0]                ram_addr;
  logic [     NUM_CH-1:0][   WORD_W-1:0]                ram_rdata;
  logic [     NUM_CH-1:0]                               track_claim;
  logic [     NUM_CH-1:0]                               track_rd;
  logic [NUM_ENGINES-1:0][  WADDR_W-1:0]                track_addr;
  logic [     NUM_CH-1:0]                               flush;

  // LOADER REQUESTS
  logic                                                 wr_req;
  logic                                                 wr_we;
  logic [     CHAN_W-1:0]                               wr_chan;
  logic [    WADDR_W-1:0]                               wr_addr;
  logic [     WORD_W-1:0]                               wr_wdata;
  logic                                                 wr_gnt;
  logic                                                 rd_req;
  logic [     CHAN_W-1:0]                               rd_chan;
  logic [    WADDR_W-1:0]                               rd_addr;
  logic                                                 rd_gnt;
  logic                                                 sec_we;
  logic [            7:0]                               sec_beat;
  logic [     LANE_W-1:0]                               sec_wdata;
  logic [            7:0]                               sec_strb;

  logic [     NUM_CH-1:0][NUM_CODES-1:0][SEC_CHIPS-1:0] sec_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_ENGINES-1:0]                               window_miss;  // for the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  // ENGINES
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    lao_rep_engine #(
        .DATA_TAPS_EN(DATA_TAPS_EN),
        .VEVL_TAPS_EN(VEVL_TAPS_EN)
    ) u_engine (
        .clk        (clk),
        .rst_n      (rst_n_q),
        .slot_valid (slot_in.slot.valid),
        .slot       (slot_in.slot.slot),
        .tick       (slot_in.tick[e]),
        .cfg        (slot_in.cfg[e]),
        .sec_code   (sec_q[SLOTS*e+:SLOTS]),
        .ram_claim  (track_claim[SLOTS*e+:SLOTS]),
        .ram_rd     (track_rd[SLOTS*e+:SLOTS]),
        .ram_addr   (track_addr[e]),
        .ram_rdata  (ram_rdata[SLOTS*e+:SLOTS]),
        .flush      (flush[SLOTS*e+:SLOTS]),
        .replica    (rep_out.replica[e]),
        .window_miss(window_miss[e])
    );
  end

  // CODE LOADER
  lao_rep_axi #(
      .NUM_CH(NUM_CH)
  ) u_axi (
      .clk      (clk),
      .rst_n    (rst_n_q),
      .port_open(port_open),
      .axi      (axi),
      .code_idle(code_ctl.code_idle[NUM_CH-1:0]),
      .code_busy(code_ctl.code_busy[NUM_CH-1:0]),
      .wr_req   (wr_req),
      .wr_we    (wr_we),
      .wr_chan  (wr_chan),
      .wr_addr  (wr_addr),
      .wr_wdata (wr_wdata),
      .wr_gnt   (wr_gnt),
      .rd_req   (rd_req),
      .rd_chan  (rd_chan),
      .rd_addr  (rd_addr),
      .rd_gnt   (rd_gnt),
      .ram_rdata(ram_rdata),
      .sec_we   (sec_we),
      .sec_beat (sec_beat),
      .sec_wdata(sec_wdata),
      .sec_strb (sec_strb),
      .sec_code (sec_q)
  );

  if (NUM_CH < MAX_CHANNELS) begin : g_busy_pad
    assign code_ctl.code_busy[MAX_CHANNELS-1:NUM_CH] = '0;
  end

  // RAM ARBITRATION
  // Tracking owns a channel's RAM in every cycle after one of its ticks, whether it reads or
  // not, so the loader and acquisition see a grant that depends on flops only.
  logic                 acq_ram;
  logic                 acq_valid_chan;
  logic [   CHAN_W-1:0] acq_chan;
  logic [2**CHAN_W-1:0] claim;  // padded so that every channel number indexes it

  // ACQUISITION REQUEST BUFFER
  // Requests wait in two entries until their channel's RAM is free, so that req_ready comes
  // from a flop and no path runs from the request to it.
  typedef struct packed {
    logic [CHAN_W-1:0] chan;
    logic [1:0]        code;
    logic              sec;
    logic [7:0]        word;
  } acq_req_t;

  localparam int unsigned ACQ_DEPTH = 2;

  acq_req_t       acq_buf        [ACQ_DEPTH];
  acq_req_t       acq_head;
  logic           acq_wr_ptr;
  logic           acq_rd_ptr;
  logic     [1:0] acq_count;
  logic     [1:0] acq_count_next;
  logic           acq_ready_q;
  logic           acq_accept;
  logic           acq_issue;

  assign acq_accept     = acq_code.req_valid && acq_code.req_ready;
  assign acq_head       = acq_buf[acq_rd_ptr];
  assign acq_chan       = acq_head.chan;
  assign acq_valid_chan = acq_chan < CHAN_W'(NUM_CH);
  assign acq_issue      = acq_count != '0 && (acq_head.sec || !acq_valid_chan || !claim[acq_chan]);
  assign acq_count_next = acq_count + 2'(acq_accept) - 2'(acq_issue);

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      acq_wr_ptr  <= 1'b0;
      acq_rd_ptr  <= 1'b0;
      acq_count   <= '0;
      acq_ready_q <= 1'b0;
    end else begin
      if (acq_accept) acq_wr_ptr <= !acq_wr_ptr;
      if (acq_issue) acq_rd_ptr <= !acq_rd_ptr;
      acq_count   <= acq_count_next;
      acq_ready_q <= acq_count_next != 2'(ACQ_DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (acq_accept) begin
      acq_buf[acq_wr_ptr] <= '{
          chan: acq_code.req_chan,
          code: acq_code.req_code,
          sec: acq_code.req_sec,
          word: acq_code.req_word
      };
    end
  end

  assign acq_code.req_ready = acq_ready_q && port_open;
  assign claim = (2 ** CHAN_W)'(track_claim);
  assign acq_ram = acq_issue && !acq_head.sec && acq_valid_chan;

  assign wr_gnt = wr_req && !claim[wr_chan] && !(acq_ram && acq_chan == wr_chan);
  assign rd_gnt = rd_req && !claim[rd_chan] && !(acq_ram && acq_chan == rd_chan) &&
                  !(wr_req && wr_chan == rd_chan);

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic acq_here;
      logic wr_here;
      logic rd_here;
      acq_here = acq_ram && acq_chan == CHAN_W'(c);
      wr_here = wr_gnt && wr_chan == CHAN_W'(c);
      rd_here = rd_gnt && rd_chan == CHAN_W'(c);
      ram_en[c] = track_rd[c] || acq_here || wr_here || rd_here;
      ram_we[c] = wr_here && wr_we;
      flush[c] = wr_here && wr_we;
      ram_addr[c] = track_claim[c] ? track_addr[c/SLOTS] :
                    acq_here ? acq_head.word : wr_here ? wr_addr : rd_addr;
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ram
    lao_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[c]),
        .we   (ram_we[c]),
        .addr (ram_addr[c]),
        .wdata(wr_wdata),
        .rdata(ram_rdata[c])
    );
  end

  // SECONDARY CODES
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < 8; b++) begin
        if (sec_we && sec_strb[b] && sec_beat[7:3] == CHAN_W'(c)) begin
          sec_q[c][sec_beat[2:1]][LANE_W*sec_beat[0]+8*b+:8] <= sec_wdata[8*b+:8];
        end
      end
    end
  end

  // ACQUISITION READS
  logic              acq1_valid;
  logic              acq1_sec;
  logic              acq1_in_build;
  logic [CHAN_W-1:0] acq1_chan;
  logic [       1:0] acq1_code;
  logic              acq1_half;
  logic [LANE_W-1:0] acq1_data;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      acq1_valid         <= 1'b0;
      acq_code.rsp_valid <= 1'b0;
    end else begin
      acq1_valid         <= acq_issue;
      acq_code.rsp_valid <= acq1_valid;
    end
  end

  always_ff @(posedge clk) begin
    acq1_sec          <= acq_head.sec;
    acq1_in_build     <= acq_valid_chan;
    acq1_chan         <= acq_chan;
    acq1_code         <= acq_head.code;
    acq1_half         <= acq_head.word[0];
    acq_code.rsp_data <= acq1_data;
  end

  always_comb begin
    acq1_data = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (acq1_in_build && acq1_chan == CHAN_W'(c)) begin
        acq1_data = acq1_sec ? sec_q[c][acq1_code][LANE_W*acq1_half+:LANE_W] :
                               ram_rdata[c][LANE_W*acq1_code+:LANE_W];
      end
    end
  end

  // LOOP PROCESSOR SECONDARY READS
  if (sec_rd.SEC_RD_LAT != 2) begin : g_sec_lat
    $error("the secondary read path below has two register stages");
  end

  logic              sec1_valid;
  logic [CHAN_W-1:0] sec1_chan;
  logic [       1:0] sec1_code;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      sec1_valid       <= 1'b0;
      sec_rd.rsp_valid <= 1'b0;
    end else begin
      sec1_valid       <= sec_rd.req_valid;
      sec_rd.rsp_valid <= sec1_valid;
    end
  end

  always_ff @(posedge clk) begin
    sec1_chan       <= sec_rd.req_chan;
    sec1_code       <= sec_rd.req_code;
    sec_rd.rsp_data <= (sec1_chan < CHAN_W'(NUM_CH)) ? sec_q[sec1_chan][sec1_code] : '0;
  end

endmodule
