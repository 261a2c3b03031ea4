// Formal harness of the front end's input stage: overrun rule, mark and tag placement.
module lao_ifm_in_fv
  import lao_ifm_pkg::*;
(
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic       in_valid,
    input logic [7:0] in_i,
    input logic [7:0] in_q,
    input logic       in_strobe,
    input logic       apply_go,
    input logic       command_go,
    input logic [4:0] staged_stat_shift
);

  // RESET
  // The port reset is held low for the first four edges and high afterwards, so the unit's two
  // reset stages and its reset flops are known from then on. The unit runs from E2 of the exit,
  // the sixth edge.
  logic [2:0] age = '0;
  logic       rst_n;
  logic       running;

  always_ff @(posedge clk) begin
    if (age != 3'd7) age <= age + 3'd1;
  end

  assign rst_n   = age >= 3'd4;
  assign running = age >= 3'd6;

  // DUT
  lao_ifm_stream_if down ();
  logic [STATW-1:0] in_power_hold;
  logic             overrun_event;

  lao_ifm_in dut (
      .clk,
      .rst_n,
      .in_valid,
      .in_i,
      .in_q,
      .in_strobe,
      .apply_go,
      .command_go,
      .staged_stat_shift,
      .down,
      .in_power_hold,
      .overrun_event
  );

  // REQUESTS
  // The register file sends at most one request of each kind until its tagged sample has left the
  // output, which takes far longer than the wait for a sample here.
  logic apply_waiting;
  logic command_waiting;

  always_comb begin
    if (!running || apply_waiting) assume (!apply_go);
    if (!running || command_waiting) assume (!command_go);
  end

  // REFERENCE
  // A sample is taken when none was taken at the two edges before. A request pulse seen at edge
  // W + 1 tags the first sample taken at W + 3 or later, and a strobe edge marks the first sample
  // taken at its edge or later.
  logic       taken;
  logic       taken_1;
  logic       taken_2;
  logic       strobe_last;
  logic       edge_waiting;
  logic [1:0] apply_delay;
  logic [1:0] command_delay;
  logic       apply_tag;
  logic       command_tag;
  logic       mark;

  assign taken       = running && in_valid && !taken_1 && !taken_2;
  assign apply_tag   = taken && apply_waiting && apply_delay == 2'd0;
  assign command_tag = taken && command_waiting && command_delay == 2'd0;
  assign mark        = taken && (edge_waiting || (in_strobe && !strobe_last));

  always_ff @(posedge clk) begin
    strobe_last <= in_strobe;
    if (!running) begin
      taken_1         <= 1'b0;
      taken_2         <= 1'b0;
      edge_waiting    <= 1'b0;
      apply_waiting   <= 1'b0;
      command_waiting <= 1'b0;
      apply_delay     <= 2'd0;
      command_delay   <= 2'd0;
    end else begin
      taken_1      <= taken;
      taken_2      <= taken_1;
      edge_waiting <= !taken && (edge_waiting || (in_strobe && !strobe_last));
      if (apply_go) begin
        apply_waiting <= 1'b1;
        apply_delay   <= 2'd1;
      end else begin
        if (apply_tag) apply_waiting <= 1'b0;
        if (apply_delay != 2'd0) apply_delay <= apply_delay - 2'd1;
      end
      if (command_go) begin
        command_waiting <= 1'b1;
        command_delay   <= 2'd1;
      end else begin
        if (command_tag) command_waiting <= 1'b0;
        if (command_delay != 2'd0) command_delay <= command_delay - 2'd1;
      end
    end
  end

  // The unit hands a sample on two edges after it was taken.
  logic [1:0] valid_hist;
  logic [1:0] mark_hist;
  logic [1:0] apply_hist;
  logic [1:0] command_hist;
  logic       dropped_1;
  logic [1:0] run_hist;

  always_ff @(posedge clk) begin
    valid_hist   <= {valid_hist[0], taken};
    mark_hist    <= {mark_hist[0], mark};
    apply_hist   <= {apply_hist[0], apply_tag};
    command_hist <= {command_hist[0], command_tag};
    dropped_1    <= running && in_valid && !taken;
    run_hist     <= {run_hist[0], running};
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (running && run_hist == 2'b11) begin
      a_one_per_taken : assert (down.valid == valid_hist[1]);
      a_mark : assert (!down.valid || down.tags.mark == mark_hist[1]);
      a_apply_tag : assert (!down.valid || down.tags.apply == apply_hist[1]);
      a_command_tag : assert (!down.valid || down.tags.command == command_hist[1]);
      a_drop_flagged : assert (overrun_event == dropped_1);
      a_cascade_flags : assert (down.engaged && !down.reset_down);
    end
  end

  always_ff @(posedge clk) begin
    if (running && run_hist == 2'b11) begin
      c_apply_tag : cover (down.valid && down.tags.apply && down.tags.mark);
      c_drop_then_tag : cover (overrun_event && apply_waiting);
      c_command_tag : cover (down.valid && down.tags.command);
    end
  end

endmodule
