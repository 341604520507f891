// Window and sign-select adder trees of the cross-correlation
//
// The window keeps 132 clean samples as sum and difference, lowest first.
// Tree B adds taps 0 to 127 over positions 0 to 127 and tree A over
// positions 1 to 128, so one issue gives the lag of window position 1 and
// the one before it. Each tree is a carry-save reduction down to a sum and a
// carry row for each 64-tap half, and only the halves and the whole sum use
// carry-propagate adders. The window then slides back two samples.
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
  localparam int unsigned GROUP_TAPS = 16;
  localparam int unsigned GROUPS = TAPS / GROUP_TAPS;
  localparam int unsigned HALF_GROUPS = FAR_HALF / GROUP_TAPS;
  localparam int unsigned GROUP_W = LEAF_W + $clog2(GROUP_TAPS);
  localparam int unsigned HALF_W = LEAF_W + $clog2(FAR_HALF);
  localparam int unsigned HALVES = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned COMPONENTS = 2;
  localparam int unsigned COUNT_W = $clog2(FAR_HALF) + 1;
  // Leaves enter offset by 2^16 to keep the rows unsigned, so a half takes
  // 64 of those offsets back
  localparam logic [XHALF_W-1:0] HALF_BIAS = XHALF_W'(-(longint'(FAR_HALF) << SAMPLE_W_MAX));

  typedef struct packed {
    logic [GROUP_W-1:0] sum;
    logic [GROUP_W-1:0] carry;
  } group_rows_t;

  typedef struct packed {
    logic [HALF_W-1:0] sum;
    logic [HALF_W-1:0] carry;
  } half_rows_t;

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
  // Component 0 is the real part, 1 the imaginary part
  logic        [   LEAF_W-1:0] leaf         [  SLOTS] [COMPONENTS] [  TAPS];
  group_rows_t                 group_rows   [  SLOTS] [COMPONENTS] [GROUPS];
  group_rows_t                 group_q1     [  SLOTS] [COMPONENTS] [GROUPS];
  half_rows_t                  half_rows    [  SLOTS] [COMPONENTS] [HALVES];
  half_rows_t                  half_q2      [  SLOTS] [COMPONENTS] [HALVES];
  xhalf_t                      half_q3      [  SLOTS] [    HALVES];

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

  // Tap of a sample: x s = a X + j (-b) Y, X and Y the sum or the difference.
  // A negated tap is inverted, and the count of them is added back per half
  // at the last stage. The sign bit is flipped too, which offsets every leaf
  // by 2^16 and keeps the rows unsigned.
  function automatic logic [LEAF_W-1:0] leaf_re(half_t sample, logic negative_re,
                                                logic negative_im);
    logic [LEAF_W-1:0] value;
    value = (negative_re == negative_im) ? sample.sum : sample.diff;
    return value ^ {!negative_re, {(LEAF_W - 1) {negative_re}}};
  endfunction

  function automatic logic [LEAF_W-1:0] leaf_im(half_t sample, logic negative_re,
                                                logic negative_im);
    logic [LEAF_W-1:0] value;
    value = (negative_re == negative_im) ? sample.diff : sample.sum;
    return value ^ {negative_im, {(LEAF_W - 1) {!negative_im}}};
  endfunction

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        leaf[slot][0][tap] = leaf_re(window_q[tap+1-slot], sign_re_q[tap], sign_im_q[tap]);
        leaf[slot][1][tap] = leaf_im(window_q[tap+1-slot], sign_re_q[tap], sign_im_q[tap]);
      end
    end
  end

  // Groups of 16 leaves to two rows
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar component = 0; component < COMPONENTS; component++) begin : g_component
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [GROUP_TAPS-1:0][GROUP_W-1:0] rows;
        for (genvar unit = 0; unit < GROUP_TAPS; unit++) begin : g_leaf
          assign rows[unit] = GROUP_W'(leaf[slot][component][GROUP_TAPS*group+unit]);
        end
        fmg_ft_xcorr_csa #(
            .ROWS (GROUP_TAPS),
            .WIDTH(GROUP_W)
        ) u_group (
            .rows (rows),
            .sum  (group_rows[slot][component][group].sum),
            .carry(group_rows[slot][component][group].carry)
        );
      end

      // Four groups' rows to two for each half
      for (genvar half = 0; half < HALVES; half++) begin : g_half
        logic [2*HALF_GROUPS-1:0][HALF_W-1:0] rows;
        for (genvar group = 0; group < HALF_GROUPS; group++) begin : g_rows
          assign rows[2*group] = HALF_W'(group_q1[slot][component][HALF_GROUPS*half+group].sum);
          assign rows[2*group+1] = HALF_W'(group_q1[slot][component][HALF_GROUPS*half+group].carry);
        end
        fmg_ft_xcorr_csa #(
            .ROWS (2 * HALF_GROUPS),
            .WIDTH(HALF_W)
        ) u_half (
            .rows (rows),
            .sum  (half_rows[slot][component][half].sum),
            .carry(half_rows[slot][component][half].carry)
        );
      end
    end
  end

  // Group and half rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q1 <= '{default: '0};
      half_q2  <= '{default: '0};
    end else begin
      if (issue) begin
        group_q1 <= group_rows;
      end
      if (valid_q[1]) begin
        half_q2 <= half_rows;
      end
    end
  end

  // Halves less their negation counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q3 <= '{default: '0};
    end else if (valid_q[2]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int half = 0; half < HALVES; half++) begin
          half_q3[slot][half].re <= XHALF_W'(half_q2[slot][0][half].sum) +
              XHALF_W'(half_q2[slot][0][half].carry) + HALF_BIAS;
          half_q3[slot][half].im <= XHALF_W'(half_q2[slot][1][half].sum) +
              XHALF_W'(half_q2[slot][1][half].carry) + HALF_BIAS;
        end
      end
    end
  end

  // Counts into the halves, and the whole sum beside them rather than after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q4 <= '0;
      half_q4  <= '0;
    end else if (valid_q[3]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int half = 0; half < HALVES; half++) begin
          half_q4[slot][half].re <= half_q3[slot][half].re + XHALF_W'(count_re_q[half]);
          half_q4[slot][half].im <= half_q3[slot][half].im + XHALF_W'(count_im_q[half]);
        end
        total_q4[slot].re <= XACC_W'(half_q3[slot][0].re) + XACC_W'(half_q3[slot][1].re) +
            XACC_W'(count_re_q[0]) + XACC_W'(count_re_q[1]);
        total_q4[slot].im <= XACC_W'(half_q3[slot][0].im) + XACC_W'(half_q3[slot][1].im) +
            XACC_W'(count_im_q[0]) + XACC_W'(count_im_q[1]);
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
