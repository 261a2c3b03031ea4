// Formal harness of the loop CORDIC that bounds its magnitude for every tap sum.
module lao_trk_cordic_fv
  import lao_pkg::*;
  import lao_trk_pkg::*;
(
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic       reset_pick,
    input logic       in_valid,
    input logic [2:0] in_tag,
    input sum_t       in_vec
);

  localparam int unsigned NUM_STAGES = CORDIC_STAGES;
  localparam logic [MAG_W-1:0] MAG_LIMIT = MAG_W'(1) << (MAG_W - 1);  // the discriminator's bound

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // DUT
  logic                    out_valid;
  logic [             2:0] out_tag;
  logic signed [ANG_W-1:0] out_phi;
  logic [       MAG_W-1:0] out_mag;

  lao_trk_cordic #(
      .ID_W(3)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_vec   (in_vec),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_phi  (out_phi),
      .out_mag  (out_mag)
  );

  // MAGNITUDE BOUND
  a_magnitude_bound :
  assert property (@(posedge clk) first || !out_valid || out_mag < MAG_LIMIT);

  // REACHABILITY
  // The CORDIC gain takes a full-scale tap sum past 2^40, above any input.
  c_magnitude_above_input :
  cover property (@(posedge clk) !first && out_valid && out_mag >= (MAG_W'(1) << SUM_W));

  // INDUCTION HELPERS
  // Stage s holds x in [0, B(s)] and y in [-B(s), B(s)], where B(0) = 2^39 and a micro-rotation
  // adds at most B(s) >> s to x, plus one for the floor of a negative shift. B(14) is below 2^42.
  function automatic logic [MAG_W-1:0] stage_bound(input int unsigned stage);
    logic [MAG_W-1:0] bound;
    bound = MAG_W'(1) << (SUM_W - 1);
    for (int unsigned s = 0; s < stage; s++) bound = bound + (bound >> s) + MAG_W'(1);
    return bound;
  endfunction

  for (genvar s = 0; s <= NUM_STAGES; s++) begin : g_stage
    localparam logic [MAG_W-1:0] BOUND = stage_bound(s);

    logic                    valid;
    logic signed [MAG_W-1:0] x;
    logic signed [MAG_W-1:0] y;

    assign valid = u_cordic.valid[s];
    assign x     = u_cordic.x[s];
    assign y     = u_cordic.y[s];

    a_x_bound :
    assert property (@(posedge clk)
        first || !valid || (x >= 0 && x <= $signed(BOUND)));

    a_y_bound :
    assert property (@(posedge clk)
        first || !valid || (y >= -$signed(BOUND) && y <= $signed(BOUND)));
  end

endmodule
