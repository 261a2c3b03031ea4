// Single-port RAM with a one-cycle read, tiled from PDK macros above the flop limit.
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

  // STORAGE
  // Not reset, so unwritten words read as X or as the random start state. A read happens on en
  // without we, and rdata holds its word in every other cycle.
  localparam bit USE_MACRO = (DEPTH * WIDTH) > lao_ram_pkg::FLOP_BITS;

  if (USE_MACRO) begin : g_macro

    // The macro output is undefined after an idle cycle and after a write, so the last word read
    // is kept beside it.
    logic             read_q;
    logic [WIDTH-1:0] tile_rdata;
    logic [WIDTH-1:0] held;

    lao_ram_sp_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(tile_rdata)
    );

    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (read_q) begin
        held <= tile_rdata;
      end
    end

    assign rdata = read_q ? tile_rdata : held;

  end else begin : g_array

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
