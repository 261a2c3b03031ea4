// Behavioural model of a PDK single-port RAM macro without a write mask.
module lao_sp_macro_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem                                              [DEPTH];
  logic             fresh;  // rd_out holds the word of the last read

  // The PDK states read data only for the cycle after a read. Random data stands in for every
  // other cycle, so that a user that relies on the output then fails in two-state runs as well.
  function automatic logic [WIDTH-1:0] garbage();
    logic [WIDTH+31:0] bits;
    for (int i = 0; i < WIDTH; i += 32) bits[i+:32] = $urandom();
    return bits[WIDTH-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    fresh <= ce_in && !we_in;
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else if (fresh) begin
      rd_out <= garbage();
    end
  end

endmodule
