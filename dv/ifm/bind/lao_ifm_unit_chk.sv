// Assertions on the switch of each unit's settings at the tagged sample, and on each cascade hop.
module lao_ifm_switch_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n_unit,  // the unit's registered reset
    input logic             valid,       // a sample passes the point of the switch
    input logic             apply,       // and carries the apply tag
    input logic [WIDTH-1:0] staged,
    input logic [WIDTH-1:0] active
);

  // Nothing is checked before the first reset, because the reset stages start from any value.
  bit reset_done = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n_unit) reset_done <= 1'b1;
  end

  a_switch_on_tag :
  assert property (@(posedge clk) reset_done && rst_n_unit && valid && apply |=>
    !rst_n_unit || active == $past(staged));

  a_hold_without_tag :
  assert property (@(posedge clk) reset_done && rst_n_unit && !(valid && apply) |=>
    !rst_n_unit || $stable(active));

endmodule

module lao_ifm_cascade_chk
  import lao_ifm_pkg::*;
(
    input logic  clk,
    input logic  rst_n,  // port reset of the stage
    input logic  up_valid,
    input tags_t up_tags,
    input logic  up_engaged,
    input logic  down_valid,
    input tags_t down_tags,
    input logic  down_engaged,
    input logic  down_reset
);

  // The stage sees the port reset two edges late, as in the top-level checker.
  bit          reset_done = 1'b0;
  logic        rst_d1;
  logic        rst_d2;
  logic        alive;
  int unsigned live = 0;
  logic        last_engaged;

  always_ff @(posedge clk) begin
    rst_d1 <= rst_n;
    rst_d2 <= rst_d1;
    if (rst_d2 === 1'b0) reset_done <= 1'b1;
  end

  assign alive = reset_done && rst_d2 === 1'b1;

  always_ff @(posedge clk) begin
    if (!alive) live <= 0;
    else if (live < LAT_NOTCH + 4) live <= live + 1;
  end

  // engaged state after the last sample that left the stage
  always_ff @(posedge clk) begin
    if (!alive) last_engaged <= 1'b0;
    else if (down_valid) last_engaged <= down_engaged;
  end

  a_stage_one_per_input :
  assert property (@(posedge clk) live > LAT_NOTCH |-> down_valid == $past(up_valid, LAT_NOTCH));

  a_stage_tags_carried :
  assert property (@(posedge clk) live > LAT_NOTCH && down_valid |->
    down_tags == $past(up_tags, LAT_NOTCH));

  a_engaged_prefix :
  assert property (@(posedge clk) live > LAT_NOTCH && down_valid && down_engaged |->
    $past(up_engaged, LAT_NOTCH));

  a_disengage_resets_later :
  assert property (@(posedge clk) live > LAT_NOTCH && down_valid && last_engaged &&
    !down_engaged |->
    down_reset);

endmodule
