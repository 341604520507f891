// Multiply a carrier value by the stored inverse of its channel estimate
module fmg_chan_apply
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    input  cplx18_t  in_value,
    input  inverse_t in_inverse,
    input  side_t    in_side,
    output logic     out_valid,
    output cplx_eq_t out_value,
    output side_t    out_side,

    // The weight operands go to the phase correction multipliers instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  lend_t                     lend,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [2*INV_W-1:0] lent_square_re,
    output logic signed [2*INV_W-1:0] lent_square_im,
    output logic signed [2*INV_W-1:0] lent_scale_re,
    output logic signed [2*INV_W-1:0] lent_scale_im
);

  localparam int unsigned PRODUCT_W = FFT_OUT_W + INV_W;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned SCALED_W = PAIR_W + 3;
  // Saturation is symmetric because the pilot tracker negates these values to
  // strip the BPSK sign, and the most negative code would come back unchanged.
  localparam logic signed [SCALED_W-1:0] EQ_MAX = SCALED_W'((1 <<< (EQ_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] EQ_MIN = -EQ_MAX;

  logic [3:0] valid_q;

  logic signed [PRODUCT_W-1:0] rr_q1;
  logic signed [PRODUCT_W-1:0] ii_q1;
  logic signed [PRODUCT_W-1:0] ri_q1;
  logic signed [PRODUCT_W-1:0] ir_q1;
  logic [SHIFT_W-1:0] shift_q1;
  side_t side_q1;

  logic signed [PAIR_W-1:0] re_q2;
  logic signed [PAIR_W-1:0] im_q2;
  logic [SHIFT_W-1:0] shift_q2;
  side_t side_q2;

  logic signed [SCALED_W-1:0] re_q3;
  logic signed [SCALED_W-1:0] im_q3;
  side_t side_q3;

  logic signed [SCALED_W-1:0] re_rounded;
  logic signed [SCALED_W-1:0] im_rounded;

  logic signed [FFT_OUT_W-1:0] rr_a;
  logic signed [INV_W-1:0] rr_b;
  logic signed [FFT_OUT_W-1:0] ii_a;
  logic signed [INV_W-1:0] ii_b;
  logic signed [FFT_OUT_W-1:0] ri_a;
  logic signed [INV_W-1:0] ri_b;
  logic signed [FFT_OUT_W-1:0] ir_a;
  logic signed [INV_W-1:0] ir_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
    end
  end

  // Complex product, or the operands lent by the inverse pass
  assign rr_a = lend.square ? lend.square_value.re : in_value.re;
  assign rr_b = lend.square ? lend.square_value.re : in_inverse.mantissa.re;
  assign ii_a = lend.square ? lend.square_value.im : in_value.im;
  assign ii_b = lend.square ? lend.square_value.im : in_inverse.mantissa.im;
  assign ri_a = lend.scale ? lend.scale_value.re : in_value.re;
  assign ri_b = lend.scale ? lend.scale_factor : in_inverse.mantissa.im;
  assign ir_a = lend.scale ? lend.scale_value.im : in_value.im;
  assign ir_b = lend.scale ? lend.scale_factor : in_inverse.mantissa.re;

  always_ff @(posedge clk) begin
    if (in_valid || lend.square) begin
      rr_q1 <= rr_a * rr_b;
      ii_q1 <= ii_a * ii_b;
    end
    if (in_valid || lend.scale) begin
      ri_q1 <= ri_a * ri_b;
      ir_q1 <= ir_a * ir_b;
    end
    if (in_valid) begin
      shift_q1 <= in_inverse.shift;
      side_q1  <= in_side;
    end
    if (valid_q[0]) begin
      re_q2    <= PAIR_W'(rr_q1) - PAIR_W'(ii_q1);
      im_q2    <= PAIR_W'(ri_q1) + PAIR_W'(ir_q1);
      shift_q2 <= shift_q1;
      side_q2  <= side_q1;
    end
  end

  // Scale by the inverse exponent, keeping one bit for rounding
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      re_q3   <= (SCALED_W'(re_q2) <<< 3) >>> shift_q2;
      im_q3   <= (SCALED_W'(im_q2) <<< 3) >>> shift_q2;
      side_q3 <= side_q2;
    end
  end

  assign re_rounded = (re_q3 + SCALED_W'(1)) >>> 1;
  assign im_rounded = (im_q3 + SCALED_W'(1)) >>> 1;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      out_value.re <= saturate(re_rounded);
      out_value.im <= saturate(im_rounded);
      out_side     <= side_q3;
    end
  end

  assign out_valid = valid_q[3];

  assign lent_square_re = rr_q1;
  assign lent_square_im = ii_q1;
  assign lent_scale_re = ri_q1;
  assign lent_scale_im = ir_q1;

  function automatic logic signed [EQ_W-1:0] saturate(logic signed [SCALED_W-1:0] value);
    if (value > EQ_MAX) begin
      return EQ_MAX[EQ_W-1:0];
    end else if (value < EQ_MIN) begin
      return EQ_MIN[EQ_W-1:0];
    end
    return EQ_W'(value);
  endfunction

endmodule
