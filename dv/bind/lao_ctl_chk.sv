// Assertions on the control unit's ports and completion rules.
module lao_ctl_chk
  import lao_pkg::*;
#(
    parameter int unsigned NUM_CH = 24
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_unit,  // registered copy inside the unit

    // AXI4-LITE
    input logic        awvalid,
    input logic        awready,
    input logic        wready,
    input logic        arvalid,
    input logic        arready,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,

    // AXI4-STREAM
    input logic        tvalid,
    input logic        tready,
    input logic [63:0] tdata,
    input logic        tlast,

    // NCO UNIT
    input logic        req_valid,
    input logic        req_ready,
    input nco_req_t    req,
    input logic        rsp_valid,
    input nco_rsp_t    rsp,
    input logic        commit_valid,
    input nco_commit_t commit,
    input logic        tload_issued,

    // DUMPS AND LOOP SETTINGS
    // Only the header fields of a dump are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                   dump_fire,
    input dump_t                  dump,
    input logic                   loop_stage_valid,
    input logic      [CHAN_W-1:0] loop_stage_chan,
    input loop_cfg_t              loop_stage_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // COMMANDS AND COMPLETIONS
    input logic                                queue_pop,
    input logic              [CHAN_W-1:0]      queue_pop_chan,
    input logic              [NUM_CH-1:0][2:0] queue_count,
    input logic              [NUM_CH-1:0]      cpl_hit,
    input logic              [NUM_CH-1:0]      cpl_valid,
    input logic              [NUM_CH-1:0]      cpl_take,
    input lao_ctl_pkg::cpl_t [NUM_CH-1:0]      cpl,
    input logic                                status_pick,
    input logic                                status_fits,

    // EVALUATOR
    input lao_ctl_pkg::chan_view_t [NUM_CH-1:0] view,
    input logic                   [CHAN_W-1:0] eval_cur,
    input lao_ctl_pkg::ev_state_e              ev_state,
    input lao_ctl_pkg::wait_e                  rsp_kind,
    input logic                                visit,
    input logic                   [CHAN_W-1:0] visit_chan,
    input logic                                head_req,
    input logic                   [CHAN_W-1:0] head_chan,
    input logic                                head_read,
    input logic                   [CHAN_W-1:0] head_read_chan,

    // CODE OWNERSHIP
    input logic [NUM_CH-1:0] code_idle,
    input logic [NUM_CH-1:0] code_busy,

    // ACQUISITION AND TIME LOAD
    input logic              acq_req_valid,
    input logic              acq_req_ready,
    input acq_req_t          acq_req,
    input logic              acq_cancel_valid,
    input logic              acq_cancel_ready,
    input logic [CHAN_W-1:0] acq_cancel_chan,
    input logic              acq_res_valid,
    input logic              acq_res_ready,
    input acq_res_t          acq_res,
    input logic              acq_rec_valid,
    input logic [      31:0] acq_count,
    input logic              time_load
);

  // RESET
  a_handshakes_low_in_reset:
  assert property (@(posedge clk) !rst_n_unit |-> !awready && !wready && !arready && !tvalid)
  else $error("ready or tvalid high during reset");

  // AXI4-LITE HANDSHAKES
  a_awvalid_held_until_taken:
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else $error("write address withdrawn before it was taken");

  a_arvalid_held_until_taken:
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else $error("read address withdrawn before it was taken");

  a_bresp_stable_until_taken:
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("write response changed before it was taken");

  a_rdata_stable_until_taken:
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("read data changed before it was taken");

  // no new write is opened while its response is pending
  a_no_write_taken_during_response:
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !awready && !wready)
  else $error("write taken while a response was pending");

  // AXI4-STREAM
  logic [7:0] word_count;
  logic [7:0] record_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_count <= '0;
      record_len <= '0;
    end else if (tvalid && tready) begin
      if (word_count == '0) record_len <= tdata[55:48];
      word_count <= tlast ? '0 : word_count + 1'b1;
    end
  end

  a_tdata_stable_until_taken:
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("stream word changed before it was taken");

  a_record_header_valid:
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid && word_count == '0 |-> tdata[55:48] != '0 &&
                                                 tlast == (tdata[55:48] == 8'd1))
  else $error("bad record header");

  a_tlast_on_record_end:
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid && word_count != '0 |-> tlast == (word_count + 1'b1 == record_len))
  else $error("tlast not on the last word of the record");

  // NCO ANSWER BOUND
  logic [       4:0] rsp_wait;
  logic              rsp_pending;
  logic [CHAN_W-1:0] rsp_chan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_pending <= 1'b0;
      rsp_wait    <= '0;
      rsp_chan    <= '0;
    end else if (req_valid && req_ready) begin
      rsp_pending <= 1'b1;
      rsp_wait    <= '0;
      rsp_chan    <= req.chan;
    end else if (rsp_pending && rsp_valid && rsp.chan == rsp_chan) begin
      rsp_pending <= 1'b0;
    end else if (rsp_pending) begin
      rsp_wait <= rsp_wait + 1'b1;
    end
  end

  a_nco_answer_within_bound:
  assert property (@(posedge clk) disable iff (!rst_n) rsp_pending |-> rsp_wait < 5'(NCO_RSP_BOUND))
  else $error("NCO answer later than its bound");

  a_nco_request_stable_until_taken:
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid &&
                                                       $stable(
      req
  ))
  else $error("NCO request changed before it was taken");

  // COMPLETIONS
  // The evaluator itself holds a command that has left its queue while it waits to send an
  // acquisition request or for the answer to a release.
  logic              eval_holds;
  logic [NUM_CH-1:0] in_flight;

  assign eval_holds = ev_state == lao_ctl_pkg::EV_ACQ_REQ ||
                      ((ev_state == lao_ctl_pkg::EV_NCO_REQ || ev_state == lao_ctl_pkg::EV_NCO_RSP) &&
                       rsp_kind == lao_ctl_pkg::WAIT_RELEASE);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic              pop_here;

    assign in_flight[c] = view[c].in_flight;
    logic [       1:0] outstanding;  // commands evaluated and not yet completed
    logic              boundary;
    logic [TIME_W-1:0] boundary_time;

    assign pop_here = queue_pop && queue_pop_chan == CHAN_W'(c);

    always_ff @(posedge clk) begin
      if (!rst_n) outstanding <= '0;
      else outstanding <= outstanding + 2'(pop_here) - 2'(cpl_hit[c]);
    end

    a_completion_has_command:
    assert property (@(posedge clk) disable iff (!rst_n)
                     cpl_hit[c] |-> outstanding != '0 || pop_here)
    else $error("channel %0d: completion with no command", c);

    a_one_command_in_flight:
    assert property (@(posedge clk) disable iff (!rst_n)
                     outstanding + 2'(pop_here) - 2'(cpl_hit[c]) <= 2'd1)
    else $error("channel %0d: a second command evaluated before the first completed", c);

    a_pop_from_filled_queue:
    assert property (@(posedge clk) disable iff (!rst_n)
                     queue_pop && queue_pop_chan == CHAN_W'(c) |-> queue_count[c] != '0)
    else $error("channel %0d: command taken from an empty queue", c);

    a_open_command_held:
    assert property (@(posedge clk) disable iff (!rst_n)
                     outstanding != '0 |-> in_flight[c] || (eval_cur == CHAN_W'(c) && eval_holds))
    else $error("channel %0d: command left its queue and is held nowhere", c);

    a_in_flight_is_open:
    assert property (@(posedge clk) disable iff (!rst_n) in_flight[c] |-> outstanding == 2'd1)
    else $error("channel %0d: command in flight that never left a queue", c);

    a_queue_at_most_four:
    assert property (@(posedge clk) disable iff (!rst_n) queue_count[c] <= 3'd4)
    else $error("channel %0d: queue over four", c);

    // a completion never overwrites one that has not left as a status record
    a_status_not_overwritten:
    assert property (@(posedge clk) disable iff (!rst_n)
                     cpl_hit[c] |-> !cpl_valid[c] || cpl_take[c])
    else $error("channel %0d: status lost", c);

    // retune done only on a commit, with the commit's time
    assign boundary = (commit_valid && commit.chan == CHAN_W'(c) && !commit.failed) ||
                      (rsp_valid && rsp.chan == CHAN_W'(c) && rsp.result == NRSP_COMMITTED);
    assign boundary_time = (commit_valid && commit.chan == CHAN_W'(c)) ? commit.time_at :
                                                                          rsp.time_at;

    logic              hit_q;
    logic              boundary_q;
    logic [TIME_W-1:0] boundary_time_q;

    always_ff @(posedge clk) begin
      hit_q           <= rst_n && cpl_hit[c];
      boundary_q      <= boundary;
      boundary_time_q <= boundary_time;
    end

    a_retune_done_on_commit:
    assert property (@(posedge clk) disable iff (!rst_n)
                     hit_q && cpl[c].op == OP_RETUNE && cpl[c].code == CPL_DONE |->
                     boundary_q && cpl[c].time_at == boundary_time_q)
    else $error("channel %0d: retune done away from its commit", c);
  end

  // SECONDARY WIPE
  // The channel's wipe flag rises only in the cycle after control takes a dump of the channel's
  // generation with its wipe set, or the commit of a start that supplied the secondary phase. A
  // sync report alone never sets it. Staged loop settings mark the phase as supplied only for such
  // a start or once the wipe was seen in the run.
  logic [MAX_CHANNELS-1:0] wipe_seen;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_wipe
    logic             req_here;
    logic             start_phase;  // the last start sent supplied the phase
    logic             start_wipe_q;
    logic             dump_wipe_q;
    logic [GEN_W-1:0] dump_gen_q;
    logic             given;
    logic             taken;

    assign req_here = req_valid && req_ready && req.chan == CHAN_W'(c);
    assign taken = (commit_valid && commit.chan == CHAN_W'(c) && !commit.failed) ||
                   (rsp_valid && rsp.chan == CHAN_W'(c) && rsp.result == NRSP_COMMITTED);
    assign given = start_wipe_q || (dump_wipe_q && dump_gen_q == view[c].gen);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_phase  <= 1'b0;
        start_wipe_q <= 1'b0;
        dump_wipe_q  <= 1'b0;
        wipe_seen[c] <= 1'b0;
      end else begin
        if (req_here) start_phase <= req.kind == NREQ_START && req.cfg.sec_valid;
        start_wipe_q <= taken && start_phase;
        dump_wipe_q  <= dump_fire && dump.chan == CHAN_W'(c) && dump.sec_wipe;
        if (req_here && (req.kind == NREQ_START || req.kind == NREQ_RELEASE)) wipe_seen[c] <= 1'b0;
        else if (given) wipe_seen[c] <= 1'b1;
      end
      dump_gen_q <= dump.gen;
    end

    a_wipe_rises_on_applied_wipe:
    assert property (@(posedge clk) disable iff (!rst_n) $rose(view[c].sec_wipe) |-> given)
    else $error("channel %0d: secondary wipe flag set without a wiped dump or a phased start", c);

    a_wipe_off_when_stopped:
    assert property (@(posedge clk) disable iff (!rst_n)
                     view[c].state != ST_PULL_IN && view[c].state != ST_TRACKING |->
                     !view[c].sec_wipe)
    else $error("channel %0d: secondary wipe flag set on a stopped channel", c);
  end

  if (NUM_CH < MAX_CHANNELS) begin : g_wipe_unused
    assign wipe_seen[MAX_CHANNELS-1:NUM_CH] = '0;
  end

  a_staged_phase_given:
  assert property (@(posedge clk) disable iff (!rst_n)
                   loop_stage_valid && loop_stage_data.sec_valid |->
                   req_valid && req.chan == loop_stage_chan &&
                   (req.kind == NREQ_START ? req.cfg.sec_valid : wipe_seen[loop_stage_chan]))
  else $error("channel %0d: loop settings staged with a secondary phase never given",
              loop_stage_chan);

  // CODE WRITE GATE
  // From the cycle after the evaluation of a command begins until the channel is IDLE again with
  // nothing in flight and the evaluator gone, the gate stays closed. The code loader checks the
  // gate in the cycle after it takes a burst's address, which is the first cycle of code_busy, so
  // a burst accepted whole starts with code_busy rising while code_idle is high.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_gate
    logic visit_here;
    logic served;
    logic idle_again;
    logic evaluated;  // an evaluation has begun and the channel is not IDLE again
    logic busy_q;

    assign visit_here = visit && visit_chan == CHAN_W'(c);
    assign served     = ev_state != lao_ctl_pkg::EV_IDLE && eval_cur == CHAN_W'(c);
    assign idle_again = view[c].state == ST_IDLE && !view[c].in_flight && !served;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        evaluated <= 1'b0;
        busy_q    <= 1'b0;
      end else begin
        busy_q <= code_busy[c];
        if (visit_here) evaluated <= 1'b1;
        else if (idle_again) evaluated <= 1'b0;
      end
    end

    a_no_burst_open_at_evaluation:
    assert property (@(posedge clk) disable iff (!rst_n) visit_here |-> !code_busy[c])
    else $error("channel %0d: evaluation began during a code burst", c);

    a_gate_closed_while_evaluated:
    assert property (@(posedge clk) disable iff (!rst_n) evaluated && !idle_again |-> !code_idle[c])
    else $error("channel %0d: code write gate open after its evaluation began", c);

    a_no_code_write_while_evaluated:
    assert property (@(posedge clk) disable iff (!rst_n)
                     code_busy[c] && !busy_q && code_idle[c] |-> !(evaluated && !idle_again))
    else $error("channel %0d: code burst accepted after its evaluation began", c);
  end

  a_status_record_fits:
  assert property (@(posedge clk) disable iff (!rst_n) status_pick |-> status_fits)
  else $error("status record written without room");

  // TIME LOAD DURING A SEARCH
  logic [NUM_CH-1:0] res_answers;  // the result taken now answers the channel's search

  // A search runs from the cycle after its request is taken to the take of its result. A time load
  // pulse in that span, or in the cycle of the take, forbids the handoff start and makes the
  // completion a failure with reason 7. A range error completes as rejected and is left out.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_tload
    logic             searching;
    logic [TAG_W-1:0] search_tag;
    logic             loaded;
    logic             res_here;
    logic             no_handoff;

    assign res_here = acq_res_valid && acq_res_ready && acq_res.chan == CHAN_W'(c) && searching &&
                      acq_res.tag == search_tag;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        searching  <= 1'b0;
        loaded     <= 1'b0;
        no_handoff <= 1'b0;
      end else begin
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

    assign res_answers[c] = res_here;

    a_no_handoff_after_time_load:
    assert property (@(posedge clk) disable iff (!rst_n)
                     req_valid && req.chan == CHAN_W'(c) && req.kind == NREQ_START |-> !no_handoff)
    else $error("channel %0d: handoff start after a time load during the search", c);

    a_time_load_fails_acquire:
    assert property (@(posedge clk) disable iff (!rst_n)
                     cpl_hit[c] && no_handoff |=> cpl[c].code == CPL_FAILED &&
                     cpl[c].reason == RSN_TIME_LOAD)
    else $error("channel %0d: acquire met by a time load did not fail with reason 7", c);
  end

  // RESULT RECORDS
  // A taken result is sent and counted exactly when it answers the search of its channel. One
  // that the cancel of its search arrived too late to stop is discarded.
  a_record_of_answered_result:
  assert property (@(posedge clk) disable iff (!rst_n)
                   acq_res_valid && acq_res_ready |=>
                   acq_rec_valid == $past(|res_answers) &&
                   acq_count == $past(acq_count) + 32'($past(|res_answers)))
  else $error("acquisition record or count of a result does not follow its search");

  // The code write gate has no term for the visit cycle and relies on the queued command instead.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_visit_queued
    a_visit_with_command_queued:
    assert property (@(posedge clk) disable iff (!rst_n)
                     visit && visit_chan == CHAN_W'(c) |-> queue_count[c] != '0)
    else $error("channel %0d: visited with an empty command queue", c);
  end

  // The queue reads a head one cycle after it is asked for. A head is asked for only in a queue
  // that holds a command, and the entry the evaluator checks is the head of its own channel.
  a_head_of_filled_queue:
  assert property (@(posedge clk) disable iff (!rst_n) head_req |-> queue_count[head_chan] != '0)
  else $error("channel %0d: head asked for in an empty command queue", head_chan);

  a_entry_from_own_head:
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev_state == lao_ctl_pkg::EV_ENTRY |->
                   $past(head_read) && $past(head_read_chan) == eval_cur)
  else $error("channel %0d: entry taken without a read of its head", eval_cur);

  // A loaded sample issued while a start is being decided, after its check read time_now, must
  // keep the start from reaching the NCO unit.
  logic load_after_check;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_after_check <= 1'b0;
    end else if (ev_state == lao_ctl_pkg::EV_IDLE || ev_state == lao_ctl_pkg::EV_ENTRY) begin
      load_after_check <= 1'b0;
    end else if (tload_issued && (ev_state == lao_ctl_pkg::EV_CHECK ||
                                  ev_state == lao_ctl_pkg::EV_DECIDE ||
                                  ev_state == lao_ctl_pkg::EV_RES)) begin
      load_after_check <= 1'b1;
    end
  end

  a_no_start_after_checked_load:
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req.kind == NREQ_START |-> !load_after_check)
  else $error("channel %0d: start requested after a loaded sample that followed its check", req.chan);

endmodule
