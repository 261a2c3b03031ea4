// Subcarrier product and tick register of one lane.
module lao_nco_tick
  import lao_pkg::*;
  import lao_nco_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  stage3_t  s3_q,
    output tick_t    tick,
    output rep_cfg_t tick_cfg
);

  typedef struct packed {
    logic                            valid;
    logic                            run;
    logic                            prefill;
    logic                            cfg_load;
    logic                            boundary;
    logic                            istart;
    logic                            epoch;
    logic signed [2:0]               chip_step;
    logic [GEN_W-1:0]                gen;
    rep_cfg_t                        rep;
    logic [CIDX_W-1:0]               carr_idx;
    logic signed [CARR_W-1:0]        carr_freq;
    logic [CHIP_W-1:0]               chip;
    logic [FRAC_W-1:0]               frac;
    logic [RATE_W-1:0]               rate;
    logic [NUM_CODES-1:0][SEC_W-1:0] sec;
    logic                            integ;
    logic                            first;
    logic                            sec_wipe;
    logic [SCP_W-1:0]                scp_upper;  // upper fraction byte times ratio
    logic [SCP_W-1:0]                scp_lower;  // lower fraction byte times ratio
    logic [SCP_W-RATIO_W-1:0]        scp_high;   // chip index times ratio, low bits
  } stage4_t;

  stage4_t s4_q;

  // The lane writes the rest of the record back itself.
  logic unused_record;
  assign unused_record = ^s3_q;

  // STAGE 4: SUBCARRIER PRODUCT
  // Only the low 12 bits of chip x ratio reach the 28-bit phase, so that partial product is cut
  // to a 12 x 12 multiply. The fraction product is split into two 8 x 16 partial products, which
  // the tick register sums with it.
  localparam int unsigned HIGH_W = SCP_W - RATIO_W;
  localparam int unsigned PART_W = RATIO_W / 2;

  logic [ SCP_W-1:0] product_upper;
  logic [ SCP_W-1:0] product_lower;
  logic [HIGH_W-1:0] product_high;

  assign product_upper = {{(SCP_W - PART_W){1'b0}}, s3_q.frac[FRAC_W-1-:PART_W]} *
                         {{(SCP_W - RATIO_W){1'b0}}, s3_q.ratio};
  assign product_lower = {{(SCP_W - PART_W){1'b0}}, s3_q.frac[FRAC_W-1-PART_W-:PART_W]} *
                         {{(SCP_W - RATIO_W){1'b0}}, s3_q.ratio};
  assign product_high  = s3_q.chip[HIGH_W-1:0] * s3_q.ratio[HIGH_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) s4_q.valid <= 1'b0;
    else s4_q.valid <= s3_q.valid;
    s4_q.run       <= s3_q.run;
    s4_q.prefill   <= s3_q.prefill;
    s4_q.cfg_load  <= s3_q.cfg_load;
    s4_q.boundary  <= s3_q.boundary;
    s4_q.istart    <= s3_q.istart;
    s4_q.epoch     <= s3_q.epoch;
    s4_q.chip_step <= s3_q.chip_step;
    s4_q.gen       <= s3_q.gen;
    s4_q.rep       <= s3_q.rep;
    s4_q.carr_idx  <= s3_q.carr_acc[CARR_W-1-:CIDX_W];
    s4_q.carr_freq <= s3_q.carr_freq;
    s4_q.chip      <= s3_q.prefill ? s3_q.prefill_chip : s3_q.chip;
    s4_q.frac      <= s3_q.frac;
    s4_q.rate      <= s3_q.rate;
    s4_q.sec       <= s3_q.sec;
    s4_q.integ     <= s3_q.integ;
    s4_q.first     <= s3_q.first;
    s4_q.sec_wipe  <= s3_q.sec_wipe;
    s4_q.scp_upper <= product_upper;
    s4_q.scp_lower <= product_lower;
    s4_q.scp_high  <= product_high;
  end

  // TICK REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick <= '0;
    end else begin
      tick <= '0;
      if (s4_q.valid) tick.gen <= s4_q.gen;
      tick.prefill  <= s4_q.valid && s4_q.prefill;
      tick.cfg_load <= s4_q.valid && s4_q.cfg_load;
      if (s4_q.valid && s4_q.prefill) tick.chip <= s4_q.chip;
      if (s4_q.valid && s4_q.run) begin
        tick.run       <= 1'b1;
        tick.chip      <= s4_q.chip;
        tick.frac      <= s4_q.frac;
        tick.scp       <= s4_q.scp_lower + {s4_q.scp_upper[SCP_W-PART_W-1:0], PART_W'(0)} +
                          {s4_q.scp_high, RATIO_W'(0)};
        tick.chip_step <= s4_q.chip_step;
        tick.epoch     <= s4_q.epoch;
        tick.sec_idx   <= s4_q.sec;
        tick.sec_wipe  <= s4_q.sec_wipe;
        tick.carr_idx  <= s4_q.carr_idx;
        tick.acc       <= s4_q.integ;
        tick.istart    <= s4_q.istart;
        tick.dump      <= s4_q.boundary;
        tick.first     <= s4_q.first;
        tick.carr_freq <= s4_q.carr_freq;
        tick.code_rate <= s4_q.rate;
      end
    end
  end

  always_ff @(posedge clk) tick_cfg <= s4_q.rep;

endmodule
