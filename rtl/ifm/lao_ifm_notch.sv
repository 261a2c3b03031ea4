// One adaptive notch stage of the cascade.
module lao_ifm_notch
  import lao_ifm_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input logic clk,
    input logic rst_n,  // port reset, registered here

    lao_ifm_stream_if.dst up,
    lao_ifm_stream_if.src down,

    input notch_cfg_t staged_cfg,  // stable while the apply tag is in flight
    input stage_cmd_t staged_cmd,  // stable while the command tag is in flight

    // WINDOW COUNT AND EVENTS
    output logic [STATW-1:0] sat_hold,  // saturated samples of the last completed window
    output logic             engage_event,
    output logic             disengage_event,
    output logic             sat_event,

    // LIVE STATE
    output logic                 engaged,
    output logic                 frozen,
    output logic signed [ZW-1:0] zero_re,
    output logic signed [ZW-1:0] zero_im,
    output logic [15:0]          zero_mag  // squared magnitude, 2^-16 units
);

  localparam int unsigned DEPTH = 9;            // samples in flight, gradient included
  localparam int unsigned SUMW = ZW + AW + 1;   // sum of two filter products
  localparam int unsigned PW_W = SUMW - ZF;     // p, and p shifted by the pole
  localparam int unsigned SQPW = 2 * ZW;        // square of a zero part
  localparam int unsigned SQW = SQPW + 1;       // squared magnitude of a zero
  localparam int unsigned XSQW = 2 * XW;
  localparam int unsigned MW = XSQW + 1 - 12;   // m, input LSB^2
  localparam int unsigned ESTW = PWW - 8;       // whole part of the power estimate
  localparam int unsigned GPW = XW + AW;        // gradient product
  localparam int unsigned GSW = GPW + 1;
  localparam int unsigned DZW = 6;              // an update is clamped to [-16, 16]

  localparam logic [SQW-1:0] ZLIM = SQW'(((64'd1 << 36) - (64'd1 << 24)));
  localparam logic signed [SUMW-1:0] HALF_P = SUMW'(64'd1 << (ZF - 1));
  localparam logic signed [AW:0] X1_MAX = (AW + 1)'((64'd1 << (AW - 1)) - 1);
  localparam logic signed [AW:0] X1_MIN = -(AW + 1)'(64'd1 << (AW - 1));

  // Only the stages field of the reset settings depends on the build, and a stage instantiated at
  // all is below NUM_NOTCH, so the largest build gives the same enable.
  localparam notch_cfg_t CFG_RESET = cfg_reset(4, 128).notch;

  // RESET
  logic rst_n_q;

  lao_reset #(
      .STAGES(2)
  ) u_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n    (rst_n_q),
      .port_open()
  );

  // VALID PIPELINE AND SAMPLE PARITY
  logic [DEPTH-1:0] valid_q;
  logic             parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      valid_q  <= '0;
      parity_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], up.valid};
      if (up.valid) parity_q <= !parity_q;
    end
  end

  // ACTIVE SETTINGS
  notch_cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n_q) cfg_q <= CFG_RESET;
    else if (up.valid && up.tags.apply) cfg_q <= staged_cfg;
  end

  // STATE
  logic signed [ZW-1:0]  z_re_q, z_im_q;
  logic signed [AW-1:0]  x1_re_q, x1_im_q;
  logic        [PWW-1:0] pw_q;
  logic        [RUNW-1:0] run_q;  // samples in a row over the pulse level
  logic        [ECW-1:0] count_q;
  logic                  engaged_q;
  logic                  frozen_q;
  logic signed [DZW-1:0] dz_re_q [2];  // update of the last sample of each parity
  logic signed [DZW-1:0] dz_im_q [2];
  logic                  kill_last_q;  // the previous sample discarded the updates in flight

  // STAGE 0: TAGS AND COMMAND
  sample_t     x_s0;
  tags_t       tags_s0;
  logic        up_engaged_s0;
  logic        up_reset_s0;
  logic        parity_s0;

  always_ff @(posedge clk) begin
    if (up.valid) begin
      x_s0          <= up.data;
      tags_s0       <= up.tags;
      up_engaged_s0 <= up.engaged;
      up_reset_s0   <= up.reset_down;
      parity_s0     <= parity_q;
    end
  end

  logic enabled_s0;
  logic cmd_here;
  logic reset_s0;
  logic seed_s0;
  logic kill_s0;

  assign enabled_s0 = 3'(STAGE) < cfg_q.stages;
  assign cmd_here   = tags_s0.command && staged_cmd.stage == 2'(STAGE) && enabled_s0;
  assign reset_s0   = up_reset_s0 || !enabled_s0 || (cmd_here && staged_cmd.op == CMD_RESET);
  assign seed_s0    = cmd_here && staged_cmd.op == CMD_SEED;
  assign kill_s0    = reset_s0 || seed_s0 || (cmd_here && staged_cmd.op == CMD_FREEZE);

  always_ff @(posedge clk) begin
    if (!rst_n_q) frozen_q <= 1'b0;
    else if (valid_q[0] && cmd_here && staged_cmd.op == CMD_FREEZE) frozen_q <= 1'b1;
    else if (valid_q[0] && cmd_here && staged_cmd.op == CMD_RELEASE) frozen_q <= 1'b0;
  end

  // SHARED SQUARER
  // It squares the staged seed in the first cycle of a sample and the zero in every other cycle.
  // Samples are at least three cycles apart, so the seed never meets the zero of a sample. Its
  // input is chosen a cycle ahead, into a register.
  logic signed [ZW-1:0]    zop_re_q, zop_im_q;  // zero used by the sample in the filter
  logic signed [ZW-1:0]    zop_re_next, zop_im_next;
  logic signed [ZW-1:0]    sq_in_re_q, sq_in_im_q;
  logic                    sq_in_seed_q;
  logic        [SQW-2:0]   sq_re_q, sq_im_q;
  logic                    sq_seed_q;
  logic        [SQW-1:0]   sq_sum;

  always_ff @(posedge clk) begin
    sq_in_re_q   <= up.valid ? staged_cmd.seed_re : zop_re_next;
    sq_in_im_q   <= up.valid ? staged_cmd.seed_im : zop_im_next;
    sq_in_seed_q <= up.valid;
    sq_re_q      <= (SQW - 1)'(SQPW'(sq_in_re_q) * SQPW'(sq_in_re_q));
    sq_im_q      <= (SQW - 1)'(SQPW'(sq_in_im_q) * SQPW'(sq_in_im_q));
    sq_seed_q    <= sq_in_seed_q;
  end

  assign sq_sum = SQW'(sq_re_q) + SQW'(sq_im_q);

  // STAGE 1: SEED CHECK, POWER INPUT
  logic [XSQW-1:0]       xsq_re_s1, xsq_im_s1;
  sample_t               x_s1;
  tags_t                 tags_s1;
  logic                  enabled_s1, up_engaged_s1, reset_s1, seed_s1, kill_s1, parity_s1;
  logic signed [ZW-1:0]  seed_re_s1, seed_im_s1;
  logic                  seed_taken;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      xsq_re_s1     <= XSQW'(XSQW'(x_s0.re) * XSQW'(x_s0.re));
      xsq_im_s1     <= XSQW'(XSQW'(x_s0.im) * XSQW'(x_s0.im));
      x_s1          <= x_s0;
      tags_s1       <= tags_s0;
      enabled_s1    <= enabled_s0;
      up_engaged_s1 <= up_engaged_s0;
      reset_s1      <= reset_s0;
      seed_s1       <= seed_s0;
      kill_s1       <= kill_s0;
      parity_s1     <= parity_s0;
      seed_re_s1    <= staged_cmd.seed_re;
      seed_im_s1    <= staged_cmd.seed_im;
    end
  end

  assign seed_taken = seed_s1 && sq_sum < ZLIM;

  // The zero operand follows the zero between samples, so that the squarer keeps zero_mag live.
  always_comb begin
    if (valid_q[1] && seed_taken) begin
      zop_re_next = seed_re_s1;
      zop_im_next = seed_im_s1;
    end else if (valid_q[1] && reset_s1) begin
      zop_re_next = '0;
      zop_im_next = '0;
    end else begin
      zop_re_next = z_re_q;
      zop_im_next = z_im_q;
    end
  end

  always_ff @(posedge clk) begin
    zop_re_q <= zop_re_next;
    zop_im_q <= zop_im_next;
  end

  // STAGE 2: FILTER PRODUCT, PULSE TEST
  logic [MW-1:0]         m_s2;
  logic [PWW-1:0]        pw_s2;
  sample_t               x_s2;
  tags_t                 tags_s2;
  logic                  enabled_s2, up_engaged_s2, reset_s2, kill_s2, parity_s2, adapt_s2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      m_s2          <= MW'((XSQW + 1)'(xsq_re_s1) + (XSQW + 1)'(xsq_im_s1) >> 12);
      pw_s2         <= reset_s1 ? '0 : pw_q;
      x_s2          <= x_s1;
      tags_s2       <= tags_s1;
      enabled_s2    <= enabled_s1;
      up_engaged_s2 <= up_engaged_s1;
      reset_s2      <= reset_s1;
      kill_s2       <= kill_s1;
      parity_s2     <= parity_s1;
      adapt_s2      <= enabled_s1 && up_engaged_s1 && !frozen_q;
    end
  end

  logic        [ESTW-1:0] est;
  logic                  over_level;
  logic        [RUNW-1:0] run_from;
  logic                  pulse;
  logic        [4:0]     lead_est;

  assign est    = ESTW'(pw_s2 >> 8);
  assign over_level = est != '0 && (ESTW + 15)'(m_s2) > ((ESTW + 15)'(est) << cfg_q.pulse_shift);
  assign run_from   = reset_s2 ? '0 : run_q;
  assign pulse      = over_level && run_from < RUNW'(PULSE_RUN - 1);

  // A long run over the level stops counting as pulses, so that the estimate follows a step.
  always_ff @(posedge clk) begin
    if (!rst_n_q) run_q <= '0;
    else if (valid_q[2] && !over_level) run_q <= '0;
    else if (valid_q[2] && run_from < RUNW'(PULSE_RUN)) run_q <= run_from + 1'b1;
    else if (valid_q[2]) run_q <= run_from;
  end

  // position of the highest set bit, by halves
  // Bit 0 of a half never changes the position, so each half below the first is taken without it.
  always_comb begin
    logic [15:1] h16;
    logic [7:1]  h8;
    logic [3:1]  h4;
    lead_est[4] = |est[ESTW-1:16];
    h16         = lead_est[4] ? 15'(est[ESTW-1:17]) : est[15:1];
    lead_est[3] = |h16[15:8];
    h8          = lead_est[3] ? h16[15:9] : h16[7:1];
    lead_est[2] = |h8[7:4];
    h4          = lead_est[2] ? h8[7:5] : h8[3:1];
    lead_est[1] = |h4[3:2];
    lead_est[0] = lead_est[1] ? h4[3] : h4[1];
  end

  // The zero multiplies four quarters of x1, and the partial products are summed with the rounding
  // in the next cycle, which keeps the recursion within three cycles. Synthesis builds every adder as
  // a ripple chain, so short products and a carry-save sum are faster than one wide product.
  localparam int unsigned QW = AW / 4;
  localparam int unsigned FPW = ZW + QW + 1;

  function automatic logic signed [FPW-1:0] zero_part(input logic signed [ZW-1:0] z,
                                                      input logic [QW-1:0] x, input logic top);
    return FPW'(z) * FPW'($signed({top && x[QW-1], x}));
  endfunction

  logic signed [FPW-1:0]   fpart_s3 [16];  // rr, ii, ri, ir of each quarter, lowest first
  logic signed [AW-1:0]    x1p_re_s3, x1p_im_s3;
  logic signed [ZW-1:0]    zop_re_s3, zop_im_s3;
  logic signed [PWW:0]     pw_step_s3;
  logic        [PWW-1:0]   pw_s3;
  logic                    pulse_s3;
  logic        [5:0]       grad_shift_s3;
  logic        [3:0]       pole_shift_s3;
  logic        [15:0]      on_thr_s3, off_thr_s3;
  logic        [ECW-1:0]   eng_count_s3, dis_count_s3;
  sample_t                 x_s3;
  tags_t                   tags_s3;
  logic                    enabled_s3, up_engaged_s3, reset_s3, kill_s3, parity_s3, adapt_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int q = 0; q < 4; q++) begin
        fpart_s3[4*q]   <= zero_part(zop_re_q, x1_re_q[QW*q+:QW], q == 3);
        fpart_s3[4*q+1] <= zero_part(zop_im_q, x1_im_q[QW*q+:QW], q == 3);
        fpart_s3[4*q+2] <= zero_part(zop_re_q, x1_im_q[QW*q+:QW], q == 3);
        fpart_s3[4*q+3] <= zero_part(zop_im_q, x1_re_q[QW*q+:QW], q == 3);
      end
      x1p_re_s3     <= x1_re_q;
      x1p_im_s3     <= x1_im_q;
      zop_re_s3     <= zop_re_q;
      zop_im_s3     <= zop_im_q;
      pw_step_s3    <= $signed({1'b0, PWW'(m_s2) << 8}) - $signed({1'b0, pw_s2});
      pw_s3         <= pw_s2;
      pulse_s3      <= pulse;
      grad_shift_s3 <= 6'(cfg_q.step_shift) + 6'(lead_est) - 6'd7;
      pole_shift_s3 <= cfg_q.pole_shift;
      on_thr_s3     <= cfg_q.on_thr;
      off_thr_s3    <= cfg_q.off_thr;
      eng_count_s3  <= cfg_q.eng_count;
      dis_count_s3  <= cfg_q.dis_count;
      x_s3          <= x_s2;
      tags_s3       <= tags_s2;
      enabled_s3    <= enabled_s2;
      up_engaged_s3 <= up_engaged_s2;
      reset_s3      <= reset_s2;
      kill_s3       <= kill_s2;
      parity_s3     <= parity_s2;
      adapt_s3      <= adapt_s2;
    end
  end

  // SECTIONED CARRY-SELECT ADD
  // Synthesis builds every adder as a ripple chain. Each section of ten bits forms its sum for both
  // carries in, and the carries select from the lowest section up, so no chain is longer than a
  // section.
  localparam int unsigned SEC = 10;
  localparam int unsigned SECS = 5;
  typedef logic [SEC*SECS-1:0] add_word_t;

  function automatic add_word_t add_select(input add_word_t a, input add_word_t b,
                                           input logic carry_in);
    add_word_t sum;
    logic      carry;
    carry = carry_in;
    for (int k = 0; k < SECS; k++) begin
      logic [SEC:0] plain, plus_one;
      plain    = (SEC + 1)'(a[k*SEC+:SEC]) + (SEC + 1)'(b[k*SEC+:SEC]);
      plus_one = (SEC + 1)'(((SEC + 2)'({a[k*SEC+:SEC], 1'b1}) + (SEC + 2)'({b[k*SEC+:SEC], 1'b1}))
                            >> 1);
      {carry, sum[k*SEC+:SEC]} = carry ? plus_one : plain;
    end
    return sum;
  endfunction

  // STAGE 3: ROUNDED PRODUCT, ZERO AND POWER UPDATE
  typedef logic [SUMW-1:0] sum_word_t;

  function automatic sum_word_t add_wide(input sum_word_t a, input sum_word_t b);
    return SUMW'(add_select(add_word_t'(a), add_word_t'(b), 1'b0));
  endfunction

  // 9 to 6 to 4 to 3 to 2 words, then the add
  function automatic sum_word_t carry_save_sum(input sum_word_t terms[9]);
    sum_word_t w[15];
    for (int i = 0; i < 9; i++) w[i] = terms[i];
    w[9]  = w[0] ^ w[1] ^ w[2];
    w[10] = ((w[0] & w[1]) | (w[0] & w[2]) | (w[1] & w[2])) << 1;
    w[11] = w[3] ^ w[4] ^ w[5];
    w[12] = ((w[3] & w[4]) | (w[3] & w[5]) | (w[4] & w[5])) << 1;
    w[13] = w[6] ^ w[7] ^ w[8];
    w[14] = ((w[6] & w[7]) | (w[6] & w[8]) | (w[7] & w[8])) << 1;
    w[0]  = w[9] ^ w[10] ^ w[11];
    w[1]  = ((w[9] & w[10]) | (w[9] & w[11]) | (w[10] & w[11])) << 1;
    w[2]  = w[12] ^ w[13] ^ w[14];
    w[3]  = ((w[12] & w[13]) | (w[12] & w[14]) | (w[13] & w[14])) << 1;
    w[4]  = w[0] ^ w[1] ^ w[2];
    w[5]  = ((w[0] & w[1]) | (w[0] & w[2]) | (w[1] & w[2])) << 1;
    w[6]  = w[4] ^ w[5] ^ w[3];
    w[7]  = ((w[4] & w[5]) | (w[4] & w[3]) | (w[5] & w[3])) << 1;
    return add_wide(w[6], w[7]);
  endfunction

  sum_word_t              sum_re, sum_im;
  logic                   over;
  logic        [15:0]     zz;
  logic signed [DZW-1:0]  dz_re, dz_im;

  // Nine words a part in carry-save form, then one carry-select add. A subtracted product enters
  // inverted, and its one goes into the rounding constant.
  always_comb begin
    sum_word_t terms_re[9], terms_im[9];
    for (int q = 0; q < 4; q++) begin
      terms_re[2*q]   = SUMW'(fpart_s3[4*q]) << (QW * q);
      terms_re[2*q+1] = ~(SUMW'(fpart_s3[4*q+1]) << (QW * q));
      terms_im[2*q]   = SUMW'(fpart_s3[4*q+2]) << (QW * q);
      terms_im[2*q+1] = SUMW'(fpart_s3[4*q+3]) << (QW * q);
    end
    terms_re[8] = HALF_P + SUMW'(4);
    terms_im[8] = HALF_P;
    sum_re      = carry_save_sum(terms_re);
    sum_im      = carry_save_sum(terms_im);
  end
  assign over   = sq_sum >= ZLIM;
  assign zz     = (sq_sum >> 20) > SQW'(16'hFFFF) ? 16'hFFFF : 16'(sq_sum >> 20);
  assign dz_re  = (kill_s3 || kill_last_q) ? '0 : dz_re_q[parity_s3];
  assign dz_im  = (kill_s3 || kill_last_q) ? '0 : dz_im_q[parity_s3];

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      z_re_q      <= '0;
      z_im_q      <= '0;
      pw_q        <= '0;
      kill_last_q <= 1'b0;
    end else if (valid_q[3]) begin
      kill_last_q <= kill_s3;
      if (!enabled_s3) begin
        z_re_q <= zop_re_s3;
        z_im_q <= zop_im_s3;
      end else if (over) begin
        z_re_q <= zop_re_s3 - (zop_re_s3 >>> 14);
        z_im_q <= zop_im_s3 - (zop_im_s3 >>> 14);
      end else begin
        z_re_q <= zop_re_s3 + ZW'(dz_re);
        z_im_q <= zop_im_s3 + ZW'(dz_im);
      end
      if (enabled_s3 && !pulse_s3) pw_q <= PWW'($signed({1'b0, pw_s3}) + (pw_step_s3 >>> 8));
      else pw_q <= pw_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) zero_mag <= '0;
    else if (!sq_seed_q) zero_mag <= zz;
  end

  logic signed [PW_W-1:0] p_re_s4, p_im_s4, pp_re_s4, pp_im_s4;
  logic                   on_s4, off_s4, pulse_s4, adapt_s4;
  logic        [5:0]      grad_shift_s4;
  sample_t                x_s4;
  tags_t                  tags_s4;
  logic                   enabled_s4, up_engaged_s4, reset_s4, parity_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      p_re_s4       <= PW_W'($signed(sum_re) >>> ZF);
      p_im_s4       <= PW_W'($signed(sum_im) >>> ZF);
      pp_re_s4      <= PW_W'($signed(sum_re) >>> (ZF + 32'(pole_shift_s3)));
      pp_im_s4      <= PW_W'($signed(sum_im) >>> (ZF + 32'(pole_shift_s3)));
      on_s4         <= zz >= on_thr_s3;
      off_s4        <= zz < off_thr_s3;
      pulse_s4      <= pulse_s3;
      adapt_s4      <= adapt_s3 && !pulse_s3;
      grad_shift_s4 <= grad_shift_s3;
      x_s4          <= x_s3;
      tags_s4       <= tags_s3;
      enabled_s4    <= enabled_s3;
      up_engaged_s4 <= up_engaged_s3;
      reset_s4      <= reset_s3;
      parity_s4     <= parity_s3;
    end
  end

  // STAGE 4: FILTER STATE, OUTPUT, ENGAGEMENT
  // y is formed from x and the rounded product alongside x1, because x1 - p equals x - (p >> r)
  // unless x1 saturates, and then y follows from the bound that x1 took. Every sum is a carry-select
  // add and every clamp a test of the upper bits, to keep ripple chains short.
  localparam int unsigned YW = AW + 6;
  typedef logic [YW-1:0] out_word_t;

  function automatic out_word_t add_narrow(input out_word_t a, input out_word_t b);
    return YW'(add_select(add_word_t'(a), add_word_t'(b), 1'b0));
  endfunction

  function automatic out_word_t sub_narrow(input out_word_t a, input out_word_t b);
    return YW'(add_select(add_word_t'(a), add_word_t'(out_word_t'(~b)), 1'b1));
  endfunction

  // {clamped, y}
  function automatic logic [XW:0] clamp_y(input out_word_t v);
    if (&v[YW-1:XW-1] || ~|v[YW-1:XW-1]) return {1'b0, v[XW-1:0]};
    return {1'b1, v[YW-1], {(XW - 1){!v[YW-1]}}};
  endfunction

  logic [AW-1:0]  x1_re, x1_im;
  logic [XW-1:0]  y_re, y_im;
  logic           sat_x1_re, sat_x1_im, sat_y_re, sat_y_im, saturated;

  always_comb begin
    out_word_t x_re, x_im, p_re, p_im, pp_re, pp_im;
    out_word_t full_re, full_im;
    logic [XW:0] open_re, open_im, high_re, high_im, low_re, low_im;

    x_re    = YW'(x_s4.re);
    x_im    = YW'(x_s4.im);
    p_re    = YW'(p_re_s4);
    p_im    = YW'(p_im_s4);
    pp_re   = YW'(pp_re_s4);
    pp_im   = YW'(pp_im_s4);

    // x + p - pp as x + p + ~pp + 1, with the one in the free carry bit
    full_re = add_narrow(x_re ^ p_re ^ ~pp_re,
                         {((x_re & p_re) | (x_re & ~pp_re) | (p_re & ~pp_re)) << 1} | YW'(1));
    full_im = add_narrow(x_im ^ p_im ^ ~pp_im,
                         {((x_im & p_im) | (x_im & ~pp_im) | (p_im & ~pp_im)) << 1} | YW'(1));
    sat_x1_re = !(&full_re[YW-1:AW-1] || ~|full_re[YW-1:AW-1]);
    sat_x1_im = !(&full_im[YW-1:AW-1] || ~|full_im[YW-1:AW-1]);
    x1_re   = sat_x1_re ? {full_re[YW-1], {(AW - 1){!full_re[YW-1]}}} : full_re[AW-1:0];
    x1_im   = sat_x1_im ? {full_im[YW-1], {(AW - 1){!full_im[YW-1]}}} : full_im[AW-1:0];

    open_re = clamp_y(sub_narrow(x_re, pp_re));
    open_im = clamp_y(sub_narrow(x_im, pp_im));
    high_re = clamp_y(sub_narrow(YW'(X1_MAX), p_re));
    high_im = clamp_y(sub_narrow(YW'(X1_MAX), p_im));
    low_re  = clamp_y(sub_narrow(YW'(X1_MIN), p_re));
    low_im  = clamp_y(sub_narrow(YW'(X1_MIN), p_im));

    {sat_y_re, y_re} = !sat_x1_re ? open_re : full_re[YW-1] ? low_re : high_re;
    {sat_y_im, y_im} = !sat_x1_im ? open_im : full_im[YW-1] ? low_im : high_im;
    saturated = sat_x1_re || sat_x1_im || sat_y_re || sat_y_im;
  end

  logic           engaged_from, engaged_next;
  logic [ECW-1:0] count_from, count_step, count_next;

  always_comb begin
    engaged_from = reset_s4 ? 1'b0 : engaged_q;
    count_from   = reset_s4 ? '0 : count_q;
    count_step   = (engaged_from ? off_s4 : on_s4) ? count_from + 1'b1 : '0;
    engaged_next = engaged_from;
    count_next   = count_from;
    if (enabled_s4 && up_engaged_s4 && !pulse_s4) begin
      if (count_step >= (engaged_from ? dis_count_s3 : eng_count_s3)) begin
        engaged_next = !engaged_from;
        count_next   = '0;
      end else begin
        count_next = count_step;
      end
    end
    if (!up_engaged_s4) begin
      engaged_next = 1'b0;
      count_next   = '0;
    end
  end

  // A reset sample clears the filter state at stage 1, before its product, and wins over the
  // state of the sample before it, which no later sample reads. This keeps the reset off the
  // multiplier inputs.
  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      x1_re_q <= '0;
      x1_im_q <= '0;
    end else if (valid_q[1] && reset_s1) begin
      x1_re_q <= '0;
      x1_im_q <= '0;
    end else if (valid_q[4]) begin
      x1_re_q <= enabled_s4 ? x1_re : '0;
      x1_im_q <= enabled_s4 ? x1_im : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      engaged_q <= 1'b0;
      count_q   <= '0;
    end else if (valid_q[4]) begin
      engaged_q <= engaged_next;
      count_q   <= count_next;
    end
  end

  // OUTPUT AND EVENTS
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      down.data.re    <= engaged_next ? y_re : x_s4.re;
      down.data.im    <= engaged_next ? y_im : x_s4.im;
      down.tags       <= tags_s4;
      down.engaged    <= engaged_next;
      down.reset_down <= reset_s4 || (engaged_q && !engaged_next);
    end
  end

  assign down.valid = valid_q[LAT_NOTCH-1];

  // The window count follows the saturation event a cycle later, off the clamp path.
  logic [STATW-1:0] sat_count_q;
  logic             win_end_q;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      engage_event    <= 1'b0;
      disengage_event <= 1'b0;
      sat_event       <= 1'b0;
      win_end_q       <= 1'b0;
      sat_count_q     <= '0;
      sat_hold        <= '0;
    end else begin
      engage_event    <= valid_q[4] && engaged_next && (!engaged_q || reset_s4);
      disengage_event <= valid_q[4] && engaged_q && (reset_s4 || !engaged_next);
      sat_event       <= valid_q[4] && saturated;
      win_end_q       <= valid_q[4] && tags_s4.win_end;
      if (win_end_q) begin
        sat_hold    <= sat_count_q + STATW'(sat_event);
        sat_count_q <= '0;
      end else begin
        sat_count_q <= sat_count_q + STATW'(sat_event);
      end
    end
  end

  // STAGES 5 TO 8: GRADIENT
  logic signed [XW-1:0]  y_re_s5, y_im_s5;
  logic                  adapt_s5, parity_s5;
  logic        [5:0]     grad_shift_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      y_re_s5       <= y_re;
      y_im_s5       <= y_im;
      adapt_s5      <= adapt_s4;
      parity_s5     <= parity_s4;
      grad_shift_s5 <= grad_shift_s4;
    end
  end

  // Each product is formed from two halves of x1p, the halves are summed a cycle later and joined in
  // the cycle after, because a full 16 x 28 multiply does not fit one cycle at the slow corner. The
  // update is written nine edges after its sample, in time for the zero of the sample after next.
  localparam int unsigned HALF = AW / 2;
  localparam int unsigned HPW = XW + HALF + 1;

  logic signed [HPW-1:0] gpart_s6 [8];  // rr, ii, ir, ri products of the low then the high halves
  logic                  adapt_s6, parity_s6;
  logic        [5:0]     grad_shift_s6;

  function automatic logic signed [HPW-1:0] low_part(input logic signed [XW-1:0] y,
                                                     input logic [HALF-1:0] x);
    return HPW'(y) * HPW'($signed({1'b0, x}));
  endfunction

  function automatic logic signed [HPW-1:0] high_part(input logic signed [XW-1:0] y,
                                                      input logic signed [AW-HALF-1:0] x);
    return HPW'(y) * HPW'(x);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      gpart_s6[0]   <= low_part(y_re_s5, x1p_re_s3[HALF-1:0]);
      gpart_s6[1]   <= low_part(y_im_s5, x1p_im_s3[HALF-1:0]);
      gpart_s6[2]   <= low_part(y_im_s5, x1p_re_s3[HALF-1:0]);
      gpart_s6[3]   <= low_part(y_re_s5, x1p_im_s3[HALF-1:0]);
      gpart_s6[4]   <= high_part(y_re_s5, x1p_re_s3[AW-1:HALF]);
      gpart_s6[5]   <= high_part(y_im_s5, x1p_im_s3[AW-1:HALF]);
      gpart_s6[6]   <= high_part(y_im_s5, x1p_re_s3[AW-1:HALF]);
      gpart_s6[7]   <= high_part(y_re_s5, x1p_im_s3[AW-1:HALF]);
      adapt_s6      <= adapt_s5;
      parity_s6     <= parity_s5;
      grad_shift_s6 <= grad_shift_s5;
    end
  end

  logic signed [GSW-1:0] high_re_s7, high_im_s7, low_re_s7, low_im_s7;
  logic                  adapt_s7, parity_s7;
  logic        [5:0]     grad_shift_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      high_re_s7    <= GSW'(gpart_s6[4]) + GSW'(gpart_s6[5]);
      high_im_s7    <= GSW'(gpart_s6[6]) - GSW'(gpart_s6[7]);
      low_re_s7     <= GSW'(gpart_s6[0]) + GSW'(gpart_s6[1]);
      low_im_s7     <= GSW'(gpart_s6[2]) - GSW'(gpart_s6[3]);
      adapt_s7      <= adapt_s6;
      parity_s7     <= parity_s6;
      grad_shift_s7 <= grad_shift_s6;
    end
  end

  logic signed [GSW-1:0] grad_re_s8, grad_im_s8;
  logic                  adapt_s8, parity_s8;
  logic        [5:0]     grad_shift_s8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      grad_re_s8    <= (high_re_s7 <<< HALF) + low_re_s7;
      grad_im_s8    <= (high_im_s7 <<< HALF) + low_im_s7;
      adapt_s8      <= adapt_s7;
      parity_s8     <= parity_s7;
      grad_shift_s8 <= grad_shift_s7;
    end
  end

  // rnd(g, k) equals ((g >> (k - 1)) + 1) >> 1, so the shift comes first and the rounding add is
  // only as wide as the clamp needs.
  function automatic logic signed [DZW-1:0] grad_step(input logic signed [GSW-1:0] g,
                                                     input logic [5:0] shift);
    logic signed [GSW-1:0] v;
    logic signed [7:0]     w;
    v = g >>> shift;
    if (v > GSW'(63)) w = 8'sd63;
    else if (v < -GSW'(64)) w = -8'sd64;
    else w = 8'(v);
    w = (w + 8'sd1) >>> 1;
    if (w > 8'sd16) return DZW'(16);
    if (w < -8'sd16) return -DZW'(16);
    return DZW'(w);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      dz_re_q[0] <= '0;
      dz_im_q[0] <= '0;
      dz_re_q[1] <= '0;
      dz_im_q[1] <= '0;
    end else if (valid_q[8]) begin
      dz_re_q[parity_s8] <= adapt_s8 ? grad_step(grad_re_s8, grad_shift_s8) : '0;
      dz_im_q[parity_s8] <= adapt_s8 ? grad_step(grad_im_s8, grad_shift_s8) : '0;
    end
  end

  // LIVE STATE
  assign engaged = engaged_q;
  assign frozen  = frozen_q;
  assign zero_re = z_re_q;
  assign zero_im = z_im_q;

endmodule
