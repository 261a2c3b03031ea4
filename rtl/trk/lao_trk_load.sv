// State reinitialisation, symbol sums and extended tap sums of the dump at the queue head.
module lao_trk_load
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
  parameter bit DATA_TAPS_EN = 1'b1
) (
  // Only the taps, counts, time and secondary indices of the dump are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input  dump_t                           head,
  /* verilator lint_on UNUSEDSIGNAL */
  input  trk_state_t                      state_rdata,
  input  trk_state_t                      st,
  input  logic                            data_en,
  input  logic       [        NEXT_W-1:0] n_ext,
  input  logic                            pilot,
  output trk_state_t                      st_loaded,
  output trk_state_t                      st_accum,
  output sum_t       [NUM_PILOT_TAPS-1:0] taps_next,
  output logic       [        ECNT_W-1:0] n_next,
  output logic                            held_next,
  output logic       [               1:0] sym_pend_next
);

  // WIDE SUMS
  sum_t [1:0] sym_sum;
  sum_t [NUM_PILOT_TAPS-1:0] ext_sum;

  for (genvar j = 0; j < 2; j++) begin : g_sym
    localparam logic [3:0] TAP = (j == 0) ? TAP_AD_P : TAP_BD_P;

    lao_trk_add #(
      .WIDTH(SUM_W)
    ) u_add_i (
      .a  (st.sym[j].total.i),
      .b  (SUM_W'(head.taps[TAP].i)),
      .sum(sym_sum[j].i)
    );

    lao_trk_add #(
      .WIDTH(SUM_W)
    ) u_add_q (
      .a  (st.sym[j].total.q),
      .b  (SUM_W'(head.taps[TAP].q)),
      .sum(sym_sum[j].q)
    );
  end

  for (genvar t = 0; t < NUM_PILOT_TAPS; t++) begin : g_ext
    lao_trk_add #(
      .WIDTH(SUM_W)
    ) u_add_i (
      .a  (st.ext_sum[t].i),
      .b  (SUM_W'(head.taps[PILOT_TAP[t]].i)),
      .sum(ext_sum[t].i)
    );

    lao_trk_add #(
      .WIDTH(SUM_W)
    ) u_add_q (
      .a  (st.ext_sum[t].q),
      .b  (SUM_W'(head.taps[PILOT_TAP[t]].q)),
      .sum(ext_sum[t].q)
    );
  end

  // REINITIALISATION
  always_comb begin
    st_loaded = state_rdata;
    if (head.first) begin
      st_loaded           = '0;
      st_loaded.w2        = FILT_W'(head.carr_freq) <<< 8;
      st_loaded.carr_base = head.carr_freq;
      st_loaded.rate_base = head.code_rate;
      st_loaded.last_carr = head.carr_freq;
      st_loaded.last_rate = head.code_rate;
      st_loaded.stage     = head.sec_wipe;
      st_loaded.flock     = 1'b1;
    end
    if (head.sec_wipe != st_loaded.stage) begin
      st_loaded.stage      = head.sec_wipe;
      st_loaded.prev_valid = 1'b0;
      st_loaded.ext_cnt    = '0;
      st_loaded.ext_count  = '0;
      st_loaded.ext_sum    = '0;
    end
  end

  // SYMBOLS AND EXTENDED SUMS
  always_comb begin
    logic sym_en;
    logic [SEC_W-1:0] idx;
    logic [3:0] tap;
    st_accum      = st;
    sym_pend_next = '0;
    sym_en        = DATA_TAPS_EN && data_en && head.sec_wipe;
    for (int j = 0; j < 2; j++) begin
      idx = (j == 0) ? head.sec_idx[CODE_AI] : head.sec_idx[CODE_BI];
      tap = (j == 0) ? 4'(TAP_AD_P) : 4'(TAP_BD_P);
      if (!sym_en) begin
        st_accum.sym[j].open = 1'b0;
      end else if (idx == '0) begin
        sym_pend_next[j]        = st.sym[j].open;
        st_accum.sym[j].open    = 1'b1;
        st_accum.sym[j].time_at = head.time_at;
        st_accum.sym[j].total.i = SUM_W'(head.taps[tap].i);
        st_accum.sym[j].total.q = SUM_W'(head.taps[tap].q);
      end else if (st.sym[j].open) begin
        st_accum.sym[j].total = sym_sum[j];
      end
    end

    held_next = 1'b0;
    if (pilot) begin
      for (int t = 0; t < NUM_PILOT_TAPS; t++) begin
        taps_next[t] = ext_sum[t];
      end
      n_next = st.ext_count + ECNT_W'(head.count);
      if (9'(st.ext_cnt) + 9'd1 < 9'(n_ext)) begin
        held_next          = 1'b1;
        st_accum.ext_cnt   = st.ext_cnt + 1'b1;
        st_accum.ext_count = n_next;
        st_accum.ext_sum   = taps_next;
      end else begin
        st_accum.ext_cnt   = '0;
        st_accum.ext_count = '0;
        st_accum.ext_sum   = '0;
      end
    end else begin
      for (int t = 0; t < NUM_PILOT_TAPS; t++) begin
        taps_next[t].i = SUM_W'(head.taps[PILOT_TAP[t]].i);
        taps_next[t].q = SUM_W'(head.taps[PILOT_TAP[t]].q);
      end
      n_next = ECNT_W'(head.count);
    end
  end

endmodule
