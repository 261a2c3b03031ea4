// Formal harness of the slot sequence: every channel slot is served exactly once per sample.
module lao_nco_seq_fv
  import lao_pkg::*;
(
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic              reset_pick,
    input logic              smp_valid,
    input smp_t              smp,
    input logic              smp_meas,
    input logic              smp_tload,
    input logic [TIME_W-1:0] time_load_value
);

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // DUT
  lao_sample_if smp_bus ();

  assign smp_bus.valid = smp_valid;
  assign smp_bus.smp   = smp;
  assign smp_bus.meas  = smp_meas;
  assign smp_bus.tload = smp_tload;

  logic              seq_valid;
  logic [SLOT_W-1:0] seq_slot;
  smp_t              seq_smp;
  logic [TIME_W-1:0] seq_time;
  logic              seq_meas;
  logic              seq_tload;
  logic [TIME_W-1:0] time_now;
  logic              tload_issued;

  lao_nco_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_in         (smp_bus),
      .time_load_value(time_load_value),
      .seq_valid      (seq_valid),
      .seq_slot       (seq_slot),
      .seq_smp        (seq_smp),
      .seq_time       (seq_time),
      .seq_meas       (seq_meas),
      .seq_tload      (seq_tload),
      .time_now       (time_now),
      .tload_issued   (tload_issued)
  );

  logic unused_outputs;
  assign unused_outputs = ^{seq_meas, seq_tload, time_now};

  // SERVICE RECORD
  // served holds the slots of the current sample seen so far. It empties after slot 2, so a
  // sample in progress always shows the slots below the current one.
  logic              take;
  logic              took;
  logic [ SLOTS-1:0] served;
  logic [ SLOTS-1:0] slot_bit;
  smp_t              smp_held;
  logic [TIME_W-1:0] time_held;

  assign take     = smp_valid && smp_bus.ready;
  assign slot_bit = seq_valid ? SLOTS'(1) << seq_slot : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      took   <= 1'b0;
      served <= '0;
    end else begin
      took   <= take;
      served <= (seq_valid && seq_slot == SLOT_W'(SLOTS - 1)) ? '0 : served | slot_bit;
    end
    if (take) begin
      smp_held  <= smp;
      time_held <= smp_tload ? time_load_value : time_now;
    end
  end

  // PROPERTIES
  a_slot_range :
  assert property (@(posedge clk) !rst_n || 32'(seq_slot) < SLOTS);

  // each slot follows exactly the slots below it, so none is skipped or served twice
  a_slot_in_turn :
  assert property (@(posedge clk) !rst_n || !seq_valid || served == SLOTS'((1 << seq_slot) - 1));

  // a sample that has begun is served to its last slot without a gap
  a_no_gap :
  assert property (@(posedge clk) !rst_n || served == '0 || seq_valid);

  // a taken sample starts at slot 0 in the next cycle, and slot 0 starts only a taken sample
  a_take_starts :
  assert property (@(posedge clk) !rst_n || !took || (seq_valid && seq_slot == '0));
  // the load pulse marks slot 0 of a loaded sample and nothing else
  a_tload_issued :
  assert property (@(posedge clk)
      !rst_n || tload_issued == (seq_valid && seq_slot == '0 && seq_tload));

  a_start_taken :
  assert property (@(posedge clk) !rst_n || !(seq_valid && seq_slot == '0) || took);

  // every slot of a sample sees that sample and its time
  a_same_sample :
  assert property (@(posedge clk)
      !rst_n || !seq_valid || (seq_smp == smp_held && seq_time == time_held));

  // REACHABILITY
  c_back_to_back :
  cover property (@(posedge clk) rst_n && take && seq_valid && seq_slot == SLOT_W'(SLOTS - 1));
  c_take_from_idle :
  cover property (@(posedge clk) rst_n && !seq_valid && served == '0 && take);

endmodule
