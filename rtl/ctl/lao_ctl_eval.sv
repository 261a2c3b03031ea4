// Command evaluator and channel state machines.
module lao_ctl_eval
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter int unsigned NUM_CH = 24,
    parameter bit          ACQ_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // SETTINGS AND QUEUES
    input  shadow_t [NUM_CH-1:0]             shadow,
    input  logic    [NUM_CH-1:0]             event_en,
    input  logic    [NUM_CH-1:0][QCNT_W-1:0] queue_count,
    output logic                             queue_head_req,   // read this head in the next cycle
    output logic    [CHAN_W-1:0]             queue_head_chan,
    input  logic                             queue_read_valid, // a head read is in this cycle
    input  logic    [CHAN_W-1:0]             queue_read_chan,
    input  cmd_t                             queue_entry,      // the head read in the last cycle
    output logic                             queue_pop,
    output logic    [CHAN_W-1:0]             queue_pop_chan,

    // NCO UNIT
    output logic                     nco_req_valid,
    input  logic                     nco_req_ready,
    output nco_req_t                 nco_req,
    input  logic                     nco_rsp_valid,
    input  nco_rsp_t                 nco_rsp,
    input  logic                     nco_commit_valid,
    input  nco_commit_t              nco_commit,
    input  logic        [TIME_W-1:0] time_now,
    input  logic                     time_load,         // CTRL write with TIME_LOAD, one cycle late
    input  logic                     tload_issued,      // pulse, time_now is the loaded time

    // CODE OWNERSHIP
    output logic [NUM_CH-1:0] code_idle,
    input  logic [NUM_CH-1:0] code_busy,

    // LOOP PROCESSOR AND DUMPS
    input  logic                   rpt_valid,
    input  report_t                rpt,
    input  logic                   dump_fire,
    input  logic      [CHAN_W-1:0] dump_chan,
    input  logic      [ GEN_W-1:0] dump_gen,
    input  logic      [RATE_W-1:0] dump_rate,
    input  logic                   dump_wipe,
    output logic                   loop_stage_valid,
    output logic      [CHAN_W-1:0] loop_stage_chan,
    output loop_cfg_t              loop_stage_data,
    output logic      [NUM_CH-1:0] loop_commit,

    // ACQUISITION ENGINE
    output logic                  acq_req_valid,
    input  logic                  acq_req_ready,
    output acq_req_t              acq_req,
    output logic                  acq_cancel_valid,
    input  logic                  acq_cancel_ready,
    output logic     [CHAN_W-1:0] acq_cancel_chan,
    output logic     [ TAG_W-1:0] acq_cancel_tag,
    input  logic                  acq_ack_valid,
    input  logic     [CHAN_W-1:0] acq_ack_chan,
    input  logic                  acq_res_valid,
    output logic                  acq_res_ready,
    // Without the engine only the channel field is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_res_t              acq_res,
    /* verilator lint_on UNUSEDSIGNAL */

    // RECORDS AND STATUS
    output logic       [NUM_CH-1:0] cpl_valid,
    output cpl_t       [NUM_CH-1:0] cpl,
    input  logic       [NUM_CH-1:0] cpl_take,
    output logic                    evt_valid,
    output event_rec_t              evt,
    output logic                    acq_rec_valid,
    output acq_res_t                acq_rec,
    output logic       [ GEN_W-1:0] acq_rec_gen,
    input  logic                    acq_rec_take,
    output chan_view_t [NUM_CH-1:0] view,
    output logic                    cpl_event,
    output logic                    lock_event,
    output logic                    acq_event,
    output logic       [       4:0] acq_queued,
    output logic       [      31:0] acq_count
);

  ctx_t      [NUM_CH-1:0] ctx;

  // EVALUATOR REGISTERS
  ev_state_e              ev_state;
  logic      [CHAN_W-1:0] cur;
  cmd_t                   entry_q;
  shadow_t                shadow_q;
  ctx_t                   cur_ctx_q;
  logic                   check_valid;
  logic                   range_ok;
  wait_e                  rsp_kind;  // request whose answer is awaited
  action_e                action;
  logic      [       3:0] action_code;
  logic      [       3:0] action_reason;
  acq_res_t               res_q;
  logic      [TIME_W-1:0] res_lead_q;  // handoff sample less the time at the result
  logic                   res_tload_q;  // a time load met the search of the result

  function automatic logic [1:0] track_mode(input logic [OP_W-1:0] op);
    return (op == OP_TRACK_E5A) ? MODE_E5A : (op == OP_TRACK_E5B) ? MODE_E5B : MODE_JOINT;
  endfunction

  // JOB SELECTION
  // widened so that a channel number indexes it in every build
  logic   [MAX_CHANNELS-1:0] code_busy_all;
  logic                      take_res;
  logic                      queue_visit;
  logic                      res_open;
  logic   [      NUM_CH-1:0] idle_low_seen;
  logic   [      NUM_CH-1:0] ctx_cpl_valid;
  logic   [      NUM_CH-1:0] ctx_fl_valid;
  phase_e [      NUM_CH-1:0] ctx_fl_phase;
  logic                      pick_cmd;
  logic   [      CHAN_W-1:0] pick_cmd_chan;
  logic                      pick_fail;
  logic   [      CHAN_W-1:0] pick_fail_chan;

  assign code_busy_all = MAX_CHANNELS'(code_busy);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_flags
    assign ctx_cpl_valid[c] = ctx[c].cpl_valid;
    assign ctx_fl_valid[c]  = ctx[c].fl_valid;
    assign ctx_fl_phase[c]  = ctx[c].fl_phase;
  end

  lao_ctl_pick #(
      .NUM_CH(NUM_CH)
  ) u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .queue_count   (queue_count),
      .cpl_valid     (ctx_cpl_valid),
      .fl_valid      (ctx_fl_valid),
      .fl_phase      (ctx_fl_phase),
      .idle_low_seen (idle_low_seen),
      .code_busy     (code_busy),
      .advance       (queue_visit),
      .pick_cmd      (pick_cmd),
      .pick_cmd_chan (pick_cmd_chan),
      .pick_fail     (pick_fail),
      .pick_fail_chan(pick_fail_chan)
  );

  assign take_res = ACQ_EN && res_open && acq_res_valid;
  assign acq_res_ready = res_open;
  assign queue_visit   = ev_state == EV_IDLE && !take_res && !pick_fail && pick_cmd &&
                         !code_busy_all[pick_cmd_chan];

  // RANGE CHECKS
  lao_ctl_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (ev_state == EV_ENTRY),
      .entry       (queue_entry),
      .shadow      (shadow_q),
      .running     (is_running(cur_ctx_q.state)),
      .live_len    (cur_ctx_q.live_len),
      .live_sec_len(cur_ctx_q.live_sec_len),
      .live_rate   (cur_ctx_q.live_rate),
      .time_now    (time_now),
      .out_valid   (check_valid),
      .range_ok    (range_ok)
  );

  // DECISION
  // The classes of the command are registered while the range checks run, which takes at least
  // one cycle after the entry is read, so the decision starts from flops.
  logic reserved;
  logic reserved_d;
  logic running_q;
  logic illegal;
  logic illegal_d;
  logic no_engine;
  logic no_engine_d;
  logic is_release;
  logic is_release_d;
  logic is_acquire;
  logic is_acquire_d;

  assign running_q    = is_running(cur_ctx_q.state);
  assign reserved_d   = entry_q.op < OP_ACQUIRE || entry_q.op > OP_RELEASE || entry_q.cmd_rsvd ||
                        entry_q.flags_rsvd;
  assign illegal_d    = (entry_q.op == OP_ACQUIRE && running_q) ||
                        (entry_q.op == OP_RETUNE && !running_q);
  assign no_engine_d  = entry_q.op == OP_ACQUIRE && !ACQ_EN;
  assign is_release_d = entry_q.op == OP_RELEASE;
  assign is_acquire_d = entry_q.op == OP_ACQUIRE;

  always_ff @(posedge clk) begin
    reserved   <= reserved_d;
    illegal    <= illegal_d;
    no_engine  <= no_engine_d;
    is_release <= is_release_d;
    is_acquire <= is_acquire_d;
  end

  // TIME LOAD AGAINST A START
  // A loaded sample issued after the start was checked and before its request reaches the lane
  // is swept before the start is armed, so the lane would arm it under the new time. The start
  // is failed here instead. The check reads time_now in EV_ENTRY, and the handoff lead at the
  // take, so a pulse in either of those cycles has already moved the time that was checked.
  logic tload_seen;  // a loaded sample was issued since the check
  logic start_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) tload_seen <= 1'b0;
    else if (ev_state == EV_IDLE || ev_state == EV_ENTRY) tload_seen <= 1'b0;
    else if (tload_issued) tload_seen <= 1'b1;
  end

  assign start_stale = !is_acquire && !running_q && (tload_seen || tload_issued);

  // EVALUATOR
  logic      [1:0] arm_mode;
  logic            accept;  // the decision starts a request
  logic            res_match;  // the result answers the acquire in flight
  logic            res_on_time;  // the handoff sample can still be armed
  logic            handoff;  // the result hands the channel off
  ev_state_e       ev_next;  // next state of a busy evaluator, IDLE from IDLE
  ev_state_e       ev_state_d;

  assign res_on_time = lead_in_window(res_lead_q);

  assign arm_mode = (entry_q.op == OP_RETUNE) ? cur_ctx_q.mode : track_mode(entry_q.op);
  assign accept = !reserved && !illegal && !no_engine && !is_release && range_ok;
  assign res_match = cur_ctx_q.fl_valid && cur_ctx_q.fl_op == OP_ACQUIRE &&
                     cur_ctx_q.fl_phase == PH_ACQ && cur_ctx_q.fl_tag == res_q.tag;
  assign handoff = res_match && !res_q.range_err && !res_tload_q && res_q.detected && res_on_time &&
                   !tload_issued;

  always_comb begin
    ev_next = ev_state;
    case (ev_state)
      EV_IDLE:       ev_next = EV_IDLE;
      EV_READ:       ev_next = EV_ENTRY;
      EV_ENTRY:      ev_next = EV_CHECK;
      EV_CHECK:      if (check_valid) ev_next = EV_DECIDE;
      EV_DECIDE: begin
        if (accept && !start_stale) ev_next = is_acquire ? EV_ACQ_REQ : EV_NCO_REQ;
        else if (accept) ev_next = EV_IDLE;
        else if (!reserved && !illegal && is_release && running_q) begin
          ev_next = EV_NCO_REQ;
        end else begin
          ev_next = EV_IDLE;
        end
      end
      EV_END: begin
        if (cur_ctx_q.fl_phase == PH_ARMED) ev_next = EV_NCO_REQ;
        else if (cur_ctx_q.fl_phase == PH_ACQ) ev_next = EV_ACQ_CANCEL;
        else ev_next = EV_IDLE;
      end
      EV_RES:        ev_next = handoff ? EV_NCO_REQ : EV_IDLE;
      EV_NCO_REQ:    if (nco_req_ready) ev_next = EV_NCO_RSP;
      EV_NCO_RSP:    if (nco_rsp_valid && nco_rsp.chan == cur) ev_next = EV_IDLE;
      EV_ACQ_REQ:    if (acq_req_ready) ev_next = EV_IDLE;
      EV_ACQ_CANCEL: if (acq_cancel_ready) ev_next = EV_IDLE;
      default:       ev_next = EV_IDLE;
    endcase
  end

  // HEAD READ
  // The queue RAM takes a registered address, so the head of the picked channel is asked for in
  // the cycle before the evaluator may visit: in every idle cycle and in the last cycle of a job.
  // A visit finds the head it needs in the read of its own cycle when the choice has not changed
  // since; otherwise it spends one cycle in EV_READ, reading the head asked for in the visit cycle.
  // The request is also made when the visit goes to a result, a failure or a command in flight,
  // which keeps the visit off the RAM enable.
  logic head_here;  // the read in progress is the head of the picked channel

  assign queue_head_req  = ev_next == EV_IDLE && pick_cmd;
  assign queue_head_chan = pick_cmd_chan;
  assign head_here       = queue_read_valid && queue_read_chan == pick_cmd_chan;

  // The choice of the next job is kept out of ev_next, which feeds the code write gates.
  always_comb begin
    ev_state_d = ev_next;
    if (ev_state == EV_IDLE) begin
      if (take_res) ev_state_d = EV_RES;
      else if (pick_fail) ev_state_d = EV_NCO_REQ;
      else if (queue_visit) begin
        ev_state_d = ctx[pick_cmd_chan].fl_valid ? EV_END : head_here ? EV_ENTRY : EV_READ;
      end
    end
  end

  // The result port's ready is a flop. It is high only in a cycle that the evaluator spends idle
  // with no acquisition record waiting, so a result is taken exactly where it was before.
  logic acq_rec_next;

  assign acq_rec_next = take_res || (acq_rec_valid && !acq_rec_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_state <= EV_IDLE;
      res_open <= 1'b0;
    end else begin
      ev_state <= ev_state_d;
      res_open <= ACQ_EN && ev_state_d == EV_IDLE && !acq_rec_next;
    end
  end

  // REQUESTS
  // An idle evaluator loads the picked channel into cur, shadow_q and cur_ctx_q in every cycle,
  // whether or not it visits. They are read only in the states after a visit, and the visit term
  // would otherwise sit on the enables of some 400 flops at the end of the pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur              <= '0;
      nco_req_valid    <= 1'b0;
      acq_req_valid    <= 1'b0;
      acq_cancel_valid <= 1'b0;
      loop_stage_valid <= 1'b0;
      rsp_kind         <= WAIT_ARM;
    end else begin
      loop_stage_valid <= 1'b0;

      case (ev_state)
        EV_IDLE: begin
          if (take_res) begin
            cur <= acq_res.chan;
          end else if (pick_fail) begin
            cur           <= pick_fail_chan;
            nco_req_valid <= 1'b1;
            rsp_kind      <= WAIT_FAIL;
          end else begin
            cur <= pick_cmd_chan;
          end
        end

        EV_DECIDE: begin
          if (accept) begin
            if (entry_q.op == OP_ACQUIRE) begin
              acq_req_valid <= 1'b1;
            end else if (!start_stale) begin
              nco_req_valid    <= 1'b1;
              rsp_kind         <= WAIT_ARM;
              loop_stage_valid <= 1'b1;
            end
          end else if (!reserved && !illegal && is_release && running_q) begin
            nco_req_valid <= 1'b1;
            rsp_kind      <= WAIT_RELEASE;
          end
        end

        EV_END: begin
          if (cur_ctx_q.fl_phase == PH_ARMED) begin
            nco_req_valid <= 1'b1;
            rsp_kind      <= WAIT_CANCEL;
          end else if (cur_ctx_q.fl_phase == PH_ACQ) begin
            acq_cancel_valid <= 1'b1;
          end
        end

        EV_RES: begin
          if (handoff) begin
            nco_req_valid    <= 1'b1;
            rsp_kind         <= WAIT_ARM;
            loop_stage_valid <= 1'b1;
          end
        end

        EV_NCO_REQ: begin
          if (nco_req_ready) nco_req_valid <= 1'b0;
        end

        EV_ACQ_REQ: begin
          if (acq_req_ready) acq_req_valid <= 1'b0;
        end

        EV_ACQ_CANCEL: begin
          if (acq_cancel_ready) acq_cancel_valid <= 1'b0;
        end

        default: ;
      endcase
    end
  end

  // REQUEST CONTENTS
  // Written only together with their valids, so they are not reset.
  always_ff @(posedge clk) begin
    case (ev_state)
      EV_IDLE: begin
        if (!take_res && pick_fail) begin
          nco_req <= '{chan: pick_fail_chan, kind: NREQ_RELEASE, cfg: '0};
        end
        if (take_res) begin
          shadow_q  <= shadow[acq_res.chan];
          cur_ctx_q <= ctx[acq_res.chan];
        end else begin
          shadow_q  <= shadow[pick_cmd_chan];
          cur_ctx_q <= ctx[pick_cmd_chan];
        end
      end

      EV_ENTRY: entry_q <= queue_entry;

      EV_DECIDE: begin
        if (accept) begin
          if (entry_q.op == OP_ACQUIRE) begin
            acq_req <= build_acq(cur, shadow_q, entry_q);
          end else begin
            nco_req.chan <= cur;
            nco_req.kind <= (entry_q.op == OP_RETUNE) ? NREQ_RETUNE :
                            running_q ? NREQ_MODE : NREQ_START;
            nco_req.cfg <= build_cfg(shadow_q, entry_q, cur_ctx_q, !running_q, arm_mode);
            loop_stage_chan <= cur;
            loop_stage_data <= build_loop(
                shadow_q,
                cur_ctx_q,
                !running_q,
                running_q ? cur_ctx_q.sec_wipe : entry_q.sec_valid,
                arm_mode
            );
          end
        end else begin
          nco_req <= '{chan: cur, kind: NREQ_RELEASE, cfg: '0};
        end
      end

      EV_END: begin
        if (cur_ctx_q.fl_phase == PH_ARMED) begin
          nco_req <= '{chan: cur, kind: NREQ_CANCEL, cfg: '0};
        end else begin
          acq_cancel_chan <= cur;
          acq_cancel_tag  <= cur_ctx_q.fl_tag;
        end
      end

      EV_RES: begin
        nco_req.chan <= cur;
        nco_req.kind <= NREQ_START;
        nco_req.cfg <= build_cfg(
            shadow_q, handoff_entry(res_q), cur_ctx_q, 1'b1, cur_ctx_q.fl_mode
        );
        loop_stage_chan <= cur;
        loop_stage_data <= build_loop(shadow_q, cur_ctx_q, 1'b1, 1'b0, cur_ctx_q.fl_mode);
      end

      default: ;
    endcase
  end

  assign queue_pop      = ev_state == EV_DECIDE;
  assign queue_pop_chan = cur;

  // ACTIONS
  // The evaluator's effect on the current channel, applied together with the asynchronous
  // events of the same cycle. The action of a state is registered on the edge that enters the
  // state, from the values that the state's own registers take on that edge, so that its decode
  // in every channel context starts from flops. An action that waits for an answer or a ready is
  // applied by the channel in the cycle of that answer, which keeps the answer's own compare off
  // the decode. A start or handoff that a loaded sample issued in its own cycle fails, and a
  // handoff whose sample is no longer in the lead window, are planned as the start or handoff;
  // the failure only selects a completion in the context (start_fail), late in the cycle.
  action_e       action_d;
  logic    [3:0] action_code_d;
  logic    [3:0] action_reason_d;
  action_e       res_action_d;  // action of a result taken in this cycle
  logic          res_answers;  // that result answers the search in flight on its channel
  logic          stale_seen_d;  // a loaded sample was issued since the check of a start
  logic          start_fail;
  logic    [3:0] start_fail_reason;

  assign stale_seen_d = !is_acquire_d && !running_q && (tload_seen || tload_issued);

  always_comb begin
    action_d        = A_NONE;
    action_code_d   = CPL_DONE;
    action_reason_d = RSN_NONE;
    case (ev_state_d)
      EV_DECIDE: begin
        if (reserved_d) begin
          action_d        = A_CPL_NEW;
          action_code_d   = CPL_REJECTED;
          action_reason_d = RSN_RESERVED;
        end else if (illegal_d) begin
          action_d        = A_CPL_NEW;
          action_code_d   = CPL_REJECTED;
          action_reason_d = RSN_ILLEGAL;
        end else if (no_engine_d) begin
          action_d        = A_CPL_NEW;
          action_code_d   = CPL_REJECTED;
          action_reason_d = RSN_NO_ACQ;
        end else if (is_release_d) begin
          action_d = running_q ? A_NONE : A_CPL_NEW;
        end else if (!range_ok) begin
          action_d        = A_CPL_NEW;
          action_code_d   = CPL_REJECTED;
          action_reason_d = RSN_RANGE;
        end else if (stale_seen_d) begin
          action_d        = A_CPL_NEW;
          action_code_d   = CPL_FAILED;
          action_reason_d = RSN_TIME_LOAD;
        end else if (!is_acquire_d) begin
          action_d = A_ARM;
        end
      end
      EV_END: begin
        if (ctx[pick_cmd_chan].fl_phase == PH_PULL) action_d = A_SUPERSEDE;
      end
      EV_RES: action_d = res_action_d;
      EV_NCO_RSP: begin
        case (rsp_kind)
          WAIT_FAIL:    action_d = A_FAIL_RELEASED;
          WAIT_RELEASE: action_d = A_RELEASED;
          WAIT_CANCEL:  action_d = A_CANCEL_RESOLVE;
          default:      action_d = A_NONE;
        endcase
      end
      EV_ACQ_REQ:    action_d = A_ACQ_SENT;
      EV_ACQ_CANCEL: action_d = A_ACQ_CANCEL_SENT;
      default:       action_d = A_NONE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      action        <= A_NONE;
      action_code   <= CPL_DONE;
      action_reason <= RSN_NONE;
    end else begin
      action        <= action_d;
      action_code   <= action_code_d;
      action_reason <= action_reason_d;
    end
  end

  assign start_fail = (action == A_ARM && !running_q && tload_issued) ||
                      (action == A_HANDOFF && (!res_on_time || tload_issued));
  assign start_fail_reason = (action == A_HANDOFF && !res_on_time) ? RSN_HANDOFF_LATE :
                                                                      RSN_TIME_LOAD;

  // CODE WRITE GATE
  // A channel's gate closes in the cycle its command evaluation begins and stays closed while the
  // evaluator serves it. An acquire waiting for the engine has left its queue and is not yet in
  // flight, and without this a burst could start on the code that the search is about to read.
  // The visit cycle needs no term of its own, because only a channel with a queued command is
  // picked and its queue count already holds the gate closed until the decision pops it.
  logic [NUM_CH-1:0] code_hold;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_hold
    assign code_hold[c] = cur == CHAN_W'(c) && ev_next != EV_IDLE;
  end

  // CHANNEL CONTEXTS
  logic        [NUM_CH-1:0] cpl_hit;
  logic        [NUM_CH-1:0] lock_hit;
  logic        [NUM_CH-1:0] commit_hit;
  action_arg_t              arg;

  always_comb begin
    arg.op        = entry_q.op;
    arg.tag       = entry_q.tag;
    arg.code      = action_code;
    arg.reason    = action_reason;
    arg.arm_mode  = arm_mode;
    arg.acq_mode  = entry_q.acq_search[29:28];
    arg.sec_valid = entry_q.sec_valid;
    arg.start     = !running_q;
    arg.pull_in   = shadow_q.pull_in;
    arg.code_len  = shadow_q.code_len;
    arg.sec_len   = shadow_q.sec_len;
    arg.code_rate = (ev_state == EV_RES) ? res_q.code_rate : entry_q.code_rate;
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    lao_ctl_chan #(
        .CHAN  (CHAN_W'(c)),
        .ACQ_EN(ACQ_EN)
    ) u_chan (
        .clk             (clk),
        .rst_n           (rst_n),
        .here            (cur == CHAN_W'(c)),
        .action          (action),
        .start_fail      (start_fail),
        .start_fail_reason(start_fail_reason),
        .acq_req_ready   (acq_req_ready),
        .acq_cancel_ready(acq_cancel_ready),
        .arg             (arg),
        .time_now        (time_now),
        .queue_empty     (queue_count[c] == '0),
        .code_hold       (code_hold[c]),
        .cpl_take        (cpl_take[c]),
        .nco_rsp_valid   (nco_rsp_valid),
        .nco_rsp         (nco_rsp),
        .nco_commit_valid(nco_commit_valid),
        .nco_commit      (nco_commit),
        .acq_ack_valid   (acq_ack_valid),
        .acq_ack_chan    (acq_ack_chan),
        .rpt_valid       (rpt_valid),
        .rpt             (rpt),
        .dump_fire       (dump_fire),
        .dump_chan       (dump_chan),
        .dump_gen        (dump_gen),
        .dump_rate       (dump_rate),
        .dump_wipe       (dump_wipe),
        .ctx             (ctx[c]),
        .cpl_hit         (cpl_hit[c]),
        .lock_hit        (lock_hit[c]),
        .commit_hit      (commit_hit[c]),
        .code_idle       (code_idle[c]),
        .idle_low_seen   (idle_low_seen[c])
    );

    assign cpl_valid[c]        = ctx[c].cpl_valid;
    assign cpl[c]              = ctx[c].cpl;
    assign view[c].state       = ctx[c].state;
    assign view[c].mode        = ctx[c].mode;
    assign view[c].in_flight   = ctx[c].fl_valid;
    assign view[c].gen         = ctx[c].gen;
    assign view[c].sec_wipe    = ctx[c].sec_wipe;
    assign view[c].locked      = ctx[c].locked;
    assign view[c].cn0         = ctx[c].cn0;
    assign view[c].last_status = ctx[c].last_status;
    assign view[c].cpl_count   = ctx[c].cpl_count;
  end

  assign loop_commit = commit_hit;
  assign cpl_event   = |cpl_hit;
  assign lock_event  = |lock_hit;

  // EVENT RECORDS
  logic rpt_current;

  always_comb begin
    rpt_current = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (rpt.chan == CHAN_W'(c)) rpt_current = event_en[c] && rpt.gen == ctx[c].gen;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
    end else begin
      evt_valid <= rpt_valid && rpt_current && rpt.kind != RPT_CN0 && rpt.kind != '0 &&
                   rpt.kind <= RPT_LATE;
    end
    evt.chan    <= rpt.chan;
    evt.gen     <= rpt.gen;
    evt.value   <= rpt.value;
    evt.time_at <= rpt.time_at;
    case (rpt.kind)
      RPT_LOCK: evt.event_code <= EVT_LOCK;
      RPT_LOSS: evt.event_code <= EVT_LOSS;
      RPT_SYNC: evt.event_code <= EVT_SYNC;
      RPT_SIDE: evt.event_code <= EVT_SIDE_PEAK;
      default:  evt.event_code <= EVT_LATE_UPDATE;
    endcase
  end

  // ACQUISITION RECORDS AND STATUS
  // A result that the engine wrote just before the cancel of its search arrived is still taken
  // after the acquire has been ended. It is discarded by its tag with no record, count or
  // interrupt, so that the record follows the same decision as the completion.
  logic res_kept;

  assign res_kept = take_res && res_answers;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_rec_valid <= 1'b0;
      acq_count     <= '0;
      acq_event     <= 1'b0;
    end else begin
      acq_event <= res_kept;
      if (res_kept) begin
        acq_rec_valid <= 1'b1;
        acq_count     <= acq_count + 1'b1;
      end else if (acq_rec_take) begin
        acq_rec_valid <= 1'b0;
      end
    end
  end

  // TIME LOAD DURING A SEARCH
  // A load between the hand-over to the engine and the take moves the receiver time under the
  // capture times and the handoff sample, so the result is failed instead of handed off.
  logic [NUM_CH-1:0] acq_live;
  logic [NUM_CH-1:0] acq_tload;
  logic [NUM_CH-1:0] acq_tload_next;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_tload
    assign acq_live[c] = ctx[c].fl_valid && ctx[c].fl_op == OP_ACQUIRE && ctx[c].fl_phase == PH_ACQ;
    assign acq_tload_next[c] = acq_live[c] && (acq_tload[c] || time_load);

    always_ff @(posedge clk) begin
      if (!rst_n) acq_tload[c] <= 1'b0;
      else acq_tload[c] <= acq_tload_next[c];
    end
  end

  if (ACQ_EN) begin : g_acq_rec
    // widened so that a channel number indexes them in every build
    logic [MAX_CHANNELS-1:0] acq_tload_all;
    logic [MAX_CHANNELS-1:0] acq_live_all;
    logic                    res_tload;

    assign acq_tload_all = MAX_CHANNELS'(acq_tload_next);
    assign acq_live_all  = MAX_CHANNELS'(acq_live);
    assign res_tload     = acq_tload_all[acq_res.chan];
    assign res_answers   = acq_live_all[acq_res.chan] && ctx[acq_res.chan].fl_tag == acq_res.tag;

    always_comb begin
      res_action_d = A_NONE;
      if (res_answers) begin
        if (acq_res.range_err) res_action_d = A_RES_REJECT;
        else if (res_tload) res_action_d = A_RES_TLOAD;
        else if (!acq_res.detected) res_action_d = A_RES_FAIL;
        else res_action_d = A_HANDOFF;
      end
    end

    always_ff @(posedge clk) begin
      if (take_res) begin
        res_q       <= acq_res;
        res_lead_q  <= time_difference(acq_res.time_at, time_now);
        res_tload_q <= res_tload;
        acq_rec     <= acq_res;
        acq_rec_gen <= ctx[acq_res.chan].gen;
      end
    end
  end else begin : g_no_acq_rec
    assign res_action_d = A_NONE;
    assign res_answers  = 1'b0;
    assign res_q        = '0;
    assign res_lead_q   = '0;
    assign res_tload_q  = 1'b0;
    assign acq_rec      = '0;
    assign acq_rec_gen  = '0;
  end

  always_comb begin
    acq_queued = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ctx[c].fl_valid && (ctx[c].fl_phase == PH_ACQ || ctx[c].fl_phase == PH_ACQ_CANCEL)) begin
        acq_queued = acq_queued + 1'b1;
      end
    end
  end

endmodule
