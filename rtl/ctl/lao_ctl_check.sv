// Parameter range checks of a command, two pipeline stages of multiplies and compares.
module lao_ctl_check
  import lao_pkg::*;
  import lao_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  in_valid,
    // Only the fields that the checks read are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t                                  entry,
    input shadow_t                               shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  running,
    input logic    [    LEN_W-1:0]               live_len,
    input logic    [NUM_CODES-1:0][SECLEN_W-1:0] live_sec_len,
    input logic    [   RATE_W-1:0]               live_rate,
    input logic    [   TIME_W-1:0]               time_now,

    output logic out_valid,
    output logic range_ok  // from out_valid until the next check
);

  localparam logic [LEN_W-1:0] MAX_LEN = LEN_W'(16384);

  typedef enum logic [1:0] {
    KIND_START   = 2'd0,
    KIND_MODE    = 2'd1,
    KIND_RETUNE  = 2'd2,
    KIND_ACQUIRE = 2'd3
  } kind_e;

  // OPERANDS
  kind_e                               kind;
  logic  [    LEN_W-1:0]               len;
  logic  [NUM_CODES-1:0][SECLEN_W-1:0] sec_len;
  logic  [   RATE_W-1:0]               rate;
  logic  [   NINT_W-1:0]               n_int;
  logic                                is_track;
  logic                                use_shadow;

  assign is_track = entry.op == OP_TRACK_JOINT || entry.op == OP_TRACK_E5A ||
                    entry.op == OP_TRACK_E5B;

  always_comb begin
    if (entry.op == OP_ACQUIRE) kind = KIND_ACQUIRE;
    else if (entry.op == OP_RETUNE) kind = KIND_RETUNE;
    else if (is_track && running) kind = KIND_MODE;
    else kind = KIND_START;
  end

  // A stopped channel has no live lengths, so a retune there is classed with the shadow ones.
  assign use_shadow = kind == KIND_START || kind == KIND_ACQUIRE || !running;
  assign len        = use_shadow ? shadow.code_len : live_len;
  assign sec_len    = use_shadow ? shadow.sec_len : live_sec_len;
  assign rate       = (kind == KIND_MODE) ? live_rate : entry.code_rate;
  assign n_int      = shadow.n_int;

  // FIELD CHECKS
  logic lengths_ok;
  logic settings_ok;
  logic data_ok;
  logic phase_ok;
  logic slew_ok;
  logic search_ok;
  logic [NINT_W-1:0] n_int_low;
  logic [CHIP_W:0] chip;

  assign n_int_low = n_int - 1'b1;
  assign chip      = (kind == KIND_ACQUIRE) ? {1'b0, entry.acq_start} : {1'b0, entry.code_chip};

  always_comb begin
    lengths_ok = len >= LEN_W'(1) && len <= MAX_LEN;
    for (int k = 0; k < NUM_CODES; k++) begin
      if (sec_len[k] < SECLEN_W'(1) || sec_len[k] > SECLEN_W'(128)) lengths_ok = 1'b0;
    end

    settings_ok = shadow.lvl_outer <= LVL_W'(4) && shadow.lvl_inner <= LVL_W'(4) &&
                  shadow.n_int >= NINT_W'(1) && shadow.n_ext >= NEXT_W'(1) &&
                  shadow.n_ext <= NEXT_W'(128);
    if (shadow.off_fb < OFF_W'(8) || shadow.off_fb > OFF_W'(128)) settings_ok = 1'b0;
    if (shadow.off_sb < OFF_W'(8) || shadow.off_sb > OFF_W'(128)) settings_ok = 1'b0;
    if (shadow.off_vel < OFF_W'(8) || shadow.off_vel > OFF_W'(128)) settings_ok = 1'b0;

    data_ok = !shadow.data_en ||
              ((n_int & n_int_low) == '0 &&
               (sec_len[CODE_AI] & n_int_low) == '0 && (sec_len[CODE_BI] & n_int_low) == '0);

    phase_ok = (CHIP_W + 1)'(chip) < (CHIP_W + 1)'(len);
    if (entry.sec_valid) begin
      for (int k = 0; k < NUM_CODES; k++) begin
        if (SECLEN_W'(entry.sec_phase[k]) >= sec_len[k]) phase_ok = 1'b0;
      end
    end

    slew_ok = $signed({entry.slew[SLEW_W-1], entry.slew}) >= -27'sd16777216 &&
        $signed({entry.slew[SLEW_W-1], entry.slew}) <= 27'sd16777216;

    // halfband stages and handoff mode of 3 are reserved values
    search_ok = entry.acq_search[25:24] != 2'd3 && entry.acq_search[29:28] != 2'd3;
  end

  // STAGE 1
  kind_e                    kind_q;
  logic                     valid_q;
  logic  [NINT_W+LEN_W-1:0] product_q;  // N_INT x L
  logic  [   RATE_W+19-1:0] rate_max_q;  // (2^19 - 1) x R
  logic  [      RATE_W-1:0] rate_q;
  logic  [       LEN_W-1:0] len_q;
  logic  [      TIME_W-1:0] lead_q;
  logic                     sync_q;
  logic                     fields_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      kind_q     <= kind;
      product_q  <= n_int * len;
      rate_max_q <= {rate, 19'h0} - (RATE_W + 19)'(rate);
      rate_q     <= rate;
      len_q      <= len;
      lead_q     <= time_difference(entry.start, time_now);
      sync_q     <= shadow.sync_en && !entry.sec_valid;
      case (kind)
        KIND_START:  fields_ok_q <= lengths_ok && settings_ok && data_ok && phase_ok;
        KIND_MODE:   fields_ok_q <= settings_ok && data_ok;
        KIND_RETUNE: fields_ok_q <= settings_ok && data_ok && slew_ok;
        default:     fields_ok_q <= lengths_ok && phase_ok && search_ok;
      endcase
    end
  end

  // STAGE 2
  logic dump_ok;
  logic sync_ok;
  logic lead_ok;

  // N_INT x L x 2^32 against 4096 x R and (2^19 - 1) x R, with the powers of two cancelled
  assign dump_ok = {product_q, 20'h0} >= (NINT_W + LEN_W + 20)'(rate_q) &&
                   {product_q, 32'h0} <= (NINT_W + LEN_W + 32)'(rate_max_q);
  assign sync_ok = !sync_q || {len_q, 20'h0} >= (LEN_W + 20)'(rate_q);
  assign lead_ok = lead_in_window(lead_q);

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_q;
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      case (kind_q)
        KIND_START:  range_ok <= fields_ok_q && dump_ok && sync_ok && lead_ok;
        KIND_MODE:   range_ok <= fields_ok_q && dump_ok;
        KIND_RETUNE: range_ok <= fields_ok_q && dump_ok;
        default:     range_ok <= fields_ok_q;
      endcase
    end
  end

endmodule
