// Sequenced loop datapath that turns the dump at the queue head into its update, reports and symbols.
module lao_trk_core
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
  parameter  int unsigned NUM_CHANNELS = MAX_CHANNELS,
  parameter  bit          DATA_TAPS_EN = 1'b1,
  localparam int unsigned ADDR_W       = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
  input logic clk,
  input logic rst_n,

  // QUEUE HEAD
  input  logic  head_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  dump_t head,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic  head_pop,

  // SETTINGS AND STATE
  output logic       [CHAN_W-1:0] cfg_chan,
  input  loop_cfg_t               cfg_data,
  output logic                    state_re,
  output logic       [ADDR_W-1:0] state_raddr,
  input  trk_state_t              state_rdata,
  output logic                    state_we,
  output logic       [ADDR_W-1:0] state_waddr,
  output trk_state_t              state_wdata,

  // SECONDARY CODE READ
  output logic               sec_req_valid,
  output logic [ CHAN_W-1:0] sec_req_chan,
  output logic [        1:0] sec_req_code,
  input  logic               sec_rsp_valid,
  input  logic [SEC_MAX-1:0] sec_rsp_data,

  // RESULTS
  output logic    upd_valid,
  output upd_t    upd,
  output logic    rpt_valid,
  output report_t rpt,
  output logic    sym_valid,
  output symbol_t sym
);

  typedef enum logic [4:0] {
    S_IDLE   = 5'd0,
    S_READ   = 5'd1,
    S_LOAD   = 5'd2,
    S_ACCUM  = 5'd3,
    S_CORDIC = 5'd4,
    S_PREP   = 5'd5,
    S_SUM    = 5'd6,
    S_NORM   = 5'd7,
    S_RATIO  = 5'd8,
    S_DIV1   = 5'd9,
    S_MUL1   = 5'd10,
    S_DIV2   = 5'd11,
    S_MUL2   = 5'd12,
    S_FILT1  = 5'd13,
    S_FILT2  = 5'd14,
    S_FILT3  = 5'd15,
    S_FILT4  = 5'd16,
    S_FILT5  = 5'd17,
    S_FILT6  = 5'd18,
    S_MUL3   = 5'd19,
    S_FILT7  = 5'd20,
    S_FILT8  = 5'd21,
    S_LOG    = 5'd22,
    S_MUL4   = 5'd23,
    S_SIDE   = 5'd24,
    S_MUL5   = 5'd25,
    S_SLEW   = 5'd26,
    S_SYNC   = 5'd27,
    S_WRITE  = 5'd28,
    S_REPORT = 5'd29
  } seq_state_e;

  // report slots, in the order they leave
  localparam int unsigned R_SYNC = 0;
  localparam int unsigned R_SIDE = 1;
  localparam int unsigned R_LOCK = 2;
  localparam int unsigned R_CN0 = 3;

  localparam int unsigned NUM_CORDIC_OPS = 7;
  localparam int unsigned NUM_DIV1_OPS = 5;
  localparam int unsigned NUM_MUL1_OPS = 6;
  localparam int unsigned NUM_MUL2_OPS = 2;
  localparam int unsigned NUM_MUL4_OPS = 2;

  seq_state_e state;
  logic [3:0] issue_idx;
  logic [3:0] issue_count;
  logic issuing;
  logic [2:0] mul_group;
  logic units_idle;

  // WORKING REGISTERS
  // N_INT and the reserved loop words are not used by the loops, nor the dump saturation flag.
  /* verilator lint_off UNUSEDSIGNAL */
  loop_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t coef;
  trk_state_t st;
  sum_t [NUM_PILOT_TAPS-1:0] taps_in;
  logic [ECNT_W-1:0] n_in;
  logic pilot;
  logic joint;
  logic mode_b;
  logic prompt_full;  // full-band prompt, else the sideband of the mode
  logic [1:0] pilot_code;
  logic sync_needed;
  logic [SEC_MAX-1:0] ls_mask;

  logic signed [ANG_W-1:0] phi;
  logic [MAG_W-1:0] mag[NUM_CORDIC_OPS];
  logic signed [ANG_W-1:0] err_phase;
  logic signed [ANG_W-1:0] err_freq;
  logic [OFF_W-1:0] half_main;
  logic signed [DIVY_W-1:0] num_main;
  logic [DIVX_W-1:0] den_main;
  logic signed [DIVY_W-1:0] num_side;
  logic [DIVX_W-1:0] den_side;

  logic signed [ANG_W+1:0] d_main;  // 2^-16 chip
  logic signed [ANG_W+1:0] d_side;
  logic signed [PROD_W-1:0] prod[12];

  logic signed [LSUM_W-1:0] sp_next_q;
  logic signed [FILT_W-1:0] w3_new;
  logic signed [FILT_W-1:0] w2_new;
  logic signed [FILT_W-1:0] v2_new;
  logic signed [CARR_W-1:0] carr_new;
  logic [RATE_W-1:0] rate_new;
  logic signed [CARR_W-1:0] carr_delta;
  logic [7:0] filt_step;  // one per filter step
  logic [3:0] disc_step;

  logic signed [LSUM_W-1:0] side_mean;
  logic side_full;
  logic signed [19:0] cn0_x;
  logic [16:0] side_mult;
  logic side_fire;
  logic side_none;  // no joint pilot update in the window
  logic signed [SRUN_W-1:0] side_run;
  logic [SRUN_W-1:0] side_run_abs;
  logic [SRUN_W-1:0] side_limit;
  logic side_run_done;
  logic side_main;
  logic cn0_strong;

  logic sync_start;
  logic sync_done;
  logic sync_found;
  logic [SEC_W-1:0] sync_delta;
  logic [NUM_CODES-1:0][SEC_W-1:0] sync_adj;
  logic sync_busy;

  logic [3:0] rpt_pend;
  logic [3:0][2:0] rpt_kind;  // sync and side-peak slots
  logic [3:0][31:0] rpt_value;
  logic [3:0][2:0] report_kind;
  logic [3:0][31:0] report_value;
  logic [1:0] sym_pend;
  sym_state_t [1:0] sym_out;
  logic rpt_next_valid;
  report_t rpt_next;
  logic sym_next_valid;
  symbol_t sym_next;

  // STEP RESULTS
  logic [3:0] rpt_set;
  logic win_close_now;
  logic [1:0] sym_pend_next;
  trk_state_t st_loaded;
  trk_state_t st_accum;
  sum_t [NUM_PILOT_TAPS-1:0] taps_next;
  logic held_next;
  logic [ECNT_W-1:0] n_next;
  logic signed [ANG_W-1:0] phase_diff;
  logic [8:0] win_size;
  logic signed [LSUM_W-1:0] sp_next;
  logic [WCNT_W-1:0] sp_cnt_next;
  logic [PROD_W-1:0] mult_round;
  trk_state_t st_lock;
  logic log_done;
  logic lock_rpt_set;
  logic [2:0] lock_rpt_kind;
  logic [31:0] lock_rpt_value;
  logic cn0_rpt_set;
  logic [3:0] prompt_tap;  // position in the pilot tap list
  sum_t prompt_held;  // prompt tap of the mode, taken from the settled taps
  logic plock;
  logic flock;
  logic clock;
  logic locked;
  logic missed;
  logic [2:0] cn0_rpt_kind;
  logic [31:0] cn0_rpt_value;

  lao_trk_sync u_sync (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (sync_start),
    .chan         (head.chan),
    .code         (pilot_code),
    .sec_len      (cfg.sec_len),
    .hist         (st.hist),
    .threshold    (coef.sync_th),
    .done         (sync_done),
    .found        (sync_found),
    .delta        (sync_delta),
    .adj          (sync_adj),
    .sec_req_valid(sec_req_valid),
    .sec_req_chan (sec_req_chan),
    .sec_req_code (sec_req_code),
    .sec_rsp_valid(sec_rsp_valid),
    .sec_rsp_data (sec_rsp_data)
  );

  lao_trk_lock u_lock (
    .clk           (clk),
    .prompt_step   (state == S_PREP),
    .term_step     (state == S_NORM),
    .window_step   (state == S_FILT8),
    .log_step      (state == S_LOG),
    .cn0_step      (state == S_SIDE),
    .report_step   (state == S_SLEW),
    .win_close     (win_close_now),
    .log_done      (log_done),
    .coef          (coef),
    .st            (st),
    .pilot         (pilot),
    .prompt        (prompt_held),
    .mag_prompt    (mag[0]),
    .err_freq      (err_freq),
    .d_main        (d_main),
    .n_in          (n_in),
    .code_rate     (head.code_rate),
    .cn0_prod      (prod[9]),
    .side_fire     (side_fire),
    .side_main     (side_none || side_main),
    .cn0_strong    (cn0_strong),
    .st_lock       (st_lock),
    .plock         (plock),
    .flock         (flock),
    .clock         (clock),
    .locked        (locked),
    .missed        (missed),
    .cn0_x         (cn0_x),
    .lock_rpt_set  (lock_rpt_set),
    .lock_rpt_kind (lock_rpt_kind),
    .lock_rpt_value(lock_rpt_value),
    .cn0_rpt_set   (cn0_rpt_set),
    .cn0_rpt_kind  (cn0_rpt_kind),
    .cn0_rpt_value (cn0_rpt_value)
  );

  // DECODE
  always_comb begin
    joint       = (cfg.mode != MODE_E5A) && (cfg.mode != MODE_E5B);
    mode_b      = cfg.mode == MODE_E5B;
    pilot_code  = mode_b ? 2'(CODE_BQ) : 2'(CODE_AQ);
    prompt_full = pilot && joint;
    prompt_tap  = prompt_full ? 4'd1 : (mode_b ? 4'd7 : 4'd4);
    sync_needed = cfg.sync_en && !cfg.sec_valid && !st.synced && !pilot;
    for (int s = 0; s < SEC_MAX; s++) begin
      ls_mask[s] = SECLEN_W'(s) < cfg.sec_len[pilot_code];
    end
  end

  // The taps are loaded in S_ACCUM and the mode in S_LOAD, and the prompt step comes after the
  // CORDIC issues, so the prompt tap is picked a cycle ahead to keep the tap select off that step.
  always_ff @(posedge clk) prompt_held <= taps_in[prompt_tap];

  // ISSUE CONTROL
  always_comb begin
    case (state)
      S_CORDIC: issue_count = 4'(NUM_CORDIC_OPS);
      S_DIV1:   issue_count = 4'(NUM_DIV1_OPS);
      S_MUL1:   issue_count = 4'(NUM_MUL1_OPS);
      S_DIV2:   issue_count = 4'd1;
      S_MUL2:   issue_count = 4'(NUM_MUL2_OPS);
      S_MUL3:   issue_count = 4'd1;
      S_MUL4:   issue_count = 4'(NUM_MUL4_OPS);
      S_MUL5:   issue_count = 4'd1;
      default:  issue_count = 4'd0;
    endcase
    issuing = issue_idx < issue_count;
  end

  lao_trk_ops u_ops (
    .clk(clk),
    .rst_n(rst_n),
    .cordic_go(issuing && (state == S_CORDIC)),
    .div_go(issuing && ((state == S_DIV1) || (state == S_DIV2))),
    .div_second(state == S_DIV2),
    .mul_go     (issuing && ((state == S_MUL1) || (state == S_MUL2) || (state == S_MUL3) ||
                             (state == S_MUL4) || (state == S_MUL5))),
    .mul_group(mul_group),
    .op_idx(issue_idx),
    .idle(units_idle),
    .taps_in(taps_in),
    .prompt_full(prompt_full),
    .mode_b(mode_b),
    .err_phase(err_phase),
    .err_freq(err_freq),
    .n_in(n_in),
    .num_main(num_main),
    .den_main(den_main),
    .num_side(num_side),
    .den_side(den_side),
    .ratio(cfg.ratio),
    .half_main(half_main),
    .off_sb(cfg.off_sb),
    .d_main(d_main),
    .coef(coef),
    .carr_delta(carr_delta),
    .cn0_x(cn0_x),
    .side_mean(side_mean),
    .side_mult(side_mult),
    .phi(phi),
    .mag(mag),
    .prod(prod)
  );

  always_comb begin
    case (state)
      S_MUL2:  mul_group = 3'd1;
      S_MUL3:  mul_group = 3'd2;
      S_MUL4:  mul_group = 3'd3;
      S_MUL5:  mul_group = 3'd4;
      default: mul_group = 3'd0;
    endcase
  end

  assign cfg_chan = head.chan;
  assign state_raddr = ADDR_W'(head.chan);
  assign state_waddr = ADDR_W'(head.chan);
  assign state_wdata = st;
  assign head_pop = (state == S_REPORT) && (rpt_pend == '0) && (sym_pend == '0);
  assign sync_start  = (state == S_SYNC) && !sync_busy &&
                       sync_needed && ((st.hist_valid | ~ls_mask) == '1);

  // STATE RAM ENABLES
  // The read and write enables come from their own flops, set on entry to S_READ and S_WRITE,
  // because they drive every macro of the state RAM and must stay out of the sequencer's decode.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_re <= 1'b0;
      state_we <= 1'b0;
    end else begin
      state_re <= (state == S_IDLE) && head_valid;
      state_we <= ((state == S_ACCUM) && held_next) ||
                  ((state == S_SYNC) && !sync_start && (!sync_busy || sync_done));
    end
  end

  // SEQUENCER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= S_IDLE;
      issue_idx <= '0;
      sync_busy <= 1'b0;
      upd_valid <= 1'b0;
      rpt_pend  <= '0;
      sym_pend  <= '0;
    end else begin
      upd_valid <= 1'b0;
      if (issuing) begin
        issue_idx <= issue_idx + 1'b1;
      end
      case (state)
        S_IDLE: begin
          if (head_valid) begin
            state <= S_READ;
          end
        end
        S_READ:  state <= S_LOAD;
        S_LOAD:  state <= S_ACCUM;
        S_ACCUM: state <= held_next ? S_WRITE : S_CORDIC;
        S_PREP:  state <= S_SUM;
        S_SUM:   state <= S_NORM;
        S_NORM:  state <= S_RATIO;
        S_RATIO: state <= S_DIV1;
        S_FILT1: state <= S_FILT2;
        S_FILT2: state <= S_FILT3;
        S_FILT3: state <= S_FILT4;
        S_FILT4: state <= S_FILT5;
        S_FILT5: state <= S_FILT6;
        S_FILT6: state <= S_MUL3;
        S_FILT7: state <= S_FILT8;
        S_FILT8: state <= win_close_now ? S_LOG : S_SYNC;
        S_LOG: begin
          if (log_done) begin
            state <= S_MUL4;
          end
        end
        S_SIDE:  state <= S_MUL5;
        S_SLEW:  state <= S_SYNC;
        S_SYNC: begin
          if (sync_start) begin
            sync_busy <= 1'b1;
          end else if (!sync_busy || sync_done) begin
            sync_busy <= 1'b0;
            state     <= S_WRITE;
          end
        end
        S_WRITE: begin
          upd_valid <= 1'b1;
          state     <= S_REPORT;
        end
        S_REPORT: begin
          if (rpt_pend == '0 && sym_pend == '0) begin
            state <= S_IDLE;
          end
        end
        default: begin
          if (!issuing && units_idle) begin
            issue_idx <= '0;
            case (state)
              S_CORDIC: state <= S_PREP;
              S_DIV1:   state <= S_MUL1;
              S_MUL1:   state <= S_DIV2;
              S_DIV2:   state <= S_MUL2;
              S_MUL2:   state <= S_FILT1;
              S_MUL3:   state <= S_FILT7;
              S_MUL4:   state <= S_SIDE;
              default:  state <= S_SLEW;
            endcase
          end
        end
      endcase

      // report and symbol slots
      if (state == S_LOAD) begin
        rpt_pend <= '0;
        sym_pend <= '0;
      end else if (state == S_ACCUM) begin
        sym_pend <= sym_pend_next;
      end else if (state == S_REPORT) begin
        for (int r = 3; r >= 0; r--) begin
          if (rpt_pend[r] && (rpt_pend & ((4'd1 << r) - 4'd1)) == '0) begin
            rpt_pend[r] <= 1'b0;
          end
        end
        if (sym_pend[0]) begin
          sym_pend[0] <= 1'b0;
        end else begin
          sym_pend[1] <= 1'b0;
        end
      end else begin
        rpt_pend <= rpt_pend | rpt_set;
      end
    end
  end

  // DISCRIMINATOR INPUTS
  lao_trk_disc u_disc (
    .clk      (clk),
    .step     (disc_step),
    .mag      (mag),
    .pilot    (pilot),
    .joint    (joint),
    .mode_b   (mode_b),
    .off_fb   (cfg.off_fb),
    .off_sb   (cfg.off_sb),
    .half_main(half_main),
    .num_main (num_main),
    .den_main (den_main),
    .num_side (num_side),
    .den_side (den_side)
  );

  assign disc_step = {state == S_RATIO, state == S_NORM, state == S_SUM, state == S_PREP};

  // LOOP FILTERS
  lao_trk_filt u_filt (
    .clk       (clk),
    .step      (filt_step),
    .st        (st),
    .prod      (prod),
    .w3_new    (w3_new),
    .w2_new    (w2_new),
    .v2_new    (v2_new),
    .carr_new  (carr_new),
    .carr_delta(carr_delta),
    .rate_new  (rate_new)
  );

  always_comb begin
    filt_step = '0;
    case (state)
      S_FILT1: filt_step[0] = 1'b1;
      S_FILT2: filt_step[1] = 1'b1;
      S_FILT3: filt_step[2] = 1'b1;
      S_FILT4: filt_step[3] = 1'b1;
      S_FILT5: filt_step[4] = 1'b1;
      S_FILT6: filt_step[5] = 1'b1;
      S_FILT7: filt_step[6] = 1'b1;
      S_FILT8: filt_step[7] = 1'b1;
      default: ;
    endcase
  end

  // LOAD AND ACCUMULATION
  lao_trk_load #(
    .DATA_TAPS_EN(DATA_TAPS_EN)
  ) u_load (
    .head         (head),
    .state_rdata  (state_rdata),
    .st           (st),
    .data_en      (cfg.data_en),
    .n_ext        (cfg.n_ext),
    .pilot        (pilot),
    .st_loaded    (st_loaded),
    .st_accum     (st_accum),
    .taps_next    (taps_next),
    .n_next       (n_next),
    .held_next    (held_next),
    .sym_pend_next(sym_pend_next)
  );

  always_comb begin
    phase_diff = phi - st.phi_prev;
  end

  // WINDOW ARITHMETIC
  always_comb begin
    d_main = (ANG_W + 2)'(prod[0] >>> 8);
    d_side = (ANG_W + 2)'(prod[1] >>> 8);

    win_size = 9'd1 << coef.wl;
    sp_next = st.sp_sum;
    sp_cnt_next = st.sp_cnt;
    if (pilot && joint) begin
      sp_next     = st.sp_sum + LSUM_W'(d_side) - LSUM_W'(d_main);
      sp_cnt_next = st.sp_cnt + 1'b1;
    end
    win_close_now = (st.win_cnt + 1'b1) == WCNT_W'(win_size);
    mult_round = (PROD_W'(prod[10]) + (PROD_W'(1) << 26)) >> 27;
  end

  // MAIN-PEAK CONFIRMATION
  // A strong window confirms the main peak on its own. A weaker one adds to a run of full joint
  // pilot windows, and the run confirms when its mean stays below 3/16 of SPTH.
  always_comb begin
    side_run_done = side_full && !side_fire && !cn0_strong && (st.sp_wins == '1);
    if (side_fire) begin
      side_main = 1'b0;
    end else if (!side_full) begin
      side_main = st.sp_main;
    end else if (cn0_strong) begin
      side_main = 1'b1;
    end else if (side_run_done) begin
      side_main = side_run_abs < side_limit;
    end else begin
      side_main = st.sp_main;
    end
  end

  // DATAPATH STEPS
  always_ff @(posedge clk) begin
    case (state)
      S_LOAD: begin
        cfg   <= cfg_data;
        coef  <= unpack_coef(cfg_data.word);
        st    <= st_loaded;
        pilot <= head.sec_wipe;
      end

      S_ACCUM: begin
        st             <= st_accum;
        sym_out        <= st.sym;
        taps_in        <= taps_next;
        n_in           <= n_next;
        upd.chan       <= head.chan;
        upd.gen        <= head.gen;
        upd.carr_freq  <= st.last_carr;
        upd.code_rate  <= st.last_rate;
        upd.slew       <= '0;
        upd.half_cycle <= 1'b0;
        upd.sync       <= 1'b0;
        upd.sec_adj    <= '0;
      end

      S_PREP: begin
        err_phase <= pilot ? phi : fold(phi);
        err_freq  <= st.prev_valid ? fold(phase_diff) : '0;
        if (sync_needed && st.prev_valid) begin
          st.hist[head.sec_idx[pilot_code]]       <= folds(phase_diff);
          st.hist_valid[head.sec_idx[pilot_code]] <= 1'b1;
        end
      end

      S_FILT1: sp_next_q <= sp_next;

      S_FILT8: begin
        st            <= st_lock;
        st.w3         <= w3_new;
        st.w2         <= w2_new;
        st.v2         <= v2_new;
        st.last_carr  <= carr_new;
        st.phi_prev   <= phi;
        st.prev_valid <= 1'b1;
        side_mean     <= sp_next_q >>> coef.wl;
        side_full     <= sp_cnt_next == WCNT_W'(win_size);
        side_none     <= sp_cnt_next == '0;
        if (win_close_now) begin
          st.win_cnt <= '0;
          st.sp_cnt  <= '0;
          st.sp_sum  <= '0;
        end else begin
          st.win_cnt <= st.win_cnt + 1'b1;
          st.sp_cnt  <= sp_cnt_next;
          st.sp_sum  <= sp_next_q;
        end
      end

      S_SIDE: begin
        side_mult  <= (mult_round == '0) ? 17'd1 : 17'(mult_round);
        side_fire  <= side_full &&
                     (((side_mean < 0) ? -side_mean : side_mean) >= LSUM_W'(coef.spth));
        side_run   <= st.sp_run + SRUN_W'(sp_next_q);
        side_limit <= (SRUN_W'(coef.spth) + (SRUN_W'(coef.spth) << 1)) << (coef.wl + 4'(SRUN_LOG - 4));
      end

      S_MUL5: side_run_abs <= (side_run < 0) ? -side_run : side_run;

      S_SLEW: begin
        st.plock  <= plock;
        st.flock  <= flock;
        st.clock  <= clock;
        st.locked <= locked;
        st.missed <= missed;
        st.sp_main <= side_main;
        if (side_full && !side_fire && !cn0_strong && !side_run_done) begin
          st.sp_run  <= side_run;
          st.sp_wins <= st.sp_wins + 1'b1;
        end else begin
          st.sp_run  <= '0;
          st.sp_wins <= '0;
        end
        if (side_fire) begin
          upd.half_cycle <= side_mult[0];
          upd.slew          <= (prod[11] > (PROD_W'(1) << 24)) ?
                               ((side_mean < 0) ? -(SLEW_W'(1) << 24) : (SLEW_W'(1) << 24)) :
                               ((side_mean < 0) ? -SLEW_W'(prod[11]) : SLEW_W'(prod[11]));
          rpt_kind[R_SIDE] <= RPT_SIDE;
          rpt_value[R_SIDE] <= (side_mean < 0) ? -32'(side_mult) : 32'(side_mult);
        end
      end

      S_SYNC: begin
        upd.carr_freq <= carr_new;
        upd.code_rate <= rate_new;
        st.last_rate  <= rate_new;
        if (sync_busy && sync_done) begin
          if (sync_found) begin
            st.synced         <= 1'b1;
            upd.sync          <= 1'b1;
            upd.sec_adj       <= sync_adj;
            rpt_kind[R_SYNC]  <= RPT_SYNC;
            rpt_value[R_SYNC] <= {25'd0, sync_delta};
          end
        end
      end

      default: ;
    endcase
  end

  // REPORT SLOTS
  always_comb begin
    report_kind          = rpt_kind;
    report_value         = rpt_value;
    report_kind[R_LOCK]  = lock_rpt_kind;
    report_value[R_LOCK] = lock_rpt_value;
    report_kind[R_CN0]   = cn0_rpt_kind;
    report_value[R_CN0]  = cn0_rpt_value;
  end

  always_comb begin

    rpt_set         = '0;
    rpt_set[R_LOCK] = lock_rpt_set;
    rpt_set[R_CN0]  = cn0_rpt_set;
    rpt_set[R_SIDE] = (state == S_SLEW) && side_fire;
    rpt_set[R_SYNC] = (state == S_SYNC) && sync_busy && sync_done && sync_found;
  end

  // OUTPUTS
  always_comb begin
    rpt_next_valid = 1'b0;
    rpt_next       = '0;
    if (state == S_REPORT) begin
      for (int r = 3; r >= 0; r--) begin
        if (rpt_pend[r]) begin
          rpt_next_valid = 1'b1;
          rpt_next.kind  = report_kind[r];
          rpt_next.value = report_value[r];
        end
      end
    end
    rpt_next.chan    = head.chan;
    rpt_next.gen     = head.gen;
    rpt_next.time_at = head.time_at;

    sym_next_valid   = (state == S_REPORT) && (sym_pend != '0);
    sym_next.chan    = head.chan;
    sym_next.gen     = head.gen;
    sym_next.code    = !sym_pend[0];
    sym_next.time_at = sym_pend[0] ? sym_out[0].time_at : sym_out[1].time_at;
    sym_next.sum_i   = sym_pend[0] ? sym_out[0].total.i : sym_out[1].total.i;
    sym_next.sum_q   = sym_pend[0] ? sym_out[0].total.q : sym_out[1].total.q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rpt_valid <= 1'b0;
      sym_valid <= 1'b0;
    end else begin
      rpt_valid <= rpt_next_valid;
      sym_valid <= sym_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    rpt <= rpt_next;
    sym <= sym_next;
  end

endmodule
