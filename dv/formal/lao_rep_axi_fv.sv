// Formal harness of code memory ownership in the AXI4 code loader.
module lao_rep_axi_fv
  import lao_pkg::*;
#(
    parameter int unsigned NUM_CH = 2
) (
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic                                    reset_pick,
    input logic [       3:0]                       awid,
    input logic [      19:0]                       awaddr,
    input logic [       7:0]                       awlen,
    input logic [       2:0]                       awsize,
    input logic [       1:0]                       awburst,
    input logic                                    awvalid,
    input logic [      63:0]                       wdata,
    input logic [       7:0]                       wstrb,
    input logic                                    wlast,
    input logic                                    wvalid,
    input logic                                    bready,
    input logic [       3:0]                       arid,
    input logic [      19:0]                       araddr,
    input logic [       7:0]                       arlen,
    input logic [       2:0]                       arsize,
    input logic [       1:0]                       arburst,
    input logic                                    arvalid,
    input logic                                    rready,
    input logic [NUM_CH-1:0]                       code_idle,
    input logic                                    wr_gnt,
    input logic                                    rd_gnt,
    input logic [NUM_CH-1:0][      256-1:0]        ram_rdata,
    input logic [NUM_CH-1:0][NUM_CODES-1:0][127:0] sec_code
);

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // DUT
  lao_axi_if axi ();

  assign axi.awid    = awid;
  assign axi.awaddr  = awaddr;
  assign axi.awlen   = awlen;
  assign axi.awsize  = awsize;
  assign axi.awburst = awburst;
  assign axi.awvalid = awvalid;
  assign axi.wdata   = wdata;
  assign axi.wstrb   = wstrb;
  assign axi.wlast   = wlast;
  assign axi.wvalid  = wvalid;
  assign axi.bready  = bready;
  assign axi.arid    = arid;
  assign axi.araddr  = araddr;
  assign axi.arlen   = arlen;
  assign axi.arsize  = arsize;
  assign axi.arburst = arburst;
  assign axi.arvalid = arvalid;
  assign axi.rready  = rready;

  logic [NUM_CH-1:0] code_busy;
  logic              wr_req;
  logic              wr_we;
  logic [CHAN_W-1:0] wr_chan;
  logic [       7:0] sec_beat;
  logic              sec_we;

  lao_rep_axi #(
      .NUM_CH(NUM_CH)
  ) u_axi (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_open (rst_n),
      .axi       (axi),
      .code_idle(code_idle),
      .code_busy(code_busy),
      .wr_req   (wr_req),
      .wr_we    (wr_we),
      .wr_chan  (wr_chan),
      .wr_addr  (),
      .wr_wdata (),
      .wr_gnt   (wr_gnt),
      .rd_req   (),
      .rd_chan  (),
      .rd_addr  (),
      .rd_gnt   (rd_gnt),
      .ram_rdata(ram_rdata),
      .sec_we   (sec_we),
      .sec_beat (sec_beat),
      .sec_wdata(),
      .sec_strb (),
      .sec_code (sec_code)
  );

  // OWNERSHIP
  // A channel is owned by the loader from a cycle in which control showed it idle and the loader
  // raised its busy flag, for as long as the flag then stays high. Every code write must fall in
  // such a window, so control, which starts a channel only while its busy flag is low, never sees
  // its code change.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic owned;
    logic write_here;

    always_ff @(posedge clk) begin
      owned <= rst_n && code_busy[c] && (owned || code_idle[c]);
    end

    assign write_here = (wr_req && wr_we && wr_gnt && wr_chan == CHAN_W'(c)) ||
                        (sec_we && sec_beat[7:3] == CHAN_W'(c));

    a_write_owned :
    assert property (@(posedge clk)
        !rst_n || !write_here || (code_busy[c] && (owned || code_idle[c])));

    c_code_write :
    cover property (@(posedge clk)
        rst_n && wr_we && wr_gnt && wr_chan == CHAN_W'(c) && !code_idle[c]);

    c_secondary_write :
    cover property (@(posedge clk) rst_n && sec_we && sec_beat[7:3] == CHAN_W'(c) && !code_idle[c]);
  end

endmodule
