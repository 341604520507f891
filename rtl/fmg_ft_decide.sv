// Frame decision and FRAME header assembly
module fmg_ft_decide
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  CYCLE_W-1:0]              sched_all_cycle,
    input logic [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,

    input logic                        start,
    input ft_ctx_t                     ctx,
    input logic                        found,
    input logic                        low_metric,
    input logic        [   MANT_W-1:0] peak_numerator,
    input logic        [   MANT_W-1:0] peak_denominator,
    input logic signed [      POS_W:0] body_pos,
    input logic signed [      POS_W:0] window_pos,
    input logic                        far_path,
    input logic                        far_lost,
    input logic                        at_edge,
    input logic        [FAR_MAG_W-1:0] mag_before,
    input logic        [FAR_MAG_W-1:0] mag_at,
    input logic        [FAR_MAG_W-1:0] mag_after,
    input side_t                       side_start,
    input side_t                       side_end,

    output logic          ft_all_decision_valid,
    output decision_t     ft_all_decision,
    output logic          ft_out_header_valid,
    output header_entry_t ft_out_header,

    output logic busy,
    output logic count_frame,
    output logic count_false,
    output logic count_late,
    output logic count_stale,
    output logic [STREAM_W-1:0] count_stream
);

  localparam int unsigned DIVIDE_W = FAR_MAG_W + 5;
  localparam int unsigned METRIC_BITS = 5;
  localparam int unsigned FRAC_BITS = 8;
  localparam int unsigned STEP_W = 4;
  localparam logic signed [7:0] FRAC_MAX = 8'sd63;
  localparam logic signed [7:0] FRAC_MIN = -8'sd64;

  typedef enum logic [2:0] {
    DECIDE_IDLE,
    DECIDE_INDEX,
    DECIDE_TIME,
    DECIDE_DIVIDE,
    DECIDE_SEND
  } decide_state_e;

  decide_state_e                     state_q;
  logic          [       STEP_W-1:0] step_q;
  // Only part of the context and of each side word is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  ft_ctx_t                           ctx_q;
  logic                              found_q;
  logic                              low_metric_q;
  logic          [       MANT_W-1:0] numerator_q;
  logic          [       MANT_W-1:0] denominator_q;
  logic signed   [          POS_W:0] body_pos_q;
  logic signed   [          POS_W:0] window_pos_q;
  logic                              far_path_q;
  logic                              far_lost_q;
  logic                              at_edge_q;
  logic          [    FAR_MAG_W-1:0] mag_before_q;
  logic          [    FAR_MAG_W-1:0] mag_at_q;
  logic          [    FAR_MAG_W-1:0] mag_after_q;
  side_t                             side_start_q;
  side_t                             side_end_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [      INDEX_W-1:0] body_index_q;
  logic          [      INDEX_W-1:0] window_body_q;
  logic          [      INDEX_W-1:0] start_index_q;
  logic          [      INDEX_W-1:0] window_index_q;
  logic          [    TIME_LO_W-1:0] time_back_q;
  logic          [      CYCLE_W-1:0] release_q;
  logic          [             32:0] time_low_q;
  logic          [       TIME_W-1:0] start_time_q;

  // Parabolic vertex: delta = (before - after) / (2 (before - 2 at + after))
  logic signed   [    FAR_MAG_W+1:0] outer_sum_q;
  logic signed   [    FAR_MAG_W+1:0] difference_q;
  logic signed   [    FAR_MAG_W+2:0] curvature_q;
  logic          [     DIVIDE_W-1:0] divisor_q;
  logic          [     DIVIDE_W-1:0] remainder_q;
  logic          [    FRAC_BITS-1:0] quotient_q;
  logic                              frac_zero_q;
  logic                              frac_negative_q;
  logic                              frac_clamp_q;

  // Metric level: floor(32 A / B)
  logic          [       MANT_W+1:0] metric_remainder_q;
  logic          [  METRIC_BITS-1:0] metric_q;
  logic                              metric_full_q;

  logic          [FRAME_COUNT_W-1:0] frame_count_q      [NUM_SLOTS];

  logic                              stale;
  logic                              late;
  logic signed   [              7:0] frac;
  logic          [      CYCLE_W-1:0] release_gap;
  logic          [    FRAC_BITS-1:0] rounded;
  logic          [     STREAM_W-1:0] stream;

  assign stream = ctx_q.job.stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= DECIDE_IDLE;
      step_q             <= '0;
      ctx_q              <= '0;
      found_q            <= 1'b0;
      low_metric_q       <= 1'b0;
      numerator_q        <= '0;
      denominator_q      <= '0;
      body_pos_q         <= '0;
      window_pos_q       <= '0;
      far_path_q         <= 1'b0;
      far_lost_q         <= 1'b0;
      at_edge_q          <= 1'b0;
      mag_before_q       <= '0;
      mag_at_q           <= '0;
      mag_after_q        <= '0;
      side_start_q       <= '0;
      side_end_q         <= '0;
      body_index_q       <= '0;
      window_body_q      <= '0;
      start_index_q      <= '0;
      window_index_q     <= '0;
      time_back_q        <= '0;
      release_q          <= '0;
      time_low_q         <= '0;
      start_time_q       <= '0;
      outer_sum_q        <= '0;
      difference_q       <= '0;
      curvature_q        <= '0;
      divisor_q          <= '0;
      remainder_q        <= '0;
      quotient_q         <= '0;
      frac_zero_q        <= 1'b0;
      frac_negative_q    <= 1'b0;
      frac_clamp_q       <= 1'b0;
      metric_remainder_q <= '0;
      metric_q           <= '0;
      metric_full_q      <= 1'b0;
    end else begin
      unique case (state_q)
        DECIDE_IDLE: begin
          if (start) begin
            state_q       <= DECIDE_INDEX;
            ctx_q         <= ctx;
            found_q       <= found;
            low_metric_q  <= low_metric;
            numerator_q   <= peak_numerator;
            denominator_q <= peak_denominator;
            body_pos_q    <= body_pos;
            window_pos_q  <= window_pos;
            far_path_q    <= far_path;
            far_lost_q    <= far_lost;
            at_edge_q     <= at_edge;
            mag_before_q  <= mag_before;
            mag_at_q      <= mag_at;
            mag_after_q   <= mag_after;
            side_start_q  <= side_start;
            side_end_q    <= side_end;
          end
        end

        // Indices and the vertex terms
        DECIDE_INDEX: begin
          state_q       <= DECIDE_TIME;
          body_index_q  <= ctx_q.base + INDEX_W'(body_pos_q);
          window_body_q <= ctx_q.base + INDEX_W'(window_pos_q);
          time_back_q   <= ctx_q.latest_time[TIME_LO_W-1:0] - side_start_q.time_lo;
          release_q     <= side_end_q.arrival + CYCLE_W'(DECISION_LATENCY);
          outer_sum_q   <= (FAR_MAG_W + 2)'(mag_before_q) + (FAR_MAG_W + 2)'(mag_after_q);
          difference_q  <= (FAR_MAG_W + 2)'(mag_before_q) - (FAR_MAG_W + 2)'(mag_after_q);
        end

        DECIDE_TIME: begin
          state_q            <= DECIDE_DIVIDE;
          step_q             <= '0;
          start_index_q      <= body_index_q - INDEX_W'(256) - INDEX_W'({ctx_q.cp, 1'b0});
          window_index_q     <= window_body_q - INDEX_W'(ctx_q.job.cfg.backoff);
          time_low_q         <= {1'b0, ctx_q.latest_time[31:0]} - 33'(time_back_q);
          curvature_q        <= (FAR_MAG_W + 3)'(outer_sum_q) - ((FAR_MAG_W + 3)'(mag_at_q) <<< 1);
          metric_full_q      <= numerator_q >= denominator_q;
          metric_remainder_q <= (MANT_W + 2)'(numerator_q);
        end

        // One quotient bit of each division a step
        DECIDE_DIVIDE: begin
          step_q <= step_q + 1'b1;
          if (step_q == '0) begin
            start_time_q <= {ctx_q.latest_time[63:32] - 32'(time_low_q[32]), time_low_q[31:0]};
            frac_zero_q <= at_edge_q || curvature_q >= 0 || !ctx_q.ref_used;
            frac_negative_q <= difference_q > 0;
            divisor_q <= DIVIDE_W'(-curvature_q) <<< 1;
            remainder_q <= (difference_q < 0) ? DIVIDE_W'(-difference_q) : DIVIDE_W'(difference_q);
            quotient_q <= '0;
            metric_q <= '0;
          end else begin
            if (step_q == STEP_W'(1)) begin
              frac_clamp_q <= (remainder_q <<< 1) >= divisor_q;
            end
            if (step_q <= STEP_W'(FRAC_BITS)) begin
              if ((remainder_q <<< 1) >= divisor_q) begin
                remainder_q <= (remainder_q <<< 1) - divisor_q;
                quotient_q  <= {quotient_q[FRAC_BITS-2:0], 1'b1};
              end else begin
                remainder_q <= remainder_q <<< 1;
                quotient_q  <= {quotient_q[FRAC_BITS-2:0], 1'b0};
              end
            end
            if (step_q <= STEP_W'(METRIC_BITS)) begin
              if ((metric_remainder_q <<< 1) >= (MANT_W + 2)'(denominator_q)) begin
                metric_remainder_q <= (metric_remainder_q <<< 1) - (MANT_W + 2)'(denominator_q);
                metric_q <= {metric_q[METRIC_BITS-2:0], 1'b1};
              end else begin
                metric_remainder_q <= metric_remainder_q <<< 1;
                metric_q <= {metric_q[METRIC_BITS-2:0], 1'b0};
              end
            end
            if (step_q == STEP_W'(FRAC_BITS)) begin
              state_q <= DECIDE_SEND;
            end
          end
        end

        DECIDE_SEND: state_q <= DECIDE_IDLE;
        default: state_q <= DECIDE_IDLE;
      endcase
    end
  end

  // Fraction, rounded half up on the magnitude and clamped to [-64, 63]
  assign rounded = FRAC_BITS'((9'(quotient_q) + 9'd1) >> 1);
  always_comb begin
    logic signed [8:0] magnitude;
    magnitude = frac_clamp_q ? 9'sd64 : 9'(rounded);
    if (frac_zero_q) begin
      frac = '0;
    end else if (frac_negative_q) begin
      frac = (magnitude > 9'sd64) ? FRAC_MIN : 8'(-magnitude);
    end else begin
      frac = (magnitude > 9'sd63) ? FRAC_MAX : 8'(magnitude);
    end
  end

  // Late when the decision is ready within the output buffer's margin
  assign release_gap = release_q - sched_all_cycle;
  assign late = release_gap[CYCLE_W-1] || release_gap < CYCLE_W'(RELEASE_MARGIN);
  assign stale = ctx_q.job.epoch != sched_all_epoch[stream];

  always_comb begin
    ft_all_decision = '0;
    ft_all_decision.stream = stream;
    ft_all_decision.epoch = ctx_q.job.epoch;
    ft_all_decision.found = found_q;
    ft_all_decision.cfo = ctx_q.job.cfo;
    ft_all_decision.cp_sel = ctx_q.job.cfg.cp_sel;
    ft_all_decision.symbols = ctx_q.job.cfg.symbols;
    ft_all_decision.frame_count = frame_count_q[stream];
    ft_all_decision.rms_exponent = ctx_q.job.rms_exponent;
    if (found_q) begin
      ft_all_decision.start_index = start_index_q;
      ft_all_decision.window_index = window_index_q;
      ft_all_decision.start_time = start_time_q;
      ft_all_decision.frac = frac;
      ft_all_decision.quality.far_path = far_path_q;
      ft_all_decision.quality.late = late;
      ft_all_decision.quality.low_metric = low_metric_q;
      ft_all_decision.quality.metric = metric_full_q ? 5'd31 : metric_q;
    end
  end

  always_comb begin
    ft_out_header = '0;
    ft_out_header.stream = stream;
    ft_out_header.release_cycle = release_q;
    ft_out_header.late = late;
    ft_out_header.header.start_time = start_time_q;
    ft_out_header.header.cfo = ctx_q.job.cfo;
    ft_out_header.header.frac = frac;
    ft_out_header.header.quality = ft_all_decision.quality;
    ft_out_header.header.frame_count = frame_count_q[stream];
    ft_out_header.header.epoch = ctx_q.job.epoch;
    ft_out_header.header.far_lost = far_lost_q;
  end

  assign ft_all_decision_valid = state_q == DECIDE_SEND && !stale;
  assign ft_out_header_valid   = state_q == DECIDE_SEND && !stale && found_q;

  // Found frames per stream, cleared only by the global reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '{default: '0};
    end else if (ft_out_header_valid) begin
      frame_count_q[stream] <= frame_count_q[stream] + 1'b1;
    end
  end

  assign busy = state_q != DECIDE_IDLE;
  assign count_frame = ft_out_header_valid;
  assign count_false = ft_all_decision_valid && !found_q;
  assign count_late = ft_out_header_valid && late;
  assign count_stale = state_q == DECIDE_SEND && stale;
  assign count_stream = stream;

endmodule
