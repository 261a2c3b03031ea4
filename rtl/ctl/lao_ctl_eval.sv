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
    output logic                             queue_read,
    output logic    [CHAN_W-1:0]             queue_chan,
    input  cmd_t                             queue_entry,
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
    input  acq_res_t              acq_res,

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

  // CHANNEL CONTEXT
  typedef enum logic [2:0] {
    PH_ARMED      = 3'd0,  // request at the NCO unit, start armed or commit pending
    PH_PULL       = 3'd1,  // track command committed, waiting for lock
    PH_ACQ        = 3'd2,  // acquisition requested
    PH_ACQ_CANCEL = 3'd3,  // acquisition cancel sent, waiting for the ack
    PH_FAILING    = 3'd4   // pull-in limit reached, release pending
  } phase_e;

  typedef struct packed {
    logic [1:0]                         state;
    logic [1:0]                         mode;
    logic [GEN_W-1:0]                   gen;
    logic                               locked;
    logic                               sec_wipe;
    logic [15:0]                        cn0;
    logic [19:0]                        last_status;
    logic [31:0]                        cpl_count;
    logic                               fl_valid;
    logic [OP_W-1:0]                    fl_op;
    logic [TAG_W-1:0]                   fl_tag;
    phase_e                             fl_phase;
    logic [1:0]                         fl_mode;
    logic                               fl_sec_valid;
    logic                               fl_handoff;
    logic                               fl_start;      // start of a stopped channel
    logic [15:0]                        pull_count;
    logic [15:0]                        pull_limit;
    logic [LEN_W-1:0]                   live_len;
    logic [NUM_CODES-1:0][SECLEN_W-1:0] live_sec_len;
    logic [RATE_W-1:0]                  live_rate;
    logic                               cpl_valid;
    cpl_t                               cpl;
  } ctx_t;

  typedef enum logic [3:0] {
    A_NONE,
    A_CPL_NEW,          // complete the command just evaluated
    A_SUPERSEDE,        // complete the command in flight as superseded
    A_ARM,              // start, mode change or retune requested
    A_ACQ_SENT,         // acquisition requested
    A_ACQ_CANCEL_SENT,
    A_RELEASED,         // release answered
    A_FAIL_RELEASED,    // pull-in failure release answered
    A_CANCEL_RESOLVE,   // cancel answered
    A_RES_REJECT,
    A_RES_FAIL,
    A_HANDOFF
  } action_e;

  typedef enum logic [3:0] {
    EV_IDLE,
    EV_ENTRY,
    EV_CHECK,
    EV_DECIDE,
    EV_END,
    EV_RES,
    EV_NCO_REQ,
    EV_NCO_RSP,
    EV_ACQ_REQ,
    EV_ACQ_CANCEL
  } ev_state_e;

  typedef enum logic [1:0] {
    WAIT_ARM,
    WAIT_RELEASE,
    WAIT_FAIL,
    WAIT_CANCEL
  } wait_e;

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
  logic      [CHAN_W-1:0] rr_ptr;

  function automatic logic is_track(input logic [OP_W-1:0] op);
    return op == OP_TRACK_JOINT || op == OP_TRACK_E5A || op == OP_TRACK_E5B;
  endfunction

  function automatic logic [1:0] track_mode(input logic [OP_W-1:0] op);
    return (op == OP_TRACK_E5A) ? MODE_E5A : (op == OP_TRACK_E5B) ? MODE_E5B : MODE_JOINT;
  endfunction

  function automatic logic is_running(input logic [1:0] state);
    return state == ST_PULL_IN || state == ST_TRACKING;
  endfunction

  // JOB SELECTION
  logic [NUM_CH-1:0] idle_low_seen;
  logic [NUM_CH-1:0] cmd_ready;
  logic [NUM_CH-1:0] fail_ready;
  logic              pick_cmd;
  logic [CHAN_W-1:0] pick_cmd_chan;
  logic              pick_fail;
  logic [CHAN_W-1:0] pick_fail_chan;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ready
    assign cmd_ready[c] = queue_count[c] != '0 && !ctx[c].cpl_valid && idle_low_seen[c] &&
                          !code_busy[c] &&
                          !(ctx[c].fl_valid && (ctx[c].fl_phase == PH_ACQ_CANCEL ||
                                                ctx[c].fl_phase == PH_FAILING));
    assign fail_ready[c] = ctx[c].fl_valid && ctx[c].fl_phase == PH_FAILING;
  end

  // round robin from rr_ptr, over a vector widened so that a channel number indexes it in every
  // build
  logic [MAX_CHANNELS-1:0] cmd_ready_all;

  assign cmd_ready_all = MAX_CHANNELS'(cmd_ready);

  always_comb begin
    pick_cmd      = 1'b0;
    pick_cmd_chan = '0;
    for (int n = NUM_CH - 1; n >= 0; n--) begin
      logic [CHAN_W:0] c;
      c = {1'b0, rr_ptr} + (CHAN_W + 1)'(n);
      if (c >= (CHAN_W + 1)'(NUM_CH)) c = c - (CHAN_W + 1)'(NUM_CH);
      if (cmd_ready_all[c[CHAN_W-1:0]]) begin
        pick_cmd = 1'b1;
        pick_cmd_chan = c[CHAN_W-1:0];
      end
    end
    pick_fail      = 1'b0;
    pick_fail_chan = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (fail_ready[c]) begin
        pick_fail      = 1'b1;
        pick_fail_chan = CHAN_W'(c);
      end
    end
  end

  logic take_res;
  logic queue_visit;

  assign take_res      = ACQ_EN && ev_state == EV_IDLE && acq_res_valid && !acq_rec_valid;
  assign acq_res_ready = take_res;
  assign queue_visit   = ev_state == EV_IDLE && !take_res && !pick_fail && pick_cmd;
  assign queue_read    = queue_visit && !ctx[pick_cmd_chan].fl_valid;
  assign queue_chan    = pick_cmd_chan;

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

  // REQUEST BUILDING
  // The builders take whole structs and read only some of their fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_cfg_t build_cfg(input shadow_t s, input cmd_t e, input ctx_t x,
                                          input logic start, input logic [1:0] mode);
    chan_cfg_t cfg;
    cfg               = '0;
    cfg.rep.code_len  = start ? s.code_len : x.live_len;
    cfg.rep.sec_len   = start ? s.sec_len : x.live_sec_len;
    cfg.rep.ratio     = s.ratio;
    cfg.rep.off_fb    = s.off_fb;
    cfg.rep.off_sb    = s.off_sb;
    cfg.rep.off_vel   = s.off_vel;
    cfg.rep.lvl_outer = s.lvl_outer;
    cfg.rep.lvl_inner = s.lvl_inner;
    cfg.n_int         = s.n_int;
    cfg.sync_en       = s.sync_en;
    cfg.data_en       = s.data_en;
    cfg.sec_valid     = e.sec_valid;
    cfg.sec_phase     = e.sec_phase;
    cfg.start_time    = e.start;
    cfg.carr_phase    = e.carr_phase;
    cfg.carr_freq     = e.carr_freq;
    cfg.code_chip     = e.code_chip;
    cfg.code_frac     = e.code_frac;
    cfg.code_rate     = e.code_rate;
    cfg.slew          = (e.op == OP_RETUNE) ? e.slew : '0;
    cfg.mode          = mode;
    return cfg;
  endfunction

  function automatic loop_cfg_t build_loop(input shadow_t s, input ctx_t x, input logic start,
                                           input logic sec_valid, input logic [1:0] mode);
    loop_cfg_t l;
    l.word      = s.loop;
    l.mode      = mode;
    l.n_int     = s.n_int;
    l.n_ext     = s.n_ext;
    l.sync_en   = s.sync_en;
    l.data_en   = s.data_en;
    l.sec_valid = sec_valid;
    l.off_fb    = s.off_fb;
    l.off_sb    = s.off_sb;
    l.ratio     = s.ratio;
    l.sec_len   = start ? s.sec_len : x.live_sec_len;
    return l;
  endfunction

  function automatic cmd_t handoff_entry(input acq_res_t r);
    cmd_t e;
    e           = '0;
    e.op        = OP_ACQUIRE;
    e.start     = r.time_at;
    e.carr_freq = r.carr_freq;
    e.code_chip = r.code_chip;
    e.code_frac = r.code_frac;
    e.code_rate = r.code_rate;
    return e;
  endfunction

  function automatic acq_req_t build_acq(input logic [CHAN_W-1:0] chan, input shadow_t s,
                                         input cmd_t e);
    acq_req_t a;
    logic sideband;
    sideband     = e.acq_search[26];
    a.chan       = chan;
    a.tag        = e.tag;
    a.blocks_m1  = e.acq_search[1:0];
    a.bins_m1    = e.acq_search[13:8];
    a.tcoh_m1    = e.acq_search[17:16];
    a.nnc_m1     = e.acq_search[22:20];
    a.stages     = e.acq_search[25:24];
    a.sideband   = sideband;
    a.mode       = e.acq_search[29:28];
    a.start_chip = e.acq_start;
    a.carr_freq  = e.carr_freq;
    a.bin_step   = e.acq_bin;
    a.code_rate  = e.code_rate;
    a.ratio      = e.acq_ratio;
    a.sec_valid  = e.sec_valid;
    a.sec_phase  = sideband ? e.sec_phase[CODE_BQ] : e.sec_phase[CODE_AQ];
    a.sec_len    = sideband ? s.sec_len[CODE_BQ] : s.sec_len[CODE_AQ];
    a.code_len   = s.code_len;
    return a;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // DECISION
  logic reserved;
  logic running_q;
  logic illegal;
  logic no_engine;

  assign running_q = is_running(cur_ctx_q.state);
  assign reserved  = entry_q.op < OP_ACQUIRE || entry_q.op > OP_RELEASE || entry_q.cmd_rsvd ||
                     entry_q.flags_rsvd;
  assign illegal   = (entry_q.op == OP_ACQUIRE && running_q) ||
                     (entry_q.op == OP_RETUNE && !running_q);
  assign no_engine = entry_q.op == OP_ACQUIRE && !ACQ_EN;

  // EVALUATOR
  logic [1:0] arm_mode;

  assign arm_mode = (entry_q.op == OP_RETUNE) ? cur_ctx_q.mode : track_mode(entry_q.op);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_state         <= EV_IDLE;
      cur              <= '0;
      rr_ptr           <= '0;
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
            cur       <= acq_res.chan;
            res_q     <= acq_res;
            shadow_q  <= shadow[acq_res.chan];
            cur_ctx_q <= ctx[acq_res.chan];
            ev_state  <= EV_RES;
          end else if (pick_fail) begin
            cur           <= pick_fail_chan;
            nco_req_valid <= 1'b1;
            nco_req       <= '{chan: pick_fail_chan, kind: NREQ_RELEASE, cfg: '0};
            rsp_kind      <= WAIT_FAIL;
            ev_state      <= EV_NCO_REQ;
          end else if (queue_visit) begin
            cur       <= pick_cmd_chan;
            rr_ptr    <= (pick_cmd_chan == CHAN_W'(NUM_CH - 1)) ? '0 : pick_cmd_chan + 1'b1;
            shadow_q  <= shadow[pick_cmd_chan];
            cur_ctx_q <= ctx[pick_cmd_chan];
            ev_state  <= ctx[pick_cmd_chan].fl_valid ? EV_END : EV_ENTRY;
          end
        end

        EV_ENTRY: begin
          entry_q  <= queue_entry;
          ev_state <= EV_CHECK;
        end

        EV_CHECK: begin
          if (check_valid) ev_state <= EV_DECIDE;
        end

        EV_DECIDE: begin
          ev_state <= EV_IDLE;
          if (!reserved && !illegal && !no_engine && entry_q.op != OP_RELEASE && range_ok) begin
            if (entry_q.op == OP_ACQUIRE) begin
              acq_req_valid <= 1'b1;
              acq_req       <= build_acq(cur, shadow_q, entry_q);
              ev_state      <= EV_ACQ_REQ;
            end else begin
              nco_req_valid <= 1'b1;
              nco_req.chan <= cur;
              nco_req.kind  <= (entry_q.op == OP_RETUNE) ? NREQ_RETUNE :
                               running_q ? NREQ_MODE : NREQ_START;
              nco_req.cfg <= build_cfg(shadow_q, entry_q, cur_ctx_q, !running_q, arm_mode);
              rsp_kind <= WAIT_ARM;
              loop_stage_valid <= 1'b1;
              loop_stage_chan <= cur;
              loop_stage_data <= build_loop(
                  shadow_q,
                  cur_ctx_q,
                  !running_q,
                  running_q ? cur_ctx_q.sec_wipe : entry_q.sec_valid,
                  arm_mode
              );
              ev_state <= EV_NCO_REQ;
            end
          end else if (!reserved && !illegal && entry_q.op == OP_RELEASE && running_q) begin
            nco_req_valid <= 1'b1;
            nco_req       <= '{chan: cur, kind: NREQ_RELEASE, cfg: '0};
            rsp_kind      <= WAIT_RELEASE;
            ev_state      <= EV_NCO_REQ;
          end
        end

        EV_END: begin
          ev_state <= EV_IDLE;
          if (cur_ctx_q.fl_phase == PH_ARMED) begin
            nco_req_valid <= 1'b1;
            nco_req       <= '{chan: cur, kind: NREQ_CANCEL, cfg: '0};
            rsp_kind      <= WAIT_CANCEL;
            ev_state      <= EV_NCO_REQ;
          end else if (cur_ctx_q.fl_phase == PH_ACQ) begin
            acq_cancel_valid <= 1'b1;
            acq_cancel_chan  <= cur;
            acq_cancel_tag   <= cur_ctx_q.fl_tag;
            ev_state         <= EV_ACQ_CANCEL;
          end
        end

        EV_RES: begin
          ev_state <= EV_IDLE;
          if (cur_ctx_q.fl_valid && cur_ctx_q.fl_op == OP_ACQUIRE &&
              cur_ctx_q.fl_phase == PH_ACQ && cur_ctx_q.fl_tag == res_q.tag &&
              !res_q.range_err && res_q.detected) begin
            nco_req_valid <= 1'b1;
            nco_req.chan <= cur;
            nco_req.kind <= NREQ_START;
            nco_req.cfg <= build_cfg(
                shadow_q, handoff_entry(res_q), cur_ctx_q, 1'b1, cur_ctx_q.fl_mode
            );
            rsp_kind <= WAIT_ARM;
            loop_stage_valid <= 1'b1;
            loop_stage_chan <= cur;
            loop_stage_data <= build_loop(shadow_q, cur_ctx_q, 1'b1, 1'b0, cur_ctx_q.fl_mode);
            ev_state <= EV_NCO_REQ;
          end
        end

        EV_NCO_REQ: begin
          if (nco_req_ready) begin
            nco_req_valid <= 1'b0;
            ev_state      <= EV_NCO_RSP;
          end
        end

        EV_NCO_RSP: begin
          if (nco_rsp_valid && nco_rsp.chan == cur) ev_state <= EV_IDLE;
        end

        EV_ACQ_REQ: begin
          if (acq_req_ready) begin
            acq_req_valid <= 1'b0;
            ev_state      <= EV_IDLE;
          end
        end

        EV_ACQ_CANCEL: begin
          if (acq_cancel_ready) begin
            acq_cancel_valid <= 1'b0;
            ev_state         <= EV_IDLE;
          end
        end

        default: ev_state <= EV_IDLE;
      endcase
    end
  end

  assign queue_pop      = ev_state == EV_DECIDE;
  assign queue_pop_chan = cur;

  // ACTIONS
  // The evaluator's effect on the current channel, applied together with the asynchronous
  // events of the same cycle.
  always_comb begin
    action        = A_NONE;
    action_code   = CPL_DONE;
    action_reason = RSN_NONE;
    case (ev_state)
      EV_DECIDE: begin
        if (reserved) begin
          action        = A_CPL_NEW;
          action_code   = CPL_REJECTED;
          action_reason = RSN_RESERVED;
        end else if (illegal) begin
          action        = A_CPL_NEW;
          action_code   = CPL_REJECTED;
          action_reason = RSN_ILLEGAL;
        end else if (no_engine) begin
          action        = A_CPL_NEW;
          action_code   = CPL_REJECTED;
          action_reason = RSN_NO_ACQ;
        end else if (entry_q.op == OP_RELEASE) begin
          action = running_q ? A_NONE : A_CPL_NEW;
        end else if (!range_ok) begin
          action        = A_CPL_NEW;
          action_code   = CPL_REJECTED;
          action_reason = RSN_RANGE;
        end else if (entry_q.op != OP_ACQUIRE) begin
          action = A_ARM;
        end
      end
      EV_END: begin
        if (cur_ctx_q.fl_phase == PH_PULL) action = A_SUPERSEDE;
      end
      EV_RES: begin
        if (cur_ctx_q.fl_valid && cur_ctx_q.fl_op == OP_ACQUIRE &&
            cur_ctx_q.fl_phase == PH_ACQ && cur_ctx_q.fl_tag == res_q.tag) begin
          if (res_q.range_err) action = A_RES_REJECT;
          else if (!res_q.detected) action = A_RES_FAIL;
          else action = A_HANDOFF;
        end
      end
      EV_NCO_RSP: begin
        if (nco_rsp_valid && nco_rsp.chan == cur) begin
          case (rsp_kind)
            WAIT_FAIL:    action = A_FAIL_RELEASED;
            WAIT_RELEASE: action = A_RELEASED;
            WAIT_CANCEL:  action = A_CANCEL_RESOLVE;
            default:      action = A_NONE;
          endcase
        end
      end
      EV_ACQ_REQ: begin
        if (acq_req_ready) action = A_ACQ_SENT;
      end
      EV_ACQ_CANCEL: begin
        if (acq_cancel_ready) action = A_ACQ_CANCEL_SENT;
      end
      default: action = A_NONE;
    endcase
  end

  // CHANNEL UPDATE
  logic [NUM_CH-1:0] cpl_hit;
  logic [NUM_CH-1:0] lock_hit;
  logic [NUM_CH-1:0] commit_hit;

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
    y.cpl_count   = x.cpl_count + 1'b1;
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

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    ctx_t next;
    logic here;
    logic commit_here;
    logic rpt_here;

    assign here        = cur == CHAN_W'(c);
    assign commit_here = nco_commit_valid && nco_commit.chan == CHAN_W'(c);
    assign rpt_here    = rpt_valid && rpt.chan == CHAN_W'(c);

    always_comb begin
      next          = ctx[c];
      cpl_hit[c]    = 1'b0;
      lock_hit[c]   = 1'b0;
      commit_hit[c] = 1'b0;

      if (cpl_take[c]) next.cpl_valid = 1'b0;

      if (nco_rsp_valid && nco_rsp.chan == CHAN_W'(c)) next.gen = nco_rsp.gen;

      // evaluator
      if (here) begin
        case (action)
          A_CPL_NEW: begin
            next = complete(next, entry_q.op, entry_q.tag, action_code, action_reason, time_now);
            cpl_hit[c] = 1'b1;
          end
          A_SUPERSEDE: begin
            next = complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now);
            cpl_hit[c] = 1'b1;
          end
          A_ARM: begin
            next.fl_valid     = 1'b1;
            next.fl_op        = entry_q.op;
            next.fl_tag       = entry_q.tag;
            next.fl_phase     = PH_ARMED;
            next.fl_mode      = arm_mode;
            next.fl_sec_valid = entry_q.sec_valid;
            next.fl_handoff   = 1'b0;
            next.fl_start     = !running_q;
            next.pull_count   = '0;
            next.pull_limit   = shadow_q.pull_in;
            if (!running_q) begin
              next.state        = ST_PULL_IN;
              next.mode         = arm_mode;
              next.locked       = 1'b0;
              next.sec_wipe     = 1'b0;
              next.live_len     = shadow_q.code_len;
              next.live_sec_len = shadow_q.sec_len;
              next.live_rate    = entry_q.code_rate;
            end
          end
          A_ACQ_SENT: begin
            next.fl_valid   = 1'b1;
            next.fl_op      = OP_ACQUIRE;
            next.fl_tag     = entry_q.tag;
            next.fl_phase   = PH_ACQ;
            next.fl_mode    = entry_q.acq_search[29:28];
            next.fl_handoff = 1'b0;
            next.fl_start   = 1'b0;
            next.pull_limit = shadow_q.pull_in;
            next.state      = ST_ACQUIRING;
          end
          A_ACQ_CANCEL_SENT: begin
            next.fl_phase = PH_ACQ_CANCEL;
          end
          A_RELEASED: begin
            next = stop(complete(next, entry_q.op, entry_q.tag, CPL_DONE, RSN_NONE, time_now));
            cpl_hit[c] = 1'b1;
          end
          A_FAIL_RELEASED: begin
            if (next.fl_valid) begin
              next = stop(
                  complete(next, next.fl_op, next.fl_tag, CPL_FAILED, RSN_LOSS_OF_LOCK, time_now));
              cpl_hit[c] = 1'b1;
            end
          end
          A_CANCEL_RESOLVE: begin
            if (next.fl_valid) begin
              if (next.fl_phase == PH_ARMED &&
                  (nco_rsp.result == NRSP_COMMITTED || (commit_here && !nco_commit.failed))) begin
                // the armed item took effect before the cancel reached it
                commit_hit[c] = 1'b1;
                next.state    = ST_PULL_IN;
                next.locked   = 1'b0;
                next.mode     = next.fl_mode;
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
                  next =
                      complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now);
                end
              end else if (next.fl_phase == PH_ARMED) begin
                if (next.fl_start) next = stop(next);
                next = complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now);
              end else begin
                next = complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now);
              end
              cpl_hit[c] = 1'b1;
            end
          end
          A_RES_REJECT: begin
            next = stop(complete(next, next.fl_op, next.fl_tag, CPL_REJECTED, RSN_RANGE, time_now));
            cpl_hit[c] = 1'b1;
          end
          A_RES_FAIL: begin
            next = stop(
                complete(next, next.fl_op, next.fl_tag, CPL_FAILED, RSN_NO_DETECTION, time_now));
            cpl_hit[c] = 1'b1;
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
            next.live_len     = shadow_q.code_len;
            next.live_sec_len = shadow_q.sec_len;
            next.live_rate    = res_q.code_rate;
          end
          default: ;
        endcase
      end

      // commit notices
      if (commit_here) begin
        next.gen = nco_commit.gen;
        if (!(here && action == A_CANCEL_RESOLVE) && next.fl_valid &&
            next.fl_phase == PH_ARMED) begin
          if (nco_commit.failed) begin
            if (next.fl_start) begin
              next = stop(
                complete(
                  next, next.fl_op, next.fl_tag, CPL_FAILED, RSN_TIME_LOAD, nco_commit.time_at)
              );
              cpl_hit[c] = 1'b1;
            end
          end else begin
            commit_hit[c] = 1'b1;
            next.state    = ST_PULL_IN;
            next.locked   = 1'b0;
            if (next.fl_op == OP_RETUNE || next.fl_handoff) begin
              next =
                  complete(next, next.fl_op, next.fl_tag, CPL_DONE, RSN_NONE, nco_commit.time_at);
              cpl_hit[c] = 1'b1;
            end else begin
              next.mode       = next.fl_mode;
              next.fl_phase   = PH_PULL;
              next.pull_count = '0;
              if (next.fl_start) next.sec_wipe = next.fl_sec_valid;
            end
          end
        end
      end

      // acquisition cancel acknowledged
      if (ACQ_EN && acq_ack_valid && acq_ack_chan == CHAN_W'(c) && next.fl_valid &&
          next.fl_phase == PH_ACQ_CANCEL) begin
        next = stop(complete(next, next.fl_op, next.fl_tag, CPL_SUPERSEDED, RSN_NONE, time_now));
        cpl_hit[c] = 1'b1;
      end

      // reports of the current generation
      if (rpt_here && rpt.gen == next.gen && is_running(next.state)) begin
        case (rpt.kind)
          RPT_LOCK: begin
            if (next.state == ST_PULL_IN) begin
              next.state  = ST_TRACKING;
              next.locked = 1'b1;
              lock_hit[c] = 1'b1;
              if (next.fl_valid && next.fl_phase == PH_PULL && is_track(next.fl_op)) begin
                next = complete(next, next.fl_op, next.fl_tag, CPL_DONE, RSN_NONE, time_now);
                cpl_hit[c] = 1'b1;
              end
            end
          end
          RPT_LOSS: begin
            if (next.state == ST_TRACKING) begin
              next.state  = ST_PULL_IN;
              next.locked = 1'b0;
              lock_hit[c] = 1'b1;
            end
          end
          RPT_SYNC: next.sec_wipe = 1'b1;
          RPT_CN0:  next.cn0 = rpt.value[15:0];
          default:  ;
        endcase
      end

      // dumps of the current generation
      if (dump_fire && dump_chan == CHAN_W'(c) && dump_gen == next.gen) begin
        next.live_rate = dump_rate;
        if (next.fl_valid && next.fl_phase == PH_PULL && next.pull_limit != '0) begin
          if (next.pull_count >= next.pull_limit) begin
            next.fl_phase = PH_FAILING;
          end else begin
            next.pull_count = next.pull_count + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctx[c]           <= '0;
        ctx[c].state     <= ST_IDLE;
        ctx[c].fl_phase  <= PH_ARMED;
        code_idle[c]     <= 1'b1;
        idle_low_seen[c] <= 1'b0;
      end else begin
        ctx[c] <= next;
        code_idle[c]     <= next.state == ST_IDLE && !next.fl_valid && queue_count[c] == '0 &&
                            !(queue_read && pick_cmd_chan == CHAN_W'(c));
        idle_low_seen[c] <= !code_idle[c];
      end
    end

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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_rec_valid <= 1'b0;
      acq_count     <= '0;
      acq_event     <= 1'b0;
    end else begin
      acq_event <= take_res;
      if (take_res) begin
        acq_rec_valid <= 1'b1;
        acq_count     <= acq_count + 1'b1;
      end else if (acq_rec_take) begin
        acq_rec_valid <= 1'b0;
      end
    end
    if (take_res) begin
      acq_rec     <= acq_res;
      acq_rec_gen <= ctx[acq_res.chan].gen;
    end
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
