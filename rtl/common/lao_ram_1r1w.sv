// RAM with one read port and one write port and a one-cycle read.
module lao_ram_1r1w #(
  parameter  int unsigned DEPTH  = 64,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [ WIDTH-1:0] rdata,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [ WIDTH-1:0] wdata
);

  // STORAGE
  // Not reset. A read of the word written in the same cycle returns the old contents.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
