// Behavioural model of a PDK register file macro with one read and one write port.
module lao_rf_macro_model #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 46,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem                                                 [DEPTH];
  logic             fresh;  // rdata_out holds the word of the last read

  // Random data stands in for the output after a cycle without a read, which the PDK leaves
  // undefined, so that a user that relies on it fails in two-state runs as well.
  function automatic logic [WIDTH-1:0] garbage();
    logic [WIDTH+31:0] bits;
    for (int i = 0; i < WIDTH; i += 32) bits[i+:32] = $urandom();
    return bits[WIDTH-1:0];
  endfunction

  // WRITE
  // A set mask bit writes its data bit.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // READ
  // The word is sampled at the clock edge, before a write of the same edge lands, as in the PDK's
  // own model.
  always_ff @(posedge rclk) begin
    fresh <= ren_in;
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else if (fresh) begin
      rdata_out <= garbage();
    end
  end

endmodule
