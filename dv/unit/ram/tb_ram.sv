// RAM wrapper testbench over the shapes of the design and odd shapes of every tiling.
module tb_ram;

  // SHAPES
  // Single-port shapes first. Depth 64 x 64 stays in flops, the rest are tiled from macros.
  localparam int unsigned SHAPES = 21;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{
      256,
      256,
      64,
      65,
      1000,
      3000,
      300,
      600,
      4000,
      32,
      32,
      96,
      48,
      512,
      64,
      64,
      200,
      300,
      16,
      100,
      4
  };
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{
      256,
      64,
      64,
      64,
      77,
      10,
      40,
      100,
      39,
      1866,
      807,
      361,
      341,
      65,
      64,
      65,
      65,
      70,
      300,
      47,
      1025
  };
  localparam int unsigned SINGLE_SHAPES = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];
  int reads[SHAPES];
  int holds[SHAPES];
  int same_word[SHAPES];

  always #5 clk = !clk;

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    tb_ram_check #(
        .DEPTH (SHAPE_DEPTH[s]),
        .WIDTH (SHAPE_WIDTH[s]),
        .SINGLE(s < SINGLE_SHAPES)
    ) u_check (
        .clk      (clk),
        .rst_n    (rst_n),
        .done     (done[s]),
        .errors   (errors[s]),
        .reads    (reads[s]),
        .holds    (holds[s]),
        .same_word(same_word[s])
    );
  end

  // RESULT
  // Every shape must have checked reads, held words and reads of the word written the cycle before.
  initial begin
    int failures;
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    @(posedge clk);
    failures = 0;
    for (int s = 0; s < SHAPES; s++) begin
      $display("%s %0d x %0d: %0d reads, %0d held cycles, %0d same-word reads, %0d errors",
               s < SINGLE_SHAPES ? "single-port" : "1r1w       ", SHAPE_DEPTH[s], SHAPE_WIDTH[s],
               reads[s], holds[s], same_word[s], errors[s]);
      if (errors[s] != 0 || reads[s] < 1000 || holds[s] < 1000 || same_word[s] < 10) failures++;
    end
    if (failures == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d shapes", failures);
    end
    $finish;
  end

endmodule
