// Least-squares pass of the channel estimator over one FFT window
//
// Preamble windows get H(k) = Y(k) / X(k) on the even used carriers, with the
// odd ones interpolated from their neighbours (across DC for the two carriers
// beside it), and the noise power summed over
// the odd carriers that section B leaves empty. Symbol windows pass Y through
// unchanged and leave their eight pilots in registers. Either way the 200 used
// values land in one bank of the window buffer, and a done pulse hands the
// window on with its tag and the noise reciprocal.
module fmg_chan_ls
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,

    input logic                 fft_chan_valid,
    input logic                 fft_chan_first,
    input logic                 fft_chan_last,
    input logic     [BIN_W-1:0] fft_chan_bin,
    input fft_tag_t             fft_chan_tag,
    input cplx18_t              fft_chan_value,

    output logic                chan_ref_read,
    output logic    [BIN_W-1:0] chan_ref_address,
    input  cplx16_t             ref_chan_data,

    output logic                              ls_bank_write,
    output logic         [BANK_ADDRESS_W-1:0] ls_bank_address,
    output cplx_h_t                           ls_bank_data,
    output cplx18_t                           ls_pilot_value [NUM_PILOTS],
    output logic                              ls_done,
    output window_info_t                      ls_done_info,
    output logic                              ls_stale,
    output logic         [      STREAM_W-1:0] ls_stale_stream,
    output logic                              ls_busy
);

  localparam int unsigned NOISE_PART_W = 18;
  localparam int unsigned NOISE_ACC_W = 26;
  localparam int unsigned X_SHIFT_W = 4;
  localparam int unsigned SQUARE_W = 2 * FFT_OUT_W;
  // A nonzero |Xn|^2 is at least 2^28 and the reciprocal only looks at the
  // 18 bits from its leading one down, so the 11 low bits never count
  localparam int unsigned X_POWER_W = 2 * SAMPLE_W_MAX;
  localparam int unsigned X_POWER_DROP = 11;
  localparam int unsigned PRODUCT_W = 2 * FFT_OUT_W + 1;
  localparam int unsigned H_UP_SHIFT = H_FRAC_W - SAMPLE_FRAC_W;
  localparam int unsigned SCALED_W = PRODUCT_W + H_UP_SHIFT + 1;
  localparam logic signed [SCALED_W-1:0] H_MAX = (SCALED_W'(1) <<< (H_W - 1)) - 1;
  localparam logic signed [SCALED_W-1:0] H_MIN = -(SCALED_W'(1) <<< (H_W - 1));
  localparam int unsigned NOISE_SCALE_FULL_W = NOISE_SCALE_W + 11;
  localparam int unsigned BESIDE_W = H_W + 2;
  localparam logic [BIN_W-1:0] BIN_PLUS_ONE = BIN_W'(1);
  localparam logic [BIN_W-1:0] BIN_PLUS_TWO = BIN_W'(2);
  localparam logic [BIN_W-1:0] BIN_MINUS_TWO = BIN_W'(FFT_N - 2);
  localparam logic [BIN_W-1:0] BIN_MINUS_ONE = BIN_W'(FFT_N - 1);

  // Bin pipeline stages
  localparam int unsigned LAST_STAGE = 22;
  localparam int unsigned RECIP_IN_STAGE = 7;
  localparam int unsigned RECIP_OUT_STAGE = 15;

  typedef struct packed {
    logic             preamble;
    logic             last;
    logic             bank;
    logic [BIN_W-1:0] bin;
    cplx18_t          y;
  } lane_t;

  typedef struct packed {
    lane_t                lane;
    cplx16_t              xn;
    logic [X_SHIFT_W-1:0] shift;
    logic                 noise;
    logic                 noise_bank;
  } recip_side_t;

  function automatic logic used_bin_of(logic [BIN_W-1:0] bin);
    return (bin != '0) && ((bin <= BIN_W'(NUM_USED / 2)) || (bin >= BIN_W'(FFT_N - NUM_USED / 2)));
  endfunction

  // Redundant sign bits shared by both parts of a complex value
  function automatic logic [X_SHIFT_W-1:0] x_norm_shift(cplx16_t value);
    logic [SAMPLE_W_MAX-1:0] change;
    logic [X_SHIFT_W-1:0] shift = X_SHIFT_W'(SAMPLE_W_MAX - 1);
    change = (value.re ^ (value.re <<< 1)) | (value.im ^ (value.im <<< 1));
    for (int i = 1; i < SAMPLE_W_MAX; i++) begin
      if (change[i]) begin
        shift = X_SHIFT_W'(SAMPLE_W_MAX - 1 - i);
      end
    end
    return shift;
  endfunction

  function automatic logic signed [H_W-1:0] saturate_h(logic signed [SCALED_W-1:0] value);
    if (value > H_MAX) begin
      return H_MAX[H_W-1:0];
    end else if (value < H_MIN) begin
      return H_MIN[H_W-1:0];
    end
    return H_W'(value);
  endfunction

  logic [LAST_STAGE:1] valid_q;
  lane_t lane_q[LAST_STAGE+1];

  logic window_keep_q;
  logic window_bank_q;
  logic input_accept;
  logic input_keep;
  fft_tag_t bank_tag_q[2];
  window_info_t window_info;

  cplx16_t x_q3;
  logic [X_SHIFT_W-1:0] x_shift_q4;
  cplx16_t x_q4;
  cplx16_t xn_q5;
  logic [X_SHIFT_W-1:0] x_shift_q5;
  cplx16_t xn_q6;
  logic [X_SHIFT_W-1:0] x_shift_q6;
  logic odd_square;
  logic signed [FFT_OUT_W-1:0] square_in_re;
  logic signed [FFT_OUT_W-1:0] square_in_im;
  logic [SQUARE_W-1:0] square_re_q6;
  logic [SQUARE_W-1:0] square_im_q6;
  logic [X_POWER_W-X_POWER_DROP-1:0] x_power_q7;
  cplx16_t xn_q7;
  logic [X_SHIFT_W-1:0] x_shift_q7;
  logic recip_slot_free;
  logic recip_in_valid;
  logic [NOISE_W-1:0] recip_in_value;
  recip_side_t recip_in_side;
  recip_side_t recip_out_side;
  logic recip_out_valid;
  logic recip_out_zero;
  logic [16:0] recip_out_mantissa;
  logic [NOISE_LEAD_W-1:0] recip_out_lead;
  logic recip_step_valid;
  logic signed [17:0] recip_step_seed;
  logic signed [17:0] recip_step_delta;
  logic signed [35:0] recip_step_product_q;

  logic signed [SAMPLE_W_MAX+17:0] g_re_q16;
  logic signed [SAMPLE_W_MAX+17:0] g_im_q16;
  logic [SHIFT_W-1:0] h_shift_q16;
  logic zero_q16;
  logic signed [FFT_OUT_W-1:0] g_re_q17;
  logic signed [FFT_OUT_W-1:0] g_im_q17;
  logic [SHIFT_W-1:0] h_shift_q17;
  logic zero_q17;
  logic signed [2*FFT_OUT_W-1:0] q_rr_q18;
  logic signed [2*FFT_OUT_W-1:0] q_ii_q18;
  logic signed [2*FFT_OUT_W-1:0] q_ri_q18;
  logic signed [2*FFT_OUT_W-1:0] q_ir_q18;
  logic [SHIFT_W-1:0] h_shift_q18;
  logic zero_q18;
  logic signed [PRODUCT_W-1:0] q_re_q19;
  logic signed [PRODUCT_W-1:0] q_im_q19;
  logic [SHIFT_W-1:0] h_shift_q19;
  logic zero_q19;
  logic signed [SCALED_W-1:0] h_re_q20;
  logic signed [SCALED_W-1:0] h_im_q20;
  logic zero_q20;
  cplx_h_t h_q21;
  cplx_h_t h_q22;
  cplx_h_t h_q23;
  logic signed [SCALED_W-1:0] h_re_rounded;
  logic signed [SCALED_W-1:0] h_im_rounded;
  logic [5:0] h_shift_full;
  logic signed [FFT_OUT_W-1:0] g_re_rounded;
  logic signed [FFT_OUT_W-1:0] g_im_rounded;

  logic noise_term_q6;
  logic [NOISE_PART_W:0] noise_low_q7;
  logic [NOISE_PART_W:0] noise_high_q7;
  logic [NOISE_ACC_W-1:0] noise_low_sum_q8;
  logic [NOISE_ACC_W-1:0] noise_high_sum_q8;
  logic noise_done_q9;
  logic [NOISE_ACC_W:0] noise_total_low_q9;
  logic [NOISE_PART_W-1:0] noise_high_sum_q9;
  logic noise_done_q10;
  logic [NOISE_W-1:0] noise_total_q10;
  logic noise_pending_q;
  logic noise_enter;
  logic noise_bank_q;
  logic noise_recip_valid;
  logic noise_recip_zero;
  logic [16:0] noise_recip_mantissa;
  logic [NOISE_LEAD_W-1:0] noise_recip_lead;
  logic noise_recip_bank;
  logic noise_scale_valid_q20;
  logic [NOISE_SCALE_FULL_W-1:0] noise_scale_full_q20;
  logic noise_zero_q20;
  logic [NOISE_LEAD_W-1:0] noise_lead_q20;
  logic noise_bank_q20;
  logic [1:0] noise_zero_q;
  logic [NOISE_SCALE_W-1:0] noise_scale_q[2];
  logic [NOISE_LEAD_W-1:0] noise_lead_q[2];

  logic write_odd;
  logic write_used;
  logic write_skip;
  cplx_h_t write_value;

  logic signed [BESIDE_W-1:0] plus_round_re_q;
  logic signed [BESIDE_W-1:0] plus_round_im_q;
  logic signed [BESIDE_W-1:0] plus_triple_re_q;
  logic signed [BESIDE_W-1:0] plus_triple_im_q;
  logic signed [BESIDE_W-1:0] minus_partial_re_q;
  logic signed [BESIDE_W-1:0] minus_partial_im_q;
  logic signed [BESIDE_W-1:0] minus_sum_re;
  logic signed [BESIDE_W-1:0] minus_sum_im;
  logic signed [BESIDE_W-1:0] plus_sum_re;
  logic signed [BESIDE_W-1:0] plus_sum_im;
  cplx_h_t beside_plus_q;
  logic beside_bank_q;
  logic beside_write_q;

  // Window acceptance and stale windows
  assign input_accept = fft_chan_valid && fft_chan_first
      && ((fft_chan_tag.kind == WIN_PREAMBLE) || (fft_chan_tag.kind == WIN_SYMBOL))
      && (fft_chan_tag.epoch == sched_all_epoch[fft_chan_tag.stream]);
  assign input_keep = fft_chan_valid && (fft_chan_first ? input_accept : window_keep_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_keep_q   <= 1'b0;
      window_bank_q   <= 1'b0;
      ls_stale        <= 1'b0;
      ls_stale_stream <= '0;
    end else begin
      if (fft_chan_valid && fft_chan_first) begin
        window_keep_q <= input_accept;
      end else if (fft_chan_valid && fft_chan_last) begin
        window_keep_q <= 1'b0;
      end
      if (input_accept) begin
        window_bank_q <= !window_bank_q;
      end
      ls_stale <= fft_chan_valid && fft_chan_first && !input_accept
          && ((fft_chan_tag.kind == WIN_PREAMBLE) || (fft_chan_tag.kind == WIN_SYMBOL));
      ls_stale_stream <= fft_chan_tag.stream;
    end
  end

  always_ff @(posedge clk) begin
    if (input_accept) begin
      bank_tag_q[!window_bank_q] <= fft_chan_tag;
    end
  end

  // Bin pipeline valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:1], input_keep};
    end
  end

  always_ff @(posedge clk) begin
    if (input_keep) begin
      lane_q[1] <= '{
          preamble:
          (
          fft_chan_first ? fft_chan_tag.kind : bank_tag_q[window_bank_q].kind
          ) ==
          WIN_PREAMBLE,
          last: fft_chan_last,
          bank: fft_chan_first ? !window_bank_q : window_bank_q,
          bin: fft_chan_bin,
          y: fft_chan_value
      };
    end
  end

  for (genvar s = 2; s <= LAST_STAGE; s++) begin : g_lane
    if (s == RECIP_OUT_STAGE) begin : g_recip
      assign lane_q[s] = recip_out_side.lane;
    end else begin : g_delay
      always_ff @(posedge clk) begin
        if (valid_q[s-1]) begin
          lane_q[s] <= lane_q[s-1];
        end
      end
    end
  end

  assign lane_q[0] = '0;

  // Reference read for preamble windows
  assign chan_ref_read    = valid_q[1] && lane_q[1].preamble;
  assign chan_ref_address = lane_q[1].bin;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      x_q3 <= lane_q[2].preamble ? ref_chan_data : '0;
    end
  end

  // Normalize X
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      x_q4       <= x_q3;
      x_shift_q4 <= x_norm_shift(x_q3);
    end
    if (valid_q[4]) begin
      xn_q5.re   <= x_q4.re <<< x_shift_q4;
      xn_q5.im   <= x_q4.im <<< x_shift_q4;
      x_shift_q5 <= x_shift_q4;
    end
    if (valid_q[5]) begin
      square_re_q6 <= SQUARE_W'(square_in_re * square_in_re);
      square_im_q6 <= SQUARE_W'(square_in_im * square_in_im);
      xn_q6        <= xn_q5;
      x_shift_q6   <= x_shift_q5;
    end
  end

  // One pair of squarers serves both |Xn|^2 and the noise. Preamble H is
  // only kept on even bins and the noise only sums odd ones, so an odd bin
  // squares Y instead of Xn.
  assign odd_square   = lane_q[5].preamble && lane_q[5].bin[0];
  assign square_in_re = odd_square ? lane_q[5].y.re : FFT_OUT_W'(xn_q5.re);
  assign square_in_im = odd_square ? lane_q[5].y.im : FFT_OUT_W'(xn_q5.im);

  // Reciprocal of |Xn|^2, which lies in [2^28, 2^31]
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      x_power_q7 <= (X_POWER_W - X_POWER_DROP)'(X_POWER_W'(square_re_q6 + square_im_q6)
          >> X_POWER_DROP);
      xn_q7 <= xn_q6;
      x_shift_q7 <= x_shift_q6;
    end
  end

  // The noise sum takes the reciprocal too, in the first slot after the
  // window's last bin that holds no even preamble bin. That slot comes at
  // most a cycle later, because bins alternate.
  assign recip_slot_free = !valid_q[RECIP_IN_STAGE] || !lane_q[RECIP_IN_STAGE].preamble
      || lane_q[RECIP_IN_STAGE].bin[0];
  assign noise_enter = (noise_done_q10 || noise_pending_q) && recip_slot_free;
  assign recip_in_valid = valid_q[RECIP_IN_STAGE] || noise_enter;
  assign recip_in_value = noise_enter ? noise_total_q10 : NOISE_W'(x_power_q7);
  assign recip_in_side = '{
          lane: lane_q[RECIP_IN_STAGE],
          xn: xn_q7,
          shift: x_shift_q7,
          noise: noise_enter,
          noise_bank: noise_done_q10 ? lane_q[10].bank : noise_bank_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_pending_q <= 1'b0;
    end else begin
      noise_pending_q <= (noise_done_q10 || noise_pending_q) && !noise_enter;
    end
  end

  always_ff @(posedge clk) begin
    if (noise_done_q10) begin
      noise_bank_q <= lane_q[10].bank;
    end
  end

  fmg_recip #(
      .IN_W  (NOISE_W),
      .side_t(recip_side_t)
  ) u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (recip_in_valid),
      .in_value    (recip_in_value),
      .in_side     (recip_in_side),
      .out_valid   (recip_out_valid),
      .out_zero    (recip_out_zero),
      .out_mantissa(recip_out_mantissa),
      .out_lead    (recip_out_lead),
      .out_side    (recip_out_side),
      .step_valid  (recip_step_valid),
      .step_seed   (recip_step_seed),
      .step_delta  (recip_step_delta),
      .step_product(recip_step_product_q)
  );

  always_ff @(posedge clk) begin
    if (recip_step_valid) begin
      recip_step_product_q <= recip_step_seed * recip_step_delta;
    end
  end

  // conj(Xn) / |Xn|^2 as an 18-bit mantissa. H then needs a right shift of
  // lead - shift - 13 from the product scaled up to the H fraction, at most
  // 18, with the lead counted from bit 0 of |Xn|^2.
  assign h_shift_full = 6'(recip_out_lead) - 6'(recip_out_side.shift) - 6'(13 - X_POWER_DROP);

  always_ff @(posedge clk) begin
    if (valid_q[RECIP_OUT_STAGE]) begin
      g_re_q16    <= recip_out_side.xn.re * $signed({1'b0, recip_out_mantissa});
      g_im_q16    <= -(recip_out_side.xn.im * $signed({1'b0, recip_out_mantissa}));
      h_shift_q16 <= h_shift_full[5] ? '0 : SHIFT_W'(h_shift_full);
      zero_q16    <= recip_out_zero || !recip_out_side.lane.preamble;
    end
  end

  assign g_re_rounded = FFT_OUT_W'((g_re_q16 + 34'sd32768) >>> 16);
  assign g_im_rounded = FFT_OUT_W'((g_im_q16 + 34'sd32768) >>> 16);

  always_ff @(posedge clk) begin
    if (valid_q[16]) begin
      g_re_q17    <= g_re_rounded;
      g_im_q17    <= g_im_rounded;
      h_shift_q17 <= h_shift_q16;
      zero_q17    <= zero_q16;
    end
  end

  // Y * conj(X) / |X|^2
  always_ff @(posedge clk) begin
    if (valid_q[17]) begin
      q_rr_q18    <= lane_q[17].y.re * g_re_q17;
      q_ii_q18    <= lane_q[17].y.im * g_im_q17;
      q_ri_q18    <= lane_q[17].y.re * g_im_q17;
      q_ir_q18    <= lane_q[17].y.im * g_re_q17;
      h_shift_q18 <= h_shift_q17;
      zero_q18    <= zero_q17;
    end
    if (valid_q[18]) begin
      q_re_q19    <= PRODUCT_W'(q_rr_q18) - PRODUCT_W'(q_ii_q18);
      q_im_q19    <= PRODUCT_W'(q_ri_q18) + PRODUCT_W'(q_ir_q18);
      h_shift_q19 <= h_shift_q18;
      zero_q19    <= zero_q18;
    end
    if (valid_q[19]) begin
      h_re_q20 <= (SCALED_W'(q_re_q19) <<< H_UP_SHIFT) >>> h_shift_q19;
      h_im_q20 <= (SCALED_W'(q_im_q19) <<< H_UP_SHIFT) >>> h_shift_q19;
      zero_q20 <= zero_q19;
    end
  end

  // The scaled product keeps one bit below the H LSB for rounding
  assign h_re_rounded = (h_re_q20 + SCALED_W'(1)) >>> 1;
  assign h_im_rounded = (h_im_q20 + SCALED_W'(1)) >>> 1;

  always_ff @(posedge clk) begin
    if (valid_q[20]) begin
      if (!lane_q[20].preamble) begin
        h_q21.re <= H_W'(lane_q[20].y.re);
        h_q21.im <= H_W'(lane_q[20].y.im);
      end else if (zero_q20) begin
        h_q21 <= '0;
      end else begin
        h_q21.re <= saturate_h(h_re_rounded);
        h_q21.im <= saturate_h(h_im_rounded);
      end
    end
    if (valid_q[21]) begin
      h_q22 <= h_q21;
    end
    if (valid_q[22]) begin
      h_q23 <= h_q22;
    end
  end

  // Interpolate odd carriers and write the bank. Stage 22 holds bin b while
  // stage 21 holds b + 1 and stage 23 holds b - 1 of the same window.
  assign write_odd  = lane_q[22].bin[0];
  assign write_used = used_bin_of(lane_q[22].bin);

  always_comb begin
    write_value = h_q22;
    if (lane_q[22].preamble && write_odd) begin
      if (lane_q[22].bin == BIN_MINUS_ONE) begin
        write_value.re = H_W'(minus_sum_re >>> 2);
        write_value.im = H_W'(minus_sum_im >>> 2);
      end else begin
        write_value.re = H_W'((H_W'(h_q23.re >>> 1) + H_W'(h_q21.re >>> 1))
            + H_W'((h_q23.re[0] | h_q21.re[0]) ? 1 : 0));
        write_value.im = H_W'((H_W'(h_q23.im >>> 1) + H_W'(h_q21.im >>> 1))
            + H_W'((h_q23.im[0] | h_q21.im[0]) ? 1 : 0));
      end
    end
  end

  // Carriers beside DC. H(+2) + 2 and 3 H(+2) + 2 are built while bins 1 and
  // 2 pass, so that bins 254 and 255 need one add each. H(+1) is written in
  // the cycle after bin 255, which is free because bin 0 is never written.
  assign minus_sum_re = minus_partial_re_q + BESIDE_W'(h_q23.re);
  assign minus_sum_im = minus_partial_im_q + BESIDE_W'(h_q23.im);
  assign plus_sum_re  = BESIDE_W'(h_q22.re) + plus_triple_re_q;
  assign plus_sum_im  = BESIDE_W'(h_q22.im) + plus_triple_im_q;

  always_ff @(posedge clk) begin
    if (valid_q[22] && lane_q[22].preamble) begin
      if (lane_q[22].bin == BIN_PLUS_ONE) begin
        plus_round_re_q <= BESIDE_W'(h_q21.re) + BESIDE_W'(2);
        plus_round_im_q <= BESIDE_W'(h_q21.im) + BESIDE_W'(2);
      end
      if (lane_q[22].bin == BIN_PLUS_TWO) begin
        plus_triple_re_q <= (BESIDE_W'(h_q22.re) <<< 1) + plus_round_re_q;
        plus_triple_im_q <= (BESIDE_W'(h_q22.im) <<< 1) + plus_round_im_q;
      end
      if (lane_q[22].bin == BIN_MINUS_TWO) begin
        minus_partial_re_q <= (BESIDE_W'(h_q22.re) <<< 1) + plus_round_re_q;
        minus_partial_im_q <= (BESIDE_W'(h_q22.im) <<< 1) + plus_round_im_q;
        beside_plus_q.re   <= H_W'(plus_sum_re >>> 2);
        beside_plus_q.im   <= H_W'(plus_sum_im >>> 2);
        beside_bank_q      <= lane_q[22].bank;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beside_write_q <= 1'b0;
    end else begin
      beside_write_q <= valid_q[22] && lane_q[22].preamble && lane_q[22].bin == BIN_MINUS_ONE;
    end
  end

  assign write_skip = lane_q[22].preamble && lane_q[22].bin == BIN_PLUS_ONE;

  assign ls_bank_write = beside_write_q || (valid_q[22] && write_used && !write_skip);
  assign ls_bank_address = beside_write_q ? {beside_bank_q, BIN_PLUS_ONE} :
      {lane_q[22].bank, lane_q[22].bin};
  assign ls_bank_data = beside_write_q ? beside_plus_q : write_value;

  // Pilots of symbol windows
  always_ff @(posedge clk) begin
    if (valid_q[22] && !lane_q[22].preamble && pilot_bin(lane_q[22].bin)) begin
      ls_pilot_value[pilot_slot(lane_q[22].bin)] <= lane_q[22].y;
    end
  end

  // Noise power on the odd used carriers, summed as two 18-bit halves
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      noise_low_q7  <= noise_term_q6 ? (square_re_q6[NOISE_PART_W-1:0]
          + square_im_q6[NOISE_PART_W-1:0]) : '0;
      noise_high_q7 <= noise_term_q6 ? (square_re_q6[SQUARE_W-1:NOISE_PART_W]
          + square_im_q6[SQUARE_W-1:NOISE_PART_W]) : '0;
    end
    if (valid_q[7]) begin
      if (lane_q[7].bin == '0) begin
        noise_low_sum_q8  <= NOISE_ACC_W'(noise_low_q7);
        noise_high_sum_q8 <= NOISE_ACC_W'(noise_high_q7);
      end else begin
        noise_low_sum_q8  <= noise_low_sum_q8 + NOISE_ACC_W'(noise_low_q7);
        noise_high_sum_q8 <= noise_high_sum_q8 + NOISE_ACC_W'(noise_high_q7);
      end
    end
  end

  assign noise_term_q6 = lane_q[6].preamble && lane_q[6].bin[0] && used_bin_of(lane_q[6].bin);

  // Combine the halves in two steps after the last bin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_done_q9  <= 1'b0;
      noise_done_q10 <= 1'b0;
    end else begin
      noise_done_q9  <= valid_q[8] && lane_q[8].last && lane_q[8].preamble;
      noise_done_q10 <= noise_done_q9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[8] && lane_q[8].last) begin
      noise_total_low_q9 <= (NOISE_ACC_W + 1)'(noise_low_sum_q8)
          + (NOISE_ACC_W + 1)'({noise_high_sum_q8[NOISE_ACC_W-NOISE_PART_W-1:0],
                                {NOISE_PART_W{1'b0}}});
      noise_high_sum_q9 <= noise_high_sum_q8[NOISE_ACC_W-1:NOISE_ACC_W-NOISE_PART_W];
    end
    if (noise_done_q9) begin
      noise_total_q10 <= NOISE_W'({
        (NOISE_PART_W + 1)'(noise_high_sum_q9) + (NOISE_PART_W + 1)'(noise_total_low_q9[NOISE_ACC_W]),
        noise_total_low_q9[NOISE_ACC_W-1:0]
      });
    end
  end

  assign noise_recip_valid    = recip_out_valid && recip_out_side.noise;
  assign noise_recip_zero     = recip_out_zero;
  assign noise_recip_mantissa = recip_out_mantissa;
  assign noise_recip_lead     = recip_out_lead;
  assign noise_recip_bank     = recip_out_side.noise_bank;

  // 1600 / sum, kept as a 17-bit scale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_scale_valid_q20 <= 1'b0;
    end else begin
      noise_scale_valid_q20 <= noise_recip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (noise_recip_valid) begin
      noise_scale_full_q20 <= (NOISE_SCALE_FULL_W'(noise_recip_mantissa) << 10)
          + (NOISE_SCALE_FULL_W'(noise_recip_mantissa) << 9)
          + (NOISE_SCALE_FULL_W'(noise_recip_mantissa) << 6);
      noise_zero_q20 <= noise_recip_zero;
      noise_lead_q20 <= noise_recip_lead;
      noise_bank_q20 <= noise_recip_bank;
    end
    if (noise_scale_valid_q20) begin
      noise_scale_q[noise_bank_q20] <= NOISE_SCALE_W'((noise_scale_full_q20
          + NOISE_SCALE_FULL_W'(1 << 10)) >> 11);
      noise_lead_q[noise_bank_q20] <= noise_lead_q20;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_zero_q <= '0;
    end else if (noise_scale_valid_q20) begin
      noise_zero_q[noise_bank_q20] <= noise_zero_q20;
    end
  end

  // Hand the window on after its last write
  assign window_info = '{
          tag: bank_tag_q[lane_q[22].bank],
          bank: lane_q[22].bank,
          noise_zero: noise_zero_q[lane_q[22].bank],
          noise_scale: noise_scale_q[lane_q[22].bank],
          noise_lead: noise_lead_q[lane_q[22].bank]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_done <= 1'b0;
    end else begin
      ls_done <= valid_q[22] && lane_q[22].last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[22] && lane_q[22].last) begin
      ls_done_info <= window_info;
    end
  end

  assign ls_busy = window_keep_q || (valid_q != '0) || noise_done_q9 || noise_done_q10
      || noise_pending_q || noise_recip_valid || noise_scale_valid_q20 || ls_done || beside_write_q;

endmodule
