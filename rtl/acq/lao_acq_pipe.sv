// Capture and search datapath: front end, snapshot, replay, grid and peak tracker.
module lao_acq_pipe
  import lao_pkg::*;
  import lao_acq_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                abort,
    input  logic [   LEN_W-1:0] code_len,
    input  logic [SECLEN_W-1:0] sec_len,
    input  logic                sec_valid,
    input  logic [         1:0] stages,
    input  logic                code_we,
    input  logic [         7:0] code_addr,
    input  logic                sec_we,
    input  logic                sec_half,
    input  logic [        63:0] code_wdata,
    input  logic                front_arm,
    input  logic [  CARR_W-1:0] mix_word,
    input  logic [        16:0] chip_limit,
    input  logic                smp_take,
    input  smp_t                smp,
    input  logic [  TIME_W-1:0] smp_time,
    input  logic                chip_step,
    output logic                capture_start,
    output logic [  TIME_W-1:0] capture_time,
    output logic                front_done,
    output logic [  NDEC_W-1:0] front_samples,
    input  logic                pass_start,
    input  logic [  CHIP_W-1:0] start_chip,
    input  logic [  FRAC_W-1:0] start_frac,
    input  logic [   SEC_W-1:0] start_sec,
    input  logic [  RATE_W-1:0] rate_dec,
    input  logic [  CARR_W-1:0] bin_word,
    input  logic [  NDEC_W-1:0] num_samples,
    input  logic [   BIN_W-1:0] bin,
    input  logic [         1:0] block,
    input  logic                first_step,
    input  logic                final_step,
    input  logic [ SHIFT_W-1:0] shift,
    output logic                replay_done,
    output logic                grid_busy,
    output logic                cell_valid,
    output logic [  CELL_W-1:0] peak,
    output logic [ DELAY_W-1:0] peak_delay,
    output logic [   BIN_W-1:0] peak_bin,
    output logic [  CELL_W-1:0] second
);

  logic                          snap_we;
  logic        [SNAP_ADDR_W-1:0] snap_waddr;
  logic        [          255:0] snap_wdata;
  logic                          snap_re;
  logic        [SNAP_ADDR_W-1:0] snap_raddr;
  logic        [          255:0] snap_rdata;
  logic                          drain_valid;
  logic signed [      SUM_W-1:0] drain_i;
  logic signed [      SUM_W-1:0] drain_q;
  logic        [     CELL_W-1:0] cell_value;
  logic        [    DELAY_W-1:0] cell_delay;
  logic        [      BIN_W-1:0] cell_bin;

  lao_acq_front u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .arm          (front_arm),
      .abort        (abort),
      .mix_word     (mix_word),
      .stages       (stages),
      .chip_limit   (chip_limit),
      .smp_take     (smp_take),
      .smp          (smp),
      .smp_time     (smp_time),
      .chip_step    (chip_step),
      .capture_start(capture_start),
      .capture_time (capture_time),
      .done         (front_done),
      .num_samples  (front_samples),
      .snap_we      (snap_we),
      .snap_addr    (snap_waddr),
      .snap_wdata   (snap_wdata)
  );

  lao_acq_snap u_snap (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (snap_we),
      .waddr(snap_waddr),
      .wdata(snap_wdata),
      .re   (snap_re),
      .raddr(snap_raddr),
      .rdata(snap_rdata)
  );

  lao_acq_replay u_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .start      (pass_start),
      .start_chip (start_chip),
      .start_frac (start_frac),
      .start_sec  (start_sec),
      .rate       (rate_dec),
      .bin_word   (bin_word),
      .num_samples(num_samples),
      .code_len   (code_len),
      .sec_len    (sec_len),
      .sec_valid  (sec_valid),
      .code_we    (code_we),
      .code_addr  (code_addr),
      .code_wdata (code_wdata),
      .sec_we     (sec_we),
      .sec_half   (sec_half),
      .sec_wdata  (code_wdata),
      .snap_re    (snap_re),
      .snap_raddr (snap_raddr),
      .snap_rdata (snap_rdata),
      .drain_valid(drain_valid),
      .drain_i    (drain_i),
      .drain_q    (drain_q),
      .done       (replay_done)
  );

  lao_acq_grid u_grid (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .pass_start(pass_start),
      .bin       (bin),
      .block     (block),
      .first_step(first_step),
      .final_step(final_step),
      .shift     (shift),
      .in_valid  (drain_valid),
      .in_i      (drain_i),
      .in_q      (drain_q),
      .busy      (grid_busy),
      .cell_valid(cell_valid),
      .cell_value(cell_value),
      .cell_delay(cell_delay),
      .cell_bin  (cell_bin)
  );

  lao_acq_top16 u_top16 (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (front_arm),
      .in_valid  (cell_valid),
      .in_value  (cell_value),
      .in_delay  (cell_delay),
      .in_bin    (cell_bin),
      .peak      (peak),
      .peak_delay(peak_delay),
      .peak_bin  (peak_bin),
      .second    (second)
  );

endmodule
