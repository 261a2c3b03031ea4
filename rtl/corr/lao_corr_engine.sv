// One correlator engine: wipeoff, tap products and the accumulators of its three channels.
module lao_corr_engine
  import lao_pkg::*;
#(
  parameter int unsigned ENGINE       = 0,
  parameter bit          DATA_TAPS_EN = 1'b1,
  parameter bit          VEVL_TAPS_EN = 1'b1
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic  [         CIDX_W-1:0] carr_idx,   // tick fields, REP_LAT ahead of the replica
  input  logic                        acc,
  input  logic                        istart,
  input  logic                        dump,
  input  logic                        first,
  input  logic  [          GEN_W-1:0] gen,
  input  logic  [NUM_CODES*SEC_W-1:0] sec_idx,
  input  logic                        sec_wipe,
  input  logic  [         CARR_W-1:0] carr_freq,
  input  logic  [         RATE_W-1:0] code_rate,
  input  smp_t                        smp_p0,     // sample aligned with the replica
  input  rep_t  [   NUM_TAPS_MAX-1:0] replica,
  input  logic                        valid_p0,
  input  logic  [         SLOT_W-1:0] slot_p0,
  input  logic                        valid_p1,
  input  logic  [         SLOT_W-1:0] slot_p1,
  input  logic  [         TIME_W-1:0] time_p1,
  input  logic  [          SLOTS-1:0] buf_take,
  output logic  [          SLOTS-1:0] buf_full,
  output logic  [          SLOTS-1:0] buf_write,
  output dump_t [          SLOTS-1:0] buf_dump
);

  localparam logic [NUM_TAPS_MAX-1:0] TAP_MASK = tap_mask(VEVL_TAPS_EN, DATA_TAPS_EN);
  localparam int unsigned WIPED_W = WIPE_W;
  localparam int unsigned PROD_W = WIPED_W + REP_W + 1;

  // integration state besides the tap sums
  typedef struct packed {
    logic [CNT_W-1:0]                count;
    logic                            sat;
    logic [TIME_W-1:0]               time_at;
    logic [GEN_W-1:0]                gen;
    logic                            first;
    logic [NUM_CODES-1:0][SEC_W-1:0] sec_idx;
    logic                            sec_wipe;
    logic signed [CARR_W-1:0]        carr_freq;
    logic [RATE_W-1:0]               code_rate;
  } meta_t;

  typedef struct packed {
    logic                            acc;
    logic                            istart;
    logic                            dump;
    logic                            first;
    logic [GEN_W-1:0]                gen;
    logic [NUM_CODES-1:0][SEC_W-1:0] sec_idx;
    logic                            sec_wipe;
    logic signed [CARR_W-1:0]        carr_freq;
    logic [RATE_W-1:0]               code_rate;
  } ctl_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] i;
    logic signed [PROD_W-1:0] q;
  } prod_t;

  // wipeoff table
  function automatic logic signed [2:0] wipe_cos(input logic [CIDX_W-1:0] k);
    unique case (k)
      4'd0, 4'd15:              return 3'sd3;
      4'd1, 4'd2, 4'd13, 4'd14: return 3'sd2;
      4'd3, 4'd12:              return 3'sd1;
      4'd4, 4'd11:              return -3'sd1;
      4'd5, 4'd6, 4'd9, 4'd10:  return -3'sd2;
      default:                  return -3'sd3;
    endcase
  endfunction

  function automatic logic signed [2:0] wipe_sin(input logic [CIDX_W-1:0] k);
    return wipe_cos(k - 4'd4);
  endfunction

  // saturating add, flag in the top bit
  function automatic logic signed [ACC_W:0] sat_add(input logic signed [ACC_W-1:0] sum,
                                                    input logic signed [PROD_W-1:0] prod);
    logic signed [ACC_W:0] wide;
    wide = (ACC_W + 1)'(sum) + (ACC_W + 1)'(prod);
    if (wide[ACC_W] != wide[ACC_W-1]) begin
      return {1'b1, wide[ACC_W], {(ACC_W - 1) {~wide[ACC_W]}}};
    end
    return {1'b0, wide[ACC_W-1:0]};
  endfunction

  // TICK DELAY
  logic [CIDX_W-1:0] carr_idx_pipe[  REP_LAT];
  ctl_t              ctl_pipe     [REP_LAT+1];
  ctl_t              ctl_in;

  assign ctl_in = '{
          acc: acc,
          istart: istart,
          dump: dump,
          first: first,
          gen: gen,
          sec_idx: sec_idx,
          sec_wipe: sec_wipe,
          carr_freq: carr_freq,
          code_rate: code_rate
      };

  always_ff @(posedge clk) begin
    carr_idx_pipe[0] <= carr_idx;
    ctl_pipe[0]      <= ctl_in;
    for (int k = 1; k < REP_LAT; k++) begin
      carr_idx_pipe[k] <= carr_idx_pipe[k-1];
    end
    for (int k = 1; k <= REP_LAT; k++) begin
      ctl_pipe[k] <= ctl_pipe[k-1];
    end
  end

  ctl_t ctl_p1;
  assign ctl_p1 = ctl_pipe[REP_LAT];

  // WIPEOFF
  logic signed [WIPED_W-1:0] cos_p0;
  logic signed [WIPED_W-1:0] sin_p0;
  logic signed [WIPED_W-1:0] smp_i_p0;
  logic signed [WIPED_W-1:0] smp_q_p0;
  logic signed [WIPED_W-1:0] wiped_i;
  logic signed [WIPED_W-1:0] wiped_q;

  assign cos_p0   = WIPED_W'(wipe_cos(carr_idx_pipe[REP_LAT-1]));
  assign sin_p0   = WIPED_W'(wipe_sin(carr_idx_pipe[REP_LAT-1]));
  assign smp_i_p0 = WIPED_W'(smp_p0.i);
  assign smp_q_p0 = WIPED_W'(smp_p0.q);
  assign wiped_i  = smp_i_p0 * cos_p0 + smp_q_p0 * sin_p0;
  assign wiped_q  = smp_q_p0 * cos_p0 - smp_i_p0 * sin_p0;

  // CHANNEL STATE
  logic  [       SLOTS-1:0] live;  // channel written since reset
  meta_t                    meta_rf                                           [SLOTS];
  meta_t                    meta_p1;
  meta_t                    meta_base;
  meta_t                    meta_next;
  logic  [NUM_TAPS_MAX-1:0] tap_sat;

  // SLOT DECODE
  logic  [       SLOTS-1:0] read_p0;  // channel read, and written since reset
  logic  [       SLOTS-1:0] write_p1;

  for (genvar s = 0; s < SLOTS; s++) begin : g_decode
    assign read_p0[s]  = valid_p0 && slot_p0 == SLOT_W'(s) && live[s];
    assign write_p1[s] = valid_p1 && slot_p1 == SLOT_W'(s);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      live <= live | write_p1;
    end
  end

  // A channel not written since reset reads as zero, so a dump ahead of its first istart carries
  // an empty integration instead of stale flop contents.
  always_ff @(posedge clk) begin
    meta_p1 <= '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (read_p0[s]) begin
        meta_p1 <= meta_rf[s];
      end
    end
  end

  always_comb begin
    meta_base = meta_p1;
    if (ctl_p1.istart) begin
      meta_base = '{
          count: '0,
          sat: 1'b0,
          time_at: time_p1,
          gen: ctl_p1.gen,
          first: ctl_p1.first,
          sec_idx: ctl_p1.sec_idx,
          sec_wipe: ctl_p1.sec_wipe,
          carr_freq: ctl_p1.carr_freq,
          code_rate: ctl_p1.code_rate
      };
    end
    meta_next = meta_base;
    if (ctl_p1.acc) begin
      meta_next.count = meta_base.count + 1'b1;
      meta_next.sat   = meta_base.sat | (!ctl_p1.istart && (|tap_sat));
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (write_p1[s]) begin
        meta_rf[s] <= meta_next;
      end
    end
  end

  // DUMP BUFFERS
  assign buf_write = ctl_p1.dump ? write_p1 : '0;

  // A take and a write in the same cycle pass the old dump to the arbiter and keep the new one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_full <= '0;
    end else begin
      buf_full <= (buf_full & ~buf_take) | buf_write;
    end
  end

  meta_t meta_buf[SLOTS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (buf_write[s]) begin
        meta_buf[s] <= meta_p1;
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_buf
    assign buf_dump[s].chan      = CHAN_W'(SLOTS * ENGINE + s);
    assign buf_dump[s].gen       = meta_buf[s].gen;
    assign buf_dump[s].first     = meta_buf[s].first;
    assign buf_dump[s].sat       = meta_buf[s].sat;
    assign buf_dump[s].sec_wipe  = meta_buf[s].sec_wipe;
    assign buf_dump[s].count     = meta_buf[s].count;
    assign buf_dump[s].time_at   = meta_buf[s].time_at;
    assign buf_dump[s].sec_idx   = meta_buf[s].sec_idx;
    assign buf_dump[s].carr_freq = meta_buf[s].carr_freq;
    assign buf_dump[s].code_rate = meta_buf[s].code_rate;
  end

  // TAPS
  for (genvar t = 0; t < NUM_TAPS_MAX; t++) begin : g_tap
    if (TAP_MASK[t]) begin : g_on
      prod_t prod_p1;
      acc_t sum_rf[SLOTS];
      acc_t sum_p1;
      acc_t prod_sum;
      acc_t sum_next;
      acc_t sum_buf[SLOTS];
      logic signed [ACC_W:0] add_i;
      logic signed [ACC_W:0] add_q;

      logic signed [PROD_W-1:0] rep_re;
      logic signed [PROD_W-1:0] rep_im;
      logic signed [PROD_W-1:0] smp_re;
      logic signed [PROD_W-1:0] smp_im;

      // product with the conjugate replica
      assign rep_re = PROD_W'(replica[t].re);
      assign rep_im = PROD_W'(replica[t].im);
      assign smp_re = PROD_W'(wiped_i);
      assign smp_im = PROD_W'(wiped_q);

      always_ff @(posedge clk) begin
        prod_p1.i <= smp_re * rep_re + smp_im * rep_im;
        prod_p1.q <= smp_im * rep_re - smp_re * rep_im;
      end

      // read one cycle ahead of the add
      always_ff @(posedge clk) begin
        sum_p1 <= '0;
        for (int s = 0; s < SLOTS; s++) begin
          if (read_p0[s]) begin
            sum_p1 <= sum_rf[s];
          end
        end
      end

      // saturating accumulate
      // The add reads sum_p1 ahead of the istart select to keep istart off the carry chain. A
      // product alone never saturates, so on istart the product is the new sum and tap_sat is
      // masked.
      assign add_i    = sat_add(sum_p1.i, prod_p1.i);
      assign add_q    = sat_add(sum_p1.q, prod_p1.q);
      assign prod_sum = '{i: ACC_W'(prod_p1.i), q: ACC_W'(prod_p1.q)};

      always_comb begin
        unique case ({ctl_p1.istart, ctl_p1.acc})
          2'b11:   sum_next = prod_sum;
          2'b10:   sum_next = '0;
          2'b01:   sum_next = '{i: add_i[ACC_W-1:0], q: add_q[ACC_W-1:0]};
          default: sum_next = sum_p1;
        endcase
      end

      assign tap_sat[t] = add_i[ACC_W] | add_q[ACC_W];

      always_ff @(posedge clk) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (write_p1[s]) begin
            sum_rf[s] <= sum_next;
          end
        end
      end

      // dump copy
      always_ff @(posedge clk) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (buf_write[s]) begin
            sum_buf[s] <= sum_p1;
          end
        end
      end

      for (genvar s = 0; s < SLOTS; s++) begin : g_out
        assign buf_dump[s].taps[t] = sum_buf[s];
      end
    end else begin : g_off
      logic unused_replica;

      assign unused_replica = ^replica[t];
      assign tap_sat[t] = 1'b0;
      for (genvar s = 0; s < SLOTS; s++) begin : g_out
        assign buf_dump[s].taps[t] = '0;
      end
    end
  end

endmodule
