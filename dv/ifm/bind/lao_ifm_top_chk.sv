// Assertions at the front end's ports: stream, mark, fill, overrun, tags, registers and reset.
module lao_ifm_top_chk
  import lao_ifm_pkg::*;
#(
    parameter int unsigned NUM_NOTCH = 4,
    parameter int unsigned LOOKAHEAD = 128
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic        in_valid,
    input logic        in_strobe,
    input logic        out_valid,
    input logic [ 7:0] out_i,
    input logic [ 7:0] out_q,
    input logic        out_strobe,
    input logic        awvalid,
    input logic        awready,
    input logic [11:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [11:0] araddr,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        irq,

    // INTERNAL
    input logic                         apply_go,
    input logic                         command_go,
    input logic                         apply_done,
    input logic                         command_done,
    input logic                         apply_pending,
    input logic                         command_pending,
    input cfg_t                         staged_cfg,
    input stage_cmd_t                   staged_cmd,
    input logic                         first_valid,  // hop into notch stage 0
    input tags_t                        first_tags,
    input logic                         last_valid,   // hop into the output stage
    input sample_t                      last_data,
    input logic [NUM_NOTCH-1:0]         engaged,
    input logic [NUM_NOTCH-1:0][ZW-1:0] zero_re,
    input logic [NUM_NOTCH-1:0][ZW-1:0] zero_im,
    input logic [                  3:0] sticky,
    input logic [                  6:0] irq_status,
    input logic [                 31:0] overrun_count
);

  localparam int unsigned LATENCY = LAT_IN + LAT_NOTCH * NUM_NOTCH + LAT_BLANK + LAT_OUT;
  localparam int unsigned LIVE_MAX = LATENCY + 8;

  // REFERENCE TIMELINE
  // The units see the port reset two edges late. Nothing is checked before they have seen it
  // once, because their reset stages start from any value. At an edge at which the units run,
  // live counts the earlier such edges in a row, so a sample taken live edges ago is the oldest
  // that the stream may still hold.
  bit          reset_done = 1'b0;
  logic        rst_d1;
  logic        rst_d2;
  logic        alive;
  int unsigned live = 0;

  always_ff @(posedge clk) begin
    rst_d1 <= rst_n;
    rst_d2 <= rst_d1;
    if (rst_d2 === 1'b0) reset_done <= 1'b1;
  end

  assign alive = reset_done && rst_d2 === 1'b1;

  always_ff @(posedge clk) begin
    if (!alive) live <= 0;
    else if (live < LIVE_MAX) live <= live + 1;
  end

  // REFERENCE INPUT RULES
  // Taken samples, marks and tags as the interface specification states them, from the ports and
  // the register file's request pulses.
  logic                 taken;
  logic                 dropped;
  logic                 taken_1;
  logic                 taken_2;
  logic                 strobe_last;
  logic                 mark_wait;
  logic                 mark;
  logic                 apply_seen;
  logic                 apply_armed;
  logic                 command_seen;
  logic                 command_armed;
  logic [LOOKAHEAD-1:0] mark_line;
  logic                 mark_leaves;
  int unsigned          fill;
  logic                 fill_leaves;

  assign taken   = alive && in_valid && !taken_1 && !taken_2;
  assign dropped = alive && in_valid && !taken;
  assign mark    = taken && (mark_wait || (in_strobe && !strobe_last));

  always_ff @(posedge clk) begin
    strobe_last <= in_strobe;
    if (!alive) begin
      taken_1       <= 1'b0;
      taken_2       <= 1'b0;
      mark_wait     <= 1'b0;
      apply_seen    <= 1'b0;
      apply_armed   <= 1'b0;
      command_seen  <= 1'b0;
      command_armed <= 1'b0;
      mark_line     <= '0;
      fill          <= 0;
    end else begin
      taken_1       <= taken;
      taken_2       <= taken_1;
      mark_wait     <= !taken && (mark_wait || (in_strobe && !strobe_last));
      apply_seen    <= apply_go;
      apply_armed   <= (apply_armed && !taken) || apply_seen;
      command_seen  <= command_go;
      command_armed <= (command_armed && !taken) || command_seen;
      if (taken) begin
        mark_line <= {mark_line[LOOKAHEAD-2:0], mark};
        if (fill < LOOKAHEAD) fill <= fill + 1;
      end
    end
  end

  // Mark and fill state of the output sample that leaves for the sample taken now.
  assign mark_leaves = taken && mark_line[LOOKAHEAD-1];
  assign fill_leaves = taken && fill < LOOKAHEAD;

  // HISTORY
  // Bit n of each history holds the reference of n + 1 edges ago. The histories are flops because
  // $past of a net that depends on flops of the same edge is read after their update by one of the
  // simulators.
  logic [LATENCY-1:0] taken_hist;
  logic [LATENCY-1:0] mark_leaves_hist;
  logic [LATENCY-1:0] fill_leaves_hist;
  logic [ LAT_IN-1:0] mark_hist;
  logic [ LAT_IN-1:0] apply_hist;
  logic [ LAT_IN-1:0] command_hist;
  logic [        2:0] alive_hist;

  always_ff @(posedge clk) begin
    taken_hist       <= {taken_hist[LATENCY-2:0], taken};
    mark_leaves_hist <= {mark_leaves_hist[LATENCY-2:0], mark_leaves};
    fill_leaves_hist <= {fill_leaves_hist[LATENCY-2:0], fill_leaves};
    mark_hist        <= {mark_hist[LAT_IN-2:0], mark};
    apply_hist       <= {apply_hist[LAT_IN-2:0], taken && apply_armed};
    command_hist     <= {command_hist[LAT_IN-2:0], taken && command_armed};
    alive_hist       <= {alive_hist[1:0], alive};
  end

  // STREAM
  a_out_one_per_input :
  assert property (@(posedge clk) live > LATENCY |-> out_valid == taken_hist[LATENCY-1]);

  a_out_quiet_after_reset :
  assert property (@(posedge clk) alive && live < LATENCY |-> !out_valid && !out_strobe);

  a_first_hop_per_input :
  assert property (@(posedge clk) live > LAT_IN |-> first_valid == taken_hist[LAT_IN-1]);

  // MARK AND FILL
  a_mark_on_input :
  assert property (@(posedge clk) live > LAT_IN && first_valid |->
    first_tags.mark == mark_hist[LAT_IN-1]);

  a_mark_on_output :
  assert property (@(posedge clk) live > LATENCY |-> out_strobe == mark_leaves_hist[LATENCY-1]);

  a_strobe_with_sample :
  assert property (@(posedge clk) reset_done && out_strobe |-> out_valid);

  a_fill_zero :
  assert property (@(posedge clk) live > LATENCY && fill_leaves_hist[LATENCY-1] |->
    out_i == 8'h0 && out_q == 8'h0 && !out_strobe);

  // BLANKED SAMPLES
  // The blanker hands a blanked sample on as zero, and the output stage must leave it at zero.
  a_blanked_zero :
  assert property (@(posedge clk) live > LATENCY && last_valid && last_data == '0 |->
    ##LAT_OUT (!alive_hist[0] || !alive_hist[1] || (out_valid && out_i == 8'h0 && out_q == 8'h0)));

  // OVERRUN
  a_gap_at_first_hop :
  assert property (@(posedge clk) live > LAT_IN + 2 && first_valid |->
    !$past(first_valid, 1) && !$past(first_valid, 2));

  a_drop_flagged :
  assert property (@(posedge clk) live > 0 && dropped |->
    ##3 (!alive || (sticky[0] && irq_status[4] && overrun_count != '0)));

  // APPLY AND STAGE COMMAND TAGS
  a_apply_tag :
  assert property (@(posedge clk) live > LAT_IN && first_valid |->
    first_tags.apply == apply_hist[LAT_IN-1]);

  a_command_tag :
  assert property (@(posedge clk) live > LAT_IN && first_valid |->
    first_tags.command == command_hist[LAT_IN-1]);

  a_apply_done_pending :
  assert property (@(posedge clk) reset_done && rst_d2 && apply_done |-> apply_pending);

  a_command_done_pending :
  assert property (@(posedge clk) reset_done && rst_d2 && command_done |-> command_pending);

  // The staged copy is taken in the cycle of the request pulse, one edge after pending is set.
  a_staged_cfg_held :
  assert property (@(posedge clk) alive && alive_hist[0] && $past(apply_pending) && apply_pending &&
    !$past(apply_go) |-> $stable(staged_cfg));

  a_staged_cmd_held :
  assert property (@(posedge clk) alive && alive_hist[0] && $past(command_pending) &&
    command_pending && !$past(command_go) |-> $stable(staged_cmd));

  a_apply_go_sets_pending :
  assert property (@(posedge clk) alive && apply_go |-> apply_pending);

  a_command_go_sets_pending :
  assert property (@(posedge clk) alive && command_go |-> command_pending);

  // NOTCH CASCADE
  // The live engaged flags may lag by the samples in flight between two stages, so the prefix
  // rule is checked on the live flags once no sample has entered for a full cascade.
  logic [7:0] quiet = '0;

  always_ff @(posedge clk) begin
    if (!alive || first_valid) quiet <= '0;
    else if (quiet < 8'hFF) quiet <= quiet + 8'd1;
  end

  for (genvar k = 0; k < NUM_NOTCH; k++) begin : g_stage
    logic signed [ZW-1:0] re;
    logic signed [ZW-1:0] im;
    logic        [  39:0] mag;

    assign re  = zero_re[k];
    assign im  = zero_im[k];
    assign mag = 40'(re * re) + 40'(im * im);

    a_zero_inside :
    assert property (@(posedge clk) alive |-> mag < 40'h10_0000_0000);

    if (k > 0) begin : g_prefix
      a_engaged_prefix :
      assert property (@(posedge clk) alive && quiet > 8'(LAT_NOTCH * NUM_NOTCH + 2) && engaged[k]
        |-> engaged[k-1]);
    end
  end

  // AXI4-LITE HANDSHAKES
  // The master side is checked too, so that a harness that breaks the rules is caught early.
  a_aw_held :
  assert property (@(posedge clk) rst_n && $past(rst_n) && alive && alive_hist[0] &&
    $past(awvalid && !awready) |->
    awvalid && $stable(awaddr));

  a_w_held :
  assert property (@(posedge clk) rst_n && $past(rst_n) && alive && alive_hist[0] &&
    $past(wvalid && !wready) |->
    wvalid && $stable(wdata) && $stable(wstrb));

  a_ar_held :
  assert property (@(posedge clk) rst_n && $past(rst_n) && alive && alive_hist[0] &&
    $past(arvalid && !arready) |->
    arvalid && $stable(araddr));

  a_b_held :
  assert property (@(posedge clk) rst_n && $past(rst_n) && alive && $past(bvalid && !bready) |->
    bvalid && $stable(bresp));

  a_r_held :
  assert property (@(posedge clk) rst_n && $past(rst_n) && alive && $past(rvalid && !rready) |->
    rvalid && $stable(rdata) && $stable(rresp));

  // RESET
  a_ports_close_on_entry :
  assert property (@(posedge clk) reset_done && !rst_n |=>
    !awready && !wready && !arready && !bvalid && !rvalid);

  a_ports_closed_on_exit :
  assert property (@(posedge clk) reset_done && !rst_n ##1 rst_n |=>
    (!awready && !wready && !arready && !bvalid && !rvalid) [*2]);

  a_stream_closed_in_reset :
  assert property (@(posedge clk) reset_done && !rst_n [*3] |=> !out_valid && !out_strobe && !irq);

endmodule
