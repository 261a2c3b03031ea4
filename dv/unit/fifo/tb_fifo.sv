// FIFO testbench with random valid and ready against a queue model.
module tb_fifo #(
  parameter int unsigned DEPTH = 4,
  parameter int unsigned WIDTH = 8
);

  localparam int unsigned CYCLES = 50000;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam bit USE_RAM = (DEPTH * WIDTH) > 4096;

  // A word pushed into the empty RAM form reaches the output three cycles later.
  localparam int unsigned MAX_WAIT = USE_RAM ? 3 : 0;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               in_valid = 1'b0;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data = '0;
  logic               out_valid;
  logic               out_ready = 1'b0;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  lao_fifo #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
  );

  always #5 clk = !clk;

  // MODEL AND CHECKS
  logic [WIDTH-1:0] model       [$];
  int               waiting;
  int               pushes;
  int               pops;
  int               full_cycles;
  int               streaming;
  int               errors;
  bit               live;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      waiting = 0;
      live    = 1'b1;
    end else if (live) begin
      if (count !== COUNT_W'(model.size()))
        fail($sformatf("count %0d, model %0d", count, model.size()));
      if (in_ready !== (model.size() < DEPTH))
        fail($sformatf("in_ready %b with %0d words", in_ready, model.size()));
      if (out_valid && model.size() == 0) fail("valid while empty");
      if (!USE_RAM && out_valid !== (model.size() != 0)) fail("valid does not follow occupancy");
      if (USE_RAM && model.size() >= 3 && !out_valid) fail("read-ahead fell behind");
      waiting = (model.size() != 0 && !out_valid) ? waiting + 1 : 0;
      if (waiting > MAX_WAIT) fail($sformatf("head word waited %0d cycles", waiting));
      full_cycles += int'(model.size() == DEPTH);

      if (out_valid && out_ready && model.size() != 0) begin
        logic [WIDTH-1:0] head;
        head = model.pop_front();
        pops++;
        if (out_data !== head) fail($sformatf("popped %h, expected %h", out_data, head));
        streaming += int'(in_valid && in_ready);
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end
  end

  // STIMULUS
  initial begin
    int seed;
    int phase_left;
    int push_percent;
    int pop_percent;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (phase_left == 0) begin
        phase_left   = $urandom_range(2000, 50);
        push_percent = ($urandom_range(3, 0) == 0) ? 100 : $urandom_range(100, 0);
        pop_percent  = ($urandom_range(3, 0) == 0) ? 100 : $urandom_range(100, 0);
      end
      phase_left--;
      if (n == CYCLES / 2) begin
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
      in_valid  = ($urandom_range(99, 0) < push_percent);
      in_data   = WIDTH'({$urandom, $urandom});
      out_ready = ($urandom_range(99, 0) < pop_percent);
    end

    $display("pushes %0d, pops %0d, full cycles %0d, push with pop %0d", pushes, pops, full_cycles,
             streaming);
    if (pops < CYCLES / 10 || full_cycles < 100 || streaming < 1000)
      fail("stimulus did not reach every case");
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
