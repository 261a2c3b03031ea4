// Search sequencer: range checks, code load, captures, passes, peak decision and handoff phase.
module lao_acq_search
  import lao_pkg::*;
  import lao_acq_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 24
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  acq_req_t               req,
    input  logic                   abort,
    input  slot_t                  slot,
    output logic                   code_req_valid,
    input  logic                   code_req_ready,
    output logic     [ CHAN_W-1:0] code_req_chan,
    output logic     [        1:0] code_req_code,
    output logic                   code_req_sec,
    output logic     [        7:0] code_req_word,
    input  logic                   code_rsp_valid,
    input  logic     [       63:0] code_rsp_data,
    output logic                   active,
    output logic                   result_valid,
    output acq_res_t               result,
    output logic                   aborted,
    output logic                   capture_start,
    output logic     [ TIME_W-1:0] capture_time,
    output logic     [MAX_READS:0] reads_outstanding
);

  localparam int unsigned A_W = 35;
  localparam int unsigned B_W = 29;
  localparam int unsigned P_W = A_W + B_W;
  localparam int unsigned PH_W = 48;  // chips x 2^32, signed, during a correction
  localparam int unsigned LEAD_SPLIT = 36;  // handoff time add, low part

  typedef enum logic [4:0] {
    S_IDLE,
    S_MUL_WAIT,
    S_CHECK_RATE,
    S_CHECK_SPAN,
    S_CHECK_OFFSET,
    S_CHECK_SNAP,
    S_CHECK_EVAL,
    S_CHECK_SETTLE,
    S_CHECK_DECIDE,
    S_LOAD,
    S_ARM,
    S_CAPTURE,
    S_BIN,
    S_BIN_PHASE,
    S_BLOCK,
    S_PASS,
    S_PASS_WAIT,
    S_DECIDE,
    S_HANDOFF_WAIT,
    S_HANDOFF_RATE,
    S_HANDOFF_FREQ,
    S_HANDOFF_DELAY,
    S_HANDOFF_BIN,
    S_HANDOFF_PHASE,
    S_PH_ADD,
    S_PH_CARRY,
    S_PH_WRAP,
    S_RESULT,
    S_ABORT
  } state_e;

  state_e          state;
  state_e          after_mul;
  state_e          after_phase;
  acq_req_t        r;

  // REQUEST FIELDS
  logic     [ 2:0] num_blocks;
  logic     [ 6:0] num_bins;
  logic     [ 3:0] num_steps;
  logic     [ 5:0] half_bins;
  logic            upper_sideband;
  logic     [16:0] chip_limit;

  assign num_blocks     = 3'(r.blocks_m1) + 3'd1;
  assign num_bins       = 7'(r.bins_m1) + 7'd1;
  assign num_steps      = 4'(r.nnc_m1) + 4'd1;
  assign half_bins      = 6'(num_bins >> 1);
  assign upper_sideband = r.sideband;

  always_comb begin
    case (r.tcoh_m1)
      2'd0: chip_limit = 17'(r.code_len);
      2'd1: chip_limit = 17'(r.code_len) << 1;
      2'd2: chip_limit = (17'(r.code_len) << 1) + 17'(r.code_len);
      default: chip_limit = 17'(r.code_len) << 2;
    endcase
  end

  // SAMPLE TAP AND REAL-TIME CODE NCO
  logic              smp_take;
  smp_t              smp;
  logic [TIME_W-1:0] smp_time;
  logic              rt_armed;
  logic              rt_advance;
  logic              chip_step;
  logic [CHIP_W-1:0] rt_chip;
  logic [FRAC_W-1:0] rt_frac;
  logic [ SEC_W-1:0] rt_sec;

  lao_acq_rtnco u_rtnco (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot),
      .idle      (state == S_IDLE),
      .start     (start),
      .start_chip(req.start_chip),
      .start_sec (req.sec_valid ? req.sec_phase : '0),
      .code_rate (r.code_rate),
      .code_len  (r.code_len),
      .sec_len   (r.sec_len),
      .rt_armed  (rt_armed),
      .smp_take  (smp_take),
      .smp       (smp),
      .smp_time  (smp_time),
      .rt_advance(rt_advance),
      .chip_step (chip_step),
      .rt_chip   (rt_chip),
      .rt_frac   (rt_frac),
      .rt_sec    (rt_sec)
  );

  // MULTIPLIER
  logic                  mul_go;
  logic signed [A_W-1:0] mul_a;
  logic signed [B_W-1:0] mul_b;
  logic                  mul_done;
  logic signed [P_W-1:0] product;

  lao_acq_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul (
      .clk      (clk),
      .clear    (!rst_n || (state == S_ABORT)),
      .in_valid (mul_go),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_done),
      .product  (product)
  );

  // DERIVED VALUES
  logic signed [CARR_W-1:0] rate_step;
  logic        [  RATE_W:0] rate_span;  // A
  logic signed [RATE_W-1:0] bin_rate;  // dR of the current bin
  logic        [CARR_W-1:0] bin_freq;  // d of the current bin
  logic signed [RATE_W-1:0] first_rate;
  logic        [CARR_W-1:0] first_freq;
  logic        [      51:0] snap_capacity;
  logic        [RATE_W-1:0] rate_b;
  logic        [RATE_W-1:0] rate_dec;
  logic signed [RATE_W-1:0] rate_half;
  logic        [CARR_W-1:0] sideband_shift;
  logic        [CARR_W-1:0] bin_word;
  logic        [CARR_W-1:0] mix_word;
  logic        [RATE_W-1:0] mix_offset;

  // These follow their sources by one or two cycles. Every use comes at least one multiply after
  // a source changes, so the registers have settled by then.
  assign sideband_shift = upper_sideband ? bin_freq + rate_half : bin_freq - rate_half;

  always_ff @(posedge clk) begin
    mix_offset <= r.code_rate + (r.code_rate >> 1);
    mix_word   <= upper_sideband ? r.carr_freq + mix_offset : r.carr_freq - mix_offset;
    rate_b     <= r.code_rate + bin_rate;
    rate_dec   <= (r.code_rate + bin_rate) << r.stages;
    rate_half  <= bin_rate + (bin_rate >>> 1);
    bin_word   <= sideband_shift << r.stages;
  end

  // RANGE CHECKS
  logic range_error;

  lao_acq_check #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_check (
      .clk          (clk),
      .r            (r),
      .rate_span    (rate_span),
      .chip_limit   (chip_limit),
      .snap_capacity(snap_capacity),
      .range_error  (range_error)
  );

  // SEARCH POSITION
  logic [          2:0] step;
  logic [    BIN_W-1:0] bin;
  logic [          1:0] block;
  logic [   NDEC_W-1:0] num_samples;
  logic [  SHIFT_W-1:0] sum_shift;
  logic [   TIME_W-1:0] first_time;
  logic [ELAPSED_W-1:0] elapsed;
  logic [   CHIP_W-1:0] capture_chip;
  logic [   FRAC_W-1:0] capture_frac;
  logic [    SEC_W-1:0] capture_sec;
  logic                 last_step;

  assign last_step = (4'(step) + 4'd1 == num_steps);

  // PHASE CORRECTION
  // One signed correction is added to the phase and followed by a single wrap at L.
  logic signed [  PH_W-1:0] correction;
  logic        [  FRAC_W:0] frac_sum;
  logic                     ph_carry;
  logic signed [CHIP_W+1:0] ph_chip;
  logic        [FRAC_W-1:0] ph_frac;
  logic        [ SEC_W-1:0] ph_sec;
  logic        [CHIP_W-1:0] bin_chip;
  logic        [FRAC_W-1:0] bin_frac;
  logic        [ SEC_W-1:0] bin_sec;

  // The fraction is added first and the chip with the carry in the next cycle.
  assign frac_sum = {1'b0, ph_frac} + {1'b0, correction[FRAC_W-1:0]};

  function automatic logic [SEC_W-1:0] sec_step(input logic [SEC_W-1:0] sec, input logic up,
                                                input logic [SECLEN_W-1:0] len, input logic valid);
    if (!valid) return '0;
    if (up) return (SECLEN_W'(sec) + 1'b1 == len) ? '0 : sec + 1'b1;
    return (sec == '0) ? SEC_W'(len - 1'b1) : sec - 1'b1;
  endfunction

  // CODE LOAD
  logic [8:0] load_total;
  logic [8:0] load_primary;
  logic [8:0] load_issued;
  logic [8:0] load_answered;
  logic       code_we;
  logic       sec_we;

  assign load_primary = 9'((r.code_len - 1'b1) >> 6) + 9'd1;
  assign load_total = load_primary + (r.sec_valid ? 9'((r.sec_len - 1'b1) >> 6) + 9'd1 : 9'd0);
  assign reads_outstanding = (MAX_READS + 1)'(load_issued - load_answered);
  assign code_we = code_rsp_valid && (state != S_ABORT) && (load_answered < load_primary);
  assign sec_we = code_rsp_valid && (state != S_ABORT) && (load_answered >= load_primary);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      load_issued   <= '0;
      load_answered <= '0;
    end else begin
      if (code_req_valid && code_req_ready) load_issued <= load_issued + 1'b1;
      if (code_rsp_valid) load_answered <= load_answered + 1'b1;
    end
  end

  // The request port is registered. A held request stays until it is taken, and the next one is
  // formed from the counts as they will be after this cycle.
  logic [8:0] issued_next;
  logic [8:0] answered_next;
  logic       request_next;

  assign issued_next = load_issued + 9'(code_req_valid && code_req_ready);
  assign answered_next = load_answered + 9'(code_rsp_valid);
  assign request_next  = (state == S_LOAD) && !abort && (issued_next < load_total) &&
                         (issued_next - answered_next < 9'(MAX_READS));

  always_ff @(posedge clk) begin
    if (!rst_n || start || abort) begin
      code_req_valid <= 1'b0;
    end else if (!code_req_valid || code_req_ready) begin
      code_req_valid <= request_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!code_req_valid || code_req_ready) begin
      code_req_sec <= issued_next >= load_primary;
      code_req_word <= (issued_next >= load_primary) ? 8'(issued_next - load_primary) :
                                                       issued_next[7:0];
    end
    code_req_chan <= r.chan;
    code_req_code <= upper_sideband ? 2'(CODE_BQ) : 2'(CODE_AQ);
  end

  // DATAPATH
  logic               front_arm;
  logic               front_done;
  logic [ NDEC_W-1:0] front_samples;
  logic               pass_start;
  logic               replay_done;
  logic               grid_busy;
  logic               cell_valid;
  logic [ CELL_W-1:0] peak;
  logic [DELAY_W-1:0] peak_delay;
  logic [  BIN_W-1:0] peak_bin;
  logic [ CELL_W-1:0] second;

  lao_acq_pipe u_pipe (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort || (state == S_IDLE)),
      .code_len     (r.code_len),
      .sec_len      (r.sec_len),
      .sec_valid    (r.sec_valid),
      .stages       (r.stages),
      .code_we      (code_we),
      .code_addr    (load_answered[7:0]),
      .sec_we       (sec_we),
      .sec_half     (load_answered != load_primary),
      .code_wdata   (code_rsp_data),
      .front_arm    (front_arm),
      .mix_word     (mix_word),
      .chip_limit   (chip_limit),
      .smp_take     (smp_take),
      .smp          (smp),
      .smp_time     (smp_time),
      .chip_step    (chip_step),
      .capture_start(capture_start),
      .capture_time (capture_time),
      .front_done   (front_done),
      .front_samples(front_samples),
      .pass_start   (pass_start),
      .start_chip   (ph_chip[CHIP_W-1:0]),
      .start_frac   (ph_frac),
      .start_sec    (ph_sec),
      .rate_dec     (rate_dec),
      .bin_word     (bin_word),
      .num_samples  (num_samples),
      .bin          (bin),
      .block        (block),
      .first_step   (step == '0),
      .final_step   (last_step),
      .shift        (sum_shift),
      .replay_done  (replay_done),
      .grid_busy    (grid_busy),
      .cell_valid   (cell_valid),
      .peak         (peak),
      .peak_delay   (peak_delay),
      .peak_bin     (peak_bin),
      .second       (second)
  );

  function automatic logic [SHIFT_W-1:0] bit_length(input logic [NDEC_W-1:0] value);
    logic [SHIFT_W-1:0] length;
    length = '0;
    for (int k = 0; k < NDEC_W; k++) begin
      if (value[k]) length = SHIFT_W'(k + 1);
    end
    return length;
  endfunction

  // SEQUENCER
  logic        [       3:0] wait_count;
  logic                     detected;
  logic        [TIME_W-1:0] handoff_time;
  logic        [RATE_W-1:0] peak_rate;
  logic        [CARR_W-1:0] peak_freq;
  logic signed [       6:0] peak_offset;
  logic signed [  PH_W-1:0] handoff_delay;
  logic                     capture_armed;
  logic        [       2:0] handoff_term;
  logic                     lead_carry;

  assign peak_offset = $signed({1'b0, peak_bin}) - $signed({1'b0, half_bins});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      active        <= 1'b0;
      after_mul     <= S_IDLE;
      after_phase   <= S_IDLE;
      mul_go        <= 1'b0;
      front_arm     <= 1'b0;
      pass_start    <= 1'b0;
      result_valid  <= 1'b0;
      aborted       <= 1'b0;
      rt_armed      <= 1'b0;
      capture_armed <= 1'b0;
    end else begin
      mul_go       <= 1'b0;
      front_arm    <= 1'b0;
      pass_start   <= 1'b0;
      result_valid <= 1'b0;
      aborted      <= 1'b0;
      if (rt_advance) rt_armed <= 1'b0;

      if (abort && (state != S_IDLE)) begin
        state         <= S_ABORT;
        rt_armed      <= 1'b0;
        capture_armed <= 1'b0;
      end else begin
        case (state)
          S_IDLE: begin
            wait_count <= '0;
            if (start) begin
              state  <= S_CHECK_RATE;
              active <= 1'b1;
            end
          end

          S_MUL_WAIT: begin
            if (mul_done) state <= after_mul;
          end

          // range checks
          S_CHECK_RATE: begin
            mul_a     <= A_W'($signed(r.bin_step));
            mul_b     <= B_W'(RATE_PER_CARRIER);
            mul_go    <= 1'b1;
            after_mul <= S_CHECK_SPAN;
            state     <= S_MUL_WAIT;
          end
          S_CHECK_SPAN: begin
            rate_step <= product[24+:CARR_W];
            mul_a     <= A_W'($signed(product[24+:CARR_W]));
            mul_b     <= B_W'(half_bins);
            mul_go    <= 1'b1;
            after_mul <= S_CHECK_OFFSET;
            state     <= S_MUL_WAIT;
          end
          S_CHECK_OFFSET: begin
            first_rate <= -product[RATE_W-1:0];
            rate_span  <= (RATE_W + 1)'(product[P_W-1] ? -product : product);
            mul_a      <= A_W'($signed(r.bin_step));
            mul_b      <= B_W'(half_bins);
            mul_go     <= 1'b1;
            after_mul  <= S_CHECK_SNAP;
            state      <= S_MUL_WAIT;
          end
          S_CHECK_SNAP: begin
            first_freq <= -product[CARR_W-1:0];
            mul_a      <= A_W'({2'b0, r.code_rate} << r.stages);
            mul_b      <= B_W'(SNAP_LIMIT);
            mul_go     <= 1'b1;
            after_mul  <= S_CHECK_EVAL;
            state      <= S_MUL_WAIT;
          end
          S_CHECK_EVAL: begin
            snap_capacity <= product[51:0];
            state         <= S_CHECK_SETTLE;
          end
          S_CHECK_SETTLE: begin
            state <= S_CHECK_DECIDE;
          end
          S_CHECK_DECIDE: begin
            state <= range_error ? S_RESULT : S_LOAD;
            step  <= '0;
          end

          S_LOAD: begin
            if ((load_answered == load_total) && (load_issued == load_total)) state <= S_ARM;
          end

          // capture
          S_ARM: begin
            front_arm <= 1'b1;
            state     <= S_CAPTURE;
          end
          S_CAPTURE: begin
            // The capture and the real-time NCO see the same first sample.
            if (front_arm) begin
              capture_armed <= 1'b1;
              rt_armed      <= (step == '0);
            end
            if (capture_armed && smp_take) begin
              capture_armed <= 1'b0;
              capture_chip  <= rt_chip;
              capture_frac  <= rt_frac;
              capture_sec   <= rt_sec;
              if (step == '0) first_time <= smp_time;
              elapsed <= (step == '0) ? '0 : ELAPSED_W'(smp_time - first_time);
            end
            if (front_done) begin
              num_samples <= front_samples;
              sum_shift   <= bit_length(front_samples);
              bin         <= '0;
              bin_rate    <= first_rate;
              bin_freq    <= first_freq;
              state       <= S_BIN;
            end
          end

          // passes
          S_BIN: begin
            mul_a     <= A_W'(bin_rate);
            mul_b     <= B_W'({1'b0, elapsed});
            mul_go    <= 1'b1;
            after_mul <= S_BIN_PHASE;
            state     <= S_MUL_WAIT;
          end
          S_BIN_PHASE: begin
            ph_chip     <= (CHIP_W + 2)'(capture_chip);
            ph_frac     <= capture_frac;
            ph_sec      <= capture_sec;
            correction  <= product[PH_W-1:0];
            block       <= '0;
            after_phase <= S_BLOCK;
            state       <= S_PH_ADD;
          end
          S_BLOCK: begin
            if (block == '0) begin
              bin_chip <= ph_chip[CHIP_W-1:0];
              bin_frac <= ph_frac;
              bin_sec  <= ph_sec;
              state    <= S_PASS;
            end else begin
              ph_chip <= (CHIP_W + 2)'(bin_chip);
              ph_frac <= bin_frac;
              ph_sec <= bin_sec;
              correction  <= (block == 2'd2) ? PH_W'(rate_dec) << 9 :
                             (block == 2'd3) ? (PH_W'(rate_dec) << 9) + (PH_W'(rate_dec) << 8) :
                             PH_W'(rate_dec) << 8;
              after_phase <= S_PASS;
              state <= S_PH_ADD;
            end
          end
          S_PASS: begin
            pass_start <= 1'b1;
            state      <= S_PASS_WAIT;
          end
          S_PASS_WAIT: begin
            if (replay_done) wait_count <= 4'd1;
            if ((wait_count != '0) && !grid_busy && !cell_valid) begin
              wait_count <= '0;
              if (3'(block) + 3'd1 < num_blocks) begin
                block <= block + 1'b1;
                state <= S_BLOCK;
              end else if (7'(bin) + 7'd1 < num_bins) begin
                bin      <= bin + 1'b1;
                bin_rate <= bin_rate + rate_step;
                bin_freq <= bin_freq + r.bin_step;
                state    <= S_BIN;
              end else if (!last_step) begin
                step  <= step + 1'b1;
                state <= S_ARM;
              end else begin
                wait_count <= 4'd1;
                state      <= S_DECIDE;
              end
            end
          end

          // decision
          S_DECIDE: begin
            wait_count <= wait_count + 1'b1;
            if (wait_count == 4'd4) detected <= {4'b0, peak, 4'b0} >= (24'(r.ratio) * 24'(second));
            if (wait_count == 4'd5) state <= detected ? S_HANDOFF_WAIT : S_RESULT;
          end

          // handoff
          S_HANDOFF_WAIT: begin
            if (smp_take) begin
              ph_chip <= (CHIP_W + 2)'(rt_chip);
              ph_frac <= rt_frac;
              ph_sec <= '0;
              state <= S_HANDOFF_RATE;

              // The 64-bit add of the lead is split over two cycles to keep it off the critical
              // path. The upper part takes its carry in the next state, and until then only the
              // low ELAPSED_W bits of the handoff time are read.
              {lead_carry, handoff_time[LEAD_SPLIT-1:0]} <=
                  {1'b0, smp_time[LEAD_SPLIT-1:0]} + (LEAD_SPLIT + 1)'(HANDOFF_LEAD);
              handoff_time[TIME_W-1:LEAD_SPLIT] <= smp_time[TIME_W-1:LEAD_SPLIT];
            end
          end
          S_HANDOFF_RATE: begin
            elapsed <= ELAPSED_W'(handoff_time - first_time);
            mul_a <= A_W'(rate_step);
            mul_b <= B_W'(peak_offset);
            mul_go <= 1'b1;
            after_mul <= S_HANDOFF_FREQ;
            state <= S_MUL_WAIT;
            handoff_time[TIME_W-1:LEAD_SPLIT] <= handoff_time[TIME_W-1:LEAD_SPLIT] +
                                                 (TIME_W - LEAD_SPLIT)'(lead_carry);
          end
          S_HANDOFF_FREQ: begin
            bin_rate  <= product[RATE_W-1:0];
            mul_a     <= A_W'($signed(r.bin_step));
            mul_b     <= B_W'(peak_offset);
            mul_go    <= 1'b1;
            after_mul <= S_HANDOFF_DELAY;
            state     <= S_MUL_WAIT;
          end
          S_HANDOFF_DELAY: begin
            peak_freq <= r.carr_freq + product[CARR_W-1:0];
            peak_rate <= rate_b;
            mul_a     <= A_W'({1'b0, rate_dec});
            mul_b     <= B_W'(peak_delay);
            mul_go    <= 1'b1;
            after_mul <= S_HANDOFF_BIN;
            state     <= S_MUL_WAIT;
          end
          S_HANDOFF_BIN: begin
            handoff_delay <= product[PH_W-1:0];
            mul_a         <= A_W'(bin_rate);
            mul_b         <= B_W'({1'b0, elapsed});
            mul_go        <= 1'b1;
            handoff_term  <= '0;
            after_mul     <= S_HANDOFF_PHASE;
            state         <= S_MUL_WAIT;
          end
          S_HANDOFF_PHASE: begin
            // lead, delay, group delay and bin terms in turn
            handoff_term <= handoff_term + 1'b1;
            after_phase  <= S_HANDOFF_PHASE;
            state        <= S_PH_ADD;
            case (handoff_term)
              3'd0: correction <= PH_W'({r.code_rate, 8'd0});
              3'd1: correction <= handoff_delay;
              3'd2:
              correction <= (r.stages == 2'd1) ? PH_W'(rate_b) << 1 :
                            (r.stages == 2'd2) ? (PH_W'(rate_b) << 2) + (PH_W'(rate_b) << 1) : '0;
              3'd3: correction <= product[PH_W-1:0];
              default: state <= S_RESULT;
            endcase
          end

          S_PH_ADD: begin
            ph_frac  <= frac_sum[FRAC_W-1:0];
            ph_carry <= frac_sum[FRAC_W];
            state    <= S_PH_CARRY;
          end
          S_PH_CARRY: begin
            ph_chip <= $signed(
                {2'b0, ph_chip[CHIP_W-1:0]}
            ) + correction[PH_W-1:FRAC_W] + (CHIP_W + 2)'(ph_carry);
            state <= S_PH_WRAP;
          end
          S_PH_WRAP: begin
            if (ph_chip >= $signed({1'b0, r.code_len})) begin
              ph_chip <= ph_chip - $signed({1'b0, r.code_len});
              ph_sec  <= sec_step(ph_sec, 1'b1, r.sec_len, r.sec_valid);
            end else if (ph_chip < 0) begin
              ph_chip <= ph_chip + $signed({1'b0, r.code_len});
              ph_sec  <= sec_step(ph_sec, 1'b0, r.sec_len, r.sec_valid);
            end
            state <= after_phase;
          end

          S_RESULT: begin
            result_valid <= 1'b1;
            state        <= S_IDLE;
            active       <= 1'b0;
          end

          // The multiplier is cleared in this state, which lasts at least one cycle and issues
          // nothing. A product still in flight, issued as late as the abort cycle, would otherwise
          // land in the first multiply wait of the next search.
          S_ABORT: begin
            if (reads_outstanding == '0) begin
              aborted <= 1'b1;
              state   <= S_IDLE;
              active  <= 1'b0;
            end
          end

          default: begin
            state  <= S_IDLE;
            active <= 1'b0;
          end
        endcase
      end
    end
  end

  // RESULT
  always_comb begin
    result           = '0;
    result.chan      = r.chan;
    result.tag       = r.tag;
    result.range_err = range_error;
    if (!range_error) begin
      result.detected   = detected;
      result.peak       = peak;
      result.second     = second;
      result.peak_delay = peak_delay;
      result.peak_bin   = peak_bin;
      if (detected) begin
        result.code_chip = ph_chip[CHIP_W-1:0];
        result.code_frac = ph_frac;
        result.carr_freq = peak_freq;
        result.code_rate = peak_rate;
        result.time_at   = handoff_time;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) r <= req;
  end

endmodule
