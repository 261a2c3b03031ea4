// Noncoherent grid: squared magnitudes added into 65,536 saturating cells by read-modify-write.
module lao_acq_grid
  import lao_acq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      abort,
    input  logic                      pass_start,
    input  logic        [  BIN_W-1:0] bin,
    input  logic        [        1:0] block,
    input  logic                      first_step,  // write instead of add
    input  logic                      final_step,  // feed the peak tracker
    input  logic        [SHIFT_W-1:0] shift,
    input  logic                      in_valid,
    input  logic signed [  SUM_W-1:0] in_i,
    input  logic signed [  SUM_W-1:0] in_q,
    output logic                      busy,
    output logic                      cell_valid,
    output logic        [ CELL_W-1:0] cell_value,
    output logic        [DELAY_W-1:0] cell_delay,
    output logic        [  BIN_W-1:0] cell_bin
);

  localparam int unsigned MAG_W = SUM_W - 1;
  localparam int unsigned LOW_W = 10;
  localparam int unsigned HIGH_W = MAG_W - LOW_W;
  localparam int unsigned SQ_W = 2 * MAG_W;
  localparam int unsigned POWER_W = SQ_W + 1;
  localparam int unsigned DEPTH = 7;
  localparam int unsigned SPLIT_W = SQ_W / 2;  // low half of the power sum

  // Delay index and stage valids travel together down the pipeline.
  logic [DEPTH-1:0] valid_pipe;
  logic [      7:0] index_pipe [DEPTH];
  logic [      7:0] index_in;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || pass_start) begin
      index_in <= '0;
    end else if (in_valid) begin
      index_in <= index_in + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[DEPTH-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    index_pipe[0] <= index_in;
    for (int k = 1; k < DEPTH; k++) index_pipe[k] <= index_pipe[k-1];
  end

  assign busy = in_valid || (valid_pipe != '0);

  // MAGNITUDES
  logic [MAG_W-1:0] mag_i;
  logic [MAG_W-1:0] mag_q;

  always_ff @(posedge clk) begin
    mag_i <= MAG_W'(in_i[SUM_W-1] ? -in_i : in_i);
    mag_q <= MAG_W'(in_q[SUM_W-1] ? -in_q : in_q);
  end

  // SQUARES
  // Each square is split into 11 x 11 partial products to keep a stage within the cycle.
  logic [2*HIGH_W-1:0] high_i, high_q;
  logic [HIGH_W+LOW_W-1:0] cross_i, cross_q;
  logic [2*LOW_W-1:0] low_i, low_q;
  logic [SQ_W-1:0] square_i, square_q;
  logic [POWER_W-1:0] power;
  logic [POWER_W-1:0] scaled;

  always_ff @(posedge clk) begin
    high_i  <= mag_i[MAG_W-1:LOW_W] * mag_i[MAG_W-1:LOW_W];
    cross_i <= mag_i[MAG_W-1:LOW_W] * mag_i[LOW_W-1:0];
    low_i   <= mag_i[LOW_W-1:0] * mag_i[LOW_W-1:0];
    high_q  <= mag_q[MAG_W-1:LOW_W] * mag_q[MAG_W-1:LOW_W];
    cross_q <= mag_q[MAG_W-1:LOW_W] * mag_q[LOW_W-1:0];
    low_q   <= mag_q[LOW_W-1:0] * mag_q[LOW_W-1:0];
  end

  always_ff @(posedge clk) begin
    square_i <= (SQ_W'(high_i) << (2 * LOW_W)) + (SQ_W'(cross_i) << (LOW_W + 1)) + SQ_W'(low_i);
    square_q <= (SQ_W'(high_q) << (2 * LOW_W)) + (SQ_W'(cross_q) << (LOW_W + 1)) + SQ_W'(low_q);
  end

  // The power sum is split over two cycles, low half first.
  logic [       SPLIT_W:0] power_low;
  logic [SQ_W-SPLIT_W-1:0] upper_i;
  logic [SQ_W-SPLIT_W-1:0] upper_q;

  always_ff @(posedge clk) begin
    power_low <= (SPLIT_W + 1)'(square_i[SPLIT_W-1:0]) + (SPLIT_W + 1)'(square_q[SPLIT_W-1:0]);
    upper_i   <= square_i[SQ_W-1:SPLIT_W];
    upper_q   <= square_q[SQ_W-1:SPLIT_W];
  end

  always_ff @(posedge clk) begin
    power[SPLIT_W-1:0] <= power_low[SPLIT_W-1:0];
    power[POWER_W-1:SPLIT_W] <= (POWER_W - SPLIT_W)'(upper_i) + (POWER_W - SPLIT_W)'(upper_q) +
                                (POWER_W - SPLIT_W)'(power_low[SPLIT_W]);
    scaled <= power >> shift;
  end

  // CELL READ
  // The word of 16 cells is read when its first cell enters, and two word buffers let the next
  // word arrive while the current one is still being updated.
  logic [          7:0] row;
  logic [GRID_RAMS-1:0] ram_en;
  logic [GRID_RAMS-1:0] ram_we;
  logic [        255:0] ram_rdata [GRID_RAMS];
  logic                 read_q;
  logic [          3:0] read_ram;
  logic [        255:0] old_word  [        2];
  logic [        255:0] new_word;
  logic                 write_q;
  logic [          3:0] write_ram;

  assign row = {bin, block};

  always_comb begin
    ram_en = '0;
    ram_we = '0;
    if (write_q) begin
      ram_en[write_ram] = 1'b1;
      ram_we[write_ram] = 1'b1;
    end
    if (in_valid && (index_in[3:0] == '0) && !first_step) begin
      ram_en[index_in[7:4]] = 1'b1;
    end
  end

  for (genvar r = 0; r < GRID_RAMS; r++) begin : g_ram
    lao_ram_sp #(
        .DEPTH(256),
        .WIDTH(256)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[r]),
        .we   (ram_we[r]),
        .addr (row),
        .wdata(new_word),
        .rdata(ram_rdata[r])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      read_q <= 1'b0;
    end else begin
      read_q <= in_valid && (index_in[3:0] == '0) && !first_step;
    end
  end

  always_ff @(posedge clk) begin
    read_ram <= index_in[7:4];
    if (read_q) old_word[read_ram[0]] <= ram_rdata[read_ram];
  end

  // CELL UPDATE
  logic [       7:0] update_index;
  logic [CELL_W-1:0] old_cell;
  logic [  CELL_W:0] sum;
  logic [CELL_W-1:0] updated;
  logic              update;

  assign update = valid_pipe[DEPTH-2];
  assign update_index = index_pipe[DEPTH-2];
  assign old_cell = first_step ? '0 : old_word[update_index[4]][CELL_W*update_index[3:0]+:CELL_W];
  assign sum          = (CELL_W + 1)'(old_cell) +
                        ((scaled > POWER_W'(16'hFFFF)) ? (CELL_W + 1)'(16'hFFFF) : (CELL_W + 1)'(scaled));
  assign updated = sum[CELL_W] ? '1 : sum[CELL_W-1:0];

  always_ff @(posedge clk) begin
    if (update) new_word[CELL_W*update_index[3:0]+:CELL_W] <= updated;
    write_ram <= update_index[7:4];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      write_q <= 1'b0;
    end else begin
      write_q <= update && (update_index[3:0] == 4'd15);
    end
  end

  // TRACKER FEED
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      cell_valid <= 1'b0;
    end else begin
      cell_valid <= update && final_step;
    end
  end

  always_ff @(posedge clk) begin
    cell_value <= updated;
    cell_delay <= {block, update_index};
    cell_bin   <= bin;
  end

endmodule
