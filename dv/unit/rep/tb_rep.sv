`ifndef TB_ENGINES
`define TB_ENGINES 3
`endif
`ifndef TB_DATA_TAPS
`define TB_DATA_TAPS 1
`endif
`ifndef TB_VEVL_TAPS
`define TB_VEVL_TAPS 1
`endif

module tb;
  import lao_pkg::*;

  localparam int NE = `TB_ENGINES;
  localparam int NCH = 3 * NE;
  localparam bit DATA_EN = `TB_DATA_TAPS;
  localparam bit VEVL_EN = `TB_VEVL_TAPS;
  localparam int LAT = REP_LAT;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  lao_slot_if #(.NUM_ENGINES(NE)) slot ();
  lao_rep_if #(.NUM_ENGINES(NE)) rep ();
  lao_axi_if #(
      .ADDR_W(20),
      .ID_W  (4)
  ) axi ();
  lao_code_ctl_if code_ctl ();
  lao_acq_code_if acq ();
  lao_sec_rd_if sec ();

  lao_rep #(
      .NUM_ENGINES (NE),
      .DATA_TAPS_EN(DATA_EN),
      .VEVL_TAPS_EN(VEVL_EN)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_in (slot),
      .rep_out (rep),
      .axi     (axi),
      .code_ctl(code_ctl),
      .acq_code(acq),
      .sec_rd  (sec)
  );

  int unsigned cyc = 0;
  int unsigned errors = 0;
  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cyc, msg);
  endtask

  // REFERENCE CODE MEMORY
  logic [63:0] code_m[NCH] [4][256];
  logic [63:0] sec_m [NCH] [4][  2];
  bit          idle  [NCH];

  always_comb begin
    code_ctl.code_idle = '0;
    for (int c = 0; c < NCH; c++) code_ctl.code_idle[c] = idle[c];
  end

  function automatic bit code_bit(int c, int k, int chip);
    return code_m[c][k][chip/64][chip%64];
  endfunction

  function automatic bit sec_bit(int c, int k, int idx);
    return sec_m[c][k][idx/64][idx%64];
  endfunction

  function automatic logic [19:0] prim_addr(int c, int k, int w);
    return 20'(c * 'h2000 + k * 'h800 + w * 8);
  endfunction

  function automatic logic [19:0] sec_addr(int c, int k, int h);
    return 20'('h40000 + c * 'h40 + k * 'h10 + h * 8);
  endfunction

  // Expected response of a burst from the address map: 0 okay, 1 error.
  function automatic bit burst_error(logic [19:0] addr, int len, logic [2:0] size,
                                     logic [1:0] burst, bit write);
    int first = addr & ~20'h7;
    int last = first + 8 * (len + 1) - 1;
    if (burst != 2'b01 || size != 3'd3) return 1;
    if ((first >> 11) != (last >> 11)) return 1;
    for (int a = first; a <= last; a += 8) begin
      int c;
      if (a < 'h40000) c = a / 'h2000;
      else if (a < 'h40000 + 'h40 * 24) c = (a - 'h40000) / 'h40;
      else return 1;
      if (c >= NCH) return 1;
      if (write && !idle[c]) return 1;
    end
    return 0;
  endfunction

  function automatic void model_write(logic [19:0] addr, logic [63:0] data, logic [7:0] strb);
    logic [63:0] old;
    int a = addr & ~20'h7;
    int c, k, w;
    if (a < 'h40000) begin
      c   = a / 'h2000;
      k   = (a / 'h800) % 4;
      w   = (a / 8) % 256;
      old = code_m[c][k][w];
    end else begin
      c   = (a - 'h40000) / 'h40;
      k   = ((a - 'h40000) / 'h10) % 4;
      w   = ((a - 'h40000) / 8) % 2;
      old = sec_m[c][k][w];
    end
    for (int b = 0; b < 8; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    if (a < 'h40000) code_m[c][k][w] = old;
    else sec_m[c][k][w] = old;
  endfunction

  function automatic logic [63:0] model_read(logic [19:0] addr);
    int a = addr & ~20'h7;
    if (a < 'h40000) return code_m[a/'h2000][(a/'h800)%4][(a/8)%256];
    return sec_m[(a-'h40000)/'h40][((a-'h40000)/'h10)%4][((a-'h40000)/8)%2];
  endfunction

  // AXI4 MASTER
  bit axi_abort = 0;
  int busy_seen[NCH];

  initial begin
    axi.awvalid = 0;
    axi.wvalid  = 0;
    axi.bready  = 0;
    axi.arvalid = 0;
    axi.rready  = 0;
    axi.awid    = '0;
    axi.awaddr  = '0;
    axi.awlen   = '0;
    axi.awsize  = 3'd3;
    axi.awburst = 2'b01;
    axi.wdata   = '0;
    axi.wstrb   = '0;
    axi.wlast   = 0;
    axi.arid    = '0;
    axi.araddr  = '0;
    axi.arlen   = '0;
    axi.arsize  = 3'd3;
    axi.arburst = 2'b01;
  end

  task automatic axi_write(logic [19:0] addr, int len, logic [63:0] data[], logic [7:0] strb[],
                           logic [2:0] size = 3'd3, logic [1:0] burst = 2'b01, int max_gap = 2);
    logic [3:0] id = 4'($urandom);
    bit expect_err = burst_error(addr, len, size, burst, 1);
    logic [1:0] resp;
    logic [3:0] bid;
    fork
      begin
        int gap = $urandom_range(0, max_gap);
        for (int n = 0; n < gap; n++) @(posedge clk);
        axi.awvalid <= 1;
        axi.awid    <= id;
        axi.awaddr  <= addr;
        axi.awlen   <= 8'(len);
        axi.awsize  <= size;
        axi.awburst <= burst;
        forever begin
          @(posedge clk);
          if (axi.awready === 1'b1 || axi_abort) break;
        end
        axi.awvalid <= 0;
      end
      begin
        for (int i = 0; i <= len && !axi_abort; i++) begin
          int gap = $urandom_range(0, max_gap);
          // one write of wvalid per time step, because Verilator can reorder two
          if (gap != 0) axi.wvalid <= 0;
          for (int n = 0; n < gap; n++) @(posedge clk);
          axi.wvalid <= 1;
          axi.wdata  <= data[i];
          axi.wstrb  <= strb[i];
          axi.wlast  <= i == len;
          forever begin
            @(posedge clk);
            if (axi.wready === 1'b1 || axi_abort) break;
          end
        end
        axi.wvalid <= 0;
      end
    join
    if (axi_abort) return;
    forever begin
      axi.bready <= 1'($urandom);
      @(posedge clk);
      if (axi_abort) return;
      if (axi.bvalid && axi.bready) break;
    end
    resp = axi.bresp;
    bid  = axi.bid;
    axi.bready <= 0;
    if (bid !== id) fail($sformatf("bid %h for awid %h", bid, id));
    if (resp !== (expect_err ? SLVERR : OKAY)) begin
      fail($sformatf("bresp %b at %h len %0d, expected error %0d", resp, addr, len, expect_err));
    end
    if (!expect_err) begin
      for (int i = 0; i <= len; i++) model_write(20'(addr + 8 * i), data[i], strb[i]);
    end
  endtask

  task automatic axi_read(logic [19:0] addr, int len, logic [2:0] size = 3'd3,
                          logic [1:0] burst = 2'b01);
    logic [3:0] id = 4'($urandom);
    bit expect_err = burst_error(addr, len, size, burst, 0);
    repeat ($urandom_range(0, 2)) @(posedge clk);
    axi.arvalid <= 1;
    axi.arid    <= id;
    axi.araddr  <= addr;
    axi.arlen   <= 8'(len);
    axi.arsize  <= size;
    axi.arburst <= burst;
    forever begin
      @(posedge clk);
      if (axi.arready === 1'b1) break;
    end
    axi.arvalid <= 0;
    for (int i = 0; i <= len; i++) begin
      forever begin
        axi.rready <= 1'($urandom);
        @(posedge clk);
        if (axi.rvalid && axi.rready) break;
      end
      if (axi.rid !== id) fail($sformatf("rid %h for arid %h", axi.rid, id));
      if (axi.rlast !== (i == len))
        fail($sformatf("rlast %b on beat %0d of %0d", axi.rlast, i, len));
      if (expect_err) begin
        if (axi.rresp !== SLVERR || axi.rdata !== '0) begin
          fail($sformatf(
               "read %h beat %0d: %b %h, expected SLVERR and 0", addr, i, axi.rresp, axi.rdata));
        end
      end else begin
        logic [63:0] want = model_read(20'(addr + 8 * i));
        if (axi.rresp !== OKAY || axi.rdata !== want) begin
          fail($sformatf("read %h beat %0d: %b %h, expected %h", addr, i, axi.rresp, axi.rdata, want
               ));
        end
      end
    end
    axi.rready <= 0;
  endtask

  task automatic random_payload(int len, bit full, ref logic [63:0] data[], ref logic [7:0] strb[]);
    data = new[len + 1];
    strb = new[len + 1];
    foreach (data[i]) begin
      data[i] = {$urandom, $urandom};
      strb[i] = full ? 8'hFF : 8'($urandom);
    end
  endtask

  // Load a whole channel in random INCR bursts that never cross a code.
  task automatic load_channel(int c, bit full);
    logic [63:0] data[];
    logic [ 7:0] strb[];
    for (int k = 0; k < 4; k++) begin
      int w = 0;
      while (w < 256) begin
        int len = $urandom_range(0, 255 - w);
        if ($urandom_range(0, 3) != 0) len = len % 32;
        random_payload(len, full, data, strb);
        axi_write(prim_addr(c, k, w), len, data, strb);
        w += len + 1;
      end
    end
    random_payload(7, full, data, strb);
    axi_write(sec_addr(c, 0, 0), 7, data, strb);
  endtask

  task automatic read_channel(int c);
    for (int k = 0; k < 4; k++) begin
      int w = 0;
      while (w < 256) begin
        int len = $urandom_range(0, 255 - w) % 64;
        axi_read(prim_addr(c, k, w), len);
        w += len + 1;
      end
    end
    axi_read(sec_addr(c, 0, 0), 7);
  endtask

  // CHANNEL MODEL
  typedef struct {
    int          mode;          // 0 idle, 1 prefill, 2 run
    int          prefill_left;
    bit          cfg_pending;
    int          len;
    int          sec_len[4];
    int          chip;
    logic [31:0] frac;
    logic [31:0] rate;
    int          sec_idx[4];
    bit          sec_wipe;
    int          ratio;
    int          off_fb;
    int          off_sb;
    int          off_vel;
    int          outer;
    int          inner;
    int          carry;         // chip carry of the previous sample's rate step
    int          slew_pct;
  } chan_t;

  chan_t ch_m[NCH];

  localparam int CODE_LENS[8] = '{1, 2, 65, 66, 129, 130, 10230, 16384};

  function automatic void config_channel(int c);
    ch_m[c].mode = 1;
    ch_m[c].prefill_left = $urandom_range(50, 70);
    ch_m[c].cfg_pending = 1;
    ch_m[c].len = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 16384) :
        CODE_LENS[$urandom_range(0, 7)];
    for (int k = 0; k < 4; k++) begin
      ch_m[c].sec_len[k] = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 3) :
          $urandom_range(1, 128);
      ch_m[c].sec_idx[k] = $urandom_range(0, ch_m[c].sec_len[k] - 1);
    end
    // start close to the wrap on long codes so that it is reached within the run
    ch_m[c].chip = (ch_m[c].len > 200 && $urandom_range(0, 1)) ?
        ch_m[c].len - $urandom_range(1, 40) : $urandom_range(0, ch_m[c].len - 1);
    ch_m[c].frac = $urandom;
    case ($urandom_range(
        0, 3
    ))
      0: ch_m[c].rate = $urandom_range(0, 32'h0100_0000);
      1: ch_m[c].rate = 32'hF000_0000 + $urandom_range(0, 32'h0FFF_FFFF);
      default: ch_m[c].rate = $urandom;
    endcase
    ch_m[c].sec_wipe = 1'($urandom);
    ch_m[c].ratio    = ($urandom_range(0, 1) == 0) ? 'h1800 : $urandom_range(0, 'hFFFF);
    ch_m[c].off_fb   = ($urandom_range(0, 3) == 0) ? 128 : $urandom_range(8, 128);
    ch_m[c].off_sb   = ($urandom_range(0, 3) == 0) ? 128 : $urandom_range(8, 128);
    ch_m[c].off_vel  = ($urandom_range(0, 3) == 0) ? 128 : $urandom_range(8, 128);
    ch_m[c].outer    = $urandom_range(0, 4);
    ch_m[c].inner    = $urandom_range(0, 4);
    ch_m[c].carry    = 0;
    ch_m[c].slew_pct = $urandom_range(0, 8);
  endfunction

  function automatic rep_cfg_t cfg_of(int c);
    rep_cfg_t cfg;
    cfg.code_len = LEN_W'(ch_m[c].len);
    for (int k = 0; k < 4; k++) cfg.sec_len[k] = SECLEN_W'(ch_m[c].sec_len[k]);
    cfg.ratio     = RATIO_W'(ch_m[c].ratio);
    cfg.off_fb    = OFF_W'(ch_m[c].off_fb);
    cfg.off_sb    = OFF_W'(ch_m[c].off_sb);
    cfg.off_vel   = OFF_W'(ch_m[c].off_vel);
    cfg.lvl_outer = LVL_W'(ch_m[c].outer);
    cfg.lvl_inner = LVL_W'(ch_m[c].inner);
    return cfg;
  endfunction

  function automatic logic [27:0] sc_phase(int c);
    longint unsigned x = longint'(ch_m[c].chip) * 65536 + longint'(ch_m[c].frac[31:16]);
    return 28'((x * longint'(ch_m[c].ratio)) % (64'd1 << 28));
  endfunction

  // REPLICA REFERENCE
  longint straddles = 0;  // taps on the other side of the code wrap
  longint steps_back = 0;
  longint steps_two = 0;
  longint short_last_word = 0;  // running ticks with L mod 64 = 1 or 2

  typedef struct {
    int re;
    int im;
  } cplx_t;

  function automatic cplx_t cmul(cplx_t x, cplx_t y);
    cplx_t z;
    z.re = x.re * y.re - x.im * y.im;
    z.im = x.re * y.im + x.im * y.re;
    return z;
  endfunction

  function automatic cplx_t cadd(cplx_t x, cplx_t y);
    cplx_t z;
    z.re = x.re + y.re;
    z.im = x.im + y.im;
    return z;
  endfunction

  function automatic cplx_t cscale(cplx_t x, int v);
    cplx_t z;
    z.re = x.re * v;
    z.im = x.im * v;
    return z;
  endfunction

  function automatic int tap_offset(int c, int tap);
    case (tap)
      0: return ch_m[c].off_vel;
      1: return ch_m[c].off_fb;
      3: return -ch_m[c].off_fb;
      4: return -ch_m[c].off_vel;
      5, 8: return ch_m[c].off_sb;
      7, 10: return -ch_m[c].off_sb;
      default: return 0;
    endcase
  endfunction

  function automatic cplx_t ref_replica(int c, int tap, logic [27:0] p);
    int o = tap_offset(c, tap);
    int t = int'(ch_m[c].frac[31:24]) + o;
    int d = (t < 0) ? -1 : t / 256;
    int u = ch_m[c].chip + d;
    int tc, w;
    int v[4];
    int sa[8], sb[8];
    int k;
    longint unsigned pt;
    cplx_t sc, sc_conj, j1, r, pa_t, pb_t;
    if (u < 0 || u >= ch_m[c].len) straddles++;
    if (u < 0) begin
      tc = ch_m[c].len - 1;
      w  = -1;
    end else if (u >= ch_m[c].len) begin
      tc = 0;
      w  = 1;
    end else begin
      tc = u;
      w  = 0;
    end
    for (int code = 0; code < 4; code++) begin
      bit b = code_bit(c, code, tc);
      if (ch_m[c].sec_wipe) begin
        int si = (ch_m[c].sec_idx[code] + w + ch_m[c].sec_len[code]) % ch_m[c].sec_len[code];
        b ^= sec_bit(c, code, si);
      end
      v[code] = 1 - 2 * int'(b);
    end
    pt = (longint'(p) + longint'(o) * ch_m[c].ratio * 256 + (longint'(1) << 40)) % (64'd1 << 28);
    k = int'(pt >> 25);
    sa = '{
        ch_m[c].outer,
        ch_m[c].inner,
        -ch_m[c].inner,
        -ch_m[c].outer,
        -ch_m[c].outer,
        -ch_m[c].inner,
        ch_m[c].inner,
        ch_m[c].outer
    };
    sb = '{
        ch_m[c].inner,
        ch_m[c].outer,
        ch_m[c].outer,
        ch_m[c].inner,
        -ch_m[c].inner,
        -ch_m[c].outer,
        -ch_m[c].outer,
        -ch_m[c].inner
    };
    sc = '{sa[k], sb[k]};
    sc_conj = '{sa[k], -sb[k]};
    j1 = '{0, 1};
    if (tap <= 4) begin
      pa_t = cscale(cmul(j1, sc_conj), v[CODE_AQ]);
      pb_t = cscale(cmul(j1, sc), v[CODE_BQ]);
      r    = cadd(pa_t, pb_t);
    end else if (tap <= 7) r = cscale(cmul(j1, sc_conj), v[CODE_AQ]);
    else if (tap <= 10) r = cscale(cmul(j1, sc), v[CODE_BQ]);
    else if (tap == 11) r = cscale(sc_conj, v[CODE_AI]);
    else r = cscale(sc, v[CODE_BI]);
    return r;
  endfunction

  // TICKS AND REPLICA CHECK
  bit     exp_valid            [8][NE];
  cplx_t  exp_rep              [8][NE] [NUM_TAPS_MAX];
  int     exp_chan             [8][NE];
  longint replicas_checked = 0;
  bit     run_ticks = 0;

  // One sample of one channel: the tick, its expected replicas and the phase advance.
  function automatic tick_t step_channel(int c, int e, int slot_cycle);
    tick_t t = '0;
    int slew = 0;
    if (ch_m[c].mode == 2 && $urandom_range(0, 99) < ch_m[c].slew_pct) begin
      slew = $urandom_range(0, 1) ? 1 : -1;
      ch_m[c].chip += slew;
      if (ch_m[c].chip >= ch_m[c].len) begin
        ch_m[c].chip = 0;
        for (int k = 0; k < 4; k++)
        ch_m[c].sec_idx[k] = (ch_m[c].sec_idx[k] + 1) % ch_m[c].sec_len[k];
      end else if (ch_m[c].chip < 0) begin
        ch_m[c].chip = ch_m[c].len - 1;
        for (int k = 0; k < 4; k++) begin
          ch_m[c].sec_idx[k] = (ch_m[c].sec_idx[k] + ch_m[c].sec_len[k] - 1) % ch_m[c].sec_len[k];
        end
      end
    end
    t.chip      = CHIP_W'(ch_m[c].chip);
    t.frac      = ch_m[c].frac;
    t.scp       = sc_phase(c);
    t.chip_step = 3'(ch_m[c].mode == 2 ? ch_m[c].carry + slew : 0);
    t.sec_wipe  = ch_m[c].sec_wipe;
    for (int k = 0; k < 4; k++) t.sec_idx[k] = SEC_W'(ch_m[c].sec_idx[k]);
    exp_valid[slot_cycle][e] = 0;
    if (ch_m[c].mode == 1) begin
      t.prefill = 1;
      t.cfg_load = ch_m[c].cfg_pending;
      ch_m[c].cfg_pending = 0;
      if (--ch_m[c].prefill_left == 0) ch_m[c].mode = 2;
    end else if (ch_m[c].mode == 2) begin
      t.run = 1;
      t.acc = 1;
      if (int'(t.chip_step) == -1) steps_back++;
      if (int'(t.chip_step) == 2) steps_two++;
      if (ch_m[c].len % 64 inside {1, 2}) short_last_word++;
      exp_valid[slot_cycle][e] = 1;
      exp_chan[slot_cycle][e]  = c;
      for (int tap = 0; tap < NUM_TAPS_MAX; tap++)
      exp_rep[slot_cycle][e][tap] = ref_replica(c, tap, t.scp);
      {ch_m[c].carry, ch_m[c].frac} = {1'b0, ch_m[c].frac} + {1'b0, ch_m[c].rate};
      if (ch_m[c].carry != 0 && ++ch_m[c].chip == ch_m[c].len) begin
        ch_m[c].chip = 0;
        for (int k = 0; k < 4; k++)
        ch_m[c].sec_idx[k] = (ch_m[c].sec_idx[k] + 1) % ch_m[c].sec_len[k];
      end
    end
    return t;
  endfunction

  task automatic drive_samples(int samples, int max_gap);
    for (int n = 0; n < samples; n++) begin
      repeat ($urandom_range(
          0, max_gap
      )) begin
        slot.slot.valid <= 0;
        for (int e = 0; e < NE; e++) exp_valid[cyc%8][e] = 0;
        @(posedge clk);
      end
      for (int s = 0; s < 3; s++) begin
        tick_t    ticks[NE];
        rep_cfg_t cfgs[NE];
        for (int e = 0; e < NE; e++) begin
          cfgs[e]  = cfg_of(3 * e + s);
          ticks[e] = step_channel(3 * e + s, e, cyc % 8);
        end
        slot.slot.valid <= 1;
        slot.slot.slot  <= SLOT_W'(s);
        for (int e = 0; e < NE; e++) begin
          slot.tick[e] <= ticks[e];
          slot.cfg[e]  <= ticks[e].cfg_load ? cfgs[e] : rep_cfg_t'($urandom);
        end
        @(posedge clk);
      end
    end
    slot.slot.valid <= 0;
    for (int e = 0; e < NE; e++) exp_valid[cyc%8][e] = 0;
  endtask

  // Replicas of the tick driven LAT cycles ago, sampled at the end of their cycle.
  always @(posedge clk) begin
    automatic int slot_cycle = (cyc + 8 - LAT - 1) % 8;
    if (rst_n && cyc > LAT + 1) begin
      for (int e = 0; e < NE; e++) begin
        for (int tap = 0; tap < NUM_TAPS_MAX; tap++) begin
          automatic bit   present = tap_mask(VEVL_EN, DATA_EN) [tap];
          automatic rep_t got = rep.replica[e][tap];
          if (!present && got !== '0)
            fail($sformatf("absent tap %0d of engine %0d not zero", tap, e));
          if (present && exp_valid[slot_cycle][e]) begin
            automatic cplx_t want = exp_rep[slot_cycle][e][tap];
            replicas_checked++;
            if (got.re !== REP_W'(want.re) || got.im !== REP_W'(want.im)) begin
              fail($sformatf(
                   "channel %0d tap %0d replica (%0d, %0d), expected (%0d, %0d)",
                   exp_chan[slot_cycle][e],
                   tap,
                   got.re,
                   got.im,
                   want.re,
                   want.im
                   ));
            end
          end
        end
        exp_valid[slot_cycle][e] = 0;
      end
    end
  end

  // ACQUISITION AND SECONDARY READS
  bit acq_en = 0;
  int acq_chans[$];
  int quiet_chans[$];  // not written during the round
  longint acq_checked = 0;
  longint sec_checked = 0;

  initial begin
    acq.req_valid = 0;
    acq.req_chan  = '0;
    acq.req_code  = '0;
    acq.req_sec   = 0;
    acq.req_word  = '0;
    sec.req_valid = 0;
    sec.req_chan  = '0;
    sec.req_code  = '0;
  end

  // acquisition reads of idle channels, answered in order two to six cycles after acceptance,
  // as each waits for its channel's RAM
  initial begin
    logic [63:0] want[$];
    int          due [$];
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        want.delete();
        due.delete();
      end else begin
        if (acq.req_valid && acq.req_ready) begin
          automatic int c = acq.req_chan;
          want.push_back(
              acq.req_sec ? sec_m[c][acq.req_code][acq.req_word[0]] :
                                       code_m[c][acq.req_code][acq.req_word]);
          due.push_back(cyc + 2);
          acq_checked++;
        end
        if (acq.rsp_valid) begin
          if (due.size() == 0 || cyc < due[0]) fail("acquisition response out of turn");
          else if (acq.rsp_data !== want[0]) begin
            fail($sformatf("acquisition read %h, expected %h", acq.rsp_data, want[0]));
          end
          if (due.size() != 0) begin
            void'(want.pop_front());
            void'(due.pop_front());
          end
        end else if (due.size() != 0 && due[0] + 4 <= cyc) begin
          fail("acquisition response missing");
          void'(want.pop_front());
          void'(due.pop_front());
        end
        if ((!acq.req_valid || acq.req_ready) && acq_en && acq_chans.size() != 0 && $urandom_range(
                0, 1
            )) begin
          acq.req_valid <= 1;
          acq.req_chan  <= CHAN_W'(acq_chans[$urandom_range(0, acq_chans.size()-1)]);
          acq.req_code  <= 2'($urandom);
          acq.req_sec   <= ($urandom_range(0, 3) == 0);
          acq.req_word  <= 8'($urandom);
        end else if (!acq.req_valid || acq.req_ready) begin
          acq.req_valid <= 0;
        end
      end
    end
  end

  // secondary reads of the loop processor, exactly two cycles later
  initial begin
    logic [127:0] want   [3];
    bit           pending[3];
    forever begin
      @(posedge clk);
      if (rst_n && pending[cyc%3]) begin
        if (sec.rsp_valid !== 1'b1) fail("secondary read response missing");
        else if (sec.rsp_data !== want[cyc%3]) begin
          fail($sformatf("secondary read %h, expected %h", sec.rsp_data, want[cyc%3]));
        end
        sec_checked++;
      end else if (rst_n && sec.rsp_valid) fail("unexpected secondary read response");
      pending[cyc%3] = 0;
      if (rst_n && sec.req_valid) begin
        pending[(cyc+2)%3] = 1;
        want[(cyc+2)%3] = {
          sec_m[sec.req_chan][sec.req_code][1], sec_m[sec.req_chan][sec.req_code][0]
        };
      end
      sec.req_valid <= acq_en && quiet_chans.size() != 0 && $urandom_range(0, 2) == 0;
      sec.req_chan <= CHAN_W'(quiet_chans.size() ? quiet_chans[$urandom_range(
          0, quiet_chans.size()-1
      )] : 0);
      sec.req_code <= 2'($urandom);
    end
  end

  // SCENARIO
  task automatic reset_dut(int cycles);
    rst_n <= 0;
    slot.slot.valid <= 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
  endtask

  task automatic tracking_round(int samples);
    int run_set[$];
    int load_set[$];
    int first_idle = $urandom_range(0, NCH - 1);
    acq_chans.delete();
    quiet_chans.delete();
    for (int c = 0; c < NCH; c++) begin
      // one idle channel for acquisition and one for loads in every round, and in the smallest
      // build the third channel always runs, so that every round checks replicas
      case (c == first_idle ? 1 : c == (first_idle + 1) % NCH ? 0 : $urandom_range(
          (NCH > 3) ? 0 : 2, 5
      ))
        0: begin
          ch_m[c].mode = 0;
          idle[c] = 1;
          load_set.push_back(c);
        end
        1: begin
          ch_m[c].mode = 0;
          idle[c] = 1;
          acq_chans.push_back(c);
        end
        default: begin
          config_channel(c);
          idle[c] = 0;
          run_set.push_back(c);
        end
      endcase
    end
    foreach (acq_chans[i]) quiet_chans.push_back(acq_chans[i]);
    foreach (run_set[i]) quiet_chans.push_back(run_set[i]);
    acq_en = 1;
    fork
      drive_samples(samples, 2);
      begin
        // loads into idle channels, then refused writes into running ones
        foreach (load_set[i]) load_channel(load_set[i], 0);
        foreach (run_set[i]) begin
          logic [63:0] data[];
          logic [ 7:0] strb[];
          random_payload(3, 1, data, strb);
          axi_write(prim_addr(run_set[i], $urandom_range(0, 3), $urandom_range(0, 252)), 3, data,
                    strb);
        end
      end
      begin
        repeat (quiet_chans.size() ? 20 : 0) begin
          int c = quiet_chans[$urandom_range(0, quiet_chans.size()-1)];
          axi_read(prim_addr(c, $urandom_range(0, 3), $urandom_range(0, 200)), $urandom_range(0, 55
                   ));
        end
      end
    join
    acq_en = 0;
    repeat (8) @(posedge clk);
    foreach (run_set[i]) ch_m[run_set[i]].mode = 0;
  endtask

  initial begin
    logic [63:0] data   [];
    logic [ 7:0] strb   [];
    int          rounds;

    slot.slot = '0;
    slot.tick = '0;
    slot.cfg  = '0;
    for (int c = 0; c < NCH; c++) begin
      idle[c] = 1;
      ch_m[c].mode = 0;
    end
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;

    // access in the first cycle that the reset section allows
    repeat (3) @(posedge clk);
    random_payload(0, 1, data, strb);
    axi.awvalid <= 1;
    axi.awaddr  <= prim_addr(0, 0, 0);
    axi.awlen   <= 0;
    axi.awid    <= 4'h5;
    axi.arvalid <= 1;
    axi.araddr  <= sec_addr(0, 0, 0);
    axi.arlen   <= 0;
    @(posedge clk);
    if (axi.awready !== 1'b0 || axi.arready !== 1'b0 || axi.wready !== 1'b0) begin
      fail("ready high in reset");
    end
    // rst_n is first sampled high at E0, the ready outputs rise at E2 and the addresses are
    // accepted at E3 (the values read at an edge are those it samples)
    rst_n <= 1;
    repeat (3) @(posedge clk);
    if (axi.awready !== 1'b0 || axi.arready !== 1'b0) fail("address accepted before E3");
    @(posedge clk);
    if (axi.awready !== 1'b1 || axi.arready !== 1'b1) fail("no address accepted at E3");
    axi.awvalid <= 0;
    axi.arvalid <= 0;
    axi.wvalid  <= 1;
    axi.wdata   <= data[0];
    axi.wstrb   <= 8'hFF;
    axi.wlast   <= 1;
    forever begin
      @(posedge clk);
      if (axi.wready) break;
    end
    axi.wvalid <= 0;
    model_write(prim_addr(0, 0, 0), data[0], 8'hFF);
    axi.bready <= 1;
    axi.rready <= 1;
    forever begin
      @(posedge clk);
      if (axi.bvalid) break;
    end
    if (axi.bid !== 4'h5 || axi.bresp !== OKAY) fail("first write after reset");
    axi.bready <= 0;
    repeat (5) @(posedge clk);
    axi.rready <= 0;

    // full load with random bursts, then partial strobes, then read back
    for (int c = 0; c < NCH; c++) load_channel(c, 1);
    for (int c = 0; c < NCH; c++) load_channel(c, 0);
    for (int c = 0; c < NCH; c++) read_channel(c);
    $display("codes loaded and read back at cycle %0d", cyc);

    // refused bursts
    random_payload(3, 1, data, strb);
    axi_write(prim_addr(1, 2, 8), 3, data, strb, 3'd3, 2'b00);  // FIXED
    axi_write(prim_addr(1, 2, 8), 3, data, strb, 3'd3, 2'b10);  // WRAP
    axi_write(prim_addr(1, 2, 8), 3, data, strb, 3'd2, 2'b01);  // 4-byte beats
    axi_write(prim_addr(1, 2, 254), 3, data, strb);  // crosses 2 KiB
    axi_write(20'h80000, 3, data, strb);  // unmapped
    axi_write(20'h40000 + 'h40 * 24, 3, data, strb);  // past the secondary codes
    axi_write(prim_addr(NCH, 0, 0), 3, data, strb);  // channel beyond the build
    axi_write(sec_addr(NCH - 1, 3, 0), 3, data, strb);  // secondary burst past the build
    idle[2] = 0;
    axi_write(prim_addr(2, 1, 16), 3, data, strb);  // channel not idle
    axi_write(sec_addr(1, 3, 0), 3, data, strb);  // secondary burst into it
    idle[2] = 1;
    axi_read(prim_addr(1, 2, 8), 3, 3'd3, 2'b00);
    axi_read(prim_addr(1, 2, 250), 7);
    axi_read(20'h80000, 1);
    axi_read(prim_addr(NCH, 0, 0), 2);
    axi_read(sec_addr(NCH - 1, 0, 0), 15);
    read_channel(1);
    read_channel(2);
    $display("refused bursts checked at cycle %0d", cyc);

    for (int r = 0; r < rounds; r++) begin
      tracking_round(1500);
      $display("round %0d done at cycle %0d, %0d replicas checked", r, cyc, replicas_checked);
    end

    // reset in the middle of a write burst, then reload what it may have touched
    fork
      begin
        random_payload(63, 1, data, strb);
        axi_write(prim_addr(0, 1, 64), 63, data, strb, 3'd3, 2'b01, 0);
      end
      begin
        repeat (40) @(posedge clk);
        axi_abort = 1;
      end
    join
    axi.awvalid <= 0;
    axi.wvalid  <= 0;
    axi.bready  <= 0;
    reset_dut(3);
    axi_abort = 0;
    @(posedge clk);
    random_payload(63, 1, data, strb);
    axi_write(prim_addr(0, 1, 64), 63, data, strb, 3'd3, 2'b01, 0);
    read_channel(0);
    tracking_round(1500);
    $display("reset in mid-burst checked at cycle %0d", cyc);

    $display("%0d taps across the wrap, chip steps: %0d of -1, %0d of +2, %0d short-word ticks",
             straddles, steps_back, steps_two, short_last_word);
    if (replicas_checked < 10000 || acq_checked < 100 || sec_checked < 100 || straddles < 100 ||
        steps_back < 10 || steps_two < 10 || short_last_word < 100) begin
      fail("too few checks of some kind");
    end
    $display("%0d replicas, %0d acquisition reads, %0d secondary reads checked, %0d errors",
             replicas_checked, acq_checked, sec_checked, errors);
    if (errors != 0) $fatal(1, "test-rep failed");
    $display("test-rep passed");
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "test-rep timed out");
  end

endmodule
