// Metric mantissas of one correlator lag
//
// P and R are shifted right by one shared amount until the largest of them
// fits 18 bits signed, then squared, and |P|^2 and R^2 are cut to 18-bit
// mantissas with a second shared shift. Both shifts truncate. The ratio of
// the two mantissas is the metric |P|^2 / R^2, so callers compare metrics by
// cross-multiplying mantissas and never divide.
module fmg_correlator_norm
  import fmg_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  csum_t                    in_p,
    input  logic signed [ SUM_W-1:0] in_r,
    output logic        [MANT_W-1:0] out_a,
    output logic        [MANT_W-1:0] out_b
);

  localparam int unsigned LATENCY = 6;
  localparam int unsigned SHIFT_W = $clog2(SUM_W + 1);
  localparam int unsigned SQUARE_W = 2 * MANT_W - 1;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned POWER_SHIFT_W = $clog2(POWER_W + 1);

  // The one's complement of a sum has a clear top bit, so its length is at
  // most SUM_W - 1 and the first shift at most SUM_W - MANT_W. The power
  // shift is at most POWER_W - MANT_W.
  localparam int unsigned MANT_SHIFT_W = $clog2(SUM_W - MANT_W + 1);
  localparam int unsigned CUT_W = $clog2(POWER_W - MANT_W + 1);

  // Bit length of a non-negative value, zero for zero
  function automatic logic [SHIFT_W-1:0] bit_length(logic [SUM_W-1:0] value);
    bit_length = '0;
    for (int unsigned i = 0; i < SUM_W; i++) begin
      if (value[i]) bit_length = SHIFT_W'(i + 1);
    end
  endfunction

  function automatic logic [POWER_SHIFT_W-1:0] power_length(logic [POWER_W-1:0] value);
    power_length = '0;
    for (int unsigned i = 0; i < POWER_W; i++) begin
      if (value[i]) power_length = POWER_SHIFT_W'(i + 1);
    end
  endfunction

  // Square of a signed mantissa
  // We square the one's complement m and add 2m + 1 for a negative value,
  // and sum only the triangle of partial products, half of a multiplier.
  function automatic logic [SQUARE_W-1:0] square(logic signed [MANT_W-1:0] value);
    logic [  MANT_W-2:0] magnitude;
    logic [SQUARE_W-1:0] row;
    magnitude = value[MANT_W-2:0] ^ {(MANT_W - 1) {value[MANT_W-1]}};
    square = value[MANT_W-1] ? SQUARE_W'({magnitude, 1'b1}) : '0;
    for (int unsigned i = 0; i < MANT_W - 1; i++) begin
      row = '0;
      row[2*i] = magnitude[i];
      for (int unsigned j = i + 1; j < MANT_W - 1; j++) begin
        row[i+j+1] = magnitude[i] & magnitude[j];
      end
      square = square + row;
    end
  endfunction

  logic        [      LATENCY-2:0] valid_q;

  logic        [        SUM_W-1:0] magnitude_bits;
  logic        [      SHIFT_W-1:0] length;
  logic        [ MANT_SHIFT_W-1:0] shift_q1;
  csum_t                           p_q1;
  logic signed [        SUM_W-1:0] r_q1;

  logic signed [       MANT_W-1:0] p_re_q2;
  logic signed [       MANT_W-1:0] p_im_q2;
  logic signed [       MANT_W-1:0] r_q2;

  logic        [     SQUARE_W-1:0] square_re_q3;
  logic        [     SQUARE_W-1:0] square_im_q3;
  logic        [     SQUARE_W-1:0] square_r_q3;

  logic        [      POWER_W-1:0] power_a_q4;
  logic        [      POWER_W-1:0] power_b_q4;

  logic        [POWER_SHIFT_W-1:0] power_bits;
  logic        [      POWER_W-1:0] power_a_q5;
  logic        [      POWER_W-1:0] power_b_q5;
  logic        [        CUT_W-1:0] power_shift_q5;

  // Only the low MANT_W bits survive the shifts
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [        SUM_W-1:0] p_re_shifted;
  logic signed [        SUM_W-1:0] p_im_shifted;
  logic signed [        SUM_W-1:0] r_shifted;
  logic        [      POWER_W-1:0] power_a_shifted;
  logic        [      POWER_W-1:0] power_b_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-3:0], in_valid};
    end
  end

  // Stage 1: shared exponent of P and R
  // XOR with the sign gives the bits a signed value needs, one's complement
  // style, so no negation is required.
  assign magnitude_bits = (in_p.re ^ {SUM_W{in_p.re[SUM_W-1]}})
                        | (in_p.im ^ {SUM_W{in_p.im[SUM_W-1]}})
                        | (in_r ^ {SUM_W{in_r[SUM_W-1]}});
  assign length = bit_length(magnitude_bits);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      shift_q1 <= (length > SHIFT_W'(MANT_W - 1)) ? MANT_SHIFT_W'(length - SHIFT_W'(MANT_W - 1)) : '0;
      p_q1 <= in_p;
      r_q1 <= in_r;
    end
  end

  // Stage 2: 18-bit P and R
  assign p_re_shifted = p_q1.re >>> shift_q1;
  assign p_im_shifted = p_q1.im >>> shift_q1;
  assign r_shifted    = r_q1 >>> shift_q1;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      p_re_q2 <= p_re_shifted[MANT_W-1:0];
      p_im_q2 <= p_im_shifted[MANT_W-1:0];
      r_q2    <= r_shifted[MANT_W-1:0];
    end
  end

  // Stage 3: squares
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      square_re_q3 <= square(p_re_q2);
      square_im_q3 <= square(p_im_q2);
      square_r_q3  <= square(r_q2);
    end
  end

  // Stage 4: |P|^2 and R^2
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      power_a_q4 <= POWER_W'(square_re_q3) + POWER_W'(square_im_q3);
      power_b_q4 <= POWER_W'(square_r_q3);
    end
  end

  // Stage 5: shared exponent of the powers
  assign power_bits = power_length(power_a_q4 | power_b_q4);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      power_a_q5 <= power_a_q4;
      power_b_q5 <= power_b_q4;
      power_shift_q5 <= (power_bits > POWER_SHIFT_W'(MANT_W)) ? CUT_W'(power_bits - POWER_SHIFT_W'(MANT_W)) : '0;
    end
  end

  // Stage 6: mantissas
  assign power_a_shifted = power_a_q5 >> power_shift_q5;
  assign power_b_shifted = power_b_q5 >> power_shift_q5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      out_a <= power_a_shifted[MANT_W-1:0];
      out_b <= power_b_shifted[MANT_W-1:0];
    end
  end

endmodule
