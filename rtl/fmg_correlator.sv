// Dual-lag delayed autocorrelator
//
// Every slot brings one sample of a stream with its lag and leaving taps, and
// we update that stream's running P and R sums at lags 64 and 128 in a small
// state store, read at the start of the pipeline and written back before the
// stream's next slot. The lag-64 metric is compared against the threshold and
// the lag-128 metric against the best one seen since the plateau began, both
// by cross-multiplying 18-bit mantissas. The sums, index and state of a
// sample wait for the decision in a delay RAM, and the result leaves exactly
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
  localparam int unsigned PREADD_W = SAMPLE_W_MAX + 1;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W_MAX - 1;
  localparam int unsigned POWER_W = 2 * SAMPLE_W_MAX;
  localparam int unsigned POWER_DELTA_W = POWER_W + 1;
  localparam int unsigned PRODUCT_W = SAMPLE_W_MAX + PREADD_W;
  localparam int unsigned PAIR_W = 2 * SAMPLE_W_MAX + 1;
  localparam int unsigned DELTA_W = PAIR_W + 1;
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned THR_PRODUCT_W = THR_W + MANT_W;
  localparam int unsigned CROSS_W = 2 * MANT_W;

  // Stage where the sums are complete and where the mantissas appear
  localparam int unsigned SUM_STAGE = 6;
  localparam int unsigned MANT_STAGE = 12;
  localparam int unsigned BEST_STAGE = 13;
  localparam int unsigned DECIDE_STAGE = 15;

  // Delay RAM rows, one written every cycle
  localparam int unsigned DELAY_DEPTH = NUM_SLOTS;
  localparam int unsigned DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int unsigned DELAY_CYCLES = DECIDE_STAGE - 1 - SUM_STAGE;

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

  // What waits in the delay RAM from the sums to the decision
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [INDEX_W-1:0]  index;
    stream_state_e       state;
    csum_t               p64;
    csum_t               p128;
    sum_t                r128;
  } corr_delay_t;

  // Operands of the three-multiply conjugate products
  typedef struct packed {
    cplx16_t                        now;
    cplx16_t                        lag64;
    cplx16_t                        lag128;
    cplx16_t                        leave128;
    cplx16_t                        leave192;
    logic signed [SAMPLE_W_MAX-1:0] leave256_re;
    logic signed [PREADD_W-1:0]     now_sum;
    logic signed [PREADD_W-1:0]     now_diff;
    logic signed [PREADD_W-1:0]     lag64_diff;
    logic signed [PREADD_W-1:0]     lag128_diff;
    logic signed [PREADD_W-1:0]     leave128_sum;
    logic signed [PREADD_W-1:0]     leave192_sum;
    logic signed [PREADD_W-1:0]     leave256_sum;
    logic signed [PREADD_W-1:0]     leave256_diff;
  } operands_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] k1;
    logic signed [PRODUCT_W-1:0] k2;
    logic signed [PRODUCT_W-1:0] k3;
  } gauss_terms_t;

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

  // Sample fields carried to the sums
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [INDEX_W-1:0]  index;
    stream_state_e       state;
    logic                clear;
    logic                gate;
    logic [THR_W-1:0]    thr64;
  } corr_tag_t;

  // Fields carried past the sums to the threshold
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic                gate;
    logic [THR_W-1:0]    thr64;
  } metric_tag_t;

  // Entering product now * conj(lag)
  //   k1 = a_r (b_r - b_i), k2 = b_r (a_i - a_r), k3 = b_i (a_r + a_i)
  //   Re = k1 + k3, Im = k1 + k2
  function automatic gauss_terms_t entering_terms(
      logic signed [SAMPLE_W_MAX-1:0] now_re, logic signed [PREADD_W-1:0] now_sum,
      logic signed [PREADD_W-1:0] now_diff, cplx16_t lag, logic signed [PREADD_W-1:0] lag_diff);
    entering_terms.k1 = now_re * lag_diff;
    entering_terms.k2 = lag.re * now_diff;
    entering_terms.k3 = lag.im * now_sum;
  endfunction

  // Leaving product a * conj(leave256)
  //   k1 = b_r (a_r + a_i), k2 = a_i (b_i - b_r), k3 = a_r (b_r + b_i)
  //   Re = k1 + k2, Im = k1 - k3
  function automatic gauss_terms_t leaving_terms(
      cplx16_t leave, logic signed [PREADD_W-1:0] leave_sum,
      logic signed [SAMPLE_W_MAX-1:0] leave256_re, logic signed [PREADD_W-1:0] leave256_sum,
      logic signed [PREADD_W-1:0] leave256_diff);
    leaving_terms.k1 = leave256_re * leave_sum;
    leaving_terms.k2 = leave.im * leave256_diff;
    leaving_terms.k3 = leave.re * leave256_sum;
  endfunction

  // The sums of the terms are exact in PAIR_W bits, so they may wrap on the way
  function automatic pair_t entering_pair(gauss_terms_t terms);
    entering_pair.re = PAIR_W'(terms.k1) + PAIR_W'(terms.k3);
    entering_pair.im = PAIR_W'(terms.k1) + PAIR_W'(terms.k2);
  endfunction

  function automatic pair_t leaving_pair(gauss_terms_t terms);
    leaving_pair.re = PAIR_W'(terms.k1) + PAIR_W'(terms.k2);
    leaving_pair.im = PAIR_W'(terms.k1) - PAIR_W'(terms.k3);
  endfunction

  // Square of a signed sample component
  // We square the one's complement m and add 2m + 1 for a negative value,
  // and sum only the triangle of partial products, half of a multiplier.
  function automatic logic [SQUARE_W-1:0] square(logic signed [SAMPLE_W_MAX-1:0] value);
    logic [SAMPLE_W_MAX-2:0] magnitude;
    logic [SQUARE_W-1:0] row;
    magnitude = value[SAMPLE_W_MAX-2:0] ^ {(SAMPLE_W_MAX - 1) {value[SAMPLE_W_MAX-1]}};
    square = value[SAMPLE_W_MAX-1] ? SQUARE_W'({magnitude, 1'b1}) : '0;
    for (int unsigned i = 0; i < SAMPLE_W_MAX - 1; i++) begin
      row = '0;
      row[2*i] = magnitude[i];
      for (int unsigned j = i + 1; j < SAMPLE_W_MAX - 1; j++) begin
        row[i+j+1] = magnitude[i] & magnitude[j];
      end
      square = square + row;
    end
  endfunction

  // Both squares go into one adder tree
  function automatic logic [POWER_W-1:0] power(cplx16_t a);
    power = POWER_W'(square(a.re)) + POWER_W'(square(a.im));
  endfunction

  function automatic logic signed [PREADD_W-1:0] preadd_sum(logic signed [SAMPLE_W_MAX-1:0] a,
                                                            logic signed [SAMPLE_W_MAX-1:0] b);
    preadd_sum = PREADD_W'(a) + PREADD_W'(b);
  endfunction

  function automatic logic signed [PREADD_W-1:0] preadd_diff(logic signed [SAMPLE_W_MAX-1:0] a,
                                                             logic signed [SAMPLE_W_MAX-1:0] b);
    preadd_diff = PREADD_W'(a) - PREADD_W'(b);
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
  logic         [        CORR_LATENCY:1] valid_q;
  corr_tag_t    [           SUM_STAGE:1] tag_q;
  metric_tag_t  [BEST_STAGE:SUM_STAGE+1] metric_tag_q;
  logic         [       NUM_STREAMS-1:0] stream_live_q;

  // Operands, products and sums
  operands_t                             operands_q1;
  gauss_terms_t                          now_lag64_q2;
  gauss_terms_t                          leave192_q2;
  gauss_terms_t                          now_lag128_q2;
  gauss_terms_t                          leave128_q2;
  logic         [           POWER_W-1:0] power_now_q2;
  logic         [           POWER_W-1:0] power_leave192_q2;
  logic         [           POWER_W-1:0] power_leave128_q2;

  pair_t                                 now_lag64_q3;
  pair_t                                 leave192_q3;
  pair_t                                 now_lag128_q3;
  pair_t                                 leave128_q3;
  logic signed  [     POWER_DELTA_W-1:0] delta_r64_q3;
  logic signed  [     POWER_DELTA_W-1:0] delta_r128_q3;

  delta_t                                delta_p64_q4;
  logic signed  [     POWER_DELTA_W-1:0] delta_r64_q4;
  delta_t                                delta_p128_q4;
  logic signed  [     POWER_DELTA_W-1:0] delta_r128_q4;

  corr_sums_t                            store_sums;
  corr_sums_t                            old_sums;
  logic                                  start_clear;
  logic         [          BEST_STAGE:5] restart_q;
  corr_split_t                           split_q5;
  corr_sums_t                            sums_q6;
  logic         [MANT_STAGE:SUM_STAGE+1] r64_positive_q;

  // Delay RAM
  logic         [      DELAY_ADDR_W-1:0] delay_pointer_q;
  corr_delay_t                           delay_write;
  corr_delay_t                           delayed;

  // Metric mantissas and comparisons
  logic         [            MANT_W-1:0] a64_q12;
  logic         [            MANT_W-1:0] b64_q12;
  logic         [            MANT_W-1:0] a128_q12;
  logic         [            MANT_W-1:0] b128_q12;
  logic         [            MANT_W-1:0] a64_q13;
  logic         [     THR_PRODUCT_W-1:0] threshold_q13;
  logic                                  gate_q13;
  logic         [            MANT_W-1:0] a128_q13;
  logic         [            MANT_W-1:0] b128_q13;
  corr_best_t                            store_best;
  corr_best_t                            best_start;
  logic                                  above64_q14;
  logic                                  restart_q14;
  logic         [            MANT_W-1:0] a128_q14;
  logic         [            MANT_W-1:0] b128_q14;
  corr_best_t                            best_q15;
  logic         [            MANT_W-1:0] a128_q15;
  logic         [            MANT_W-1:0] b128_q15;
  logic                                  above64_q15;
  logic         [           CROSS_W-1:0] cross_new_q15;
  logic         [           CROSS_W-1:0] cross_best_q15;
  logic                                  greater;
  logic                                  take;
  corr_best_t                            current;
  corr_best_t                            best_next;

  // The stage numbers below assume this latency
  if (CORR_LATENCY != DECIDE_STAGE + 1) begin : g_latency_check
    $error("fmg_correlator has 16 stages, CORR_LATENCY is %0d", CORR_LATENCY);
  end

  // Valid pipeline, delay pointer and stream store liveness
  // A stream whose store entry was never written since reset is cleared on
  // its first sample, so the RAM needs no initialization.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= '0;
      stream_live_q   <= '0;
      delay_pointer_q <= '0;
    end else begin
      valid_q         <= {valid_q[CORR_LATENCY-1:1], sched_corr_valid};
      delay_pointer_q <= delay_pointer_q + 1'b1;
      if (valid_q[SUM_STAGE]) begin
        stream_live_q[store_address(tag_q[SUM_STAGE].stream)] <= 1'b1;
      end
    end
  end

  // Stage 1: input register and pre-adds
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

  for (genvar stage = 2; stage <= SUM_STAGE; stage++) begin : g_tag
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Past the sums only the stream, gate and threshold go on
  always_ff @(posedge clk) begin
    if (valid_q[SUM_STAGE]) begin
      metric_tag_q[SUM_STAGE+1].stream <= tag_q[SUM_STAGE].stream;
      metric_tag_q[SUM_STAGE+1].gate   <= tag_q[SUM_STAGE].gate;
      metric_tag_q[SUM_STAGE+1].thr64  <= tag_q[SUM_STAGE].thr64;
    end
  end

  for (genvar stage = SUM_STAGE + 2; stage <= BEST_STAGE; stage++) begin : g_metric_tag
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        metric_tag_q[stage] <= metric_tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_corr_valid) begin
      operands_q1.now <= sched_corr_in.tap_now;
      operands_q1.lag64 <= sched_corr_in.tap_lag64;
      operands_q1.lag128 <= sched_corr_in.tap_lag128;
      operands_q1.leave128 <= sched_corr_in.tap_leave128;
      operands_q1.leave192 <= sched_corr_in.tap_leave192;
      operands_q1.leave256_re <= sched_corr_in.tap_leave256.re;
      operands_q1.now_sum <= preadd_sum(sched_corr_in.tap_now.re, sched_corr_in.tap_now.im);
      operands_q1.now_diff <= preadd_diff(sched_corr_in.tap_now.im, sched_corr_in.tap_now.re);
      operands_q1.lag64_diff <= preadd_diff(sched_corr_in.tap_lag64.re, sched_corr_in.tap_lag64.im);
      operands_q1.lag128_diff <= preadd_diff(
          sched_corr_in.tap_lag128.re, sched_corr_in.tap_lag128.im
      );
      operands_q1.leave128_sum <= preadd_sum(
          sched_corr_in.tap_leave128.re, sched_corr_in.tap_leave128.im
      );
      operands_q1.leave192_sum <= preadd_sum(
          sched_corr_in.tap_leave192.re, sched_corr_in.tap_leave192.im
      );
      operands_q1.leave256_sum <= preadd_sum(
          sched_corr_in.tap_leave256.re, sched_corr_in.tap_leave256.im
      );
      operands_q1.leave256_diff <= preadd_diff(
          sched_corr_in.tap_leave256.im, sched_corr_in.tap_leave256.re
      );
    end
  end

  // Stage 2: products and powers
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      now_lag64_q2 <= entering_terms(
          operands_q1.now.re,
          operands_q1.now_sum,
          operands_q1.now_diff,
          operands_q1.lag64,
          operands_q1.lag64_diff
      );
      now_lag128_q2 <= entering_terms(
          operands_q1.now.re,
          operands_q1.now_sum,
          operands_q1.now_diff,
          operands_q1.lag128,
          operands_q1.lag128_diff
      );
      leave192_q2 <= leaving_terms(
          operands_q1.leave192,
          operands_q1.leave192_sum,
          operands_q1.leave256_re,
          operands_q1.leave256_sum,
          operands_q1.leave256_diff
      );
      leave128_q2 <= leaving_terms(
          operands_q1.leave128,
          operands_q1.leave128_sum,
          operands_q1.leave256_re,
          operands_q1.leave256_sum,
          operands_q1.leave256_diff
      );
      power_now_q2 <= power(operands_q1.now);
      power_leave192_q2 <= power(operands_q1.leave192);
      power_leave128_q2 <= power(operands_q1.leave128);
    end
  end

  // Stage 3: complex products and power deltas
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      now_lag64_q3  <= entering_pair(now_lag64_q2);
      leave192_q3   <= leaving_pair(leave192_q2);
      now_lag128_q3 <= entering_pair(now_lag128_q2);
      leave128_q3   <= leaving_pair(leave128_q2);
      delta_r64_q3  <= POWER_DELTA_W'(power_now_q2) - POWER_DELTA_W'(power_leave192_q2);
      delta_r128_q3 <= POWER_DELTA_W'(power_now_q2) - POWER_DELTA_W'(power_leave128_q2);
    end
  end

  // Stage 4: entering minus leaving terms
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      delta_p64_q4.re  <= DELTA_W'(now_lag64_q3.re) - DELTA_W'(leave192_q3.re);
      delta_p64_q4.im  <= DELTA_W'(now_lag64_q3.im) - DELTA_W'(leave192_q3.im);
      delta_r64_q4     <= delta_r64_q3;
      delta_p128_q4.re <= DELTA_W'(now_lag128_q3.re) - DELTA_W'(leave128_q3.re);
      delta_p128_q4.im <= DELTA_W'(now_lag128_q3.im) - DELTA_W'(leave128_q3.im);
      delta_r128_q4    <= delta_r128_q3;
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
      split_q5.r64     <= split_add(old_sums.r64, DELTA_W'(delta_r64_q4));
      split_q5.p128_re <= split_add(old_sums.p128.re, delta_p128_q4.re);
      split_q5.p128_im <= split_add(old_sums.p128.im, delta_p128_q4.im);
      split_q5.r128    <= split_add(old_sums.r128, DELTA_W'(delta_r128_q4));
      restart_q[5]     <= start_clear;
    end
  end

  for (genvar stage = 6; stage <= BEST_STAGE; stage++) begin : g_restart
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

  // Delay RAM, written in stage 6 and read in stage 14
  // Every sample moves one stage a cycle, so the row written DELAY_CYCLES
  // cycles ago is this sample's own.
  always_comb begin
    delay_write.stream = tag_q[SUM_STAGE].stream;
    delay_write.index  = tag_q[SUM_STAGE].index;
    delay_write.state  = tag_q[SUM_STAGE].state;
    delay_write.p64    = sums_q6.p64;
    delay_write.p128   = sums_q6.p128;
    delay_write.r128   = sums_q6.r128;
  end

  fmg_ram_1r1w #(
      .WIDTH($bits(corr_delay_t)),
      .DEPTH(DELAY_DEPTH)
  ) u_delay (
      .clk          (clk),
      .read_enable  (valid_q[DECIDE_STAGE-1]),
      .read_address (delay_pointer_q - DELAY_ADDR_W'(DELAY_CYCLES)),
      .read_data    (delayed),
      .write_enable (valid_q[SUM_STAGE]),
      .write_address(delay_pointer_q),
      .write_data   (delay_write)
  );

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
      r64_positive_q[SUM_STAGE+1] <= !sums_q6.r64[SUM_W-1] && (sums_q6.r64 != '0);
    end
  end

  for (genvar stage = SUM_STAGE + 2; stage <= MANT_STAGE; stage++) begin : g_power
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        r64_positive_q[stage] <= r64_positive_q[stage-1];
      end
    end
  end

  // Stage 13: threshold product
  always_ff @(posedge clk) begin
    if (valid_q[MANT_STAGE]) begin
      a64_q13       <= a64_q12;
      threshold_q13 <= metric_tag_q[MANT_STAGE].thr64 * b64_q12;
      gate_q13      <= metric_tag_q[MANT_STAGE].gate && r64_positive_q[MANT_STAGE];
      a128_q13      <= a128_q12;
      b128_q13      <= b128_q12;
    end
  end

  // Best position store, read in stage 13 and written back with the choice
  fmg_ram_1r1w #(
      .WIDTH($bits(corr_best_t)),
      .DEPTH(NUM_STREAMS)
  ) u_best_store (
      .clk          (clk),
      .read_enable  (valid_q[BEST_STAGE]),
      .read_address (store_address(metric_tag_q[BEST_STAGE].stream)),
      .read_data    (store_best),
      .write_enable (valid_q[DECIDE_STAGE]),
      .write_address(store_address(delayed.stream)),
      .write_data   (best_next)
  );

  // Stage 14: threshold compare
  always_ff @(posedge clk) begin
    if (valid_q[BEST_STAGE]) begin
      above64_q14 <= gate_q13 && ({a64_q13, 16'b0} >= threshold_q13);
      restart_q14 <= restart_q[BEST_STAGE];
      a128_q14    <= a128_q13;
      b128_q14    <= b128_q13;
    end
  end

  // Stage 15: cross products
  assign best_start = restart_q14 ? '0 : store_best;

  always_ff @(posedge clk) begin
    if (valid_q[DECIDE_STAGE-1]) begin
      best_q15       <= best_start;
      a128_q15       <= a128_q14;
      b128_q15       <= b128_q14;
      above64_q15    <= above64_q14;
      cross_new_q15  <= CROSS_W'(a128_q14) * CROSS_W'(best_start.b128);
      cross_best_q15 <= CROSS_W'(best_start.a128) * CROSS_W'(b128_q14);
    end
  end

  // Best position update
  always_comb begin
    current.index = delayed.index;
    current.a128  = a128_q15;
    current.b128  = b128_q15;
    current.p64   = delayed.p64;
    current.p128  = delayed.p128;
    current.r128  = delayed.r128;
  end

  // Samples held below the threshold inside the plateau still compete
  assign greater = cross_new_q15 > cross_best_q15;
  assign take = (above64_q15 && delayed.state inside {ST_SEARCH, ST_TRACK})
              || (delayed.state == ST_PLATEAU && greater);
  assign best_next = take ? current : best_q15;

  // Stage 16: result
  always_ff @(posedge clk) begin
    if (valid_q[DECIDE_STAGE]) begin
      corr_sched_out.stream     <= delayed.stream;
      corr_sched_out.above64    <= above64_q15;
      corr_sched_out.best_index <= best_next.index;
      corr_sched_out.best_p64   <= best_next.p64;
      corr_sched_out.best_p128  <= best_next.p128;
      corr_sched_out.best_r128  <= best_next.r128;
      corr_sched_out.p128       <= delayed.p128;
      corr_sched_out.r128       <= delayed.r128;
    end
  end

  assign corr_sched_valid = valid_q[CORR_LATENCY];

endmodule
