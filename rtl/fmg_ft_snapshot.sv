// Fine-timing snapshot: history columns to a derotated job buffer
//
// We read the 64 history columns of the job's stream in order and hand each
// column to one of four lane writers, so column q fills buffer lane q mod 4.
// A writer walks its twelve entries one a cycle (thirteen in the first four
// columns, for the positions just past the buffer), drops what lies outside
// the span or before valid_from, derotates through its NCO lane and writes
// both the clean sample and the sample plus the scaled section-B reference.
// Positions before the stream's first sample since reset are written as zero
// samples with zero time and arrival bits.
module fmg_ft_snapshot
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    start,
    input ft_job_t start_job,
    input logic    ref_ready,
    input logic    pause,

    output hist_req_t ft_hist_req,
    input  logic      hist_ft_grant,
    input  logic      hist_ft_valid,
    input  hist_rsp_t hist_ft_rsp,

    output logic    [BUF_LANES-1:0]            ref_read,
    output logic    [BUF_LANES-1:0][BIN_W-1:0] ref_address,
    input  cplx16_t [BUF_LANES-1:0]            ref_data,

    output logic         [BUF_LANES-1:0]             write_valid,
    output logic         [BUF_LANES-1:0][WORD_W-1:0] write_word,
    output cplx16_t      [BUF_LANES-1:0]             write_clean,
    output cplx_pseudo_t [BUF_LANES-1:0]             write_pseudo,
    output side_t        [BUF_LANES-1:0]             write_side,

    output logic                    busy,
    output logic                    done,
    output ft_ctx_t                 done_ctx,
    output side_t   [BUF_LANES-1:0] done_tail
);

  localparam int unsigned LANE_W = $clog2(BUF_LANES);
  localparam int unsigned COOLDOWN = ENTRIES_USED - 1;
  localparam int unsigned COUNT_W = $clog2(ENTRIES_USED + 2);
  localparam int unsigned BUF_POSITIONS = BUF_WORDS * BUF_LANES;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SHIFT_MAX = 18;
  localparam logic signed [6:0] EXPONENT_TOP = 7'sd2;
  localparam logic signed [6:0] EXPONENT_BOTTOM = EXPONENT_TOP - 7'sd18;
  localparam int unsigned PIPE = NCO_LATENCY;
  localparam logic signed [INDEX_W-1:0] SPAN_TOP = INDEX_W'(127 * 64);
  localparam logic signed [INDEX_W-1:0] SPAN_BOTTOM = -INDEX_W'(128 * 64);
  localparam logic signed [PSEUDO_W:0] PSEUDO_MAX = (PSEUDO_W + 1)'((1 << (PSEUDO_W - 1)) - 1);
  localparam logic signed [PSEUDO_W:0] PSEUDO_MIN = -(PSEUDO_W + 1)'(1 << (PSEUDO_W - 1));

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_SETUP,
    SNAP_COLUMNS
  } snap_state_e;

  typedef struct packed {
    logic [HIST_COL_W-1:0] q;
    logic [INDEX_W-1:0]    index_after;
    logic [INDEX_W-1:0]    valid_gap;
    logic [INDEX_W-1:0]    before_span;
    logic [COUNT_W-1:0]    before_count;
  } pending_t;

  snap_state_e                                                    state_q;
  logic         [                  1:0]                           setup_step_q;
  ft_ctx_t                                                        ctx_q;
  logic         [            POS_W-1:0]                           back_q;
  logic         [            POS_W-1:0]                           pseudo_start_q;
  logic         [            POS_W-1:0]                           pseudo_end_q;
  logic         [            POS_W-1:0]                           pseudo_ref_q;
  logic         [          SHIFT_W-1:0]                           pseudo_shift_q;
  logic                                                           pseudo_on_q;
  logic         [          INDEX_W-1:0]                           index_after_base_q;
  logic         [          INDEX_W-1:0]                           valid_gap_base_q;
  logic         [          INDEX_W-1:0]                           before_base_q;
  logic signed  [          PHASE_W-1:0]                           increment_q;

  // Column requests
  logic         [         HIST_COL_W:0]                           issue_q;
  logic                                                           held_q;
  logic         [        BUF_LANES-1:0][  COUNT_W-1:0]            cooldown_q;
  logic                                                           request;
  logic                                                           granted;
  logic         [HIST_READ_LATENCY-1:0]                           pending_valid_q;
  pending_t     [HIST_READ_LATENCY-1:0]                           pending_q;

  // Lane writers
  hist_column_t [        BUF_LANES-1:0]                           column_q;
  logic signed  [                  7:0]                           entry_q            [BUF_LANES];
  logic         [        BUF_LANES-1:0][    POS_W-1:0]            lane_pos_q;
  logic         [        BUF_LANES-1:0][  INDEX_W-1:0]            lane_gap_q;
  logic         [        BUF_LANES-1:0][  COUNT_W-1:0]            lane_count_q;
  logic         [        BUF_LANES-1:0][  COUNT_W-1:0]            lane_before_q;
  logic         [        BUF_LANES-1:0]                           response_lane;
  logic signed  [          INDEX_W-1:0]                           response_span;
  logic signed  [                  7:0]                           response_entry;

  // Writer output
  logic         [        BUF_LANES-1:0]                           valid_q1;
  logic         [        BUF_LANES-1:0][    POS_W-1:0]            pos_q1;
  cplx16_t      [        BUF_LANES-1:0]                           sample_q1;
  side_t        [        BUF_LANES-1:0]                           side_q1;
  logic         [        BUF_LANES-1:0]                           window_q1;
  logic         [        BUF_LANES-1:0][    BIN_W-1:0]            ref_address_q1;

  // Delay to the NCO output
  logic         [               PIPE:1][BUF_LANES-1:0]            delay_valid_q;
  logic         [               PIPE:1][BUF_LANES-1:0][POS_W-1:0] delay_pos_q;
  side_t        [               PIPE:1][BUF_LANES-1:0]            delay_side_q;
  logic         [        BUF_LANES-1:0]                           ref_window_q;
  cplx_pseudo_t [               PIPE:2][BUF_LANES-1:0]            pseudo_q;
  logic         [        BUF_LANES-1:0]                           nco_valid;
  cplx16_t      [        BUF_LANES-1:0]                           nco_sample;

  logic                                                           drained;
  logic         [        BUF_LANES-1:0]                           in_buffer;
  side_t        [        BUF_LANES-1:0]                           tail_q;
  logic                                                           own_response;

  // Derived job numbers
  logic         [                  6:0]                           cp;
  logic         [                  5:0]                           search;
  logic         [                  5:0]                           early;
  logic         [                  7:0]                           reach;
  logic signed  [                  6:0]                           pseudo_exponent;

  assign cp = cp_length(start_job.cfg.cp_sel);
  assign search = (start_job.cfg.search_half > SEARCH_HALF_W'(SEARCH_MAX)) ?
      6'(SEARCH_MAX) : 6'(start_job.cfg.search_half);
  assign early = (start_job.cfg.xcorr_early > XWIN_W'(EARLY_MAX)) ?
      6'(EARLY_MAX) : 6'(start_job.cfg.xcorr_early);
  assign reach = (start_job.cfg.far_reach > FAR_REACH_W'(FAR_MAX)) ?
      8'(FAR_MAX) : 8'(start_job.cfg.far_reach);
  assign pseudo_exponent = 7'(start_job.rms_exponent) - 7'(start_job.cfg.alpha_shift);

  // Job setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= SNAP_IDLE;
      setup_step_q       <= '0;
      ctx_q              <= '0;
      back_q             <= '0;
      pseudo_start_q     <= '0;
      pseudo_end_q       <= '0;
      pseudo_ref_q       <= '0;
      pseudo_shift_q     <= '0;
      pseudo_on_q        <= 1'b0;
      index_after_base_q <= '0;
      valid_gap_base_q   <= '0;
      before_base_q      <= '0;
      increment_q        <= '0;
    end else begin
      unique case (state_q)
        SNAP_IDLE: begin
          if (start) begin
            state_q         <= SNAP_SETUP;
            setup_step_q    <= '0;
            ctx_q.job       <= start_job;
            ctx_q.cp        <= cp;
            ctx_q.early     <= early;
            ctx_q.reach     <= reach;
            ctx_q.ref_used  <= ref_ready;
            ctx_q.first_pos <= POS_W'(early) + POS_W'(515) + POS_W'({cp, 1'b0});
            back_q          <= POS_W'(search);
            pseudo_on_q     <= ref_ready && start_job.cfg.pseudo_enable;
            increment_q     <= PHASE_W'(start_job.cfo) <<< 3;
            if (pseudo_exponent > EXPONENT_TOP) begin
              pseudo_shift_q <= '0;
            end else if (pseudo_exponent < EXPONENT_BOTTOM) begin
              pseudo_shift_q <= SHIFT_W'(SHIFT_MAX);
            end else begin
              pseudo_shift_q <= SHIFT_W'(EXPONENT_TOP - pseudo_exponent);
            end
          end
        end
        SNAP_SETUP: begin
          setup_step_q <= setup_step_q + 1'b1;
          unique case (setup_step_q)
            2'd0: begin
              back_q          <= ctx_q.first_pos + back_q;
              ctx_q.slide_pos <= {ctx_q.first_pos[POS_W-1:2], 2'b00};
              ctx_q.last_pos  <= ctx_q.first_pos + {back_q[POS_W-2:0], 1'b0};
            end
            2'd1: begin
              ctx_q.base <= ctx_q.job.predicted_end - INDEX_W'(back_q);
              pseudo_start_q <= back_q - POS_W'(255) - POS_W'(ctx_q.cp) - POS_W'(ctx_q.job.cfg.lambda);
            end
            2'd2: begin
              index_after_base_q <= ctx_q.base + 1'b1;
              valid_gap_base_q   <= ctx_q.base - ctx_q.job.valid_from;
              before_base_q      <= ~ctx_q.base;
              pseudo_ref_q       <= pseudo_start_q + POS_W'(ctx_q.cp);
              pseudo_end_q       <= pseudo_start_q + POS_W'(255) + POS_W'(ctx_q.cp);
            end
            default: begin
              state_q <= SNAP_COLUMNS;
            end
          endcase
        end
        SNAP_COLUMNS: begin
          if (own_response) begin
            ctx_q.latest_time <= hist_ft_rsp.latest_time;
            ctx_q.filled      <= hist_ft_rsp.filled;
          end
          if (drained) begin
            state_q <= SNAP_IDLE;
          end
        end
        default: state_q <= SNAP_IDLE;
      endcase
    end
  end

  // Column requests, held until granted. A pause stops only requests not yet
  // raised, because a raised one must stay until its grant.
  assign request = state_q == SNAP_COLUMNS && !issue_q[HIST_COL_W] &&
      cooldown_q[issue_q[LANE_W-1:0]] == '0 && (!pause || held_q);
  assign granted = request && hist_ft_grant;
  assign own_response = hist_ft_valid && pending_valid_q[HIST_READ_LATENCY-1];

  always_comb begin
    ft_hist_req        = '0;
    ft_hist_req.valid  = request;
    ft_hist_req.stream = ctx_q.job.stream;
    ft_hist_req.column = ctx_q.base[HIST_COL_W-1:0] + issue_q[HIST_COL_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q         <= '0;
      held_q          <= 1'b0;
      cooldown_q      <= '0;
      pending_valid_q <= '0;
      pending_q       <= '0;
    end else begin
      held_q <= request && !hist_ft_grant;
      for (int lane = 0; lane < BUF_LANES; lane++) begin
        if (granted && issue_q[LANE_W-1:0] == LANE_W'(lane)) begin
          cooldown_q[lane] <= COUNT_W'(COOLDOWN) + COUNT_W'(issue_q < (HIST_COL_W + 1)'(BUF_LANES));
        end else if (cooldown_q[lane] != '0) begin
          cooldown_q[lane] <= cooldown_q[lane] - 1'b1;
        end
      end
      if (state_q == SNAP_IDLE) begin
        issue_q <= '0;
      end else if (granted) begin
        issue_q <= issue_q + 1'b1;
      end
      pending_valid_q <= {pending_valid_q[HIST_READ_LATENCY-2:0], granted};
      pending_q[0].q <= issue_q[HIST_COL_W-1:0];
      pending_q[0].index_after <= index_after_base_q + INDEX_W'(issue_q[HIST_COL_W-1:0]);
      pending_q[0].valid_gap <= valid_gap_base_q + INDEX_W'(issue_q[HIST_COL_W-1:0]);
      pending_q[0].before_span <= before_base_q - INDEX_W'(issue_q[HIST_COL_W-1:0]);
      for (int stage = 1; stage < HIST_READ_LATENCY; stage++) begin
        pending_q[stage] <= pending_q[stage-1];
      end
      pending_q[1].before_count <= leading_before(pending_q[0].before_span);
    end
  end

  // Entry of the column's span start: (written - 1 - base - q) / 64
  assign response_span = hist_ft_rsp.written - pending_q[HIST_READ_LATENCY-1].index_after;
  always_comb begin
    if (response_span > SPAN_TOP) begin
      response_entry = 8'sd127;
    end else if (response_span < SPAN_BOTTOM) begin
      response_entry = -8'sd128;
    end else begin
      response_entry = 8'(response_span >>> HIST_COL_W);
    end
  end

  // Leading entries of a column that lie before index 0. The span is the
  // negated index after the column's first position.
  function automatic logic [COUNT_W-1:0] leading_before(logic [INDEX_W-1:0] span);
    if (span[INDEX_W-1]) begin
      return '0;
    end else if (span >= INDEX_W'(ENTRIES_USED * HIST_COLS)) begin
      return COUNT_W'(ENTRIES_USED + 1);
    end else begin
      return COUNT_W'(span[HIST_COL_W+HIST_DEPTH_W-1:HIST_COL_W]) + 1'b1;
    end
  endfunction

  for (genvar lane = 0; lane < BUF_LANES; lane++) begin : g_response
    assign response_lane[lane] = own_response &&
        pending_q[HIST_READ_LATENCY-1].q[LANE_W-1:0] == LANE_W'(lane);
  end

  // Lane writers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q       <= '0;
      entry_q        <= '{default: '0};
      lane_pos_q     <= '0;
      lane_gap_q     <= '0;
      lane_count_q   <= '0;
      lane_before_q  <= '0;
      valid_q1       <= '0;
      pos_q1         <= '0;
      sample_q1      <= '0;
      side_q1        <= '0;
      window_q1      <= '0;
      ref_address_q1 <= '0;
    end else begin
      for (int lane = 0; lane < BUF_LANES; lane++) begin
        logic signed [POS_W:0] pseudo_offset;
        logic                  in_history;
        hist_entry_t           entry;

        pseudo_offset = (POS_W + 1)'(lane_pos_q[lane]) - (POS_W + 1)'(pseudo_start_q);
        in_history = entry_q[lane] >= 0 && entry_q[lane] < 8'(HIST_DEPTH) &&
            lane_before_q[lane] == '0;
        entry = column_q[lane][entry_q[lane][HIST_DEPTH_W-1:0]];

        valid_q1[lane] <= lane_count_q[lane] != '0;
        if (lane_count_q[lane] != '0) begin
          pos_q1[lane] <= lane_pos_q[lane];
          sample_q1[lane] <= (in_history && lane_pos_q[lane] >= POS_W'(SPAN_PAD) &&
                               !lane_gap_q[lane][INDEX_W-1]) ? entry.sample : '0;
          side_q1[lane].time_lo <= in_history ? entry.time_lo : '0;
          side_q1[lane].arrival <= in_history ? entry.arrival : '0;
          window_q1[lane] <= pseudo_on_q && pseudo_offset >= 0 && lane_pos_q[lane] <= pseudo_end_q;
          ref_address_q1[lane] <= BIN_W'(lane_pos_q[lane] - pseudo_ref_q);
          entry_q[lane] <= entry_q[lane] - 1'b1;
          lane_pos_q[lane] <= lane_pos_q[lane] + POS_W'(HIST_COLS);
          lane_gap_q[lane] <= lane_gap_q[lane] + INDEX_W'(HIST_COLS);
          lane_count_q[lane] <= lane_count_q[lane] - 1'b1;
          if (lane_before_q[lane] != '0) begin
            lane_before_q[lane] <= lane_before_q[lane] - 1'b1;
          end
        end
        if (response_lane[lane]) begin
          column_q[lane] <= hist_ft_rsp.column;
          entry_q[lane] <= response_entry;
          lane_pos_q[lane] <= POS_W'(pending_q[HIST_READ_LATENCY-1].q);
          lane_gap_q[lane] <= pending_q[HIST_READ_LATENCY-1].valid_gap;
          lane_count_q[lane] <= COUNT_W'(ENTRIES_USED) +
              COUNT_W'(pending_q[HIST_READ_LATENCY-1].q < HIST_COL_W'(BUF_LANES));
          lane_before_q[lane] <= hist_ft_rsp.filled ? '0 :
              pending_q[HIST_READ_LATENCY-1].before_count;
        end
      end
    end
  end

  // Derotation
  for (genvar lane = 0; lane < BUF_LANES; lane++) begin : g_nco
    fmg_nco_lane u_nco (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (valid_q1[lane]),
        .in_sample   (sample_q1[lane]),
        .in_increment(increment_q),
        .in_offset   (16'(pos_q1[lane] - POS_W'(SPAN_PAD))),
        .out_valid   (nco_valid[lane]),
        .out_sample  (nco_sample[lane])
    );
  end

  // Pseudo-path reference, read alongside
  assign ref_read    = valid_q1 & window_q1;
  assign ref_address = ref_address_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
      delay_pos_q   <= '0;
      delay_side_q  <= '0;
      ref_window_q  <= '0;
      pseudo_q      <= '0;
    end else begin
      delay_valid_q[1] <= valid_q1;
      delay_pos_q[1] <= pos_q1;
      delay_side_q[1] <= side_q1;
      ref_window_q <= valid_q1 & window_q1;
      for (int stage = 2; stage <= PIPE; stage++) begin
        delay_valid_q[stage] <= delay_valid_q[stage-1];
        delay_pos_q[stage]   <= delay_pos_q[stage-1];
        delay_side_q[stage]  <= delay_side_q[stage-1];
      end
      for (int lane = 0; lane < BUF_LANES; lane++) begin
        pseudo_q[2][lane].re <= ref_window_q[lane] ? scale(ref_data[lane].re, pseudo_shift_q) : '0;
        pseudo_q[2][lane].im <= ref_window_q[lane] ? scale(ref_data[lane].im, pseudo_shift_q) : '0;
      end
      for (int stage = 3; stage <= PIPE; stage++) begin
        pseudo_q[stage] <= pseudo_q[stage-1];
      end
    end
  end

  // Scale by 4 * 2^-shift with rounding, the pseudo-path gain
  function automatic logic signed [PSEUDO_W-1:0] scale(logic signed [SAMPLE_W_MAX-1:0] value,
                                                       logic [SHIFT_W-1:0] shift);
    logic signed [PSEUDO_W:0] widened;
    logic signed [PSEUDO_W:0] half;
    widened = (PSEUDO_W + 1)'(value) <<< 2;
    half = (shift == '0) ? '0 : ((PSEUDO_W + 1)'(1) <<< (shift - 1'b1));
    return PSEUDO_W'((widened + half) >>> shift);
  endfunction

  function automatic logic signed [PSEUDO_W-1:0] add_pseudo(logic signed [SAMPLE_W_MAX-1:0] clean,
                                                            logic signed [PSEUDO_W-1:0] pseudo);
    logic signed [PSEUDO_W:0] sum;
    sum = (PSEUDO_W + 1)'(clean) + (PSEUDO_W + 1)'(pseudo);
    if (sum > PSEUDO_MAX) begin
      return PSEUDO_W'(PSEUDO_MAX);
    end else if (sum < PSEUDO_MIN) begin
      return PSEUDO_W'(PSEUDO_MIN);
    end else begin
      return PSEUDO_W'(sum);
    end
  endfunction

  // Buffer write. The first four columns have a thirteenth entry past the
  // buffer, whose time and arrival bits go to the tail registers instead.
  for (genvar lane = 0; lane < BUF_LANES; lane++) begin : g_write
    assign in_buffer[lane]       = delay_pos_q[PIPE][lane] < POS_W'(BUF_POSITIONS);
    assign write_valid[lane]     = nco_valid[lane] && in_buffer[lane];
    assign write_word[lane]      = WORD_W'(delay_pos_q[PIPE][lane] >> 2);
    assign write_clean[lane]     = nco_sample[lane];
    assign write_pseudo[lane].re = add_pseudo(nco_sample[lane].re, pseudo_q[PIPE][lane].re);
    assign write_pseudo[lane].im = add_pseudo(nco_sample[lane].im, pseudo_q[PIPE][lane].im);
    assign write_side[lane]      = delay_side_q[PIPE][lane];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else begin
      for (int lane = 0; lane < BUF_LANES; lane++) begin
        if (nco_valid[lane] && !in_buffer[lane]) begin
          tail_q[lane] <= delay_side_q[PIPE][lane];
        end
      end
    end
  end

  assign done_tail = tail_q;

  assign drained = issue_q[HIST_COL_W] && pending_valid_q == '0 && lane_count_q == '0 &&
      valid_q1 == '0 && delay_valid_q == '0;

  assign busy = state_q != SNAP_IDLE;
  assign done = state_q == SNAP_COLUMNS && drained;
  assign done_ctx = ctx_q;

endmodule
