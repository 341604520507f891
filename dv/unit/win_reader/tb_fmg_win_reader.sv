// Window reader testbench
module tb_fmg_win_reader;
  import fmg_pkg::*;

  localparam string TEST_NAME = "win_reader_unit";
  localparam int unsigned STREAMS = 4;
  localparam int unsigned WRITE_PERIOD = 8;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam real PI = 3.14159265358979;
  localparam int TOLERANCE = 3;

  logic clk;
  logic rst_n;
  logic [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch;
  write_event_t sched_all_written;
  logic ft_win_decision_valid;
  decision_t ft_win_decision;
  frame_sent_t out_win_header_sent;
  logic chan_win_slip_valid;
  slip_t chan_win_slip;
  logic regs_win_build;
  logic win_ref_read;
  logic [BIN_W-1:0] win_ref_address;
  cplx16_t ref_win_data;
  hist_req_t win_hist_req;
  logic hist_win_grant;
  logic hist_win_valid;
  hist_rsp_t hist_win_rsp;
  logic win_fft_valid;
  logic win_fft_first;
  logic win_fft_inverse;
  fft_tag_t win_fft_tag;
  cplx16_t win_fft_sample;
  window_done_t win_sched_done;
  logic win_regs_busy;
  count_bus_t win_regs_count;

  fmg_win_reader #(
      .NUM_STREAMS(STREAMS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_all_epoch      (sched_all_epoch),
      .sched_all_written    (sched_all_written),
      .ft_win_decision_valid(ft_win_decision_valid),
      .ft_win_decision      (ft_win_decision),
      .out_win_header_sent  (out_win_header_sent),
      .chan_win_slip_valid  (chan_win_slip_valid),
      .chan_win_slip        (chan_win_slip),
      .regs_win_build       (regs_win_build),
      .win_ref_read         (win_ref_read),
      .win_ref_address      (win_ref_address),
      .ref_win_data         (ref_win_data),
      .win_hist_req         (win_hist_req),
      .hist_win_grant       (hist_win_grant),
      .hist_win_valid       (hist_win_valid),
      .hist_win_rsp         (hist_win_rsp),
      .win_fft_valid        (win_fft_valid),
      .win_fft_first        (win_fft_first),
      .win_fft_inverse      (win_fft_inverse),
      .win_fft_tag          (win_fft_tag),
      .win_fft_sample       (win_fft_sample),
      .win_sched_done       (win_sched_done),
      .win_regs_busy        (win_regs_busy),
      .win_regs_count       (win_regs_count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  task automatic fail(input string reason);
    $display("FAIL: %s %s", TEST_NAME, reason);
    $fatal(1);
  endtask

  // Stream contents
  function automatic cplx16_t sample_of(int s, int n);
    cplx16_t v;
    v.re = 16'(((n * 37 + s * 1001) % 20000) - 10000);
    v.im = 16'(((n * 53 + s * 777 + 4000) % 18000) - 9000);
    return v;
  endfunction

  function automatic logic [TIME_W-1:0] time_of(int s, int n);
    logic [TIME_W-1:0] origin;
    origin = s == 1 ? 64'hFFFF_FFFF_FFFF_0000 : 64'(s) * 64'h1_0000_0000 + 64'd12345;
    return origin + 64'(n) * 64'(3 + s);
  endfunction

  // History model
  int written[STREAMS];
  logic [TIME_W-1:0] cycle_written;
  longint cycle = 0;

  typedef struct {
    logic valid;
    int   stream;
    int   column;
    int   written;
  } access_t;

  access_t access_q[2];

  function automatic hist_rsp_t column_of(int s, int c, int count);
    hist_rsp_t r;
    int newest;
    r = '0;
    r.written = INDEX_W'(count);
    r.latest_time = count > 0 ? time_of(s, count - 1) : '0;
    newest = count - 1 - (((count - 1 - c) % 64 + 64) % 64);
    for (int k = 0; k < HIST_DEPTH; k++) begin
      int n;
      n = newest - 64 * k;
      if (n >= 0) begin
        r.column[k].sample  = sample_of(s, n);
        r.column[k].time_lo = time_of(s, n) [TIME_LO_W-1:0];
      end
    end
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      access_q[0].valid <= 1'b0;
      access_q[1].valid <= 1'b0;
      hist_win_valid <= 1'b0;
    end else begin
      access_q[0].valid <= hist_win_grant;
      access_q[0].stream <= int'(win_hist_req.stream);
      access_q[0].column <= int'(win_hist_req.column);
      access_q[0].written <= written[win_hist_req.stream];
      access_q[1] <= access_q[0];
      hist_win_valid <= access_q[1].valid;
      if (access_q[1].valid) begin
        hist_win_rsp <= column_of(access_q[1].stream, access_q[1].column, access_q[1].written);
      end
    end
  end

  // Grants come in about three cycles of four
  bit grants_paused = 1'b0;
  bit writes_paused = 1'b0;

  always @(negedge clk) begin
    hist_win_grant = win_hist_req.valid && !grants_paused && ($urandom % 4 != 0);
  end

  // Writes, one stream a cycle in turn
  always @(negedge clk) begin
    sched_all_written = '0;
    if (rst_n && !writes_paused && cycle % (WRITE_PERIOD / STREAMS) == 0) begin
      int s;
      s = int'((cycle / (WRITE_PERIOD / STREAMS)) % STREAMS);
      sched_all_written.valid = 1'b1;
      sched_all_written.stream = STREAM_W'(s);
      sched_all_written.index = INDEX_W'(written[s]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && sched_all_written.valid) begin
      written[sched_all_written.stream] <= written[sched_all_written.stream] + 1;
    end
  end

  // Preamble table
  cplx16_t table_data[FFT_N];

  always @(posedge clk) begin
    if (win_ref_read) begin
      ref_win_data <= table_data[win_ref_address];
    end
  end

  // Expected windows per stream
  typedef struct {
    int start;
    int offset;
    window_kind_e kind;
    int symbol;
    int epoch;
    int cfo;
    int frame;
    int gain;
  } window_t;

  // Level exponent sent with each stream's next decision
  int exponent[STREAMS];

  function automatic int gain_of(int x);
    int g;
    g = -2 - x;
    if (g < 0) g = 0;
    if (g > 10) g = 10;
    return g;
  endfunction

  function automatic int clamp16(longint v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return int'(v);
  endfunction

  window_t expected[STREAMS][$];
  window_t build_expected[$];
  int windows_seen = 0;
  int done_seen[STREAMS];
  int done_frames[STREAMS][$];
  int search_from_expected[STREAMS][$];

  // A frame's last window of start w and prefix cp puts the search at
  // w + 256 + cp + 64
  function automatic int search_from_of(int last_start, int cp);
    return last_start + 256 + cp + 64;
  endfunction

  task automatic check_search_from(int s, int value);
    if (search_from_expected[s].size() == 0) begin
      fail($sformatf("stream %0d window-done event not expected", s));
    end
    if (value != (search_from_expected[s][0] & 16'hffff)) begin
      fail($sformatf(
           "stream %0d searches from %0d, expected %0d",
           s,
           value,
           search_from_expected[s][0] & 16'hffff
           ));
    end
    void'(search_from_expected[s].pop_front());
  endtask
  int count_evicted = 0;
  int count_stale = 0;
  int count_slips = 0;
  int fed_windows[STREAMS];
  int fed_order[$];
  int saturated_samples = 0;
  int scaled_windows[11];

  // FFT input checks
  int position = -1;
  window_t current;
  int current_stream;

  always @(posedge clk) begin
    if (!rst_n && win_fft_valid) begin
      fail("FFT input during reset");
    end
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        for (int s = 0; s < STREAMS; s++) begin
          $display("stream %0d: fed %0d, expected left %0d, written %0d, done %0d", s,
                   fed_windows[s], expected[s].size(), written[s], done_seen[s]);
        end
        $display("evicted %0d slips %0d stale %0d", count_evicted, count_slips, count_stale);
        fail("watchdog expired");
      end
      if (win_regs_count[CNT_EVICTED].valid) count_evicted++;
      if (win_regs_count[CNT_STALE].valid) count_stale++;
      if (win_regs_count[CNT_SLIPS].valid) count_slips++;
      if (win_sched_done.valid) begin
        done_seen[win_sched_done.stream]++;
        done_frames[win_sched_done.stream].push_back(int'(win_sched_done.frame));
        check_search_from(int'(win_sched_done.stream), int'(win_sched_done.search_from));
      end

      if (win_fft_first) begin
        if (position != -1) fail("first inside a window");
        if (!win_fft_valid) fail("first without valid");
        position = 0;
        current_stream = int'(win_fft_tag.stream);
        if (win_fft_tag.kind == WIN_BUILD) begin
          if (build_expected.size() == 0) fail("unexpected build window");
          current = build_expected.pop_front();
          if (!win_fft_inverse) fail("build window not inverse");
        end else begin
          if (expected[current_stream].size() == 0) begin
            fail($sformatf("unexpected window of stream %0d", current_stream));
          end
          current = expected[current_stream].pop_front();
          if (win_fft_inverse) fail("stream window marked inverse");
          if (win_fft_tag.kind != current.kind || int'(win_fft_tag.symbol) != current.symbol ||
              int'(win_fft_tag.epoch) != current.epoch || int'($signed(
                  win_fft_tag.cfo
              )) != current.cfo || int'(win_fft_tag.frame_count) != current.frame) begin
            fail($sformatf("stream %0d window at %0d has a wrong tag", current_stream, current.start
                 ));
          end
          if (win_fft_tag.start_time != time_of(current_stream, current.start)) begin
            fail($sformatf(
                 "stream %0d window at %0d start time %h",
                 current_stream,
                 current.start,
                 win_fft_tag.start_time
                 ));
          end
          fed_windows[current_stream]++;
          scaled_windows[current.gain]++;
          fed_order.push_back(current_stream);
        end
      end
      if (win_fft_valid) begin
        int n;
        cplx16_t source;
        logic signed [15:0] got_re;
        logic signed [15:0] got_im;
        real angle;
        real want_re;
        real want_im;
        int scaled_re;
        int scaled_im;
        if (position < 0) fail("valid outside a window");
        n = (position >> 2) + 64 * (position & 3);
        if (current.kind == WIN_BUILD) begin
          source = table_data[n];
          angle  = 0.0;
        end else begin
          source = sample_of(current_stream, current.start + n);
          angle  = -2.0 * PI * real'(current.cfo) / 8192.0 * real'(current.offset + n) / 256.0;
        end
        scaled_re = clamp16(longint'(source.re) * (longint'(1) << current.gain));
        scaled_im = clamp16(longint'(source.im) * (longint'(1) << current.gain));
        if (scaled_re != int'(source.re) || scaled_im != int'(source.im)) begin
          if (current.gain == 0) fail("unscaled sample changed");
          if (scaled_re == 32767 || scaled_re == -32768 || scaled_im == 32767 ||
              scaled_im == -32768) begin
            saturated_samples++;
          end
        end
        want_re = real'(scaled_re) * $cos(angle) - real'(scaled_im) * $sin(angle);
        want_im = real'(scaled_re) * $sin(angle) + real'(scaled_im) * $cos(angle);
        if (want_re > 32767.0) want_re = 32767.0;
        if (want_re < -32768.0) want_re = -32768.0;
        if (want_im > 32767.0) want_im = 32767.0;
        if (want_im < -32768.0) want_im = -32768.0;
        got_re = win_fft_sample.re;
        got_im = win_fft_sample.im;
        if (real'(got_re) - want_re > TOLERANCE || want_re - real'(got_re) > TOLERANCE ||
            real'(got_im) - want_im > TOLERANCE || want_im - real'(got_im) > TOLERANCE) begin
          fail($sformatf(
               "stream %0d window at %0d sample %0d: %0d %0d, want %0.1f %0.1f",
               current_stream,
               current.start,
               n,
               got_re,
               got_im,
               want_re,
               want_im
               ));
        end
        position++;
        if (position == FFT_N) begin
          position = -1;
          windows_seen++;
        end
      end else if (position >= 0) begin
        fail("gap inside a window");
      end
    end
  end

  // Stimulus helpers
  task automatic wait_written(int s, int count);
    while (written[s] < count) @(posedge clk);
  endtask

  task automatic post_decision(int s, int window_index, int symbols, cp_sel_e cp, int cfo,
                               int frame, bit at_once = 1'b0);
    if (!at_once) begin
      @(negedge clk);
    end
    ft_win_decision_valid = 1'b1;
    ft_win_decision = '0;
    ft_win_decision.stream = STREAM_W'(s);
    ft_win_decision.epoch = sched_all_epoch[s];
    ft_win_decision.found = 1'b1;
    ft_win_decision.window_index = INDEX_W'(window_index);
    ft_win_decision.cfo = CFO_W'(cfo);
    ft_win_decision.cp_sel = cp;
    ft_win_decision.symbols = SYMBOLS_W'(symbols);
    ft_win_decision.frame_count = FRAME_COUNT_W'(frame);
    ft_win_decision.rms_exponent = 6'(exponent[s]);
    @(negedge clk);
    ft_win_decision_valid = 1'b0;
  endtask

  function automatic window_t window(int s, int start, int origin, window_kind_e kind, int symbol,
                                     int cfo, int frame);
    return
    '{
        start: start,
        offset: start - origin,
        kind: kind,
        symbol: symbol,
        epoch: int'(sched_all_epoch[s]),
        cfo: cfo,
        frame: frame,
        gain: gain_of(exponent[s])
    }
    ;
  endfunction

  task automatic send_header(int s, int frame);
    @(negedge clk);
    out_win_header_sent.valid  = 1'b1;
    out_win_header_sent.stream = STREAM_W'(s);
    out_win_header_sent.epoch  = sched_all_epoch[s];
    out_win_header_sent.frame  = FRAME_COUNT_W'(frame);
    @(negedge clk);
    out_win_header_sent = '0;
  endtask

  task automatic send_slip(int s, bit later, int symbol, int frame);
    @(negedge clk);
    chan_win_slip_valid  = 1'b1;
    chan_win_slip.stream = STREAM_W'(s);
    chan_win_slip.epoch  = sched_all_epoch[s];
    chan_win_slip.frame  = FRAME_TAG_W'(frame);
    chan_win_slip.symbol = SYMBOL_INDEX_W'(symbol);
    chan_win_slip.later  = later;
    @(negedge clk);
    chan_win_slip_valid = 1'b0;
  endtask

  // Stimulus
  initial begin
    int w0;
    int w1;
    int w2;
    int w3;
    int fed_before;
    void'($urandom(5));
    rst_n = 1'b1;
    sched_all_epoch = '0;
    sched_all_written = '0;
    ft_win_decision_valid = 1'b0;
    ft_win_decision = '0;
    out_win_header_sent = '0;
    chan_win_slip_valid = 1'b0;
    chan_win_slip = '0;
    regs_win_build = 1'b0;
    hist_win_valid = 1'b0;
    hist_win_rsp = '0;
    for (int s = 0; s < STREAMS; s++) begin
      written[s] = 0;
      done_seen[s] = 0;
      fed_windows[s] = 0;
    end
    foreach (scaled_windows[g]) scaled_windows[g] = 0;

    // Gains 1, 0, 2 (part saturated) and 10 (the clamp, mostly saturated)
    exponent[0] = -3;
    exponent[1] = 2;
    exponent[2] = -4;
    exponent[3] = -14;
    #0.5 rst_n = 1'b0;
    for (int k = 0; k < FFT_N; k++) begin
      table_data[k].re = 16'((k * 97) % 8000 - 4000);
      table_data[k].im = 16'((k * 61) % 6000 - 3000);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Build while idle
    @(negedge clk);
    regs_win_build = 1'b1;
    build_expected.push_back('{start: 0, offset: 0, kind: WIN_BUILD, symbol: 0, epoch: 0,
                             cfo: 0, frame: 0, gain: 0});
    @(negedge clk);
    regs_win_build = 1'b0;

    // Stream 0: three symbols, a slip before the FCH and one back after it.
    // The second one comes again from a window read before it took effect
    // and must be ignored.
    wait_written(0, 700);
    w0 = written[0] - 400;
    post_decision(0, w0, 3, CP_QUARTER, 1200, 7);
    expected[0].push_back(window(0, w0, w0, WIN_PREAMBLE, 0, 1200, 7));
    while (fed_windows[0] < 1) @(posedge clk);
    send_slip(0, 1'b1, 0, 7);
    expected[0].push_back(window(0, w0 + 321, w0, WIN_SYMBOL, 0, 1200, 7));
    send_header(0, 7);
    while (fed_windows[0] < 2) @(posedge clk);
    send_slip(0, 1'b0, 0, 7);
    send_slip(0, 1'b0, 0, 7);
    expected[0].push_back(window(0, w0 + 640, w0, WIN_SYMBOL, 1, 1200, 7));
    expected[0].push_back(window(0, w0 + 960, w0, WIN_SYMBOL, 2, 1200, 7));
    search_from_expected[0].push_back(search_from_of(w0 + 960, 64));

    // Stream 1: time wraps through zero, one symbol, 1/32 prefix
    w1 = written[1] - 350;
    post_decision(1, w1, 1, CP_THIRTYSECOND, -3000, 2);
    expected[1].push_back(window(1, w1, w1, WIN_PREAMBLE, 0, -3000, 2));
    expected[1].push_back(window(1, w1 + 264, w1, WIN_SYMBOL, 0, -3000, 2));
    search_from_expected[1].push_back(search_from_of(w1 + 264, 8));
    wait_written(1, w1 + 264 + 400);
    if (fed_windows[1] != 1) begin
      fail("symbol window read before its FRAME header");
    end
    send_header(1, 2);

    // Stream 3: section-B window already overwritten
    w3 = written[3] - 1100;
    post_decision(3, w3, 1, CP_QUARTER, 0, 0);
    expected[3].push_back(window(3, w3 + 320, w3, WIN_SYMBOL, 0, 0, 0));
    search_from_expected[3].push_back(search_from_of(w3 + 320, 64));
    send_header(3, 0);

    // Stream 2: a restart after its section-B window, then a new frame
    w2 = written[2] - 400;
    post_decision(2, w2, 2, CP_EIGHTH, 500, 1);
    expected[2].push_back(window(2, w2, w2, WIN_PREAMBLE, 0, 500, 1));
    while (fed_windows[2] < 1) @(posedge clk);
    @(negedge clk);
    sched_all_epoch[2] = sched_all_epoch[2] + 1'b1;
    repeat (20) @(negedge clk);
    w2 = written[2] - 300;
    post_decision(2, w2, 1, CP_SIXTEENTH, -800, 2);
    expected[2].push_back(window(2, w2, w2, WIN_PREAMBLE, 0, -800, 2));
    expected[2].push_back(window(2, w2 + 272, w2, WIN_SYMBOL, 0, -800, 2));
    search_from_expected[2].push_back(search_from_of(w2 + 272, 16));
    send_header(2, 2);

    // Drain
    for (int s = 0; s < STREAMS; s++) begin
      while (expected[s].size() != 0) @(posedge clk);
    end
    while (win_regs_busy) @(posedge clk);
    repeat (50) @(posedge clk);

    // Least slack first, the lower stream on a tie
    grants_paused = 1'b1;
    w1 = written[1] - 300;
    post_decision(1, w1, 0, CP_QUARTER, 0, 4);
    expected[1].push_back(window(1, w1, w1, WIN_PREAMBLE, 0, 0, 4));
    search_from_expected[1].push_back(search_from_of(w1, 64));
    writes_paused = 1'b1;
    repeat (10) @(negedge clk);
    w2 = written[2] - 300;
    post_decision(2, w2, 0, CP_QUARTER, 0, 3);
    expected[2].push_back(window(2, w2, w2, WIN_PREAMBLE, 0, 0, 3));
    search_from_expected[2].push_back(search_from_of(w2, 64));
    w0 = written[0] - 300;
    post_decision(0, w0, 0, CP_QUARTER, 0, 8);
    expected[0].push_back(window(0, w0, w0, WIN_PREAMBLE, 0, 0, 8));
    search_from_expected[0].push_back(search_from_of(w0, 64));
    w3 = written[3] - 500;
    post_decision(3, w3, 0, CP_QUARTER, 0, 1);
    expected[3].push_back(window(3, w3, w3, WIN_PREAMBLE, 0, 0, 1));
    search_from_expected[3].push_back(search_from_of(w3, 64));
    repeat (10) @(negedge clk);
    fed_order.delete();
    grants_paused = 1'b0;
    while (expected[0].size() != 0 || expected[2].size() != 0 || expected[3].size() != 0)
    @(posedge clk);
    writes_paused = 1'b0;
    if (fed_order.size() != 4 || fed_order[0] != 1 || fed_order[1] != 3 || fed_order[2] != 0 ||
        fed_order[3] != 2) begin
      fail("windows not taken least slack first, lowest stream on a tie");
    end
    while (win_regs_busy) @(posedge clk);

    // A frame replaced while the slip of its last window is on its way. The
    // slip arrives after the new frame's section-B window and must not move
    // the new frame's symbol window, nor count.
    w0 = written[0] - 400;
    search_from_expected[0].push_back(search_from_of(w0 + 320, 64));
    post_decision(0, w0, 1, CP_QUARTER, 300, 10);
    expected[0].push_back(window(0, w0, w0, WIN_PREAMBLE, 0, 300, 10));
    expected[0].push_back(window(0, w0 + 320, w0, WIN_SYMBOL, 0, 300, 10));
    send_header(0, 10);
    wait_written(0, w0 + 320 + 300);
    while (expected[0].size() != 0) @(posedge clk);
    w0 = written[0] - 350;
    search_from_expected[0].push_back(search_from_of(w0 + 320, 64));
    post_decision(0, w0, 1, CP_QUARTER, -700, 11);
    expected[0].push_back(window(0, w0, w0, WIN_PREAMBLE, 0, -700, 11));
    expected[0].push_back(window(0, w0 + 320, w0, WIN_SYMBOL, 0, -700, 11));
    while (expected[0].size() != 1) @(posedge clk);
    send_slip(0, 1'b1, 0, 10);
    send_header(0, 11);
    while (expected[0].size() != 0) @(posedge clk);
    while (win_regs_busy) @(posedge clk);
    repeat (4) @(posedge clk);
    if (done_frames[0].size() < 2 || done_frames[0][$-1] != 10 % 4 || done_frames[0][$] != 11 % 4)
    begin
      fail("window ends of the replaced and the new frame carry wrong frame tags");
    end

    // A window overwritten while its columns are read is dropped
    w2 = written[2] - 1015;
    search_from_expected[2].push_back(search_from_of(w2, 64));
    post_decision(2, w2, 0, CP_QUARTER, 0, 5);
    while (!(win_hist_req.valid && win_hist_req.stream == 2 && int'(win_hist_req.column) == (w2 + 4) % 64)) begin
      @(posedge clk);
    end
    grants_paused = 1'b1;
    repeat (400) @(negedge clk);
    grants_paused = 1'b0;
    while (win_regs_busy) @(posedge clk);
    repeat (4) @(posedge clk);
    if (count_evicted != 2) begin
      fail("window overwritten during its read was not dropped");
    end

    // A last window already overwritten at its launch ends the frame there
    w0 = written[0] - 1100;
    search_from_expected[0].push_back(search_from_of(w0, 32));
    post_decision(0, w0, 0, CP_EIGHTH, 0, 6);
    while (win_regs_busy) @(posedge clk);
    repeat (4) @(posedge clk);
    if (count_evicted != 3 || done_seen[0] != 5) begin
      fail("window overwritten before its launch did not end the frame");
    end

    // The FRAME of an earlier frame leaves after the next decision. It must
    // not release the new frame's symbol window, which waits for its own
    // FRAME.
    w1 = written[1] - 300;
    post_decision(1, w1, 1, CP_QUARTER, 200, 12);
    expected[1].push_back(window(1, w1, w1, WIN_PREAMBLE, 0, 200, 12));
    while (expected[1].size() != 0) @(posedge clk);
    fed_before = fed_windows[1];
    w1 = written[1] - 300;
    post_decision(1, w1, 1, CP_QUARTER, -400, 13);
    expected[1].push_back(window(1, w1, w1, WIN_PREAMBLE, 0, -400, 13));
    expected[1].push_back(window(1, w1 + 320, w1, WIN_SYMBOL, 0, -400, 13));
    search_from_expected[1].push_back(search_from_of(w1 + 320, 64));
    send_header(1, 12);
    wait_written(1, w1 + 320 + FFT_N + 200);
    if (fed_windows[1] != fed_before + 1) begin
      fail("symbol window released by an earlier frame's FRAME");
    end
    send_header(1, 13);
    while (expected[1].size() != 0) @(posedge clk);
    while (win_regs_busy) @(posedge clk);

    // Reset while a window is being fed, then a decision in the first cycle after it
    w1 = written[1] - 300;
    post_decision(1, w1, 2, CP_QUARTER, 100, 3);
    expected[1].push_back(window(1, w1, w1, WIN_PREAMBLE, 0, 100, 3));
    while (position < 100) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    sched_all_epoch = '0;
    for (int s = 0; s < STREAMS; s++) begin
      written[s] = 0;
      expected[s].delete();
      search_from_expected[s].delete();
    end
    position = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    search_from_expected[3].push_back(search_from_of(40, 32));
    post_decision(3, 40, 0, CP_EIGHTH, -50, 9, 1'b1);
    expected[3].push_back(window(3, 40, 40, WIN_PREAMBLE, 0, -50, 9));
    while (expected[3].size() != 0) @(posedge clk);
    while (win_regs_busy) @(posedge clk);
    repeat (50) @(posedge clk);

    if (build_expected.size() != 0) fail("build window missing");
    for (int s = 0; s < STREAMS; s++) begin
      if (search_from_expected[s].size() != 0) fail($sformatf("stream %0d window-done missing", s));
    end
    if (done_seen[0] != 5 || done_seen[1] != 3 || done_seen[2] != 3 || done_seen[3] != 3) begin
      fail($sformatf(
           "done events %0d %0d %0d %0d", done_seen[0], done_seen[1], done_seen[2], done_seen[3]));
    end
    if (count_evicted != 3 || count_slips != 2 || count_stale != 1) begin
      fail($sformatf(
           "counts evicted %0d slips %0d stale %0d", count_evicted, count_slips, count_stale));
    end
    if (scaled_windows[0] == 0 || scaled_windows[1] == 0 || scaled_windows[2] == 0 ||
        scaled_windows[10] == 0 || saturated_samples == 0) begin
      fail($sformatf(
           "gains not all exercised: %0d %0d %0d %0d windows, %0d saturated samples",
           scaled_windows[0],
           scaled_windows[1],
           scaled_windows[2],
           scaled_windows[10],
           saturated_samples
           ));
    end
    $display("%0d windows checked, %0d samples saturated by the gain", windows_seen,
             saturated_samples);
    $display("PASS: %s", TEST_NAME);
    $finish;
  end

endmodule
