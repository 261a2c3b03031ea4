// Formal harness of the NCO unit's request and answer path, one engine.
module lao_nco_fv
  import lao_pkg::*;
(
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic                  reset_pick,
    input logic                  smp_valid,
    input smp_t                  smp,
    input logic                  smp_meas,
    input logic                  smp_tload,
    input logic                  req_valid,
    input nco_req_t              req,
    input logic     [TIME_W-1:0] time_load_value,
    input logic     [CHAN_W-1:0] meas_rd_chan,
    input logic                  upd_valid,
    input upd_t                  upd_word,
    input logic                  track_pick
);

  localparam int unsigned NUM_ENGINES = 1;
  localparam int unsigned OPEN_W = 4;

  // RESET
  // The unit registers its reset twice, so the harness follows the registered copy. Its checks
  // start once that copy has been low, because the reset stages start from any value.
  logic first = 1'b1;
  logic rst_port;
  logic rst_n;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_port = !first && !reset_pick;
  assign rst_n    = u_nco.rst_n_q && reset_seen;

  always_ff @(posedge clk) begin
    if (!u_nco.rst_n_q) reset_seen <= 1'b1;
  end

  // DUT
  lao_sample_if smp_bus ();
  lao_slot_if #(.NUM_ENGINES(NUM_ENGINES)) slot_bus ();
  lao_nco_ctl_if ctl_bus ();
  lao_upd_if upd_bus ();

  assign smp_bus.valid           = smp_valid;
  assign smp_bus.smp             = smp;
  assign smp_bus.meas            = smp_meas;
  assign smp_bus.tload           = smp_tload;
  assign ctl_bus.req_valid       = req_valid;
  assign ctl_bus.req             = req;
  assign ctl_bus.time_load_value = time_load_value;
  assign ctl_bus.meas_rd_chan    = meas_rd_chan;
  assign upd_bus.valid           = upd_valid;
  assign upd_bus.upd             = upd_word;

  lao_nco #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_nco (
      .clk     (clk),
      .rst_n   (rst_port),
      .smp_in  (smp_bus),
      .slot_out(slot_bus),
      .ctl     (ctl_bus),
      .upd     (upd_bus)
  );

  logic     accept;
  logic     rsp_valid;
  nco_rsp_t rsp;

  assign accept    = req_valid && ctl_bus.req_ready;
  assign rsp_valid = ctl_bus.rsp_valid;
  assign rsp       = ctl_bus.rsp;

  // OPEN REQUESTS
  logic [OPEN_W-1:0] open;

  always_ff @(posedge clk) begin
    if (!rst_n) open <= '0;
    else open <= open + OPEN_W'(accept) - OPEN_W'(rsp_valid);
  end

  a_rsp_requested :
  assert property (@(posedge clk) !rst_n || !rsp_valid || open != '0 || accept);

  a_open_range :
  assert property (@(posedge clk) !rst_n || 32'(open) <= NCO_RSP_BOUND);

  // TRACKED REQUEST
  // One accepted request, picked freely, must be answered in order, with its channel, within
  // NCO_RSP_BOUND cycles of its acceptance.
  logic              tracking;
  logic              tracked_done;
  logic [CHAN_W-1:0] tracked_chan;
  logic [OPEN_W-1:0] ahead;
  logic [       3:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_done <= 1'b0;
    end else begin
      if (tracking) begin
        age <= age + 1'b1;
        if (rsp_valid) begin
          if (ahead == '0) begin
            tracking     <= 1'b0;
            tracked_done <= 1'b1;
          end else begin
            ahead <= ahead - 1'b1;
          end
        end
      end
      if (!tracking && !tracked_done && accept && track_pick) begin
        tracking     <= 1'b1;
        tracked_chan <= req.chan;
        ahead        <= open - OPEN_W'(rsp_valid);
        age          <= 4'd1;
      end
    end
  end

  a_answer_chan :
  assert property (@(posedge clk)
      !rst_n || !tracking || !rsp_valid || ahead != '0 || rsp.chan == tracked_chan);

  a_answer_bound :
  assert property (@(posedge clk) !rst_n || !tracking || 32'(age) <= NCO_RSP_BOUND);

  a_ahead :
  assert property (@(posedge clk) !rst_n || !tracking || ahead < open);

  // REACHABILITY
  c_back_to_back :
  cover property (@(posedge clk) rst_n && accept && rsp_valid && tracking);

  // INDUCTION HELPER
  // The unit answers two cycles after it takes a request, so an open request is either waiting
  // for its engine pick or being answered.
  a_open_answered :
  assert property (@(posedge clk) !rst_n || open == OPEN_W'(u_nco.rsp_pend) + OPEN_W'(rsp_valid));

endmodule
