// Registered copy of the reset port, one per unit, so that the port drives a single flop.
module lao_reset #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n,
  output logic port_open  // handshake gate, low from the edge that first samples rst_n_in low
);

  // The stages are not reset themselves. After power-up they hold any value until rst_n_in has
  // been low for STAGES cycles.
  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk) begin
    stage_q <= {stage_q[STAGES-2:0], rst_n_in};
  end

  assign rst_n = stage_q[STAGES-1];

  // The raw input term closes the ports in the cycle in which reset is first sampled, before the
  // registered copy falls.
  assign port_open = rst_n_in && stage_q[STAGES-1];

endmodule
