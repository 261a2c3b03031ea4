// Assertions on every lao_ram_1r1w instance.
module lao_ram_1r1w_chk #(
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk,
  input logic              re,
  input logic [ADDR_W-1:0] raddr,
  input logic              we,
  input logic [ADDR_W-1:0] waddr
);

  // CHECKER START
  // The wrapper has no reset, and a user's enables hold random values only until the port reset
  // has passed its two registers. Every testbench holds reset from time zero, so the check starts
  // on the eighth edge.
  int unsigned edges = 0;

  always_ff @(posedge clk) begin
    if (edges < 8) edges <= edges + 1;
  end

  // SAME-WORD ACCESS
  // The register-file timing library does not define a read of the word written on the same edge,
  // so no user may issue one, whatever size the wrapper is tiled at.
  a_read_during_write :
  assert property (@(posedge clk) (edges == 8) |-> !(re && we && (raddr == waddr)))
  else $error("lao_ram_1r1w %m: read of word %0d in the cycle it is written", raddr);

  // ADDRESS RANGE
  // A depth that is not a power of two leaves address codes past the last word. An enabled port
  // that names one is fed from a field that was cut or not qualified upstream.
  a_read_in_range :
  assert property (@(posedge clk) (edges == 8) |-> !(re && (32'(raddr) >= DEPTH)))
  else $error("lao_ram_1r1w %m: read of word %0d, past the last word %0d", raddr, DEPTH - 1);

  a_write_in_range :
  assert property (@(posedge clk) (edges == 8) |-> !(we && (32'(waddr) >= DEPTH)))
  else $error("lao_ram_1r1w %m: write of word %0d, past the last word %0d", waddr, DEPTH - 1);

endmodule
