// Registered copy of the reset port, one per unit, so that the port drives a single flop.
module lao_reset #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n,
  output logic port_open  // handshake gate, from the stages only
);

  // The stages are not reset themselves. After power-up they hold any value until rst_n_in has
  // been low for STAGES cycles.
  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk) begin
    stage_q <= {stage_q[STAGES-2:0], rst_n_in};
  end

  assign rst_n = stage_q[STAGES-1];

  // The ports close one cycle after the edge that first samples rst_n_in low, from the first stage,
  // so that no path runs from the reset port to an output port. A transfer completing at that edge
  // is taken by logic that is not yet in reset.
  assign port_open = &stage_q;

endmodule
