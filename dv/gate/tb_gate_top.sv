// Gate-level reset and register check of the top-level netlist from an unknown start.
`timescale 1ns / 1ps

module tb_gate_top;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 32;
  localparam int unsigned TIMEOUT_CYCLES = 200;

  // Expected register values of the build under test, from the register map
  localparam logic [31:0] ID_VALUE = 32'h4C41_4F45;
  localparam logic [13:0] ID_ADDR = 14'h000;
  localparam logic [13:0] BUILD_ADDR = 14'h004;
  localparam logic [13:0] TIME_LOAD_LO_ADDR = 14'h018;
  localparam logic [13:0] UNMAPPED_ADDR = 14'h00C;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic [31:0] build_value;

  initial begin
    if (!$value$plusargs("build=%h", build_value)) begin
      $fatal(1, "+build=<hex> must give the expected BUILD register");
    end
  end

  logic clk = 1'b0;
  logic rst_n;

  always #1.389 clk = ~clk;

  // PORTS
  logic        smp_valid;
  logic [ 7:0] smp_i;
  logic [ 7:0] smp_q;
  logic        meas_strobe;

  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [13:0] s_axil_awaddr;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [13:0] s_axil_araddr;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;

  logic [ 3:0] s_axi_awid;
  logic [19:0] s_axi_awaddr;
  logic [ 7:0] s_axi_awlen;
  logic [ 2:0] s_axi_awsize;
  logic [ 1:0] s_axi_awburst;
  logic        s_axi_awvalid;
  logic        s_axi_awready;
  logic [63:0] s_axi_wdata;
  logic [ 7:0] s_axi_wstrb;
  logic        s_axi_wlast;
  logic        s_axi_wvalid;
  logic        s_axi_wready;
  logic [ 3:0] s_axi_bid;
  logic [ 1:0] s_axi_bresp;
  logic        s_axi_bvalid;
  logic        s_axi_bready;
  logic [ 3:0] s_axi_arid;
  logic [19:0] s_axi_araddr;
  logic [ 7:0] s_axi_arlen;
  logic [ 2:0] s_axi_arsize;
  logic [ 1:0] s_axi_arburst;
  logic        s_axi_arvalid;
  logic        s_axi_arready;
  logic [ 3:0] s_axi_rid;
  logic [63:0] s_axi_rdata;
  logic [ 1:0] s_axi_rresp;
  logic        s_axi_rlast;
  logic        s_axi_rvalid;
  logic        s_axi_rready;

  logic [63:0] m_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic        m_axis_tlast;

  logic        irq;

  lao_top u_gates (
      .clk           (clk),
      .rst_n         (rst_n),
      .smp_valid     (smp_valid),
      .smp_i         (smp_i),
      .smp_q         (smp_q),
      .meas_strobe   (meas_strobe),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .irq           (irq)
  );

  // CHECKS
  int unsigned errors = 0;

  wire [11:0] control_outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axis_tvalid,
    irq
  };

  // Payloads only count while their valid is high.
  task automatic check_outputs_known(input string phase);
    if ($isunknown(control_outputs)) begin
      $error("%s: control output unknown: %b", phase, control_outputs);
      errors++;
    end
    if (s_axil_bvalid && $isunknown(s_axil_bresp)) begin
      $error("%s: s_axil_bresp unknown while bvalid", phase);
      errors++;
    end
    if (s_axil_rvalid && $isunknown({s_axil_rresp, s_axil_rdata})) begin
      $error("%s: s_axil read data unknown while rvalid", phase);
      errors++;
    end
    if (s_axi_bvalid && $isunknown({s_axi_bid, s_axi_bresp})) begin
      $error("%s: s_axi write response unknown while bvalid", phase);
      errors++;
    end
    if (s_axi_rvalid && $isunknown({s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_rdata})) begin
      $error("%s: s_axi read data unknown while rvalid", phase);
      errors++;
    end
    if (m_axis_tvalid && $isunknown({m_axis_tdata, m_axis_tlast})) begin
      $error("%s: record data unknown while tvalid", phase);
      errors++;
    end
  endtask

  // REGISTER ACCESS
  task automatic axil_read(input logic [13:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned cycles = 0;
    @(posedge clk);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do begin
      @(posedge clk);
      cycles++;
    end while (!s_axil_arready && cycles < TIMEOUT_CYCLES);
    s_axil_arvalid <= 1'b0;
    while (!s_axil_rvalid && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    if (cycles >= TIMEOUT_CYCLES) begin
      $error("read of 0x%h timed out", addr);
      errors++;
    end
    @(posedge clk);
    s_axil_rready <= 1'b0;
  endtask

  task automatic axil_write(input logic [13:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    int unsigned cycles = 0;
    logic address_done = 1'b0;
    logic data_done = 1'b0;
    @(posedge clk);
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    while (!(address_done && data_done) && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
      if (s_axil_awready) begin
        address_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wready) begin
        data_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
    end
    while (!s_axil_bvalid && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    resp = s_axil_bresp;
    if (cycles >= TIMEOUT_CYCLES) begin
      $error("write of 0x%h timed out", addr);
      errors++;
    end
    @(posedge clk);
    s_axil_bready <= 1'b0;
  endtask

  task automatic expect_read(input logic [13:0] addr, input logic [31:0] value,
                             input logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if (data !== value || resp !== expected_resp) begin
      $error("read of 0x%h gave 0x%h resp %b, expected 0x%h resp %b", addr, data, resp, value,
             expected_resp);
      errors++;
    end
  endtask

  // MONITOR
  logic checking = 1'b0;

  always @(negedge clk) begin
    if (checking) begin
      check_outputs_known("after reset");
    end
  end

  // SEQUENCE
  initial begin
    logic [1:0] resp;

    rst_n          = 1'b0;
    smp_valid      = 1'b0;
    smp_i          = '0;
    smp_q          = '0;
    meas_strobe    = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_rready  = 1'b0;
    s_axi_awid     = '0;
    s_axi_awaddr   = '0;
    s_axi_awlen    = '0;
    s_axi_awsize   = '0;
    s_axi_awburst  = '0;
    s_axi_awvalid  = 1'b0;
    s_axi_wdata    = '0;
    s_axi_wstrb    = '0;
    s_axi_wlast    = 1'b0;
    s_axi_wvalid   = 1'b0;
    s_axi_bready   = 1'b0;
    s_axi_arid     = '0;
    s_axi_araddr   = '0;
    s_axi_arlen    = '0;
    s_axi_arsize   = '0;
    s_axi_arburst  = '0;
    s_axi_arvalid  = 1'b0;
    s_axi_rready   = 1'b0;
    m_axis_tready  = 1'b1;

    // While reset is held every ready, valid and irq output must be low once the reset has
    // reached the flops.
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    if (control_outputs !== '0) begin
      $error("outputs not idle in reset: %b", control_outputs);
      errors++;
    end

    @(posedge clk);
    rst_n    <= 1'b1;
    checking <= 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);

    expect_read(ID_ADDR, ID_VALUE, RESP_OKAY);
    expect_read(BUILD_ADDR, build_value, RESP_OKAY);
    expect_read(TIME_LOAD_LO_ADDR, 32'h0, RESP_OKAY);
    axil_write(TIME_LOAD_LO_ADDR, 32'h1234_5678, resp);
    if (resp !== RESP_OKAY) begin
      $error("write of TIME_LOAD_LO answered %b", resp);
      errors++;
    end
    expect_read(TIME_LOAD_LO_ADDR, 32'h1234_5678, RESP_OKAY);
    expect_read(UNMAPPED_ADDR, 32'h0, RESP_SLVERR);

    repeat (IDLE_CYCLES) @(posedge clk);

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
