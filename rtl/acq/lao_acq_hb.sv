// Halfband decimate-by-two stage on the complex capture stream.
module lao_acq_hb #(
    parameter int unsigned IN_W  = 7,
    parameter int unsigned OUT_W = 7
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    in_valid,
    input  logic signed [ IN_W-1:0] in_i,
    input  logic signed [ IN_W-1:0] in_q,
    output logic                    out_valid,
    output logic signed [OUT_W-1:0] out_i,
    output logic signed [OUT_W-1:0] out_q
);

  localparam int unsigned SUM_W = IN_W + 6;

  // Taps -1, 0, 9, 16, 9, 0, -1 over the newest input and six older ones.
  function automatic logic signed [OUT_W-1:0] filter(input logic signed [IN_W-1:0] newest,
                                                     input logic signed [IN_W-1:0] older[6]);
    logic signed [SUM_W-1:0] sum;
    sum = -SUM_W'(newest) + 9 * SUM_W'(older[1]) + 16 * SUM_W'(older[2]) + 9 * SUM_W'(older[3]) -
        SUM_W'(older[5]);
    sum = (sum + SUM_W'(16)) >>> 5;
    return OUT_W'(sum);
  endfunction

  logic signed [IN_W-1:0] history_i[6];
  logic signed [IN_W-1:0] history_q[6];
  logic                   odd;

  // HISTORY
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      odd <= 1'b0;
    end else if (in_valid) begin
      odd <= !odd;
    end
  end

  // The history is cleared at the start of every capture, not by reset.
  always_ff @(posedge clk) begin
    if (clear) begin
      for (int k = 0; k < 6; k++) begin
        history_i[k] <= '0;
        history_q[k] <= '0;
      end
    end else if (in_valid) begin
      history_i[0] <= in_i;
      history_q[0] <= in_q;
      for (int k = 1; k < 6; k++) begin
        history_i[k] <= history_i[k-1];
        history_q[k] <= history_q[k-1];
      end
    end
  end

  // DECIMATED OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid && odd;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && odd) begin
      out_i <= filter(in_i, history_i);
      out_q <= filter(in_q, history_q);
    end
  end

endmodule
