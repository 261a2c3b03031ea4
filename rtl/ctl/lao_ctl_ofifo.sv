// Output record FIFO in RAM and the AXI4-Stream master.
module lao_ctl_ofifo #(
    parameter  int unsigned DEPTH   = 512,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic port_open, // gates tvalid only

    input  logic               write_valid,
    input  logic [       63:0] write_data,
    input  logic               write_last,
    output logic [COUNT_W-1:0] free,

    lao_axis_if.master axis
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [ ADDR_W-1:0] write_ptr;
  logic [ ADDR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;
  logic               read_issue;
  logic               read_pending;
  logic [       64:0] read_data;

  // OUTPUT STAGE
  // The output register and one skid word cover the RAM read latency, so the stream can take a
  // word every cycle while every stream output comes from a flop.
  logic               out_valid;
  logic [       64:0] out_word;
  logic               skid_valid;
  logic [       64:0] skid_word;
  logic [        1:0] held;
  logic               pop;

  assign axis.tvalid = port_open && out_valid;
  assign axis.tdata  = out_word[63:0];
  assign axis.tlast  = out_word[64];

  assign pop         = axis.tvalid && axis.tready;
  assign held        = 2'(out_valid) + 2'(skid_valid);
  assign read_issue  = stored != '0 && (held + 2'(read_pending) - 2'(pop)) < 2'd2;
  assign free        = COUNT_W'(DEPTH) - stored;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      stored       <= '0;
      read_pending <= 1'b0;
      out_valid    <= 1'b0;
      skid_valid   <= 1'b0;
    end else begin
      if (write_valid) write_ptr <= write_ptr + 1'b1;
      if (read_issue) read_ptr <= read_ptr + 1'b1;
      stored       <= stored + COUNT_W'(write_valid) - COUNT_W'(read_issue);
      read_pending <= read_issue;
      if (pop) begin
        out_valid  <= skid_valid || read_pending;
        skid_valid <= skid_valid && read_pending;
      end else if (read_pending) begin
        out_valid  <= 1'b1;
        skid_valid <= out_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_word <= skid_valid ? skid_word : read_data;
      if (read_pending) skid_word <= read_data;
    end else if (read_pending) begin
      if (out_valid) skid_word <= read_data;
      else out_word <= read_data;
    end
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

endmodule
