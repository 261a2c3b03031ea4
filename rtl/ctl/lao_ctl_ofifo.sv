// Output record FIFO in RAM and the AXI4-Stream master.
module lao_ctl_ofifo #(
    parameter  int unsigned DEPTH   = 512,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic               write_valid,
    input  logic [       63:0] write_data,
    input  logic               write_last,
    output logic [COUNT_W-1:0] free,

    lao_axis_if.master axis
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [ ADDR_W-1:0]       write_ptr;
  logic [ ADDR_W-1:0]       read_ptr;
  logic [COUNT_W-1:0]       stored;
  logic                     read_issue;
  logic                     read_pending;
  logic [       64:0]       read_data;

  // SKID BUFFER
  // Two words after the RAM cover its read latency, so the stream can take a word every cycle.
  logic [        1:0][64:0] buffer;
  logic                     buffer_write;
  logic                     buffer_read;
  logic [        1:0]       buffer_count;
  logic                     pop;

  assign pop        = axis.tvalid && axis.tready;
  assign read_issue = stored != '0 && (buffer_count + 2'(read_pending) - 2'(pop)) < 2'd2;
  assign free       = COUNT_W'(DEPTH) - stored;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      stored       <= '0;
      read_pending <= 1'b0;
      buffer_write <= 1'b0;
      buffer_read  <= 1'b0;
      buffer_count <= '0;
    end else begin
      if (write_valid) write_ptr <= write_ptr + 1'b1;
      if (read_issue) read_ptr <= read_ptr + 1'b1;
      stored       <= stored + COUNT_W'(write_valid) - COUNT_W'(read_issue);
      read_pending <= read_issue;
      if (read_pending) buffer_write <= !buffer_write;
      if (pop) buffer_read <= !buffer_read;
      buffer_count <= buffer_count + 2'(read_pending) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) buffer[buffer_write] <= read_data;
  end

  lao_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(65)
  ) u_ram (
      .clk  (clk),
      .re   (read_issue),
      .raddr(read_ptr),
      .rdata(read_data),
      .we   (write_valid),
      .waddr(write_ptr),
      .wdata({write_last, write_data})
  );

  assign axis.tvalid = rst_n && buffer_count != '0;
  assign axis.tdata  = buffer[buffer_read][63:0];
  assign axis.tlast  = buffer[buffer_read][64];

endmodule
