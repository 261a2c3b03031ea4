// Single-port RAM with a one-cycle read, mapped to a PDK macro where one fits.
module lao_ram_sp #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [ WIDTH-1:0] wdata,
  output logic [ WIDTH-1:0] rdata
);

  // MACRO SELECTION
`ifdef SYNTHESIS
  localparam bit USE_MACRO = (DEPTH == 256) && (WIDTH == 256);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    fakeram7_256x256 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
    );
  end else begin : g_array

    // The array is never reset, so unwritten words read as X or as the random start state.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
