// Snapshot replay through the bin wipeoff into 256 correlators fed by a code delay line.
module lao_acq_replay
  import lao_pkg::*;
  import lao_acq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          abort,
    input  logic                          start,
    input  logic        [     CHIP_W-1:0] start_chip,
    input  logic        [     FRAC_W-1:0] start_frac,
    input  logic        [      SEC_W-1:0] start_sec,
    input  logic        [     RATE_W-1:0] rate,         // chips per decimated sample
    input  logic        [     CARR_W-1:0] bin_word,
    input  logic        [     NDEC_W-1:0] num_samples,
    input  logic        [      LEN_W-1:0] code_len,
    input  logic        [   SECLEN_W-1:0] sec_len,
    input  logic                          sec_valid,
    input  logic                          code_we,
    input  logic        [            7:0] code_addr,
    input  logic        [           63:0] code_wdata,
    input  logic                          sec_we,
    input  logic                          sec_half,
    input  logic        [           63:0] sec_wdata,
    output logic                          snap_re,
    output logic        [SNAP_ADDR_W-1:0] snap_raddr,
    input  logic        [          255:0] snap_rdata,
    output logic                          drain_valid,
    output logic signed [      SUM_W-1:0] drain_i,
    output logic signed [      SUM_W-1:0] drain_q,
    output logic                          done
);

  localparam int unsigned STEP_W = NDEC_W + 1;
  localparam int unsigned GROUP_SIZE = NUM_CORR / CORR_GROUPS;
  localparam int unsigned LINE_LAST = NUM_CORR - 1;

  // PASS TIMELINE
  // Cycle 0 steps the code NCO for replica chip 0. Sample m is read in cycle m + 253 and reaches
  // the correlators five cycles later, when the delay line holds chips m to m + 255.
  logic              active;
  logic [STEP_W-1:0] cycle;
  logic [STEP_W-1:0] code_end;  // last code step
  logic [STEP_W-1:0] issue_end;  // cycle after the last sample read
  logic [STEP_W-1:0] drain_begin;
  logic [STEP_W-1:0] drain_end;
  logic [STEP_W-1:0] pass_end;
  logic              code_step;
  logic              issue;
  logic              drain_request;
  logic [NDEC_W-1:0] sample;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      active <= 1'b0;
      cycle  <= '0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        active <= 1'b1;
        cycle  <= '0;
      end else if (active) begin
        cycle <= cycle + 1'b1;
        if (cycle == pass_end) begin
          active <= 1'b0;
          done   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      code_end    <= STEP_W'(num_samples) + STEP_W'(254);
      issue_end   <= STEP_W'(num_samples) + STEP_W'(253);
      drain_begin <= STEP_W'(num_samples) + STEP_W'(257);
      drain_end   <= STEP_W'(num_samples) + STEP_W'(513);
      pass_end    <= STEP_W'(num_samples) + STEP_W'(515);
    end
  end

  assign code_step     = active && (cycle <= code_end);
  assign issue         = active && (cycle >= STEP_W'(253)) && (cycle < issue_end);
  assign drain_request = active && (cycle >= drain_begin) && (cycle < drain_end);

  // REPLAY CODE NCO
  // The chip after a carry, the chips left before the end of the code and the secondary index
  // after a wrap are kept ready in registers, so the carry of the fraction only selects.
  logic [CHIP_W-1:0] chip;
  logic [FRAC_W-1:0] frac;
  logic [ SEC_W-1:0] sec;
  logic [  FRAC_W:0] frac_sum;
  logic [CHIP_W-1:0] chip_up;
  logic [CHIP_W-1:0] chips_left;
  logic [CHIP_W-1:0] last_chip;
  logic [ SEC_W-1:0] sec_up;

  function automatic logic [SEC_W-1:0] sec_after(input logic [SEC_W-1:0] index,
                                                 input logic [SECLEN_W-1:0] length);
    return (SECLEN_W'(index) + 1'b1 == length) ? '0 : index + 1'b1;
  endfunction

  assign frac_sum  = {1'b0, frac} + {1'b0, rate};
  assign last_chip = CHIP_W'(code_len - 1'b1);

  always_ff @(posedge clk) begin
    if (start) begin
      chip       <= start_chip;
      frac       <= start_frac;
      sec        <= start_sec;
      chip_up    <= start_chip + 1'b1;
      chips_left <= last_chip - start_chip;
      sec_up     <= sec_after(start_sec, sec_len);
    end else if (code_step) begin
      frac <= frac_sum[FRAC_W-1:0];
      if (frac_sum[FRAC_W]) begin
        if (chips_left == '0) begin
          chip       <= '0;
          chip_up    <= CHIP_W'(1);
          chips_left <= last_chip;
          sec        <= sec_up;
          sec_up     <= sec_after(sec_up, sec_len);
        end else begin
          chip       <= chip_up;
          chip_up    <= chip_up + 1'b1;
          chips_left <= chips_left - 1'b1;
        end
      end
    end
  end

  // CODE STORE
  logic [       63:0] code_rdata;
  logic [        5:0] chip_bit;
  logic [  SEC_W-1:0] chip_sec;
  logic [      127:0] sec_code;
  logic               replica;  // chip bit, 1 stands for -1
  logic [LINE_LAST:0] line;

  lao_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_code (
      .clk  (clk),
      .re   (code_step),
      .raddr(chip[CHIP_W-1:6]),
      .rdata(code_rdata),
      .we   (code_we),
      .waddr(code_addr),
      .wdata(code_wdata)
  );

  always_ff @(posedge clk) begin
    if (sec_we) begin
      if (sec_half) sec_code[127:64] <= sec_wdata;
      else sec_code[63:0] <= sec_wdata;
    end
  end

  always_ff @(posedge clk) begin
    chip_bit <= chip[5:0];
    chip_sec <= sec;
    replica  <= code_rdata[chip_bit] ^ (sec_valid && sec_code[chip_sec]);
    line     <= {line[LINE_LAST-1:0], replica};
  end

  // SNAPSHOT READ
  // A word is read once, in the cycle of its lane 0, and held in the snapshot output register.
  typedef struct packed {
    logic       valid;
    logic       first;
    logic [5:0] lane;
  } stage_t;

  stage_t read_stage;
  stage_t word_stage;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      sample <= '0;
    end else if (issue) begin
      sample <= sample + 1'b1;
    end
  end

  assign snap_re    = issue && (sample[5:0] == '0);
  assign snap_raddr = SNAP_ADDR_W'(sample >> 6);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      read_stage <= '0;
      word_stage <= '0;
    end else begin
      read_stage <= '{valid: issue, first: (sample == '0), lane: sample[5:0]};
      word_stage <= read_stage;
    end
  end

  // BIN WIPEOFF
  logic        [    CARR_W-1:0] phase;
  logic        [           3:0] nibble;
  logic                         wipe_valid;
  logic                         wipe_first;
  logic signed [           2:0] smp_i;
  logic signed [           2:0] smp_q;
  logic signed [           2:0] cos_value;
  logic signed [           2:0] sin_value;
  logic                         out_valid;
  logic                         out_first;
  logic signed [WIPE_OUT_W-1:0] out_i;
  logic signed [WIPE_OUT_W-1:0] out_q;

  function automatic logic signed [2:0] level(input logic sign, input logic magnitude);
    logic signed [2:0] value;
    value = magnitude ? 3'sd3 : 3'sd1;
    return sign ? -value : value;
  endfunction

  always_ff @(posedge clk) begin
    if (start) begin
      phase <= '0;
    end else if (word_stage.valid) begin
      phase <= phase + bin_word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      wipe_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      wipe_valid <= word_stage.valid;
      out_valid  <= wipe_valid;
    end
  end

  always_ff @(posedge clk) begin
    nibble     <= snap_rdata[4*word_stage.lane+:4];
    wipe_first <= word_stage.first;
    cos_value  <= wipe_cos(phase[CARR_W-1-:CIDX_W]);
    sin_value  <= wipe_sin(phase[CARR_W-1-:CIDX_W]);
  end

  assign smp_i = level(nibble[0], nibble[1]);
  assign smp_q = level(nibble[2], nibble[3]);

  always_ff @(posedge clk) begin
    out_first <= wipe_first;
    out_i     <= WIPE_OUT_W'(smp_i * cos_value) + WIPE_OUT_W'(smp_q * sin_value);
    out_q     <= WIPE_OUT_W'(smp_q * cos_value) - WIPE_OUT_W'(smp_i * sin_value);
  end

  // BROADCAST
  // Each group of 16 correlators has its own copy of the sample and controls to keep the fanout
  // of one register small.
  logic                         group_valid[CORR_GROUPS];
  logic                         group_first[CORR_GROUPS];
  logic                         group_shift[CORR_GROUPS];
  logic signed [WIPE_OUT_W-1:0] group_i    [CORR_GROUPS];
  logic signed [WIPE_OUT_W-1:0] group_q    [CORR_GROUPS];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      for (int g = 0; g < CORR_GROUPS; g++) begin
        group_valid[g] <= 1'b0;
        group_shift[g] <= 1'b0;
      end
    end else begin
      for (int g = 0; g < CORR_GROUPS; g++) begin
        group_valid[g] <= out_valid;
        group_shift[g] <= drain_request;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < CORR_GROUPS; g++) begin
      group_first[g] <= out_first;
      group_i[g]     <= out_i;
      group_q[g]     <= out_q;
    end
  end

  // CORRELATORS
  // During the drain the sums shift down by one per cycle and leave from correlator 0.
  logic signed [SUM_W-1:0] sum_i[NUM_CORR];
  logic signed [SUM_W-1:0] sum_q[NUM_CORR];

  for (genvar n = 0; n < NUM_CORR; n++) begin : g_corr
    localparam int unsigned G = n / GROUP_SIZE;
    logic signed [SUM_W-1:0] base_i;
    logic signed [SUM_W-1:0] base_q;
    logic signed [SUM_W-1:0] term_i;
    logic signed [SUM_W-1:0] term_q;

    assign base_i = group_first[G] ? '0 : sum_i[n];
    assign base_q = group_first[G] ? '0 : sum_q[n];
    assign term_i = line[LINE_LAST-n] ? -SUM_W'(group_i[G]) : SUM_W'(group_i[G]);
    assign term_q = line[LINE_LAST-n] ? -SUM_W'(group_q[G]) : SUM_W'(group_q[G]);

    always_ff @(posedge clk) begin
      if (group_shift[G]) begin
        sum_i[n] <= (n == LINE_LAST) ? '0 : sum_i[(n+1)%NUM_CORR];
        sum_q[n] <= (n == LINE_LAST) ? '0 : sum_q[(n+1)%NUM_CORR];
      end else if (group_valid[G]) begin
        sum_i[n] <= base_i + term_i;
        sum_q[n] <= base_q + term_q;
      end
    end
  end

  // DRAIN
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      drain_valid <= 1'b0;
    end else begin
      drain_valid <= group_shift[0];
    end
  end

  always_ff @(posedge clk) begin
    drain_i <= sum_i[0];
    drain_q <= sum_q[0];
  end

endmodule
