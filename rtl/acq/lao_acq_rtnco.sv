// Slot-0 sample tap and the real-time code NCO of the search.
module lao_acq_rtnco
  import lao_pkg::*;
  import lao_acq_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  slot_t                slot,
    input  logic                 idle,
    input  logic                 start,
    input  logic  [  CHIP_W-1:0] start_chip,
    input  logic  [   SEC_W-1:0] start_sec,
    input  logic  [  RATE_W-1:0] code_rate,
    input  logic  [   LEN_W-1:0] code_len,
    input  logic  [SECLEN_W-1:0] sec_len,
    input  logic                 rt_armed,    // advance on the next sample
    output logic                 smp_take,
    output smp_t                 smp,
    output logic  [  TIME_W-1:0] smp_time,
    output logic                 rt_advance,
    output logic                 chip_step,   // the NCO carries on this sample
    output logic  [  CHIP_W-1:0] rt_chip,
    output logic  [  FRAC_W-1:0] rt_frac,
    output logic  [   SEC_W-1:0] rt_sec
);

  // SAMPLE TAKE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smp_take <= 1'b0;
    end else begin
      smp_take <= slot.valid && (slot.slot == '0);
    end
  end

  always_ff @(posedge clk) begin
    smp      <= slot.smp;
    smp_time <= slot.time_at;
  end

  // REAL-TIME CODE NCO
  // It loads on the first sample of the first capture and runs until the handoff phase is taken.
  logic            rt_run;
  logic [FRAC_W:0] rt_sum;

  assign rt_sum     = {1'b0, rt_frac} + {1'b0, code_rate};
  assign rt_advance = smp_take && (rt_run || rt_armed);
  assign chip_step  = rt_sum[FRAC_W];

  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      rt_run <= 1'b0;
    end else if (rt_advance) begin
      rt_run <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rt_chip <= start_chip;
      rt_frac <= '0;
      rt_sec  <= start_sec;
    end else if (rt_advance) begin
      rt_frac <= rt_sum[FRAC_W-1:0];
      if (rt_sum[FRAC_W]) begin
        if (LEN_W'(rt_chip) + 1'b1 == code_len) begin
          rt_chip <= '0;
          rt_sec  <= (SECLEN_W'(rt_sec) + 1'b1 == sec_len) ? '0 : rt_sec + 1'b1;
        end else begin
          rt_chip <= rt_chip + 1'b1;
        end
      end
    end
  end

endmodule
