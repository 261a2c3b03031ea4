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

    input  logic              head_req,    // read the head of head_chan in the next cycle
    input  logic [CHAN_W-1:0] head_chan,
    output logic              read_valid,  // the head of read_chan is read in this cycle
    output logic [CHAN_W-1:0] read_chan,
    output cmd_t              read_entry,  // the head read in the previous cycle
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

  // HEAD READ
  // The read address is a register, loaded one cycle ahead of the read, so the choice of the
  // channel stays off the address pins of the RAM tiles. A head asked for in the cycle its channel
  // is popped is not read: the head moves, and in a queue that the pop empties or that was full it
  // is the word that the next push writes.
  logic [ADDR_W-1:0] raddr;

  always_ff @(posedge clk) begin
    if (!rst_n) read_valid <= 1'b0;
    else read_valid <= head_req && !(pop_valid && pop_chan == head_chan);
    read_chan <= head_chan;
    raddr     <= ADDR_W'(head_chan * QUEUE_DEPTH + read_ptr[head_chan]);
  end

  // STORAGE
  logic [ADDR_W-1:0] waddr;

  assign waddr = ADDR_W'(push_chan * QUEUE_DEPTH + write_ptr[push_chan]);

  lao_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(cmd_t))
  ) u_ram (
      .clk  (clk),
      .re   (read_valid),
      .raddr(raddr),
      .rdata(read_entry),
      .we   (push_valid),
      .waddr(waddr),
      .wdata(push_entry)
  );

endmodule
