// Registered copy of the reset port, one per unit, so that the port drives a single flop.
module lao_reset #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n
);

  // The stages are not reset themselves. After power-up they hold any value until rst_n_in has
  // been low for STAGES cycles.
  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk) begin
    stage_q <= {stage_q[STAGES-2:0], rst_n_in};
  end

  assign rst_n = stage_q[STAGES-1];

endmodule
