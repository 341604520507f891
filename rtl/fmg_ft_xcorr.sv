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
    output logic        [MAG_W-1:0] mag_after
);

  localparam int unsigned WINDOW = 72;
  localparam int unsigned PREFILL_WORDS = WINDOW / BUF_LANES;
  localparam int unsigned RUN_STEPS = TAPS / 2;
  localparam int unsigned LAST_STEP = PREFILL_WORDS + RUN_STEPS;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned GROUPS = NUM_LAGS / 4;
  localparam int unsigned GROUP_W = 5;
  localparam int unsigned PRODUCT_W = SAMPLE_W_MAX + 2;
  localparam int unsigned PAIR_W = SAMPLE_W_MAX + 3;
  localparam int unsigned SCALED_W = 16;
  localparam int unsigned SHIFT_W = 5;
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

  cplx16_t                        window_q      [  WINDOW];
  logic                           run_q1;
  logic                           clear_q1;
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

  logic         [            5:0] tap_pair;
  logic         [    GROUP_W-1:0] group_index;
  logic         [INDEX_W_LAG-1:0] hit_before;
  logic         [INDEX_W_LAG-1:0] hit_after;

  assign tap_pair = 6'(step_q - STEP_W'(PREFILL_WORDS + 1));
  assign group_index = (group_q < GROUP_W'(GROUPS)) ? group_q : '0;
  assign hit_before = (hit_q == '0) ? '0 : hit_q - 1'b1;
  assign hit_after = (hit_q >= INDEX_W_LAG'(NUM_LAGS - 1)) ? hit_q : hit_q + 1'b1;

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
      state_q     <= XCORR_IDLE;
      step_q      <= '0;
      origin_q    <= '0;
      lag_first_q <= '0;
      lag_last_q  <= '0;
      lag_valid_q <= '0;
      group_q     <= '0;
      hit_found_q <= 1'b0;
      hit_q       <= '0;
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
            state_q     <= XCORR_SCAN;
            group_q     <= '0;
            hit_found_q <= 1'b0;
          end
        end
        XCORR_SCAN: begin
          if (!hit_found_q) begin
            group_q <= group_q + 1'b1;
            for (int unit = 3; unit >= 0; unit--) begin
              if (lag_valid_q[{group_index, 2'(unit)}] &&
                  mag_q[{group_index, 2'(unit)}] >= threshold) begin
                hit_q       <= INDEX_W_LAG'({group_index, 2'(unit)});
                hit_found_q <= 1'b1;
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
          window_q[WINDOW-4+lane] <= clean_data[lane];
        end
      end else begin
        for (int index = 0; index < WINDOW - 2; index++) begin
          window_q[index] <= window_q[index+2];
        end
        window_q[WINDOW-2] <= clean_data[{tap_pair[0], 1'b0}];
        window_q[WINDOW-1] <= clean_data[{tap_pair[0], 1'b1}];
      end
    end
  end

  // Tap products and pair sums
  function automatic logic signed [PRODUCT_W-1:0] times_sign_re(cplx16_t sample, logic negate_re,
                                                                logic negate_im);
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
    re = PRODUCT_W'(sample.re);
    im = PRODUCT_W'(sample.im);
    unique case ({
      negate_re, negate_im
    })
      2'b00:   return re + im;
      2'b01:   return re - im;
      2'b10:   return im - re;
      default: return -re - im;
    endcase
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] times_sign_im(cplx16_t sample, logic negate_re,
                                                                logic negate_im);
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
    re = PRODUCT_W'(sample.re);
    im = PRODUCT_W'(sample.im);
    unique case ({
      negate_re, negate_im
    })
      2'b00:   return im - re;
      2'b01:   return im + re;
      2'b10:   return -im - re;
      default: return re - im;
    endcase
  endfunction

  // The two tap products and their sum share one stage, each add is 18 bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q1     <= 1'b0;
      clear_q1   <= 1'b0;
      pair_re_q1 <= '{default: '0};
      pair_im_q1 <= '{default: '0};
    end else begin
      run_q1   <= state_q == XCORR_RUN && step_q > STEP_W'(PREFILL_WORDS);
      clear_q1 <= state_q == XCORR_RUN && step_q == STEP_W'(PREFILL_WORDS + 1);
      if (state_q == XCORR_RUN && step_q > STEP_W'(PREFILL_WORDS)) begin
        for (int lag = 0; lag < NUM_LAGS; lag++) begin
          pair_re_q1[lag] <= PAIR_W'(times_sign_re(
              window_q[lag], sign_re[{tap_pair, 1'b0}], sign_im[{tap_pair, 1'b0}]
          )) + PAIR_W'(times_sign_re(
              window_q[lag+1], sign_re[{tap_pair, 1'b1}], sign_im[{tap_pair, 1'b1}]
          ));
          pair_im_q1[lag] <= PAIR_W'(times_sign_im(
              window_q[lag], sign_re[{tap_pair, 1'b0}], sign_im[{tap_pair, 1'b0}]
          )) + PAIR_W'(times_sign_im(
              window_q[lag+1], sign_re[{tap_pair, 1'b1}], sign_im[{tap_pair, 1'b1}]
          ));
        end
      end
    end
  end

  // Lag accumulators
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= '{default: '0};
      acc_im_q <= '{default: '0};
    end else begin
      if (run_q1) begin
        for (int lag = 0; lag < NUM_LAGS; lag++) begin
          acc_re_q[lag] <= (clear_q1 ? '0 : acc_re_q[lag]) + XACC_W'(pair_re_q1[lag]);
          acc_im_q[lag] <= (clear_q1 ? '0 : acc_im_q[lag]) + XACC_W'(pair_im_q1[lag]);
        end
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
      arrival_lag <= '0;
      at_edge     <= 1'b0;
      mag_before  <= '0;
      mag_at      <= '0;
      mag_after   <= '0;
    end else if (state_q == XCORR_FETCH) begin
      arrival_lag <= LAG_W'(hit_q) - LAG_W'(lag_first_q) - LAG_W'(early);
      at_edge     <= hit_q == lag_first_q || hit_q == lag_last_q;
      mag_before  <= (hit_q == lag_first_q) ? '0 : mag_q[hit_before];
      mag_at      <= mag_q[hit_q];
      mag_after   <= (hit_q == lag_last_q) ? '0 : mag_q[hit_after];
    end
  end

  assign busy = state_q != XCORR_IDLE;
  assign done = state_q == XCORR_DONE;

endmodule
