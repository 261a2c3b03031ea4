// Gate-level check of the front end's netlist from an unknown start: reset, ID, fill and marks.
`timescale 1ns / 1ps

module tb_gate_ifm;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned EXTRA_SAMPLES = 200;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam logic [31:0] ID_VALUE = 32'h4C49_464D;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  int unsigned lookahead;
  logic [31:0] build_value;

  initial begin
    if (!$value$plusargs("lookahead=%d", lookahead)) $fatal(1, "+lookahead=<n> is missing");
    if (!$value$plusargs("build=%h", build_value)) $fatal(1, "+build=<hex> is missing");
  end

  logic clk = 1'b0;

  always #1.389 clk = ~clk;

  // PORTS
  logic        rst_n;
  logic        in_valid;
  logic [ 7:0] in_i;
  logic [ 7:0] in_q;
  logic        in_strobe;
  logic        out_valid;
  logic [ 7:0] out_i;
  logic [ 7:0] out_q;
  logic        out_strobe;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        irq;

  lao_ifm_top dut (.*);

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("mismatch at %0t: %s", $time, what);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (s_axil_arready !== 1'b1);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (s_axil_rvalid !== 1'b1);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  // OUTPUT MONITOR
  // Every output is known from the first edge after the reset has reached the units. The marks
  // that should leave are counted by the stimulus, from the specification's edge rule.
  bit          monitor = 1'b0;
  int unsigned outputs = 0;
  int unsigned strobes = 0;
  int unsigned fill_seen = 0;

  always @(posedge clk) begin
    if (monitor) begin
      if ($isunknown({out_valid, out_strobe, irq, s_axil_awready, s_axil_wready, s_axil_arready,
                      s_axil_bvalid, s_axil_rvalid})) begin
        fail("unknown control output");
      end
      if (out_strobe === 1'b1 && out_valid !== 1'b1) fail("out_strobe without out_valid");
      if (out_valid === 1'b1) begin
        if ($isunknown({out_i, out_q})) fail("unknown output sample");
        if (outputs < lookahead) begin
          fill_seen++;
          if (out_i !== 8'h00 || out_q !== 8'h00) fail("fill sample not zero");
          if (out_strobe !== 1'b0) fail("mark on a fill sample");
        end
        if (out_strobe === 1'b1) strobes++;
        outputs++;
      end
    end
  end

  // STIMULUS
  int unsigned samples;
  int unsigned marks_due;
  logic [31:0] data;
  logic [ 1:0] resp;

  initial begin
    bit strobe_level;
    bit strobe_last;
    bit mark_wait;
    logic [7:0] marks_line[$];

    rst_n          = 1'b0;
    in_valid       = 1'b0;
    in_i           = '0;
    in_q           = '0;
    in_strobe      = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_rready  = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    monitor = 1'b1;

    read(12'h000, data, resp);
    if (data !== ID_VALUE || resp !== RESP_OKAY) fail($sformatf("ID read 0x%08x", data));
    read(12'h004, data, resp);
    if (data !== build_value || resp !== RESP_OKAY) fail($sformatf("BUILD read 0x%08x", data));

    // one sample every three cycles, a strobe edge every few samples
    samples     = lookahead + EXTRA_SAMPLES;
    marks_due   = 0;
    strobe_last = 1'b0;
    mark_wait   = 1'b0;
    for (int n = 0; n < samples; n++) begin
      bit edge_now;
      strobe_level = ($urandom % 7) < 3;
      edge_now     = strobe_level && !strobe_last;
      strobe_last  = strobe_level;
      marks_line.push_back(8'(mark_wait || edge_now));
      mark_wait    = 1'b0;
      in_valid  <= 1'b1;
      in_i      <= 8'($urandom);
      in_q      <= 8'($urandom);
      in_strobe <= strobe_level;
      @(posedge clk);
      in_valid <= 1'b0;
      repeat (2) @(posedge clk);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);

    // marks of the samples that have left, which are all but the last LOOKAHEAD
    for (int n = 0; n + lookahead < samples; n++) marks_due += marks_line[n];
    if (outputs != samples) fail($sformatf("%0d outputs for %0d samples", outputs, samples));
    if (fill_seen != lookahead) fail($sformatf("%0d fill samples", fill_seen));
    if (strobes != marks_due) fail($sformatf("%0d marks left, %0d expected", strobes, marks_due));
    if (marks_due == 0) fail("no mark in the stimulus");

    if (errors == 0) $display("PASS gate-sim-ifm: %0d samples, %0d marks", samples, strobes);
    else $error("FAIL gate-sim-ifm: %0d mismatches", errors);
    $finish;
  end

endmodule
