// Formal harness of the loop datapath sequencer that bounds the cycles from a dump at the queue head
// to its update.
module lao_trk_bound_fv
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned UPD_BUDGET   = 400,  // cycles from the head to the update
    localparam int unsigned ADDR_W       = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic                              reset_pick,
    input logic                              arrive,
    input dump_t                             arrive_dump,
    input loop_cfg_t                         cfg_data,
    input trk_state_t                        state_rdata,
    input logic       [SEC_MAX-1:0]          sec_rsp_data
);

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // QUEUE HEAD
  // A dump arrives at the head when it is empty and stays until it is popped.
  logic  head_valid;
  dump_t head;
  logic  head_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_pop) begin
      head_valid <= 1'b0;
    end else if (!head_valid && arrive) begin
      head_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!head_valid && arrive) begin
      head <= arrive_dump;
    end
  end

  // NEIGHBOUR RULES
  // Control commits secondary lengths of 1 to 128 chips.
  always_comb begin
    for (int k = 0; k < NUM_CODES; k++) begin
      assume (cfg_data.sec_len[k] != '0 && cfg_data.sec_len[k] <= SECLEN_W'(SEC_MAX));
    end
  end

  // SECONDARY CODE READ
  // The code memory answers two cycles after the request, as the replica unit does.
  logic             sec_req_valid;
  logic [CHAN_W-1:0] sec_req_chan;
  logic [       1:0] sec_req_code;
  logic [       1:0] sec_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) sec_pipe <= '0;
    else sec_pipe <= {sec_pipe[0], sec_req_valid};
  end

  // DUT
  // Unused results of the datapath are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  logic [CHAN_W-1:0] cfg_chan;
  logic              state_re;
  logic [ADDR_W-1:0] state_raddr;
  logic              state_we;
  logic [ADDR_W-1:0] state_waddr;
  trk_state_t        state_wdata;
  logic              upd_valid;
  upd_t              upd;
  logic              rpt_valid;
  report_t           rpt;
  logic              sym_valid;
  symbol_t           sym;

  lao_trk_core #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_valid   (head_valid),
      .head         (head),
      .head_pop     (head_pop),
      .cfg_chan     (cfg_chan),
      .cfg_data     (cfg_data),
      .state_re     (state_re),
      .state_raddr  (state_raddr),
      .state_rdata  (state_rdata),
      .state_we     (state_we),
      .state_waddr  (state_waddr),
      .state_wdata  (state_wdata),
      .sec_req_valid(sec_req_valid),
      .sec_req_chan (sec_req_chan),
      .sec_req_code (sec_req_code),
      .sec_rsp_valid(sec_pipe[1]),
      .sec_rsp_data (sec_rsp_data),
      .upd_valid    (upd_valid),
      .upd          (upd),
      .rpt_valid    (rpt_valid),
      .rpt          (rpt),
      .sym_valid    (sym_valid),
      .sym          (sym)
  );

  // CYCLES PER DUMP
  logic [9:0] head_age;
  logic       head_updated;

  always_ff @(posedge clk) begin
    if (!rst_n || !head_valid || head_pop) begin
      head_age     <= '0;
      head_updated <= 1'b0;
    end else begin
      if (upd_valid) head_updated <= 1'b1;
      if (!head_updated && !upd_valid) head_age <= head_age + 1'b1;
    end
  end

  a_update_within_head_bound :
  assert property (@(posedge clk) !rst_n || head_age <= 10'(UPD_BUDGET));

  // REACHABILITY
  // A cover search does not reach this depth in time, so the reach task checks the negation to the
  // same depth and must fail.
`ifdef REACH_AS_FAILURE
  a_reach_late_update_after_search :
  assert property (@(posedge clk) !(rst_n && upd_valid && upd.sync && head_age >= 10'd200));
`else
  c_late_update_after_search :
  cover property (@(posedge clk) rst_n && upd_valid && upd.sync && head_age >= 10'd200);
`endif

endmodule
