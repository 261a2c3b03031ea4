// Sample intake from the ADC port to the issue FIFO.
module lao_intake
  import lao_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                smp_valid,
  input logic                    [ADC_W-1:0] smp_i,
  input logic                    [ADC_W-1:0] smp_q,
  input logic                                meas_strobe,
        lao_sample_if.src                    smp_out,
        lao_intake_csr_if.intake             csr
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned ENTRY_W = $bits(smp_t) + 2;
  localparam int unsigned POS_W = 24;
  localparam int unsigned LOG2_MIN = 8;
  localparam int unsigned LOG2_MAX = 24;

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

  // MARK ARMING
  // The strobe history is sampled through reset as well, so an edge is judged on the port
  // values of the two cycles alone.
  logic meas_strobe_prev;
  logic meas_event;
  logic tload_event;
  logic meas_armed;
  logic tload_armed;

  always_ff @(posedge clk) begin
    meas_strobe_prev <= meas_strobe;
  end

  assign meas_event  = (meas_strobe && !meas_strobe_prev) || csr.soft_strobe;
  assign tload_event = csr.time_load;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      meas_armed  <= 1'b0;
      tload_armed <= 1'b0;
    end else if (smp_valid) begin
      meas_armed  <= 1'b0;
      tload_armed <= 1'b0;
    end else begin
      meas_armed  <= meas_armed || meas_event;
      tload_armed <= tload_armed || tload_event;
    end
  end

  // INPUT REGISTER
  logic                    in_valid;
  logic                    in_meas;
  logic                    in_tload;
  logic signed [ADC_W-1:0] in_i;
  logic signed [ADC_W-1:0] in_q;
  logic        [      3:0] in_dc_shift;
  logic        [      2:0] in_rq_shift;
  logic        [      4:0] in_hist_log2;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      in_valid <= 1'b0;
      in_meas  <= 1'b0;
      in_tload <= 1'b0;
    end else begin
      in_valid <= smp_valid;
      in_meas  <= smp_valid && (meas_armed || meas_event);
      in_tload <= smp_valid && (tload_armed || tload_event);
    end
  end

  always_ff @(posedge clk) begin
    in_i         <= smp_i;
    in_q         <= smp_q;
    in_dc_shift  <= csr.dc_shift;
    in_rq_shift  <= csr.rq_shift;
    in_hist_log2 <= csr.hist_log2;
  end

  // DC REMOVAL AND REQUANTIZATION
  smp_t q_comb;

  lao_intake_dc u_dc_i (
    .clk     (clk),
    .rst_n   (rst_n_q),
    .valid   (in_valid),
    .x       (in_i),
    .dc_shift(in_dc_shift),
    .rq_shift(in_rq_shift),
    .q       (q_comb.i),
    .dc_est  (csr.dc_i)
  );

  lao_intake_dc u_dc_q (
    .clk     (clk),
    .rst_n   (rst_n_q),
    .valid   (in_valid),
    .x       (in_q),
    .dc_shift(in_dc_shift),
    .rq_shift(in_rq_shift),
    .q       (q_comb.q),
    .dc_est  (csr.dc_q)
  );

  // REQUANTIZED SAMPLE REGISTER
  logic             rq_valid;
  logic             rq_meas;
  logic             rq_tload;
  smp_t             rq_smp;
  logic [POS_W-1:0] rq_window_last;
  logic [      4:0] log2_clamped;

  always_comb begin
    if (in_hist_log2 < 5'(LOG2_MIN)) begin
      log2_clamped = 5'(LOG2_MIN);
    end else if (in_hist_log2 > 5'(LOG2_MAX)) begin
      log2_clamped = 5'(LOG2_MAX);
    end else begin
      log2_clamped = in_hist_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      rq_valid <= 1'b0;
      rq_meas  <= 1'b0;
      rq_tload <= 1'b0;
    end else begin
      rq_valid <= in_valid;
      rq_meas  <= in_meas;
      rq_tload <= in_tload;
    end
  end

  always_ff @(posedge clk) begin
    rq_smp         <= q_comb;
    rq_window_last <= POS_W'((25'd1 << log2_clamped) - 1'b1);
  end

  // HISTOGRAM
  // Every processed sample is counted, including one that the FIFO drops.
  lao_intake_hist u_hist (
    .clk        (clk),
    .rst_n      (rst_n_q),
    .valid      (rq_valid),
    .smp        (rq_smp),
    .window_last(rq_window_last),
    .hist_bin   (csr.hist_bin),
    .hist_seq   (csr.hist_seq),
    .hist_done  (csr.hist_done)
  );

  // ISSUE FIFO
  // A mark on a dropped sample is carried to the next sample that is written.
  logic                            fifo_ready;
  logic                            drop;
  logic                            meas_carry;
  logic                            tload_carry;
  logic                            write_meas;
  logic                            write_tload;
  logic [             ENTRY_W-1:0] fifo_out;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  assign drop        = rq_valid && !fifo_ready;
  assign write_meas  = rq_meas || meas_carry;
  assign write_tload = rq_tload || tload_carry;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      meas_carry  <= 1'b0;
      tload_carry <= 1'b0;
    end else if (rq_valid) begin
      meas_carry  <= drop && write_meas;
      tload_carry <= drop && write_tload;
    end
  end

  lao_fifo #(
    .DEPTH(FIFO_DEPTH),
    .WIDTH(ENTRY_W)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n_q),
    .in_valid (rq_valid),
    .in_ready (fifo_ready),
    .in_data  ({write_meas, write_tload, rq_smp}),
    .out_valid(smp_out.valid),
    .out_ready(smp_out.ready),
    .out_data (fifo_out),
    .count    (fifo_count)
  );

  assign smp_out.meas  = fifo_out[ENTRY_W-1];
  assign smp_out.tload = fifo_out[ENTRY_W-2];
  assign smp_out.smp   = fifo_out[$bits(smp_t)-1:0];

  // OVERRUN
  // A clear and a drop in the same cycle leave the flag set and the counter at one.
  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      csr.overrun       <= 1'b0;
      csr.overrun_count <= '0;
    end else if (csr.overrun_clear) begin
      csr.overrun       <= drop;
      csr.overrun_count <= 32'(drop);
    end else if (drop) begin
      csr.overrun <= 1'b1;
      if (csr.overrun_count != '1) csr.overrun_count <= csr.overrun_count + 1'b1;
    end
  end

endmodule
