`ifndef CORR_ENGINES
`define CORR_ENGINES 8
`endif
`ifndef CORR_DATA_TAPS
`define CORR_DATA_TAPS 1
`endif
`ifndef CORR_VEVL_TAPS
`define CORR_VEVL_TAPS 1
`endif

module tb;
  import lao_pkg::*;

  localparam int unsigned NUM_ENGINES = `CORR_ENGINES;
  localparam bit DATA_TAPS_EN = `CORR_DATA_TAPS;
  localparam bit VEVL_TAPS_EN = `CORR_VEVL_TAPS;
  localparam int unsigned NUM_CHANNELS = SLOTS * NUM_ENGINES;
  localparam logic [NUM_TAPS_MAX-1:0] TAP_MASK = tap_mask(VEVL_TAPS_EN, DATA_TAPS_EN);

  // Every full buffer is served within one round of the arbiter, so a dump spacing of one round
  // at the longest ready stall keeps the buffers from overflowing.
  localparam int unsigned MAX_STALL = 20;
  localparam int unsigned MIN_SPACING = (NUM_CHANNELS * (MAX_STALL + 1) + 24) / 3 + 1;

  localparam int unsigned RANDOM_CYCLES = 120_000;
  localparam int unsigned SAT_SAMPLES = (1 << 19) + 5;
  localparam int unsigned WATCHDOG = RANDOM_CYCLES + 3 * SAT_SAMPLES + 10_000;
  localparam longint ACC_MAX = (64'sd1 <<< (ACC_W - 1)) - 1;
  localparam longint ACC_MIN = -(64'sd1 <<< (ACC_W - 1));

  // Wipeoff table, k = 0 to 15.
  localparam int COS_TABLE[16] = '{3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1, 1, 2, 2, 3};
  localparam int SIN_TABLE[16] = '{1, 2, 2, 3, 3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1};

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  lao_slot_if #(.NUM_ENGINES(NUM_ENGINES)) slot_bus ();
  lao_rep_if #(.NUM_ENGINES(NUM_ENGINES)) rep_bus ();
  lao_dump_if dump_bus ();

  lao_corr #(
    .NUM_ENGINES (NUM_ENGINES),
    .DATA_TAPS_EN(DATA_TAPS_EN),
    .VEVL_TAPS_EN(VEVL_TAPS_EN)
  ) dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .slot_in (slot_bus),
    .rep_in  (rep_bus),
    .dump_out(dump_bus)
  );

  // REFERENCE MODEL
  typedef struct {
    longint      sum_i[NUM_TAPS_MAX];
    longint      sum_q[NUM_TAPS_MAX];
    int unsigned count;
    bit          sat;
    dump_t       meta;
  } chan_state_t;

  chan_state_t state   [NUM_CHANNELS];
  dump_t       expected[NUM_CHANNELS] [$];

  function automatic longint clamp(input longint value, inout bit sat);
    if (value > ACC_MAX) begin
      sat = 1'b1;
      return ACC_MAX;
    end
    if (value < ACC_MIN) begin
      sat = 1'b1;
      return ACC_MIN;
    end
    return value;
  endfunction

  task automatic model_reset();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int t = 0; t < NUM_TAPS_MAX; t++) begin
        state[c].sum_i[t] = 0;
        state[c].sum_q[t] = 0;
      end
      state[c].count = 0;
      state[c].sat   = 1'b0;
      state[c].meta  = '0;
      expected[c].delete();
    end
  endtask

  function automatic dump_t model_dump(input int c);
    dump_t d;
    d       = state[c].meta;
    d.chan  = CHAN_W'(c);
    d.count = CNT_W'(state[c].count);
    d.sat   = state[c].sat;
    for (int t = 0; t < NUM_TAPS_MAX; t++) begin
      d.taps[t].i = TAP_MASK[t] ? ACC_W'(state[c].sum_i[t]) : '0;
      d.taps[t].q = TAP_MASK[t] ? ACC_W'(state[c].sum_q[t]) : '0;
    end
    return d;
  endfunction

  task automatic model_wipe(input int xi, input int xq, input int k, output int wi, output int wq);
    wi = xi * COS_TABLE[k] + xq * SIN_TABLE[k];
    wq = xq * COS_TABLE[k] - xi * SIN_TABLE[k];
  endtask

  task automatic model_tick(input int c, input slot_t s, input tick_t k,
                            input rep_t replica[NUM_TAPS_MAX]);
    int wi, wq, re, im;
    if (k.dump) begin
      expected[c].push_back(model_dump(c));
    end
    if (k.istart) begin
      for (int t = 0; t < NUM_TAPS_MAX; t++) begin
        state[c].sum_i[t] = 0;
        state[c].sum_q[t] = 0;
      end
      state[c].count          = 0;
      state[c].sat            = 1'b0;
      state[c].meta           = '0;
      state[c].meta.time_at   = s.time_at;
      state[c].meta.gen       = k.gen;
      state[c].meta.first     = k.first;
      state[c].meta.sec_idx   = k.sec_idx;
      state[c].meta.sec_wipe  = k.sec_wipe;
      state[c].meta.carr_freq = k.carr_freq;
      state[c].meta.code_rate = k.code_rate;
    end
    if (k.acc) begin
      model_wipe(int'(s.smp.i), int'(s.smp.q), int'(k.carr_idx), wi, wq);
      for (int t = 0; t < NUM_TAPS_MAX; t++) begin
        bit tap_sat;
        tap_sat = 1'b0;
        re = int'(replica[t].re);
        im = int'(replica[t].im);
        state[c].sum_i[t] = clamp(state[c].sum_i[t] + wi * re + wq * im, tap_sat);
        state[c].sum_q[t] = clamp(state[c].sum_q[t] + wq * re - wi * im, tap_sat);
        if (TAP_MASK[t] && tap_sat) begin
          state[c].sat = 1'b1;
        end
      end
      state[c].count = (state[c].count + 1) % (1 << CNT_W);
    end
  endtask

  // STIMULUS CONTROL
  typedef enum int {
    PH_RANDOM,
    PH_SAT,
    PH_DRAIN
  } phase_e;

  phase_e phase = PH_RANDOM;
  bit reset_req;
  int reset_cycles;
  bit fresh;  // first sample after reset
  int unsigned stall_left;
  int unsigned low_run;
  longint unsigned time_now;
  int slot_next;  // slot issued next, 0 starts a sample
  smp_t smp_now;

  // per-channel integration plan
  int until_boundary[NUM_CHANNELS];
  int since_dump[NUM_CHANNELS];
  bit open[NUM_CHANNELS];
  bit sat_target[NUM_CHANNELS];
  logic [GEN_W-1:0] gen[NUM_CHANNELS];

  // replica delay line and the tick awaiting the model
  rep_t rep_line[REP_LAT][NUM_ENGINES][NUM_TAPS_MAX];
  slot_t sent_slot;
  tick_t sent_tick[NUM_ENGINES];
  rep_t sent_rep[NUM_ENGINES][NUM_TAPS_MAX];

  // statistics
  int compared;
  int errors;
  int sat_dumps;
  int clean_long_dumps;
  int reset_dumps;
  int stall_cycles;
  int empty_dumps;
  int resets;
  bit after_reset;

  function automatic int pick(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic rep_t random_replica(input int tap);
    int outer, inner, sc, a, b, pa, pb, da, db;
    rep_t r;
    outer = pick(0, 4);
    inner = pick(0, 4);
    sc    = pick(0, 7);
    case (sc)
      0: begin
        a = outer;
        b = inner;
      end
      1: begin
        a = inner;
        b = outer;
      end
      2: begin
        a = -inner;
        b = outer;
      end
      3: begin
        a = -outer;
        b = inner;
      end
      4: begin
        a = -outer;
        b = -inner;
      end
      5: begin
        a = -inner;
        b = -outer;
      end
      6: begin
        a = inner;
        b = -outer;
      end
      default: begin
        a = outer;
        b = -inner;
      end
    endcase
    pa = $urandom_range(1) != 0 ? 1 : -1;
    pb = $urandom_range(1) != 0 ? 1 : -1;
    da = $urandom_range(1) != 0 ? 1 : -1;
    db = $urandom_range(1) != 0 ? 1 : -1;
    if (tap <= int'(TAP_FB_VL)) begin
      r.re = REP_W'(b * (pa - pb));
      r.im = REP_W'(a * (pa + pb));
    end else if (tap <= int'(TAP_A_L)) begin
      r.re = REP_W'(pa * b);
      r.im = REP_W'(pa * a);
    end else if (tap <= int'(TAP_B_L)) begin
      r.re = REP_W'(-pb * b);
      r.im = REP_W'(pb * a);
    end else if (tap == int'(TAP_AD_P)) begin
      r.re = REP_W'(da * a);
      r.im = REP_W'(-da * b);
    end else begin
      r.re = REP_W'(db * a);
      r.im = REP_W'(db * b);
    end
    return r;
  endfunction

  function automatic tick_t random_fields();
    tick_t k;
    k           = '0;
    k.run       = 1'b1;
    k.chip      = CHIP_W'($urandom);
    k.frac      = $urandom;
    k.scp       = SCP_W'($urandom);
    k.epoch     = 1'($urandom);
    k.carr_idx  = CIDX_W'($urandom);
    k.sec_idx   = {SEC_W'($urandom), SEC_W'($urandom), SEC_W'($urandom), SEC_W'($urandom)};
    k.sec_wipe  = 1'($urandom);
    k.carr_freq = $urandom;
    k.code_rate = $urandom;
    return k;
  endfunction

  // Integration control of one channel for one sample in the random phase.
  task automatic plan_random(input int c, inout tick_t k);
    int choice;
    k.acc = open[c] && ($urandom_range(15) != 0);
    if (fresh) begin
      // right after reset, a third of the channels dump at once and a third accumulate with no
      // start
      case ((c + resets) % 3)
        0: begin
          k.dump   = 1'b1;
          k.istart = 1'b1;
          k.acc    = 1'b1;
          open[c]  = 1'b1;
        end
        1: begin
          k.acc   = 1'b1;
          open[c] = 1'b1;
        end
        default: ;
      endcase
      if (k.dump) begin
        since_dump[c] = 0;
      end
      until_boundary[c] = pick(MIN_SPACING, 3 * MIN_SPACING);
      k.gen = gen[c];
      return;
    end
    if (!open[c]) begin
      if ($urandom_range(63) == 0) begin
        k.istart          = 1'b1;
        k.acc             = 1'b1;
        k.first           = 1'b1;
        gen[c]            = gen[c] + 1'b1;
        open[c]           = 1'b1;
        until_boundary[c] = pick(MIN_SPACING, 3 * MIN_SPACING);
      end
    end else if (until_boundary[c] <= 0 && since_dump[c] >= MIN_SPACING) begin
      k.dump = 1'b1;
      choice = $urandom_range(15);
      case (choice)
        0: open[c] = 1'b0;  // last dump, channel stops
        1: begin
          k.istart = 1'b1;  // boundary whose first sample is skipped
          k.acc    = 1'b0;
        end
        default: begin
          k.istart = 1'b1;
          k.acc    = 1'b1;
        end
      endcase
      until_boundary[c] = pick(MIN_SPACING, 3 * MIN_SPACING);
    end else if ($urandom_range(511) == 0) begin
      k.istart          = 1'b1;  // restart without a dump
      k.acc             = 1'b1;
      until_boundary[c] = pick(MIN_SPACING, 3 * MIN_SPACING);
    end
    k.gen = gen[c];
    if (k.dump) begin
      since_dump[c] = 0;
    end
  endtask

  // Integration control in the saturation phase. Slot 0 channels dump at the longest legal
  // integration, slot 1 and slot 2 channels just past the point where the full-band taps
  // saturate, upwards in slot 1 and downwards in slot 2.
  task automatic plan_sat(input int c, input int s, inout tick_t k,
                          inout rep_t replica[NUM_TAPS_MAX]);
    bit upwards;
    upwards = s == 0 ? (c / SLOTS) % 2 == 0 : s == 1;
    k.acc = 1'b1;
    k.carr_idx = upwards ? CIDX_W'(8) : CIDX_W'(0);
    for (int t = int'(TAP_FB_VE); t <= int'(TAP_FB_VL); t++) begin
      replica[t].re = REP_W'(8);
      replica[t].im = '0;
    end
    if (!sat_target[c]) begin
      sat_target[c]     = 1'b1;
      k.istart          = 1'b1;
      k.dump            = open[c] && since_dump[c] >= MIN_SPACING;
      open[c]           = 1'b1;
      until_boundary[c] = s == 0 ? int'(DUMP_MAX_SAMPLES) : int'(SAT_SAMPLES);
    end else if (until_boundary[c] <= 0) begin
      k.istart          = 1'b1;
      k.dump            = 1'b1;
      until_boundary[c] = int'(SAT_SAMPLES) + 100;
    end
    k.gen = gen[c];
    if (k.dump) begin
      since_dump[c] = 0;
    end
  endtask

  // CYCLE PROCESS
  bit seeded = 1'b0;
  int seed;

  // The unit registers rst_n twice.
  logic [1:0] rst_stages = 2'b00;

  always @(posedge clk) begin
    slot_t next_slot;
    tick_t next_tick[NUM_ENGINES];
    rep_t  next_rep [NUM_ENGINES][NUM_TAPS_MAX];
    bit    issue;
    bit    next_ready;

    if (!seeded) begin
      seeded = 1'b1;
      if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    end

    // sampled at this edge, by logic that sees the reset of two edges ago
    if (!rst_stages[1]) begin
      model_reset();
    end else begin
      if (sent_slot.valid) begin
        for (int e = 0; e < NUM_ENGINES; e++) begin
          model_tick(SLOTS * e + int'(sent_slot.slot), sent_slot, sent_tick[e], sent_rep[e]);
        end
      end
      if (dump_bus.valid && dump_bus.ready) begin
        check_dump(dump_bus.dump);
      end
    end

    // next cycle's reset
    if (reset_req) begin
      rst_n <= 1'b0;
      reset_req    = 1'b0;
      reset_cycles = pick(1, 6);
      resets++;
      fresh       = 1'b1;
      slot_next   = 0;
      after_reset = 1'b1;
    end else if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n <= reset_cycles == 0;
    end

    // next slot cycle
    next_slot         = '0;
    next_slot.smp     = smp_t'($urandom);
    next_slot.time_at = {$urandom, $urandom};
    next_slot.slot    = SLOT_W'($urandom_range(SLOTS - 1));
    issue             = 1'b0;
    if (phase != PH_DRAIN && reset_cycles == 0 && rst_stages[0]) begin
      if (slot_next != 0) begin
        issue = 1'b1;
      end else if (phase == PH_SAT || fresh) begin
        issue = 1'b1;
      end else begin
        // idle gaps of up to a few samples
        issue = $urandom_range(7) != 0;
      end
    end
    if (issue && slot_next == 0) begin
      if (phase == PH_SAT) begin
        smp_now = smp_t'{i: -4'sd8, q: -4'sd8};
      end else if ($urandom_range(31) == 0) begin
        smp_now = $urandom_range(1) != 0 ? smp_t'{i: -4'sd8, q: -4'sd8} :
            smp_t'{i: 4'sd7, q: -4'sd8};
      end else begin
        smp_now = smp_t'($urandom);
      end
      time_now++;
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      next_tick[e] = random_fields();
      for (int t = 0; t < NUM_TAPS_MAX; t++) begin
        next_rep[e][t] = TAP_MASK[t] ? random_replica(t) : rep_t'($urandom);
      end
      if (!issue) begin
        // idle cycle: control bits set at random must be ignored
        next_tick[e].acc    = 1'($urandom);
        next_tick[e].istart = 1'($urandom);
        next_tick[e].dump   = 1'($urandom);
      end
    end
    if (issue) begin
      next_slot.valid   = 1'b1;
      next_slot.slot    = SLOT_W'(slot_next);
      next_slot.smp     = smp_now;
      next_slot.time_at = time_now;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        automatic int c = SLOTS * e + slot_next;
        since_dump[c]++;
        until_boundary[c]--;
        if (phase == PH_SAT) begin
          plan_sat(c, slot_next, next_tick[e], next_rep[e]);
        end else begin
          plan_random(c, next_tick[e]);
        end
      end
      slot_next = (slot_next + 1) % SLOTS;
      if (slot_next == 0) begin
        fresh = 1'b0;
      end
    end

    rst_stages <= {rst_stages[0], rst_n};

    slot_bus.slot <= next_slot;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      slot_bus.tick[e] <= next_tick[e];
    end
    sent_slot <= next_slot;
    sent_tick <= next_tick;
    sent_rep  <= next_rep;

    // replicas follow their tick by REP_LAT cycles
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int t = 0; t < NUM_TAPS_MAX; t++) begin
        rep_bus.replica[e][t] <= rep_line[REP_LAT-1][e][t];
      end
    end
    for (int d = REP_LAT - 1; d > 0; d--) begin
      rep_line[d] = rep_line[d-1];
    end
    rep_line[0] = next_rep;

    // ready low for at most MAX_STALL cycles in a row
    if (phase == PH_DRAIN || low_run >= MAX_STALL) begin
      next_ready = 1'b1;
    end else if (stall_left > 0) begin
      stall_left--;
      next_ready = 1'b0;
    end else if ($urandom_range(15) == 0) begin
      stall_left = pick(1, MAX_STALL);
      next_ready = 1'b1;
    end else begin
      next_ready = $urandom_range(3) != 0;
    end
    low_run = next_ready ? 0 : low_run + 1;
    stall_cycles += int'(!next_ready);
    dump_bus.ready <= next_ready;
  end

  // COMPARISON
  task automatic check_dump(input dump_t got);
    dump_t want;
    int    c;
    c = int'(got.chan);
    if (c >= NUM_CHANNELS) begin
      $error("dump for channel %0d, the build has %0d", c, NUM_CHANNELS);
      errors++;
      return;
    end
    if (expected[c].size() == 0) begin
      $error("unexpected dump on channel %0d", c);
      errors++;
      return;
    end
    want = expected[c].pop_front();
    compared++;
    if (got.sat) begin
      sat_dumps++;
    end
    if (!got.sat && got.count == CNT_W'(DUMP_MAX_SAMPLES)) begin
      clean_long_dumps++;
    end
    if (after_reset) begin
      reset_dumps++;
    end
    if (got.count == 0) begin
      empty_dumps++;
    end
    if (got !== want) begin
      errors++;
      $error("dump %0d of channel %0d differs", compared, c);
      if (got.gen !== want.gen || got.first !== want.first) begin
        $display("  gen/first got %0d/%0d want %0d/%0d", got.gen, got.first, want.gen, want.first);
      end
      if (got.count !== want.count || got.sat !== want.sat) begin
        $display("  count/sat got %0d/%0d want %0d/%0d", got.count, got.sat, want.count, want.sat);
      end
      if (got.time_at !== want.time_at || got.sec_idx !== want.sec_idx ||
          got.sec_wipe !== want.sec_wipe) begin
        $display("  time/sec got %0d/%h/%0d want %0d/%h/%0d", got.time_at, got.sec_idx,
                 got.sec_wipe, want.time_at, want.sec_idx, want.sec_wipe);
      end
      if (got.carr_freq !== want.carr_freq || got.code_rate !== want.code_rate) begin
        $display("  freq/rate got %h/%h want %h/%h", got.carr_freq, got.code_rate, want.carr_freq,
                 want.code_rate);
      end
      for (int t = 0; t < NUM_TAPS_MAX; t++) begin
        if (got.taps[t] !== want.taps[t]) begin
          $display("  tap %0d got %0d,%0d want %0d,%0d", t, got.taps[t].i, got.taps[t].q,
                   want.taps[t].i, want.taps[t].q);
        end
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int reset_at;
    int pending;
    int wi;
    int wq;

    // model wipeoff against two hand-worked cases, the extremes of each sign
    model_wipe(-8, -8, 8, wi, wq);
    if (wi != 32 || wq != 16) $fatal(1, "FAIL: model wipeoff at k = 8 gives %0d, %0d", wi, wq);
    model_wipe(-8, -8, 0, wi, wq);
    if (wi != -32 || wq != -16) $fatal(1, "FAIL: model wipeoff at k = 0 gives %0d, %0d", wi, wq);

    model_reset();
    reset_req    = 1'b0;
    reset_cycles = 4;
    fresh        = 1'b1;
    slot_next    = 0;
    time_now     = {$urandom, $urandom} >> 1;
    stall_left   = 0;
    low_run      = 0;
    resets       = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      open[c]           = 1'b0;
      sat_target[c]     = 1'b0;
      gen[c]            = GEN_W'($urandom);
      since_dump[c]     = 0;
      until_boundary[c] = 0;
    end
    for (int d = 0; d < REP_LAT; d++) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        for (int t = 0; t < NUM_TAPS_MAX; t++) begin
          rep_line[d][e][t] = rep_t'($urandom);
        end
      end
    end
    sent_slot      = '0;
    dump_bus.ready = 1'b0;

    // random traffic with one reset in mid-integration
    reset_at       = pick(RANDOM_CYCLES / 3, 2 * RANDOM_CYCLES / 3);
    repeat (reset_at) @(posedge clk);
    reset_req = 1'b1;
    repeat (RANDOM_CYCLES - reset_at) @(posedge clk);

    // saturation
    phase = PH_SAT;
    repeat (3 * (SAT_SAMPLES + 10)) @(posedge clk);

    // drain
    phase = PH_DRAIN;
    repeat (20 * NUM_CHANNELS + 100) @(posedge clk);
    pending = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      pending += expected[c].size();
    end

    $display("corr: %0d engines, taps %b", NUM_ENGINES, TAP_MASK);
    $display("corr: %0d dumps compared, %0d saturated, %0d of the longest length, %0d empty",
             compared, sat_dumps, clean_long_dumps, empty_dumps);
    $display("corr: %0d after the reset, %0d stall cycles, %0d left, %0d errors", reset_dumps,
             stall_cycles, pending, errors);
    if (pending != 0) begin
      $error("%0d expected dumps never came out", pending);
    end
    if (compared < 500 || sat_dumps < 2 * NUM_ENGINES || clean_long_dumps < NUM_ENGINES ||
        reset_dumps == 0 || empty_dumps < 2) begin
      $fatal(1, "FAIL: too few dumps of some kind to count as a pass");
    end
    if (errors != 0 || pending != 0) begin
      $fatal(1, "FAIL: %0d mismatches, %0d dumps missing", errors, pending);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG);
  end

endmodule
