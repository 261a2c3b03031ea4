// Context of one channel: its state, the command in flight and its completion.
module lao_ctl_chan
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter logic [CHAN_W-1:0] CHAN   = '0,
    parameter bit                ACQ_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // EVALUATOR
    input logic here,
    input action_e action,
    input logic start_fail,  // the start or handoff of this action fails instead
    input logic [3:0] start_fail_reason,
    input logic acq_req_ready,
    input logic acq_cancel_ready,
    input action_arg_t arg,
    input logic [TIME_W-1:0] time_now,
    input logic queue_empty,
    input logic code_hold,  // the evaluator serves this channel in the next cycle

    // EVENTS
    // The event structs are read in part.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     cpl_take,
    input logic                     nco_rsp_valid,
    input nco_rsp_t                 nco_rsp,
    input logic                     nco_commit_valid,
    input nco_commit_t              nco_commit,
    input logic                     acq_ack_valid,
    input logic        [CHAN_W-1:0] acq_ack_chan,
    input logic                     rpt_valid,
    input report_t                  rpt,
    input logic                     dump_fire,
    input logic        [CHAN_W-1:0] dump_chan,
    input logic        [ GEN_W-1:0] dump_gen,
    input logic        [RATE_W-1:0] dump_rate,
    input logic                     dump_wipe,
    /* verilator lint_on UNUSEDSIGNAL */

    output ctx_t ctx,
    output logic cpl_hit,
    output logic lock_hit,
    output logic commit_hit,
    output logic code_idle,
    output logic idle_low_seen
);

  function automatic ctx_t complete(input ctx_t x, input logic [OP_W-1:0] op,
                                    input logic [TAG_W-1:0] tag, input logic [3:0] code,
                                    input logic [3:0] reason, input logic [TIME_W-1:0] now);
    ctx_t y;
    y             = x;
    y.cpl_valid   = 1'b1;
    y.cpl.op      = op;
    y.cpl.tag     = tag;
    y.cpl.code    = code;
    y.cpl.reason  = reason;
    y.cpl.time_at = now;
    y.last_status = {reason, code, op, tag};
    y.fl_valid    = 1'b0;
    return y;
  endfunction

  function automatic ctx_t stop(input ctx_t x);
    ctx_t y;
    y          = x;
    y.state    = ST_IDLE;
    y.locked   = 1'b0;
    y.sec_wipe = 1'b0;
    return y;
  endfunction

  ctx_t        stepped;
  logic [31:0] cpl_count_inc;
  logic [15:0] pull_inc;
  logic        pull_reached;
  logic        commit_here;
  logic        rpt_here;
  logic        rsp_here;
  logic        fire;
  logic        act;

  assign commit_here   = nco_commit_valid && nco_commit.chan == CHAN;
  assign rpt_here      = rpt_valid && rpt.chan == CHAN;
  assign rsp_here      = nco_rsp_valid && nco_rsp.chan == CHAN;

  // Counts are stepped from the registers, so that only a select waits for the events.
  assign cpl_count_inc = ctx.cpl_count + 1'b1;
  assign pull_inc      = ctx.pull_count + 1'b1;
  assign pull_reached  = ctx.pull_count >= ctx.pull_limit;

  // ACTION
  always_comb begin
    case (action)
      A_RELEASED, A_FAIL_RELEASED, A_CANCEL_RESOLVE: fire = rsp_here;
      A_ACQ_SENT:                                    fire = acq_req_ready;
      A_ACQ_CANCEL_SENT:                             fire = acq_cancel_ready;
      default:                                       fire = 1'b1;
    endcase
  end

  assign act = here && fire;

  // NEXT CONTEXT
  // The context is stepped twice, with and without the evaluator's action, and the action's late
  // answer only selects between the two.
  function automatic void step(input logic apply, output ctx_t next, output logic hit_cpl,
                               output logic hit_lock, output logic hit_commit);
    logic cleared;  // the pull-in count restarts in this cycle
    next       = ctx;
    hit_cpl    = 1'b0;
    hit_lock   = 1'b0;
    hit_commit = 1'b0;
    cleared    = 1'b0;

    if (cpl_take) next.cpl_valid = 1'b0;

    if (rsp_here) next.gen = nco_rsp.gen;

    // evaluator
    if (apply) begin
      case (action)
        A_CPL_NEW: begin
          next = complete(next, arg.op, arg.tag, arg.code, arg.reason, time_now);
          hit_cpl = 1'b1;
        end
        A_SUPERSEDE: begin
          // A lock report in the cycle of the visit may have completed the command already.
          if (next.fl_valid) begin
            next = complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now);
            hit_cpl = 1'b1;
          end
        end
        A_ARM: begin
          next.fl_valid     = 1'b1;
          next.fl_op        = arg.op;
          next.fl_tag       = arg.tag;
          next.fl_phase     = PH_ARMED;
          next.fl_mode      = arg.arm_mode;
          next.fl_sec_valid = arg.sec_valid;
          next.fl_handoff   = 1'b0;
          next.fl_start     = arg.start;
          next.pull_count   = '0;
          next.pull_limit   = arg.pull_in;
          cleared           = 1'b1;
          if (arg.start) begin
            next.state        = ST_PULL_IN;
            next.mode         = arg.arm_mode;
            next.locked       = 1'b0;
            next.sec_wipe     = 1'b0;
            next.live_len     = arg.code_len;
            next.live_sec_len = arg.sec_len;
            next.live_rate    = arg.code_rate;
          end
        end
        A_ACQ_SENT: begin
          next.fl_valid   = 1'b1;
          next.fl_op      = OP_ACQUIRE;
          next.fl_tag     = arg.tag;
          next.fl_phase   = PH_ACQ;
          next.fl_mode    = arg.acq_mode;
          next.fl_handoff = 1'b0;
          next.fl_start   = 1'b0;
          next.pull_limit = arg.pull_in;
          next.state      = ST_ACQUIRING;
        end
        A_ACQ_CANCEL_SENT: begin
          next.fl_phase = PH_ACQ_CANCEL;
        end
        A_RELEASED: begin
          next = stop(complete(next, arg.op, arg.tag, CPL_DONE, RSN_NONE, time_now));
          hit_cpl = 1'b1;
        end
        A_FAIL_RELEASED: begin
          if (next.fl_valid) begin
            next = stop(
                complete(next, next.fl_op, next.fl_tag, CPL_FAILED, RSN_LOSS_OF_LOCK, time_now));
            hit_cpl = 1'b1;
          end
        end
        A_CANCEL_RESOLVE: begin
          if (next.fl_valid) begin
            if (next.fl_phase == PH_ARMED &&
                (nco_rsp.result == NRSP_COMMITTED || (commit_here && !nco_commit.failed))) begin
              // the armed item took effect before the cancel reached it
              hit_commit  = 1'b1;
              next.state  = ST_PULL_IN;
              next.locked = 1'b0;
              next.mode   = next.fl_mode;
              if (next.fl_start) next.sec_wipe = next.fl_sec_valid;
              if (next.fl_op == OP_RETUNE || next.fl_handoff) begin
                next = complete(
                    next,
                    next.fl_op,
                    next.fl_tag,
                    CPL_DONE,
                    RSN_NONE,
                    commit_here ? nco_commit.time_at : nco_rsp.time_at
                );
              end else begin
                next = complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now);
              end
            end else if (next.fl_phase == PH_ARMED) begin
              if (next.fl_start) next = stop(next);
              next = complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now);
            end else begin
              next = complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now);
            end
            hit_cpl = 1'b1;
          end
        end
        A_RES_REJECT: begin
          next = stop(complete(next, next.fl_op, next.fl_tag, CPL_REJECTED, RSN_RANGE, time_now));
          hit_cpl = 1'b1;
        end
        A_RES_FAIL: begin
          next =
              stop(complete(next, next.fl_op, next.fl_tag, CPL_FAILED, RSN_NO_DETECTION, time_now));
          hit_cpl = 1'b1;
        end
        A_RES_TLOAD: begin
          next = stop(complete(next, next.fl_op, next.fl_tag, CPL_FAILED, RSN_TIME_LOAD, time_now));
          hit_cpl = 1'b1;
        end
        A_HANDOFF: begin
          next.fl_phase     = PH_ARMED;
          next.fl_handoff   = 1'b1;
          next.fl_start     = 1'b1;
          next.fl_sec_valid = 1'b0;
          next.state        = ST_PULL_IN;
          next.mode         = next.fl_mode;
          next.locked       = 1'b0;
          next.sec_wipe     = 1'b0;
          next.live_len     = arg.code_len;
          next.live_sec_len = arg.sec_len;
          next.live_rate    = arg.code_rate;
        end
        default: ;
      endcase
    end

    // commit notices
    if (commit_here) begin
      next.gen = nco_commit.gen;
      if (!(apply && action == A_CANCEL_RESOLVE) && next.fl_valid && next.fl_phase == PH_ARMED) begin
        if (nco_commit.failed) begin
          if (next.fl_start) begin
            next = stop(
                complete(
                    next, next.fl_op, next.fl_tag, CPL_FAILED, RSN_TIME_LOAD, nco_commit.time_at)
            );
            hit_cpl = 1'b1;
          end
        end else begin
          hit_commit  = 1'b1;
          next.state  = ST_PULL_IN;
          next.locked = 1'b0;
          if (next.fl_op == OP_RETUNE || next.fl_handoff) begin
            next = complete(next, next.fl_op, next.fl_tag, CPL_DONE, RSN_NONE, nco_commit.time_at);
            hit_cpl = 1'b1;
          end else begin
            next.mode       = next.fl_mode;
            next.fl_phase   = PH_PULL;
            next.pull_count = '0;
            cleared         = 1'b1;
            if (next.fl_start) next.sec_wipe = next.fl_sec_valid;
          end
        end
      end
    end

    // acquisition cancel acknowledged
    if (ACQ_EN && acq_ack_valid && acq_ack_chan == CHAN && next.fl_valid &&
        next.fl_phase == PH_ACQ_CANCEL) begin
      next = stop(complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now));
      hit_cpl = 1'b1;
    end

    // reports of the current generation
    if (rpt_here && rpt.gen == next.gen && is_running(next.state)) begin
      case (rpt.kind)
        RPT_LOCK: begin
          if (next.state == ST_PULL_IN) begin
            next.state = ST_TRACKING;
            next.locked = 1'b1;
            hit_lock = 1'b1;
            if (next.fl_valid && next.fl_phase == PH_PULL && op_is_track(next.fl_op)) begin
              next = complete(next, next.fl_op, next.fl_tag, CPL_DONE, RSN_NONE, time_now);
              hit_cpl = 1'b1;
            end
          end
        end
        RPT_LOSS: begin
          if (next.state == ST_TRACKING) begin
            next.state = ST_PULL_IN;
            next.locked = 1'b0;
            hit_lock = 1'b1;
          end
        end
        RPT_CN0: next.cn0 = rpt.value[15:0];
        default: ;
      endcase
    end

    // dumps of the current generation
    // The wipe flag follows the dumps and not the sync report, because a commit on the boundary
    // of the sync update drops the update.
    if (dump_fire && dump_chan == CHAN && dump_gen == next.gen) begin
      next.live_rate = dump_rate;
      if (dump_wipe && is_running(next.state)) next.sec_wipe = 1'b1;
      if (next.fl_valid && next.fl_phase == PH_PULL && next.pull_limit != '0) begin
        if (!cleared && pull_reached) begin
          next.fl_phase = PH_FAILING;
        end else begin
          next.pull_count = cleared ? 16'd1 : pull_inc;
        end
      end
    end

    // at most one completion a cycle
    if (hit_cpl) next.cpl_count = cpl_count_inc;
  endfunction

  ctx_t next_act;
  ctx_t next_hold;
  logic cpl_act;
  logic cpl_hold;
  logic lock_act;
  logic lock_hold;
  logic commit_act;
  logic commit_hold;

  // A failed start or handoff completes in place of the action. Neither channel is in a state
  // that the events of the cycle complete or run, so the failure is laid over the context
  // stepped without the action.
  ctx_t next_fail;
  logic fail_here;

  assign fail_here = here && start_fail;

  always_comb begin
    step(1'b1, next_act, cpl_act, lock_act, commit_act);
    step(1'b0, next_hold, cpl_hold, lock_hold, commit_hold);
    if (action == A_HANDOFF) begin
      next_fail = stop(complete(next_hold, ctx.fl_op, ctx.fl_tag, CPL_FAILED, start_fail_reason,
                                time_now));
    end else begin
      next_fail = complete(next_hold, arg.op, arg.tag, CPL_FAILED, start_fail_reason, time_now);
    end
    next_fail.cpl_count = cpl_count_inc;

    if (fail_here) begin
      stepped    = next_fail;
      cpl_hit    = 1'b1;
      lock_hit   = lock_hold;
      commit_hit = commit_hold;
    end else begin
      stepped    = act ? next_act : next_hold;
      cpl_hit    = act ? cpl_act : cpl_hold;
      lock_hit   = act ? lock_act : lock_hold;
      commit_hit = act ? commit_act : commit_hold;
    end
  end

  // REGISTERS
  // Only the state and the registers that software reads are reset. The command in flight, the
  // completion and the live settings are read only under fl_valid, cpl_valid or a running state.
  always_ff @(posedge clk) begin
    ctx <= stepped;
    if (!rst_n) begin
      ctx.state       <= ST_IDLE;
      ctx.mode        <= '0;
      ctx.gen         <= '0;
      ctx.locked      <= 1'b0;
      ctx.sec_wipe    <= 1'b0;
      ctx.cn0         <= '0;
      ctx.last_status <= '0;
      ctx.cpl_count   <= '0;
      ctx.fl_valid    <= 1'b0;
      ctx.cpl_valid   <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_idle     <= 1'b1;
      idle_low_seen <= 1'b0;
    end else begin
      // A head read implies a queued command, so the queue count alone keeps code_idle low.
      code_idle     <= stepped.state == ST_IDLE && !stepped.fl_valid && queue_empty && !code_hold;
      idle_low_seen <= !code_idle;
    end
  end

endmodule
