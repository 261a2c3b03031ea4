// Snapshot store of ten 256 x 256 RAMs, written by the capture and read by the replay.
module lao_acq_snap
  import lao_acq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   we,
    input  logic [SNAP_ADDR_W-1:0] waddr,
    input  logic [          255:0] wdata,
    input  logic                   re,
    input  logic [SNAP_ADDR_W-1:0] raddr,
    output logic [          255:0] rdata   // two cycles after re
);

  // Capture and replay never overlap, so the write wins the port without a conflict check.
  logic [SNAP_ADDR_W-1:0] addr;
  logic [            3:0] bank;
  logic [            3:0] read_bank;
  logic                   read_q;
  logic [          255:0] bank_rdata[16];

  assign addr = we ? waddr : raddr;
  assign bank = addr[SNAP_ADDR_W-1:8];

  for (genvar r = 0; r < SNAP_RAMS; r++) begin : g_ram
    lao_ram_sp #(
        .DEPTH(256),
        .WIDTH(256)
    ) u_ram (
        .clk  (clk),
        .en   ((we || re) && (bank == 4'(r))),
        .we   (we),
        .addr (addr[7:0]),
        .wdata(wdata),
        .rdata(bank_rdata[r])
    );
  end

  for (genvar r = SNAP_RAMS; r < 16; r++) begin : g_absent
    assign bank_rdata[r] = '0;
  end

  // READ SELECT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= re && !we;
    end
  end

  always_ff @(posedge clk) begin
    if (re && !we) read_bank <= bank;
    if (read_q) rdata <= bank_rdata[read_bank];
  end

endmodule
