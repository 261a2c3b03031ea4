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
  // Not reset. No user may read the word written in the same cycle, because the register-file
  // timing library does not define it. The formal proofs define LAO_RAM_ARRAY to read every size
  // as a plain array, which their word peeks reach.
`ifdef LAO_RAM_ARRAY
  localparam bit USE_MACRO = 1'b0;
`else
  localparam bit USE_MACRO = (DEPTH * WIDTH) > lao_ram_pkg::FLOP_BITS;
`endif

  if (USE_MACRO) begin : g_macro

    // The register file samples the read word before the write of the same edge lands, as the
    // wrapper needs. Its output is undefined after a cycle without a read, so the last word read
    // is kept beside it.
    logic             read_q;
    logic [WIDTH-1:0] tile_rdata;
    logic [WIDTH-1:0] held;

    lao_ram_1r1w_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(tile_rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );

    always_ff @(posedge clk) begin
      read_q <= re;
      if (read_q) begin
        held <= tile_rdata;
      end
    end

    assign rdata = read_q ? tile_rdata : held;

  end else begin : g_array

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

  end

endmodule
