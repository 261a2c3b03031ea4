// Sorted list of the 16 largest grid cells, with the peak and the second peak outside its zone.
module lao_acq_top16
  import lao_acq_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               in_valid,
    input  logic [ CELL_W-1:0] in_value,
    input  logic [DELAY_W-1:0] in_delay,
    input  logic [  BIN_W-1:0] in_bin,
    output logic [ CELL_W-1:0] peak,
    output logic [DELAY_W-1:0] peak_delay,
    output logic [  BIN_W-1:0] peak_bin,
    output logic [ CELL_W-1:0] second
);

  typedef struct packed {
    logic               valid;
    logic [CELL_W-1:0]  value;
    logic [DELAY_W-1:0] delay;
    logic [BIN_W-1:0]   bin;
  } entry_t;

  entry_t                   incoming;
  entry_t                   entries                                             [TOP_ENTRIES];
  logic   [TOP_ENTRIES-1:0] stays;  // kept cell ranks ahead of the incoming one

  // INPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      incoming.valid <= 1'b0;
    end else begin
      incoming.valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    incoming.value <= in_value;
    incoming.delay <= in_delay;
    incoming.bin   <= in_bin;
  end

  // INSERTION
  // An incoming cell goes behind every kept cell of equal or greater value, so the list keeps
  // arrival order among equal values.
  always_comb begin
    for (int p = 0; p < TOP_ENTRIES; p++) begin
      stays[p] = entries[p].valid && (entries[p].value >= incoming.value);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int p = 0; p < TOP_ENTRIES; p++) entries[p].valid <= 1'b0;
    end else if (incoming.valid) begin
      for (int p = 0; p < TOP_ENTRIES; p++) begin
        if (!stays[p]) begin
          if (p == 0) entries[p] <= incoming;
          else if (stays[p-1]) entries[p] <= incoming;
          else entries[p] <= entries[p-1];
        end
      end
    end
  end

  // SECOND PEAK
  // The zone test is registered ahead of the priority pick.
  logic [TOP_ENTRIES-1:0] outside;

  function automatic logic [DELAY_W:0] distance(input logic [DELAY_W-1:0] a,
                                                input logic [DELAY_W-1:0] b);
    return (a > b) ? (DELAY_W + 1)'(a - b) : (DELAY_W + 1)'(b - a);
  endfunction

  function automatic logic [BIN_W:0] bin_distance(input logic [BIN_W-1:0] a,
                                                  input logic [BIN_W-1:0] b);
    return (a > b) ? (BIN_W + 1)'(a - b) : (BIN_W + 1)'(b - a);
  endfunction

  always_ff @(posedge clk) begin
    outside[0] <= 1'b0;
    for (int p = 1; p < TOP_ENTRIES; p++) begin
      outside[p] <= entries[p].valid &&
          ((distance(entries[p].delay, entries[0].delay) > (DELAY_W + 1)'(2)) ||
           (bin_distance(entries[p].bin, entries[0].bin) > (BIN_W + 1)'(1)));
    end
  end

  always_ff @(posedge clk) begin
    peak       <= entries[0].valid ? entries[0].value : '0;
    peak_delay <= entries[0].delay;
    peak_bin   <= entries[0].bin;
    second     <= '0;
    for (int p = TOP_ENTRIES - 1; p > 0; p--) begin
      if (outside[p]) second <= entries[p].value;
    end
  end

endmodule
