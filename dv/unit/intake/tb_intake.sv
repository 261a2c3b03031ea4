// Self-checking intake testbench with its own model of the intake arithmetic.
module tb_intake;
  import lao_pkg::*;

  localparam int unsigned CYCLES = 120000;
  localparam int unsigned WATCHDOG = CYCLES + 2000;
  localparam int unsigned FIFO_SLOTS = 4;
  localparam int unsigned HIST_BINS = 8;

  // A sample taken in cycle t has its estimate updated at the end of cycle t + 1 and reaches the
  // FIFO in cycle t + 2, where fullness is judged before that cycle's pop.
  localparam int unsigned DC_STAGE = 1;
  localparam int unsigned FIFO_STAGE = 2;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       smp_valid = 1'b0;
  logic [7:0] smp_i = '0;
  logic [7:0] smp_q = '0;
  logic       meas_strobe = 1'b0;
  logic       pop = 1'b0;

  lao_sample_if sample ();
  lao_intake_csr_if csr ();

  assign sample.ready = pop;

  lao_intake dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .smp_valid  (smp_valid),
    .smp_i      (smp_i),
    .smp_q      (smp_q),
    .meas_strobe(meas_strobe),
    .smp_out    (sample),
    .csr        (csr)
  );

  always #5 clk = !clk;

  // MODEL STATE
  typedef struct {
    longint taken;
    int     x_i;
    int     x_q;
    int     dc_shift;
    int     rq_shift;
    int     hist_log2;
    bit     meas;
    bit     tload;
    int     q_i;
    int     q_q;
  } record_t;

  typedef struct {
    int q_i;
    int q_q;
    bit meas;
    bit tload;
  } entry_t;

  longint  cycle;
  bit      model_live;
  record_t pipe                [        $];
  entry_t  fifo                [        $];
  longint  dc_i;
  longint  dc_q;
  bit      strobe_prev;
  bit      meas_armed;
  bit      tload_armed;
  bit      meas_carry;
  bit      tload_carry;
  bit      overrun;
  longint  overrun_count;
  bit      window_open;
  longint  window_position;
  longint  window_last;
  longint  counts              [HIST_BINS];
  longint  bank                [HIST_BINS];
  longint  hist_seq;
  bit      hist_done;

  // tallies that prove the stimulus reached each case
  int      popped;
  int      drops;
  int      windows;
  int      meas_marks;
  int      tload_marks;
  int      carried_marks;
  int      resets;
  int      first_cycle_samples;
  int      errors;

  // REFERENCE ARITHMETIC
  function automatic int requantize(input int y, input int s);
    int r;
    r = (y + ((s > 0) ? (1 << (s - 1)) : 0)) >>> s;
    return (r < -8) ? -8 : (r > 7) ? 7 : r;
  endfunction

  function automatic int remove_dc(input int x, input int k, inout longint dc);
    int y;
    if (k == 0) begin
      dc = 0;
      return x;
    end
    y  = x - int'(dc >>> 16);
    dc = dc + (((longint'(x) <<< 16) - dc) >>> k);
    return y;
  endfunction

  function automatic int bin_of(input int q);
    int magnitude;
    magnitude = (q < 0) ? -q : q;
    return (magnitude > 7) ? 7 : magnitude;
  endfunction

  function automatic int signed4(input logic [3:0] value);
    return int'($signed(value));
  endfunction

  task automatic model_reset();
    pipe.delete();
    fifo.delete();
    dc_i            = 0;
    dc_q            = 0;
    meas_armed      = 0;
    tload_armed     = 0;
    meas_carry      = 0;
    tload_carry     = 0;
    overrun         = 0;
    overrun_count   = 0;
    window_open     = 0;
    window_position = 0;
    window_last     = 0;
    hist_seq        = 0;
    hist_done       = 0;
    foreach (counts[b]) begin
      counts[b] = 0;
      bank[b]   = 0;
    end
  endtask

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // CHECKS AGAINST THE MODEL
  task automatic check_outputs();
    if (sample.valid !== (fifo.size() != 0)) begin
      fail($sformatf("valid %b, model holds %0d samples", sample.valid, fifo.size()));
    end
    if (pop && fifo.size() != 0) begin
      entry_t head;
      head = fifo.pop_front();
      popped++;
      if (signed4(
              sample.smp.i
          ) != head.q_i || signed4(
              sample.smp.q
          ) != head.q_q || sample.meas !== head.meas || sample.tload !== head.tload) begin
        fail($sformatf(
             "popped i %0d q %0d meas %b tload %b, expected i %0d q %0d meas %b tload %b",
             signed4(
                 sample.smp.i
             ),
             signed4(
                 sample.smp.q
             ),
             sample.meas,
             sample.tload,
             head.q_i,
             head.q_q,
             head.meas,
             head.tload
             ));
      end
    end
    if (csr.overrun !== overrun || csr.overrun_count !== 32'(overrun_count)) begin
      fail($sformatf(
           "overrun %b count %0d, expected %b count %0d",
           csr.overrun,
           csr.overrun_count,
           overrun,
           overrun_count
           ));
    end
    if (csr.hist_done !== hist_done || csr.hist_seq !== 32'(hist_seq)) begin
      fail($sformatf(
           "hist_done %b seq %0d, expected %b seq %0d",
           csr.hist_done,
           csr.hist_seq,
           hist_done,
           hist_seq
           ));
    end
    foreach (bank[b]) begin
      if (csr.hist_bin[b] !== 32'(bank[b])) begin
        fail($sformatf("hist bin %0d is %0d, expected %0d", b, csr.hist_bin[b], bank[b]));
      end
    end
    if (csr.dc_i !== 16'(dc_i >>> 8) || csr.dc_q !== 16'(dc_q >>> 8)) begin
      fail($sformatf(
           "dc estimates %0d %0d, expected %0d %0d",
           csr.dc_i,
           csr.dc_q,
           16'(dc_i >>> 8),
           16'(dc_q >>> 8)
           ));
    end
  endtask

  // MODEL STEP FOR ONE CLOCK EDGE
  task automatic model_step(input bit fifo_full);
    bit meas_event;

    meas_event  = (meas_strobe && !strobe_prev) || csr.soft_strobe;
    strobe_prev = meas_strobe;

    if (!rst_logic) begin
      model_reset();
      return;
    end

    hist_done = 0;

    // stages of earlier samples, oldest first
    foreach (pipe[n]) begin
      if (cycle == pipe[n].taken + longint'(DC_STAGE)) begin
        pipe[n].q_i = requantize(remove_dc(pipe[n].x_i, pipe[n].dc_shift, dc_i), pipe[n].rq_shift);
        pipe[n].q_q = requantize(remove_dc(pipe[n].x_q, pipe[n].dc_shift, dc_q), pipe[n].rq_shift);
      end
    end

    if (pipe.size() != 0 && cycle == pipe[0].taken + longint'(FIFO_STAGE)) begin
      record_t record;
      entry_t  entry;
      bit      drop;
      record      = pipe.pop_front();
      entry.q_i   = record.q_i;
      entry.q_q   = record.q_q;
      entry.meas  = record.meas || meas_carry;
      entry.tload = record.tload || tload_carry;
      drop        = fifo_full;
      meas_carry  = drop && entry.meas;
      tload_carry = drop && entry.tload;
      if (!drop) begin
        fifo.push_back(entry);
        meas_marks += int'(entry.meas);
        tload_marks += int'(entry.tload);
        carried_marks += int'((entry.meas && !record.meas) || (entry.tload && !record.tload));
      end

      if (csr.overrun_clear) begin
        overrun       = drop;
        overrun_count = drop ? 1 : 0;
      end else if (drop) begin
        overrun = 1;
        if (overrun_count != 64'hFFFF_FFFF) overrun_count++;
      end
      drops += int'(drop);

      if (!window_open) begin
        int n;
        n = (record.hist_log2 < 8) ? 8 : (record.hist_log2 > 24) ? 24 : record.hist_log2;
        window_last = (longint'(1) << n) - 1;
        window_position = 0;
        window_open = 1;
      end
      counts[bin_of(record.q_i)]++;
      counts[bin_of(record.q_q)]++;
      if (window_position == window_last) begin
        foreach (counts[b]) begin
          bank[b]   = counts[b];
          counts[b] = 0;
        end
        hist_seq++;
        hist_done   = 1;
        window_open = 0;
        windows++;
      end else begin
        window_position++;
      end
    end else if (csr.overrun_clear) begin
      overrun       = 0;
      overrun_count = 0;
    end

    // a new sample in this cycle
    if (smp_valid) begin
      record_t record;
      record.taken     = cycle;
      record.x_i       = int'($signed(smp_i));
      record.x_q       = int'($signed(smp_q));
      record.dc_shift  = int'(csr.dc_shift);
      record.rq_shift  = int'(csr.rq_shift);
      record.hist_log2 = int'(csr.hist_log2);
      record.meas      = meas_armed || meas_event;
      record.tload     = tload_armed || csr.time_load;
      pipe.push_back(record);
      meas_armed  = 0;
      tload_armed = 0;
    end else begin
      meas_armed  = meas_armed || meas_event;
      tload_armed = tload_armed || csr.time_load;
    end
  endtask

  // The intake registers rst_n twice, so its logic sees the reset of two edges ago. Its stages
  // start from any value, so the model counts the first two edges as out of reset and starts
  // checking after the first edge that surely resets the logic.
  logic [1:0] rst_stages = 2'b11;
  logic       rst_logic;

  assign rst_logic = rst_stages[1];

  always @(posedge clk) begin
    bit fifo_full;
    fifo_full = (fifo.size() == FIFO_SLOTS);
    if (model_live) check_outputs();
    model_step(fifo_full);
    if (!rst_logic) model_live <= 1'b1;
    rst_stages <= {rst_stages[0], rst_n};
    cycle++;
  end

  // STIMULUS
  int phase;
  int phase_left;
  int burst_left;
  int idle_left;
  int pop_gap;
  int since_pop;
  int since_sample;
  int dc_offset;
  int spread;
  int reset_at[3];
  int reset_left;
  int exit_wait;
  bit after_reset;

  function automatic logic [7:0] draw_component();
    int value;
    value = dc_offset + $signed($urandom_range(2 * spread, 0)) - spread;
    if ($urandom_range(15, 0) == 0) value = ($urandom_range(1, 0) != 0) ? 127 : -128;
    return 8'((value > 127) ? 127 : (value < -128) ? -128 : value);
  endfunction

  function automatic bit draw_valid();
    case (phase)
      0: return $urandom_range(4, 0) == 0;
      1: return since_sample >= 2;
      2: begin
        if (burst_left > 0) begin
          burst_left--;
          return 1'b1;
        end
        if (idle_left > 0) begin
          idle_left--;
          return 1'b0;
        end
        burst_left = $urandom_range(12, 1) - 1;
        idle_left  = $urandom_range(40, 8);
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    foreach (reset_at[n])
    reset_at[n] = $urandom_range((n + 1) * CYCLES / 4 + 5000, (n + 1) * CYCLES / 4);

    csr.dc_shift      = 4'd3;
    csr.rq_shift      = 3'd3;
    csr.hist_log2     = 5'd8;
    csr.overrun_clear = 1'b0;
    csr.soft_strobe   = 1'b0;
    csr.time_load     = 1'b0;
    dc_offset         = 20;
    spread            = 60;
    pop_gap           = 3;
    repeat (4) @(negedge clk);
    rst_n     = 1'b1;
    exit_wait = 2;

    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);

      // rst_n is first sampled high at E0, and the first sample is taken at E2
      if (exit_wait > 0) begin
        exit_wait--;
        after_reset = (exit_wait == 0);
      end

      // reset in the middle of traffic
      if (reset_left > 0) begin
        reset_left--;
        rst_n = (reset_left == 0);
        if (reset_left == 0) exit_wait = 2;
      end else if (n == reset_at[0] || n == reset_at[1] || n == reset_at[2]) begin
        reset_left = $urandom_range(4, 1);
        rst_n      = 1'b0;
        resets++;
      end

      if (phase_left == 0) begin
        phase      = $urandom_range(3, 0);
        phase_left = $urandom_range(3000, 200);
        pop_gap    = ($urandom_range(3, 0) == 0) ? $urandom_range(8, 4) : 3;
      end
      phase_left--;

      if ($urandom_range(700, 0) == 0) begin
        csr.dc_shift = ($urandom_range(4, 0) == 0) ? 4'd0 : 4'($urandom_range(15, 1));
        dc_offset    = $signed($urandom_range(120, 0)) - 60;
        spread       = $urandom_range(100, 2);
      end
      if ($urandom_range(500, 0) == 0) csr.rq_shift = 3'($urandom_range(7, 0));
      if ($urandom_range(1500, 0) == 0) csr.hist_log2 = 5'($urandom_range(10, 0));

      if ($urandom_range(9, 0) == 0) meas_strobe = !meas_strobe;
      csr.soft_strobe   = ($urandom_range(600, 0) == 0);
      csr.time_load     = ($urandom_range(900, 0) == 0);
      csr.overrun_clear = ($urandom_range(300, 0) == 0);

      smp_valid         = draw_valid() || after_reset;
      if (after_reset && rst_n && rst_logic) first_cycle_samples++;
      after_reset = 1'b0;
      since_sample = smp_valid ? 0 : since_sample + 1;
      smp_i = draw_component();
      smp_q = draw_component();

      // sequencer pops
      since_pop++;
      pop = rst_n && sample.valid && (since_pop >= pop_gap);
      if (pop) since_pop = 0;
    end

    @(negedge clk);
    smp_valid = 1'b0;
    pop       = 1'b0;
    repeat (10) @(negedge clk);

    $display("popped %0d, drops %0d, windows %0d, meas %0d, tload %0d, carried %0d", popped, drops,
             windows, meas_marks, tload_marks, carried_marks);
    $display("resets %0d, samples in the first cycle after reset %0d", resets, first_cycle_samples);
    if (popped < 10000 || drops < 100 || windows < 20 || meas_marks < 100 || tload_marks < 20 ||
        carried_marks < 1 || resets < 3 || first_cycle_samples < 4) begin
      fail("stimulus did not reach every case");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG);
  end

endmodule
