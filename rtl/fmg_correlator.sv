// Dual-lag delayed autocorrelator
//
// Every slot brings one sample of a stream with its lag and leaving taps, and
// we update that stream's running P and R sums at lags 64 and 128 in a small
// state store, read at the start of the pipeline and written back before the
// stream's next slot. The lag-64 metric is compared against the threshold and
// the lag-128 metric against the best one seen since the plateau began, both
// by cross-multiplying 18-bit mantissas. The result leaves exactly
// CORR_LATENCY cycles after the sample came in.
module fmg_correlator
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      sched_corr_valid,
    input  corr_in_t  sched_corr_in,
    output logic      corr_sched_valid,
    output corr_out_t corr_sched_out
);

  localparam int unsigned STORE_ADDR_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W_MAX;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned DELTA_W = PAIR_W + 1;
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned THR_PRODUCT_W = THR_W + MANT_W;
  localparam int unsigned CROSS_W = 2 * MANT_W;

  // Stage where the sums are complete and where the mantissas appear
  localparam int unsigned SUM_STAGE = 6;
  localparam int unsigned MANT_STAGE = 12;
  localparam int unsigned DECIDE_STAGE = 14;

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    csum_t p64;
    sum_t  r64;
    csum_t p128;
    sum_t  r128;
  } corr_sums_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [MANT_W-1:0]  a128;
    logic [MANT_W-1:0]  b128;
    csum_t              p64;
    csum_t              p128;
    sum_t               r128;
  } corr_best_t;

  // Conjugate product terms of a * conj(b)
  typedef struct packed {
    logic signed [PRODUCT_W-1:0] rr;
    logic signed [PRODUCT_W-1:0] ii;
    logic signed [PRODUCT_W-1:0] ir;
    logic signed [PRODUCT_W-1:0] ri;
  } cross_terms_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] rr;
    logic signed [PRODUCT_W-1:0] ii;
  } square_terms_t;

  typedef struct packed {
    logic signed [PAIR_W-1:0] re;
    logic signed [PAIR_W-1:0] im;
  } pair_t;

  typedef struct packed {
    logic signed [DELTA_W-1:0] re;
    logic signed [DELTA_W-1:0] im;
  } delta_t;

  // One sum split for the two-stage accumulate
  typedef struct packed {
    logic [LOW_W:0]    low;
    logic [HIGH_W-1:0] old_high;
    logic [HIGH_W-1:0] delta_high;
  } split_t;

  typedef struct packed {
    split_t p64_re;
    split_t p64_im;
    split_t r64;
    split_t p128_re;
    split_t p128_im;
    split_t r128;
  } corr_split_t;

  // Sample fields carried down the pipeline
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [INDEX_W-1:0]  index;
    stream_state_e       state;
    logic                clear;
    logic                gate;
    logic [THR_W-1:0]    thr64;
  } corr_tag_t;

  function automatic cross_terms_t conj_product(cplx16_t a, cplx16_t b);
    conj_product.rr = a.re * b.re;
    conj_product.ii = a.im * b.im;
    conj_product.ir = a.im * b.re;
    conj_product.ri = a.re * b.im;
  endfunction

  function automatic pair_t pair_sum(cross_terms_t terms);
    pair_sum.re = PAIR_W'(terms.rr) + PAIR_W'(terms.ii);
    pair_sum.im = PAIR_W'(terms.ir) - PAIR_W'(terms.ri);
  endfunction

  function automatic square_terms_t squares(cplx16_t a);
    squares.rr = a.re * a.re;
    squares.ii = a.im * a.im;
  endfunction

  function automatic logic signed [PAIR_W-1:0] power(square_terms_t terms);
    power = PAIR_W'(terms.rr) + PAIR_W'(terms.ii);
  endfunction

  function automatic split_t split_add(sum_t old, logic signed [DELTA_W-1:0] delta);
    sum_t delta_wide;
    delta_wide = SUM_W'(delta);
    split_add.low = {1'b0, old[LOW_W-1:0]} + {1'b0, delta_wide[LOW_W-1:0]};
    split_add.old_high = old[SUM_W-1:LOW_W];
    split_add.delta_high = delta_wide[SUM_W-1:LOW_W];
  endfunction

  function automatic sum_t split_finish(split_t part);
    logic [HIGH_W-1:0] high;
    high = part.old_high + part.delta_high + HIGH_W'(part.low[LOW_W]);
    split_finish = {high, part.low[LOW_W-1:0]};
  endfunction

  // Streams at or above NUM_STREAMS never arrive, so the upper bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [STORE_ADDR_W-1:0] store_address(logic [STREAM_W-1:0] stream);
    if (NUM_STREAMS > 1) begin
      store_address = STORE_ADDR_W'(stream);
    end else begin
      store_address = '0;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pipeline valids and tags, stage k in element k
  logic          [            CORR_LATENCY:1] valid_q;
  corr_tag_t     [            DECIDE_STAGE:1] tag_q;
  logic          [           NUM_STREAMS-1:0] stream_live_q;

  // Taps, products and sums
  cplx16_t                                    tap_now_q1;
  cplx16_t                                    tap_lag64_q1;
  cplx16_t                                    tap_lag128_q1;
  cplx16_t                                    tap_leave128_q1;
  cplx16_t                                    tap_leave192_q1;
  cplx16_t                                    tap_leave256_q1;
  cross_terms_t                               now_lag64_q2;
  cross_terms_t                               leave192_q2;
  cross_terms_t                               now_lag128_q2;
  cross_terms_t                               leave128_q2;
  square_terms_t                              now_squares_q2;
  square_terms_t                              leave192_squares_q2;
  square_terms_t                              leave128_squares_q2;

  pair_t                                      now_lag64_q3;
  pair_t                                      leave192_q3;
  pair_t                                      now_lag128_q3;
  pair_t                                      leave128_q3;
  logic signed   [                PAIR_W-1:0] power_now_q3;
  logic signed   [                PAIR_W-1:0] power_leave192_q3;
  logic signed   [                PAIR_W-1:0] power_leave128_q3;

  delta_t                                     delta_p64_q4;
  logic signed   [               DELTA_W-1:0] delta_r64_q4;
  delta_t                                     delta_p128_q4;
  logic signed   [               DELTA_W-1:0] delta_r128_q4;

  corr_sums_t                                 store_sums;
  corr_sums_t                                 old_sums;
  logic                                       start_clear;
  logic          [              MANT_STAGE:5] restart_q;
  corr_split_t                                split_q5;
  corr_sums_t                                 sums_q6;

  // Current sums carried to the decision
  csum_t         [  DECIDE_STAGE:SUM_STAGE+1] p64_q;
  csum_t         [  DECIDE_STAGE:SUM_STAGE+1] p128_q;
  sum_t          [  DECIDE_STAGE:SUM_STAGE+1] r128_q;
  logic          [DECIDE_STAGE-1:SUM_STAGE+1] r64_positive_q;

  // Metric mantissas and comparisons
  logic          [                MANT_W-1:0] a64_q12;
  logic          [                MANT_W-1:0] b64_q12;
  logic          [                MANT_W-1:0] a128_q12;
  logic          [                MANT_W-1:0] b128_q12;
  corr_best_t                                 store_best;
  corr_best_t                                 best_start;
  corr_best_t                                 best_q13;
  logic          [                MANT_W-1:0] a64_q13;
  logic          [                MANT_W-1:0] a128_q13;
  logic          [                MANT_W-1:0] b128_q13;
  logic          [         THR_PRODUCT_W-1:0] threshold_q13;
  logic          [               CROSS_W-1:0] cross_new_q13;
  logic          [               CROSS_W-1:0] cross_best_q13;
  corr_best_t                                 best_q14;
  logic          [                MANT_W-1:0] a128_q14;
  logic          [                MANT_W-1:0] b128_q14;
  logic                                       above64_q14;
  logic                                       greater_q14;
  logic                                       take;
  corr_best_t                                 current;
  corr_best_t                                 best_next;
  corr_out_t                                  out_q15;

  // The stage numbers below assume this latency
  if (CORR_LATENCY != 16) begin : g_latency_check
    $error("fmg_correlator has 16 stages, CORR_LATENCY is %0d", CORR_LATENCY);
  end

  // Valid pipeline and stream store liveness
  // A stream whose store entry was never written since reset is cleared on
  // its first sample, so the RAM needs no initialization.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= '0;
      stream_live_q <= '0;
    end else begin
      valid_q <= {valid_q[CORR_LATENCY-1:1], sched_corr_valid};
      if (valid_q[SUM_STAGE]) begin
        stream_live_q[store_address(tag_q[SUM_STAGE].stream)] <= 1'b1;
      end
    end
  end

  // Stage 1: input register
  always_ff @(posedge clk) begin
    if (sched_corr_valid) begin
      tag_q[1].stream <= sched_corr_in.stream;
      tag_q[1].index  <= sched_corr_in.index;
      tag_q[1].state  <= sched_corr_in.state;
      tag_q[1].clear  <= sched_corr_in.clear;
      tag_q[1].gate   <= sched_corr_in.gate;
      tag_q[1].thr64  <= sched_corr_in.thr64;
    end
  end

  for (genvar stage = 2; stage <= DECIDE_STAGE; stage++) begin : g_tag
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_corr_valid) begin
      tap_now_q1      <= sched_corr_in.tap_now;
      tap_lag64_q1    <= sched_corr_in.tap_lag64;
      tap_lag128_q1   <= sched_corr_in.tap_lag128;
      tap_leave128_q1 <= sched_corr_in.tap_leave128;
      tap_leave192_q1 <= sched_corr_in.tap_leave192;
      tap_leave256_q1 <= sched_corr_in.tap_leave256;
    end
  end

  // Stage 2: tap products and squares
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      now_lag64_q2        <= conj_product(tap_now_q1, tap_lag64_q1);
      leave192_q2         <= conj_product(tap_leave192_q1, tap_leave256_q1);
      now_lag128_q2       <= conj_product(tap_now_q1, tap_lag128_q1);
      leave128_q2         <= conj_product(tap_leave128_q1, tap_leave256_q1);
      now_squares_q2      <= squares(tap_now_q1);
      leave192_squares_q2 <= squares(tap_leave192_q1);
      leave128_squares_q2 <= squares(tap_leave128_q1);
    end
  end

  // Stage 3: complex products and powers
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      now_lag64_q3      <= pair_sum(now_lag64_q2);
      leave192_q3       <= pair_sum(leave192_q2);
      now_lag128_q3     <= pair_sum(now_lag128_q2);
      leave128_q3       <= pair_sum(leave128_q2);
      power_now_q3      <= power(now_squares_q2);
      power_leave192_q3 <= power(leave192_squares_q2);
      power_leave128_q3 <= power(leave128_squares_q2);
    end
  end

  // Stage 4: entering minus leaving terms
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      delta_p64_q4.re  <= DELTA_W'(now_lag64_q3.re) - DELTA_W'(leave192_q3.re);
      delta_p64_q4.im  <= DELTA_W'(now_lag64_q3.im) - DELTA_W'(leave192_q3.im);
      delta_r64_q4     <= DELTA_W'(power_now_q3) - DELTA_W'(power_leave192_q3);
      delta_p128_q4.re <= DELTA_W'(now_lag128_q3.re) - DELTA_W'(leave128_q3.re);
      delta_p128_q4.im <= DELTA_W'(now_lag128_q3.im) - DELTA_W'(leave128_q3.im);
      delta_r128_q4    <= DELTA_W'(power_now_q3) - DELTA_W'(power_leave128_q3);
    end
  end

  // Sum store, read in stage 3 and written back in stage 6
  fmg_ram_1r1w #(
      .WIDTH($bits(corr_sums_t)),
      .DEPTH(NUM_STREAMS)
  ) u_sum_store (
      .clk          (clk),
      .read_enable  (valid_q[3]),
      .read_address (store_address(tag_q[3].stream)),
      .read_data    (store_sums),
      .write_enable (valid_q[SUM_STAGE]),
      .write_address(store_address(tag_q[SUM_STAGE].stream)),
      .write_data   (sums_q6)
  );

  // Stage 5: low halves of the accumulate
  assign start_clear = tag_q[4].clear || !stream_live_q[store_address(tag_q[4].stream)];
  assign old_sums    = start_clear ? '0 : store_sums;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      split_q5.p64_re  <= split_add(old_sums.p64.re, delta_p64_q4.re);
      split_q5.p64_im  <= split_add(old_sums.p64.im, delta_p64_q4.im);
      split_q5.r64     <= split_add(old_sums.r64, delta_r64_q4);
      split_q5.p128_re <= split_add(old_sums.p128.re, delta_p128_q4.re);
      split_q5.p128_im <= split_add(old_sums.p128.im, delta_p128_q4.im);
      split_q5.r128    <= split_add(old_sums.r128, delta_r128_q4);
      restart_q[5]     <= start_clear;
    end
  end

  for (genvar stage = 6; stage <= MANT_STAGE; stage++) begin : g_restart
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        restart_q[stage] <= restart_q[stage-1];
      end
    end
  end

  // Stage 6: high halves
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      sums_q6.p64.re  <= split_finish(split_q5.p64_re);
      sums_q6.p64.im  <= split_finish(split_q5.p64_im);
      sums_q6.r64     <= split_finish(split_q5.r64);
      sums_q6.p128.re <= split_finish(split_q5.p128_re);
      sums_q6.p128.im <= split_finish(split_q5.p128_im);
      sums_q6.r128    <= split_finish(split_q5.r128);
    end
  end

  // Stages 7 to 12: metric mantissas
  fmg_correlator_norm u_norm64 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[SUM_STAGE]),
      .in_p    (sums_q6.p64),
      .in_r    (sums_q6.r64),
      .out_a   (a64_q12),
      .out_b   (b64_q12)
  );

  fmg_correlator_norm u_norm128 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[SUM_STAGE]),
      .in_p    (sums_q6.p128),
      .in_r    (sums_q6.r128),
      .out_a   (a128_q12),
      .out_b   (b128_q12)
  );

  always_ff @(posedge clk) begin
    if (valid_q[SUM_STAGE]) begin
      p64_q[SUM_STAGE+1]          <= sums_q6.p64;
      p128_q[SUM_STAGE+1]         <= sums_q6.p128;
      r128_q[SUM_STAGE+1]         <= sums_q6.r128;
      r64_positive_q[SUM_STAGE+1] <= !sums_q6.r64[SUM_W-1] && (sums_q6.r64 != '0);
    end
  end

  for (genvar stage = SUM_STAGE + 2; stage <= DECIDE_STAGE; stage++) begin : g_sums
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        p64_q[stage]  <= p64_q[stage-1];
        p128_q[stage] <= p128_q[stage-1];
        r128_q[stage] <= r128_q[stage-1];
      end
    end
  end

  for (genvar stage = SUM_STAGE + 2; stage < DECIDE_STAGE; stage++) begin : g_power
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        r64_positive_q[stage] <= r64_positive_q[stage-1];
      end
    end
  end

  // Best position store, read in stage 11 and written back in stage 14
  fmg_ram_1r1w #(
      .WIDTH($bits(corr_best_t)),
      .DEPTH(NUM_STREAMS)
  ) u_best_store (
      .clk          (clk),
      .read_enable  (valid_q[MANT_STAGE-1]),
      .read_address (store_address(tag_q[MANT_STAGE-1].stream)),
      .read_data    (store_best),
      .write_enable (valid_q[DECIDE_STAGE]),
      .write_address(store_address(tag_q[DECIDE_STAGE].stream)),
      .write_data   (best_next)
  );

  // Stage 13: threshold and cross products
  assign best_start = restart_q[MANT_STAGE] ? '0 : store_best;

  always_ff @(posedge clk) begin
    if (valid_q[MANT_STAGE]) begin
      best_q13       <= best_start;
      a64_q13        <= a64_q12;
      a128_q13       <= a128_q12;
      b128_q13       <= b128_q12;
      threshold_q13  <= tag_q[MANT_STAGE].thr64 * b64_q12;
      cross_new_q13  <= CROSS_W'(a128_q12) * CROSS_W'(best_start.b128);
      cross_best_q13 <= CROSS_W'(best_start.a128) * CROSS_W'(b128_q12);
    end
  end

  // Stage 14: comparisons
  always_ff @(posedge clk) begin
    if (valid_q[13]) begin
      best_q14    <= best_q13;
      a128_q14    <= a128_q13;
      b128_q14    <= b128_q13;
      above64_q14 <= tag_q[13].gate && r64_positive_q[13]
                     && ({a64_q13, 16'b0} >= threshold_q13);
      greater_q14 <= cross_new_q13 > cross_best_q13;
    end
  end

  // Best position update
  always_comb begin
    current.index = tag_q[DECIDE_STAGE].index;
    current.a128  = a128_q14;
    current.b128  = b128_q14;
    current.p64   = p64_q[DECIDE_STAGE];
    current.p128  = p128_q[DECIDE_STAGE];
    current.r128  = r128_q[DECIDE_STAGE];
  end

  // Samples held below the threshold inside the plateau still compete
  assign take = (above64_q14 && tag_q[DECIDE_STAGE].state inside {ST_SEARCH, ST_TRACK})
              || (tag_q[DECIDE_STAGE].state == ST_PLATEAU && greater_q14);
  assign best_next = take ? current : best_q14;

  // Stages 15 and 16: result
  always_ff @(posedge clk) begin
    if (valid_q[DECIDE_STAGE]) begin
      out_q15.stream     <= tag_q[DECIDE_STAGE].stream;
      out_q15.above64    <= above64_q14;
      out_q15.best_index <= best_next.index;
      out_q15.best_p64   <= best_next.p64;
      out_q15.best_p128  <= best_next.p128;
      out_q15.best_r128  <= best_next.r128;
      out_q15.p128       <= p128_q[DECIDE_STAGE];
      out_q15.r128       <= r128_q[DECIDE_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[15]) begin
      corr_sched_out <= out_q15;
    end
  end

  assign corr_sched_valid = valid_q[CORR_LATENCY];

endmodule
