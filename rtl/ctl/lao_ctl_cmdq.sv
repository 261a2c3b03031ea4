// Per-channel four-entry command queues held in one RAM.
module lao_ctl_cmdq
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter int unsigned NUM_CH = 24
) (
    input logic clk,
    input logic rst_n,

    input logic              push_valid,
    input logic [CHAN_W-1:0] push_chan,
    input cmd_t              push_entry,

    input  logic              read_req,    // head of read_chan, one cycle later
    input  logic [CHAN_W-1:0] read_chan,
    output cmd_t              read_entry,
    input  logic              pop_valid,
    input  logic [CHAN_W-1:0] pop_chan,

    output logic [NUM_CH-1:0][QCNT_W-1:0] count
);

  localparam int unsigned DEPTH = NUM_CH * QUEUE_DEPTH;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [NUM_CH-1:0][QPTR_W-1:0] write_ptr;
  logic [NUM_CH-1:0][QPTR_W-1:0] read_ptr;

  // POINTERS
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic push_here;
    logic pop_here;

    assign push_here = push_valid && push_chan == CHAN_W'(c);
    assign pop_here  = pop_valid && pop_chan == CHAN_W'(c) && count[c] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr[c] <= '0;
        read_ptr[c]  <= '0;
        count[c]     <= '0;
      end else begin
        if (push_here) write_ptr[c] <= write_ptr[c] + 1'b1;
        if (pop_here) read_ptr[c] <= read_ptr[c] + 1'b1;
        count[c] <= count[c] + QCNT_W'(push_here) - QCNT_W'(pop_here);
      end
    end
  end

  // STORAGE
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;

  assign waddr = ADDR_W'(push_chan * QUEUE_DEPTH + write_ptr[push_chan]);
  assign raddr = ADDR_W'(read_chan * QUEUE_DEPTH + read_ptr[read_chan]);

  lao_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(cmd_t))
  ) u_ram (
      .clk  (clk),
      .re   (read_req),
      .raddr(raddr),
      .rdata(read_entry),
      .we   (push_valid),
      .waddr(waddr),
      .wdata(push_entry)
  );

endmodule
