// Phase of one sample: start load, rate changes, slew, wraps and integration settings.
module lao_nco_phase
  import lao_pkg::*;
  import lao_nco_pkg::*;
(
    input  stage2_t s2,
    output stage3_t s3
);

  state_t                                 base;
  logic signed [   FRAC_W+1:0]            slewed;
  logic signed [          1:0]            chip_carry;
  logic        [   CHIP_W-1:0]            chip_up;
  logic        [   CHIP_W-1:0]            chip_down;
  logic        [   CHIP_W-1:0]            chip_s;
  logic                                   wrap_up;
  logic                                   wrap_down;
  logic        [NUM_CODES-1:0][SEC_W-1:0] sec_up;
  logic        [NUM_CODES-1:0][SEC_W-1:0] sec_down;
  logic        [NUM_CODES-1:0][SEC_W-1:0] sec_s;
  logic                                   sync_apply;
  logic                                   sync_s;
  logic                                   wipe_s;
  logic                                   data_en_s;
  logic        [   NINT_W-1:0]            n_pend_s;
  logic        [     FRAC_W:0]            frac_next;
  rep_cfg_t                               rep_s;

  // secondary index moved by a sync report, modulo the secondary length
  function automatic logic [SEC_W-1:0] sec_sync(input logic [SEC_W-1:0] sec,
                                                input logic [SEC_W-1:0] adj,
                                                input logic [SECLEN_W-1:0] len);
    logic [SEC_W:0] sum;
    sum = {1'b0, sec} + {1'b0, adj};
    return (sum >= (SEC_W + 1)'(len)) ? SEC_W'(sum - (SEC_W + 1)'(len)) : SEC_W'(sum);
  endfunction

  always_comb begin
    base = s2.state;
    if (s2.start) begin
      base.carr_acc  = {CYCLE_W'(0), s2.cfg.carr_phase};
      base.carr_freq = s2.cfg.carr_freq;
      base.chip      = s2.cfg.code_chip;
      base.frac      = s2.cfg.code_frac;
      base.rate      = s2.cfg.code_rate;
      base.epoch     = 1'b0;
      base.step      = 1'b0;
      base.epochs    = '0;
      base.sec       = s2.cfg.sec_valid ? s2.cfg.sec_phase : '0;
      base.code_len  = s2.cfg.rep.code_len;
      base.sec_len   = s2.cfg.rep.sec_len;
      base.integ     = 1'b0;
      base.first     = 1'b1;
      base.sec_wipe  = s2.cfg.sec_valid;
      base.sync      = s2.cfg.sync_en && !s2.cfg.sec_valid;
      base.data_en   = s2.cfg.data_en;
      base.ratio     = s2.cfg.rep.ratio;
      base.n_pend    = s2.cfg.n_int;
      base.n_cur     = base.sync ? NINT_W'(1) : s2.cfg.n_int;
    end

    // rates in force from this sample
    if (s2.retune) begin
      base.carr_freq = s2.cfg.carr_freq;
      base.rate      = s2.cfg.code_rate;
    end else if (s2.apply) begin
      base.carr_freq = s2.upd.carr_freq;
      base.rate      = s2.upd.code_rate;
    end
    if (s2.apply && s2.upd.half_cycle) base.carr_acc = base.carr_acc + (64'd1 << (CARR_W - 1));

    // slew on the extended phase, added in the slot cycle
    if (s2.retune) slewed = s2.slewed_cfg;
    else if (s2.apply) slewed = s2.slewed_upd;
    else slewed = {2'b00, base.frac};
    chip_carry = slewed[FRAC_W+1:FRAC_W];
    chip_up    = ({1'b0, base.chip} == base.code_len - LEN_W'(1)) ? '0 : base.chip + CHIP_W'(1);
    chip_down  = (base.chip == '0) ? CHIP_W'(base.code_len - LEN_W'(1)) : base.chip - CHIP_W'(1);
    wrap_up    = (chip_carry == 2'sd1) && ({1'b0, base.chip} == base.code_len - LEN_W'(1));
    wrap_down  = (chip_carry == -2'sd1) && (base.chip == '0);
    unique case (chip_carry)
      2'sd1:   chip_s = chip_up;
      -2'sd1:  chip_s = chip_down;
      default: chip_s = base.chip;
    endcase

    // secondary indices follow the wraps, then the sync adjustment
    // A sync report only counts while the channel is still searching for the secondary phase.
    // Every index is formed for both wraps and for none beside the slew select, so only a select
    // follows the chip carry.
    sync_apply  = s2.apply && s2.upd.sync && base.sync;
    for (int k = 0; k < NUM_CODES; k++) begin
      sec_up[k]   = sec_step(base.sec[k], base.sec_len[k], 1'b1);
      sec_down[k] = sec_step(base.sec[k], base.sec_len[k], 1'b0);
      if (sync_apply) begin
        sec_up[k]   = sec_sync(sec_up[k], s2.upd.sec_adj[k], base.sec_len[k]);
        sec_down[k] = sec_sync(sec_down[k], s2.upd.sec_adj[k], base.sec_len[k]);
        sec_s[k]    = sec_sync(base.sec[k], s2.upd.sec_adj[k], base.sec_len[k]);
      end else begin
        sec_s[k] = base.sec[k];
      end
      if (wrap_up) sec_s[k] = sec_up[k];
      if (wrap_down) sec_s[k] = sec_down[k];
    end

    // integration settings after this sample
    // The alignment of a pending N is checked in the next stage on the registered indices, so both
    // end epochs are formed here.
    sync_s    = sync_apply ? 1'b0 : base.sync;
    wipe_s    = sync_apply ? 1'b1 : base.sec_wipe;
    data_en_s = s2.commit ? s2.cfg.data_en : base.data_en;
    n_pend_s  = s2.commit ? s2.cfg.n_int : base.n_pend;

    // carry of the next advance, taken here to keep it off the write-back select
    frac_next = {1'b0, slewed[FRAC_W-1:0]} + {1'b0, base.rate};

    rep_s = s2.cfg.rep;
    if (!s2.start && !s2.prefill) begin
      rep_s.code_len = base.code_len;
      rep_s.sec_len  = base.sec_len;
    end

    s3.valid = s2.valid;
    s3.slot = s2.slot;
    s3.meas = s2.meas;
    s3.run = s2.run;
    s3.prefill = s2.prefill;
    s3.cfg_load = s2.cfg_load;
    s3.boundary = s2.boundary;
    s3.istart = s2.boundary || s2.begin_integ;
    // a backward slew across the wrap moves the sample back into the old code period
    s3.epoch = base.epoch && !wrap_down;
    s3.chip_step = s2.start ? 3'sd0 :
        $signed({2'b00, base.step}) + $signed({chip_carry[1], chip_carry});
    s3.gen = s2.gen;
    s3.prefill_chip = s2.cfg.code_chip;
    s3.rep = rep_s;
    s3.carr_acc = base.carr_acc;
    s3.carr_freq = base.carr_freq;
    s3.chip = chip_s;
    s3.frac = slewed[FRAC_W-1:0];
    s3.rate = base.rate;
    s3.frac_carry = frac_next[FRAC_W];
    // The neighbours of the count come from the slot cycle, so that the wraps select registers and
    // no add follows them. A starting channel counts from 0 and cannot wrap.
    if (s2.start) begin
      s3.epochs     = '0;
      s3.epochs_inc = EPOCH_W'(1);
    end else if (wrap_up) begin
      s3.epochs     = s2.epochs_up;
      s3.epochs_inc = s2.epochs_up2;
    end else if (wrap_down) begin
      s3.epochs     = s2.epochs_down;
      s3.epochs_inc = s2.state.epochs;
    end else begin
      s3.epochs     = s2.state.epochs;
      s3.epochs_inc = s2.epochs_up;
    end
    s3.e_end_cur = base.epochs + EPOCH_W'(base.n_cur);
    s3.e_end_pend = base.epochs + EPOCH_W'(n_pend_s);
    s3.align_check = s2.boundary && !sync_s;
    s3.sec = sec_s;
    s3.code_len = base.code_len;
    s3.sec_len = base.sec_len;
    s3.n_cur = base.n_cur;
    s3.n_pend = n_pend_s;
    s3.e_end = base.e_end;
    s3.integ = base.integ || s2.begin_integ;
    s3.first = s2.commit ? 1'b1 : (s2.boundary ? 1'b0 : base.first);
    s3.sec_wipe = wipe_s;
    s3.sync = sync_s;
    s3.data_en = data_en_s;
    s3.ratio = s2.commit ? s2.cfg.rep.ratio : base.ratio;
  end

endmodule
