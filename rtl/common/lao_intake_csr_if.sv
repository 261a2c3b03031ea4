// Intake settings and status seen through the register file.
interface lao_intake_csr_if;
  import lao_pkg::*;

  localparam int unsigned HIST_BINS = 8;

  logic [3:0]                   dc_shift;      // 0 disables DC removal
  logic [2:0]                   rq_shift;      // requantization right shift
  logic [4:0]                   hist_log2;     // window of 2^n samples, 8 to 24
  logic                         overrun_clear; // pulse, clears flag and counter
  logic                         soft_strobe;   // pulse, software measurement strobe
  logic                         time_load;     // pulse, next sample takes the loaded time
  logic                         overrun;       // sticky
  logic [31:0]                  overrun_count;
  logic [HIST_BINS-1:0][31:0]   hist_bin;      // last complete window
  logic [31:0]                  hist_seq;      // windows completed
  logic                         hist_done;     // pulse, a window completed
  logic signed [15:0]           dc_i;          // DC estimates, 1/256 LSB
  logic signed [15:0]           dc_q;

  modport ctl(output dc_shift, output rq_shift, output hist_log2, output overrun_clear,
              output soft_strobe, output time_load,
              input overrun, input overrun_count, input hist_bin, input hist_seq, input hist_done,
              input dc_i, input dc_q);
  modport intake(input dc_shift, input rq_shift, input hist_log2, input overrun_clear,
                 input soft_strobe, input time_load,
                 output overrun, output overrun_count, output hist_bin, output hist_seq,
                 output hist_done, output dc_i, output dc_q);
endinterface
