// Blanker from unknown state: fill samples leave as known zeros without tags, before and after a
// reset in mid-stream.
module tb_ifm_blank_x;
  import lao_ifm_pkg::*;

`ifdef TB_LOOKAHEAD
  localparam int unsigned LOOKAHEAD = `TB_LOOKAHEAD;
`else
  localparam int unsigned LOOKAHEAD = 128;
`endif
  localparam int unsigned RUN_SAMPLES = 3 * LOOKAHEAD;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  blank_cfg_t staged_cfg;
  int         seed;

  lao_ifm_stream_if up ();
  lao_ifm_stream_if down ();

  lao_ifm_blank #(
      .LOOKAHEAD(LOOKAHEAD)
  ) u_blank (
      .clk         (clk),
      .rst_n       (rst_n),
      .up          (up),
      .down        (down),
      .staged_cfg  (staged_cfg),
      .hits_hold   (),
      .pulses_hold (),
      .blanked_hold(),
      .duty_hold   (),
      .duty_event  (),
      .duty_limited()
  );

  always #1 clk = ~clk;

  // OUTPUT WATCH
  // Outputs are counted from the last reset. The first LOOKAHEAD are fill samples.
  logic watching = 1'b0;
  int   outputs;
  int   errors = 0;

  always @(posedge clk) begin
    if (watching) begin
      if ($isunknown(down.valid)) begin
        $error("down.valid unknown");
        errors++;
      end else if (down.valid) begin
        if ($isunknown(down.tags)) begin
          $error("output %0d: tags unknown", outputs);
          errors++;
        end
        if (outputs < int'(LOOKAHEAD) && (down.tags !== '0 || down.data !== '0)) begin
          $error("fill output %0d: data %h tags %b", outputs, down.data, down.tags);
          errors++;
        end
        if (outputs >= int'(LOOKAHEAD) && $isunknown(down.data)) begin
          $error("output %0d: data unknown", outputs);
          errors++;
        end
        outputs++;
      end
    end
  end

  // STIMULUS
  task automatic run_stream(input int samples, input bit with_marks);
    for (int n = 0; n < samples; n++) begin
      up.valid      <= 1'b1;
      up.data.re    <= XW'($urandom());
      up.data.im    <= XW'($urandom());
      up.tags       <= with_marks ? tags_t'($urandom_range(0, 15) & 4'b1011) : '0;
      up.engaged    <= 1'b0;
      up.reset_down <= 1'b0;
      @(posedge clk);
      up.valid <= 1'b0;
      repeat ($urandom_range(2, 5)) @(posedge clk);
    end
  endtask

  task automatic reset_unit(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    outputs  = 0;
    watching = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    staged_cfg = cfg_reset(1, LOOKAHEAD).blank;
    up.valid   = 1'b0;

    // The line, its tags and flags start unknown.
    reset_unit(4);
    run_stream(RUN_SAMPLES, 1'b1);
    repeat (8) @(posedge clk);

    // A reset with marks in the line, then a fresh fill.
    watching = 1'b0;
    run_stream(20, 1'b1);
    reset_unit(5);
    run_stream(RUN_SAMPLES, 1'b1);
    repeat (8) @(posedge clk);

    if (errors != 0 || outputs != int'(RUN_SAMPLES)) begin
      $display("FAIL ifm-blank-x lookahead %0d: %0d errors, %0d outputs after the last reset",
               LOOKAHEAD, errors, outputs);
      $fatal(1);
    end
    $display("PASS ifm-blank-x lookahead %0d", LOOKAHEAD);
    $finish;
  end

endmodule
