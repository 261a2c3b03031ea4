// Range checks of a request, each a registered compare on the request and the derived spans.
module lao_acq_check
  import lao_pkg::*;
  import lao_acq_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 24
) (
    input  logic                clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_req_t            r,              // only some fields are checked
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [RATE_W:0] rate_span,      // A
    input  logic     [    16:0] chip_limit,     // T x L
    input  logic     [    51:0] snap_capacity,  // R x 2^D x 163839
    output logic                range_error
);

  // LIMITS
  logic [RATE_W+1:0] rate_limit;  // R + A, 34 bits
  logic [RATE_W+3:0] rate_limit_dec;  // (R + A) x 2^D
  logic [RATE_W+5:0] window;  // J x (R + A) x 2^D
  logic [       9:0] range_fail;

  always_ff @(posedge clk) begin
    rate_limit     <= (RATE_W + 2)'(r.code_rate) + (RATE_W + 2)'(rate_span);
    rate_limit_dec <= (RATE_W + 4)'(rate_limit) << r.stages;
    case (r.blocks_m1)
      2'd0: window <= (RATE_W + 6)'(rate_limit_dec);
      2'd1: window <= (RATE_W + 6)'(rate_limit_dec) << 1;
      2'd2: window <= ((RATE_W + 6)'(rate_limit_dec) << 1) + (RATE_W + 6)'(rate_limit_dec);
      default: window <= (RATE_W + 6)'(rate_limit_dec) << 2;
    endcase
  end

  always_ff @(posedge clk) begin
    range_fail[0] <= (r.code_len == '0) || (r.code_len > LEN_W'(16384));
    range_fail[1] <= LEN_W'(r.start_chip) >= r.code_len;
    range_fail[2] <= r.sec_valid && ((r.sec_len == '0) || (r.sec_len > SECLEN_W'(128)) ||
                                     (SECLEN_W'(r.sec_phase) >= r.sec_len));
    range_fail[3] <= (r.stages == 2'd3) || (r.mode == 2'd3);
    range_fail[4] <= rate_span >= (RATE_W + 1)'(r.code_rate);
    range_fail[5] <= rate_limit_dec >= (RATE_W + 4)'(64'd1 << 32);
    range_fail[6] <= {3'd0, chip_limit, 32'd0} > snap_capacity;
    range_fail[7] <= (47'({window, 8'd0}) > {r.code_len, 32'd0});
    range_fail[9] <= r.chan >= CHAN_W'(NUM_CHANNELS);
    range_fail[8] <= (RATE_W + 1)'(rate_span) >= ((RATE_W + 1)'(r.code_len) << 5);
  end

  assign range_error = |range_fail;

endmodule
