// Gate-level check of the intake netlist from an unknown start against the RTL.
`timescale 1ns / 1ps

module tb_gate_intake;
  import lao_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 32;
  localparam int unsigned TRAFFIC_CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n;

  always #1.389 clk = ~clk;

  // STIMULUS
  logic             smp_valid;
  logic [ADC_W-1:0] smp_i;
  logic [ADC_W-1:0] smp_q;
  logic             meas_strobe;
  logic             pop;
  logic [      3:0] dc_shift;
  logic [      2:0] rq_shift;
  logic [      4:0] hist_log2;
  logic             overrun_clear;
  logic             soft_strobe;
  logic             time_load;

  // RTL REFERENCE
  lao_sample_if rtl_sample ();
  lao_intake_csr_if rtl_csr ();

  assign rtl_sample.ready      = pop;
  assign rtl_csr.dc_shift      = dc_shift;
  assign rtl_csr.rq_shift      = rq_shift;
  assign rtl_csr.hist_log2     = hist_log2;
  assign rtl_csr.overrun_clear = overrun_clear;
  assign rtl_csr.soft_strobe   = soft_strobe;
  assign rtl_csr.time_load     = time_load;

  lao_intake u_rtl (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid  (smp_valid),
      .smp_i      (smp_i),
      .smp_q      (smp_q),
      .meas_strobe(meas_strobe),
      .smp_out    (rtl_sample),
      .csr        (rtl_csr)
  );

  // NETLIST
  logic                    gate_valid;
  logic [$bits(smp_t)-1:0] gate_smp;
  logic                    gate_meas;
  logic                    gate_tload;
  logic                    gate_overrun;
  logic [            31:0] gate_overrun_count;
  logic [        8*32-1:0] gate_hist_bin;
  logic [            31:0] gate_hist_seq;
  logic                    gate_hist_done;
  logic [            15:0] gate_dc_i;
  logic [            15:0] gate_dc_q;

  lao_intake_gates u_gates (
      .clk                (clk),
      .rst_n              (rst_n),
      .smp_valid          (smp_valid),
      .smp_i              (smp_i),
      .smp_q              (smp_q),
      .meas_strobe        (meas_strobe),
      .\smp_out.valid     (gate_valid),
      .\smp_out.smp       (gate_smp),
      .\smp_out.meas      (gate_meas),
      .\smp_out.tload     (gate_tload),
      .\smp_out.ready     (pop),
      .\csr.dc_shift      (dc_shift),
      .\csr.rq_shift      (rq_shift),
      .\csr.hist_log2     (hist_log2),
      .\csr.overrun_clear (overrun_clear),
      .\csr.soft_strobe   (soft_strobe),
      .\csr.time_load     (time_load),
      .\csr.overrun       (gate_overrun),
      .\csr.overrun_count (gate_overrun_count),
      .\csr.hist_bin      (gate_hist_bin),
      .\csr.hist_seq      (gate_hist_seq),
      .\csr.hist_done     (gate_hist_done),
      .\csr.dc_i          (gate_dc_i),
      .\csr.dc_q          (gate_dc_q)
  );

  // CHECKS
  // The sample fields are only meaningful while valid is high, so they are compared then.
  int unsigned errors = 0;

  task automatic check_control_known(input string phase);
    if ($isunknown(
            {gate_valid, gate_overrun, gate_overrun_count, gate_hist_seq, gate_hist_done}
        )) begin
      $error(
          "%s: control output unknown: valid=%b overrun=%b overrun_count=%h hist_seq=%h hist_done=%b",
          phase, gate_valid, gate_overrun, gate_overrun_count, gate_hist_seq, gate_hist_done);
      errors++;
    end
  endtask

  task automatic check_against_rtl();
    if (gate_valid !== rtl_sample.valid || gate_overrun !== rtl_csr.overrun ||
        gate_overrun_count !== rtl_csr.overrun_count || gate_hist_seq !== rtl_csr.hist_seq ||
        gate_hist_done !== rtl_csr.hist_done) begin
      $error(
          "control outputs differ at %0t: valid %b/%b overrun %b/%b count %h/%h seq %h/%h done %b/%b",
          $time, gate_valid, rtl_sample.valid, gate_overrun, rtl_csr.overrun, gate_overrun_count,
          rtl_csr.overrun_count, gate_hist_seq, rtl_csr.hist_seq, gate_hist_done,
          rtl_csr.hist_done);
      errors++;
    end
    if (rtl_sample.valid && {gate_smp, gate_meas, gate_tload} !==
        {rtl_sample.smp, rtl_sample.meas, rtl_sample.tload}) begin
      $error("head sample differs at %0t: %h %b %b against %h %b %b", $time, gate_smp, gate_meas,
             gate_tload, rtl_sample.smp, rtl_sample.meas, rtl_sample.tload);
      errors++;
    end
    if (!$isunknown(
            {rtl_csr.hist_bin, rtl_csr.dc_i, rtl_csr.dc_q}
        ) && {gate_hist_bin, gate_dc_i, gate_dc_q} !==
            {rtl_csr.hist_bin, rtl_csr.dc_i, rtl_csr.dc_q}) begin
      $error("status words differ at %0t", $time);
      errors++;
    end
  endtask

  task automatic drive_idle();
    smp_valid     <= 1'b0;
    smp_i         <= '0;
    smp_q         <= '0;
    meas_strobe   <= 1'b0;
    pop           <= 1'b0;
    overrun_clear <= 1'b0;
    soft_strobe   <= 1'b0;
    time_load     <= 1'b0;
  endtask

  task automatic drive_random();
    smp_valid     <= ($urandom_range(3) != 0);
    smp_i         <= ADC_W'($urandom);
    smp_q         <= ADC_W'($urandom);
    meas_strobe   <= ($urandom_range(63) == 0);
    pop           <= ($urandom_range(1) == 0);
    overrun_clear <= ($urandom_range(255) == 0);
    soft_strobe   <= ($urandom_range(511) == 0);
    time_load     <= ($urandom_range(511) == 0);
  endtask

  // SEQUENCE
  // Settings are fixed for the whole run. The shortest histogram window lets several windows
  // complete within the traffic phase.
  initial begin
    dc_shift  = 4'd6;
    rq_shift  = 3'd0;
    hist_log2 = 5'd8;
    rst_n     = 1'b0;
    drive_idle();

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_control_known("after reset");
      check_against_rtl();
    end

    repeat (TRAFFIC_CYCLES) begin
      @(posedge clk);
      drive_random();
      @(negedge clk);
      check_control_known("traffic");
      check_against_rtl();
    end

    if (rtl_csr.hist_seq == 0) begin
      $error("no histogram window completed, the traffic phase checked too little");
      errors++;
    end

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
