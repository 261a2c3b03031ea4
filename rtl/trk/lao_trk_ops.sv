// Function units of the loop datapath with their operand selection and result registers.
module lao_trk_ops
  import lao_pkg::*;
  import lao_trk_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // ISSUE
  input  logic       cordic_go,
  input  logic       div_go,
  input  logic       div_second,  // the division of the code error
  input  logic       mul_go,
  input  logic [2:0] mul_group,   // multiplier step, 0 to 4
  input  logic [3:0] op_idx,
  output logic       idle,

  // OPERANDS
  input sum_t        [NUM_PILOT_TAPS-1:0] taps_in,
  input logic                             prompt_full,
  input logic                             mode_b,
  input logic signed [         ANG_W-1:0] err_phase,
  input logic signed [         ANG_W-1:0] err_freq,
  input logic        [        ECNT_W-1:0] n_in,
  input logic signed [        DIVY_W-1:0] num_main,
  input logic        [        DIVX_W-1:0] den_main,
  input logic signed [        DIVY_W-1:0] num_side,
  input logic        [        DIVX_W-1:0] den_side,
  input logic        [       RATIO_W-1:0] ratio,
  input logic        [         OFF_W-1:0] half_main,
  input logic        [         OFF_W-1:0] off_sb,
  input logic signed [         ANG_W+1:0] d_main,
  // only the gains are used here, not the thresholds
  /* verilator lint_off UNUSEDSIGNAL */
  input coef_t                            coef,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic signed [        CARR_W-1:0] carr_delta,
  input logic signed [              19:0] cn0_x,
  input logic signed [        LSUM_W-1:0] side_mean,
  input logic        [              16:0] side_mult,

  // RESULTS
  output logic signed [ ANG_W-1:0] phi,
  output logic        [ MAG_W-1:0] mag [ 7],
  output logic signed [PROD_W-1:0] prod[12]
);

  localparam int unsigned DB_PER_OCTAVE = 49321;  // 10 log10(2) x 2^14

  logic signed [QUO_W:0] e_n;
  logic signed [QUO_W:0] f_n;
  logic signed [QUO_W:0] d_n;
  logic signed [QUO_W:0] quo_main;
  logic signed [QUO_W:0] quo_side;
  logic signed [QUO_W:0] half_period;

  logic [4:0] cordic_pend;
  logic [5:0] div_pend;
  logic [2:0] mul_pend;

  // UNITS
  logic cordic_in_valid;
  logic [2:0] cordic_in_tag;
  sum_t cordic_in_vec;
  logic cordic_out_valid;
  logic [2:0] cordic_out_tag;
  logic signed [ANG_W-1:0] cordic_out_phi;
  logic [MAG_W-1:0] cordic_out_mag;

  logic div_in_valid;
  logic [2:0] div_in_tag;
  logic signed [DIVY_W-1:0] div_in_y;
  logic [DIVX_W-1:0] div_in_x;
  logic div_out_valid;
  logic [2:0] div_out_tag;
  logic signed [QUO_W:0] div_out_q;

  logic mul_in_valid;
  logic [3:0] mul_in_tag;
  logic signed [MULA_W-1:0] mul_in_a;
  logic [MULB_W-1:0] mul_in_b;
  logic mul_out_valid;
  logic [3:0] mul_out_tag;
  logic signed [PROD_W-1:0] mul_out_p;

  lao_trk_cordic #(
    .ID_W(3)
  ) u_cordic (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cordic_in_valid),
    .in_tag   (cordic_in_tag),
    .in_vec   (cordic_in_vec),
    .out_valid(cordic_out_valid),
    .out_tag  (cordic_out_tag),
    .out_phi  (cordic_out_phi),
    .out_mag  (cordic_out_mag)
  );

  lao_trk_div #(
    .ID_W(3)
  ) u_div (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (div_in_valid),
    .in_tag   (div_in_tag),
    .in_y     (div_in_y),
    .in_x     (div_in_x),
    .out_valid(div_out_valid),
    .out_tag  (div_out_tag),
    .out_q    (div_out_q)
  );

  lao_trk_mul #(
    .ID_W(4)
  ) u_mul (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (mul_in_valid),
    .in_tag   (mul_in_tag),
    .in_a     (mul_in_a),
    .in_b     (mul_in_b),
    .out_valid(mul_out_valid),
    .out_tag  (mul_out_tag),
    .out_p    (mul_out_p)
  );

  // OPERAND SELECTION
  always_comb begin
    cordic_in_valid = cordic_go;
    cordic_in_tag   = op_idx[2:0];
    case (op_idx[2:0])
      3'd0:    cordic_in_vec = prompt_full ? taps_in[1] : (mode_b ? taps_in[7] : taps_in[4]);
      3'd1:    cordic_in_vec = taps_in[0];
      3'd2:    cordic_in_vec = taps_in[2];
      3'd3:    cordic_in_vec = taps_in[3];
      3'd4:    cordic_in_vec = taps_in[6];
      3'd5:    cordic_in_vec = taps_in[5];
      default: cordic_in_vec = taps_in[8];
    endcase
  end

  always_comb begin
    div_in_valid = div_go;
    div_in_tag   = div_second ? 3'd5 : op_idx[2:0];
    div_in_y     = '0;
    div_in_x     = n_in;
    case (div_in_tag)
      3'd0: div_in_y = DIVY_W'(err_phase) <<< 24;
      3'd1: div_in_y = DIVY_W'(err_freq) <<< 24;
      3'd2: begin
        div_in_y = num_main;
        div_in_x = den_main;
      end
      3'd3: begin
        div_in_y = num_side;
        div_in_x = den_side;
      end
      3'd4: begin
        div_in_y = DIVY_W'(1) <<< 35;
        div_in_x = DIVX_W'(ratio);
      end
      default: div_in_y = DIVY_W'(d_main) <<< 24;
    endcase
  end

  always_comb begin
    mul_in_valid = mul_go;
    case (mul_group)
      3'd0:    mul_in_tag = op_idx;
      3'd1:    mul_in_tag = 4'd6 + op_idx;
      3'd2:    mul_in_tag = 4'd8;
      3'd3:    mul_in_tag = 4'd9 + op_idx;
      default: mul_in_tag = 4'd11;
    endcase
    mul_in_a = '0;
    mul_in_b = '0;
    case (mul_in_tag)
      4'd0: begin
        mul_in_a = MULA_W'(quo_main);
        mul_in_b = MULB_W'(9'd256 - 9'(half_main));
      end
      4'd1: begin
        mul_in_a = MULA_W'(quo_side);
        mul_in_b = MULB_W'(9'd256 - 9'(off_sb));
      end
      4'd2: begin
        mul_in_a = MULA_W'(e_n);
        mul_in_b = MULB_W'(coef.k3);
      end
      4'd3: begin
        mul_in_a = MULA_W'(e_n);
        mul_in_b = MULB_W'(coef.k2);
      end
      4'd4: begin
        mul_in_a = MULA_W'(e_n);
        mul_in_b = MULB_W'(coef.k1);
      end
      4'd5: begin
        mul_in_a = MULA_W'(f_n);
        mul_in_b = MULB_W'(coef.f1);
      end
      4'd6: begin
        mul_in_a = MULA_W'(d_n);
        mul_in_b = MULB_W'(coef.c2);
      end
      4'd7: begin
        mul_in_a = MULA_W'(d_n);
        mul_in_b = MULB_W'(coef.c1);
      end
      4'd8: begin
        mul_in_a = MULA_W'(carr_delta);
        mul_in_b = MULB_W'(coef.aid);
      end
      4'd9: begin
        mul_in_a = MULA_W'(cn0_x);
        mul_in_b = MULB_W'(DB_PER_OCTAVE);
      end
      4'd10: begin
        mul_in_a = (side_mean < 0) ? -MULA_W'(side_mean) : MULA_W'(side_mean);
        mul_in_b = MULB_W'(ratio);
      end
      default: begin
        mul_in_a = MULA_W'(half_period);
        mul_in_b = side_mult;
      end
    endcase
  end

  // RESULT CAPTURE
  always_ff @(posedge clk) begin
    if (cordic_out_valid) begin
      mag[cordic_out_tag] <= cordic_out_mag;
      if (cordic_out_tag == 3'd0) begin
        phi <= cordic_out_phi;
      end
    end
    if (div_out_valid) begin
      case (div_out_tag)
        3'd0:    e_n <= div_out_q;
        3'd1:    f_n <= div_out_q;
        3'd2:    quo_main <= div_out_q;
        3'd3:    quo_side <= div_out_q;
        3'd4:    half_period <= div_out_q;
        default: d_n <= div_out_q;
      endcase
    end
    if (mul_out_valid) begin
      prod[mul_out_tag] <= mul_out_p;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cordic_pend <= '0;
      div_pend    <= '0;
      mul_pend    <= '0;
    end else begin
      cordic_pend <= cordic_pend + 5'(cordic_in_valid) - 5'(cordic_out_valid);
      div_pend    <= div_pend + 6'(div_in_valid) - 6'(div_out_valid);
      mul_pend    <= mul_pend + 3'(mul_in_valid) - 3'(mul_out_valid);
    end
  end

  assign idle = (cordic_pend == '0) && (div_pend == '0) && (mul_pend == '0);

endmodule
