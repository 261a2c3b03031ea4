// Assertions on the pulse blanker's stream timing, fill, blanking and duty limit.
module lao_ifm_blank_chk
  import lao_ifm_pkg::*;
#(
    parameter int unsigned LOOKAHEAD = 128
) (
    input logic             clk,
    input logic             rst_n_unit,
    input logic             up_valid,
    input logic             up_apply,
    input logic [PREW-1:0]  staged_pre,
    input logic             shift,      // line shifts, one cycle after up_valid
    input logic             line_full,
    input logic             out_valid1,
    input logic             out_apply1,
    input logic             blank_now,  // decision, one cycle after the shift
    input logic [DUTYW-1:0] duty_count,
    input logic [DUTYW-1:0] duty_max,
    input logic             down_valid,
    input sample_t          down_data,
    input tags_t            down_tags,
    input logic             down_engaged,
    input logic             down_reset_down
);

  // CHECKER RESET
  // The copy taken at the falling edge holds, across each rising edge, the reset value that the
  // unit's flops see there. Nothing is checked before the first reset.
  logic       rst_n_seen;
  bit         reset_done = 1'b0;
  logic       rst_n;
  logic [2:0] run_edges;  // edges since the unit left reset, saturating
  bit         counting = 1'b0;  // run_edges has been cleared by a reset edge

  always @(negedge clk) begin
    rst_n_seen <= rst_n_unit;
    if (!rst_n_unit) reset_done <= 1'b1;
  end

  assign rst_n = rst_n_seen && reset_done;

  always_ff @(posedge clk) begin
    if (reset_done && !rst_n_seen) counting <= 1'b1;
    if (!rst_n) begin
      run_edges <= '0;
    end else if (run_edges != '1) begin
      run_edges <= run_edges + 1'b1;
    end
  end

  // STREAM TIMING
  // The guards sit in the antecedents because disable iff reads current values, which already
  // hold this edge's update.
  a_blank_one_output_per_input :
  assert property (@(posedge clk)
    counting && 32'(run_edges) >= LAT_BLANK |-> down_valid == $past(up_valid, LAT_BLANK))
  else $error("blank_one_output_per_input: down.valid %0b, up.valid %0d cycles before %0b",
              down_valid, LAT_BLANK, $past(up_valid, LAT_BLANK));

  a_blank_quiet_after_reset :
  assert property (@(posedge clk)
    counting && 32'(run_edges) < LAT_BLANK |-> !down_valid)
  else $error("blank_quiet_after_reset: down.valid from a sample taken before the reset");

  a_blank_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid |=> !up_valid ##1 !up_valid)
  else $error("blank_input_spacing: samples closer than three cycles");

  // FILL
  a_blank_fill_leaves_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    shift && !line_full |-> ##(LAT_BLANK - 1) down_valid && down_data == '0 && down_tags == '0)
  else $error("blank_fill_leaves_empty: a fill sample left with data or a tag");

  // BLANKING
  a_blank_leaves_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    blank_now |-> ##(LAT_BLANK - 2) down_valid && down_data == '0)
  else $error("blank_leaves_zero: a blanked sample left as %08h", down_data);

  a_blank_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    shift && !line_full |=> !blank_now)
  else $error("blank_only_when_full: a fill sample was blanked");

  // DUTY LIMIT
  // The limit of an apply is loaded one cycle before the count restarts, so that cycle is left out.
  a_blank_duty_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(out_valid1 && out_apply1) |-> duty_count <= duty_max)
  else $error("blank_duty_bound: duty count %0d over the limit %0d", duty_count, duty_max);

  // SETTINGS
  a_blank_pre_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid && up_apply |-> 32'(staged_pre) <= LOOKAHEAD - 1)
  else $error("blank_pre_range: pre %0d taken with a look-ahead of %0d", staged_pre, LOOKAHEAD);

  a_blank_cascade_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !down_engaged && !down_reset_down)
  else $error("blank_cascade_idle: engaged or reset_down driven by the blanker");

endmodule

// Attaches the checker to every blanker.
bind lao_ifm_blank lao_ifm_blank_chk #(
    .LOOKAHEAD(LOOKAHEAD)
) u_blank_chk (
    .clk            (clk),
    .rst_n_unit     (rst_n_q),
    .up_valid       (up.valid),
    .up_apply       (up.tags.apply),
    .staged_pre     (staged_cfg.pre),
    .shift          (in_valid),
    .line_full      (line_full),
    .out_valid1     (out_valid1),
    .out_apply1     (out_tags1.apply),
    .blank_now      (blank_now),
    .duty_count     (duty_count),
    .duty_max       (duty_max),
    .down_valid     (down_valid),
    .down_data      (down_data),
    .down_tags      (down_tags),
    .down_engaged   (down.engaged),
    .down_reset_down(down.reset_down)
);
