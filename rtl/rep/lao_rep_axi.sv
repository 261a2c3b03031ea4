// AXI4 code loader: primary words by read-modify-write, secondary codes in place.
module lao_rep_axi
  import lao_pkg::*;
#(
    parameter int unsigned NUM_CH = 24,
    localparam int unsigned WORD_W = 256,
    localparam int unsigned WADDR_W = 8,
    localparam int unsigned LANE_W = 64,
    localparam int unsigned SEC_CHIPS = 128
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         port_open,  // gates the handshake outputs only
           lao_axi_if.slave              axi,
    input  logic            [NUM_CH-1:0] code_idle,
    output logic            [NUM_CH-1:0] code_busy,

    // RAM WRITE ENGINE
    output logic               wr_req,
    output logic               wr_we,
    output logic [ CHAN_W-1:0] wr_chan,
    output logic [WADDR_W-1:0] wr_addr,
    output logic [ WORD_W-1:0] wr_wdata,
    input  logic               wr_gnt,

    // RAM READ ENGINE
    output logic                           rd_req,
    output logic [ CHAN_W-1:0]             rd_chan,
    output logic [WADDR_W-1:0]             rd_addr,
    input  logic                           rd_gnt,
    input  logic [ NUM_CH-1:0][WORD_W-1:0] ram_rdata,

    // SECONDARY CODES
    output logic                                            sec_we,
    output logic [       7:0]                               sec_beat,   // channel, code and half
    output logic [LANE_W-1:0]                               sec_wdata,
    output logic [       7:0]                               sec_strb,
    input  logic [NUM_CH-1:0][NUM_CODES-1:0][SEC_CHIPS-1:0] sec_code
);

  localparam int unsigned ID_W_AXI = 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8 = 3'd3;

  typedef struct packed {
    logic              err;
    logic              sec;
    logic [CHAN_W-1:0] chan;
    logic [1:0]        code;
    logic [7:0]        index;  // word, or secondary beat for sec
    logic [NUM_CH-1:0] mask;   // channels the burst touches
  } dec_t;

  // Address map check of a whole burst. A 2 KiB region holds one primary code, or the
  // secondary codes of 32 channels, so a secondary burst can span several channels.
  // The byte offset in a beat is ignored, as the strobes carry it.
  function automatic dec_t decode(input logic [19:3] addr, input logic [7:0] len,
                                  input logic [2:0] size, input logic [1:0] burst);
    dec_t              dec;
    logic              over_boundary;
    logic [CHAN_W-1:0] last;
    logic [       2:0] unused_low;
    dec                               = '0;
    dec.index                         = addr[10:3];
    {over_boundary, last, unused_low} = {1'b0, addr[10:3]} + {1'b0, len};
    if (addr[19:18] == 2'b00) begin
      dec.chan = addr[17:13];
      dec.code = addr[12:11];
      dec.err  = dec.chan >= CHAN_W'(NUM_CH);
      for (int c = 0; c < NUM_CH; c++) dec.mask[c] = dec.chan == CHAN_W'(c);
    end else begin
      dec.sec  = 1'b1;
      dec.chan = addr[10:6];
      dec.err  = addr[19:18] != 2'b01 || addr[17:11] != '0 || last >= CHAN_W'(NUM_CH);
      for (int c = 0; c < NUM_CH; c++) begin
        dec.mask[c] = dec.chan <= CHAN_W'(c) && last >= CHAN_W'(c);
      end
    end
    if (burst != BURST_INCR || size != SIZE_8 || over_boundary) dec.err = 1'b1;
    if (dec.err) dec.mask = '0;
    return dec;
  endfunction

  function automatic logic [LANE_W-1:0] sec_lane(
      input logic [NUM_CH-1:0][NUM_CODES-1:0][SEC_CHIPS-1:0] code, input logic [7:0] beat);
    for (int c = 0; c < NUM_CH; c++) begin
      if (beat[7:3] == CHAN_W'(c)) return code[c][beat[2:1]][LANE_W*beat[0]+:LANE_W];
    end
    return '0;
  endfunction

  function automatic logic [WORD_W-1:0] ram_word(input logic [NUM_CH-1:0][WORD_W-1:0] rdata,
                                                 input logic [CHAN_W-1:0] chan);
    for (int c = 0; c < NUM_CH; c++) begin
      if (chan == CHAN_W'(c)) return rdata[c];
    end
    return '0;
  endfunction

  // The burst length ends a write burst rather than wlast, and the strobes carry the byte offset.
  logic unused_axi;
  assign unused_axi = ^{axi.wlast, axi.awaddr[2:0], axi.araddr[2:0]};

  // WRITE BURSTS
  // Every ready and valid output comes from a flop loaded with the next state. A burst claims
  // its channels from the cycle after the address handshake, and the idle check is made in that
  // cycle, so that code_busy needs no path from the address port. A command that control starts
  // in the handshake cycle has cleared code_idle by then, and the burst answers SLVERR.
  typedef enum logic [2:0] {
    WR_IDLE,
    WR_CHECK,
    WR_DATA,
    WR_REREAD,
    WR_MERGE,
    WR_RESP
  } wr_state_e;

  wr_state_e                wr_state;
  wr_state_e                wr_next;
  dec_t                     aw_dec;
  logic                     aw_fire;
  logic                     w_fire;
  logic      [ID_W_AXI-1:0] wb_id;
  logic                     wb_err;
  logic                     wb_sec;
  logic      [  CHAN_W-1:0] wb_chan;
  logic      [         1:0] wb_code;
  logic      [         7:0] wb_index;
  logic      [         7:0] wb_left;
  logic      [  NUM_CH-1:0] wb_mask;
  logic      [  LANE_W-1:0] wb_data;
  logic      [         7:0] wb_strb;
  logic      [  NUM_CH-1:0] busy_q;
  logic      [  WORD_W-1:0] merged;
  logic                     awready_q;
  logic                     wready_q;
  logic                     bvalid_q;
  logic      [         1:0] bresp_q;

  assign aw_dec      = decode(axi.awaddr[19:3], axi.awlen, axi.awsize, axi.awburst);
  assign axi.awready = awready_q && port_open;
  assign aw_fire     = axi.awvalid && axi.awready;
  assign code_busy   = busy_q;

  always_comb begin
    wr_req   = 1'b0;
    wr_we    = 1'b0;
    wr_chan  = wb_chan;
    wr_addr  = wb_index;
    wr_wdata = merged;
    case (wr_state)
      WR_DATA:   wr_req = w_fire && !wb_err && !wb_sec;
      WR_REREAD: wr_req = 1'b1;
      WR_MERGE: begin
        wr_req = 1'b1;
        wr_we  = 1'b1;
      end
      default:   ;
    endcase
  end

  always_comb begin
    merged = ram_word(ram_rdata, wb_chan);
    for (int b = 0; b < 8; b++) begin
      if (wb_strb[b]) merged[LANE_W*wb_code+8*b+:8] = wb_data[8*b+:8];
    end
  end

  assign axi.wready = wready_q && port_open;
  assign w_fire     = axi.wvalid && axi.wready;

  assign sec_we     = w_fire && wb_sec && !wb_err;
  assign sec_beat   = wb_index;
  assign sec_wdata  = axi.wdata;
  assign sec_strb   = axi.wstrb;

  // A write that loses the RAM may find its output replaced by the winner's read, so the word is
  // read again before the merge.
  always_comb begin
    wr_next = wr_state;
    case (wr_state)
      WR_IDLE:   if (aw_fire) wr_next = WR_CHECK;
      WR_CHECK:  wr_next = WR_DATA;
      WR_DATA: begin
        if (w_fire) begin
          if (!wb_err && !wb_sec) begin
            wr_next = wr_gnt ? WR_MERGE : WR_REREAD;
          end else if (wb_left == '0) begin
            wr_next = WR_RESP;
          end
        end
      end
      WR_REREAD: if (wr_gnt) wr_next = WR_MERGE;
      WR_MERGE: begin
        if (!wr_gnt) begin
          wr_next = WR_REREAD;
        end else if (wb_left == '0) begin
          wr_next = WR_RESP;
        end else begin
          wr_next = WR_DATA;
        end
      end
      WR_RESP:   if (axi.bready && axi.bvalid) wr_next = WR_IDLE;
      default:   wr_next = WR_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state  <= WR_IDLE;
      busy_q    <= '0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      wr_state  <= wr_next;
      awready_q <= wr_next == WR_IDLE;
      wready_q  <= wr_next == WR_DATA;
      bvalid_q  <= wr_next == WR_RESP;
      if (aw_fire) busy_q <= aw_dec.mask;
      if (wr_state == WR_RESP && wr_next == WR_IDLE) busy_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      wb_id    <= axi.awid;
      wb_err   <= aw_dec.err;
      wb_sec   <= aw_dec.sec;
      wb_chan  <= aw_dec.chan;
      wb_code  <= aw_dec.code;
      wb_index <= aw_dec.index;
      wb_left  <= axi.awlen;
      wb_mask  <= aw_dec.mask;
    end else if (wr_state == WR_CHECK) begin
      if ((wb_mask & ~code_idle) != '0) wb_err <= 1'b1;
    end else if ((w_fire && (wb_err || wb_sec)) || (wr_state == WR_MERGE && wr_gnt)) begin
      wb_index <= wb_index + 1'b1;
      wb_left  <= wb_left - 1'b1;
    end
    if (w_fire) begin
      wb_data <= axi.wdata;
      wb_strb <= axi.wstrb;
    end
    if (wr_next == WR_RESP) bresp_q <= wb_err ? RESP_SLVERR : RESP_OKAY;
  end

  assign axi.bvalid = bvalid_q && port_open;
  assign axi.bid    = wb_id;
  assign axi.bresp  = bresp_q;

  // READ BURSTS
  typedef enum logic [1:0] {
    RD_IDLE,
    RD_ISSUE,
    RD_WAIT,
    RD_OUT
  } rd_state_e;

  rd_state_e                rd_state;
  rd_state_e                rd_next;
  dec_t                     ar_dec;
  logic                     ar_fire;
  logic                     r_fire;
  logic      [ID_W_AXI-1:0] rb_id;
  logic                     rb_err;
  logic                     rb_sec;
  logic      [  CHAN_W-1:0] rb_chan;
  logic      [         1:0] rb_code;
  logic      [         7:0] rb_index;
  logic      [         7:0] rb_left;
  logic      [  LANE_W-1:0] rb_data;
  logic      [  WORD_W-1:0] rb_word;
  logic                     arready_q;
  logic                     rvalid_q;
  logic                     rlast_q;
  logic      [         1:0] rresp_q;

  assign ar_dec      = decode(axi.araddr[19:3], axi.arlen, axi.arsize, axi.arburst);
  assign axi.arready = arready_q && port_open;
  assign ar_fire     = axi.arvalid && axi.arready;
  assign r_fire      = axi.rready && axi.rvalid;

  // Reads touch no code ownership, so the channel mask of a read burst is not needed.
  logic unused_ar_mask;
  assign unused_ar_mask = ^ar_dec.mask;

  assign rb_word = ram_word(ram_rdata, rb_chan);
  assign rd_req = rd_state == RD_ISSUE && !rb_err && !rb_sec;
  assign rd_chan = rb_chan;
  assign rd_addr = rb_index;

  always_comb begin
    rd_next = rd_state;
    case (rd_state)
      RD_IDLE: if (ar_fire) rd_next = RD_ISSUE;
      RD_ISSUE: begin
        if (rb_err || rb_sec) begin
          rd_next = RD_OUT;
        end else if (rd_gnt) begin
          rd_next = RD_WAIT;
        end
      end
      RD_WAIT: rd_next = RD_OUT;
      RD_OUT: begin
        if (r_fire) rd_next = (rb_left == '0) ? RD_IDLE : RD_ISSUE;
      end
      default: rd_next = RD_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_state  <= RD_IDLE;
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      rd_state  <= rd_next;
      arready_q <= rd_next == RD_IDLE;
      rvalid_q  <= rd_next == RD_OUT;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      rb_id    <= axi.arid;
      rb_err   <= ar_dec.err;
      rb_sec   <= ar_dec.sec;
      rb_chan  <= ar_dec.chan;
      rb_code  <= ar_dec.code;
      rb_index <= ar_dec.index;
      rb_left  <= axi.arlen;
    end else if (r_fire) begin
      rb_index <= rb_index + 1'b1;
      rb_left  <= rb_left - 1'b1;
    end
    if (rd_state == RD_ISSUE) begin
      rb_data <= rb_err ? '0 : sec_lane(sec_code, rb_index);
    end else if (rd_state == RD_WAIT) begin
      rb_data <= rb_word[LANE_W*rb_code+:LANE_W];
    end
    if (rd_next == RD_OUT && rd_state != RD_OUT) begin
      rlast_q <= rb_left == '0;
      rresp_q <= rb_err ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign axi.rvalid = rvalid_q && port_open;
  assign axi.rid    = rb_id;
  assign axi.rdata  = rb_data;
  assign axi.rresp  = rresp_q;
  assign axi.rlast  = rlast_q;

endmodule
