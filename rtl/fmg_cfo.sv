// Carrier frequency offset from the correlator sums
//
// The lag-64 sum of section A and the summed lag-128 sums of sections A and B
// are scaled to 18 bits and go through one CORDIC on consecutive cycles. The
// lag-128 angle gives the fine estimate within +/-1 subcarrier, and we add
// the multiple of 2 subcarriers that brings it nearest the lag-64 estimate,
// which covers +/-2. The lag-64 estimate is then weighted in by 1/8. Streams
// can post in adjacent slots, so requests wait in a queue with room for
// every stream and are launched a round apart.
module fmg_cfo
  import fmg_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         sched_cfo_valid,
    input  cfo_request_t sched_cfo_request,
    output logic         cfo_ft_valid,
    output ft_job_t      cfo_ft_job
);

  localparam int unsigned VECTOR_W = MANT_W;
  localparam int unsigned WIDE_W = SUM_W + 1;
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned LENGTH_W = $clog2(WIDE_W + 1);
  localparam int unsigned ANGLE_GUARD = 4;
  localparam int unsigned FINE_W = ANGLE_W + ANGLE_GUARD;
  localparam int unsigned ITERATIONS = 18;
  // Request to job, read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LATENCY = 6 + ITERATIONS + 1 + 5;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned ESTIMATE_W = FINE_W + 3;
  localparam int unsigned CFO_FRAC_W = 13;
  localparam int unsigned CFO_SHIFT = FINE_W - 1 - CFO_FRAC_W;

  // On faded frames the lag-64 error has about 2.4 times the variance of the
  // lag-128 one and is partly shared with it through section A. The best
  // linear weight is then about 0.13, so we take 1/8.
  localparam int unsigned WEIGHT64_SHIFT = 3;

  // Two subcarriers and one subcarrier in fine angle units (pi = 2^(FINE_W-1))
  localparam logic signed [ESTIMATE_W-1:0] TWO_CARRIERS = ESTIMATE_W'(1) <<< FINE_W;
  localparam logic signed [ESTIMATE_W-1:0] ONE_CARRIER = ESTIMATE_W'(1) <<< (FINE_W - 1);
  localparam logic signed [ESTIMATE_W-1:0] CFO_MAX = ESTIMATE_W'((1 << (CFO_W - 1)) - 1);
  localparam logic signed [ESTIMATE_W-1:0] CFO_MIN = -ESTIMATE_W'(1 << (CFO_W - 1));

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct packed {
    wide_t re;
    wide_t im;
  } wide_cplx_t;

  typedef struct packed {
    logic signed [VECTOR_W-1:0] re;
    logic signed [VECTOR_W-1:0] im;
  } vector_t;

  function automatic logic [LENGTH_W-1:0] bit_length(logic [WIDE_W-1:0] value);
    bit_length = '0;
    for (int unsigned i = 0; i < WIDE_W; i++) begin
      if (value[i]) bit_length = LENGTH_W'(i + 1);
    end
  endfunction

  function automatic logic [LENGTH_W-1:0] vector_length(wide_cplx_t value);
    vector_length = bit_length((value.re ^ {WIDE_W{value.re[WIDE_W-1]}}) |
                               (value.im ^ {WIDE_W{value.im[WIDE_W-1]}}));
  endfunction

  // Scales so that the larger part has exactly VECTOR_W-1 significant bits
  // Only the low VECTOR_W bits of the shifted parts are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vector_t scale(wide_cplx_t value, logic [LENGTH_W-1:0] length);
    wide_t re;
    wide_t im;
    if (length > LENGTH_W'(VECTOR_W - 1)) begin
      re = value.re >>> (length - LENGTH_W'(VECTOR_W - 1));
      im = value.im >>> (length - LENGTH_W'(VECTOR_W - 1));
    end else begin
      re = value.re <<< (LENGTH_W'(VECTOR_W - 1) - length);
      im = value.im <<< (LENGTH_W'(VECTOR_W - 1) - length);
    end
    scale.re = re[VECTOR_W-1:0];
    scale.im = im[VECTOR_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic wide_cplx_t widen(csum_t value);
    widen.re = WIDE_W'(value.re);
    widen.im = WIDE_W'(value.im);
  endfunction

  localparam int unsigned QUEUE_ADDR_W = $clog2(NUM_SLOTS);
  localparam int unsigned SPACING_W = $clog2(NUM_SLOTS) + 1;

  // Request queue
  logic         [QUEUE_ADDR_W-1:0] queue_write_q;
  logic         [QUEUE_ADDR_W-1:0] queue_read_q;
  logic         [  QUEUE_ADDR_W:0] queue_count_q;
  logic         [   SPACING_W-1:0] spacing_q;
  logic                            queue_pop;
  logic                            launch_valid;
  cfo_request_t                    launch_request;

  logic         [             5:1] valid_q;
  ft_job_t                         job_q;
  csum_t                           p64_q1;
  csum_t                           p128_a_q1;
  csum_t                           p128_b_q1;

  logic         [         LOW_W:0] low_re_q2;
  logic         [         LOW_W:0] low_im_q2;
  csum_t                           p128_a_q2;
  csum_t                           p128_b_q2;

  wide_cplx_t                      p128_q3;

  vector_t                         vector64_q;
  vector_t                         vector128_q;
  logic                            second_q6;

  logic                            cordic_valid;
  vector_t                         cordic_vector;
  logic                            angle_valid;
  logic signed  [      FINE_W-1:0] angle;
  logic                            angle_pair_q;
  logic signed  [      FINE_W-1:0] angle64_q;

  logic signed  [  ESTIMATE_W-1:0] estimate64;
  logic signed  [  ESTIMATE_W-1:0] estimate128;
  logic signed  [  ESTIMATE_W-1:0] distance;
  logic                            estimate_valid_q;
  logic         [             3:1] blend_valid_q;
  logic signed  [  ESTIMATE_W-1:0] estimate64_q1;
  logic signed  [  ESTIMATE_W-1:0] estimate128_q1;
  logic signed  [  ESTIMATE_W-1:0] carrier_step_q1;
  logic signed  [  ESTIMATE_W-1:0] estimate64_q2;
  logic signed  [  ESTIMATE_W-1:0] unwrapped_q2;
  logic signed  [  ESTIMATE_W-1:0] difference_q3;
  logic signed  [  ESTIMATE_W-1:0] base_q3;
  logic signed  [  ESTIMATE_W-1:0] blended;
  logic signed  [  ESTIMATE_W-1:0] estimate;

  // Request queue, one launch a round
  assign queue_pop = (queue_count_q != '0) && (spacing_q == SPACING_W'(NUM_SLOTS));

  fmg_ram_1r1w #(
      .WIDTH($bits(cfo_request_t)),
      .DEPTH(NUM_SLOTS)
  ) u_queue (
      .clk          (clk),
      .read_enable  (queue_pop),
      .read_address (queue_read_q),
      .read_data    (launch_request),
      .write_enable (sched_cfo_valid),
      .write_address(queue_write_q),
      .write_data   (sched_cfo_request)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
      spacing_q     <= SPACING_W'(NUM_SLOTS);
      launch_valid  <= 1'b0;
    end else begin
      if (sched_cfo_valid) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_ADDR_W + 1)'(sched_cfo_valid)
          - (QUEUE_ADDR_W + 1)'(queue_pop);
      if (queue_pop) begin
        spacing_q <= SPACING_W'(1);
      end else if (spacing_q != SPACING_W'(NUM_SLOTS)) begin
        spacing_q <= spacing_q + 1'b1;
      end
      launch_valid <= queue_pop;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      second_q6 <= 1'b0;
    end else begin
      valid_q   <= {valid_q[4:1], launch_valid};
      second_q6 <= valid_q[5];
    end
  end

  // Stage 1: request register, the job is held until its estimate leaves
  always_ff @(posedge clk) begin
    if (launch_valid) begin
      job_q     <= launch_request.job;
      p64_q1    <= launch_request.p64_a;
      p128_a_q1 <= launch_request.p128_a;
      p128_b_q1 <= launch_request.p128_b;
    end
  end

  // Stages 2 and 3: lag-128 sum of both sections, carry split
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      low_re_q2 <= {1'b0, p128_a_q1.re[LOW_W-1:0]} + {1'b0, p128_b_q1.re[LOW_W-1:0]};
      low_im_q2 <= {1'b0, p128_a_q1.im[LOW_W-1:0]} + {1'b0, p128_b_q1.im[LOW_W-1:0]};
      p128_a_q2 <= p128_a_q1;
      p128_b_q2 <= p128_b_q1;
    end
  end

  // The lag-64 sum is scaled at once and both vectors wait in one register
  // each, because launches are a round apart and the CORDIC takes them in
  // stages 5 and 6.
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      vector64_q <= scale(widen(p64_q1), vector_length(widen(p64_q1)));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      p128_q3.re <= {
        (WIDE_W - LOW_W)'($signed(
            p128_a_q2.re[SUM_W-1:LOW_W]
        )) + (WIDE_W - LOW_W)'($signed(
            p128_b_q2.re[SUM_W-1:LOW_W]
        )) + (WIDE_W - LOW_W)'(low_re_q2[LOW_W]),
        low_re_q2[LOW_W-1:0]
      };
      p128_q3.im <= {
        (WIDE_W - LOW_W)'($signed(
            p128_a_q2.im[SUM_W-1:LOW_W]
        )) + (WIDE_W - LOW_W)'($signed(
            p128_b_q2.im[SUM_W-1:LOW_W]
        )) + (WIDE_W - LOW_W)'(low_im_q2[LOW_W]),
        low_im_q2[LOW_W-1:0]
      };
    end
  end

  // Stage 4: lag-128 vector scaled to 18 bits
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      vector128_q <= scale(p128_q3, vector_length(p128_q3));
    end
  end

  // Shared CORDIC, lag 64 first and lag 128 on the next cycle
  assign cordic_valid  = valid_q[5] || second_q6;
  assign cordic_vector = second_q6 ? vector128_q : vector64_q;

  fmg_cordic #(
      .IN_W      (VECTOR_W),
      .ANGLE_W   (FINE_W),
      .ITERATIONS(ITERATIONS)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_valid),
      .in_x     (cordic_vector.re),
      .in_y     (cordic_vector.im),
      .out_valid(angle_valid),
      .out_angle(angle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_pair_q     <= 1'b0;
      blend_valid_q    <= '0;
      estimate_valid_q <= 1'b0;
      cfo_ft_valid     <= 1'b0;
    end else begin
      angle_pair_q     <= angle_valid && !angle_pair_q;
      blend_valid_q    <= {blend_valid_q[2:1], angle_valid && angle_pair_q};
      estimate_valid_q <= blend_valid_q[3];
      cfo_ft_valid     <= estimate_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid && !angle_pair_q) begin
      angle64_q <= angle;
    end
  end

  // Lag choice in fine units, where 2^(FINE_W-1) is one subcarrier
  assign estimate64  = ESTIMATE_W'(angle64_q) <<< 1;
  assign estimate128 = ESTIMATE_W'(angle);
  assign distance    = estimate64 - estimate128;

  always_ff @(posedge clk) begin
    if (angle_valid && angle_pair_q) begin
      estimate64_q1  <= estimate64;
      estimate128_q1 <= estimate128;
      if (distance > ONE_CARRIER) begin
        carrier_step_q1 <= TWO_CARRIERS;
      end else if (distance < -ONE_CARRIER) begin
        carrier_step_q1 <= -TWO_CARRIERS;
      end else begin
        carrier_step_q1 <= '0;
      end
    end
  end

  // Unwrapped lag-128 estimate, then the lag-64 weight
  always_ff @(posedge clk) begin
    if (blend_valid_q[1]) begin
      estimate64_q2 <= estimate64_q1;
      unwrapped_q2  <= estimate128_q1 + carrier_step_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (blend_valid_q[2]) begin
      difference_q3 <= estimate64_q2 - unwrapped_q2;
      base_q3       <= unwrapped_q2 + (ESTIMATE_W'(1) <<< (CFO_SHIFT - 1));
    end
  end

  assign blended = base_q3 + (difference_q3 >>> WEIGHT64_SHIFT);

  always_ff @(posedge clk) begin
    if (blend_valid_q[3]) begin
      estimate <= blended >>> CFO_SHIFT;
    end
  end

  // Estimate in 2^-13 subcarriers, saturated

  always_ff @(posedge clk) begin
    if (estimate_valid_q) begin
      cfo_ft_job <= job_q;
      if (estimate > CFO_MAX) begin
        cfo_ft_job.cfo <= CFO_W'(CFO_MAX);
      end else if (estimate < CFO_MIN) begin
        cfo_ft_job.cfo <= CFO_W'(CFO_MIN);
      end else begin
        cfo_ft_job.cfo <= estimate[CFO_W-1:0];
      end
    end
  end

endmodule
