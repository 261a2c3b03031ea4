// Self-checking acquisition testbench with its own model of the acquisition arithmetic.
module tb_acq;
  import lao_pkg::*;

  localparam int unsigned NUM_ENGINES = 8;
  localparam int unsigned NUM_CH = SLOTS * NUM_ENGINES;
  localparam longint TWO32 = 64'sd4294967296;
  localparam longint MASK32 = 64'sd4294967295;
  localparam int unsigned SEARCH_TIMEOUT = 600000;
  localparam int unsigned RANGE_BOUND = 48;  // cycles from launch to a range error result
  localparam int unsigned START_LEAD = 64;
  localparam real PI = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  lao_slot_if #(.NUM_ENGINES(NUM_ENGINES)) slot ();
  lao_acq_ctl_if ctl ();
  lao_acq_code_if code ();

  lao_acq #(
      .NUM_ENGINES(NUM_ENGINES)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot_in(slot),
      .ctl    (ctl),
      .code   (code)
  );

  always #5 clk = !clk;

  assign slot.tick = '0;
  assign slot.cfg  = '0;

  int     errors;
  longint cycle;
  int     seed;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  // CODES
  bit [16383:0] primary  [NUM_CODES];
  bit [  127:0] secondary[NUM_CODES];

  function automatic int chip_value(input int code_number, input longint chip);
    return primary[code_number][chip] ? -1 : 1;
  endfunction

  // SIGNAL
  // The sideband carries the pilot code at a true code rate and carrier frequency, both in
  // cycles or chips per sample, plus Gaussian noise, quantized to 4 bits.
  real    sig_amp;
  real    sig_noise;
  real    sig_rate;  // chips per sample
  real    sig_freq;  // sideband cycles per sample
  real    sig_phase;  // chips at sig_base
  real    sig_offset;  // Doppler in bins
  longint sig_base;
  int     sig_code;
  int     sig_len;
  bit     sig_sec;
  int     sig_sec_len;

  function automatic real true_phase(input longint t);
    return sig_phase + real'(t - sig_base) * sig_rate;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1000000, 1)) - 0.5) / 1000000.0;
    u2 = real'($urandom_range(1000000, 0)) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int quantize(input real value);
    int q;
    q = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (q > 7) q = 7;
    if (q < -8) q = -8;
    return q;
  endfunction

  byte    log_i[$];
  byte    log_q[$];
  longint now_time;   // receiver time of the next sample

  function automatic void make_sample(input longint t);
    real    phase;
    longint whole;
    real    carrier;
    real    value;
    real    re;
    real    im;
    phase = true_phase(t);
    whole = longint'($floor(phase));
    value = 0.0;
    if (sig_amp > 0.0) begin
      value = real'(chip_value(sig_code, ((whole % sig_len) + sig_len) % sig_len));
      if (sig_sec && secondary[sig_code][((whole/sig_len)%sig_sec_len)]) value = -value;
    end
    carrier = 2.0 * PI * (real'(t - sig_base) * sig_freq);
    re = sig_amp * value * $cos(carrier) + sig_noise * gaussian();
    im = sig_amp * value * $sin(carrier) + sig_noise * gaussian();
    log_i.push_back(byte'(quantize(re)));
    log_q.push_back(byte'(quantize(im)));
  endfunction

  // SLOT BUS
  // Each sample is issued in three consecutive slot cycles, with an occasional idle slot cycle
  // group to vary the sample spacing.
  int slot_phase;
  bit slot_regular = 1'b0;  // no random idle cycles
  longint idle_at = -1;  // receiver time before which idle_left idle cycles are inserted
  int idle_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot.slot  <= '0;
      slot_phase <= 0;
    end else begin
      if ((slot_phase == 0) && !((idle_left > 0) && (now_time == idle_at)) &&
          (slot_regular || ($urandom_range(
              7, 0
          ) != 0))) begin
        make_sample(now_time);
        slot.slot.valid   <= 1'b1;
        slot.slot.slot    <= 2'd0;
        slot.slot.smp.i   <= 4'(log_i[now_time]);
        slot.slot.smp.q   <= 4'(log_q[now_time]);
        slot.slot.time_at <= now_time;
        now_time          <= now_time + 1;
        slot_phase        <= 1;
      end else if (slot_phase != 0) begin
        slot.slot.slot <= 2'(slot_phase);
        slot_phase     <= (slot_phase + 1) % 3;
      end else begin
        slot.slot.valid <= 1'b0;
        if ((idle_left > 0) && (now_time == idle_at)) idle_left <= idle_left - 1;
      end
    end
  end

  // CODE PORT
  // Reads are accepted at random and answered in order after 1 to 8 cycles.
  typedef struct {
    longint    due;
    logic [63:0] data;
  } answer_t;

  answer_t answers            [$];
  int      code_chan_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      code.req_ready <= 1'b0;
      code.rsp_valid <= 1'b0;
      answers.delete();
    end else begin
      code.req_ready <= ($urandom_range(3, 0) != 0);
      code.rsp_valid <= 1'b0;
      if (code.req_valid && code.req_ready) begin
        answer_t a;
        if ((code_chan_expected >= 0) && (code.req_chan != CHAN_W'(code_chan_expected))) begin
          fail($sformatf(
               "code read for channel %0d during a search of %0d", code.req_chan, code_chan_expected
               ));
        end
        if ((code.req_code != 2'(CODE_AQ)) && (code.req_code != 2'(CODE_BQ))) begin
          fail($sformatf("code read of code %0d, not a pilot", code.req_code));
        end
        a.due = cycle + $urandom_range(8, 1);
        if (code.req_sec) a.data = secondary[code.req_code][64*code.req_word[0]+:64];
        else a.data = primary[code.req_code][64*code.req_word+:64];
        if (answers.size() > 0 && answers[$].due > a.due) a.due = answers[$].due;
        answers.push_back(a);
      end
      if ((answers.size() > 0) && (answers[0].due <= cycle)) begin
        code.rsp_valid <= 1'b1;
        code.rsp_data  <= answers[0].data;
        void'(answers.pop_front());
      end
    end
  end

  // RESULTS AND ACKS
  acq_res_t results      [$];
  longint   result_cycle [$];
  longint   result_now   [$];
  int       acks         [$];
  bit       ready_random;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl.res_ready <= 1'b0;
    end else begin
      ctl.res_ready <= ready_random ? ($urandom_range(1, 0) == 1) : 1'b1;
      if (ctl.res_valid && ctl.res_ready) begin
        results.push_back(ctl.res);
        result_cycle.push_back(cycle);
      end
      if (ctl.ack_valid) acks.push_back(int'(ctl.ack_chan));
    end
  end

  // The receiver time when a result is first offered, for the lead check.
  logic res_valid_q;
  always @(posedge clk) begin
    res_valid_q <= rst_n && ctl.res_valid;
    if (rst_n && ctl.res_valid && !res_valid_q) result_now.push_back(now_time);
  end

  // CAPTURE TIMES
  // The capture times come from the capture hook of the bound checker.
  longint captures[$];
  always @(posedge clk) begin
    if (rst_n && dut.u_acq_chk.capture_start)
      captures.push_back(longint'(dut.u_acq_chk.capture_time));
  end

  // REQUEST AND CANCEL DRIVERS
  // Both drive on the falling edge, so back-to-back calls never meet on one clock edge.
  task automatic send_request(input acq_req_t req);
    @(negedge clk);
    ctl.req       = req;
    ctl.req_valid = 1'b1;
    do @(posedge clk); while (!ctl.req_ready);
    @(negedge clk);
    ctl.req_valid = 1'b0;
  endtask

  task automatic send_cancel(input int chan, input int tag);
    @(negedge clk);
    ctl.cancel_chan  = CHAN_W'(chan);
    ctl.cancel_tag   = TAG_W'(tag);
    ctl.cancel_valid = 1'b1;
    do @(posedge clk); while (!ctl.cancel_ready);
    @(negedge clk);
    ctl.cancel_valid = 1'b0;
  endtask

  task automatic wait_result(input int chan, input int tag, output acq_res_t res,
                             output longint now_at_offer);
    int waited;
    waited = 0;
    forever begin
      for (int k = 0; k < results.size(); k++) begin
        if ((results[k].chan == CHAN_W'(chan)) && (results[k].tag == TAG_W'(tag))) begin
          res = results[k];
          now_at_offer = result_now[k];
          results.delete(k);
          result_cycle.delete(k);
          result_now.delete(k);
          return;
        end
      end
      @(posedge clk);
      waited++;
      if (waited > SEARCH_TIMEOUT) begin
        fail($sformatf("no result for channel %0d tag %0d", chan, tag));
        res = '0;
        now_at_offer = 0;
        return;
      end
    end
  endtask

  // MODEL
  typedef struct {
    longint chip;
    longint frac;
    longint sec;
  } phase_t;

  typedef struct {
    bit     range_err;
    longint num_blocks;
    longint num_bins;
    longint num_coh;
    longint num_steps;
    longint stages;
    longint sigma;
    longint len;
    longint sec_len;
    bit     sec_valid;
    longint rate;
    longint carr;
    longint step;
    longint rate_step;
    longint half;
    longint span;
    longint group;
    longint mix;
  } derived_t;

  function automatic longint wrap32(input longint value);
    return value & MASK32;
  endfunction

  function automatic longint signed32(input longint value);
    longint v;
    v = value & MASK32;
    return (v >= 64'sd2147483648) ? v - TWO32 : v;
  endfunction

  function automatic int wipe_cos(input int index);
    int table_c[16] = '{3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1, 1, 2, 2, 3};
    return table_c[index];
  endfunction

  function automatic int wipe_sin(input int index);
    int table_s[16] = '{1, 2, 2, 3, 3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1};
    return table_s[index];
  endfunction

  function automatic derived_t derive(input acq_req_t q);
    derived_t d;
    longint   window;
    d.num_blocks = q.blocks_m1 + 1;
    d.num_bins = q.bins_m1 + 1;
    d.num_coh = q.tcoh_m1 + 1;
    d.num_steps = q.nnc_m1 + 1;
    d.stages = q.stages;
    d.sigma = q.sideband ? 1 : -1;
    d.len = q.code_len;
    d.sec_len = q.sec_len;
    d.sec_valid = q.sec_valid;
    d.rate = q.code_rate;
    d.carr = signed32(q.carr_freq);
    d.step = signed32(q.bin_step);
    d.rate_step = (d.step * 144010) >>> 24;
    d.half = d.num_bins / 2;
    d.span = d.half * ((d.rate_step < 0) ? -d.rate_step : d.rate_step);
    d.group = (d.stages == 1) ? 2 : (d.stages == 2) ? 6 : 0;
    d.mix = wrap32(d.carr + d.sigma * (d.rate + (d.rate >> 1)));
    window = d.num_blocks * ((d.rate + d.span) << d.stages);
    d.range_err  = (int'(q.chan) >= NUM_CH) || (d.len == 0) || (d.len > 16384) ||
                   (q.start_chip >= d.len) ||
                   (q.sec_valid && ((d.sec_len == 0) || (d.sec_len > 128) || (q.sec_phase >= d.sec_len))) ||
                   (q.stages == 3) || (q.mode == 3) || (d.span >= d.rate) ||
                   (((d.rate + d.span) << d.stages) >= TWO32) ||
                   (d.num_coh * d.len * TWO32 > 163839 * (d.rate << d.stages)) ||
                   (window * 256 > d.len * TWO32) || (d.span >= 32 * d.len);
    return d;
  endfunction

  function automatic phase_t phase_add(input phase_t p, input longint correction,
                                       input derived_t d);
    longint x;
    phase_t o;
    x      = p.chip * TWO32 + p.frac + correction;
    o.chip = x >>> 32;
    o.frac = x & MASK32;
    o.sec  = p.sec;
    if (o.chip >= d.len) begin
      o.chip -= d.len;
      if (d.sec_valid) o.sec = (o.sec + 1) % d.sec_len;
    end else if (o.chip < 0) begin
      o.chip += d.len;
      if (d.sec_valid) o.sec = (o.sec + d.sec_len - 1) % d.sec_len;
    end
    if ((o.chip < 0) || (o.chip >= d.len)) fail("model: a correction needed more than one wrap");
    return o;
  endfunction

  function automatic phase_t real_time(input acq_req_t q, input derived_t d, input longint t0,
                                       input longint t);
    longint total;
    longint whole;
    phase_t p;
    total  = (t - t0) * d.rate;
    whole  = q.start_chip + (total >>> 32);
    p.chip = whole % d.len;
    p.frac = total & MASK32;
    p.sec  = d.sec_valid ? (q.sec_phase + whole / d.len) % d.sec_len : 0;
    return p;
  endfunction

  function automatic int bit_length(input longint value);
    int length;
    length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  // Capture k: returns the snapshot as values -3 to 3 and the input sample count.
  function automatic void capture(input acq_req_t q, input derived_t d, input longint t0,
                                  input longint tk, output int snap_i[$], output int snap_q[$],
                                  output longint num_inputs);
    longint frac;
    longint n;
    longint limit;
    int     u_i   [$];
    int     u_q   [$];
    int     v_i   [$];
    int     v_q   [$];
    frac  = real_time(q, d, t0, tk).frac;
    limit = d.num_coh * d.len;
    n     = 0;
    while (((frac + n * d.rate) >>> 32) < limit) n++;
    num_inputs = n;
    for (longint k = 0; k < n; k++) begin
      int idx;
      int xi;
      int xq;
      idx = int'(wrap32(k * d.mix) >> 28);
      xi  = log_i[tk+k];
      xq  = log_q[tk+k];
      u_i.push_back(xi * wipe_cos(idx) + xq * wipe_sin(idx));
      u_q.push_back(xq * wipe_cos(idx) - xi * wipe_sin(idx));
    end
    for (int stage = 0; stage < d.stages; stage++) begin
      v_i.delete();
      v_q.delete();
      for (int m = 0; 2 * m + 1 < u_i.size(); m++) begin
        v_i.push_back(halfband(u_i, m));
        v_q.push_back(halfband(u_q, m));
      end
      u_i = v_i;
      u_q = v_q;
    end
    snap_i.delete();
    snap_q.delete();
    foreach (u_i[m]) begin
      snap_i.push_back(level(u_i[m]));
      snap_q.push_back(level(u_q[m]));
    end
  endfunction

  function automatic int at(input int u[$], input int index);
    return (index < 0) ? 0 : u[index];
  endfunction

  function automatic int halfband(input int u[$], input int m);
    int y;
    y = -at(u, 2 * m + 1) + 9 * at(u, 2 * m - 1) + 16 * at(u, 2 * m - 2) + 9 * at(u, 2 * m - 3) -
        at(u, 2 * m - 5);
    return (y + 16) >>> 5;
  endfunction

  function automatic int level(input int v);
    int magnitude;
    magnitude = ((v >= 8) || (v <= -8)) ? 3 : 1;
    return (v < 0) ? -magnitude : magnitude;
  endfunction

  typedef struct {
    acq_res_t res;
    longint   delay;     // model peak delay and bin for the truth checks
    longint   bin;
    longint   end_time;  // first sample after the last capture
  } model_t;

  function automatic model_t model(input acq_req_t q, input longint caps[$], input longint time_at);
    model_t   out;
    derived_t d;
    int       cells       []  [];
    int       snap_i      [$];
    int       snap_q      [$];
    longint   num_inputs;
    longint   t0;
    int       code_number;
    longint   peak;
    longint   peak_delay;
    longint   peak_bin;
    longint   second;

    d            = derive(q);
    out.res      = '0;
    out.res.chan = q.chan;
    out.res.tag  = q.tag;
    out.delay    = -1;
    out.bin      = -1;
    out.end_time = 0;
    if (d.range_err) begin
      out.res.range_err = 1'b1;
      return out;
    end
    if (caps.size() != d.num_steps) begin
      fail($sformatf("model: %0d captures seen for %0d steps", caps.size(), d.num_steps));
      return out;
    end
    code_number = q.sideband ? CODE_BQ : CODE_AQ;
    cells       = new[d.num_bins];
    foreach (cells[b]) cells[b] = new[d.num_blocks * 256];
    t0 = caps[0];

    for (int k = 0; k < d.num_steps; k++) begin
      longint num;
      int     shift;
      phase_t start;
      capture(q, d, t0, caps[k], snap_i, snap_q, num_inputs);
      out.end_time = caps[k] + num_inputs;
      num          = snap_i.size();
      shift        = bit_length(num);
      start        = real_time(q, d, t0, caps[k]);
      for (int b = 0; b < d.num_bins; b++) begin
        longint offset;
        longint dfreq;
        longint drate;
        longint rate_b;
        longint rate_dec;
        longint word;
        phase_t bin_start;
        int     wi        [$];
        int     wq        [$];
        offset    = b - d.half;
        dfreq     = signed32(offset * d.step);
        drate     = offset * d.rate_step;
        rate_b    = wrap32(d.rate + drate);
        rate_dec  = wrap32(rate_b << d.stages);
        word      = wrap32((dfreq + d.sigma * (drate + (drate >>> 1))) << d.stages);
        bin_start = phase_add(start, drate * (caps[k] - t0), d);
        wi.delete();
        wq.delete();
        for (longint m = 0; m < num; m++) begin
          int idx;
          idx = int'(wrap32(m * word) >> 28);
          wi.push_back(snap_i[m] * wipe_cos(idx) + snap_q[m] * wipe_sin(idx));
          wq.push_back(snap_q[m] * wipe_cos(idx) - snap_i[m] * wipe_sin(idx));
        end
        for (int j = 0; j < d.num_blocks; j++) begin
          phase_t p;
          int     replica[$];
          p = phase_add(bin_start, j * 256 * rate_dec, d);
          replica.delete();
          for (longint i = 0; i < num + 255; i++) begin
            int r;
            r = chip_value(code_number, p.chip);
            if (d.sec_valid && secondary[code_number][p.sec]) r = -r;
            replica.push_back(r);
            p.frac += rate_dec;
            if (p.frac >= TWO32) begin
              p.frac -= TWO32;
              p.chip++;
              if (p.chip == d.len) begin
                p.chip = 0;
                if (d.sec_valid) p.sec = (p.sec + 1) % d.sec_len;
              end
            end
          end
          for (int n = 0; n < 256; n++) begin
            longint sum_i;
            longint sum_q;
            longint e;
            longint total;
            sum_i = 0;
            sum_q = 0;
            for (longint m = 0; m < num; m++) begin
              sum_i += wi[m] * replica[m+n];
              sum_q += wq[m] * replica[m+n];
            end
            e    = (sum_i * sum_i + sum_q * sum_q) >> shift;
            total = (k == 0) ? e : cells[b][256*j+n] + e;
            cells[b][256*j+n] = (total > 65535) ? 65535 : int'(total);
          end
        end
      end
    end

    // peak and second peak over the whole grid
    peak = -1;
    for (int b = 0; b < d.num_bins; b++) begin
      for (int delta = 0; delta < d.num_blocks * 256; delta++) begin
        if (cells[b][delta] > peak) begin
          peak       = cells[b][delta];
          peak_delay = delta;
          peak_bin   = b;
        end
      end
    end
    second = 0;
    for (int b = 0; b < d.num_bins; b++) begin
      for (int delta = 0; delta < d.num_blocks * 256; delta++) begin
        longint dd;
        longint db;
        dd = (delta > peak_delay) ? delta - peak_delay : peak_delay - delta;
        db = (b > peak_bin) ? b - peak_bin : peak_bin - b;
        if (((dd > 2) || (db > 1)) && (cells[b][delta] > second)) second = cells[b][delta];
      end
    end
    out.delay          = peak_delay;
    out.bin            = peak_bin;
    out.res.peak       = 16'(peak);
    out.res.second     = 16'(second);
    out.res.peak_delay = 10'(peak_delay);
    out.res.peak_bin   = 6'(peak_bin);
    out.res.detected   = (peak * 16 >= longint'(q.ratio) * second);

    // handoff at the design's handoff sample
    if (out.res.detected) begin
      longint offset;
      longint drate;
      longint rate_b;
      longint rate_dec;
      phase_t p;
      offset = peak_bin - d.half;
      drate = offset * d.rate_step;
      rate_b = wrap32(d.rate + drate);
      rate_dec = wrap32(rate_b << d.stages);
      p = real_time(q, d, t0, time_at - 256);
      p = phase_add(p, d.rate * 256, d);
      p = phase_add(p, peak_delay * rate_dec, d);
      p = phase_add(p, d.group * rate_b, d);
      p = phase_add(p, drate * (time_at - t0), d);
      out.res.code_chip = CHIP_W'(p.chip);
      out.res.code_frac = FRAC_W'(p.frac);
      out.res.carr_freq = CARR_W'(wrap32(d.carr + offset * d.step));
      out.res.code_rate = RATE_W'(rate_b);
      out.res.time_at = TIME_W'(time_at);
    end
    return out;
  endfunction

  // SEARCH SCENARIOS
  function automatic acq_req_t make_request(input int chan, input int tag);
    acq_req_t q;
    q           = '0;
    q.chan      = CHAN_W'(chan);
    q.tag       = TAG_W'(tag);
    q.blocks_m1 = 2'd1;
    q.bins_m1   = 6'd4;
    q.tcoh_m1   = 2'd1;
    q.nnc_m1    = 3'd1;
    q.stages    = 2'd1;
    q.sideband  = 1'b0;
    q.mode      = 2'd0;
    q.code_len  = 15'd511;
    q.code_rate = 32'd976128931;  // 4.4 samples per chip
    q.carr_freq = 32'sd1234567;
    q.bin_step  = 32'sd900000;
    q.ratio     = 8'h20;  // 2.0
    q.sec_len   = 8'd100;
    return q;
  endfunction

  // The true signal sits near bin offset +1, with the code Doppler that goes with it.
  task automatic set_signal(input acq_req_t q, input real amp, input real bin_offset);
    real doppler;
    real rate_true;
    doppler = bin_offset * real'(q.bin_step);
    rate_true = real'(q.code_rate) + doppler * 2.0 / 233.0;
    sig_amp = amp;
    sig_noise = 2.0;
    sig_rate = rate_true / 4294967296.0;
    sig_freq   = (real'(q.carr_freq) + doppler + (q.sideband ? 1.5 : -1.5) * rate_true) / 4294967296.0;
    sig_code = q.sideband ? CODE_BQ : CODE_AQ;
    sig_len = q.code_len;
    sig_sec_len = q.sec_len;
    sig_phase = real'($urandom_range(q.code_len - 1, 0)) + 0.25;
    sig_base = now_time;
    sig_offset = bin_offset;
  endtask

  function automatic real wrap_chips(input real x, input real len);
    real y;
    y = x - len * $floor(x / len);
    if (y > len / 2.0) y -= len;
    return y;
  endfunction

  // Takes the captures of one search off the capture list.
  function automatic void take_captures(input int count, output longint caps[$]);
    caps.delete();
    for (int k = 0; k < count && captures.size() > 0; k++) caps.push_back(captures.pop_front());
  endfunction

  task automatic check_result(input acq_req_t q, input acq_res_t res, input longint offer_now,
                              input bit expect_signal, input string name);
    longint   caps[$];
    model_t   m;
    derived_t d;
    d = derive(q);
    if (res.range_err) caps.delete();
    else take_captures(d.num_steps, caps);
    m = model(q, caps, res.detected ? longint'(res.time_at) : 0);
    if (res !== m.res) begin
      fail($sformatf("%s: result %p, model %p", name, res, m.res));
    end
    if (res.detected) begin
      if (longint'(res.time_at) - 256 < m.end_time)
        fail($sformatf("%s: handoff sample inside a capture", name));
      if (offer_now + START_LEAD > longint'(res.time_at))
        fail($sformatf(
             "%s: result offered at time %0d for a handoff at %0d", name, offer_now, res.time_at));
    end
    if (expect_signal) begin
      real chips;
      real err;
      real rd;
      real expected_delay;
      rd = real'(q.code_rate) * real'(1 << q.stages) / 4294967296.0;
      expected_delay =
          wrap_chips(true_phase(caps[0] - d.group) - real'(q.start_chip), real'(q.code_len));
      if (expected_delay < 0.0) expected_delay += real'(q.code_len);
      expected_delay = expected_delay / rd;
      if ((expected_delay < 3.0) || (expected_delay > real'(d.num_blocks * 256 - 3))) begin
        $display("%s: true delay %f lies outside the window, truth not checked", name,
                 expected_delay);
      end else if (!res.detected)
        fail($sformatf(
             "%s: signal not detected, peak %0d second %0d delay %0d bin %0d, truth %f",
             name,
             res.peak,
             res.second,
             res.peak_delay,
             res.peak_bin,
             wrap_chips(
                 true_phase(caps[0] - d.group) - real'(q.start_chip), real'(q.code_len)
             )
             ));
      else begin
        chips = real'(res.code_chip) + real'(res.code_frac) / 4294967296.0;
        err   = wrap_chips(chips - true_phase(longint'(res.time_at)), real'(q.code_len));
        if ((err > 0.5) || (err < -0.5))
          fail($sformatf("%s: handoff phase off by %f chips", name, err));
        if ((real'(res.peak_delay) - expected_delay > 1.5) || (expected_delay - real'(res.peak_delay) > 1.5))
          fail($sformatf("%s: delay %0d, expected about %f", name, res.peak_delay, expected_delay));
        if ((real'(res.peak_bin) - real'(d.half) - sig_offset > 1.5) ||
            (real'(d.half) + sig_offset - real'(res.peak_bin) > 1.5))
          fail($sformatf("%s: bin %0d away from the signal", name, res.peak_bin));
        $display("%s: detected, delay %0d (%f), bin %0d, phase error %f chips, peak %0d second %0d",
                 name, res.peak_delay, expected_delay, res.peak_bin, err, res.peak, res.second);
      end
    end else begin
      $display("%s: detected %0d, peak %0d second %0d", name, res.detected, res.peak, res.second);
    end
  endtask

  // Places the start chip so that the true phase at the first capture lies near delay 100.
  function automatic int start_chip_for(input acq_req_t q, input longint lead = 20);
    real ahead;
    ahead = true_phase(now_time + lead) -
        100.0 * real'(q.code_rate) * real'(1 << q.stages) / 4294967296.0;
    return int'(longint'($floor(ahead)) % q.code_len);
  endfunction

  task automatic run_search(input acq_req_t q, input bit expect_signal, input string name);
    acq_res_t res;
    longint   offer_now;
    code_chan_expected = q.chan;
    send_request(q);
    wait_result(q.chan, q.tag, res, offer_now);
    code_chan_expected = -1;
    check_result(q, res, offer_now, expect_signal, name);
  endtask

  task automatic range_tests();
    acq_req_t q [$];
    acq_req_t r;
    r = make_request(1, 11);
    r.code_len = 15'd0;
    q.push_back(r);
    r = make_request(2, 12);
    r.start_chip = 14'd511;
    q.push_back(r);
    r = make_request(3, 13);
    r.stages = 2'd3;
    q.push_back(r);
    r = make_request(4, 14);
    r.blocks_m1 = 2'd3;
    r.code_len = 15'd300;
    q.push_back(r);
    r = make_request(5, 15);
    r.bin_step = 32'sd3000000;
    q.push_back(r);
    r = make_request(6, 16);
    r.code_len = 15'd16384;
    r.tcoh_m1 = 2'd3;
    r.stages = 2'd0;
    q.push_back(r);
    // one code step per decimated sample in the top bin, the first rate out of range
    r = make_request(7, 17);
    r.stages = 2'd2;
    r.blocks_m1 = 2'd0;
    r.code_rate = 32'd1073726374;  // (R + A) x 4 = 2^32
    q.push_back(r);
    r = make_request(10, 21);
    r.stages = 2'd0;
    r.blocks_m1 = 2'd0;
    r.code_rate = 32'd4294951846;  // R + A = 2^32
    q.push_back(r);
    r = make_request(8, 18);
    r.sec_valid = 1'b1;
    r.sec_phase = 7'd100;
    q.push_back(r);
    r = make_request(9, 19);
    r.code_rate = 32'd0;
    q.push_back(r);
    r = make_request(30, 20);
    q.push_back(r);
    foreach (q[k]) send_request(q[k]);
    foreach (q[k]) begin
      acq_res_t res;
      longint   offer_now;
      derived_t d;
      wait_result(q[k].chan, q[k].tag, res, offer_now);
      d = derive(q[k]);
      if (!d.range_err) fail($sformatf("range case %0d is not out of range in the model", k));
      check_result(q[k], res, offer_now, 1'b0, $sformatf("range case %0d", k));
    end
  endtask

  // Launch to result of a range error, measured on busy.
  longint busy_rise;
  logic   busy_q;
  logic   res_seen_q;
  always @(posedge clk) begin
    busy_q     <= rst_n && ctl.busy;
    res_seen_q <= rst_n && ctl.res_valid;
    if (rst_n && ctl.busy && !busy_q) busy_rise <= cycle;
    if (rst_n && ctl.res_valid && !res_seen_q && ctl.res.range_err &&
        (cycle - busy_rise > RANGE_BOUND)) begin
      fail($sformatf("range error answered %0d cycles after launch", cycle - busy_rise));
    end
  end

  task automatic cancel_tests();
    acq_req_t a;
    acq_req_t b;
    acq_req_t c;
    acq_res_t res;
    longint   offer_now;
    int       ack_count;
    int       running_wait;
    // a queued request is dropped, a running one stopped, a wrong tag changes nothing
    a = make_request(12, 40);
    b = make_request(13, 41);
    c = make_request(14, 42);
    c.blocks_m1 = 2'd3;
    set_signal(c, 2.0, 1.2);
    // samples arrive on seven of eight sample slots, three cycles each
    running_wait = $urandom_range(6000, 100);
    c.start_chip = 14'(start_chip_for(c, longint'(real'(running_wait + 160) * 7.0 / 24.0)));
    a.start_chip = c.start_chip;
    b.start_chip = c.start_chip;
    send_request(a);
    send_request(b);
    send_request(c);
    ack_count = acks.size();
    send_cancel(13, 41);
    repeat (20) @(posedge clk);
    if (acks.size() != ack_count + 1) fail("cancel of a queued request not acknowledged");
    send_cancel(12, 99);
    repeat (20) @(posedge clk);
    if (acks.size() != ack_count + 2) fail("cancel with another tag not acknowledged");
    repeat (running_wait) @(posedge clk);
    if (!ctl.busy) fail("search of channel 12 not running when cancelled");
    send_cancel(12, 40);
    // the captures seen so far belong to the stopped search
    for (int k = 0; k < 20; k++) begin
      @(posedge clk);
      if (acks.size() == ack_count + 3) begin
        captures.delete();
        break;
      end
    end
    if (acks.size() != ack_count + 3) fail("cancel of a running search not acknowledged");
    code_chan_expected = 14;
    wait_result(14, 42, res, offer_now);
    code_chan_expected = -1;
    check_result(c, res, offer_now, 1'b1, "after cancels");
    foreach (results[k]) begin
      if ((results[k].chan == CHAN_W'(12)) || (results[k].chan == CHAN_W'(13)))
        fail($sformatf("result for cancelled channel %0d", results[k].chan));
    end

    // cancels at random points of a search, including the code load
    for (int k = 0; k < 4; k++) begin
      a = make_request(15 + k, 50 + k);
      a.nnc_m1 = 3'd2;
      ack_count = acks.size();
      code_chan_expected = 15 + k;
      send_request(a);
      repeat ((k == 0) ? $urandom_range(12, 1) : $urandom_range(30000, 10)) @(posedge clk);
      send_cancel(15 + k, 50 + k);
      repeat (20) @(posedge clk);
      code_chan_expected = -1;
      if (acks.size() != ack_count + 1) fail($sformatf("random cancel %0d not acknowledged", k));
      repeat (50) @(posedge clk);
      if (ctl.busy) fail($sformatf("engine still busy after random cancel %0d", k));
      foreach (results[r]) begin
        if (results[r].chan == CHAN_W'(15 + k))
          fail($sformatf("result after random cancel %0d", k));
      end
      captures.delete();
    end
  endtask

  // CANCEL SWEEP
  // A running search is cancelled once at every cycle offset from its launch until its code
  // reads are done, with a short legal search queued behind it. The queued search must pass its
  // range checks, read its code and match the model each time.
  longint code_requests;
  longint code_answers;
  int     aborts_on_multiply;  // aborts in the cycle of a multiply issue

  always @(posedge clk) begin
    if (!rst_n) begin
      code_requests      <= 0;
      code_answers       <= 0;
      aborts_on_multiply <= 0;
    end else begin
      if (code.req_valid && code.req_ready) code_requests <= code_requests + 1;
      if (code.rsp_valid) code_answers <= code_answers + 1;
      if (dut.u_acq_chk.search_abort && dut.u_acq_chk.mul_issue)
        aborts_on_multiply <= aborts_on_multiply + 1;
    end
  end

  function automatic int code_reads(input acq_req_t q);
    return (q.code_len + 63) / 64 + (q.sec_valid ? (q.sec_len + 63) / 64 : 0);
  endfunction

  function automatic acq_req_t sweep_request(input int chan, input int tag);
    acq_req_t q;
    q           = make_request(chan, tag);
    q.blocks_m1 = 2'd0;
    q.bins_m1   = 6'd2;
    q.tcoh_m1   = 2'd0;
    q.nnc_m1    = 3'd0;
    q.stages    = 2'd0;
    q.code_len  = 15'd127;
    q.code_rate = 32'h4000_0000;  // 4 samples per chip
    q.bin_step  = 32'sd233000;
    q.ratio     = 8'h18;
    q.sec_valid = 1'b1;
    q.sec_phase = 7'd37;
    return q;
  endfunction

  task automatic abort_sweep();
    acq_req_t a;
    acq_req_t b;
    acq_res_t res;
    longint   offer_now;
    longint   requests_at_launch;
    longint   answers_at_launch;
    longint   requests_at_ack;
    longint   reads_seen;
    int       ack_count;
    int       offset;
    bit       reads_done;

    offset     = 0;
    reads_done = 1'b0;
    while (!reads_done) begin
      // running search with a long code load, queued search short
      a           = make_request(2, offset % 256);
      a.code_len  = 15'd1023;
      a.sec_valid = 1'b1;
      b           = sweep_request(3, (offset + 128) % 256);
      if (derive(a).range_err || derive(b).range_err) begin
        fail("sweep: a request is out of range in the model");
        return;
      end
      set_signal(b, 2.0, 0.0);
      b.start_chip = 14'(start_chip_for(b, 400));

      code_chan_expected = a.chan;
      send_request(a);
      send_request(b);
      do @(posedge clk); while (!ctl.busy);
      requests_at_launch = code_requests;
      answers_at_launch  = code_answers;
      repeat (offset) @(posedge clk);
      ack_count = acks.size();
      send_cancel(a.chan, a.tag);
      if ((offset == 0) && (code_requests != requests_at_launch))
        fail("sweep: the first cancel came after the range checks");
      reads_done = (code_answers - answers_at_launch == longint'(code_reads(a)));

      for (int k = 0; k < 20 && acks.size() == ack_count; k++) @(posedge clk);
      if (acks.size() != ack_count + 1) begin
        fail($sformatf("sweep offset %0d: cancel not acknowledged", offset));
        return;
      end
      captures.delete();
      requests_at_ack    = code_requests;
      code_chan_expected = b.chan;
      wait_result(b.chan, b.tag, res, offer_now);
      code_chan_expected = -1;

      if (res.range_err)
        fail($sformatf("sweep offset %0d: queued search failed its range checks", offset));
      reads_seen = code_requests - requests_at_ack;
      if (reads_seen != longint'(code_reads(b)))
        fail($sformatf("sweep offset %0d: queued search made %0d code reads", offset, reads_seen));
      check_result(b, res, offer_now, 1'b0, $sformatf("sweep offset %0d", offset));
      foreach (results[k]) begin
        if (results[k].chan == a.chan)
          fail($sformatf("sweep offset %0d: result for the cancelled search", offset));
      end
      if (errors != 0) return;

      offset++;
      if (offset > 400) begin
        fail("sweep: the code reads never finished before a cancel");
        return;
      end
    end

    // The first range-check multiply is issued before a cancel can be taken, the other three
    // must each have met an abort.
    if (aborts_on_multiply < 3)
      fail($sformatf("sweep: only %0d aborts met a multiply issue", aborts_on_multiply));
    $display("sweep: %0d cancel offsets, %0d aborts in a multiply issue cycle", offset,
             aborts_on_multiply);
  endtask

  // CANCELLED ENTRY AT THE QUEUE HEAD
  // A request cancelled while queued leaves its entry in the order FIFO. A new request for the same
  // channel is driven in the cycle that entry is popped, so its table write meets the pop.
  task automatic stale_entry_test();
    acq_req_t a;
    acq_req_t b;
    acq_req_t c;
    acq_res_t res;
    longint   offer_now;
    int       ack_count;
    int       waited;
    a = make_request(12, 40);
    b = make_request(13, 41);
    c = make_request(13, 43);
    set_signal(c, 2.0, 1.2);
    send_request(a);
    send_request(b);
    ack_count = acks.size();
    send_cancel(13, 41);
    repeat (20) @(posedge clk);
    if (acks.size() != ack_count + 1) fail("cancel of the queued request not acknowledged");

    // stopping channel 12 lets the engine pop the cancelled entry
    repeat ($urandom_range(400, 10)) @(posedge clk);
    send_cancel(12, 40);
    waited = 0;
    forever begin
      @(negedge clk);
      if (dut.order_pop && (dut.head_chan == CHAN_W'(13))) break;
      waited++;
      if (waited > 20000) begin
        fail("cancelled entry of channel 13 never popped");
        break;
      end
    end
    if (!ctl.req_ready) fail("request port not ready at the pop of the cancelled entry");
    captures.delete();

    c.start_chip       = 14'(start_chip_for(c));
    code_chan_expected = 13;
    ctl.req            = c;
    ctl.req_valid      = 1'b1;
    @(negedge clk);
    ctl.req_valid = 1'b0;
    repeat (20) @(posedge clk);
    if (acks.size() != ack_count + 2) fail("cancel of the running search not acknowledged");
    wait_result(13, 43, res, offer_now);
    code_chan_expected = -1;
    check_result(c, res, offer_now, 1'b1, "request taken on the pop of a cancelled entry");
    foreach (results[k]) begin
      if ((results[k].chan == CHAN_W'(12)) || (results[k].tag == TAG_W'(41)))
        fail($sformatf("result for cancelled channel %0d", results[k].chan));
    end
  endtask

  // BACKWARD WRAP OF A BIN CORRECTION
  // At 4 samples per chip every phase falls on a quarter chip. A probe search measures the span
  // from capture 0 to capture 1, and the second search trims that span to a whole number of chips
  // with idle cycles and picks the start chip so that capture 1 falls exactly on chip 0. The bins
  // below the aided rate then wrap back to chip L - 1 and must step the secondary index down.
  function automatic acq_req_t wrap_request(input int chan, input int tag);
    acq_req_t q;
    q           = '0;
    q.chan      = CHAN_W'(chan);
    q.tag       = TAG_W'(tag);
    q.blocks_m1 = 2'd0;
    q.bins_m1   = 6'd4;
    q.tcoh_m1   = 2'd0;
    q.nnc_m1    = 3'd1;
    q.stages    = 2'd0;
    q.sideband  = 1'b0;
    q.code_len  = 15'd255;
    q.code_rate = 32'h4000_0000;  // 4 samples per chip
    q.carr_freq = 32'sd1234567;
    q.bin_step  = 32'sd466000;  // rate_step 4000
    q.ratio     = 8'h20;
    q.sec_valid = 1'b1;
    q.sec_len   = 8'd100;
    q.sec_phase = 7'd37;
    return q;
  endfunction

  task automatic wrap_test();
    acq_req_t q;
    acq_res_t res;
    derived_t d;
    phase_t   start;
    longint   offer_now;
    longint   span;
    longint   trimmed;
    longint   start_chip;
    longint   corrected;
    int       trim;

    // A secondary code with one set chip in four makes a step up and a step down always give
    // different relative signs between neighbouring primary periods.
    for (int k = 0; k < 128; k++) secondary[CODE_AQ][k] = (k % 4 == 0);
    slot_regular = 1'b1;

    // probe
    q = wrap_request(3, 1);
    d = derive(q);
    set_signal(q, 0.0, -2.0);
    captures.delete();
    send_request(q);
    wait_result(q.chan, q.tag, res, offer_now);
    if (captures.size() != 2) begin
      fail($sformatf("probe: %0d captures", captures.size()));
      return;
    end
    span = captures[1] - captures[0];
    check_result(q, res, offer_now, 1'b0, "wrap probe");

    // the search that wraps
    trim         = int'(span % 4);
    trimmed      = span - trim;
    start_chip   = (d.len - (trimmed / 4) % d.len) % d.len;
    q            = wrap_request(3, 2);
    q.start_chip = 14'(start_chip);
    set_signal(q, 2.0, -2.0);
    sig_sec = 1'b1;
    captures.delete();
    send_request(q);
    wait (captures.size() > 0);
    // place the signal near delay 100 of the lowest bin, and trim the span after capture 0
    sig_base  = captures[0];
    sig_phase = real'(start_chip) + 25.0;
    idle_at   = captures[0] + 4 * d.len * d.num_coh + 16;
    idle_left = 3 * trim;
    wait_result(q.chan, q.tag, res, offer_now);
    sig_sec = 1'b0;
    if (captures.size() != 2) begin
      fail($sformatf("wrap: %0d captures", captures.size()));
      return;
    end

    // fail unless capture 1 fell on chip 0, fraction 0, and the lowest bin wrapped back
    start = real_time(q, d, captures[0], captures[1]);
    corrected = start.chip * TWO32 + start.frac +
        (-d.half * d.rate_step) * (captures[1] - captures[0]);
    if ((captures[1] - captures[0] != trimmed) || (start.chip != 0) || (start.frac != 0) ||
        (corrected >= 0))
      fail($sformatf(
           "wrap: span %0d (expected %0d), step 1 phase %0d + %0d, corrected %0d",
           captures[1] - captures[0],
           trimmed,
           start.chip,
           start.frac,
           corrected
           ));
    check_result(q, res, offer_now, 1'b0, "wrap");
    slot_regular = 1'b0;
  endtask

  // PEAK TRACKER ON ITS OWN
  // A search feeds the tracker at least 256 cells, so the case of no kept cell outside the peak
  // zone never reaches the result. Short runs of cells, most of them inside one zone, drive a
  // second tracker directly to cover it. Its second peak reads 0 while no kept cell lies outside
  // the zone.
  typedef struct {
    int value;
    int delay;
    int bin;
  } cell_t;

  logic                             tracker_clear;
  logic                             tracker_valid;
  logic [  lao_acq_pkg::CELL_W-1:0] tracker_value;
  logic [ lao_acq_pkg::DELAY_W-1:0] tracker_delay;
  logic [   lao_acq_pkg::BIN_W-1:0] tracker_bin;
  logic [  lao_acq_pkg::CELL_W-1:0] tracker_peak;
  logic [ lao_acq_pkg::DELAY_W-1:0] tracker_peak_delay;
  logic [   lao_acq_pkg::BIN_W-1:0] tracker_peak_bin;
  logic [  lao_acq_pkg::CELL_W-1:0] tracker_second;

  lao_acq_top16 u_tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (tracker_clear),
      .in_valid  (tracker_valid),
      .in_value  (tracker_value),
      .in_delay  (tracker_delay),
      .in_bin    (tracker_bin),
      .peak      (tracker_peak),
      .peak_delay(tracker_peak_delay),
      .peak_bin  (tracker_peak_bin),
      .second    (tracker_second)
  );

  // kept cells in order, each new one behind every kept cell of equal or greater value
  function automatic void tracker_insert(inout cell_t kept[$], input cell_t added);
    int place;
    place = 0;
    while ((place < kept.size()) && (kept[place].value >= added.value)) place++;
    kept.insert(place, added);
    if (kept.size() > 16) void'(kept.pop_back());
  endfunction

  function automatic int tracker_second_model(input cell_t kept[$]);
    for (int k = 1; k < kept.size(); k++) begin
      int dd;
      int db;
      dd = (kept[k].delay > kept[0].delay) ? kept[k].delay - kept[0].delay :
          kept[0].delay - kept[k].delay;
      db = (kept[k].bin > kept[0].bin) ? kept[k].bin - kept[0].bin : kept[0].bin - kept[k].bin;
      if ((dd > 2) || (db > 1)) return kept[k].value;
    end
    return 0;
  endfunction

  task automatic tracker_test();
    int zone_runs;
    zone_runs = 0;
    for (int run = 0; run < 300; run++) begin
      cell_t kept[$];
      cell_t fed;
      int    count;
      int    base_delay;
      int    base_bin;
      bit    in_zone;
      int    expected_second;
      count      = $urandom_range(24, 1);
      in_zone    = ($urandom_range(1, 0) == 1);
      base_delay = $urandom_range(1019, 0);
      base_bin   = $urandom_range(61, 0);
      @(negedge clk);
      tracker_clear = 1'b1;
      @(negedge clk);
      tracker_clear = 1'b0;
      for (int k = 0; k < count; k++) begin
        // a zone run stays within two delays and one bin of its first cell
        fed.value = ($urandom_range(1, 0) == 1) ? $urandom_range(7, 0) : $urandom_range(65535, 0);
        fed.delay = in_zone ? base_delay + $urandom_range(2, 0) : $urandom_range(1023, 0);
        fed.bin   = in_zone ? base_bin + $urandom_range(1, 0) : $urandom_range(63, 0);
        tracker_insert(kept, fed);
        tracker_valid = 1'b1;
        tracker_value = 16'(fed.value);
        tracker_delay = 10'(fed.delay);
        tracker_bin   = 6'(fed.bin);
        @(negedge clk);
        if ($urandom_range(3, 0) == 0) begin
          tracker_valid = 1'b0;
          @(negedge clk);
        end
      end
      tracker_valid = 1'b0;
      repeat (4) @(negedge clk);
      expected_second = tracker_second_model(kept);
      if (expected_second == 0) zone_runs++;
      if ((int'(tracker_peak) != kept[0].value) || (int'(tracker_peak_delay) != kept[0].delay) ||
          (int'(tracker_peak_bin) != kept[0].bin) || (int'(tracker_second) != expected_second))
        fail($sformatf(
             "tracker run %0d of %0d cells: peak %0d at %0d/%0d second %0d, model %0d at %0d/%0d second %0d",
             run,
             count,
             tracker_peak,
             tracker_peak_delay,
             tracker_peak_bin,
             tracker_second,
             kept[0].value,
             kept[0].delay,
             kept[0].bin,
             expected_second
             ));
    end
    if (zone_runs < 20) fail($sformatf("only %0d tracker runs without a cell outside the zone", zone_runs));
    $display("tracker: 300 runs, %0d without a cell outside the zone", zone_runs);
  endtask

  task automatic search_scenarios();
    acq_req_t q;

    // range checks
    range_tests();

    // E5a, one halfband stage, signal present
    q = make_request(5, 1);
    set_signal(q, 2.0, 1.2);
    q.start_chip = 14'(start_chip_for(q));
    run_search(q, 1'b1, "E5a present");

    // the same search without a signal
    q = make_request(7, 2);
    set_signal(q, 0.0, 0.0);
    run_search(q, 1'b0, "absent");
    if (results.size() != 0) fail("unexpected results left over");

    // E5b, two stages, secondary code supplied, bit-exact only
    q           = make_request(11, 3);
    q.sideband  = 1'b1;
    q.stages    = 2'd2;
    q.code_rate = 32'd488064465;  // 8.8 samples per chip
    q.blocks_m1 = 2'd0;
    q.bins_m1   = 6'd2;
    q.nnc_m1    = 3'd0;
    q.tcoh_m1   = 2'd0;
    q.sec_valid = 1'b1;
    q.sec_phase = 7'd37;
    set_signal(q, 2.0, 0.0);
    sig_sec      = 1'b1;
    q.start_chip = 14'(start_chip_for(q));
    run_search(q, 1'b0, "E5b with secondary");
    sig_sec     = 1'b0;

    // no halfband stage
    q           = make_request(20, 4);
    q.stages    = 2'd0;
    q.code_rate = 32'd1717986918;  // 2.5 samples per chip
    q.blocks_m1 = 2'd0;
    q.nnc_m1    = 3'd0;
    q.tcoh_m1   = 2'd2;
    set_signal(q, 2.0, -0.8);
    q.start_chip = 14'(start_chip_for(q));
    run_search(q, 1'b1, "E5a direct");

    // code rate of a 20 Msps input without a stage, 0.51 chip per sample
    q           = make_request(22, 5);
    q.stages    = 2'd0;
    q.code_rate = 32'd2196875772;
    q.tcoh_m1   = 2'd3;
    set_signal(q, 2.0, 1.2);
    q.start_chip = 14'(start_chip_for(q));
    run_search(q, 1'b1, "20 Msps");

    // the highest legal rates, where the top bin steps the code on almost every decimated sample
    q           = make_request(23, 6);
    q.stages    = 2'd0;
    q.blocks_m1 = 2'd0;
    q.code_rate = 32'd4294951845;  // R + A = 2^32 - 1
    set_signal(q, 2.0, 2.0);
    q.start_chip = 14'(start_chip_for(q));
    run_search(q, 1'b0, "rate limit direct");

    q           = make_request(21, 7);
    q.stages    = 2'd2;
    q.blocks_m1 = 2'd0;
    q.code_rate = 32'd1073726373;  // (R + A) x 4 = 2^32 - 4
    set_signal(q, 2.0, 2.0);
    q.start_chip = 14'(start_chip_for(q));
    run_search(q, 1'b0, "rate limit two stages");

    cancel_tests();
  endtask

  // MAIN
  initial begin
    string scenario;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "search";
    void'($urandom(seed));
    errors             = 0;
    cycle              = 0;
    now_time           = 0;
    code_chan_expected = -1;
    ready_random       = 1'b1;
    ctl.req_valid      = 1'b0;
    ctl.req            = '0;
    ctl.cancel_valid   = 1'b0;
    ctl.cancel_chan    = '0;
    ctl.cancel_tag     = '0;
    tracker_clear      = 1'b0;
    tracker_valid      = 1'b0;
    tracker_value      = '0;
    tracker_delay      = '0;
    tracker_bin        = '0;
    sig_amp            = 0.0;
    sig_noise          = 2.0;
    sig_rate           = 0.2;
    sig_freq           = 0.01;
    sig_phase          = 0.0;
    sig_base           = 0;
    sig_code           = CODE_AQ;
    sig_len            = 255;
    sig_sec            = 1'b0;
    sig_sec_len        = 100;
    sig_offset         = 0.0;
    for (int k = 0; k < NUM_CODES; k++) begin
      for (int w = 0; w < 16384; w += 32) primary[k][w+:32] = $urandom();
      for (int w = 0; w < 128; w += 32) secondary[k][w+:32] = $urandom();
    end

    repeat ($urandom_range(20, 3)) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    case (scenario)
      "search": search_scenarios();
      "wrap": wrap_test();
      "tracker": tracker_test();
      "abort": abort_sweep();
      "stale": stale_entry_test();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    repeat (100) @(posedge clk);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'd200000000);
    $error("watchdog");
    $finish;
  end

endmodule
