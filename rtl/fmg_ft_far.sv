// Far-path scan: first arrival beyond the early reach
//
// We correlate the clean samples with the reference signs at every far lag at
// once, as two 64-tap halves, two taps of each a cycle, while the near scan
// runs on the other read port. The magnitudes reuse the near scan's shift,
// with each half doubled so that it compares directly against the near
// maximum. Once that maximum is known, eight lags a cycle are squared from the
// earliest lag on, and the first lag whose halves both reach the threshold
// ends the scan.
module fmg_ft_far
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   start,
    input logic [      POS_W-1:0] peak_pos,
    input logic [            5:0] early,
    input logic [FAR_REACH_W-1:0] reach,
    input logic [       TAPS-1:0] sign_re,
    input logic [       TAPS-1:0] sign_im,

    input logic                near_shift_valid,
    input logic [XSHIFT_W-1:0] near_shift,
    input logic                near_max_valid,
    input logic [   MAG_W-1:0] near_threshold,
    input logic                near_max_zero,

    output logic                    clean_read,
    output logic    [   WORD_W-1:0] clean_word,
    input  cplx16_t [BUF_LANES-1:0] clean_data,

    output logic                        busy,
    output logic                        done,
    output logic                        found,
    output logic signed [FAR_LAG_W-1:0] arrival_lag,
    output logic                        at_edge,
    output logic        [FAR_MAG_W-1:0] mag_before,
    output logic        [FAR_MAG_W-1:0] mag_at,
    output logic        [FAR_MAG_W-1:0] mag_after
);

  localparam int unsigned PREFILL_WORDS = FAR_WINDOW / BUF_LANES;
  localparam int unsigned RUN_STEPS = FAR_HALF / 2;
  localparam int unsigned LAST_STEP = PREFILL_WORDS + RUN_STEPS;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned GROUP_LAGS = 8;
  localparam int unsigned GROUPS = FAR_LAGS / GROUP_LAGS;
  localparam int unsigned GROUP_W = 5;
  localparam int unsigned INDEX_W_LAG = 8;
  localparam int unsigned INNER_W = SAMPLE_W_MAX + 2;
  localparam int unsigned SCALED_W = 18;
  // A half sums 32 pairs of at most 2^17, so its magnitude stays within 2^22
  // and needs one bit less than the near scan's 128 taps.
  localparam int unsigned FAR_ACC_W = INNER_W + $clog2(RUN_STEPS) + 1;
  localparam int unsigned WIDE_W = FAR_ACC_W + 1;
  localparam int unsigned PIPE = 4;
  localparam int unsigned SQUARE_W = 2 * SCALED_W;
  localparam int unsigned HALF_MAG_W = FAR_MAG_W - 1;
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = SCALED_W'((1 << (SCALED_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] SCALED_MIN = -SCALED_W'((1 << (SCALED_W - 1)) - 1);

  typedef enum logic [3:0] {
    FAR_IDLE,
    FAR_SETUP,
    FAR_RUN,
    FAR_FLUSH,
    FAR_WAIT,
    FAR_MAGS,
    FAR_AFTER,
    FAR_DONE
  } far_state_e;

  far_state_e                    state_q;
  logic        [     STEP_W-1:0] step_q;
  logic        [      POS_W-1:0] origin_q;
  logic        [INDEX_W_LAG-1:0] lag_first_q;
  logic        [INDEX_W_LAG-1:0] lag_last_q;
  logic        [    GROUP_W-1:0] group_last_q;
  logic                          shift_seen_q;
  logic                          max_seen_q;

  half_t                         window_q        [FAR_WINDOW];
  logic                          run_q1;
  logic                          clear_q1;
  logic        [            1:0] negate_re_q1;
  logic        [            1:0] negate_im_q1;
  logic signed [    INNER_W-1:0] inner_re_q1     [         2] [  FAR_LAGS];
  logic signed [    INNER_W-1:0] inner_im_q1     [         2] [  FAR_LAGS];
  logic signed [  FAR_ACC_W-1:0] acc_re_q        [         2] [  FAR_LAGS];
  logic signed [  FAR_ACC_W-1:0] acc_im_q        [         2] [  FAR_LAGS];

  logic        [    GROUP_W-1:0] group_q;
  logic        [       PIPE-1:0] group_valid_q;
  logic        [    GROUP_W-1:0] group_tag_q     [      PIPE];
  logic signed [   SCALED_W-1:0] scaled_re_q1    [         2] [GROUP_LAGS];
  logic signed [   SCALED_W-1:0] scaled_im_q1    [         2] [GROUP_LAGS];
  logic        [   SQUARE_W-1:0] square_re_q2    [         2] [GROUP_LAGS];
  logic        [   SQUARE_W-1:0] square_im_q2    [         2] [GROUP_LAGS];
  logic        [ HALF_MAG_W-1:0] half_q3         [         2] [GROUP_LAGS];
  logic        [  FAR_MAG_W-1:0] mag_q4          [GROUP_LAGS];
  logic        [ GROUP_LAGS-1:0] hit_q4;
  logic        [  FAR_MAG_W-1:0] mag_last_q;

  logic                          found_q;
  logic                          after_pending_q;

  logic        [            4:0] tap_pair;
  logic        [    GROUP_W-1:0] group_index;

  assign tap_pair = 5'(step_q - STEP_W'(PREFILL_WORDS + 1));
  assign group_index = (group_q < GROUP_W'(GROUPS)) ? group_q : '0;

  // Buffer reads: the prefill words back to back, then one word every other
  // step. Words past the buffer only feed lags beyond the reach, so the
  // address is held at the last word rather than left to wrap.
  always_comb begin
    logic [WORD_W-1:0] word;
    clean_read = 1'b0;
    word = WORD_W'(origin_q[POS_W-1:2]);
    if (state_q == FAR_RUN) begin
      if (step_q < STEP_W'(PREFILL_WORDS)) begin
        clean_read = 1'b1;
        word = WORD_W'(origin_q[POS_W-1:2]) + WORD_W'(step_q);
      end else if (step_q < STEP_W'(LAST_STEP) && !step_q[0]) begin
        clean_read = 1'b1;
        word = WORD_W'(origin_q[POS_W-1:2]) + WORD_W'(PREFILL_WORDS) +
            WORD_W'((step_q - STEP_W'(PREFILL_WORDS)) >> 1);
      end
    end
    clean_word = (word > WORD_W'(BUF_WORDS - 1)) ? WORD_W'(BUF_WORDS - 1) : word;
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= FAR_IDLE;
      step_q       <= '0;
      origin_q     <= '0;
      lag_first_q  <= '0;
      lag_last_q   <= '0;
      group_last_q <= '0;
      group_q      <= '0;
    end else begin
      unique case (state_q)
        FAR_IDLE: begin
          if (start) begin
            if (POS_W'(reach) > POS_W'(early)) begin
              state_q  <= FAR_SETUP;
              origin_q <= peak_pos - POS_W'(255) - POS_W'(reach);
            end else begin
              state_q <= FAR_DONE;
            end
          end
        end
        FAR_SETUP: begin
          state_q <= FAR_RUN;
          step_q <= '0;
          lag_first_q <= INDEX_W_LAG'(origin_q[1:0]);
          lag_last_q   <= INDEX_W_LAG'(origin_q[1:0]) + INDEX_W_LAG'(reach) -
              INDEX_W_LAG'(early) - 1'b1;
          group_last_q <= GROUP_W'((INDEX_W_LAG'(origin_q[1:0]) + INDEX_W_LAG'(reach) -
              INDEX_W_LAG'(early) - 1'b1) >> 3);
        end
        FAR_RUN: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(LAST_STEP)) begin
            state_q <= FAR_FLUSH;
            step_q  <= '0;
          end
        end
        FAR_FLUSH: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(2)) begin
            state_q <= FAR_WAIT;
            step_q  <= '0;
          end
        end
        FAR_WAIT: begin
          group_q <= '0;
          if (shift_seen_q && max_seen_q) begin
            state_q <= near_max_zero ? FAR_DONE : FAR_MAGS;
          end
        end

        // Groups go out until a hit comes back or the last group is through
        FAR_MAGS: begin
          if (group_q <= group_last_q) begin
            group_q <= group_q + 1'b1;
          end
          if (group_valid_q[PIPE-1] && hit_q4 != '0) begin
            state_q <= FAR_AFTER;
          end else if (group_valid_q[PIPE-1] && group_tag_q[PIPE-1] == group_last_q) begin
            state_q <= FAR_DONE;
          end
        end
        FAR_AFTER: begin
          if (!after_pending_q || group_valid_q[PIPE-1] || group_valid_q == '0) begin
            state_q <= FAR_DONE;
          end
        end
        FAR_DONE: state_q <= FAR_IDLE;
        default:  state_q <= FAR_IDLE;
      endcase
    end
  end

  // The near scan's shift and maximum may come before or after our sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_seen_q <= 1'b0;
      max_seen_q   <= 1'b0;
    end else if (start) begin
      shift_seen_q <= 1'b0;
      max_seen_q   <= 1'b0;
    end else begin
      if (near_shift_valid) begin
        shift_seen_q <= 1'b1;
      end
      if (near_max_valid) begin
        max_seen_q <= 1'b1;
      end
    end
  end

  // Window, four samples a step while filling and two while running
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '{default: '0};
    end else if (state_q == FAR_RUN && step_q != '0) begin
      if (step_q <= STEP_W'(PREFILL_WORDS)) begin
        for (int index = 0; index < FAR_WINDOW - 4; index++) begin
          window_q[index] <= window_q[index+4];
        end
        for (int lane = 0; lane < 4; lane++) begin
          window_q[FAR_WINDOW-4+lane] <= split(clean_data[lane]);
        end
      end else begin
        for (int index = 0; index < FAR_WINDOW - 2; index++) begin
          window_q[index] <= window_q[index+2];
        end
        window_q[FAR_WINDOW-2] <= split(clean_data[{tap_pair[0], 1'b0}]);
        window_q[FAR_WINDOW-1] <= split(clean_data[{tap_pair[0], 1'b1}]);
      end
    end
  end

  // Tap pairs: x s = a X + j (-b) Y with X, Y the sum or difference, one add.
  // The second half takes taps 64 on and the samples 64 later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q1       <= 1'b0;
      clear_q1     <= 1'b0;
      negate_re_q1 <= '0;
      negate_im_q1 <= '0;
      inner_re_q1  <= '{default: '{default: '0}};
      inner_im_q1  <= '{default: '{default: '0}};
    end else begin
      logic run;
      run = state_q == FAR_RUN && step_q > STEP_W'(PREFILL_WORDS);
      run_q1   <= run;
      clear_q1 <= state_q == FAR_RUN && step_q == STEP_W'(PREFILL_WORDS + 1);
      if (run) begin
        for (int half = 0; half < 2; half++) begin
          logic first_re;
          logic first_im;
          logic second_re;
          logic second_im;
          first_re  = sign_re[{1'(half), tap_pair, 1'b0}];
          first_im  = sign_im[{1'(half), tap_pair, 1'b0}];
          second_re = sign_re[{1'(half), tap_pair, 1'b1}];
          second_im = sign_im[{1'(half), tap_pair, 1'b1}];
          negate_re_q1[half] <= first_re;
          negate_im_q1[half] <= !first_im;
          for (int lag = 0; lag < FAR_LAGS; lag++) begin
            half_t first;
            half_t second;
            logic signed [INNER_W-1:0] first_x;
            logic signed [INNER_W-1:0] first_y;
            logic signed [INNER_W-1:0] second_x;
            logic signed [INNER_W-1:0] second_y;
            first = window_q[lag+FAR_HALF*half];
            second = window_q[lag+FAR_HALF*half+1];
            first_x = INNER_W'((first_re == first_im) ? first.sum : first.diff);
            first_y = INNER_W'((first_re == first_im) ? first.diff : first.sum);
            second_x = INNER_W'((second_re == second_im) ? second.sum : second.diff);
            second_y = INNER_W'((second_re == second_im) ? second.diff : second.sum);
            inner_re_q1[half][lag] <= (first_re == second_re) ?
                first_x + second_x : first_x - second_x;
            inner_im_q1[half][lag] <= (first_im == second_im) ?
                first_y + second_y : first_y - second_y;
          end
        end
      end
    end
  end

  // Lag accumulators, the pair's outer sign applied here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= '{default: '{default: '0}};
      acc_im_q <= '{default: '{default: '0}};
    end else if (run_q1) begin
      for (int half = 0; half < 2; half++) begin
        for (int lag = 0; lag < FAR_LAGS; lag++) begin
          logic signed [FAR_ACC_W-1:0] base_re;
          logic signed [FAR_ACC_W-1:0] base_im;
          base_re = clear_q1 ? '0 : acc_re_q[half][lag];
          base_im = clear_q1 ? '0 : acc_im_q[half][lag];
          acc_re_q[half][lag] <= negate_re_q1[half] ?
              base_re - FAR_ACC_W'(inner_re_q1[half][lag]) :
              base_re + FAR_ACC_W'(inner_re_q1[half][lag]);
          acc_im_q[half][lag] <= negate_im_q1[half] ?
              base_im - FAR_ACC_W'(inner_im_q1[half][lag]) :
              base_im + FAR_ACC_W'(inner_im_q1[half][lag]);
        end
      end
    end
  end

  // Twice the sum at the near shift, saturated to 18 bits
  function automatic logic signed [SCALED_W-1:0] scale(logic signed [FAR_ACC_W-1:0] value,
                                                       logic [XSHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] doubled;
    doubled = (WIDE_W'(value) <<< 1) >>> shift;
    if (doubled > WIDE_W'(SCALED_MAX)) begin
      return SCALED_MAX;
    end else if (doubled < WIDE_W'(SCALED_MIN)) begin
      return SCALED_MIN;
    end else begin
      return SCALED_W'(doubled);
    end
  endfunction

  // Magnitudes, eight lags a cycle, earliest group first. A lag is a hit
  // when both halves reach the threshold, and the parabola uses their sum.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= '0;
      group_tag_q   <= '{default: '0};
      scaled_re_q1  <= '{default: '{default: '0}};
      scaled_im_q1  <= '{default: '{default: '0}};
      square_re_q2  <= '{default: '{default: '0}};
      square_im_q2  <= '{default: '{default: '0}};
      half_q3       <= '{default: '{default: '0}};
      mag_q4        <= '{default: '0};
      hit_q4        <= '0;
      mag_last_q    <= '0;
    end else begin
      group_valid_q  <= {group_valid_q[PIPE-2:0], state_q == FAR_MAGS && group_q <= group_last_q};
      group_tag_q[0] <= group_q;
      for (int stage = 1; stage < PIPE; stage++) begin
        group_tag_q[stage] <= group_tag_q[stage-1];
      end
      for (int half = 0; half < 2; half++) begin
        for (int unit = 0; unit < GROUP_LAGS; unit++) begin
          scaled_re_q1[half][unit] <= scale(acc_re_q[half][{group_index, 3'(unit)}], near_shift);
          scaled_im_q1[half][unit] <= scale(acc_im_q[half][{group_index, 3'(unit)}], near_shift);
          square_re_q2[half][unit] <= scaled_re_q1[half][unit] * scaled_re_q1[half][unit];
          square_im_q2[half][unit] <= scaled_im_q1[half][unit] * scaled_im_q1[half][unit];
          half_q3[half][unit] <= HALF_MAG_W'(square_re_q2[half][unit]) +
              HALF_MAG_W'(square_im_q2[half][unit]);
        end
      end
      for (int unit = 0; unit < GROUP_LAGS; unit++) begin
        logic [INDEX_W_LAG-1:0] lag;
        lag = INDEX_W_LAG'({group_tag_q[2], 3'(unit)});
        mag_q4[unit] <= FAR_MAG_W'(half_q3[0][unit]) + FAR_MAG_W'(half_q3[1][unit]);
        hit_q4[unit] <= group_valid_q[2] && lag >= lag_first_q && lag <= lag_last_q &&
            half_q3[0][unit] >= HALF_MAG_W'(near_threshold) &&
            half_q3[1][unit] >= HALF_MAG_W'(near_threshold);
      end
      if (group_valid_q[PIPE-1]) begin
        mag_last_q <= mag_q4[GROUP_LAGS-1];
      end
    end
  end

  // First hit of the first group that has one, and its neighbours
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q         <= 1'b0;
      after_pending_q <= 1'b0;
      arrival_lag     <= '0;
      at_edge         <= 1'b0;
      mag_before      <= '0;
      mag_at          <= '0;
      mag_after       <= '0;
    end else begin
      if (start) begin
        found_q         <= 1'b0;
        after_pending_q <= 1'b0;
      end else if (state_q == FAR_MAGS && group_valid_q[PIPE-1] && hit_q4 != '0) begin
        logic [2:0] unit;
        logic [INDEX_W_LAG-1:0] lag;
        unit = '0;
        for (int index = GROUP_LAGS - 1; index >= 0; index--) begin
          if (hit_q4[index]) begin
            unit = 3'(index);
          end
        end
        lag = INDEX_W_LAG'({group_tag_q[PIPE-1], unit});
        found_q <= 1'b1;
        arrival_lag <= FAR_LAG_W'(lag) - FAR_LAG_W'(lag_first_q) - FAR_LAG_W'(reach);
        at_edge <= lag == lag_first_q || lag == lag_last_q;
        mag_at <= mag_q4[unit];
        if (lag == lag_first_q) begin
          mag_before <= '0;
        end else if (unit == '0) begin
          mag_before <= mag_last_q;
        end else begin
          mag_before <= mag_q4[unit-1'b1];
        end
        if (lag == lag_last_q) begin
          mag_after <= '0;
        end else if (unit == 3'(GROUP_LAGS - 1)) begin
          after_pending_q <= 1'b1;
        end else begin
          mag_after <= mag_q4[unit+1'b1];
        end
      end else if (state_q == FAR_AFTER && after_pending_q && group_valid_q[PIPE-1]) begin
        mag_after       <= mag_q4[0];
        after_pending_q <= 1'b0;
      end
    end
  end

  assign busy  = state_q != FAR_IDLE;
  assign done  = state_q == FAR_DONE;
  assign found = found_q;

endmodule
