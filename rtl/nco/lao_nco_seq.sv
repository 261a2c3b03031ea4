// Slot sequencer and receiver time counter.
module lao_nco_seq
  import lao_pkg::*;
  import lao_nco_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
           lao_sample_if.dst              smp_in,
    input  logic             [TIME_W-1:0] time_load_value,
    output logic                          seq_valid,
    output logic             [SLOT_W-1:0] seq_slot,
    output smp_t                          seq_smp,
    output logic             [TIME_W-1:0] seq_time,
    output logic                          seq_meas,
    output logic                          seq_tload,
    output logic             [TIME_W-1:0] time_now,
    output logic                          tload_issued
);

  localparam int unsigned GAP_W = $clog2(MEAS_HOLDOFF + 1);

  logic [TIME_W-1:0] time_q;
  logic [TIME_W-1:0] sample_time;
  logic [TIME_W-1:0] time_next;
  logic              take;
  logic              ready_q;  // the next cycle may take a sample
  logic [ GAP_W-1:0] meas_gap;  // samples since the last measurement sample, saturating
  logic              meas_take;

  // A mark closer than MEAS_HOLDOFF samples to the previous measurement is ignored, so that control
  // has read every latch before the next measurement overwrites it.
  assign meas_take    = smp_in.meas && meas_gap == GAP_W'(MEAS_HOLDOFF);

  // The next sample is taken in the cycle of slot 2, so samples can issue back to back. Ready
  // comes from a flop that is set for that cycle or for an idle sequencer out of reset.
  assign take         = smp_in.valid && ready_q;
  assign smp_in.ready = ready_q;
  assign sample_time  = smp_in.tload ? time_load_value : time_q;

  // Both increments are formed ahead of the FIFO's mark, which arrives late.
  assign time_next    = smp_in.tload ? time_increment(time_load_value) : time_increment(time_q);
  assign time_now     = time_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_valid <= 1'b0;
      seq_slot  <= '0;
      seq_meas  <= 1'b0;
      seq_tload <= 1'b0;
      ready_q   <= 1'b0;
      time_q    <= '0;
      meas_gap  <= GAP_W'(MEAS_HOLDOFF);
    end else if (take) begin
      seq_valid <= 1'b1;
      seq_slot  <= '0;
      seq_meas  <= meas_take;
      seq_tload <= smp_in.tload;
      ready_q   <= 1'b0;
      time_q    <= time_next;
      if (meas_take) begin
        meas_gap <= GAP_W'(1);
      end else if (meas_gap != GAP_W'(MEAS_HOLDOFF)) begin
        meas_gap <= meas_gap + GAP_W'(1);
      end
    end else if (seq_valid && seq_slot != SLOT_W'(SLOTS - 1)) begin
      seq_slot <= seq_slot + SLOT_W'(1);
      ready_q  <= seq_slot == SLOT_W'(SLOTS - 2);
    end else begin
      seq_valid <= 1'b0;
      seq_meas  <= 1'b0;
      seq_tload <= 1'b0;
      ready_q   <= 1'b1;
    end
  end

  // Goes high with slot 0 of the loaded sample, the first cycle in which time_now is the new time.
  always_ff @(posedge clk) begin
    if (!rst_n) tload_issued <= 1'b0;
    else tload_issued <= take && smp_in.tload;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      seq_smp  <= smp_in.smp;
      seq_time <= sample_time;
    end
  end

endmodule
