// Sign-reference cross-correlation and first-arrival search
//
// All lags are accumulated at once, two taps a cycle, from a window of clean
// samples that slides two samples a cycle. The window starts on the word
// boundary below the earliest lag, so the lag registers are indexed from that
// boundary and only the ones inside [-E, 15] take part. The magnitudes are
// then formed with one shared shift, the largest is found, and a scan picks
// the earliest lag that reaches the programmed fraction of it.
module fmg_ft_xcorr
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic [       POS_W-1:0] peak_pos,
    input logic [             5:0] early,
    input logic [FRAC_SHIFT_W-1:0] arrival_shift,
    input logic [        TAPS-1:0] sign_re,
    input logic [        TAPS-1:0] sign_im,

    output logic                    clean_read,
    output logic    [   WORD_W-1:0] clean_word,
    input  cplx16_t [BUF_LANES-1:0] clean_data,

    output logic                    busy,
    output logic                    done,
    output logic signed [LAG_W-1:0] arrival_lag,
    output logic                    at_edge,
    output logic        [MAG_W-1:0] mag_before,
    output logic        [MAG_W-1:0] mag_at,
    output logic        [MAG_W-1:0] mag_after,

    output logic signed [LAG_W-1:0] peak_lag,
    output logic                    peak_edge,
    output logic        [MAG_W-1:0] peak_before_mag,
    output logic        [MAG_W-1:0] peak_at_mag,
    output logic        [MAG_W-1:0] peak_after_mag,

    output logic                shift_valid,
    output logic [XSHIFT_W-1:0] shift,
    output logic                max_valid,
    output logic [   MAG_W-1:0] half_max,
    output logic                max_zero
);

  localparam int unsigned WINDOW = 72;
  localparam int unsigned PREFILL_WORDS = WINDOW / BUF_LANES;
  localparam int unsigned RUN_STEPS = TAPS / 2;
  localparam int unsigned LAST_STEP = PREFILL_WORDS + RUN_STEPS;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned GROUPS = NUM_LAGS / 4;
  localparam int unsigned GROUP_W = 5;
  localparam int unsigned PAIR_W = SAMPLE_W_MAX + 2;
  localparam int unsigned SCALED_W = 16;
  localparam int unsigned SHIFT_W = XSHIFT_W;
  localparam int unsigned INDEX_W_LAG = 7;

  typedef enum logic [3:0] {
    XCORR_IDLE,
    XCORR_SETUP,
    XCORR_RUN,
    XCORR_FLUSH,
    XCORR_RANGE,
    XCORR_MAGS,
    XCORR_SCAN,
    XCORR_FETCH,
    XCORR_DONE
  } xcorr_state_e;

  xcorr_state_e                   state_q;
  logic         [     STEP_W-1:0] step_q;
  logic         [      POS_W-1:0] origin_q;
  logic         [INDEX_W_LAG-1:0] lag_first_q;
  logic         [INDEX_W_LAG-1:0] lag_last_q;
  logic         [   NUM_LAGS-1:0] lag_valid_q;

  half_t                          window_q      [  WINDOW];
  logic                           run_q1;
  logic                           clear_q1;
  logic                           negate_re_q1;
  logic                           negate_im_q1;
  logic signed  [     PAIR_W-1:0] pair_re_q1    [NUM_LAGS];
  logic signed  [     PAIR_W-1:0] pair_im_q1    [NUM_LAGS];
  logic signed  [     XACC_W-1:0] acc_re_q      [NUM_LAGS];
  logic signed  [     XACC_W-1:0] acc_im_q      [NUM_LAGS];

  logic         [     XACC_W-1:0] range_bits_q;
  logic         [    SHIFT_W-1:0] shift_q;
  logic         [    GROUP_W-1:0] group_q;
  logic         [            4:0] group_valid_q;
  logic         [    GROUP_W-1:0] group_tag_q   [       2];
  logic signed  [   SCALED_W-1:0] scaled_re_q1  [       4];
  logic signed  [   SCALED_W-1:0] scaled_im_q1  [       4];
  logic         [ 2*SCALED_W-1:0] square_re_q2  [       4];
  logic         [ 2*SCALED_W-1:0] square_im_q2  [       4];
  logic         [      MAG_W-1:0] mag_q         [NUM_LAGS];
  logic         [      MAG_W-1:0] group_mag_q3  [       4];
  logic         [      MAG_W-1:0] pair_max_q4   [       2];
  logic         [      MAG_W-1:0] group_max_q5;
  logic         [      MAG_W-1:0] max_q;
  logic         [      MAG_W-1:0] threshold;
  logic                           hit_found_q;
  logic         [INDEX_W_LAG-1:0] hit_q;
  logic                           peak_found_q;
  logic         [INDEX_W_LAG-1:0] peak_q;
  logic         [INDEX_W_LAG-1:0] peak_before;
  logic         [INDEX_W_LAG-1:0] peak_after;

  logic         [            5:0] tap_pair;
  logic         [    GROUP_W-1:0] group_index;
  logic         [INDEX_W_LAG-1:0] hit_before;
  logic         [INDEX_W_LAG-1:0] hit_after;

  assign tap_pair = 6'(step_q - STEP_W'(PREFILL_WORDS + 1));
  assign group_index = (group_q < GROUP_W'(GROUPS)) ? group_q : '0;
  assign hit_before = (hit_q == '0) ? '0 : hit_q - 1'b1;
  assign hit_after = (hit_q >= INDEX_W_LAG'(NUM_LAGS - 1)) ? hit_q : hit_q + 1'b1;
  assign peak_before = (peak_q == '0) ? '0 : peak_q - 1'b1;
  assign peak_after = (peak_q >= INDEX_W_LAG'(NUM_LAGS - 1)) ? peak_q : peak_q + 1'b1;

  // Buffer reads: the prefill words back to back, then one word every other step
  always_comb begin
    clean_read = 1'b0;
    clean_word = WORD_W'(origin_q[POS_W-1:2]);
    if (state_q == XCORR_RUN) begin
      if (step_q < STEP_W'(PREFILL_WORDS)) begin
        clean_read = 1'b1;
        clean_word = WORD_W'(origin_q[POS_W-1:2]) + WORD_W'(step_q);
      end else if (step_q < STEP_W'(LAST_STEP) && !step_q[0]) begin
        clean_read = 1'b1;
        clean_word = WORD_W'(origin_q[POS_W-1:2]) + WORD_W'(PREFILL_WORDS) +
            WORD_W'((step_q - STEP_W'(PREFILL_WORDS)) >> 1);
      end
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= XCORR_IDLE;
      step_q       <= '0;
      origin_q     <= '0;
      lag_first_q  <= '0;
      lag_last_q   <= '0;
      lag_valid_q  <= '0;
      group_q      <= '0;
      hit_found_q  <= 1'b0;
      hit_q        <= '0;
      peak_found_q <= 1'b0;
      peak_q       <= '0;
    end else begin
      unique case (state_q)
        XCORR_IDLE: begin
          if (start) begin
            state_q  <= XCORR_SETUP;
            origin_q <= peak_pos - POS_W'(255) - POS_W'(early);
          end
        end
        XCORR_SETUP: begin
          state_q <= XCORR_RUN;
          step_q <= '0;
          lag_first_q <= INDEX_W_LAG'(origin_q[1:0]);
          lag_last_q  <= INDEX_W_LAG'(origin_q[1:0]) + INDEX_W_LAG'(early) +
              INDEX_W_LAG'(LATE_LAGS - 1);
          for (int lag = 0; lag < NUM_LAGS; lag++) begin
            lag_valid_q[lag] <= INDEX_W_LAG'(lag) >= INDEX_W_LAG'(origin_q[1:0]) &&
                INDEX_W_LAG'(lag) <= INDEX_W_LAG'(origin_q[1:0]) + INDEX_W_LAG'(early) +
                INDEX_W_LAG'(LATE_LAGS - 1);
          end
        end
        XCORR_RUN: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(LAST_STEP)) begin
            state_q <= XCORR_FLUSH;
            step_q  <= '0;
          end
        end
        XCORR_FLUSH: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(2)) begin
            state_q <= XCORR_RANGE;
            step_q  <= '0;
          end
        end
        XCORR_RANGE: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(1)) begin
            state_q <= XCORR_MAGS;
            step_q  <= '0;
            group_q <= '0;
          end
        end
        XCORR_MAGS: begin
          if (group_q != GROUP_W'(GROUPS)) begin
            group_q <= group_q + 1'b1;
          end
          if (group_q == GROUP_W'(GROUPS) && group_valid_q == '0) begin
            state_q      <= XCORR_SCAN;
            group_q      <= '0;
            hit_found_q  <= 1'b0;
            peak_found_q <= 1'b0;
          end
        end
        // The first arrival, and the peak (the earliest lag holding the maximum)
        XCORR_SCAN: begin
          if (!hit_found_q || !peak_found_q) begin
            group_q <= group_q + 1'b1;
            for (int unit = 3; unit >= 0; unit--) begin
              if (!hit_found_q && lag_valid_q[{group_index, 2'(unit)}] &&
                  mag_q[{group_index, 2'(unit)}] >= threshold) begin
                hit_q       <= INDEX_W_LAG'({group_index, 2'(unit)});
                hit_found_q <= 1'b1;
              end
              if (!peak_found_q && lag_valid_q[{group_index, 2'(unit)}] &&
                  mag_q[{group_index, 2'(unit)}] >= max_q) begin
                peak_q       <= INDEX_W_LAG'({group_index, 2'(unit)});
                peak_found_q <= 1'b1;
              end
            end
          end else begin
            state_q <= XCORR_FETCH;
          end
        end
        XCORR_FETCH: state_q <= XCORR_DONE;
        XCORR_DONE: state_q <= XCORR_IDLE;
        default: state_q <= XCORR_IDLE;
      endcase
    end
  end

  // Window, four samples a step while filling and two while running
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '{default: '0};
    end else if (state_q == XCORR_RUN && step_q != '0) begin
      if (step_q <= STEP_W'(PREFILL_WORDS)) begin
        for (int index = 0; index < WINDOW - 4; index++) begin
          window_q[index] <= window_q[index+4];
        end
        for (int lane = 0; lane < 4; lane++) begin
          window_q[WINDOW-4+lane] <= split(clean_data[lane]);
        end
      end else begin
        for (int index = 0; index < WINDOW - 2; index++) begin
          window_q[index] <= window_q[index+2];
        end
        window_q[WINDOW-2] <= split(clean_data[{tap_pair[0], 1'b0}]);
        window_q[WINDOW-1] <= split(clean_data[{tap_pair[0], 1'b1}]);
      end
    end
  end

  // Tap pairs: x s = a X + j (-b) Y with X, Y the sum or difference, one add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q1       <= 1'b0;
      clear_q1     <= 1'b0;
      negate_re_q1 <= 1'b0;
      negate_im_q1 <= 1'b0;
      pair_re_q1   <= '{default: '0};
      pair_im_q1   <= '{default: '0};
    end else begin
      logic run;
      logic first_re;
      logic first_im;
      logic second_re;
      logic second_im;
      run = state_q == XCORR_RUN && step_q > STEP_W'(PREFILL_WORDS);
      first_re = sign_re[{tap_pair, 1'b0}];
      first_im = sign_im[{tap_pair, 1'b0}];
      second_re = sign_re[{tap_pair, 1'b1}];
      second_im = sign_im[{tap_pair, 1'b1}];
      run_q1   <= run;
      clear_q1 <= state_q == XCORR_RUN && step_q == STEP_W'(PREFILL_WORDS + 1);
      if (run) begin
        negate_re_q1 <= first_re;
        negate_im_q1 <= !first_im;
        for (int lag = 0; lag < NUM_LAGS; lag++) begin
          logic signed [PAIR_W-1:0] first_x;
          logic signed [PAIR_W-1:0] first_y;
          logic signed [PAIR_W-1:0] second_x;
          logic signed [PAIR_W-1:0] second_y;
          first_x = PAIR_W'((first_re == first_im) ? window_q[lag].sum : window_q[lag].diff);
          first_y = PAIR_W'((first_re == first_im) ? window_q[lag].diff : window_q[lag].sum);
          second_x = PAIR_W'((second_re == second_im) ? window_q[lag+1].sum : window_q[lag+1].diff);
          second_y = PAIR_W'((second_re == second_im) ? window_q[lag+1].diff : window_q[lag+1].sum);
          pair_re_q1[lag] <= (first_re == second_re) ? first_x + second_x : first_x - second_x;
          pair_im_q1[lag] <= (first_im == second_im) ? first_y + second_y : first_y - second_y;
        end
      end
    end
  end

  // Lag accumulators, the pair's outer sign applied here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= '{default: '0};
      acc_im_q <= '{default: '0};
    end else if (run_q1) begin
      for (int lag = 0; lag < NUM_LAGS; lag++) begin
        logic signed [XACC_W-1:0] base_re;
        logic signed [XACC_W-1:0] base_im;
        base_re = clear_q1 ? '0 : acc_re_q[lag];
        base_im = clear_q1 ? '0 : acc_im_q[lag];
        acc_re_q[lag] <= negate_re_q1 ? base_re - XACC_W'(pair_re_q1[lag]) :
            base_re + XACC_W'(pair_re_q1[lag]);
        acc_im_q[lag] <= negate_im_q1 ? base_im - XACC_W'(pair_im_q1[lag]) :
            base_im + XACC_W'(pair_im_q1[lag]);
      end
    end
  end

  function automatic logic [SHIFT_W-1:0] top_bit(logic [XACC_W-1:0] value);
    logic [SHIFT_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < XACC_W; bit_index++) begin
      if (value[bit_index]) begin
        position = SHIFT_W'(bit_index);
      end
    end
    return position;
  endfunction

  // Shared shift, so the largest component fits 16 bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_bits_q <= '0;
      shift_q      <= '0;
    end else if (state_q == XCORR_RANGE) begin
      if (step_q == '0) begin
        logic [XACC_W-1:0] bits;
        bits = '0;
        for (int lag = 0; lag < NUM_LAGS; lag++) begin
          if (lag_valid_q[lag]) begin
            bits = bits | (acc_re_q[lag] ^ {XACC_W{acc_re_q[lag][XACC_W-1]}}) |
                (acc_im_q[lag] ^ {XACC_W{acc_im_q[lag][XACC_W-1]}});
          end
        end
        range_bits_q <= bits;
      end else begin
        shift_q <= (top_bit(range_bits_q) > SHIFT_W'(SCALED_W - 2)) ?
            top_bit(range_bits_q) - SHIFT_W'(SCALED_W - 2) : '0;
      end
    end
  end

  // Magnitudes, four lags a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= '0;
      group_tag_q   <= '{default: '0};
      scaled_re_q1  <= '{default: '0};
      scaled_im_q1  <= '{default: '0};
      square_re_q2  <= '{default: '0};
      square_im_q2  <= '{default: '0};
      mag_q         <= '{default: '0};
      group_mag_q3  <= '{default: '0};
      pair_max_q4   <= '{default: '0};
      group_max_q5  <= '0;
      max_q         <= '0;
    end else begin
      group_valid_q  <= {group_valid_q[3:0], state_q == XCORR_MAGS && group_q != GROUP_W'(GROUPS)};
      group_tag_q[0] <= group_q;
      group_tag_q[1] <= group_tag_q[0];
      for (int unit = 0; unit < 4; unit++) begin
        scaled_re_q1[unit] <= SCALED_W'(acc_re_q[{group_index, 2'(unit)}] >>> shift_q);
        scaled_im_q1[unit] <= SCALED_W'(acc_im_q[{group_index, 2'(unit)}] >>> shift_q);
        square_re_q2[unit] <= scaled_re_q1[unit] * scaled_re_q1[unit];
        square_im_q2[unit] <= scaled_im_q1[unit] * scaled_im_q1[unit];
      end
      if (group_valid_q[1]) begin
        for (int unit = 0; unit < 4; unit++) begin
          logic [MAG_W-1:0] magnitude;
          magnitude = MAG_W'(square_re_q2[unit]) + MAG_W'(square_im_q2[unit]);
          mag_q[{group_tag_q[1], 2'(unit)}] <= magnitude;
          group_mag_q3[unit] <= lag_valid_q[{group_tag_q[1], 2'(unit)}] ? magnitude : '0;
        end
      end

      // Largest of the group by a two-level tree, then the running maximum
      pair_max_q4[0] <= (group_mag_q3[0] > group_mag_q3[1]) ? group_mag_q3[0] : group_mag_q3[1];
      pair_max_q4[1] <= (group_mag_q3[2] > group_mag_q3[3]) ? group_mag_q3[2] : group_mag_q3[3];
      group_max_q5   <= (pair_max_q4[0] > pair_max_q4[1]) ? pair_max_q4[0] : pair_max_q4[1];
      if (state_q == XCORR_RANGE) begin
        max_q <= '0;
      end else if (group_valid_q[4] && group_max_q5 > max_q) begin
        max_q <= group_max_q5;
      end
    end
  end

  assign threshold = max_q >> arrival_shift;

  // Result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_lag     <= '0;
      at_edge         <= 1'b0;
      mag_before      <= '0;
      mag_at          <= '0;
      mag_after       <= '0;
      peak_lag        <= '0;
      peak_edge       <= 1'b0;
      peak_before_mag <= '0;
      peak_at_mag     <= '0;
      peak_after_mag  <= '0;
    end else if (state_q == XCORR_FETCH) begin
      arrival_lag     <= LAG_W'(hit_q) - LAG_W'(lag_first_q) - LAG_W'(early);
      at_edge         <= hit_q == lag_first_q || hit_q == lag_last_q;
      mag_before      <= (hit_q == lag_first_q) ? '0 : mag_q[hit_before];
      mag_at          <= mag_q[hit_q];
      mag_after       <= (hit_q == lag_last_q) ? '0 : mag_q[hit_after];
      peak_lag        <= LAG_W'(peak_q) - LAG_W'(lag_first_q) - LAG_W'(early);
      peak_edge       <= peak_q == lag_first_q || peak_q == lag_last_q;
      peak_before_mag <= (peak_q == lag_first_q) ? '0 : mag_q[peak_before];
      peak_at_mag     <= mag_q[peak_q];
      peak_after_mag  <= (peak_q == lag_last_q) ? '0 : mag_q[peak_after];
    end
  end

  // For the far scan, which shares the shift and takes half the maximum
  assign shift_valid = state_q == XCORR_RANGE && step_q == STEP_W'(1);
  assign shift = shift_q;
  assign max_valid = state_q == XCORR_MAGS && group_q == GROUP_W'(GROUPS) && group_valid_q == '0;
  assign half_max = max_q >> 1;
  assign max_zero = max_q == '0;

  assign busy = state_q != XCORR_IDLE;
  assign done = state_q == XCORR_DONE;

endmodule
