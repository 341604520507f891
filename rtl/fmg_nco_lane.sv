// NCO derotator lane
//
// Each sample is rotated by exp(-j 2 pi phase / 2^24), where the phase is the
// product of the increment and the sample offset, so a lane keeps no state
// and can take samples of any stream in any order. A 256-entry octant table
// gives the cosine and sine at the middle of each step, and we correct both
// to first order with the remaining phase. Three multiplies then rotate the
// sample within the quadrant, and the quarter turns are made at the output by
// choosing the operands of the last subtraction.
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
  localparam int unsigned TABLE_INDEX_W = 8;
  localparam int unsigned FRACTION_W = PHASE_W - 3 - TABLE_INDEX_W;
  localparam int unsigned STEP_DROP = 2;
  localparam int unsigned STEP_W = FRACTION_W - STEP_DROP;
  localparam int unsigned COEFF_W = 18;
  localparam int unsigned SLOPE_W = 10;
  localparam int unsigned STEP_PRODUCT_W = STEP_W + SLOPE_W + 2;
  localparam int unsigned STEP_SHIFT = 12;
  localparam int unsigned CORRECTION_W = 10;
  localparam int unsigned DIFF_W = COEFF_W + 1;
  localparam int unsigned PAIR_W = SAMPLE_W_MAX + 1;
  localparam int unsigned PRODUCT_W = PAIR_W + COEFF_W + 1;
  localparam int unsigned TERM_DROP = 10;
  localparam int unsigned TERM_W = PRODUCT_W - TERM_DROP;
  localparam int unsigned OUT_SHIFT = COEFF_W - TERM_DROP;
  localparam int unsigned SCALED_W = TERM_W + 1 - OUT_SHIFT;

  localparam logic signed [TERM_W:0] ROUND_HALF = (TERM_W + 1)'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [SCALED_W-1:0] OUT_MAX = SCALED_W'(32767);
  localparam logic signed [SCALED_W-1:0] OUT_MIN = -SCALED_W'(32768);

  typedef enum logic [1:0] {
    QUARTER_0 = 2'd0,
    QUARTER_1 = 2'd1,
    QUARTER_2 = 2'd2,
    QUARTER_3 = 2'd3
  } quarter_e;

  logic        [      NCO_LATENCY:1] valid_q;

  // The two lowest bits are below the kept residual phase
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        PHASE_W-1:0] phase_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [        SPLIT_W-1:0] phase_high;
  logic        [PHASE_W-1:STEP_DROP] phase_low_q1;
  logic        [        SPLIT_W-1:0] phase_high_q1;
  cplx16_t                           sample_q1;

  logic        [        SPLIT_W-1:0] phase_upper;
  logic                              upper_octant;
  logic        [  TABLE_INDEX_W-1:0] table_index;
  logic        [        COEFF_W-1:0] table_cosine;
  logic        [        COEFF_W-1:0] table_sine;
  logic        [        SLOPE_W-1:0] table_cosine_slope;
  logic        [        SLOPE_W-1:0] table_sine_slope;
  quarter_e                          quarter_q2;
  logic signed [         STEP_W-1:0] step_q2;
  logic        [        COEFF_W-1:0] cosine_q2;
  logic        [        COEFF_W-1:0] sine_q2;
  logic        [        SLOPE_W-1:0] cosine_slope_q2;
  logic        [        SLOPE_W-1:0] sine_slope_q2;
  cplx16_t                           sample_q2;

  // Only the kept slices of these are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ STEP_PRODUCT_W-1:0] sine_step_product;
  logic signed [ STEP_PRODUCT_W-1:0] cosine_step_product;
  /* verilator lint_on UNUSEDSIGNAL */
  quarter_e                          quarter_q3;
  logic        [        COEFF_W-1:0] cosine_q3;
  logic        [        COEFF_W-1:0] sine_q3;
  logic signed [         DIFF_W-1:0] base_diff_q3;
  logic signed [   CORRECTION_W-1:0] sine_correction_q3;
  logic signed [   CORRECTION_W-1:0] cosine_correction_q3;
  cplx16_t                           sample_q3;

  // The top bit only feeds the range assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [          COEFF_W:0] cosine_sum;
  logic signed [          COEFF_W:0] sine_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  quarter_e                          quarter_q4;
  logic        [        COEFF_W-1:0] cosine_q4;
  logic        [        COEFF_W-1:0] sine_q4;
  logic signed [         DIFF_W-1:0] diff_q4;
  logic signed [         PAIR_W-1:0] pair_sum_q4;
  logic signed [         PAIR_W-1:0] pair_diff_q4;
  logic signed [   SAMPLE_W_MAX-1:0] sample_im_q4;

  // Product bits below TERM_DROP are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [      PRODUCT_W-1:0] cosine_product;
  logic signed [      PRODUCT_W-1:0] sine_product;
  logic signed [      PRODUCT_W-1:0] diff_product;
  /* verilator lint_on UNUSEDSIGNAL */
  quarter_e                          quarter_q5;
  logic signed [         TERM_W-1:0] cosine_term_q5;
  logic signed [         TERM_W-1:0] sine_term_q5;
  logic signed [         TERM_W-1:0] diff_term_q5;

  logic signed [         TERM_W-1:0] plus_re;
  logic signed [         TERM_W-1:0] minus_re;
  logic signed [         TERM_W-1:0] plus_im;
  logic signed [         TERM_W-1:0] minus_im;
  // Sum bits below OUT_SHIFT fall away after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [           TERM_W:0] sum_re;
  logic signed [           TERM_W:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [       SCALED_W-1:0] scaled_re;
  logic signed [       SCALED_W-1:0] scaled_im;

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
      phase_low_q1  <= phase_low[PHASE_W-1:STEP_DROP];
      phase_high_q1 <= phase_high;
      sample_q1     <= in_sample;
    end
  end

  // Stage 2: octant table
  // The table covers the first octant. In the second one we read the mirror
  // entry and swap cosine and sine, and the residual phase stays as it is
  // because the mirrored steps are centred on the same points.
  assign phase_upper  = phase_low_q1[PHASE_W-1:SPLIT_W] + phase_high_q1;
  assign upper_octant = phase_upper[SPLIT_W-3];
  assign table_index  = phase_upper[SPLIT_W-4-:TABLE_INDEX_W] ^ {TABLE_INDEX_W{upper_octant}};

  fmg_sine_rom u_rom (
      .index       (table_index),
      .cosine      (table_cosine),
      .sine        (table_sine),
      .cosine_slope(table_cosine_slope),
      .sine_slope  (table_sine_slope)
  );

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      quarter_q2      <= quarter_e'(phase_upper[SPLIT_W-1-:2]);
      step_q2         <= {~phase_upper[0], phase_low_q1[SPLIT_W-1:STEP_DROP]};
      cosine_q2       <= upper_octant ? table_sine : table_cosine;
      sine_q2         <= upper_octant ? table_cosine : table_sine;
      cosine_slope_q2 <= upper_octant ? table_sine_slope : table_cosine_slope;
      sine_slope_q2   <= upper_octant ? table_cosine_slope : table_sine_slope;
      sample_q2       <= sample_q1;
    end
  end

  // Stage 3: first-order corrections
  // The step is the residual phase rounded down, so appending a one centres
  // it on its interval and inverting it then negates it exactly.
  assign sine_step_product   = $signed({step_q2, 1'b1}) * $signed({1'b0, cosine_slope_q2});
  assign cosine_step_product = $signed({~step_q2, 1'b1}) * $signed({1'b0, sine_slope_q2});

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      quarter_q3           <= quarter_q2;
      cosine_q3            <= cosine_q2;
      sine_q3              <= sine_q2;
      base_diff_q3         <= $signed({1'b0, cosine_q2}) - $signed({1'b0, sine_q2});
      sine_correction_q3   <= sine_step_product[STEP_SHIFT+:CORRECTION_W];
      cosine_correction_q3 <= cosine_step_product[STEP_SHIFT+:CORRECTION_W];
      sample_q3            <= sample_q2;
    end
  end

  // Stage 4: coefficients and sample pairs
  // The table generator checks that both sums stay inside COEFF_W bits.
  assign cosine_sum = $signed({1'b0, cosine_q3}) + (COEFF_W + 1)'(cosine_correction_q3);
  assign sine_sum   = $signed({1'b0, sine_q3}) + (COEFF_W + 1)'(sine_correction_q3);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      quarter_q4   <= quarter_q3;
      cosine_q4    <= cosine_sum[COEFF_W-1:0];
      sine_q4      <= sine_sum[COEFF_W-1:0];
      diff_q4      <= base_diff_q3 + DIFF_W'(cosine_correction_q3) - DIFF_W'(sine_correction_q3);
      pair_sum_q4  <= PAIR_W'(sample_q3.re) + PAIR_W'(sample_q3.im);
      pair_diff_q4 <= PAIR_W'(sample_q3.re) - PAIR_W'(sample_q3.im);
      sample_im_q4 <= sample_q3.im;
    end
  end

  // Stage 5: three products of (re + j im)(cos - j sin)
  // re cos + im sin = cos (re + im) - im (cos - sin), and
  // im cos - re sin = im (cos - sin) - sin (re - im).
  assign cosine_product = pair_sum_q4 * $signed({1'b0, cosine_q4});
  assign sine_product   = pair_diff_q4 * $signed({1'b0, sine_q4});
  assign diff_product   = sample_im_q4 * diff_q4;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      quarter_q5     <= quarter_q4;
      cosine_term_q5 <= cosine_product[PRODUCT_W-1:TERM_DROP];
      sine_term_q5   <= sine_product[PRODUCT_W-1:TERM_DROP];
      diff_term_q5   <= diff_product[PRODUCT_W-1:TERM_DROP];
    end
  end

  // Stage 6: quarter turn, rounding and saturation
  // A quarter turn swaps the outputs and negates one, and each output is a
  // difference of two terms, so negating it only swaps the operands.
  always_comb begin
    unique case (quarter_q5)
      QUARTER_0: begin
        plus_re  = cosine_term_q5;
        minus_re = diff_term_q5;
        plus_im  = diff_term_q5;
        minus_im = sine_term_q5;
      end
      QUARTER_1: begin
        plus_re  = diff_term_q5;
        minus_re = sine_term_q5;
        plus_im  = diff_term_q5;
        minus_im = cosine_term_q5;
      end
      QUARTER_2: begin
        plus_re  = diff_term_q5;
        minus_re = cosine_term_q5;
        plus_im  = sine_term_q5;
        minus_im = diff_term_q5;
      end
      default: begin
        plus_re  = sine_term_q5;
        minus_re = diff_term_q5;
        plus_im  = cosine_term_q5;
        minus_im = diff_term_q5;
      end
    endcase
  end

  assign sum_re    = (TERM_W + 1)'(plus_re) - (TERM_W + 1)'(minus_re) + ROUND_HALF;
  assign sum_im    = (TERM_W + 1)'(plus_im) - (TERM_W + 1)'(minus_im) + ROUND_HALF;
  assign scaled_re = sum_re[TERM_W:OUT_SHIFT];
  assign scaled_im = sum_im[TERM_W:OUT_SHIFT];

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
