// Window and sign-select adder trees of the cross-correlation
//
// The window keeps 132 clean samples as sum and difference, lowest first.
// Tree B adds taps 0 to 127 over positions 0 to 127 and tree A over
// positions 1 to 128, so one issue gives the lag of window position 1 and
// the one before it. Negated taps enter inverted, and the count of them in
// each 64-tap half is added back at the sixth level, so halves and sums are
// exact. The window then slides back two samples.
module fmg_ft_xcorr_tree
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            setup,
    input logic [TAPS-1:0] sign_re,
    input logic [TAPS-1:0] sign_im,

    input logic                         load_shift,
    input logic                         stage_capture,
    input cplx16_t [1:0][BUF_LANES-1:0] clean_data,

    input logic  issue,
    input logic  issue_even,
    input xtag_t issue_tag,

    output logic              valid_q4,
    output xtag_t             tag_q4,
    output xsum_t  [1:0]      total_q4,
    output xhalf_t [1:0][1:0] half_q4
);

  localparam int unsigned LEAF_W = SAMPLE_W_MAX + 1;
  localparam int unsigned Q1_W = LEAF_W + 2;
  localparam int unsigned Q2_W = LEAF_W + 4;
  localparam int unsigned Q3_W = LEAF_W + 6;
  localparam int unsigned Q1_N = TAPS / 4;
  localparam int unsigned Q2_N = TAPS / 16;
  localparam int unsigned HALVES = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned COUNT_W = $clog2(FAR_HALF) + 1;

  // Slot 0 is the later lag (tree A), slot 1 the one before (tree B)
  logic        [     TAPS-1:0] sign_re_q;
  logic        [     TAPS-1:0] sign_im_q;
  logic        [  COUNT_W-1:0] count_re_q   [ HALVES];
  logic        [  COUNT_W-1:0] count_im_q   [ HALVES];
  logic                        count_step_q;

  half_t                       window_q     [XWINDOW];
  half_t       [BUF_LANES-1:0] stage_next_q;
  half_t       [          1:0] stage_now_q;

  logic        [          3:1] valid_q;
  xtag_t                       tag_q        [    3:1];
  logic signed [     Q1_W-1:0] re_q1        [  SLOTS] [  Q1_N];
  logic signed [     Q1_W-1:0] im_q1        [  SLOTS] [  Q1_N];
  logic signed [     Q2_W-1:0] re_q2        [  SLOTS] [  Q2_N];
  logic signed [     Q2_W-1:0] im_q2        [  SLOTS] [  Q2_N];
  logic signed [     Q3_W-1:0] re_q3        [  SLOTS] [HALVES];
  logic signed [     Q3_W-1:0] im_q3        [  SLOTS] [HALVES];

  // Signs and their negation counts, fixed for the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_re_q    <= '0;
      sign_im_q    <= '0;
      count_re_q   <= '{default: '0};
      count_im_q   <= '{default: '0};
      count_step_q <= 1'b0;
    end else begin
      count_step_q <= setup;
      if (setup) begin
        sign_re_q <= sign_re;
        sign_im_q <= sign_im;
      end
      if (count_step_q) begin
        for (int half = 0; half < HALVES; half++) begin
          logic [COUNT_W-1:0] re_count;
          logic [COUNT_W-1:0] im_count;
          re_count = '0;
          im_count = '0;
          for (int tap = 0; tap < FAR_HALF; tap++) begin
            re_count = re_count + COUNT_W'(sign_re_q[FAR_HALF*half+tap]);
            im_count = im_count + COUNT_W'(!sign_im_q[FAR_HALF*half+tap]);
          end
          count_re_q[half] <= re_count;
          count_im_q[half] <= im_count;
        end
      end
    end
  end

  // Window: eight samples a cycle from both ports while loading, then two
  // samples a cycle from the staging words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q     <= '{default: '0};
      stage_next_q <= '0;
      stage_now_q  <= '0;
    end else begin
      if (stage_capture) begin
        for (int lane = 0; lane < BUF_LANES; lane++) begin
          stage_next_q[lane] <= split(clean_data[0][lane]);
        end
      end
      if (load_shift) begin
        for (int index = 0; index < XWINDOW - 2 * BUF_LANES; index++) begin
          window_q[index] <= window_q[index+2*BUF_LANES];
        end
        for (int lane = 0; lane < BUF_LANES; lane++) begin
          window_q[XWINDOW-2*BUF_LANES+lane] <= split(clean_data[0][lane]);
          window_q[XWINDOW-BUF_LANES+lane]   <= split(clean_data[1][lane]);
        end
      end else if (issue) begin
        for (int index = 2; index < XWINDOW; index++) begin
          window_q[index] <= window_q[index-2];
        end
        if (issue_even) begin
          window_q[0] <= stage_next_q[2];
          window_q[1] <= stage_next_q[3];
          stage_now_q <= stage_next_q[1:0];
        end else begin
          window_q[0] <= stage_now_q[0];
          window_q[1] <= stage_now_q[1];
        end
      end
    end
  end

  // Tap of a sample: x s = a X + j (-b) Y, X and Y the sum or the difference
  function automatic logic signed [LEAF_W-1:0] leaf_re(half_t sample, logic negative_re,
                                                       logic negative_im);
    logic signed [LEAF_W-1:0] value;
    value = (negative_re == negative_im) ? sample.sum : sample.diff;
    return negative_re ? ~value : value;
  endfunction

  function automatic logic signed [LEAF_W-1:0] leaf_im(half_t sample, logic negative_re,
                                                       logic negative_im);
    logic signed [LEAF_W-1:0] value;
    value = (negative_re == negative_im) ? sample.diff : sample.sum;
    return negative_im ? value : ~value;
  endfunction

  // Tree levels one and two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_q1 <= '{default: '{default: '0}};
      im_q1 <= '{default: '{default: '0}};
    end else if (issue) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int group = 0; group < Q1_N; group++) begin
          logic signed [Q1_W-1:0] re_sum;
          logic signed [Q1_W-1:0] im_sum;
          re_sum = '0;
          im_sum = '0;
          for (int unit = 0; unit < 4; unit++) begin
            int tap;
            tap = 4 * group + unit;
            re_sum = re_sum + Q1_W'(leaf_re(window_q[tap+1-slot], sign_re_q[tap], sign_im_q[tap]));
            im_sum = im_sum + Q1_W'(leaf_im(window_q[tap+1-slot], sign_re_q[tap], sign_im_q[tap]));
          end
          re_q1[slot][group] <= re_sum;
          im_q1[slot][group] <= im_sum;
        end
      end
    end
  end

  // Levels three to six, two a stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_q2 <= '{default: '{default: '0}};
      im_q2 <= '{default: '{default: '0}};
      re_q3 <= '{default: '{default: '0}};
      im_q3 <= '{default: '{default: '0}};
    end else begin
      if (valid_q[1]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          for (int group = 0; group < Q2_N; group++) begin
            logic signed [Q2_W-1:0] re_sum;
            logic signed [Q2_W-1:0] im_sum;
            re_sum = '0;
            im_sum = '0;
            for (int unit = 0; unit < 4; unit++) begin
              re_sum = re_sum + Q2_W'(re_q1[slot][4*group+unit]);
              im_sum = im_sum + Q2_W'(im_q1[slot][4*group+unit]);
            end
            re_q2[slot][group] <= re_sum;
            im_q2[slot][group] <= im_sum;
          end
        end
      end
      if (valid_q[2]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          for (int half = 0; half < HALVES; half++) begin
            logic signed [Q3_W-1:0] re_sum;
            logic signed [Q3_W-1:0] im_sum;
            re_sum = '0;
            im_sum = '0;
            for (int unit = 0; unit < 4; unit++) begin
              re_sum = re_sum + Q3_W'(re_q2[slot][4*half+unit]);
              im_sum = im_sum + Q3_W'(im_q2[slot][4*half+unit]);
            end
            re_q3[slot][half] <= re_sum;
            im_q3[slot][half] <= im_sum;
          end
        end
      end
    end
  end

  // Negation counts into the halves, and the whole sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q4 <= '0;
      half_q4  <= '0;
    end else if (valid_q[3]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic signed [XHALF_W-1:0] re_half[HALVES];
        logic signed [XHALF_W-1:0] im_half[HALVES];
        for (int half = 0; half < HALVES; half++) begin
          re_half[half] = XHALF_W'(re_q3[slot][half]) + XHALF_W'(count_re_q[half]);
          im_half[half] = XHALF_W'(im_q3[slot][half]) + XHALF_W'(count_im_q[half]);
          half_q4[slot][half].re <= re_half[half];
          half_q4[slot][half].im <= im_half[half];
        end
        total_q4[slot].re <= XACC_W'(re_half[0]) + XACC_W'(re_half[1]);
        total_q4[slot].im <= XACC_W'(im_half[0]) + XACC_W'(im_half[1]);
      end
    end
  end

  // Pair tags beside the sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      tag_q    <= '{default: '0};
      valid_q4 <= 1'b0;
      tag_q4   <= '0;
    end else begin
      valid_q  <= {valid_q[2:1], issue};
      valid_q4 <= valid_q[3];
      if (issue) begin
        tag_q[1] <= issue_tag;
      end
      if (valid_q[1]) begin
        tag_q[2] <= tag_q[1];
      end
      if (valid_q[2]) begin
        tag_q[3] <= tag_q[2];
      end
      if (valid_q[3]) begin
        tag_q4 <= tag_q[3];
      end
    end
  end

endmodule
