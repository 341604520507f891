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

  logic [LATENCY-2:0] valid_q;

  logic [SUM_W-1:0] magnitude_bits;
  logic [SHIFT_W-1:0] length;
  logic [MANT_SHIFT_W-1:0] shift;

  // Only the low MANT_W bits survive the shifts
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] p_re_shifted;
  logic signed [SUM_W-1:0] p_im_shifted;
  logic signed [SUM_W-1:0] r_shifted;
  logic [POWER_W-1:0] power_a_shifted;
  logic [POWER_W-1:0] power_b_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [MANT_W-1:0] p_re_q1;
  logic signed [MANT_W-1:0] p_im_q1;
  logic signed [MANT_W-1:0] r_q1;

  logic [POWER_W-1:0] power_a_q2;
  logic [POWER_W-1:0] power_b_q2;

  logic [POWER_SHIFT_W-1:0] power_bits;
  logic [CUT_W-1:0] power_shift;
  logic [LATENCY:3][MANT_W-1:0] mantissa_a_q;
  logic [LATENCY:3][MANT_W-1:0] mantissa_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-3:0], in_valid};
    end
  end

  // Stage 1: shared exponent and 18-bit P and R
  // XOR with the sign gives the bits a signed value needs, one's complement
  // style, so no negation is required.
  assign magnitude_bits = (in_p.re ^ {SUM_W{in_p.re[SUM_W-1]}})
                        | (in_p.im ^ {SUM_W{in_p.im[SUM_W-1]}})
                        | (in_r ^ {SUM_W{in_r[SUM_W-1]}});
  assign length = bit_length(magnitude_bits);
  assign shift = (length > SHIFT_W'(MANT_W - 1)) ? MANT_SHIFT_W'(length - SHIFT_W'(MANT_W - 1)) : '0;
  assign p_re_shifted = in_p.re >>> shift;
  assign p_im_shifted = in_p.im >>> shift;
  assign r_shifted = in_r >>> shift;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      p_re_q1 <= p_re_shifted[MANT_W-1:0];
      p_im_q1 <= p_im_shifted[MANT_W-1:0];
      r_q1    <= r_shifted[MANT_W-1:0];
    end
  end

  // Stage 2: |P|^2 and R^2
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      power_a_q2 <= POWER_W'(square(p_re_q1)) + POWER_W'(square(p_im_q1));
      power_b_q2 <= POWER_W'(square(r_q1));
    end
  end

  // Stage 3: shared exponent of the powers and mantissas
  assign power_bits = power_length(power_a_q2 | power_b_q2);
  assign power_shift = (power_bits > POWER_SHIFT_W'(MANT_W)) ?
      CUT_W'(power_bits - POWER_SHIFT_W'(MANT_W)) : '0;
  assign power_a_shifted = power_a_q2 >> power_shift;
  assign power_b_shifted = power_b_q2 >> power_shift;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      mantissa_a_q[3] <= power_a_shifted[MANT_W-1:0];
      mantissa_b_q[3] <= power_b_shifted[MANT_W-1:0];
    end
  end

  // Stages 4 to 6: the mantissas wait here, where they are narrowest
  for (genvar stage = 4; stage <= LATENCY; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      if (valid_q[stage-2]) begin
        mantissa_a_q[stage] <= mantissa_a_q[stage-1];
        mantissa_b_q[stage] <= mantissa_b_q[stage-1];
      end
    end
  end

  assign out_a = mantissa_a_q[LATENCY];
  assign out_b = mantissa_b_q[LATENCY];

endmodule
