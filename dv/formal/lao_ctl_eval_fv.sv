// Formal harness of the command evaluator: one completion for every command taken from a queue, and
// no handoff for a search that a time load met.
module lao_ctl_eval_fv
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter int unsigned NUM_CH = 2
) (
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic                     reset_pick,
    input logic                     push_valid,
    input logic        [CHAN_W-1:0] push_chan,
    input shadow_t     [NUM_CH-1:0] shadow,
    input logic        [NUM_CH-1:0] event_en,
    input logic                     queue_read_valid,
    input logic        [CHAN_W-1:0] queue_read_chan,
    input cmd_t                     queue_entry,
    input logic                     nco_req_ready,
    input logic                     nco_rsp_valid,
    input nco_rsp_t                 nco_rsp,
    input logic                     nco_commit_valid,
    input nco_commit_t              nco_commit,
    input logic        [TIME_W-1:0] time_now,
    input logic                     time_load,
    input logic                     tload_issued,
    input logic        [NUM_CH-1:0] code_busy,
    input logic                     rpt_valid,
    input report_t                  rpt,
    input logic                     dump_fire,
    input logic        [CHAN_W-1:0] dump_chan,
    input logic        [ GEN_W-1:0] dump_gen,
    input logic        [RATE_W-1:0] dump_rate,
    input logic                     acq_req_ready,
    input logic                     acq_cancel_ready,
    input logic                     acq_ack_valid,
    input logic        [CHAN_W-1:0] acq_ack_chan,
    input logic                     acq_res_valid,
    input acq_res_t                 acq_res,
    input logic        [NUM_CH-1:0] cpl_take,
    input logic                     acq_rec_take
);

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // QUEUE COUNTS
  // The register block refuses a CMD write to a full queue, and a pop of an empty queue is ignored
  // as in the queues themselves.
  logic [NUM_CH-1:0][QCNT_W-1:0] queue_count;
  logic                          queue_head_req;
  logic [CHAN_W-1:0]             queue_head_chan;
  logic                          queue_pop;
  logic [CHAN_W-1:0]             queue_pop_chan;
  logic [NUM_CH-1:0]             push_here;
  logic [NUM_CH-1:0]             pop_here;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_queue
    assign push_here[c] = push_valid && push_chan == CHAN_W'(c);
    assign pop_here[c]  = queue_pop && queue_pop_chan == CHAN_W'(c) && queue_count[c] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) queue_count[c] <= '0;
      else queue_count[c] <= queue_count[c] + QCNT_W'(push_here[c]) - QCNT_W'(pop_here[c]);
    end
  end

  // DUT
  logic                          nco_req_valid;
  nco_req_t                      nco_req;
  logic       [NUM_CH-1:0]       code_idle;
  logic                          loop_stage_valid;
  logic       [CHAN_W-1:0]       loop_stage_chan;
  loop_cfg_t                     loop_stage_data;
  logic       [NUM_CH-1:0]       loop_commit;
  logic                          acq_req_valid;
  acq_req_t                      acq_req;
  logic                          acq_cancel_valid;
  logic       [CHAN_W-1:0]       acq_cancel_chan;
  logic       [ TAG_W-1:0]       acq_cancel_tag;
  logic                          acq_res_ready;
  logic       [NUM_CH-1:0]       cpl_valid;
  cpl_t       [NUM_CH-1:0]       cpl;
  logic                          evt_valid;
  event_rec_t                    evt;
  logic                          acq_rec_valid;
  acq_res_t                      acq_rec;
  logic       [ GEN_W-1:0]       acq_rec_gen;
  chan_view_t [NUM_CH-1:0]       view;
  logic                          cpl_event;
  logic                          lock_event;
  logic                          acq_event;
  logic       [       4:0]       acq_queued;
  logic       [      31:0]       acq_count;

  lao_ctl_eval #(
      .NUM_CH(NUM_CH),
      .ACQ_EN(1'b1)
  ) u_eval (
      .clk             (clk),
      .rst_n           (rst_n),
      .shadow          (shadow),
      .event_en        (event_en),
      .queue_count     (queue_count),
      .queue_head_req  (queue_head_req),
      .queue_head_chan (queue_head_chan),
      .queue_read_valid(queue_read_valid),
      .queue_read_chan (queue_read_chan),
      .queue_entry     (queue_entry),
      .queue_pop       (queue_pop),
      .queue_pop_chan  (queue_pop_chan),
      .nco_req_valid   (nco_req_valid),
      .nco_req_ready   (nco_req_ready),
      .nco_req         (nco_req),
      .nco_rsp_valid   (nco_rsp_valid),
      .nco_rsp         (nco_rsp),
      .nco_commit_valid(nco_commit_valid),
      .nco_commit      (nco_commit),
      .time_now        (time_now),
      .time_load       (time_load),
      .tload_issued    (tload_issued),
      .code_idle       (code_idle),
      .code_busy       (code_busy),
      .rpt_valid       (rpt_valid),
      .rpt             (rpt),
      .dump_fire       (dump_fire),
      .dump_chan       (dump_chan),
      .dump_gen        (dump_gen),
      .dump_rate       (dump_rate),
      .loop_stage_valid(loop_stage_valid),
      .loop_stage_chan (loop_stage_chan),
      .loop_stage_data (loop_stage_data),
      .loop_commit     (loop_commit),
      .acq_req_valid   (acq_req_valid),
      .acq_req_ready   (acq_req_ready),
      .acq_req         (acq_req),
      .acq_cancel_valid(acq_cancel_valid),
      .acq_cancel_ready(acq_cancel_ready),
      .acq_cancel_chan (acq_cancel_chan),
      .acq_cancel_tag  (acq_cancel_tag),
      .acq_ack_valid   (acq_ack_valid),
      .acq_ack_chan    (acq_ack_chan),
      .acq_res_valid   (acq_res_valid),
      .acq_res_ready   (acq_res_ready),
      .acq_res         (acq_res),
      .cpl_valid       (cpl_valid),
      .cpl             (cpl),
      .cpl_take        (cpl_take),
      .evt_valid       (evt_valid),
      .evt             (evt),
      .acq_rec_valid   (acq_rec_valid),
      .acq_rec         (acq_rec),
      .acq_rec_gen     (acq_rec_gen),
      .acq_rec_take    (acq_rec_take),
      .view            (view),
      .cpl_event       (cpl_event),
      .lock_event      (lock_event),
      .acq_event       (acq_event),
      .acq_queued      (acq_queued),
      .acq_count       (acq_count)
  );

  // ENVIRONMENT
  // Channel numbers of pushes and acquisition results stay in range, and a status record is taken
  // only while one waits, as the record writer does.
  always_comb begin
    if (rst_n) begin
      assume (32'(push_chan) < NUM_CH);
      assume (!push_valid || queue_count[push_chan] < QCNT_W'(QUEUE_DEPTH));
      assume (32'(acq_res.chan) < NUM_CH);
      assume ((cpl_take & ~cpl_valid) == '0);
    end
  end

  // OPEN COMMANDS
  // A command is open from the cycle it leaves its queue until its completion. One that is
  // rejected leaves and completes in the same cycle.
  logic      [NUM_CH-1:0][1:0] open;
  logic      [NUM_CH-1:0]      cpl_hit;
  ev_state_e                   ev_state;
  logic      [CHAN_W-1:0]      cur;
  logic                        waits_release;  // the evaluator holds a release of cur
  logic                        waits_acq;      // the evaluator holds an acquire of cur
  logic                        evaluating;     // cur's command is being checked
  logic      [NUM_CH-1:0]      answers;        // the result taken now answers the channel's search

  assign cpl_hit  = u_eval.cpl_hit;
  assign ev_state = u_eval.ev_state;
  assign cur      = u_eval.cur;
  assign waits_release = (ev_state == EV_NCO_REQ || ev_state == EV_NCO_RSP) &&
                         u_eval.rsp_kind == WAIT_RELEASE;
  assign waits_acq = ev_state == EV_ACQ_REQ;
  assign evaluating = ev_state == EV_READ || ev_state == EV_ENTRY || ev_state == EV_CHECK ||
                      ev_state == EV_DECIDE;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_open
    logic here;
    logic in_flight;

    assign here      = cur == CHAN_W'(c);
    assign in_flight = u_eval.ctx[c].fl_valid;

    always_ff @(posedge clk) begin
      if (!rst_n) open[c] <= '0;
      else open[c] <= open[c] + 2'(pop_here[c]) - 2'(cpl_hit[c]);
    end

    // no completion without a command, so none is produced twice
    a_completion_has_command :
    assert property (@(posedge clk) !rst_n || !cpl_hit[c] || open[c] + 2'(pop_here[c]) == 2'd1);

    // a new command is taken only once the previous one has completed
    a_one_open :
    assert property (@(posedge clk) !rst_n || open[c] <= 2'd1);

    // an open command is never lost: its channel holds it in flight or the evaluator holds it
    a_open_is_held :
    assert property (@(posedge clk)
        !rst_n || open[c] == '0 || in_flight || (here && (waits_release || waits_acq)));

    // a command in flight is open
    a_in_flight_is_open :
    assert property (@(posedge clk) !rst_n || !in_flight || open[c] == 2'd1);

    // a command is taken only from a queue that holds one
    a_pop_from_filled_queue :
    assert property (@(posedge clk)
        !rst_n || !queue_pop || queue_pop_chan != CHAN_W'(c) || queue_count[c] != '0);

    // a head is asked for only in a queue that holds a command, as the queue's proof assumes
    a_head_of_filled_queue :
    assert property (@(posedge clk)
        !rst_n || !queue_head_req || queue_head_chan != CHAN_W'(c) || queue_count[c] != '0);

    // INDUCTION HELPERS
    a_queue_at_most_four :
    assert property (@(posedge clk) !rst_n || queue_count[c] <= QCNT_W'(QUEUE_DEPTH));

    a_evaluated_is_queued :
    assert property (@(posedge clk) !rst_n || !here || !evaluating || queue_count[c] != '0);

    a_evaluated_not_open :
    assert property (@(posedge clk) !rst_n || !here || !evaluating || open[c] == '0);

    a_evaluated_not_in_flight :
    assert property (@(posedge clk) !rst_n || !here || !evaluating || !in_flight);

    a_held_is_open :
    assert property (@(posedge clk)
        !rst_n || !here || !(waits_release || waits_acq) || open[c] == 2'd1);

    a_held_not_in_flight :
    assert property (@(posedge clk)
        !rst_n || !here || !(waits_release || waits_acq) || !in_flight);

    // REACHABILITY
    c_superseded :
    cover property (@(posedge clk) rst_n && cpl_valid[c] && cpl[c].code == CPL_SUPERSEDED);

    c_rejected :
    cover property (@(posedge clk) rst_n && cpl_valid[c] && cpl[c].code == CPL_REJECTED);

    // a visit whose head was not read ahead
    c_head_read_late :
    cover property (@(posedge clk) rst_n && here && ev_state == EV_READ);

    // a running channel stopped through the NCO unit
    c_released :
    cover property (@(posedge clk) rst_n && here && cpl_hit[c] && u_eval.action == A_RELEASED);

    // TIME LOAD DURING A SEARCH
    // Kept from the ports alone: a load pulse from the cycle after the request is taken up to the
    // take of the result forbids the handoff start, unless the result is a range error.
    logic             searching;
    logic [TAG_W-1:0] search_tag;
    logic             loaded;
    logic             res_here;
    logic             no_handoff;
    logic             load_failed;  // the completion of the last cycle was owed to a load

    assign res_here = acq_res_valid && acq_res_ready && acq_res.chan == CHAN_W'(c) && searching &&
                      acq_res.tag == search_tag;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        searching   <= 1'b0;
        loaded      <= 1'b0;
        no_handoff  <= 1'b0;
        load_failed <= 1'b0;
      end else begin
        load_failed <= cpl_hit[c] && no_handoff;
        if (acq_req_valid && acq_req_ready && acq_req.chan == CHAN_W'(c)) begin
          searching  <= 1'b1;
          search_tag <= acq_req.tag;
          loaded     <= 1'b0;
        end else if (res_here ||
                     (acq_cancel_valid && acq_cancel_ready && acq_cancel_chan == CHAN_W'(c))) begin
          searching <= 1'b0;
        end else if (searching && time_load) begin
          loaded <= 1'b1;
        end

        if (res_here && (loaded || time_load) && !acq_res.range_err) no_handoff <= 1'b1;
        else if (cpl_hit[c]) no_handoff <= 1'b0;
      end
    end

    a_no_start_after_time_load :
    assert property (@(posedge clk)
        !rst_n || !no_handoff ||
        !(nco_req_valid && nco_req.chan == CHAN_W'(c) && nco_req.kind == NREQ_START));

    a_time_load_failure :
    assert property (@(posedge clk)
        !rst_n || !load_failed || (cpl[c].code == CPL_FAILED && cpl[c].reason == RSN_TIME_LOAD));

    a_search_in_flight :
    assert property (@(posedge clk)
        !rst_n || !searching || (in_flight && u_eval.ctx[c].fl_op == OP_ACQUIRE &&
        u_eval.ctx[c].fl_phase == PH_ACQ && u_eval.ctx[c].fl_tag == search_tag));

    a_search_not_at_nco :
    assert property (@(posedge clk)
        !rst_n || !searching || !(here && (ev_state == EV_NCO_REQ || ev_state == EV_NCO_RSP)));

    a_search_load_flag :
    assert property (@(posedge clk) !rst_n || !searching || loaded == u_eval.acq_tload[c]);

    a_refused_handoff_at_result :
    assert property (@(posedge clk)
        !rst_n || !no_handoff || (ev_state == EV_RES && here && u_eval.res_tload_q &&
        u_eval.res_match && !u_eval.res_q.range_err));

    c_time_load_failure :
    cover property (@(posedge clk) rst_n && load_failed);

    assign answers[c] = res_here;

    // the context leaves the search one cycle after the take, in EV_RES
    a_search_is_tracked :
    assert property (@(posedge clk)
        !rst_n || !u_eval.acq_live[c] || (searching && u_eval.ctx[c].fl_tag == search_tag) ||
        (here && ev_state == EV_RES));

    // a result written before the cancel of its search arrived, taken after the cancel
    c_result_of_ended_search :
    cover property (@(posedge clk)
        rst_n && acq_res_valid && acq_res_ready && acq_res.chan == CHAN_W'(c) &&
        u_eval.ctx[c].fl_valid && u_eval.ctx[c].fl_phase == PH_ACQ_CANCEL &&
        u_eval.ctx[c].fl_tag == acq_res.tag);
  end

  // RESULT RECORDS
  // A taken result is sent, counted and signalled exactly when it answers the search of its
  // channel, which is also what decides the acquire's completion.
  logic        taken_q;
  logic        answered_q;
  logic [31:0] count_q;

  always_ff @(posedge clk) begin
    taken_q    <= rst_n && acq_res_valid && acq_res_ready;
    answered_q <= |answers;
    count_q    <= acq_count;
  end

  a_no_result_behind_record :
  assert property (@(posedge clk) !rst_n || !acq_res_ready || !acq_rec_valid);

  a_record_of_answer_only :
  assert property (@(posedge clk)
      !rst_n || !taken_q || (acq_rec_valid == answered_q && acq_event == answered_q &&
      acq_count == count_q + 32'(answered_q)));

  // requests and the result port as the evaluator drives them
  a_acq_request_of_cur :
  assert property (@(posedge clk)
      !rst_n || (acq_req_valid == (ev_state == EV_ACQ_REQ) &&
      (!acq_req_valid || (acq_req.chan == cur && acq_req.tag == u_eval.entry_q.tag))));

  a_acq_cancel_of_cur :
  assert property (@(posedge clk)
      !rst_n || (acq_cancel_valid == (ev_state == EV_ACQ_CANCEL) &&
      (!acq_cancel_valid || acq_cancel_chan == cur)));

  a_nco_request_when_waiting :
  assert property (@(posedge clk) !rst_n || nco_req_valid == (ev_state == EV_NCO_REQ));

  a_result_taken_when_idle :
  assert property (@(posedge clk) !rst_n || !acq_res_ready || ev_state == EV_IDLE);

  a_rr_in_range :
  assert property (@(posedge clk) !rst_n || 32'(u_eval.u_pick.rr_ptr) < NUM_CH);

  a_cur_in_range :
  assert property (@(posedge clk) !rst_n || 32'(cur) < NUM_CH);

endmodule
