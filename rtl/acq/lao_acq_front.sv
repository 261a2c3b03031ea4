// Capture path: sideband mixer, halfband decimation, 2-bit requantization and snapshot writes.
module lao_acq_front
  import lao_pkg::*;
  import lao_acq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   arm,            // capture from the next sample
    input  logic                   abort,
    input  logic [     CARR_W-1:0] mix_word,
    input  logic [            1:0] stages,
    input  logic [           16:0] chip_limit,     // T x L
    input  logic                   smp_take,
    input  smp_t                   smp,
    input  logic [     TIME_W-1:0] smp_time,
    input  logic                   chip_step,      // real-time NCO carries after this sample
    output logic                   capture_start,
    output logic [     TIME_W-1:0] capture_time,
    output logic                   done,
    output logic [     NDEC_W-1:0] num_samples,
    output logic                   snap_we,
    output logic [SNAP_ADDR_W-1:0] snap_addr,
    output logic [          255:0] snap_wdata
);

  typedef enum logic [1:0] {
    CAP_IDLE,
    CAP_ARMED,
    CAP_RUN,
    CAP_FLUSH
  } cap_state_e;

  cap_state_e              state;
  logic       [      16:0] chips;
  logic       [       3:0] flush_count;
  logic       [CARR_W-1:0] theta;
  logic                    take;
  logic                    first;

  assign first = (state == CAP_ARMED) && smp_take;
  assign take  = smp_take && ((state == CAP_ARMED) || ((state == CAP_RUN) && (chips < chip_limit)));

  // CAPTURE CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state         <= CAP_IDLE;
      chips         <= '0;
      flush_count   <= '0;
      capture_start <= 1'b0;
      done          <= 1'b0;
    end else begin
      capture_start <= first;
      done          <= 1'b0;
      case (state)
        CAP_IDLE: begin
          if (arm) state <= CAP_ARMED;
        end
        CAP_ARMED: begin
          if (smp_take) begin
            state <= CAP_RUN;
            chips <= 17'(chip_step);
          end
        end
        CAP_RUN: begin
          if (smp_take) begin
            if (take) begin
              chips <= chips + 17'(chip_step);
            end else begin
              state       <= CAP_FLUSH;
              flush_count <= '0;
            end
          end
        end
        default: begin
          flush_count <= flush_count + 1'b1;
          if (flush_count == 4'd8) begin
            state <= CAP_IDLE;
            done  <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (first) capture_time <= smp_time;
  end

  // The mixer phase is loaded on the first sample, so it needs no reset.
  always_ff @(posedge clk) begin
    if (first) theta <= mix_word;
    else if (take) theta <= theta + mix_word;
  end

  // MIXER
  logic        [CIDX_W-1:0] mix_index;
  logic signed [       2:0] cos_value;
  logic signed [       2:0] sin_value;
  logic                     mix_valid;
  logic signed [ MIX_W-1:0] mix_i;
  logic signed [ MIX_W-1:0] mix_q;

  assign mix_index = first ? '0 : theta[CARR_W-1-:CIDX_W];
  assign cos_value = wipe_cos(mix_index);
  assign sin_value = wipe_sin(mix_index);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mix_valid <= 1'b0;
    end else begin
      mix_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      mix_i <= MIX_W'(smp.i * cos_value) + MIX_W'(smp.q * sin_value);
      mix_q <= MIX_W'(smp.q * cos_value) - MIX_W'(smp.i * sin_value);
    end
  end

  // HALFBAND STAGES
  logic                    hb1_valid;
  logic signed [MIX_W-1:0] hb1_i;
  logic signed [MIX_W-1:0] hb1_q;
  logic                    hb2_valid;
  logic signed [MIX_W-1:0] hb2_i;
  logic signed [MIX_W-1:0] hb2_q;

  lao_acq_hb #(
      .IN_W (MIX_W),
      .OUT_W(MIX_W)
  ) u_hb1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (first || abort),
      .in_valid (mix_valid),
      .in_i     (mix_i),
      .in_q     (mix_q),
      .out_valid(hb1_valid),
      .out_i    (hb1_i),
      .out_q    (hb1_q)
  );

  lao_acq_hb #(
      .IN_W (MIX_W),
      .OUT_W(MIX_W)
  ) u_hb2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (first || abort),
      .in_valid (hb1_valid),
      .in_i     (hb1_i),
      .in_q     (hb1_q),
      .out_valid(hb2_valid),
      .out_i    (hb2_i),
      .out_q    (hb2_q)
  );

  // REQUANTIZATION
  logic                    dec_valid;
  logic signed [MIX_W-1:0] dec_i;
  logic signed [MIX_W-1:0] dec_q;
  logic        [      3:0] nibble;

  always_comb begin
    case (stages)
      2'd0: begin
        dec_valid = mix_valid;
        dec_i     = mix_i;
        dec_q     = mix_q;
      end
      2'd1: begin
        dec_valid = hb1_valid;
        dec_i     = hb1_i;
        dec_q     = hb1_q;
      end
      default: begin
        dec_valid = hb2_valid;
        dec_i     = hb2_i;
        dec_q     = hb2_q;
      end
    endcase
  end

  function automatic logic [1:0] requant(input logic signed [MIX_W-1:0] value);
    logic magnitude;
    magnitude = (value >= MIX_W'(REQUANT_LEVEL)) || (value <= -MIX_W'(REQUANT_LEVEL));
    return {magnitude, value[MIX_W-1]};
  endfunction

  assign nibble = {requant(dec_q), requant(dec_i)};

  // SNAPSHOT PACKING
  // A word is written in the cycle after its last lane, and a partial word when the capture ends.
  logic [5:0] lane;
  logic       word_full;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || first) begin
      lane        <= '0;
      word_full   <= 1'b0;
      num_samples <= '0;
      snap_addr   <= '0;
    end else begin
      word_full <= 1'b0;
      if (dec_valid) begin
        lane        <= lane + 1'b1;
        word_full   <= (lane == 6'd63);
        num_samples <= num_samples + 1'b1;
      end
      if (snap_we) snap_addr <= snap_addr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_valid) snap_wdata[4*lane+:4] <= nibble;
  end

  assign snap_we = word_full || ((state == CAP_FLUSH) && (flush_count == 4'd8) && (lane != '0));

endmodule
