// Magnitude histogram of the requantized samples over windows of 2^n samples.
module lao_intake_hist
  import lao_pkg::*;
#(
  parameter  int unsigned BINS    = 8,
  localparam int unsigned POS_W   = 24,
  localparam int unsigned COUNT_W = POS_W + 2
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   valid,
  input  smp_t                   smp,
  input  logic [POS_W-1:0]       window_last,  // 2^n - 1 from the sample's own HIST_LOG2
  output logic [ BINS-1:0][31:0] hist_bin,
  output logic [     31:0]       hist_seq,
  output logic                   hist_done
);

  logic [ BINS-1:0][COUNT_W-1:0] count;
  logic [ BINS-1:0][COUNT_W-1:0] bank;
  logic [ BINS-1:0][        1:0] increment;
  logic [POS_W-1:0]              position;
  logic [POS_W-1:0]              last;
  logic                          window_open;  // window length latched by its first sample
  logic [POS_W-1:0]              position_now;
  logic [POS_W-1:0]              last_now;
  logic                          window_end;
  logic [      2:0]              bin_i;
  logic [      2:0]              bin_q;

  function automatic logic [2:0] magnitude_bin(input logic signed [SMP_W-1:0] value);
    logic [SMP_W-1:0] magnitude;
    magnitude = value[SMP_W-1] ? SMP_W'(-value) : value;
    return (magnitude > 4'd7) ? 3'd7 : magnitude[2:0];
  endfunction

  // BIN SELECTION
  assign bin_i = magnitude_bin(smp.i);
  assign bin_q = magnitude_bin(smp.q);

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      increment[b] = 2'(bin_i == 3'(b)) + 2'(bin_q == 3'(b));
    end
  end

  // WINDOW
  assign position_now = window_open ? position : '0;
  assign last_now     = window_open ? last : window_last;
  assign window_end   = valid && (position_now == last_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      position    <= '0;
      last        <= '0;
      hist_seq    <= '0;
      hist_done   <= 1'b0;
    end else begin
      hist_done <= window_end;
      if (valid) begin
        window_open <= !window_end;
        position    <= position_now + 1'b1;
        last        <= last_now;
      end
      if (window_end) hist_seq <= hist_seq + 1'b1;
    end
  end

  // COUNTS AND READABLE BANK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      bank  <= '0;
    end else if (valid) begin
      for (int b = 0; b < BINS; b++) begin
        if (window_end) begin
          bank[b]  <= count[b] + COUNT_W'(increment[b]);
          count[b] <= '0;
        end else begin
          count[b] <= count[b] + COUNT_W'(increment[b]);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      hist_bin[b] = 32'(bank[b]);
    end
  end

endmodule
