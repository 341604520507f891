// Fine-timing engine
//
// Jobs from the CFO unit are queued and served in order. Each job's history
// span is copied, derotated, into one of two buffers while the previous job
// is searched in the other: first the combined metric with the pseudo-path,
// then the near and far sign-reference cross-correlation, two lags a cycle.
// A far first arrival has its start time read from the history. The decision goes
// to the scheduler and the window reader, and a found frame's header goes to
// the output buffer with its release cycle.
module fmg_fine_timing
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
#(
    // Shared by every unit; the engine serves any stream number it is given
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_STREAMS = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input logic [  CYCLE_W-1:0]              sched_all_cycle,
    input logic [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,

    input logic    cfo_ft_valid,
    input ft_job_t cfo_ft_job,

    output hist_req_t ft_hist_req,
    input  logic      hist_ft_grant,
    input  logic      hist_ft_valid,
    input  hist_rsp_t hist_ft_rsp,

    input logic                 fft_ft_valid,
    // Build windows are recognized by their bin numbers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 fft_ft_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [BIN_W-1:0] fft_ft_bin,
    input fft_tag_t             fft_ft_tag,
    input cplx18_t              fft_ft_value,

    output logic          ft_all_decision_valid,
    output decision_t     ft_all_decision,
    output logic          ft_out_header_valid,
    output header_entry_t ft_out_header,

    output logic       ft_regs_ref_ready,
    output logic       ft_regs_busy,
    output count_bus_t ft_regs_count
);

  typedef enum logic [2:0] {
    SEARCH_IDLE,
    SEARCH_METRIC,
    SEARCH_XCORR,
    SEARCH_SIDE,
    SEARCH_HISTORY,
    SEARCH_HANDOFF
  } search_state_e;

  localparam int unsigned BUF_POSITIONS = BUF_WORDS * BUF_LANES;

  // Queue and take
  logic                                                 queue_pop;
  logic                                                 queue_pop_valid;
  ft_job_t                                              queue_pop_job;
  logic                                                 queue_empty;
  // Watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                 queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 take_pending_q;
  logic                                                 take_stale;
  logic                                                 stale_hold_q;

  // Buffers
  logic                                                 write_select_q;
  logic                                                 read_select_q;
  logic          [                  1:0]                buffer_full_q;
  ft_ctx_t       [                  1:0]                buffer_ctx_q;
  side_t         [                  1:0][BUF_LANES-1:0] buffer_tail_q;
  ft_ctx_t                                              ctx;

  // Reference
  logic          [        BUF_LANES-1:0]                ref_read;
  logic          [        BUF_LANES-1:0][    BIN_W-1:0] ref_address;
  cplx16_t       [        BUF_LANES-1:0]                ref_data;
  logic          [             TAPS-1:0]                sign_re;
  logic          [             TAPS-1:0]                sign_im;

  // Snapshot
  logic                                                 snapshot_start;
  logic                                                 snapshot_busy;
  logic                                                 snapshot_done;
  ft_ctx_t                                              snapshot_ctx;
  side_t         [        BUF_LANES-1:0]                snapshot_tail;
  hist_req_t                                            snapshot_req;
  logic          [        BUF_LANES-1:0]                write_valid;
  logic          [        BUF_LANES-1:0][   WORD_W-1:0] write_word;
  cplx16_t       [        BUF_LANES-1:0]                write_clean;
  cplx_pseudo_t  [        BUF_LANES-1:0]                write_pseudo;
  side_t         [        BUF_LANES-1:0]                write_side;

  // Buffer reads
  logic          [                  1:0]                clean_read;
  logic          [                  1:0][   WORD_W-1:0] clean_word;
  cplx16_t       [                  1:0][BUF_LANES-1:0] clean_data;
  logic          [                  1:0]                pseudo_read;
  logic          [                  1:0][   WORD_W-1:0] pseudo_word;
  cplx_pseudo_t  [                  1:0][BUF_LANES-1:0] pseudo_data;
  logic          [                  1:0]                metric_clean_read;
  logic          [                  1:0][   WORD_W-1:0] metric_clean_word;
  logic          [                  1:0]                xcorr_clean_read;
  logic          [                  1:0][   WORD_W-1:0] xcorr_clean_word;
  logic                                                 side_read;
  logic          [           WORD_W-1:0]                side_word;
  side_t         [        BUF_LANES-1:0]                side_data;

  // Search
  search_state_e                                        search_state_q;
  logic          [                  1:0]                side_step_q;
  logic                                                 metric_start;
  logic                                                 metric_done;
  logic                                                 metric_found;
  logic                                                 metric_low;
  logic          [            POS_W-1:0]                metric_peak_pos;
  logic          [           MANT_W-1:0]                metric_numerator;
  logic          [           MANT_W-1:0]                metric_denominator;
  logic                                                 xcorr_start;
  // Watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                 xcorr_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 xcorr_done;
  logic signed   [            LAG_W-1:0]                xcorr_lag;
  logic                                                 xcorr_edge;
  logic          [            MAG_W-1:0]                xcorr_before;
  logic          [            MAG_W-1:0]                xcorr_at;
  logic          [            MAG_W-1:0]                xcorr_after;
  logic signed   [            LAG_W-1:0]                xcorr_peak_lag;
  logic                                                 xcorr_peak_edge;
  logic          [            MAG_W-1:0]                xcorr_peak_before;
  logic          [            MAG_W-1:0]                xcorr_peak_at;
  logic          [            MAG_W-1:0]                xcorr_peak_after;
  logic signed   [            LAG_W-1:0]                peak_lag_q;
  logic                                                 peak_edge_q;
  logic          [        FAR_MAG_W-1:0]                peak_before_q;
  logic          [        FAR_MAG_W-1:0]                peak_at_q;
  logic          [        FAR_MAG_W-1:0]                peak_after_q;
  logic                                                 far_found;
  logic signed   [        FAR_LAG_W-1:0]                far_lag;
  logic                                                 far_edge;
  logic          [        FAR_MAG_W-1:0]                far_before;
  logic          [        FAR_MAG_W-1:0]                far_at;
  logic          [        FAR_MAG_W-1:0]                far_after;

  logic                                                 found_q;
  logic                                                 low_metric_q;
  logic          [            POS_W-1:0]                peak_pos_q;
  logic          [           MANT_W-1:0]                numerator_q;
  logic          [           MANT_W-1:0]                denominator_q;
  logic signed   [            LAG_W-1:0]                lag_q;
  logic                                                 edge_q;
  logic          [        FAR_MAG_W-1:0]                before_q;
  logic          [        FAR_MAG_W-1:0]                at_q;
  logic          [        FAR_MAG_W-1:0]                after_q;
  logic                                                 far_q;
  logic                                                 far_lost_q;
  logic signed   [        FAR_LAG_W-1:0]                far_lag_q;
  logic                                                 far_edge_q;
  logic          [        FAR_MAG_W-1:0]                far_before_q;
  logic          [        FAR_MAG_W-1:0]                far_at_q;
  logic          [        FAR_MAG_W-1:0]                far_after_q;
  logic signed   [              POS_W:0]                body_pos_q;
  logic signed   [              POS_W:0]                near_pos_q;
  logic                                                 start_timed_q;
  logic          [          INDEX_W-1:0]                far_start_q;
  logic                                                 far_read_q;
  logic          [HIST_READ_LATENCY-1:0]                far_flight_q;
  logic                                                 far_owns;
  logic                                                 far_response;
  logic          [          INDEX_W-1:0]                far_age;
  side_t                                                side_end;
  logic                                                 decide_edge;
  logic          [        FAR_MAG_W-1:0]                decide_before;
  logic          [        FAR_MAG_W-1:0]                decide_at;
  logic          [        FAR_MAG_W-1:0]                decide_after;
  logic          [            POS_W-1:0]                start_pos_q;
  logic          [            POS_W-1:0]                end_pos_q;
  logic          [                  1:0]                start_lane_q;
  logic          [                  1:0]                end_lane_q;
  side_t                                                side_start_q;
  logic                                                 start_before;
  logic                                                 start_before_q;
  logic          [            POS_W-1:0]                origin_pos;

  // Decision
  logic                                                 decide_start;
  logic                                                 decide_busy;
  // FRAMES counts a FRAME when it leaves the block, in the output buffer
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                 count_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 count_false;
  logic                                                 count_late;
  logic                                                 count_stale;
  logic          [         STREAM_W-1:0]                count_stream;
  logic          [         STREAM_W-1:0]                take_stream_q;

  // Queue
  fmg_ft_queue u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cfo_ft_valid),
      .push_job  (cfo_ft_job),
      .pop       (queue_pop),
      .pop_valid (queue_pop_valid),
      .pop_job   (queue_pop_job),
      .empty     (queue_empty),
      .full      (queue_full)
  );

  // Take the next job once the write buffer is free
  assign queue_pop = !queue_empty && !take_pending_q && !snapshot_busy && !snapshot_start &&
      !buffer_full_q[write_select_q] && !stale_hold_q;
  assign take_stale = queue_pop_valid &&
      queue_pop_job.epoch != sched_all_epoch[queue_pop_job.stream];
  assign snapshot_start = queue_pop_valid && !take_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_pending_q <= 1'b0;
      stale_hold_q   <= 1'b0;
      take_stream_q  <= '0;
    end else begin
      take_pending_q <= queue_pop;
      if (take_stale && count_stale) begin
        stale_hold_q  <= 1'b1;
        take_stream_q <= queue_pop_job.stream;
      end else begin
        stale_hold_q <= 1'b0;
      end
    end
  end

  fmg_ft_ref u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_ft_valid(fft_ft_valid),
      .fft_ft_bin  (fft_ft_bin),
      .fft_ft_tag  (fft_ft_tag),
      .fft_ft_value(fft_ft_value),
      .lane_read   (ref_read),
      .lane_address(ref_address),
      .lane_data   (ref_data),
      .sign_re     (sign_re),
      .sign_im     (sign_im),
      .ref_ready   (ft_regs_ref_ready)
  );

  fmg_ft_snapshot u_snapshot (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (snapshot_start),
      .start_job    (queue_pop_job),
      .ref_ready    (ft_regs_ref_ready),
      .pause        (far_read_q),
      .ft_hist_req  (snapshot_req),
      .hist_ft_grant(hist_ft_grant),
      .hist_ft_valid(hist_ft_valid),
      .hist_ft_rsp  (hist_ft_rsp),
      .ref_read     (ref_read),
      .ref_address  (ref_address),
      .ref_data     (ref_data),
      .write_valid  (write_valid),
      .write_word   (write_word),
      .write_clean  (write_clean),
      .write_pseudo (write_pseudo),
      .write_side   (write_side),
      .busy         (snapshot_busy),
      .done         (snapshot_done),
      .done_ctx     (snapshot_ctx),
      .done_tail    (snapshot_tail)
  );

  // Buffer hand-over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_select_q <= 1'b0;
      read_select_q  <= 1'b0;
      buffer_full_q  <= '0;
      buffer_ctx_q   <= '0;
      buffer_tail_q  <= '0;
    end else begin
      if (snapshot_done) begin
        buffer_full_q[write_select_q] <= 1'b1;
        buffer_ctx_q[write_select_q]  <= snapshot_ctx;
        buffer_tail_q[write_select_q] <= snapshot_tail;
        write_select_q                <= !write_select_q;
      end
      if (decide_start) begin
        buffer_full_q[read_select_q] <= 1'b0;
        read_select_q                <= !read_select_q;
      end
    end
  end

  assign ctx = buffer_ctx_q[read_select_q];

  fmg_ft_buffer u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_select(write_select_q),
      .write_valid (write_valid),
      .write_word  (write_word),
      .write_clean (write_clean),
      .write_pseudo(write_pseudo),
      .write_side  (write_side),
      .read_select (read_select_q),
      .clean_read  (clean_read),
      .clean_word  (clean_word),
      .clean_data  (clean_data),
      .pseudo_read (pseudo_read),
      .pseudo_word (pseudo_word),
      .pseudo_data (pseudo_data),
      .side_read   (side_read),
      .side_word   (side_word),
      .side_data   (side_data)
  );

  // The metric and the cross-correlation never read at the same time
  assign clean_read = metric_clean_read | xcorr_clean_read;
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      clean_word[port] = xcorr_clean_read[port] ? xcorr_clean_word[port] : metric_clean_word[port];
    end
  end

  fmg_ft_metric u_metric (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (metric_start),
      .cp_words        (ctx.cp[6:2]),
      .first_pos       (ctx.first_pos),
      .slide_pos       (ctx.slide_pos),
      .last_pos        (ctx.last_pos),
      .thr128          (ctx.job.cfg.thr128),
      .clean_read      (metric_clean_read),
      .clean_word      (metric_clean_word),
      .clean_data      (clean_data),
      .pseudo_read     (pseudo_read),
      .pseudo_word     (pseudo_word),
      .pseudo_data     (pseudo_data),
      .done            (metric_done),
      .found           (metric_found),
      .low_metric      (metric_low),
      .peak_pos        (metric_peak_pos),
      .peak_numerator  (metric_numerator),
      .peak_denominator(metric_denominator)
  );

  fmg_ft_xcorr u_xcorr (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (xcorr_start),
      .peak_pos       (metric_peak_pos),
      .early          (ctx.early),
      .reach          (ctx.reach),
      .arrival_shift  (ctx.job.cfg.arrival_shift),
      .sign_re        (sign_re),
      .sign_im        (sign_im),
      .clean_read     (xcorr_clean_read),
      .clean_word     (xcorr_clean_word),
      .clean_data     (clean_data),
      .busy           (xcorr_busy),
      .done           (xcorr_done),
      .arrival_lag    (xcorr_lag),
      .at_edge        (xcorr_edge),
      .mag_before     (xcorr_before),
      .mag_at         (xcorr_at),
      .mag_after      (xcorr_after),
      .peak_lag       (xcorr_peak_lag),
      .peak_edge      (xcorr_peak_edge),
      .peak_before_mag(xcorr_peak_before),
      .peak_at_mag    (xcorr_peak_at),
      .peak_after_mag (xcorr_peak_after),
      .far_found      (far_found),
      .far_lag        (far_lag),
      .far_edge       (far_edge),
      .far_before     (far_before),
      .far_at         (far_at),
      .far_after      (far_after)
  );

  // Search sequence of the read buffer
  assign metric_start = search_state_q == SEARCH_IDLE && buffer_full_q[read_select_q];
  assign xcorr_start  = search_state_q == SEARCH_METRIC && metric_done && metric_found &&
      ctx.ref_used;
  assign decide_start = search_state_q == SEARCH_HANDOFF && !decide_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_state_q <= SEARCH_IDLE;
      side_step_q    <= '0;
      found_q        <= 1'b0;
      low_metric_q   <= 1'b0;
      peak_pos_q     <= '0;
      numerator_q    <= '0;
      denominator_q  <= '0;
      lag_q          <= '0;
      edge_q         <= 1'b0;
      before_q       <= '0;
      at_q           <= '0;
      after_q        <= '0;
      peak_lag_q     <= '0;
      peak_edge_q    <= 1'b0;
      peak_before_q  <= '0;
      peak_at_q      <= '0;
      peak_after_q   <= '0;
      far_q          <= 1'b0;
      far_lost_q     <= 1'b0;
      far_lag_q      <= '0;
      far_edge_q     <= 1'b0;
      far_before_q   <= '0;
      far_at_q       <= '0;
      far_after_q    <= '0;
      body_pos_q     <= '0;
      near_pos_q     <= '0;
      start_pos_q    <= '0;
      end_pos_q      <= '0;
      start_lane_q   <= '0;
      end_lane_q     <= '0;
      side_start_q   <= '0;
      start_before_q <= 1'b0;
      start_timed_q  <= 1'b0;
      far_start_q    <= '0;
      far_read_q     <= 1'b0;
      far_flight_q   <= '0;
    end else begin
      far_flight_q <= {far_flight_q[HIST_READ_LATENCY-2:0], far_owns && hist_ft_grant};
      if (far_owns && hist_ft_grant) begin
        far_read_q <= 1'b0;
      end

      unique case (search_state_q)
        SEARCH_IDLE: begin
          if (metric_start) begin
            search_state_q <= SEARCH_METRIC;
          end
        end
        SEARCH_METRIC: begin
          if (metric_done) begin
            found_q       <= metric_found;
            low_metric_q  <= metric_low;
            peak_pos_q    <= metric_peak_pos;
            numerator_q   <= metric_numerator;
            denominator_q <= metric_denominator;
            lag_q         <= '0;
            edge_q        <= 1'b1;
            before_q      <= '0;
            at_q          <= '0;
            after_q       <= '0;
            far_q         <= 1'b0;
            far_lost_q    <= 1'b0;
            if (!metric_found) begin
              search_state_q <= SEARCH_HANDOFF;
            end else if (ctx.ref_used) begin
              search_state_q <= SEARCH_XCORR;
            end else begin
              search_state_q <= SEARCH_SIDE;
              side_step_q    <= '0;
            end
          end
        end

        // Near and far results come together
        SEARCH_XCORR: begin
          if (xcorr_done) begin
            far_q          <= far_found;
            far_lag_q      <= far_lag;
            far_edge_q     <= far_edge;
            far_before_q   <= far_before;
            far_at_q       <= far_at;
            far_after_q    <= far_after;
            search_state_q <= SEARCH_SIDE;
            side_step_q    <= 2'd1;
            start_timed_q  <= 1'b0;
            start_before_q <= 1'b0;
            lag_q          <= xcorr_lag;
            edge_q         <= xcorr_edge;
            before_q       <= FAR_MAG_W'(xcorr_before);
            at_q           <= FAR_MAG_W'(xcorr_at);
            after_q        <= FAR_MAG_W'(xcorr_after);
            peak_lag_q     <= xcorr_peak_lag;
            peak_edge_q    <= xcorr_peak_edge;
            peak_before_q  <= FAR_MAG_W'(xcorr_peak_before);
            peak_at_q      <= FAR_MAG_W'(xcorr_peak_at);
            peak_after_q   <= FAR_MAG_W'(xcorr_peak_after);

            // Side step 0 done here, so the far start read comes a cycle sooner
            if (far_found) begin
              near_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) +
                  (POS_W + 1)'(xcorr_peak_lag);
              body_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) + (POS_W + 1)'(far_lag);
            end else begin
              near_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) + (POS_W + 1)'(xcorr_lag);
              body_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) + (POS_W + 1)'(xcorr_lag);
            end
          end
        end

        // Times of the start sample and of the last section-B sample
        SEARCH_SIDE: begin
          side_step_q <= side_step_q + 1'b1;
          unique case (side_step_q)
            // With a far path the near arrival may be that path's replica 128
            // lags later, so the windows and a lost start use the near peak.
            2'd0: begin
              if (far_q) begin
                near_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) +
                    (POS_W + 1)'(peak_lag_q);
              end else begin
                near_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) + (POS_W + 1)'(lag_q);
              end
              if (far_q && !far_lost_q) begin
                body_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) +
                    (POS_W + 1)'(far_lag_q);
              end else if (far_q) begin
                body_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) +
                    (POS_W + 1)'(peak_lag_q);
              end else begin
                body_pos_q <= (POS_W + 1)'(peak_pos_q) - (POS_W + 1)'(255) + (POS_W + 1)'(lag_q);
              end
              start_timed_q  <= 1'b0;
              start_before_q <= 1'b0;
            end
            2'd1: begin
              start_pos_q <= POS_W'(body_pos_q) - POS_W'(256) - POS_W'({ctx.cp, 1'b0});
              end_pos_q <= POS_W'(body_pos_q) + POS_W'(255);
              far_start_q <= ctx.base + INDEX_W'(body_pos_q) - INDEX_W'(256) -
                  INDEX_W'({ctx.cp, 1'b0});
              if (far_q && !far_lost_q) begin
                search_state_q <= SEARCH_HISTORY;
                far_read_q     <= 1'b1;
                start_timed_q  <= 1'b1;
              end
            end
            2'd2: begin
              start_lane_q   <= start_before ? origin_pos[1:0] : start_pos_q[1:0];
              end_lane_q     <= end_pos_q[1:0];
              start_before_q <= start_before;
            end
            default: begin
              if (!start_timed_q) begin
                side_start_q <= side_data[start_lane_q];
              end
              search_state_q <= SEARCH_HANDOFF;
            end
          endcase
        end

        // The far start lies before the span: one history column holds it
        SEARCH_HISTORY: begin
          if (far_response) begin
            // A lost start takes the near peak, whose position is known
            if (far_age >= INDEX_W'(HIST_SPAN) || start_before) begin
              far_lost_q     <= 1'b1;
              search_state_q <= SEARCH_SIDE;
              side_step_q    <= 2'd1;
              body_pos_q     <= near_pos_q;
              start_timed_q  <= 1'b0;
              start_before_q <= 1'b0;
            end else begin
              side_start_q.time_lo <= hist_ft_rsp.column[far_age[HIST_COL_W+HIST_DEPTH_W-1:HIST_COL_W]]
                  .time_lo;
              side_start_q.arrival <= hist_ft_rsp.column[far_age[HIST_COL_W+HIST_DEPTH_W-1:HIST_COL_W]]
                  .arrival;
              search_state_q <= SEARCH_SIDE;
              side_step_q <= 2'd2;
            end
          end
        end
        SEARCH_HANDOFF: begin
          if (decide_start) begin
            search_state_q <= SEARCH_IDLE;
          end
        end
        default: search_state_q <= SEARCH_IDLE;
      endcase
    end
  end

  // History port: the far read waits for a cycle the snapshot leaves free
  assign far_owns = far_read_q && !snapshot_req.valid;
  assign far_response = hist_ft_valid && far_flight_q[HIST_READ_LATENCY-1];
  assign far_age = hist_ft_rsp.written - 1'b1 - far_start_q;

  // A start before the stream's first sample since reset was never written.
  // A far one counts as lost, and a near one takes the time of sample 0,
  // which then lies inside the span.
  assign start_before = !ctx.filled && far_start_q[INDEX_W-1];
  assign origin_pos = POS_W'(0) - POS_W'(ctx.base);

  always_comb begin
    ft_hist_req = snapshot_req;
    if (far_owns) begin
      ft_hist_req        = '0;
      ft_hist_req.valid  = 1'b1;
      ft_hist_req.stream = ctx.job.stream;
      ft_hist_req.column = far_start_q[HIST_COL_W-1:0];
    end
  end

  // Parabola of the placement: far, the near peak when the far start is lost, or near
  always_comb begin
    if (far_q && !far_lost_q) begin
      decide_edge   = far_edge_q;
      decide_before = far_before_q;
      decide_at     = far_at_q;
      decide_after  = far_after_q;
    end else if (far_q) begin
      decide_edge   = peak_edge_q;
      decide_before = peak_before_q;
      decide_at     = peak_at_q;
      decide_after  = peak_after_q;
    end else begin
      decide_edge   = edge_q;
      decide_before = before_q;
      decide_at     = at_q;
      decide_after  = after_q;
    end
  end

  // Two side reads: the start sample in step 2, the last sample in step 3
  always_comb begin
    side_read = 1'b0;
    side_word = '0;
    if (search_state_q == SEARCH_SIDE && side_step_q == 2'd2 && !start_timed_q) begin
      side_read = 1'b1;
      side_word = start_before ? WORD_W'(origin_pos >> 2) : WORD_W'(start_pos_q >> 2);
    end else if (search_state_q == SEARCH_SIDE && side_step_q == 2'd3) begin
      side_read = 1'b1;
      side_word = WORD_W'(end_pos_q >> 2);
    end
  end

  // The last sample can lie just past the buffer, in the snapshot's tail
  assign side_end = (end_pos_q >= POS_W'(BUF_POSITIONS)) ?
      buffer_tail_q[read_select_q][end_lane_q] : side_data[end_lane_q];

  fmg_ft_decide u_decide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_all_cycle      (sched_all_cycle),
      .sched_all_epoch      (sched_all_epoch),
      .start                (decide_start),
      .ctx                  (ctx),
      .found                (found_q),
      .low_metric           (low_metric_q),
      .peak_numerator       (numerator_q),
      .peak_denominator     (denominator_q),
      .body_pos             (body_pos_q),
      .window_pos           (near_pos_q),
      .far_path             (far_q),
      .far_lost             (far_lost_q || start_before_q),
      .at_edge              (decide_edge),
      .mag_before           (decide_before),
      .mag_at               (decide_at),
      .mag_after            (decide_after),
      .side_start           (side_start_q),
      .side_end             (side_end),
      .ft_all_decision_valid(ft_all_decision_valid),
      .ft_all_decision      (ft_all_decision),
      .ft_out_header_valid  (ft_out_header_valid),
      .ft_out_header        (ft_out_header),
      .busy                 (decide_busy),
      .count_frame          (count_frame),
      .count_false          (count_false),
      .count_late           (count_late),
      .count_stale          (count_stale),
      .count_stream         (count_stream)
  );

  // Counter events
  always_comb begin
    ft_regs_count = '0;
    ft_regs_count[CNT_FALSE].valid   = count_false;
    ft_regs_count[CNT_FALSE].stream  = count_stream;
    ft_regs_count[CNT_LATE].valid    = count_late;
    ft_regs_count[CNT_LATE].stream   = count_stream;
    if (count_stale) begin
      ft_regs_count[CNT_STALE].valid  = 1'b1;
      ft_regs_count[CNT_STALE].stream = count_stream;
    end else if (stale_hold_q) begin
      ft_regs_count[CNT_STALE].valid  = 1'b1;
      ft_regs_count[CNT_STALE].stream = take_stream_q;
    end else if (take_stale) begin
      ft_regs_count[CNT_STALE].valid  = 1'b1;
      ft_regs_count[CNT_STALE].stream = queue_pop_job.stream;
    end
  end

  assign ft_regs_busy = !queue_empty || take_pending_q || snapshot_busy || buffer_full_q != '0 ||
      search_state_q != SEARCH_IDLE || decide_busy || stale_hold_q;

endmodule
