// Window reader
//
// After a found decision, a stream owns a list of windows: the section-B
// window, then SYMBOLS symbol windows one symbol apart, with symbol windows
// held back until the frame's FRAME header has left. Every cycle the ready
// windows of all streams compete, and the one with the least slack before
// the history overwrites it (the lower stream on a tie) is launched into the
// window buffer, which reads it, derotates it and feeds it to the FFT.
module fmg_win_reader
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32
) (
    input logic clk,
    input logic rst_n,

    input logic         [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,
    input write_event_t                              sched_all_written,

    input logic        ft_win_decision_valid,
    // Times, quality and the frame's own indices stay with the decision
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t   ft_win_decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input frame_sent_t out_win_header_sent,
    input logic        chan_win_slip_valid,
    input slip_t       chan_win_slip,
    input logic        regs_win_build,

    output logic                win_ref_read,
    output logic    [BIN_W-1:0] win_ref_address,
    input  cplx16_t             ref_win_data,

    output hist_req_t win_hist_req,
    input  logic      hist_win_grant,
    input  logic      hist_win_valid,
    input  hist_rsp_t hist_win_rsp,

    output logic     win_fft_valid,
    output logic     win_fft_first,
    output logic     win_fft_inverse,
    output fft_tag_t win_fft_tag,
    output cplx16_t  win_fft_sample,

    output window_done_t win_sched_done,
    output logic         win_regs_busy,
    output count_bus_t   win_regs_count
);

  // Sample indices are kept modulo 2^16, far beyond the history's reach
  localparam int unsigned SPAN_W = 16;
  localparam int unsigned STEP_W = 9;
  localparam int unsigned REMAIN_W = SYMBOLS_W + 1;

  // A launch changes the leads that the tree compares, so the next launch
  // waits until the tree has seen the change.
  localparam int unsigned HOLDOFF = 4;
  localparam int unsigned HOLDOFF_W = 3;

  // Cycles from the FFT's last input of a window to its last output
  localparam int unsigned FFT_FLIGHT = 544;
  localparam int unsigned FLIGHT_W = 10;

  // Streams below level exponent GAIN_EXPONENT are raised to it
  localparam int GAIN_EXPONENT = -2;
  localparam int unsigned GAIN_MAX = 10;

  localparam logic signed [SPAN_W-1:0] READY_LEAD = SPAN_W'(FFT_N);
  localparam logic signed [SPAN_W-1:0] EVICT_LEAD = SPAN_W'(HIST_SPAN);

  // Per-stream window lists
  logic        [    NUM_SLOTS-1:0]                    active_q;
  logic        [    NUM_SLOTS-1:0][      EPOCH_W-1:0] epoch_q;
  logic        [    NUM_SLOTS-1:0][       SPAN_W-1:0] start_q;
  logic        [    NUM_SLOTS-1:0][       SPAN_W-1:0] origin_q;
  logic        [    NUM_SLOTS-1:0][       SPAN_W-1:0] written_q;
  logic        [    NUM_SLOTS-1:0][     REMAIN_W-1:0] remaining_q;
  logic        [    NUM_SLOTS-1:0]                    preamble_q;
  logic        [    NUM_SLOTS-1:0]                    header_q;
  logic        [    NUM_SLOTS-1:0][    SYMBOLS_W-1:0] symbol_q;
  logic        [    NUM_SLOTS-1:0][       STEP_W-1:0] step_q;
  logic        [    NUM_SLOTS-1:0][        CFO_W-1:0] cfo_q;
  logic        [    NUM_SLOTS-1:0][FRAME_COUNT_W-1:0] frame_q;
  logic        [    NUM_SLOTS-1:0][WINDOW_GAIN_W-1:0] gain_q;
  logic        [    NUM_SLOTS-1:0][    SYMBOLS_W-1:0] settled_q;

  logic        [    NUM_SLOTS-1:0]                    stale;
  logic        [    NUM_SLOTS-1:0]                    eligible;
  logic signed [    NUM_SLOTS-1:0][       SPAN_W-1:0] lead;

  // Events
  logic                                               decision_take;
  logic                                               slip_live;
  logic                                               slip_take;
  logic                                               slip_stale;
  logic                                               header_take;
  logic        [     STREAM_W-1:0]                    slip_stream;
  logic        [     STREAM_W-1:0]                    header_stream;
  logic signed [              6:0]                    decision_shortfall;
  logic        [WINDOW_GAIN_W-1:0]                    decision_gain;

  // Selection tree
  logic        [    NUM_SLOTS-1:0]                    key_ready_q1;
  logic signed [    NUM_SLOTS-1:0][       SPAN_W-1:0] key_lead_q1;
  logic                                               select_valid;
  logic        [     STREAM_W-1:0]                    select_stream;

  // Launch
  logic        [    HOLDOFF_W-1:0]                    holdoff_q;
  logic                                               build_pending_q;
  logic                                               build_launch;
  logic        [     STREAM_W-1:0]                    launch_stream;
  logic signed [       SPAN_W-1:0]                    launch_lead;
  logic                                               launch_eligible;
  logic                                               launch_evict;
  logic                                               launch_take;
  logic                                               launch_window;
  logic                                               launch_last;
  logic        [       SPAN_W-1:0]                    launch_next_start;
  logic                                               launch_slip_same;
  logic        [SEARCH_FROM_W-1:0]                    launch_search_from;
  logic        [SEARCH_FROM_W-1:0]                    search_from_q;

  logic                                               buffer_launch_valid;
  fft_tag_t                                           buffer_launch_tag;
  logic                                               buffer_launch_ready;
  logic                                               fill_done;
  logic                                               fill_evicted;
  logic                                               fill_last;
  logic        [     STREAM_W-1:0]                    fill_stream;
  logic        [      EPOCH_W-1:0]                    fill_epoch;
  logic        [  FRAME_TAG_W-1:0]                    fill_frame;
  logic                                               discard_valid;
  logic        [     STREAM_W-1:0]                    discard_stream;
  logic                                               discard_ready;
  logic                                               buffer_busy;

  logic        [     FLIGHT_W-1:0]                    flight_q;
  logic                                               scan_valid;
  logic        [     STREAM_W-1:0]                    scan_stream;
  logic                                               scan_take;

  // Incoming events
  assign decision_take = ft_win_decision_valid && ft_win_decision.found &&
      ft_win_decision.epoch == sched_all_epoch[ft_win_decision.stream];

  assign slip_stream = chan_win_slip.stream;
  assign slip_live = chan_win_slip.epoch == sched_all_epoch[slip_stream];
  // A window read before the stream's last slip took effect would call that
  // slip again, so only windows from the first one read with it are heard.
  // A slip of a replaced frame, or one meeting the decision that replaces
  // it, changes nothing and is not counted.
  assign slip_take   = chan_win_slip_valid && slip_live && active_q[slip_stream] &&
      epoch_q[slip_stream] == chan_win_slip.epoch &&
      chan_win_slip.frame == frame_q[slip_stream][FRAME_TAG_W-1:0] &&
      !(decision_take && ft_win_decision.stream == slip_stream) &&
      SYMBOLS_W'(chan_win_slip.symbol) >= settled_q[slip_stream];
  assign slip_stale = chan_win_slip_valid && !slip_live;

  assign decision_shortfall = 7'(GAIN_EXPONENT) - 7'(ft_win_decision.rms_exponent);
  assign decision_gain = decision_shortfall < 0 ? '0 :
      decision_shortfall > 7'(GAIN_MAX) ? WINDOW_GAIN_W'(GAIN_MAX) :
      WINDOW_GAIN_W'(decision_shortfall);

  assign header_stream = out_win_header_sent.stream;
  // An earlier FRAME of the stream can leave after the next decision, so the
  // departure must name this frame
  assign header_take   = out_win_header_sent.valid && active_q[header_stream] &&
      epoch_q[header_stream] == out_win_header_sent.epoch &&
      frame_q[header_stream] == out_win_header_sent.frame;

  // Readiness and slack of every stream's next window
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lead
    assign stale[s] = active_q[s] && epoch_q[s] != sched_all_epoch[s];
    assign lead[s] = written_q[s] - start_q[s];
    assign eligible[s] = active_q[s] && !stale[s] && (preamble_q[s] || header_q[s]) && $signed(
        lead[s]
    ) >= READY_LEAD;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_ready_q1 <= '0;
      key_lead_q1  <= '0;
    end else begin
      key_ready_q1 <= eligible;
      key_lead_q1  <= lead;
    end
  end

  fmg_win_reader_select #(
      .KEYS(NUM_SLOTS),
      .KEY_W(SPAN_W),
      .INDEX_W(STREAM_W)
  ) u_select (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_ready (key_ready_q1),
      .in_key   (key_lead_q1),
      .out_valid(select_valid),
      .out_index(select_stream)
  );

  // Launch: the selected stream is checked again against its current state
  assign launch_stream = select_stream;
  assign launch_lead = lead[launch_stream];
  assign launch_eligible = eligible[launch_stream];
  assign launch_evict = launch_lead > EVICT_LEAD;
  assign launch_last = remaining_q[launch_stream] == REMAIN_W'(1);
  assign build_launch = build_pending_q && buffer_launch_ready && holdoff_q == '0 && !fill_done;
  assign launch_take     = select_valid && launch_eligible && buffer_launch_ready && !build_pending_q &&
      holdoff_q == '0 && !fill_done;
  assign launch_window = launch_take && !launch_evict;
  assign launch_slip_same = slip_take && slip_stream == launch_stream;
  assign launch_next_start = start_q[launch_stream] + SPAN_W'(step_q[launch_stream]) +
      (launch_slip_same ? (chan_win_slip.later ? SPAN_W'(1) : '1) : '0);

  // Search sample after this window, were it the last
  assign launch_search_from = SEARCH_FROM_W'(start_q[launch_stream]) +
      SEARCH_FROM_W'(step_q[launch_stream]) + SEARCH_FROM_W'(SEARCH_GUARD);

  always_comb begin
    buffer_launch_tag             = '0;
    buffer_launch_tag.stream      = launch_stream;
    buffer_launch_tag.epoch       = epoch_q[launch_stream];
    buffer_launch_tag.kind        = preamble_q[launch_stream] ? WIN_PREAMBLE : WIN_SYMBOL;
    buffer_launch_tag.symbol      = symbol_q[launch_stream];
    buffer_launch_tag.cfo         = cfo_q[launch_stream];
    buffer_launch_tag.frame_count = frame_q[launch_stream];
    if (build_launch) begin
      buffer_launch_tag      = '0;
      buffer_launch_tag.kind = WIN_BUILD;
    end
  end

  assign buffer_launch_valid = build_launch || launch_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_q       <= '0;
      build_pending_q <= 1'b0;
      search_from_q   <= '0;
    end else begin
      if (build_launch || launch_take) begin
        holdoff_q <= HOLDOFF_W'(HOLDOFF);
      end else if (holdoff_q != '0) begin
        holdoff_q <= holdoff_q - 1'b1;
      end
      // The buffer fills one window at a time, so its done belongs to the
      // latest launch
      if (launch_window) begin
        search_from_q <= launch_search_from;
      end
      if (regs_win_build) begin
        build_pending_q <= 1'b1;
      end else if (build_launch) begin
        build_pending_q <= 1'b0;
      end
    end
  end

  // Stale lists are dropped one a cycle, lowest stream first
  always_comb begin
    scan_valid  = 1'b0;
    scan_stream = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (stale[s]) begin
        scan_valid  = 1'b1;
        scan_stream = STREAM_W'(s);
      end
    end
  end

  assign discard_ready = !slip_stale;
  assign scan_take     = scan_valid && !slip_stale && !discard_valid;

  // Per-stream state
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_stream
    if (s < NUM_STREAMS) begin : g_live
      logic decision_here;
      logic launch_here;
      logic slip_here;

      assign decision_here = decision_take && ft_win_decision.stream == STREAM_W'(s);
      assign launch_here   = launch_take && launch_stream == STREAM_W'(s);
      assign slip_here     = slip_take && slip_stream == STREAM_W'(s);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q[s] <= '0;
        end else if (sched_all_written.valid && sched_all_written.stream == STREAM_W'(s)) begin
          written_q[s] <= sched_all_written.index[SPAN_W-1:0] + 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q[s]    <= 1'b0;
          epoch_q[s]     <= '0;
          start_q[s]     <= '0;
          origin_q[s]    <= '0;
          remaining_q[s] <= '0;
          preamble_q[s]  <= 1'b0;
          header_q[s]    <= 1'b0;
          symbol_q[s]    <= '0;
          step_q[s]      <= '0;
          cfo_q[s]       <= '0;
          frame_q[s]     <= '0;
          gain_q[s]      <= '0;
          settled_q[s]   <= '0;
        end else if (decision_here) begin
          active_q[s]    <= 1'b1;
          epoch_q[s]     <= ft_win_decision.epoch;
          start_q[s]     <= ft_win_decision.window_index[SPAN_W-1:0];
          origin_q[s]    <= ft_win_decision.window_index[SPAN_W-1:0];
          remaining_q[s] <= REMAIN_W'(ft_win_decision.symbols) + 1'b1;
          preamble_q[s]  <= 1'b1;
          header_q[s]    <= 1'b0;
          symbol_q[s]    <= '0;
          step_q[s]      <= STEP_W'(FFT_N) + STEP_W'(cp_length(ft_win_decision.cp_sel));
          cfo_q[s]       <= ft_win_decision.cfo;
          frame_q[s]     <= ft_win_decision.frame_count;
          gain_q[s]      <= decision_gain;
          settled_q[s]   <= '0;
        end else begin
          if (launch_here) begin
            start_q[s]     <= launch_next_start;
            remaining_q[s] <= remaining_q[s] - 1'b1;
            preamble_q[s]  <= 1'b0;
            if (!preamble_q[s]) begin
              symbol_q[s] <= symbol_q[s] + 1'b1;
            end
            if (launch_last) begin
              active_q[s] <= 1'b0;
            end
          end else if (slip_here) begin
            start_q[s] <= chan_win_slip.later ? start_q[s] + 1'b1 : start_q[s] - 1'b1;
          end
          if (slip_here) begin
            settled_q[s] <= symbol_q[s];
          end
          if (header_take && header_stream == STREAM_W'(s)) begin
            header_q[s] <= 1'b1;
          end
          if (scan_take && scan_stream == STREAM_W'(s)) begin
            active_q[s] <= 1'b0;
          end
        end
      end
    end else begin : g_idle
      assign written_q[s]   = '0;
      assign active_q[s]    = 1'b0;
      assign epoch_q[s]     = '0;
      assign start_q[s]     = '0;
      assign origin_q[s]    = '0;
      assign remaining_q[s] = '0;
      assign preamble_q[s]  = 1'b0;
      assign header_q[s]    = 1'b0;
      assign symbol_q[s]    = '0;
      assign step_q[s]      = '0;
      assign cfo_q[s]       = '0;
      assign frame_q[s]     = '0;
      assign gain_q[s]      = '0;
      assign settled_q[s]   = '0;
    end
  end

  fmg_win_reader_buffer u_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_all_epoch(sched_all_epoch),
      .launch_valid   (buffer_launch_valid),
      .launch_tag     (buffer_launch_tag),
      .launch_start   (start_q[launch_stream]),
      .launch_offset  (start_q[launch_stream] - origin_q[launch_stream]),
      .launch_gain    (build_launch ? '0 : gain_q[launch_stream]),
      .launch_last    (launch_last && !build_launch),
      .launch_ready   (buffer_launch_ready),
      .fill_done      (fill_done),
      .fill_evicted   (fill_evicted),
      .fill_last      (fill_last),
      .fill_stream    (fill_stream),
      .fill_epoch     (fill_epoch),
      .fill_frame     (fill_frame),
      .discard_valid  (discard_valid),
      .discard_stream (discard_stream),
      .discard_ready  (discard_ready),
      .win_hist_req   (win_hist_req),
      .hist_win_grant (hist_win_grant),
      .hist_win_valid (hist_win_valid),
      .hist_win_rsp   (hist_win_rsp),
      .win_ref_read   (win_ref_read),
      .win_ref_address(win_ref_address),
      .ref_win_data   (ref_win_data),
      .win_fft_valid  (win_fft_valid),
      .win_fft_first  (win_fft_first),
      .win_fft_inverse(win_fft_inverse),
      .win_fft_tag    (win_fft_tag),
      .win_fft_sample (win_fft_sample),
      .busy           (buffer_busy)
  );

  // Done, counters and busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_sched_done <= '0;
      win_regs_count <= '0;
    end else begin
      win_sched_done.valid  <= (fill_done && fill_last) || (launch_take && launch_evict && launch_last);
      win_sched_done.stream <= fill_done ? fill_stream : launch_stream;
      win_sched_done.epoch <= fill_done ? fill_epoch : epoch_q[launch_stream];
      win_sched_done.frame <= fill_done ? fill_frame : frame_q[launch_stream][FRAME_TAG_W-1:0];
      win_sched_done.search_from <= fill_done ? search_from_q : launch_search_from;

      win_regs_count <= '0;
      win_regs_count[CNT_EVICTED].valid  <= (fill_done && fill_evicted) || (launch_take && launch_evict);
      win_regs_count[CNT_EVICTED].stream <= fill_done ? fill_stream : launch_stream;
      win_regs_count[CNT_STALE].valid <= slip_stale || discard_valid || scan_take;
      win_regs_count[CNT_STALE].stream   <= slip_stale ? slip_stream :
          discard_valid ? discard_stream : scan_stream;
      win_regs_count[CNT_SLIPS].valid <= slip_take;
      win_regs_count[CNT_SLIPS].stream <= slip_stream;
    end
  end

  // A window fed to the FFT stays in flight until its last bin leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (win_fft_valid) begin
      flight_q <= FLIGHT_W'(FFT_FLIGHT);
    end else if (flight_q != '0) begin
      flight_q <= flight_q - 1'b1;
    end
  end

  assign win_regs_busy = |active_q || build_pending_q || buffer_busy || flight_q != '0;

endmodule
