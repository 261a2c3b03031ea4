// Commands, answers, time control and measurement latches between control and the NCO unit.
interface lao_nco_ctl_if;
  import lao_pkg::*;

  // requests and answers
  logic        req_valid;
  logic        req_ready;
  nco_req_t    req;
  logic        rsp_valid;
  nco_rsp_t    rsp;
  logic        commit_valid;
  nco_commit_t commit;

  // receiver time
  logic [TIME_W-1:0] time_load_value;  // taken by the sample marked at the intake
  logic [TIME_W-1:0] time_now;         // time of the next sample to be issued
  logic              tload_issued;     // pulse, time_now has just taken the loaded time

  // measurement latches
  logic              meas_done;        // pulse, every channel has latched the measurement sample
  logic [TIME_W-1:0] meas_time;        // the measurement sample
  logic [CHAN_W-1:0] meas_rd_chan;
  meas_t             meas_rd_data;     // one cycle after meas_rd_chan

  // per-channel status
  logic [MAX_CHANNELS-1:0] running;
  logic [MAX_CHANNELS-1:0] late_update;  // pulse per channel

  modport ctl(output req_valid, output req, input req_ready, input rsp_valid, input rsp,
              input commit_valid, input commit, output time_load_value,
              input time_now, input tload_issued, input meas_done, input meas_time,
              output meas_rd_chan, input meas_rd_data, input running, input late_update);
  modport nco(input req_valid, input req, output req_ready, output rsp_valid, output rsp,
              output commit_valid, output commit, input time_load_value,
              output time_now, output tload_issued, output meas_done, output meas_time,
              input meas_rd_chan, output meas_rd_data, output running, output late_update);
  modport mon(input req_valid, input req, input req_ready, input rsp_valid, input rsp,
              input commit_valid, input commit, input time_load_value,
              input time_now, input tload_issued, input meas_done, input meas_time,
              input meas_rd_chan, input meas_rd_data, input running, input late_update);
endinterface
