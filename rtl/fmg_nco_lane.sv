// NCO derotator lane
//
// Each sample is rotated by exp(-j 2 pi phase / 2^24), where the phase is the
// product of the increment and the sample offset, so a lane keeps no state
// and can take samples of any stream in any order. The sine comes from a
// quarter-wave table sampled at the middle of each step and is corrected to
// first order with the remaining phase, which keeps the rotation accurate to
// the full 24-bit phase.
module fmg_nco_lane
  import fmg_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  cplx16_t                   in_sample,
    input  logic signed [PHASE_W-1:0] in_increment,
    input  logic        [       15:0] in_offset,
    output logic                      out_valid,
    output cplx16_t                   out_sample
);

  localparam int unsigned SPLIT_W = PHASE_W / 2;
  localparam int unsigned TABLE_W = 10;
  localparam int unsigned FRACTION_W = PHASE_W - 2 - TABLE_W;
  localparam int unsigned AMP_W = 16;
  localparam int unsigned DELTA_W = 17;
  localparam int unsigned CORRECTION_W = 10;
  localparam int unsigned COEFF_W = 18;
  localparam int unsigned ROTATED_W = SAMPLE_W_MAX + 1;
  localparam int unsigned PRODUCT_W = ROTATED_W + COEFF_W + 1;
  localparam int unsigned OUT_SHIFT = 17;

  // 2 pi * 2^14, turns a fraction step of 2^-24 turn into 2^-26 rad after >> 12
  localparam logic signed [COEFF_W-1:0] TWO_PI = COEFF_W'(102944);
  localparam logic signed [COEFF_W-1:0] COEFF_MAX = COEFF_W'((1 << (COEFF_W - 1)) - 1);
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [PRODUCT_W-OUT_SHIFT-1:0] OUT_MAX = (PRODUCT_W - OUT_SHIFT)'(32767);
  localparam logic signed [PRODUCT_W-OUT_SHIFT-1:0] OUT_MIN = -(PRODUCT_W - OUT_SHIFT)'(32768);

  logic        [          NCO_LATENCY:1] valid_q;

  logic        [            PHASE_W-1:0] phase_low;
  logic        [            SPLIT_W-1:0] phase_high;
  logic        [            PHASE_W-1:0] phase_low_q1;
  logic        [            SPLIT_W-1:0] phase_high_q1;
  cplx16_t                               sample_q1;

  logic        [            SPLIT_W-1:0] phase_upper;
  logic signed [         FRACTION_W-1:0] fraction;
  // Only the kept slices of these are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ FRACTION_W+COEFF_W-1:0] delta_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  upper_half;
  logic        [            TABLE_W-2:0] low_index;
  logic        [            TABLE_W-2:0] high_index;
  logic        [              AMP_W-1:0] rom_low;
  logic        [              AMP_W-1:0] rom_high;
  logic        [              AMP_W-1:0] rom_sin;
  logic        [              AMP_W-1:0] rom_cos;
  logic        [                    1:0] quadrant_q2;
  logic        [              AMP_W-1:0] sin_mag_q2;
  logic        [              AMP_W-1:0] cos_mag_q2;
  logic signed [            DELTA_W-1:0] delta_q2;
  cplx16_t                               sample_q2;

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [    DELTA_W+AMP_W+1-1:0] delta_sin;
  logic signed [    DELTA_W+AMP_W+1-1:0] delta_cos;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [          ROTATED_W-1:0] sample_re;
  logic signed [          ROTATED_W-1:0] sample_im;
  logic        [              AMP_W-1:0] sin_mag_q3;
  logic        [              AMP_W-1:0] cos_mag_q3;
  logic signed [       CORRECTION_W-1:0] correction_sin_q3;
  logic signed [       CORRECTION_W-1:0] correction_cos_q3;
  logic signed [          ROTATED_W-1:0] rotated_re_q3;
  logic signed [          ROTATED_W-1:0] rotated_im_q3;

  logic signed [            COEFF_W+1:0] cos_sum;
  logic signed [            COEFF_W+1:0] sin_sum;
  logic signed [            COEFF_W+1:0] cos_half;
  logic signed [            COEFF_W+1:0] sin_half;
  logic signed [            COEFF_W-1:0] cos_q4;
  logic signed [            COEFF_W-1:0] sin_q4;
  logic signed [          ROTATED_W-1:0] rotated_re_q4;
  logic signed [          ROTATED_W-1:0] rotated_im_q4;

  logic signed [          PRODUCT_W-1:0] re_cos_q5;
  logic signed [          PRODUCT_W-1:0] im_sin_q5;
  logic signed [          PRODUCT_W-1:0] im_cos_q5;
  logic signed [          PRODUCT_W-1:0] re_sin_q5;

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [          PRODUCT_W-1:0] sum_re;
  logic signed [          PRODUCT_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PRODUCT_W-OUT_SHIFT-1:0] scaled_re;
  logic signed [PRODUCT_W-OUT_SHIFT-1:0] scaled_im;

  // The datapath below has exactly six stages
  if (NCO_LATENCY != 6) begin : g_latency_check
    $error("fmg_nco_lane has 6 stages, NCO_LATENCY is %0d", NCO_LATENCY);
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NCO_LATENCY-1:1], in_valid};
    end
  end

  assign out_valid  = valid_q[NCO_LATENCY];

  // Stage 1: phase partial products
  // Only the low 24 bits of increment * offset are kept, so the upper half
  // of the increment needs just the low 12 bits of its product.
  assign phase_low  = PHASE_W'(in_increment[SPLIT_W-1:0] * in_offset);
  assign phase_high = SPLIT_W'(in_increment[PHASE_W-1:SPLIT_W] * in_offset[SPLIT_W-1:0]);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      phase_low_q1  <= phase_low;
      phase_high_q1 <= phase_high;
      sample_q1     <= in_sample;
    end
  end

  // Stage 2: table lookup and residual angle
  assign phase_upper = phase_low_q1[PHASE_W-1:SPLIT_W] + phase_high_q1;
  assign fraction = {~phase_low_q1[FRACTION_W-1], phase_low_q1[FRACTION_W-2:0]};
  assign delta_full = fraction * TWO_PI;

  // The table is sampled at step centres, so the cosine of entry i is entry
  // 1023 - i. One of the two always lies below entry 512, so a lane reads
  // each half of the table once and swaps the answers in the upper half.
  assign upper_half = phase_upper[TABLE_W-1];
  assign low_index = phase_upper[TABLE_W-2:0] ^ {(TABLE_W - 1) {upper_half}};
  assign high_index = ~low_index;

  fmg_sine_rom u_rom (
      .low_index     (low_index),
      .low_amplitude (rom_low),
      .high_index    (high_index),
      .high_amplitude(rom_high)
  );

  assign rom_sin = upper_half ? rom_high : rom_low;
  assign rom_cos = upper_half ? rom_low : rom_high;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      quadrant_q2 <= phase_upper[SPLIT_W-1:TABLE_W];
      sin_mag_q2  <= rom_sin;
      cos_mag_q2  <= rom_cos;
      delta_q2    <= delta_full[FRACTION_W+:DELTA_W];
      sample_q2   <= sample_q1;
    end
  end

  // Stage 3: first-order corrections and quadrant rotation
  assign delta_sin = delta_q2 * $signed({1'b0, sin_mag_q2});
  assign delta_cos = delta_q2 * $signed({1'b0, cos_mag_q2});

  always_comb begin
    unique case (quadrant_q2)
      2'd0: begin
        sample_re = ROTATED_W'(sample_q2.re);
        sample_im = ROTATED_W'(sample_q2.im);
      end
      2'd1: begin
        sample_re = ROTATED_W'(sample_q2.im);
        sample_im = -ROTATED_W'(sample_q2.re);
      end
      2'd2: begin
        sample_re = -ROTATED_W'(sample_q2.re);
        sample_im = -ROTATED_W'(sample_q2.im);
      end
      default: begin
        sample_re = -ROTATED_W'(sample_q2.im);
        sample_im = ROTATED_W'(sample_q2.re);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      sin_mag_q3        <= sin_mag_q2;
      cos_mag_q3        <= cos_mag_q2;
      correction_sin_q3 <= delta_sin[24+:CORRECTION_W];
      correction_cos_q3 <= delta_cos[24+:CORRECTION_W];
      rotated_re_q3     <= sample_re;
      rotated_im_q3     <= sample_im;
    end
  end

  // Stage 4: coefficients in units of 2^-17
  assign cos_sum = $signed(
      {2'b00, cos_mag_q3, 2'b00}
  ) - (COEFF_W + 2)'(correction_sin_q3) + (COEFF_W + 2)'(1);
  assign sin_sum = $signed(
      {2'b00, sin_mag_q3, 2'b00}
  ) + (COEFF_W + 2)'(correction_cos_q3) + (COEFF_W + 2)'(1);
  assign cos_half = cos_sum >>> 1;
  assign sin_half = sin_sum >>> 1;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      cos_q4        <= (cos_half > (COEFF_W + 2)'(COEFF_MAX)) ? COEFF_MAX : cos_half[COEFF_W-1:0];
      sin_q4        <= (sin_half > (COEFF_W + 2)'(COEFF_MAX)) ? COEFF_MAX : sin_half[COEFF_W-1:0];
      rotated_re_q4 <= rotated_re_q3;
      rotated_im_q4 <= rotated_im_q3;
    end
  end

  // Stage 5: products of (re + j im)(cos - j sin)
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      re_cos_q5 <= rotated_re_q4 * cos_q4 + ROUND_HALF;
      im_sin_q5 <= rotated_im_q4 * sin_q4;
      im_cos_q5 <= rotated_im_q4 * cos_q4 + ROUND_HALF;
      re_sin_q5 <= rotated_re_q4 * sin_q4;
    end
  end

  // Stage 6: sums, rounding and saturation
  assign sum_re    = re_cos_q5 + im_sin_q5;
  assign sum_im    = im_cos_q5 - re_sin_q5;
  assign scaled_re = sum_re[PRODUCT_W-1:OUT_SHIFT];
  assign scaled_im = sum_im[PRODUCT_W-1:OUT_SHIFT];

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      if (scaled_re > OUT_MAX) begin
        out_sample.re <= SAMPLE_W_MAX'(OUT_MAX);
      end else if (scaled_re < OUT_MIN) begin
        out_sample.re <= SAMPLE_W_MAX'(OUT_MIN);
      end else begin
        out_sample.re <= scaled_re[SAMPLE_W_MAX-1:0];
      end
      if (scaled_im > OUT_MAX) begin
        out_sample.im <= SAMPLE_W_MAX'(OUT_MAX);
      end else if (scaled_im < OUT_MIN) begin
        out_sample.im <= SAMPLE_W_MAX'(OUT_MIN);
      end else begin
        out_sample.im <= scaled_im[SAMPLE_W_MAX-1:0];
      end
    end
  end

endmodule
