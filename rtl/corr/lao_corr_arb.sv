// Round-robin arbiter from the channel dump buffers to the dump stream.
module lao_corr_arb
  import lao_pkg::*;
#(
  parameter int unsigned NUM_BUFFERS = 24
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic  [NUM_BUFFERS-1:0] buf_full,
  input  dump_t [NUM_BUFFERS-1:0] buf_dump,
  output logic  [NUM_BUFFERS-1:0] buf_take,
  output logic                    out_valid,
  input  logic                    out_ready,
  output dump_t                   out_dump
);

  // GRANT
  logic [NUM_BUFFERS-1:0] above_last;  // buffers after the last grant
  logic [NUM_BUFFERS-1:0] request_high;
  logic [NUM_BUFFERS-1:0] grant;
  logic                   advance;

  assign advance = !out_valid || out_ready;
  assign request_high = buf_full & above_last;
  assign grant        = (|request_high) ? request_high & (~request_high + 1'b1)
                                        : buf_full & (~buf_full + 1'b1);
  assign buf_take = advance ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_last <= '0;
    end else if (advance && |buf_full) begin
      above_last <= ~(grant | (grant - 1'b1));
    end
  end

  // OUTPUT REGISTER
  dump_t selected;

  always_comb begin
    selected = '0;
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      selected |= grant[b] ? buf_dump[b] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= |buf_full;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && |buf_full) begin
      out_dump <= selected;
    end
  end

endmodule
