// Single-port array built from a grid of PDK macros, with the macros' own read timing.
module lao_ram_sp_tiles #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // valid only in the cycle after a read
);

  import lao_ram_pkg::*;

  // GRID
  localparam int unsigned MACRO = sp_choice(DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH = sp_depth(MACRO);
  localparam int unsigned TILE_WIDTH = sp_width(MACRO);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = tiles(DEPTH, TILE_DEPTH);
  localparam int unsigned COLS = tiles(WIDTH, TILE_WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned GRID_W = COLS * TILE_WIDTH;

  logic [      ROW_W-1:0] row;
  logic [TILE_ADDR_W-1:0] tile_addr;
  logic [     GRID_W-1:0] grid_wdata;
  logic [     GRID_W-1:0] grid_rdata [ROWS];
  logic [       ROWS-1:0] row_en;

  assign {row, tile_addr} = (ROW_W + TILE_ADDR_W)'(addr);
  assign grid_wdata       = GRID_W'(wdata);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign row_en[r] = en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      case (MACRO)
        0: begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        1: begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        2: begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        3: begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        4: begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        5: begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        6: begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        7: begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        default:
        begin : g_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_en[r]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      endcase
    end
  end

  // READ ROW
  if (ROWS > 1) begin : g_rows
    logic [ROW_W-1:0] read_row;

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = grid_rdata[read_row][WIDTH-1:0];
  end else begin : g_one_row
    assign rdata = grid_rdata[0][WIDTH-1:0];
  end

endmodule
