// Synchronous FIFO with valid and ready on both sides.
module lao_fifo #(
  parameter  int unsigned DEPTH   = 4,
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,

  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data,

  output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_RAM = (DEPTH * WIDTH) > 4096;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic push;
  logic pop;

  // The input side sees only the registered count, so a full FIFO refuses a word even in a cycle
  // that pops one. This keeps in_ready free of out_ready.
  assign in_ready = (count != COUNT_W'(DEPTH));
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  // OCCUPANCY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] wr_ptr;
    logic [PTR_W-1:0] rd_ptr;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (push) wr_ptr <= next_ptr(wr_ptr);
        if (pop) rd_ptr <= next_ptr(rd_ptr);
      end
    end

    always_ff @(posedge clk) begin
      if (push) mem[wr_ptr] <= in_data;
    end

    assign out_valid = (count != '0);
    assign out_data  = mem[rd_ptr];

  end else begin : g_ram

    // RAM READ AHEAD
    // Words are read out of the RAM into a two-entry buffer ahead of the pop, which covers the
    // one-cycle read latency at one pop per cycle.
    logic [  PTR_W-1:0] wr_ptr;
    logic [  PTR_W-1:0] rd_ptr;
    logic [COUNT_W-1:0] ram_count;
    logic               read;
    logic               read_q;  // read data arrives this cycle
    logic [  WIDTH-1:0] ram_rdata;
    logic [  WIDTH-1:0] buffer                                                             [2];
    logic [        1:0] buffer_count;
    logic               buffer_head;
    logic [        1:0] buffer_after;  // buffer entries after this cycle's arrival and pop

    assign buffer_after = buffer_count + 2'(read_q) - 2'(pop);
    assign read         = (ram_count != '0) && (buffer_after < 2'd2);

    lao_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(rd_ptr),
      .rdata(ram_rdata),
      .we   (push),
      .waddr(wr_ptr),
      .wdata(in_data)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr       <= '0;
        rd_ptr       <= '0;
        ram_count    <= '0;
        read_q       <= 1'b0;
        buffer_count <= '0;
        buffer_head  <= 1'b0;
      end else begin
        if (push) wr_ptr <= next_ptr(wr_ptr);
        if (read) rd_ptr <= next_ptr(rd_ptr);
        if (push != read) ram_count <= push ? ram_count + 1'b1 : ram_count - 1'b1;
        read_q       <= read;
        buffer_count <= buffer_after;
        if (pop) buffer_head <= !buffer_head;
      end
    end

    // The arriving word goes behind the words already buffered.
    always_ff @(posedge clk) begin
      if (read_q) begin
        buffer[buffer_head^buffer_count[0]] <= ram_rdata;
      end
    end

    assign out_valid = (buffer_count != '0);
    assign out_data  = buffer[buffer_head];

  end

endmodule
