// Twiddle multiplier between FFT butterfly groups
//
// Every sample is multiplied by W256^e, where e comes from the sample's
// position in the window. The position bits that pick the factor (FACTOR_LSB)
// and the index (INDEX_W bits from bit 2) are set per instance, as is the
// step of e (EXPONENT_SHIFT). The data is rounded to MULT_W bits before the
// multiply and the result by PRODUCT_SHIFT bits after it.
module fmg_fft_rotate #(
    parameter int unsigned IN_W = 19,
    parameter int unsigned OUT_W = 19,
    parameter int unsigned DROP = 1,
    parameter int unsigned PRODUCT_SHIFT = 13,
    parameter int unsigned INDEX_W = 6,
    parameter int unsigned FACTOR_LSB = 0,
    parameter int unsigned EXPONENT_SHIFT = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_first,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    output logic                    out_first,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  import fmg_pkg::BIN_W;

  localparam int unsigned MULT_W = 18;
  localparam int unsigned TWIDDLE_W = 16;
  localparam int unsigned MAG_W = 15;
  // A twiddle part is at most 2^14 in magnitude, so a product is at most
  // 2^31 and needs one bit less than its factors together
  localparam int unsigned PRODUCT_W = MULT_W + TWIDDLE_W - 1;

  // Products lose their low bits before the add to keep it near 32 bits
  localparam int unsigned TRUNCATE = 4;
  localparam int unsigned PART_W = PRODUCT_W - TRUNCATE;
  localparam int unsigned SUM_W = PART_W + 1;
  localparam int unsigned ROUND = PRODUCT_SHIFT - TRUNCATE;
  localparam int unsigned LATENCY = 6;

  logic [BIN_W-1:0] position;
  logic [BIN_W-1:0] position_q;
  logic [INDEX_W-1:0] index;
  logic [1:0] factor;
  logic [BIN_W-1:0] product_index;
  logic [LATENCY-1:0] first_q;

  logic [BIN_W-1:0] exponent_q1;
  logic [1:0] quadrant_q2;
  logic [MAG_W-1:0] rom_cos;
  logic [MAG_W-1:0] rom_sin;
  logic [MAG_W-1:0] cos_mag_q2;
  logic [MAG_W-1:0] sin_mag_q2;
  logic signed [TWIDDLE_W-1:0] cos_q3;
  logic signed [TWIDDLE_W-1:0] sin_q3;

  // Rounding drops the low bits of these and keeps the rest
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [IN_W:0] bias_re;
  logic signed [IN_W:0] bias_im;
  logic signed [MULT_W-1:0] data_re_q1;
  logic signed [MULT_W-1:0] data_im_q1;
  logic signed [MULT_W-1:0] data_re_q2;
  logic signed [MULT_W-1:0] data_im_q2;
  logic signed [MULT_W-1:0] data_re_q3;
  logic signed [MULT_W-1:0] data_im_q3;
  logic signed [PRODUCT_W-1:0] product_rc;
  logic signed [PRODUCT_W-1:0] product_is;
  logic signed [PRODUCT_W-1:0] product_ic;
  logic signed [PRODUCT_W-1:0] product_rs;
  logic signed [PART_W-1:0] part_rc_q4;
  logic signed [PART_W-1:0] part_is_q4;
  logic signed [PART_W-1:0] part_ic_q4;
  logic signed [PART_W-1:0] part_rs_q4;
  logic signed [SUM_W-1:0] sum_re_q5;
  logic signed [SUM_W-1:0] sum_im_q5;
  logic signed [SUM_W:0] rounded_re;
  logic signed [SUM_W:0] rounded_im;
  /* verilator lint_on UNUSEDSIGNAL */

  // Window position
  assign position = in_first ? '0 : position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      first_q    <= '0;
    end else begin
      position_q <= position + 1'b1;
      first_q    <= {first_q[LATENCY-2:0], in_first};
    end
  end

  assign out_first = first_q[LATENCY-1];

  // Stage 1: exponent and input rounding
  assign index = position[2+:INDEX_W];
  assign factor = {position[FACTOR_LSB], position[FACTOR_LSB+1]};
  assign product_index = (factor[0] ? BIN_W'(index) : '0) + (factor[1] ? BIN_W'(index) << 1 : '0);

  assign bias_re = (IN_W + 1)'(in_re) + (IN_W + 1)'((1 << (DROP - 1)) - 1) + (IN_W + 1)'(in_re[DROP]);
  assign bias_im = (IN_W + 1)'(in_im) + (IN_W + 1)'((1 << (DROP - 1)) - 1) + (IN_W + 1)'(in_im[DROP]);

  always_ff @(posedge clk) begin
    exponent_q1 <= product_index << EXPONENT_SHIFT;
    data_re_q1  <= bias_re[DROP+:MULT_W];
    data_im_q1  <= bias_im[DROP+:MULT_W];
  end

  // Stage 2: quarter-wave lookup
  fmg_fft_twiddle_rom u_rom (
      .index  (exponent_q1[5:0]),
      .cos_mag(rom_cos),
      .sin_mag(rom_sin)
  );

  always_ff @(posedge clk) begin
    quadrant_q2 <= exponent_q1[7:6];
    cos_mag_q2  <= rom_cos;
    sin_mag_q2  <= rom_sin;
    data_re_q2  <= data_re_q1;
    data_im_q2  <= data_im_q1;
  end

  // Stage 3: quadrant signs
  always_ff @(posedge clk) begin
    unique case (quadrant_q2)
      2'd0: begin
        cos_q3 <= TWIDDLE_W'(cos_mag_q2);
        sin_q3 <= TWIDDLE_W'(sin_mag_q2);
      end
      2'd1: begin
        cos_q3 <= -TWIDDLE_W'(sin_mag_q2);
        sin_q3 <= TWIDDLE_W'(cos_mag_q2);
      end
      2'd2: begin
        cos_q3 <= -TWIDDLE_W'(cos_mag_q2);
        sin_q3 <= -TWIDDLE_W'(sin_mag_q2);
      end
      default: begin
        cos_q3 <= TWIDDLE_W'(sin_mag_q2);
        sin_q3 <= -TWIDDLE_W'(cos_mag_q2);
      end
    endcase
    data_re_q3 <= data_re_q2;
    data_im_q3 <= data_im_q2;
  end

  // Stage 4: products of (re + j im)(cos - j sin)
  assign product_rc = data_re_q3 * cos_q3;
  assign product_is = data_im_q3 * sin_q3;
  assign product_ic = data_im_q3 * cos_q3;
  assign product_rs = data_re_q3 * sin_q3;

  always_ff @(posedge clk) begin
    part_rc_q4 <= product_rc[PRODUCT_W-1:TRUNCATE];
    part_is_q4 <= product_is[PRODUCT_W-1:TRUNCATE];
    part_ic_q4 <= product_ic[PRODUCT_W-1:TRUNCATE];
    part_rs_q4 <= product_rs[PRODUCT_W-1:TRUNCATE];
  end

  // Stage 5: sums
  always_ff @(posedge clk) begin
    sum_re_q5 <= SUM_W'(part_rc_q4) + SUM_W'(part_is_q4);
    sum_im_q5 <= SUM_W'(part_ic_q4) - SUM_W'(part_rs_q4);
  end

  // Stage 6: round half to even
  assign rounded_re = (SUM_W + 1)'(sum_re_q5) + (SUM_W + 1)'((1 << (ROUND - 1)) - 1) + (SUM_W + 1)'(sum_re_q5[ROUND]);
  assign rounded_im = (SUM_W + 1)'(sum_im_q5) + (SUM_W + 1)'((1 << (ROUND - 1)) - 1) + (SUM_W + 1)'(sum_im_q5[ROUND]);

  always_ff @(posedge clk) begin
    out_re <= rounded_re[ROUND+:OUT_W];
    out_im <= rounded_im[ROUND+:OUT_W];
  end

endmodule
