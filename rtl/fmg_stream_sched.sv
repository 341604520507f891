// Slot scheduler, per-stream context and stream state machine
//
// Cycle c belongs to stream (c mod 32). In its slot a stream pops one sample,
// reads its history columns at n and n - CP, hands six taps to the correlator
// and writes the shifted column back. When the correlator answers, the state
// machine applies its result and any decision or window-done event posted
// since the last slot, and the context is written back 23 cycles after the
// slot, before the stream's next slot, so nothing in the pipeline needs
// forwarding and no two samples of one stream are ever in flight together.
module fmg_stream_sched
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32
) (
    input logic clk,
    input logic rst_n,

    input stream_cfg_t                 regs_all_cfg      [NUM_SLOTS],
    input logic        [NUM_SLOTS-1:0] regs_all_enable,
    // Restart bits of slots without a stream are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [NUM_SLOTS-1:0] regs_sched_restart,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic         [  CYCLE_W-1:0]              sched_all_cycle,
    output logic         [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,
    output write_event_t                              sched_all_written,

    output logic                      sched_ingress_pop,
    output logic       [STREAM_W-1:0] sched_ingress_stream,
    input  logic                      ingress_sched_valid,
    input  in_sample_t                ingress_sched_sample,

    output hist_addr_t                sched_hist_read_a,
    output hist_addr_t                sched_hist_read_b,
    output hist_addr_t                sched_hist_write,
    output hist_column_t              sched_hist_write_column,
    output logic         [TIME_W-1:0] sched_hist_write_time,
    // The oldest entry of column A is shifted out, and only entries 2 to 4 of
    // column B are taps
    /* verilator lint_off UNUSEDSIGNAL */
    input  hist_column_t              hist_sched_column_a,
    input  hist_column_t              hist_sched_column_b,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      sched_corr_valid,
    output corr_in_t  sched_corr_in,
    input  logic      corr_sched_valid,
    // The result's stream is checked by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  corr_out_t corr_sched_out,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic         sched_cfo_valid,
    output cfo_request_t sched_cfo_request,

    input logic         ft_sched_decision_valid,
    // The stream needs only the stream, epoch, found and frame count fields
    // of a decision
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t    ft_sched_decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input window_done_t win_sched_done,

    output stream_state_e sched_regs_state[NUM_SLOTS],
    output logic          sched_regs_busy,
    output count_bus_t    sched_regs_count
);

  // Pipeline stages, counted in cycles from the slot cycle
  localparam int unsigned STAGE_READ_A = 2;
  localparam int unsigned STAGE_READ_B = STAGE_READ_A + 1;
  localparam int unsigned STAGE_COLUMN_A = STAGE_READ_A + HIST_READ_LATENCY;
  localparam int unsigned STAGE_COLUMN_B = STAGE_READ_B + HIST_READ_LATENCY;
  localparam int unsigned STAGE_CORR_IN = STAGE_COLUMN_B + 1;
  localparam int unsigned STAGE_WRITE = STAGE_READ_A + 4;
  localparam int unsigned STAGE_CORR_OUT = STAGE_CORR_IN + CORR_LATENCY;
  localparam int unsigned STAGE_CONTEXT_READ = STAGE_CORR_OUT - 1;
  localparam int unsigned STAGE_UPDATE = STAGE_CORR_OUT + 1;

  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  // The fill count only needs to pass the longest tap distance, 256 + CP,
  // and the plateau length its limit of 256 + 2 CP
  localparam int unsigned FILL_W = $clog2(256 + CP_MAX + 1);
  localparam int unsigned PLATEAU_W = $clog2(256 + 2 * CP_MAX + 1);
  localparam int unsigned HOLD_W = $clog2(PLATEAU_HOLD);
  localparam logic [FILL_W-1:0] FILL_MAX = '1;
  localparam int unsigned SEARCH_AHEAD_W = 8;

  // A tracking stream starts a plateau only while R128 is at least 1/16 of
  // the tracked frame's R128 at its first peak. The end of a burst leaves a
  // few data terms in the lag-64 window, which pass THR64 at high SNR.
  localparam int unsigned TRACK_POWER_SHIFT = 4;

  // Context read at the correlator output and written back one cycle later
  typedef struct packed {
    logic [INDEX_W-1:0]   corr_from;
    stream_cfg_t          cfg;
    logic [INDEX_W-1:0]   best_index;
    csum_t                best_p64;
    csum_t                best_p128;
    logic [SUM_W-1:0]     best_r128;
    logic [INDEX_W-1:0]   predicted_end;
    logic [INDEX_W-1:0]   post_index;
    csum_t                p128_b;
    logic [PLATEAU_W-1:0] plateau_length;
    logic [HOLD_W-1:0]    below_count;
    logic                 tracking;
    logic [SUM_W-1:0]     track_r128;
  } stream_context_t;

  // What every slot carries down the pipeline
  typedef struct packed {
    logic                live;
    logic [STREAM_W-1:0] stream;
    logic                kept;
    logic                flushed;
    logic                restarted;
    stream_state_e       state;
    logic [EPOCH_W-1:0]  epoch;
    logic [INDEX_W-1:0]  index;
    logic [FILL_W-1:0]   fill;
  } slot_token_t;

  // Leading one of R128 as a shift of the pseudo-path copy
  function automatic logic signed [5:0] rms_exponent_of(logic [SUM_W-1:0] power);
    int lead;
    int exponent;
    lead = -1;
    for (int i = 0; i < SUM_W; i++) begin
      if (power[i]) begin
        lead = i;
      end
    end
    if (lead < 0) begin
      return -6'sd12;
    end
    exponent = (lead - 33) >>> 1;
    if (exponent < -12) begin
      return -6'sd12;
    end
    if (exponent > 2) begin
      return 6'sd2;
    end
    return 6'(exponent);
  endfunction

  // Cycle counter and slot
  logic [SLOT_W-1:0] slot_stream;
  logic              slot_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_all_cycle <= '0;
    end else begin
      sched_all_cycle <= sched_all_cycle + 1'b1;
    end
  end

  assign slot_stream          = sched_all_cycle[SLOT_W-1:0];
  assign slot_live            = (32'(slot_stream) < NUM_STREAMS);
  assign sched_ingress_pop    = slot_live;
  assign sched_ingress_stream = STREAM_W'(slot_stream);

  // Per-stream state kept in flops
  stream_state_e                     state_q            [NUM_SLOTS];
  logic          [      EPOCH_W-1:0] epoch_q            [NUM_SLOTS];
  logic          [      INDEX_W-1:0] index_q            [NUM_SLOTS];
  logic          [       FILL_W-1:0] fill_q             [NUM_SLOTS];
  cp_sel_e                           cp_sel_q           [NUM_SLOTS];
  logic          [    NUM_SLOTS-1:0] restart_pending_q;
  logic          [    NUM_SLOTS-1:0] decision_pending_q;
  logic          [    NUM_SLOTS-1:0] decision_found_q;
  logic          [      EPOCH_W-1:0] decision_epoch_q   [NUM_SLOTS];
  logic          [    NUM_SLOTS-1:0] done_pending_q;
  logic          [      EPOCH_W-1:0] done_epoch_q       [NUM_SLOTS];
  logic          [SEARCH_FROM_W-1:0] done_from_q        [NUM_SLOTS];
  logic          [        THR_W-1:0] thr64_q            [NUM_SLOTS];
  frame_tag_t                        track_frame_q      [NUM_SLOTS];
  frame_tag_t                        decision_frame_q   [NUM_SLOTS];
  frame_tag_t                        done_frame_q       [NUM_SLOTS];

  // Stage 1: slot context and posted restart
  logic                              live_s1;
  logic          [     STREAM_W-1:0] stream_s1;
  logic                              enable_s1;
  logic                              restart_s1;
  stream_state_e                     state_s1;
  slot_token_t                       token_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s1   <= 1'b0;
      stream_s1 <= '0;
    end else begin
      live_s1   <= slot_live;
      stream_s1 <= STREAM_W'(slot_stream);
    end
  end

  assign enable_s1 = regs_all_enable[stream_s1];
  assign state_s1 = state_q[stream_s1];
  assign restart_s1 = live_s1 && (restart_pending_q[stream_s1] ||
      (enable_s1 ? (state_s1 == ST_IDLE) : (state_s1 != ST_IDLE)));

  always_comb begin
    token_s1.live      = live_s1;
    token_s1.stream    = stream_s1;
    token_s1.restarted = restart_s1;
    token_s1.state     = state_s1;
    token_s1.epoch     = epoch_q[stream_s1];
    token_s1.index     = index_q[stream_s1];
    token_s1.fill      = fill_q[stream_s1];
    if (restart_s1) begin
      token_s1.state = enable_s1 ? ST_SEARCH : ST_IDLE;
      token_s1.epoch = epoch_q[stream_s1] + 1'b1;
      token_s1.fill  = '0;
    end
    token_s1.kept    = live_s1 && ingress_sched_valid && (token_s1.state != ST_IDLE);
    token_s1.flushed = live_s1 && ingress_sched_valid && (token_s1.state == ST_IDLE);
  end

  // Token pipeline
  slot_token_t token_s[STAGE_UPDATE+1];

  assign token_s[0] = '0;
  assign token_s[1] = token_s1;

  for (genvar k = 2; k <= STAGE_UPDATE; k++) begin : g_token
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        token_s[k] <= '0;
      end else begin
        token_s[k] <= token_s[k-1];
      end
    end
  end

  // Sample, working prefix and tap masks
  in_sample_t             sample_s2;
  in_sample_t             sample_s3;
  in_sample_t             sample_s4;
  in_sample_t             sample_s5;
  cp_sel_e                cp_sel_s2;
  logic       [THR_W-1:0] thr64_s2;
  logic       [THR_W-1:0] thr64_s3;
  logic       [THR_W-1:0] thr64_s4;
  logic       [THR_W-1:0] thr64_s5;

  always_ff @(posedge clk) begin
    if (token_s1.kept) begin
      sample_s2 <= ingress_sched_sample;
      cp_sel_s2 <= cp_sel_q[stream_s1];
      thr64_s2  <= thr64_q[stream_s1];
    end
    sample_s3 <= sample_s2;
    sample_s4 <= sample_s3;
    sample_s5 <= sample_s4;
    thr64_s3  <= thr64_s2;
    thr64_s4  <= thr64_s3;
    thr64_s5  <= thr64_s4;
  end

  typedef struct packed {
    logic clear;
    logic gate;
    logic lag64;
    logic lag128;
    logic leave128;
    logic leave192;
    logic leave256;
  } tap_mask_t;

  logic      [           6:0] cp_s2;
  logic      [HIST_COL_W-1:0] column_b_s2;
  tap_mask_t                  mask_s2;
  logic      [HIST_COL_W-1:0] column_b_s3;
  tap_mask_t                  mask_s3;
  tap_mask_t                  mask_s4;
  tap_mask_t                  mask_s5;

  // A tap older than the last search entry reads as zero. The fill count is
  // the number of samples since that entry, saturating above any tap distance.
  assign cp_s2       = cp_length(cp_sel_s2);
  assign column_b_s2 = token_s[2].index[HIST_COL_W-1:0] - HIST_COL_W'(cp_s2);

  always_comb begin
    mask_s2.clear    = (token_s[2].fill == '0);
    mask_s2.gate     = (token_s[2].fill >= FILL_W'(255) + FILL_W'(cp_s2));
    mask_s2.lag64    = (token_s[2].fill >= FILL_W'(64));
    mask_s2.lag128   = (token_s[2].fill >= FILL_W'(128));
    mask_s2.leave128 = (token_s[2].fill >= FILL_W'(128) + FILL_W'(cp_s2));
    mask_s2.leave192 = (token_s[2].fill >= FILL_W'(192) + FILL_W'(cp_s2));
    mask_s2.leave256 = (token_s[2].fill >= FILL_W'(256) + FILL_W'(cp_s2));
  end

  always_ff @(posedge clk) begin
    column_b_s3 <= column_b_s2;
    mask_s3     <= mask_s2;
    mask_s4     <= mask_s3;
    mask_s5     <= mask_s4;
  end

  // History reads
  assign sched_hist_read_a.valid  = token_s[STAGE_READ_A].kept;
  assign sched_hist_read_a.stream = token_s[STAGE_READ_A].stream;
  assign sched_hist_read_a.column = token_s[STAGE_READ_A].index[HIST_COL_W-1:0];
  assign sched_hist_read_b.valid  = token_s[STAGE_READ_B].kept;
  assign sched_hist_read_b.stream = token_s[STAGE_READ_B].stream;
  assign sched_hist_read_b.column = column_b_s3;

  // Column A held for the taps and the write-back, oldest entry dropped
  hist_entry_t [HIST_DEPTH-2:0] column_a_s5;

  always_ff @(posedge clk) begin
    if (token_s[STAGE_COLUMN_A].kept) begin
      column_a_s5 <= hist_sched_column_a[HIST_DEPTH-2:0];
    end
  end

  // Taps and shifted column
  hist_entry_t new_entry_s5;
  hist_column_t write_column_s6;
  logic [TIME_W-1:0] write_time_s6;

  function automatic cplx16_t tap(logic keep, cplx16_t value);
    return keep ? value : '0;
  endfunction

  assign new_entry_s5.sample  = sample_s5.sample;
  assign new_entry_s5.time_lo = sample_s5.time_stamp[TIME_LO_W-1:0];
  assign new_entry_s5.arrival = sample_s5.arrival;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_corr_valid <= 1'b0;
    end else begin
      sched_corr_valid <= token_s[STAGE_COLUMN_B].kept;
    end
  end

  always_ff @(posedge clk) begin
    if (token_s[STAGE_COLUMN_B].kept) begin
      sched_corr_in.stream       <= token_s[STAGE_COLUMN_B].stream;
      sched_corr_in.index        <= token_s[STAGE_COLUMN_B].index;
      sched_corr_in.state        <= token_s[STAGE_COLUMN_B].state;
      sched_corr_in.clear        <= mask_s5.clear;
      sched_corr_in.gate         <= mask_s5.gate;
      sched_corr_in.thr64        <= thr64_s5;
      sched_corr_in.tap_now      <= sample_s5.sample;
      sched_corr_in.tap_lag64    <= tap(mask_s5.lag64, column_a_s5[0].sample);
      sched_corr_in.tap_lag128   <= tap(mask_s5.lag128, column_a_s5[1].sample);
      sched_corr_in.tap_leave128 <= tap(mask_s5.leave128, hist_sched_column_b[2].sample);
      sched_corr_in.tap_leave192 <= tap(mask_s5.leave192, hist_sched_column_b[3].sample);
      sched_corr_in.tap_leave256 <= tap(mask_s5.leave256, hist_sched_column_b[4].sample);
      write_column_s6            <= {column_a_s5, new_entry_s5};
      write_time_s6              <= sample_s5.time_stamp;
    end
  end

  // History write-back and written event
  assign sched_hist_write.valid   = token_s[STAGE_WRITE].kept;
  assign sched_hist_write.stream  = token_s[STAGE_WRITE].stream;
  assign sched_hist_write.column  = token_s[STAGE_WRITE].index[HIST_COL_W-1:0];
  assign sched_hist_write_column  = write_column_s6;
  assign sched_hist_write_time    = write_time_s6;
  assign sched_all_written.valid  = token_s[STAGE_WRITE].kept;
  assign sched_all_written.stream = token_s[STAGE_WRITE].stream;
  assign sched_all_written.index  = token_s[STAGE_WRITE].index;

  // Tokens of the last two stages, where not every field is needed
  /* verilator lint_off UNUSEDSIGNAL */
  slot_token_t token_result;
  slot_token_t token_update;
  /* verilator lint_on UNUSEDSIGNAL */

  assign token_result = token_s[STAGE_CORR_OUT];
  assign token_update = token_s[STAGE_UPDATE];

  // Context store
  stream_context_t context_read;
  stream_context_t context_write;
  logic            context_write_enable;

  fmg_ram_1r1w #(
      .WIDTH($bits(stream_context_t)),
      .DEPTH(NUM_SLOTS)
  ) u_context_ram (
      .clk          (clk),
      .read_enable  (token_s[STAGE_CONTEXT_READ].live),
      .read_address (token_s[STAGE_CONTEXT_READ].stream),
      .read_data    (context_read),
      .write_enable (context_write_enable),
      .write_address(token_update.stream),
      .write_data   (context_write)
  );

  // Stage 22: compares against the context and the correlator result
  logic            [              6:0] cp_c;
  logic            [      INDEX_W-1:0] post_distance_c;
  logic            [    PLATEAU_W-1:0] plateau_limit_c;
  logic            [       FILL_W-1:0] fill_step_c;
  logic                                decision_seen_c;
  logic                                done_seen_c;
  logic            [SEARCH_FROM_W-1:0] done_gap_c;
  logic                                done_due_c;
  logic                                done_stale_c;
  logic                                done_take_c;
  logic signed     [              5:0] rms_exponent_s23;
  stream_context_t                     context_s23;
  logic            [      INDEX_W-1:0] best_index_s23;
  csum_t                               best_p64_s23;
  csum_t                               best_p128_s23;
  logic            [        SUM_W-1:0] best_r128_s23;
  csum_t                               p128_s23;
  logic                                above_s23;
  logic                                loud_s23;
  logic                                at_predicted_end_s23;
  logic                                post_due_s23;
  logic                                plateau_over_s23;
  logic            [      INDEX_W-1:0] predicted_end_s23;
  logic            [      INDEX_W-1:0] index_next_s23;
  logic            [       FILL_W-1:0] fill_next_s23;
  logic                                decision_seen_s23;
  logic                                decision_current_s23;
  logic                                decision_found_s23;
  frame_tag_t                          decision_frame_s23;
  logic                                done_current_s23;

  assign cp_c = cp_length(context_read.cfg.cp_sel);
  assign post_distance_c = token_result.index - context_read.post_index;
  assign plateau_limit_c = PLATEAU_W'(256) + PLATEAU_W'({cp_c, 1'b0});
  assign fill_step_c = (token_result.fill == FILL_MAX) ? FILL_MAX : token_result.fill + 1'b1;
  assign decision_seen_c = token_result.live && decision_pending_q[token_result.stream];
  assign done_seen_c = token_result.live && done_pending_q[token_result.stream];

  // A window-done event waits until the stream reaches its search sample. The
  // event comes at most SEARCH_GUARD + 64 samples early, so a gap outside 1 to
  // 255 belongs to a late event, which is taken at once however late it is.
  assign done_gap_c = done_from_q[token_result.stream] - token_result.index[SEARCH_FROM_W-1:0] -
      SEARCH_FROM_W'(token_result.kept);
  assign done_due_c = (done_gap_c[SEARCH_FROM_W-1:SEARCH_AHEAD_W] != '0) || (done_gap_c == '0);

  // The event of a replaced frame is dropped at once, so its search sample
  // never ends the new frame
  assign done_stale_c = (done_epoch_q[token_result.stream] != token_result.epoch) ||
      (done_frame_q[token_result.stream] != track_frame_q[token_result.stream]);
  assign done_take_c = done_seen_c && (done_due_c || done_stale_c);

  always_ff @(posedge clk) begin
    context_s23 <= context_read;
    best_index_s23 <= corr_sched_out.best_index;
    best_p64_s23 <= corr_sched_out.best_p64;
    best_p128_s23 <= corr_sched_out.best_p128;
    best_r128_s23 <= corr_sched_out.best_r128;
    p128_s23 <= corr_sched_out.p128;
    rms_exponent_s23 <= rms_exponent_of(context_read.best_r128);
    above_s23 <= token_result.kept && corr_sched_valid && corr_sched_out.above64;
    loud_s23 <= ({corr_sched_out.r128, TRACK_POWER_SHIFT'(0)} >=
                 {TRACK_POWER_SHIFT'(0), context_read.track_r128});
    at_predicted_end_s23 <= (token_result.index == context_read.predicted_end);
    post_due_s23 <= !post_distance_c[INDEX_W-1];
    plateau_over_s23 <= (context_read.plateau_length >= plateau_limit_c);
    predicted_end_s23 <= corr_sched_out.best_index + INDEX_W'(256) + INDEX_W'(cp_c);
    index_next_s23 <= token_result.index + INDEX_W'(token_result.kept);
    fill_next_s23 <= token_result.kept ? fill_step_c : token_result.fill;
    decision_seen_s23 <= decision_seen_c;
    decision_current_s23 <= (decision_epoch_q[token_result.stream] == token_result.epoch);
    decision_found_s23 <= decision_found_q[token_result.stream];
    decision_frame_s23 <= decision_frame_q[token_result.stream];
    done_current_s23 <= done_take_c && !done_stale_c;
  end

  // Stage 23: state machine and write-back
  stream_state_e                state_next;
  stream_context_t              context_base;
  stream_context_t              context_fresh;
  stream_cfg_t                  cfg_snapshot;
  logic                         enter_search;
  logic                         resume_search;
  logic                         fresh_context;
  logic                         post_job;
  logic                         take_frame;
  logic                         count_false;
  logic                         count_stale;
  logic            [FILL_W-1:0] fill_next;

  assign cfg_snapshot = regs_all_cfg[token_update.stream];

  always_comb begin
    context_fresh = '0;
    context_fresh.cfg = cfg_snapshot;
    context_fresh.corr_from = token_update.index;
    context_base = token_update.restarted ? context_fresh : context_s23;

    state_next = token_update.state;
    context_write = context_base;
    enter_search = 1'b0;
    resume_search = 1'b0;
    post_job = 1'b0;
    take_frame = 1'b0;
    count_false = 1'b0;
    count_stale = decision_seen_s23 && !(token_update.state == ST_JOB && decision_current_s23);

    // The tracked frame ends while a new detection runs
    if (done_current_s23) begin
      context_write.tracking = 1'b0;
    end

    unique case (token_update.state)
      ST_SEARCH, ST_TRACK: begin
        // A tracking stream keeps searching on its running sums, so that a
        // real preamble can replace a false frame. A plateau start wins over
        // the end of the tracked frame.
        if (above_s23 && (token_update.state == ST_SEARCH || loud_s23)) begin
          state_next                   = ST_PLATEAU;
          context_write.plateau_length = PLATEAU_W'(1);
          context_write.below_count    = '0;
        end else if (token_update.state == ST_TRACK && done_current_s23) begin
          enter_search = 1'b1;
        end
      end
      ST_PLATEAU: begin
        // A faded preamble can dip under THR64 for a few samples while the
        // lag-64 metric is still rising, so only a run of PLATEAU_HOLD
        // samples below it ends the plateau.
        if (token_update.kept) begin
          if (!above_s23 && context_base.below_count == HOLD_W'(PLATEAU_HOLD - 1)) begin
            state_next = ST_WAIT_B;
            context_write.best_index = best_index_s23;
            context_write.best_p64 = best_p64_s23;
            context_write.best_p128 = best_p128_s23;
            context_write.best_r128 = best_r128_s23;
            context_write.predicted_end = predicted_end_s23;
            context_write.post_index    = predicted_end_s23 + INDEX_W'(16) +
                INDEX_W'(context_base.cfg.search_half);
          end else if (plateau_over_s23) begin
            enter_search = 1'b1;
            count_false  = 1'b1;
          end else begin
            context_write.plateau_length = context_base.plateau_length + 1'b1;
            context_write.below_count = above_s23 ? '0 : context_base.below_count + 1'b1;
          end
        end
      end
      ST_WAIT_B: begin
        if (token_update.kept) begin
          if (at_predicted_end_s23) begin
            context_write.p128_b = p128_s23;
          end
          if (post_due_s23) begin
            state_next = ST_JOB;
            post_job   = 1'b1;
          end
        end
      end
      ST_JOB: begin
        if (decision_seen_s23 && decision_current_s23) begin
          if (decision_found_s23) begin
            state_next = ST_TRACK;
            take_frame = 1'b1;
            context_write.tracking = 1'b1;
            context_write.track_r128 = context_base.best_r128;
          end else if (context_write.tracking) begin
            state_next = ST_TRACK;
          end else begin
            resume_search = 1'b1;
          end
        end
      end
      default: begin
      end
    endcase

    // After a false decision the sums run on, unless the prefix changes
    if (resume_search && cfg_snapshot.cp_sel != context_base.cfg.cp_sel) begin
      enter_search  = 1'b1;
      resume_search = 1'b0;
    end

    fresh_context = token_update.restarted || enter_search || resume_search;
    fill_next     = fill_next_s23;
    if (resume_search) begin
      state_next              = ST_SEARCH;
      context_write           = context_fresh;
      context_write.corr_from = context_base.corr_from;
    end
    if (enter_search) begin
      state_next              = ST_SEARCH;
      context_write           = context_fresh;
      context_write.corr_from = index_next_s23;
      fill_next               = '0;
    end
  end

  assign context_write_enable = token_update.live;

  // Per-stream flops, written only by the update stage
  logic [NUM_SLOTS-1:0] busy_stream;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_stream
    if (s < NUM_STREAMS) begin : g_live
      logic update_here;
      logic take_restart_here;
      logic take_events_here;
      logic decision_here;
      logic done_here;
      logic enable_rise;
      logic enable_prev;

      assign enable_rise = regs_all_enable[s] && !enable_prev;
      assign update_here = token_update.live && (token_update.stream == STREAM_W'(s));
      assign take_restart_here = restart_s1 && (stream_s1 == STREAM_W'(s));
      assign take_events_here = token_result.live && (token_result.stream == STREAM_W'(s));
      assign decision_here = ft_sched_decision_valid && (ft_sched_decision.stream == STREAM_W'(s));
      assign done_here = win_sched_done.valid && (win_sched_done.stream == STREAM_W'(s));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[s]            <= ST_IDLE;
          epoch_q[s]            <= '0;
          index_q[s]            <= '0;
          fill_q[s]             <= '0;
          cp_sel_q[s]           <= CP_QUARTER;
          thr64_q[s]            <= '0;
          enable_prev           <= 1'b0;
          restart_pending_q[s]  <= 1'b0;
          decision_pending_q[s] <= 1'b0;
          decision_found_q[s]   <= 1'b0;
          decision_epoch_q[s]   <= '0;
          done_pending_q[s]     <= 1'b0;
          done_epoch_q[s]       <= '0;
          done_from_q[s]        <= '0;
          track_frame_q[s]      <= '0;
          decision_frame_q[s]   <= '0;
          done_frame_q[s]       <= '0;
        end else begin
          enable_prev <= regs_all_enable[s];

          // An enable edge in the cycle that applies a restart is covered by it
          if (regs_sched_restart[s] || (enable_rise && !take_restart_here)) begin
            restart_pending_q[s] <= 1'b1;
          end else if (take_restart_here) begin
            restart_pending_q[s] <= 1'b0;
          end

          if (decision_here) begin
            decision_pending_q[s] <= 1'b1;
            decision_found_q[s]   <= ft_sched_decision.found;
            decision_epoch_q[s]   <= ft_sched_decision.epoch;
            decision_frame_q[s]   <= ft_sched_decision.frame_count[FRAME_TAG_W-1:0];
          end else if (take_events_here) begin
            decision_pending_q[s] <= 1'b0;
          end

          if (done_here) begin
            done_pending_q[s] <= 1'b1;
            done_epoch_q[s]   <= win_sched_done.epoch;
            done_frame_q[s]   <= win_sched_done.frame;
            done_from_q[s]    <= win_sched_done.search_from;
          end else if (take_events_here && done_take_c) begin
            done_pending_q[s] <= 1'b0;
          end

          if (update_here) begin
            state_q[s] <= state_next;
            epoch_q[s] <= token_update.epoch;
            index_q[s] <= index_next_s23;
            fill_q[s]  <= fill_next;
            if (take_frame) begin
              track_frame_q[s] <= decision_frame_s23;
            end
            if (fresh_context) begin
              cp_sel_q[s] <= cfg_snapshot.cp_sel;
              thr64_q[s]  <= cfg_snapshot.thr64;
            end
          end
        end
      end
    end else begin : g_absent
      assign state_q[s]            = ST_IDLE;
      assign epoch_q[s]            = '0;
      assign index_q[s]            = '0;
      assign fill_q[s]             = '0;
      assign cp_sel_q[s]           = CP_QUARTER;
      assign thr64_q[s]            = '0;
      assign restart_pending_q[s]  = 1'b0;
      assign decision_pending_q[s] = 1'b0;
      assign decision_found_q[s]   = 1'b0;
      assign decision_epoch_q[s]   = '0;
      assign done_pending_q[s]     = 1'b0;
      assign done_epoch_q[s]       = '0;
      assign done_from_q[s]        = '0;
      assign track_frame_q[s]      = '0;
      assign decision_frame_q[s]   = '0;
      assign done_frame_q[s]       = '0;
    end

    assign sched_all_epoch[s]  = epoch_q[s];
    assign sched_regs_state[s] = state_q[s];
    assign busy_stream[s]      = (state_q[s] == ST_JOB) || (state_q[s] == ST_TRACK);
  end

  // Job posting, counters and busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cfo_valid  <= 1'b0;
      sched_regs_busy  <= 1'b0;
      sched_regs_count <= '0;
    end else begin
      sched_cfo_valid                      <= token_update.live && post_job;
      sched_regs_busy                      <= |busy_stream;
      sched_regs_count                     <= '0;
      sched_regs_count[CNT_FLUSHED].valid  <= token_update.flushed;
      sched_regs_count[CNT_FLUSHED].stream <= token_update.stream;
      sched_regs_count[CNT_FALSE].valid    <= token_update.live && count_false;
      sched_regs_count[CNT_FALSE].stream   <= token_update.stream;
      sched_regs_count[CNT_STALE].valid    <= token_update.live && count_stale;
      sched_regs_count[CNT_STALE].stream   <= token_update.stream;
    end
  end

  always_ff @(posedge clk) begin
    if (token_update.live && post_job) begin
      sched_cfo_request.job.stream        <= token_update.stream;
      sched_cfo_request.job.epoch         <= token_update.epoch;
      sched_cfo_request.job.predicted_end <= context_base.predicted_end;
      sched_cfo_request.job.valid_from    <= context_base.corr_from;
      sched_cfo_request.job.cfo           <= '0;
      sched_cfo_request.job.rms_exponent  <= rms_exponent_s23;
      sched_cfo_request.job.cfg           <= context_base.cfg;
      sched_cfo_request.p64_a             <= context_base.best_p64;
      sched_cfo_request.p128_a            <= context_base.best_p128;
      sched_cfo_request.p128_b            <= context_base.p128_b;
    end
  end

endmodule
