// Unit testbench of fmg_stream_sched
`timescale 1ns / 1ps

module tb_fmg_stream_sched
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned SEED = 1,
    parameter int unsigned RUN_CYCLES = 400000
);

  import "DPI-C" function void exit(input int status);

  string test_name = $sformatf("stream_sched_n%0d", NUM_STREAMS);

  localparam int unsigned WATCHDOG_CYCLES = RUN_CYCLES + 2000;
  localparam int unsigned RING = 64;
  localparam int unsigned RESTART_PERIOD = (NUM_STREAMS > 2) ? 5000 : 60000;

  // Slot timing at the ports, in cycles after the slot's pop
  localparam int unsigned READ_A_AT = 2;
  localparam int unsigned READ_B_AT = 3;
  localparam int unsigned CORR_AT = 6;
  localparam int unsigned WRITE_AT = 6;
  localparam int unsigned EVENT_LAST_AT = 21;
  localparam int unsigned CFG_AT = 23;
  localparam int unsigned RESULT_AT = 24;

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  stream_cfg_t                                regs_all_cfg            [NUM_SLOTS];
  logic          [NUM_SLOTS-1:0]              regs_all_enable;
  logic          [NUM_SLOTS-1:0]              regs_sched_restart;
  logic          [  CYCLE_W-1:0]              sched_all_cycle;
  logic          [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch;
  write_event_t                               sched_all_written;
  logic                                       sched_ingress_pop;
  logic          [ STREAM_W-1:0]              sched_ingress_stream;
  logic                                       ingress_sched_valid;
  in_sample_t                                 ingress_sched_sample;
  hist_addr_t                                 sched_hist_read_a;
  hist_addr_t                                 sched_hist_read_b;
  hist_addr_t                                 sched_hist_write;
  hist_column_t                               sched_hist_write_column;
  logic          [   TIME_W-1:0]              sched_hist_write_time;
  hist_column_t                               hist_sched_column_a;
  hist_column_t                               hist_sched_column_b;
  logic                                       sched_corr_valid;
  corr_in_t                                   sched_corr_in;
  logic                                       corr_sched_valid;
  corr_out_t                                  corr_sched_out;
  logic                                       sched_cfo_valid;
  cfo_request_t                               sched_cfo_request;
  logic                                       ft_sched_decision_valid;
  decision_t                                  ft_sched_decision;
  window_done_t                               win_sched_done;
  stream_state_e                              sched_regs_state        [NUM_SLOTS];
  logic                                       sched_regs_busy;
  count_bus_t                                 sched_regs_count;

  fmg_stream_sched #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_all_cfg           (regs_all_cfg),
      .regs_all_enable        (regs_all_enable),
      .regs_sched_restart     (regs_sched_restart),
      .sched_all_cycle        (sched_all_cycle),
      .sched_all_epoch        (sched_all_epoch),
      .sched_all_written      (sched_all_written),
      .sched_ingress_pop      (sched_ingress_pop),
      .sched_ingress_stream   (sched_ingress_stream),
      .ingress_sched_valid    (ingress_sched_valid),
      .ingress_sched_sample   (ingress_sched_sample),
      .sched_hist_read_a      (sched_hist_read_a),
      .sched_hist_read_b      (sched_hist_read_b),
      .sched_hist_write       (sched_hist_write),
      .sched_hist_write_column(sched_hist_write_column),
      .sched_hist_write_time  (sched_hist_write_time),
      .hist_sched_column_a    (hist_sched_column_a),
      .hist_sched_column_b    (hist_sched_column_b),
      .sched_corr_valid       (sched_corr_valid),
      .sched_corr_in          (sched_corr_in),
      .corr_sched_valid       (corr_sched_valid),
      .corr_sched_out         (corr_sched_out),
      .sched_cfo_valid        (sched_cfo_valid),
      .sched_cfo_request      (sched_cfo_request),
      .ft_sched_decision_valid(ft_sched_decision_valid),
      .ft_sched_decision      (ft_sched_decision),
      .win_sched_done         (win_sched_done),
      .sched_regs_state       (sched_regs_state),
      .sched_regs_busy        (sched_regs_busy),
      .sched_regs_count       (sched_regs_count)
  );

  always #5 clk = !clk;

  // What the ports carried in each cycle
  typedef struct {
    logic               pop;
    logic [4:0]         pop_stream;
    logic               sample_valid;
    in_sample_t sample;
    hist_addr_t         read_a;
    hist_addr_t         read_b;
    hist_addr_t         write;
    hist_column_t       write_column;
    logic [63:0]        write_time;
    write_event_t       written;
    logic               corr_valid;
    corr_in_t           corr_in;
    logic               result_valid;
    corr_out_t          result;
    logic               job_valid;
    cfo_request_t       job;
    count_bus_t         count;
    logic [31:0]        enable;
    logic [31:0]        restart;
    logic               decision_valid;
    decision_t          decision;
    window_done_t       done;
  } port_record_t;

  port_record_t        rec             [     RING];
  stream_cfg_t         cfg_record      [     RING] [NUM_SLOTS];

  // Stand-ins for the ingress, history, correlator, fine timing and window reader
  hist_column_t        history_memory  [NUM_SLOTS] [HIST_COLS];
  hist_column_t        column_a_due    [     RING];
  hist_column_t        column_b_due    [     RING];
  logic                sample_due_valid[     RING];
  in_sample_t          sample_due      [     RING];
  logic                result_due_valid[     RING];
  corr_out_t           result_due      [     RING];
  longint              standin_best    [NUM_SLOTS];
  int                  standin_metric  [NUM_SLOTS];
  logic         [63:0] time_next       [NUM_SLOTS];
  int unsigned         sample_percent  [NUM_SLOTS];
  int unsigned         plateau_period  [NUM_SLOTS];
  int unsigned         plateau_offset  [NUM_SLOTS];
  int unsigned         plateau_length  [NUM_SLOTS];

  typedef struct {
    logic               active;
    longint             due;
    logic [EPOCH_W-1:0] epoch;
    logic               found;
    logic               then_real;
    logic [EPOCH_W-1:0] real_epoch;
    frame_tag_t         frame;
  } event_plan_t;

  event_plan_t          decision_plan       [NUM_SLOTS];
  event_plan_t          done_plan           [NUM_SLOTS];
  event_plan_t          replaced_done_plan  [NUM_SLOTS];
  logic          [15:0] frames_found        [NUM_SLOTS];
  longint               enable_changed      [NUM_SLOTS];
  longint               enable_back         [NUM_SLOTS];

  // Stream model
  stream_state_e        m_state             [NUM_SLOTS];
  logic          [ 3:0] m_epoch             [NUM_SLOTS];
  longint               m_index             [NUM_SLOTS];
  longint               m_corr_from         [NUM_SLOTS];
  stream_cfg_t          m_cfg               [NUM_SLOTS];
  int                   m_plateau           [NUM_SLOTS];
  int                   m_below             [NUM_SLOTS];
  longint               m_best_index        [NUM_SLOTS];
  csum_t                m_best_p64          [NUM_SLOTS];
  csum_t                m_best_p128         [NUM_SLOTS];
  logic          [39:0] m_best_r128         [NUM_SLOTS];
  longint               m_predicted_end     [NUM_SLOTS];
  csum_t                m_p128_b            [NUM_SLOTS];
  hist_entry_t          m_samples           [NUM_SLOTS] [longint];
  logic                 m_from_track        [NUM_SLOTS];
  logic                 m_restarted         [NUM_SLOTS];
  logic                 m_tracking          [NUM_SLOTS];
  logic          [39:0] m_track_r128        [NUM_SLOTS];
  frame_tag_t           m_track_frame       [NUM_SLOTS];
  logic                 m_done_pending      [NUM_SLOTS];
  logic          [ 3:0] m_done_epoch        [NUM_SLOTS];
  logic          [15:0] m_done_from         [NUM_SLOTS];
  frame_tag_t           m_done_frame        [NUM_SLOTS];

  longint               cycle;
  longint               release_cycle;
  int unsigned          reset_left;
  int unsigned          resets;
  longint               checks;
  int unsigned          restart_stream;
  int unsigned          stat_jobs;
  int unsigned          stat_found;
  int unsigned          stat_not_found;
  int unsigned          stat_done;
  int unsigned          stat_false;
  int unsigned          stat_stale;
  int unsigned          stat_flushed;
  int unsigned          stat_restarts;
  int unsigned          stat_disables;
  int unsigned          stat_captures;
  int unsigned          stat_cfg_changes;
  int unsigned          stat_masked;
  int unsigned          stat_track_plateaus;
  int unsigned          stat_replaced;
  int unsigned          stat_recovered;
  int unsigned          stat_quiet;
  int unsigned          stat_back_to_track;
  int unsigned          stat_replaced_done;
  int unsigned          stat_done_exact;
  int unsigned          stat_done_late;
  int unsigned          stat_done_waits;

  function automatic port_record_t empty_record();
    port_record_t r;
    r.pop            = 1'b0;
    r.pop_stream     = '0;
    r.sample_valid   = 1'b0;
    r.sample         = '0;
    r.read_a         = '0;
    r.read_b         = '0;
    r.write          = '0;
    r.write_column   = '0;
    r.write_time     = '0;
    r.written        = '0;
    r.corr_valid     = 1'b0;
    r.corr_in        = '0;
    r.result_valid   = 1'b0;
    r.result         = '0;
    r.job_valid      = 1'b0;
    r.job            = '0;
    r.count          = '0;
    r.enable         = '0;
    r.restart        = '0;
    r.decision_valid = 1'b0;
    r.decision       = '0;
    r.done           = '0;
    return r;
  endfunction

  // Streams whose frames outlast the next plateau and get restarted inside
  // them, so that a frame must be found while another is tracked
  function automatic logic is_burst(int unsigned stream);
    return NUM_STREAMS > 4 && (stream == 4 || stream == 6 || (stream >= 8 && stream % 8 == 0));
  endfunction

  // Search samples ahead of the stream by up to the largest lead, at its next
  // sample, just behind it and far behind it
  function automatic logic [15:0] random_search_from(int unsigned s);
    int unsigned pick = $urandom_range(0, 6);
    unique case (pick)
      0: return 16'(m_index[s] - $urandom_range(0, 80));
      1: return 16'(m_index[s] - $urandom_range(300, 30000));
      2: return 16'(m_index[s] + $urandom_range(0, 3));
      default: return 16'(m_index[s] + $urandom_range(4, 120));
    endcase
  endfunction

  function automatic void fail(string reason);
    $display("FAIL: %s %s", test_name, reason);
    exit(1);
  endfunction

  function automatic void check(logic ok, string what);
    checks++;
    if (ok !== 1'b1) begin
      fail($sformatf("cycle %0d: %s", cycle, what));
    end
  endfunction

  function automatic logic [63:0] mix(int unsigned stream, longint index, int unsigned salt);
    logic [63:0] x;
    x = 64'(index) * 64'h9e37_79b9_7f4a_7c15 + 64'(stream) * 64'hc2b2_ae3d_27d4_eb4f +
        64'(salt) * 64'h1656_67b1_9e37_79f9;
    x = x ^ (x >> 31);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    return x ^ (x >> 27);
  endfunction

  function automatic csum_t sum_of(int unsigned stream, longint index, int unsigned salt);
    logic [63:0] x;
    x = mix(stream, index, salt);
    return '{im: $signed(x[63:24]), re: $signed(x[39:0])};
  endfunction

  function automatic logic [39:0] power_of(int unsigned stream, longint index);
    logic [63:0] x;
    int          lead;
    x    = mix(stream, index, 20);
    lead = int'(x[5:0] % 41) - 1;
    if (lead < 0) begin
      return '0;
    end
    return (40'(1) << lead) | (40'(x[63:24]) & ((40'(1) << lead) - 1));
  endfunction

  // Correlator stand-in: scripted plateau, best position tracked as specified
  function automatic logic raw_above(int unsigned stream, longint index);
    return ((index + plateau_offset[stream]) % plateau_period[stream]) < plateau_length[stream];
  endfunction

  function automatic int metric_of(int unsigned stream, longint index);
    return int'(mix(stream, index, 9) % 1000);
  endfunction

  function automatic corr_out_t standin_result(corr_in_t x);
    corr_out_t   out;
    int unsigned s;
    logic        above;
    s = x.stream;
    if (x.clear) begin
      standin_best[s]   = 0;
      standin_metric[s] = -1;
    end
    above = x.gate && raw_above(s, x.index);
    if (x.state inside {ST_SEARCH, ST_TRACK} && above) begin
      standin_best[s]   = x.index;
      standin_metric[s] = metric_of(s, x.index);
    end else if (x.state == ST_PLATEAU && metric_of(s, x.index) > standin_metric[s]) begin
      standin_best[s]   = x.index;
      standin_metric[s] = metric_of(s, x.index);
    end
    out.stream     = x.stream;
    out.above64    = above;
    out.best_index = INDEX_W'(standin_best[s]);
    out.best_p64   = sum_of(s, standin_best[s], 11);
    out.best_p128  = sum_of(s, standin_best[s], 12);
    out.best_r128  = power_of(s, standin_best[s]);
    out.p128       = sum_of(s, x.index, 13);
    out.r128       = power_of(s, x.index);
    return out;
  endfunction

  function automatic stream_cfg_t random_cfg();
    stream_cfg_t cfg;
    cfg = stream_cfg_t'({$urandom(), $urandom(), $urandom()});
    cfg.search_half = SEARCH_HALF_W'($urandom_range(0, 40));
    return cfg;
  endfunction

  function automatic logic signed [5:0] rms_exponent_model(logic [39:0] power);
    int lead;
    int exponent;
    if (power == 0) begin
      return -6'sd12;
    end
    lead = $clog2(power + 40'(1)) - 1;
    exponent = int'($floor((real'(lead) - 33.0) / 2.0));
    if (exponent < -12) exponent = -12;
    if (exponent > 2) exponent = 2;
    return 6'(exponent);
  endfunction

  // Model of one stream's slot, checked against what the ports carried
  function automatic void enter_search(int unsigned s, longint from, longint slot_cycle);
    m_state[s]         = ST_SEARCH;
    m_from_track[s]    = 1'b0;
    m_tracking[s]      = 1'b0;
    m_track_r128[s]    = '0;
    m_corr_from[s]     = from;
    m_cfg[s]           = cfg_record[(slot_cycle+CFG_AT)%RING][s];
    m_plateau[s]       = 0;
    m_best_index[s]    = 0;
    m_best_p64[s]      = '0;
    m_best_p128[s]     = '0;
    m_best_r128[s]     = '0;
    m_predicted_end[s] = 0;
    m_p128_b[s]        = '0;
  endfunction

  function automatic cplx16_t tap_model(int unsigned s, longint index);
    if (index < m_corr_from[s]) begin
      return '0;
    end
    return m_samples[s][index].sample;
  endfunction

  function automatic void process_slot(longint c0);
    int unsigned          s;
    port_record_t         at_pop;
    port_record_t         at_read_a;
    port_record_t         at_read_b;
    port_record_t         at_corr;
    port_record_t         at_result;
    port_record_t         at_end;
    logic                 restart;
    logic                 enable_now;
    logic                 kept;
    logic                 flushed;
    logic                 above;
    longint               n;
    int unsigned          cp;
    stream_state_e        state_before;
    logic                 decision_seen;
    decision_t            decision;
    logic                 done_seen;
    window_done_t         done;
    logic                 done_take;
    logic          [15:0] done_gap;
    logic                 post;
    logic                 count_false;
    logic                 count_stale;
    logic                 enter;
    logic                 resume;
    cfo_request_t         job;
    hist_entry_t          entry;

    s         = (c0 - release_cycle) % NUM_SLOTS;
    at_pop    = rec[c0%RING];
    at_read_a = rec[(c0+READ_A_AT)%RING];
    at_read_b = rec[(c0+READ_B_AT)%RING];
    at_corr   = rec[(c0+CORR_AT)%RING];
    at_result = rec[(c0+CORR_AT+CORR_LATENCY)%RING];
    at_end    = rec[(c0+RESULT_AT)%RING];

    if (s >= NUM_STREAMS) begin
      check(!at_pop.pop, $sformatf("pop in the idle slot %0d", s));
      check(
          !at_read_a.read_a.valid && !at_read_b.read_b.valid && !at_corr.write.valid &&
            !at_corr.corr_valid,
          "access in an idle slot");
      return;
    end
    check(at_pop.pop && at_pop.pop_stream == 5'(s), $sformatf("slot %0d not popped", s));

    // Restart or enable change posted before the slot
    restart = 1'b0;
    for (longint t = c0 - NUM_SLOTS + 1; t <= c0; t++) begin
      if (t >= release_cycle && rec[t%RING].restart[s]) begin
        restart = 1'b1;
      end
    end
    enable_now = rec[(c0+1)%RING].enable[s];
    if (enable_now != (m_state[s] != ST_IDLE)) begin
      restart = 1'b1;
    end
    if (restart) begin
      stat_restarts++;
      m_restarted[s] = (m_state[s] == ST_TRACK);
      m_tracking[s] = 1'b0;
      m_epoch[s] = m_epoch[s] + 1'b1;
      if (enable_now) begin
        enter_search(s, m_index[s], c0);
      end else begin
        m_state[s] = ST_IDLE;
        stat_disables++;
      end
    end
    state_before = m_state[s];

    // Sample
    kept         = rec[(c0+1)%RING].sample_valid && m_state[s] != ST_IDLE;
    flushed      = rec[(c0+1)%RING].sample_valid && m_state[s] == ST_IDLE;
    n            = m_index[s];
    cp           = cp_length(m_cfg[s].cp_sel);
    check(
        at_read_a.read_a.valid == kept && at_read_b.read_b.valid == kept &&
          at_corr.write.valid == kept && at_corr.written.valid == kept &&
          at_corr.corr_valid == kept,
        $sformatf("stream %0d accesses, kept %0d", s, kept));
    above = 1'b0;
    if (kept) begin
      entry.sample = rec[(c0+1)%RING].sample.sample;
      entry.time_lo = rec[(c0+1)%RING].sample.time_stamp[TIME_LO_W-1:0];
      entry.arrival = rec[(c0+1)%RING].sample.arrival;
      m_samples[s][n] = entry;

      check(at_read_a.read_a.stream == 5'(s) && at_read_a.read_a.column == 6'(n), "read A address");
      check(at_read_b.read_b.stream == 5'(s), "read B stream");
      if (n != m_corr_from[s]) begin
        check(at_read_b.read_b.column == 6'(n - cp), "read B column");
      end
      check(at_corr.write.stream == 5'(s) && at_corr.write.column == 6'(n), "write address");
      check(at_corr.written.stream == 5'(s) && at_corr.written.index == 32'(n), "written event");
      check(at_corr.write_time == rec[(c0+1)%RING].sample.time_stamp, "write time");
      for (int j = 0; j < HIST_DEPTH && n - 64 * j >= 0; j++) begin
        check(at_corr.write_column[j] == m_samples[s][n-64*j], $sformatf(
              "stream %0d write entry %0d is %h, expected r(%0d) = %h",
              s,
              j,
              at_corr.write_column[j],
              n - 64 * j,
              m_samples[s][n-64*j]
              ));
      end

      check(at_corr.corr_in.stream == 5'(s) && at_corr.corr_in.index == 32'(n),
            "correlator stream and index");
      check(at_corr.corr_in.state == m_state[s], $sformatf(
            "stream %0d correlator state %s, expected %s",
            s,
            at_corr.corr_in.state.name(),
            m_state[s].name()
            ));
      check(at_corr.corr_in.clear == (n == m_corr_from[s]), "clear");
      check(at_corr.corr_in.gate == (n - m_corr_from[s] >= 255 + cp), $sformatf(
            "stream %0d gate at n - corr_from = %0d", s, n - m_corr_from[s]));
      if (at_corr.corr_in.gate) begin
        check(at_corr.corr_in.thr64 == m_cfg[s].thr64, "thr64");
      end
      check(at_corr.corr_in.tap_now == entry.sample, "tap now");
      check(at_corr.corr_in.tap_lag64 == tap_model(s, n - 64), "tap lag 64");
      check(at_corr.corr_in.tap_lag128 == tap_model(s, n - 128), "tap lag 128");
      check(at_corr.corr_in.tap_leave128 == tap_model(s, n - 128 - cp), "tap leave 128");
      check(at_corr.corr_in.tap_leave192 == tap_model(s, n - 192 - cp), "tap leave 192");
      check(at_corr.corr_in.tap_leave256 == tap_model(s, n - 256 - cp), "tap leave 256");
      if (n - 256 - cp >= 0 && n - 256 - cp < m_corr_from[s]) begin
        stat_masked++;
      end

      check(at_result.result_valid && at_result.result.stream == 5'(s), "stand-in result");
      above = at_result.result.above64;
    end

    // Events posted up to the pickup
    decision_seen = 1'b0;
    done_seen     = 1'b0;
    for (longint t = c0 - NUM_SLOTS + EVENT_LAST_AT + 1; t <= c0 + EVENT_LAST_AT; t++) begin
      if (t >= release_cycle && rec[t%RING].decision_valid &&
          rec[t%RING].decision.stream == 5'(s)) begin
        decision_seen = 1'b1;
        decision      = rec[t%RING].decision;
      end
      if (t >= release_cycle && rec[t%RING].done.valid && rec[t%RING].done.stream == 5'(s)) begin
        done_seen = 1'b1;
        done      = rec[t%RING].done;
      end
    end

    // A window-done event is held until the stream reaches its search sample
    if (done_seen) begin
      m_done_pending[s] = 1'b1;
      m_done_epoch[s]   = done.epoch;
      m_done_frame[s]   = done.frame;
      m_done_from[s]    = done.search_from;
    end
    done_take = 1'b0;
    if (m_done_pending[s]) begin
      done_gap = m_done_from[s] - 16'(n) - 16'(kept);
      if (m_done_epoch[s] != m_epoch[s]) begin
        m_done_pending[s] = 1'b0;
      end else if (m_done_frame[s] != m_track_frame[s]) begin
        m_done_pending[s] = 1'b0;
        if (state_before == ST_TRACK) begin
          stat_replaced_done++;
        end
      end else if (done_gap == 0 || done_gap > 16'(SEARCH_GUARD + 64)) begin
        m_done_pending[s] = 1'b0;
        done_take = 1'b1;
        if (done_gap == 0) begin
          stat_done_exact++;
        end else begin
          stat_done_late++;
        end
      end else begin
        stat_done_waits++;
      end
    end

    // State machine
    post        = 1'b0;
    count_false = 1'b0;
    enter       = 1'b0;
    count_stale = decision_seen && !(state_before == ST_JOB && decision.epoch == m_epoch[s]);
    resume      = 1'b0;
    if (done_take) begin
      m_tracking[s] = 1'b0;
    end
    case (state_before)
      ST_SEARCH, ST_TRACK: begin
        if (kept && above && state_before == ST_TRACK &&
            {at_result.result.r128, 4'b0} < {4'b0, m_track_r128[s]}) begin
          stat_quiet++;
        end
        if (kept && above && (state_before == ST_SEARCH ||
            {at_result.result.r128, 4'b0} >= {4'b0, m_track_r128[s]})) begin
          m_state[s] = ST_PLATEAU;
          m_plateau[s] = 1;
          m_below[s] = 0;
          m_from_track[s] = (state_before == ST_TRACK);
          if (state_before == ST_TRACK) begin
            stat_track_plateaus++;
          end
        end else if (state_before == ST_TRACK && done_take) begin
          enter = 1'b1;
          stat_done++;
        end
      end
      ST_PLATEAU: begin
        if (kept && !above && m_below[s] == PLATEAU_HOLD - 1) begin
          m_state[s]         = ST_WAIT_B;
          m_best_index[s]    = at_result.result.best_index;
          m_best_p64[s]      = at_result.result.best_p64;
          m_best_p128[s]     = at_result.result.best_p128;
          m_best_r128[s]     = at_result.result.best_r128;
          m_predicted_end[s] = m_best_index[s] + 256 + cp;
        end else if (kept) begin
          if (m_plateau[s] + 1 > 256 + 2 * cp) begin
            count_false = 1'b1;
            enter       = 1'b1;
          end else begin
            m_plateau[s]++;
            m_below[s] = above ? 0 : m_below[s] + 1;
          end
        end
      end
      ST_WAIT_B: begin
        if (kept) begin
          if (n == m_predicted_end[s]) begin
            m_p128_b[s] = at_result.result.p128;
            stat_captures++;
          end
          if (n >= m_predicted_end[s] + m_cfg[s].search_half + 16) begin
            post       = 1'b1;
            m_state[s] = ST_JOB;
          end
        end
      end
      ST_JOB: begin
        if (decision_seen && !count_stale) begin
          if (decision.found) begin
            m_state[s] = ST_TRACK;
            m_tracking[s] = 1'b1;
            m_track_r128[s] = m_best_r128[s];
            m_track_frame[s] = decision.frame_count[FRAME_TAG_W-1:0];
            stat_found++;
            if (m_from_track[s]) begin
              stat_replaced++;
              if (m_restarted[s]) begin
                stat_recovered++;
                m_restarted[s] = 1'b0;
              end
            end
          end else begin
            stat_not_found++;
            if (m_tracking[s]) begin
              m_state[s] = ST_TRACK;
              stat_back_to_track++;
            end else begin
              resume = 1'b1;
            end
          end
        end
      end
      default: begin
      end
    endcase
    if (kept) begin
      m_index[s]++;
    end
    if (resume) begin
      if (cfg_record[(c0+CFG_AT)%RING][s].cp_sel != m_cfg[s].cp_sel) begin
        enter = 1'b1;
      end else begin
        enter_search(s, m_corr_from[s], c0);
      end
    end
    if (enter) begin
      enter_search(s, m_index[s], c0);
    end

    // Results one cycle after the write-back
    check(at_end.job_valid == post, $sformatf(
          "stream %0d job posted %0d, expected %0d", s, at_end.job_valid, post));
    if (post) begin
      stat_jobs++;
      job.job.stream        = 5'(s);
      job.job.epoch         = m_epoch[s];
      job.job.predicted_end = 32'(m_predicted_end[s]);
      job.job.valid_from    = 32'(m_corr_from[s]);
      job.job.cfo           = '0;
      job.job.rms_exponent  = rms_exponent_model(m_best_r128[s]);
      job.job.cfg           = m_cfg[s];
      job.p64_a             = m_best_p64[s];
      job.p128_a            = m_best_p128[s];
      job.p128_b            = m_p128_b[s];
      check(at_end.job == job, $sformatf("stream %0d job %h, expected %h", s, at_end.job, job));
    end
    check(at_end.count[CNT_FLUSHED].valid == flushed, "flushed event");
    check(at_end.count[CNT_FALSE].valid == count_false, "false detection event");
    check(at_end.count[CNT_STALE].valid == count_stale, "stale event");
    if (flushed) stat_flushed++;
    if (count_false) stat_false++;
    if (count_stale) stat_stale++;
    for (int e = 0; e < NUM_COUNTERS; e++) begin
      if (at_end.count[e].valid) begin
        check(at_end.count[e].stream == 5'(s), "event stream");
      end
      if (!(e inside {CNT_FLUSHED, CNT_FALSE, CNT_STALE})) begin
        check(!at_end.count[e].valid, "unexpected counter event");
      end
    end
    check(sched_regs_state[s] == m_state[s], $sformatf(
          "stream %0d state %s, expected %s", s, sched_regs_state[s].name(), m_state[s].name()));
    check(sched_all_epoch[s] == m_epoch[s], $sformatf("stream %0d epoch", s));
  endfunction

  function automatic void reset_model();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      m_state[s]         = ST_IDLE;
      m_epoch[s]         = '0;
      m_index[s]         = 0;
      m_corr_from[s]     = 0;
      m_cfg[s]           = '0;
      m_plateau[s]       = 0;
      m_below[s]         = 0;
      m_best_index[s]    = 0;
      m_best_p64[s]      = '0;
      m_best_p128[s]     = '0;
      m_best_r128[s]     = '0;
      m_predicted_end[s] = 0;
      m_p128_b[s]        = '0;
      m_samples[s].delete();
      m_from_track[s]       = 1'b0;
      m_tracking[s]         = 1'b0;
      m_track_r128[s]       = '0;
      m_track_frame[s]      = '0;
      m_restarted[s]        = 1'b0;
      m_done_pending[s]     = 1'b0;
      standin_best[s]       = 0;
      standin_metric[s]     = -1;
      decision_plan[s]      = '{default: '0};
      done_plan[s]          = '{default: '0};
      replaced_done_plan[s] = '{default: '0};
      frames_found[s]       = '0;
    end
    for (int i = 0; i < RING; i++) begin
      sample_due_valid[i] = 1'b0;
      result_due_valid[i] = 1'b0;
    end
    ingress_sched_valid     = 1'b0;
    corr_sched_valid        = 1'b0;
    ft_sched_decision_valid = 1'b0;
    win_sched_done          = '0;
    regs_sched_restart      = '0;
  endfunction

  // Stand-in traffic for one cycle
  task automatic drive_cycle();
    port_record_t r;
    int unsigned  slot;
    logic         busy;

    r = empty_record();

    // Reset in mid-traffic: the model starts over and nothing is driven
    if (reset_left > 0) begin
      if (rst_n) begin
        rst_n = 1'b0;
        resets++;
        reset_model();
      end
      reset_left--;
      rec[cycle%RING] = r;
      return;
    end
    if (!rst_n) begin
      rst_n         = 1'b1;
      release_cycle = cycle;
    end
    check(sched_all_cycle == CYCLE_W'(cycle - release_cycle), "cycle counter");

    r.pop          = sched_ingress_pop;
    r.pop_stream   = sched_ingress_stream;
    r.read_a       = sched_hist_read_a;
    r.read_b       = sched_hist_read_b;
    r.write        = sched_hist_write;
    r.write_column = sched_hist_write_column;
    r.write_time   = sched_hist_write_time;
    r.written      = sched_all_written;
    r.corr_valid   = sched_corr_valid;
    r.corr_in      = sched_corr_in;
    r.job_valid    = sched_cfo_valid;
    r.job          = sched_cfo_request;
    r.count        = sched_regs_count;

    // History reads answer two cycles later with the column as it is now
    if (sched_hist_read_a.valid) begin
      column_a_due[(cycle+HIST_READ_LATENCY)%RING] =
          history_memory[sched_hist_read_a.stream][sched_hist_read_a.column];
    end
    if (sched_hist_read_b.valid) begin
      column_b_due[(cycle+HIST_READ_LATENCY)%RING] =
          history_memory[sched_hist_read_b.stream][sched_hist_read_b.column];
    end
    hist_sched_column_a = column_a_due[cycle%RING];
    hist_sched_column_b = column_b_due[cycle%RING];
    if (sched_hist_write.valid) begin
      history_memory[sched_hist_write.stream][sched_hist_write.column] = sched_hist_write_column;
    end

    // Ingress answers a pop one cycle later
    if (sched_ingress_pop) begin
      slot = sched_ingress_stream;
      sample_due_valid[(cycle+1)%RING] = $urandom_range(0, 99) < sample_percent[slot];
      sample_due[(cycle+1)%RING].sample = cplx16_t'($urandom());
      sample_due[(cycle+1)%RING].time_stamp = time_next[slot];
      sample_due[(cycle+1)%RING].arrival = CYCLE_W'($urandom());
      if (sample_due_valid[(cycle+1)%RING]) begin
        time_next[slot] += 64'd1 + 64'($urandom_range(0, 1));
      end
    end
    ingress_sched_valid          = sample_due_valid[cycle%RING];
    ingress_sched_sample         = sample_due[cycle%RING];
    sample_due_valid[cycle%RING] = 1'b0;
    r.sample_valid               = ingress_sched_valid;
    r.sample                     = ingress_sched_sample;

    // Correlator answers CORR_LATENCY cycles later
    if (sched_corr_valid) begin
      result_due_valid[(cycle+CORR_LATENCY)%RING] = 1'b1;
      result_due[(cycle+CORR_LATENCY)%RING] = standin_result(sched_corr_in);
    end
    corr_sched_valid             = result_due_valid[cycle%RING];
    corr_sched_out               = result_due[cycle%RING];
    result_due_valid[cycle%RING] = 1'b0;
    r.result_valid               = corr_sched_valid;
    r.result                     = corr_sched_out;

    // Fine timing: one decision per job, sometimes a stale one first
    if (sched_cfo_valid) begin
      slot = sched_cfo_request.job.stream;
      decision_plan[slot].active = 1'b1;
      decision_plan[slot].found = $urandom_range(0, 99) < 70;
      decision_plan[slot].real_epoch = sched_cfo_request.job.epoch;
      if ($urandom_range(0, 99) < 15) begin
        decision_plan[slot].epoch     = sched_cfo_request.job.epoch + 4'd7;
        decision_plan[slot].then_real = 1'b1;
      end else begin
        decision_plan[slot].epoch     = sched_cfo_request.job.epoch;
        decision_plan[slot].then_real = 1'b0;
      end
      decision_plan[slot].due = cycle + 1 + $urandom_range(0, 400);
    end
    ft_sched_decision_valid = 1'b0;
    ft_sched_decision = decision_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    win_sched_done = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      int unsigned s;
      s = (cycle + k) % NUM_STREAMS;
      if (!ft_sched_decision_valid && decision_plan[s].active && decision_plan[s].due <= cycle) begin
        ft_sched_decision_valid = 1'b1;
        ft_sched_decision.stream = 5'(s);
        ft_sched_decision.epoch = decision_plan[s].epoch;
        ft_sched_decision.found = decision_plan[s].found;
        ft_sched_decision.frame_count = frames_found[s];
        if (decision_plan[s].then_real) begin
          decision_plan[s].then_real = 1'b0;
          decision_plan[s].epoch     = decision_plan[s].real_epoch;
          decision_plan[s].due       = cycle + 64 + $urandom_range(0, 100);
        end else begin
          decision_plan[s].active = 1'b0;
          if (decision_plan[s].found) begin
            // The replaced frame's last window can still end, after the new
            // frame has been taken
            if (done_plan[s].active && !done_plan[s].then_real) begin
              replaced_done_plan[s] = done_plan[s];
              // Drawn from the cycle, so that the other draws stay as they were
              replaced_done_plan[s].due = cycle + 40 + (cycle * 7 + s * 131) % 3000;
            end
            done_plan[s].frame = frames_found[s][FRAME_TAG_W-1:0];
            frames_found[s]++;
            done_plan[s].active = 1'b1;
            done_plan[s].real_epoch = decision_plan[s].epoch;
            done_plan[s].then_real = $urandom_range(0, 99) < 15;
            done_plan[s].epoch      = done_plan[s].then_real ? decision_plan[s].epoch - 4'd1 :
                decision_plan[s].epoch;
            // Frames of the burst stream outlast its next plateau, as a false
            // frame from a burst's end does
            done_plan[s].due = cycle + 100 + $urandom_range(0, 2000);
            if (is_burst(s)) begin
              done_plan[s].due += 20000 + $urandom_range(0, 40000);
            end
          end
        end
      end
      if (!win_sched_done.valid && replaced_done_plan[s].active &&
          replaced_done_plan[s].due <= cycle) begin
        win_sched_done.valid = 1'b1;
        win_sched_done.stream = 5'(s);
        win_sched_done.epoch = replaced_done_plan[s].epoch;
        win_sched_done.frame = replaced_done_plan[s].frame;
        win_sched_done.search_from = random_search_from(s);
        replaced_done_plan[s].active = 1'b0;
      end
      if (!win_sched_done.valid && done_plan[s].active && done_plan[s].due <= cycle) begin
        win_sched_done.valid = 1'b1;
        win_sched_done.stream = 5'(s);
        win_sched_done.epoch = done_plan[s].epoch;
        win_sched_done.frame = done_plan[s].frame;
        win_sched_done.search_from = random_search_from(s);
        if (done_plan[s].then_real) begin
          done_plan[s].then_real = 1'b0;
          done_plan[s].epoch     = done_plan[s].real_epoch;
          done_plan[s].due       = cycle + 64 + $urandom_range(0, 100);
        end else begin
          done_plan[s].active = 1'b0;
        end
      end
    end
    r.decision_valid   = ft_sched_decision_valid;
    r.decision         = ft_sched_decision;
    r.done             = win_sched_done;

    // Registers: restarts, enables and prefix changes while the others run
    regs_sched_restart = '0;
    if ($urandom_range(0, 2999) == 0) begin
      slot = $urandom_range(0, NUM_SLOTS - 1);
      regs_sched_restart[slot] = !is_burst(slot);
    end
    if (cycle % RESTART_PERIOD == RESTART_PERIOD / 2) begin
      regs_sched_restart[restart_stream] = 1'b1;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (is_burst(
              s
          ) && m_state[s] == ST_TRACK && !m_restarted[s] && $urandom_range(
              0, 3999
          ) == 0) begin
        regs_sched_restart[s] = 1'b1;
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (enable_back[s] == cycle) begin
        regs_all_enable[s] = 1'b1;
        enable_changed[s]  = cycle;
      end
    end
    if (cycle > 2000 && $urandom_range(0, 80000 / NUM_STREAMS) == 0) begin
      slot = $urandom_range(0, NUM_STREAMS - 1);
      if (regs_all_enable[slot] && cycle - enable_changed[slot] > 200 && !is_burst(slot)) begin
        regs_all_enable[slot] = 1'b0;
        enable_changed[slot]  = cycle;
        enable_back[slot]     = cycle + 300 + $urandom_range(0, 3000);
      end
    end
    if ($urandom_range(0, 3999) == 0) begin
      slot = $urandom_range(0, NUM_STREAMS - 1);
      regs_all_cfg[slot] = random_cfg();
      stat_cfg_changes++;
    end
    r.enable  = regs_all_enable;
    r.restart = regs_sched_restart;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cfg_record[cycle%RING][s] = regs_all_cfg[s];
    end
    rec[cycle%RING] = r;

    // Busy follows the states of the cycle before
    busy = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      busy |= (m_state[s] == ST_JOB) || (m_state[s] == ST_TRACK);
    end
    if (cycle >= release_cycle + RESULT_AT + 1) begin
      check(sched_regs_busy == busy, "busy");
    end
    for (int s = NUM_STREAMS; s < NUM_SLOTS; s++) begin
      check(sched_regs_state[s] == ST_IDLE && sched_all_epoch[s] == '0, "absent stream state");
    end

    if (cycle >= release_cycle + RESULT_AT) begin
      process_slot(cycle - RESULT_AT);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    cycle               = 0;
    checks              = 0;
    restart_stream      = (NUM_STREAMS > 2) ? 2 : 0;
    stat_jobs           = 0;
    stat_found          = 0;
    stat_not_found      = 0;
    stat_done           = 0;
    stat_false          = 0;
    stat_stale          = 0;
    stat_flushed        = 0;
    stat_restarts       = 0;
    stat_disables       = 0;
    stat_captures       = 0;
    stat_cfg_changes    = 0;
    stat_masked         = 0;
    stat_track_plateaus = 0;
    stat_replaced       = 0;
    stat_recovered      = 0;
    stat_quiet          = 0;
    stat_back_to_track  = 0;
    stat_replaced_done  = 0;
    stat_done_exact     = 0;
    stat_done_late      = 0;
    stat_done_waits     = 0;
    reset_left          = 0;
    resets              = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      regs_all_cfg[s] = random_cfg();
      m_state[s] = ST_IDLE;
      m_epoch[s] = '0;
      m_index[s] = 0;
      m_corr_from[s] = 0;
      m_cfg[s] = '0;
      m_plateau[s] = 0;
      m_below[s] = 0;
      m_best_index[s] = 0;
      m_best_p64[s] = '0;
      m_best_p128[s] = '0;
      m_best_r128[s] = '0;
      m_predicted_end[s] = 0;
      m_p128_b[s] = '0;
      m_from_track[s] = 1'b0;
      m_restarted[s] = 1'b0;
      m_tracking[s] = 1'b0;
      m_track_r128[s] = '0;
      m_track_frame[s] = '0;
      m_done_pending[s] = 1'b0;
      m_done_epoch[s] = '0;
      m_done_from[s] = '0;
      m_done_frame[s] = '0;
      standin_best[s] = 0;
      standin_metric[s] = -1;
      time_next[s] = 64'hffff_ffff_ffff_f000 + 64'(s) * 64'h100;
      sample_percent[s] = (s == 1) ? 100 : (s == 5) ? 60 : 90;
      plateau_period[s] = is_burst(s) ? 600 + $urandom_range(0, 100) : 700 + $urandom_range(0, 800);
      plateau_offset[s] = $urandom_range(0, 1000);
      plateau_length[s] = (s == 3) ? 420 : 30 + $urandom_range(0, 150);
      decision_plan[s] = '{default: '0};
      done_plan[s] = '{default: '0};
      replaced_done_plan[s] = '{default: '0};
      frames_found[s] = '0;
      enable_changed[s] = 0;
      enable_back[s] = -1;
      for (int c = 0; c < HIST_COLS; c++) begin
        history_memory[s][c] = '0;
      end
    end
    for (int i = 0; i < RING; i++) begin
      rec[i]              = empty_record();
      sample_due_valid[i] = 1'b0;
      result_due_valid[i] = 1'b0;
      column_a_due[i]     = '0;
      column_b_due[i]     = '0;
    end
    regs_all_enable         = '0;
    regs_sched_restart      = '0;
    ingress_sched_valid     = 1'b0;
    ingress_sched_sample    = '0;
    hist_sched_column_a     = '0;
    hist_sched_column_b     = '0;
    corr_sched_valid        = 1'b0;
    corr_sched_out          = '0;
    ft_sched_decision_valid = 1'b0;
    ft_sched_decision       = '0;
    win_sched_done          = '0;

    repeat (3) @(negedge clk);

    for (int s = 0; s < NUM_STREAMS; s++) begin
      enable_back[s] = 20 + s * 7;
    end

    // The first pass through the stand-ins releases the reset
    cycle         = 0;
    release_cycle = 0;
    for (int i = 0; i < RUN_CYCLES; i++) begin
      if (i > 0) begin
        @(negedge clk);
      end
      if (i == RUN_CYCLES / 2) begin
        reset_left = 3;
      end
      drive_cycle();
      cycle++;
    end

    $display("jobs %0d found %0d not found %0d done %0d false %0d stale %0d flushed %0d", stat_jobs,
             stat_found, stat_not_found, stat_done, stat_false, stat_stale, stat_flushed);
    $display(
        "plateaus while tracking %0d (%0d too quiet), frames replaced %0d, after a restart %0d",
        stat_track_plateaus, stat_quiet, stat_replaced, stat_recovered);
    $display("false decisions back to tracking %0d, replaced frames ending in TRACK %0d",
             stat_back_to_track, stat_replaced_done);
    $display("window-done events taken at the search sample %0d, late %0d, slots waited %0d",
             stat_done_exact, stat_done_late, stat_done_waits);
    $display("restarts %0d disables %0d captures %0d prefix changes %0d masked %0d, %0d checks",
             stat_restarts, stat_disables, stat_captures, stat_cfg_changes, stat_masked, checks);
    check(stat_jobs > 5 && stat_found > 2 && stat_not_found > 0 && stat_done > 2, "too few frames");
    check(stat_false > 0 || NUM_STREAMS <= 3, "no false detection");
    check(stat_stale > 0 && stat_flushed > 0 && stat_disables > 0, "no stale or disabled case");
    check(stat_captures > 0 && stat_masked > 0, "no capture or masked tap");
    check(resets == 1, "reset in traffic not reached");
    check(stat_done_exact > 0 && stat_done_late > 0 && stat_done_waits > 0,
          "window-done event not taken both at and after its search sample");
    if (NUM_STREAMS > 4) begin
      check(stat_track_plateaus > 2 && stat_replaced > 0, "no frame found while tracking");
      check(stat_recovered > 0, "no frame found after a restart inside a frame");
      check(stat_quiet > 0 && stat_back_to_track > 0,
            "no quiet plateau or false decision in a frame");
      check(stat_replaced_done > 0, "no replaced frame ending while the new one is tracked");
    end
    $display("PASS: %s", test_name);
    exit(0);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog");
  end

endmodule
