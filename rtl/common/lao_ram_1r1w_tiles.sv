// One-read one-write array built from a grid of PDK register file macros, with their own read timing.
module lao_ram_1r1w_tiles #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,  // valid only in the cycle after a read
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  import lao_ram_pkg::*;

  // GRID
  localparam int unsigned MACRO = rf_choice(DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH = rf_depth(MACRO);
  localparam int unsigned TILE_WIDTH = rf_width(MACRO);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = tiles(DEPTH, TILE_DEPTH);
  localparam int unsigned COLS = tiles(WIDTH, TILE_WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned GRID_W = COLS * TILE_WIDTH;

  logic [      ROW_W-1:0] read_row;
  logic [      ROW_W-1:0] write_row;
  logic [TILE_ADDR_W-1:0] tile_raddr;
  logic [TILE_ADDR_W-1:0] tile_waddr;
  logic [     GRID_W-1:0] grid_wdata;
  logic [     GRID_W-1:0] grid_rdata [ROWS];
  logic [       ROWS-1:0] row_re;
  logic [       ROWS-1:0] row_we;

  assign {read_row, tile_raddr}  = (ROW_W + TILE_ADDR_W)'(raddr);
  assign {write_row, tile_waddr} = (ROW_W + TILE_ADDR_W)'(waddr);
  assign grid_wdata              = GRID_W'(wdata);

  // The write mask is held at all ones, so every bit of the word is written.
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign row_re[r] = re && (read_row == ROW_W'(r));
    assign row_we[r] = we && (write_row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      case (MACRO)
        0: begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re[r]),
              .raddr_in (tile_raddr),
              .rdata_out(grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we[r]),
              .waddr_in (tile_waddr),
              .wdata_in (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end
        default:
        begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_re[r]),
              .raddr_in (tile_raddr),
              .rdata_out(grid_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we[r]),
              .waddr_in (tile_waddr),
              .wdata_in (grid_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end
      endcase
    end
  end

  // READ ROW
  if (ROWS > 1) begin : g_rows
    logic [ROW_W-1:0] data_row;

    always_ff @(posedge clk) begin
      if (re) begin
        data_row <= read_row;
      end
    end

    assign rdata = grid_rdata[data_row][WIDTH-1:0];
  end else begin : g_one_row
    assign rdata = grid_rdata[0][WIDTH-1:0];
  end

endmodule
