// Output buffer unit testbench

module tb_fmg_out_buf;
  import fmg_pkg::*;

  localparam string TEST_NAME = "out_buf_unit";
  localparam int unsigned NUM_STREAMS = 32;
  localparam int unsigned RECORD_BEATS = NUM_USED / 2 + 1;
  localparam int unsigned WATCHDOG_CYCLES = 40_000;
  localparam logic [CYCLE_W-1:0] FIRST_CYCLE = CYCLE_W'((1 << CYCLE_W) - 6000);

  // Records of a stream that has shown no FRAME since reset carry frame
  // count 0xfffc. Its low bits match the buffer's reset tag, and it differs
  // from the first FRAME's count of 0, which the checker compares in full.
  localparam int NO_FRAME = -4;

  typedef enum int {
    READY_HIGH,
    READY_LOW,
    READY_RANDOM
  } ready_mode_e;

  // What a record meets at its header, unless its frame was replaced
  typedef enum int {
    FATE_KEEP,
    FATE_NO_ROOM,
    FATE_STALE
  } record_fate_e;

  typedef struct {
    int                 stream;
    int                 number;
    logic [CYCLE_W-1:0] release_cycle;
    bit                 late;
    int                 epoch;
    bit                 exact;
    bit                 expect_drop;
    bit                 overflowed;
    bit                 check_shown;
    logic [CYCLE_W-1:0] expected_shown;
    bit                 seen;
    bit                 lost;
    longint             posted;
    logic [CYCLE_W-1:0] shown;
    logic [CYCLE_W-1:0] accepted;
    frame_header_t      header;
  } frame_t;

  typedef struct {
    int                 stream;
    int                 frame;
    record_fate_e       fate;
    bit                 sent;
    bit                 resolved;
    bit                 replaced;
    bit                 taken;
    bit                 lost;
    logic [CYCLE_W-1:0] arrival;
    logic [CYCLE_W-1:0] finished;
    record_beat_t       beats[RECORD_BEATS];
  } record_t;

  typedef struct {
    longint cycle;
    int     stream;
  } drop_event_t;

  typedef struct {
    longint   cycle;
    counter_e counter;
    int       stream;
  } count_log_t;

  logic                                        clk;
  logic                                        rst_n;
  logic          [   CYCLE_W-1:0]              sched_all_cycle;
  logic          [ NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch;
  logic                                        ft_out_header_valid;
  header_entry_t                               ft_out_header;
  logic                                        chan_out_valid;
  record_beat_t                                chan_out_beat;
  frame_sent_t                                 out_win_header_sent;
  logic                                        m_axis_tvalid;
  logic                                        m_axis_tready;
  logic          [OUT_DATA_W-1:0]              m_axis_tdata;
  logic          [  STREAM_W-1:0]              m_axis_tid;
  record_e                                     m_axis_tuser;
  logic                                        m_axis_tlast;
  logic                                        out_regs_busy;
  count_bus_t                                  out_regs_count;

  ready_mode_e                                 ready_mode = READY_HIGH;
  frame_t                                      frames                  [$];
  record_t                                     records                 [$];
  int                                          expected                [$];
  int                                          errors = 0;
  longint                                      cycle = 0;
  int                                          dropped_expected = 0;
  int                                          stale_expected = 0;
  int                                          stalled_expected = 0;
  int                                          dropped_counted = 0;
  int                                          stale_counted = 0;
  int                                          stalled_counted = 0;
  int                                          frames_counted = 0;
  int                                          symbols_counted = 0;
  int                                          frames_seen = 0;
  int                                          records_seen = 0;
  int                                          replaced_records = 0;
  int                                          data_beat = -1;
  bit                                          unexpected = 1'b0;
  int                                          current;
  bit                                          beat_new = 1'b1;
  logic          [   CYCLE_W-1:0]              last_frame_release;
  int                                          last_frame_stream = -1;
  bit                                          order_check = 1'b0;
  bit                                          release_reset = 1'b0;
  int                                          accept_order            [$];
  drop_event_t                                 dropped_events          [$];
  count_log_t                                  count_log               [$];

  fmg_out_buf #(
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_all_cycle    (sched_all_cycle),
      .sched_all_epoch    (sched_all_epoch),
      .ft_out_header_valid(ft_out_header_valid),
      .ft_out_header      (ft_out_header),
      .chan_out_valid     (chan_out_valid),
      .chan_out_beat      (chan_out_beat),
      .out_win_header_sent(out_win_header_sent),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tid         (m_axis_tid),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tlast       (m_axis_tlast),
      .out_regs_busy      (out_regs_busy),
      .out_regs_count     (out_regs_count)
  );

  // Frame numbers per stream, as the frame field counts them
  int found_frames[NUM_STREAMS];
  int shown_frame [NUM_STREAMS];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Free-running cycle stamp, started close to its wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_all_cycle <= FIRST_CYCLE;
    end else begin
      sched_all_cycle <= sched_all_cycle + 1'b1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // Sink
  always @(negedge clk) begin
    unique case (ready_mode)
      READY_HIGH: m_axis_tready <= 1'b1;
      READY_LOW: m_axis_tready <= 1'b0;
      default: m_axis_tready <= ($urandom_range(0, 99) < 60);
    endcase
  end

  task automatic fail(string reason);
    $display("FAIL: %s %s", TEST_NAME, reason);
    $fatal(1);
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("mismatch at %0d: %s", cycle, what);
    end
  endtask

  function automatic logic signed [CYCLE_W-1:0] cycle_offset(logic [CYCLE_W-1:0] later,
                                                             logic [CYCLE_W-1:0] earlier);
    return later - earlier;
  endfunction

  // Stimulus
  task automatic post_header(int stream, int lead, bit late, bit exact, bit expect_drop,
                             int epoch = -1);
    frame_t frame;
    @(negedge clk);
    frame.stream = stream;
    frame.number = found_frames[stream];
    found_frames[stream]++;
    frame.release_cycle = sched_all_cycle + CYCLE_W'(lead);
    frame.late = late;
    frame.epoch = (epoch < 0) ? int'(sched_all_epoch[stream]) : epoch;
    frame.exact = exact;
    frame.expect_drop = expect_drop;
    frame.overflowed = 1'b0;
    frame.check_shown = exact;
    frame.expected_shown = frame.release_cycle;
    frame.seen = 1'b0;
    frame.lost = 1'b0;
    frame.posted = cycle;
    frame.header = '{
        start_time: {$urandom, $urandom},
        cfo: CFO_W'($urandom),
        frac: 8'($urandom),
        quality: quality_t'($urandom),
        frame_count: FRAME_COUNT_W'(frame.number),
        epoch: EPOCH_W'(frame.epoch),
        far_lost: 1'b0,
        reserved: '0
    };
    if (release_reset) rst_n = 1'b1;
    release_reset = 1'b0;
    ft_out_header_valid = 1'b1;
    ft_out_header = '{
        stream: STREAM_W'(stream),
        release_cycle: frame.release_cycle,
        late: late,
        header: frame.header
    };
    frames.push_back(frame);
    if (expect_drop) stale_expected++;
    @(negedge clk);
    ft_out_header_valid = 1'b0;
  endtask

  // A SYMBOL record of the given frame, by default that of the stream's
  // latest FRAME shown
  function automatic int make_record(int stream, record_fate_e fate = FATE_KEEP, int epoch = -1,
                                     int frame = -1);
    record_t record;
    symbol_header_t symbol;
    record.stream = stream;
    record.frame = (frame < 0) ? shown_frame[stream] : frame;
    record.fate = fate;
    record.sent = 1'b0;
    record.resolved = 1'b0;
    record.replaced = 1'b0;
    record.taken = 1'b0;
    record.lost = 1'b0;
    for (int b = 0; b < RECORD_BEATS; b++) begin
      record.beats[b] = '{
          stream: STREAM_W'(stream),
          epoch: EPOCH_W'((epoch < 0) ? int'(sched_all_epoch[stream]) : epoch),
          kind: (b == 0) ? REC_SYMBOL : REC_DATA,
          last: b == RECORD_BEATS - 1,
          data: {$urandom, $urandom, $urandom, $urandom}
      };
    end
    symbol = symbol_header_t'(record.beats[0].data);
    symbol.frame_count = FRAME_COUNT_W'(record.frame);
    record.beats[0].data = symbol;
    records.push_back(record);
    return records.size() - 1;
  endfunction

  // Beats of a made record, one every cycle or every other cycle
  task automatic drive_record(int index, bit sparse);
    for (int b = 0; b < RECORD_BEATS; b++) begin
      @(negedge clk);
      if (b == 0) begin
        records[index].sent = 1'b1;
        records[index].arrival = sched_all_cycle;
      end
      chan_out_valid = 1'b1;
      chan_out_beat  = records[index].beats[b];
      if (sparse && b != RECORD_BEATS - 1) begin
        @(negedge clk);
        chan_out_valid = 1'b0;
      end
    end
    @(negedge clk);
    chan_out_valid = 1'b0;
  endtask

  task automatic send_record(int stream, bit sparse, record_fate_e fate = FATE_KEEP, int epoch = -1,
                             int frame = -1);
    drive_record(make_record(stream, fate, epoch, frame), sparse);
  endtask

  // Header of a made record reaching the buffer in the given cycle
  task automatic drive_record_at(int index, logic [CYCLE_W-1:0] arrival);
    do @(negedge clk); while (sched_all_cycle != arrival - 1'b1);
    drive_record(index, 1'b0);
  endtask

  // Part of a record, cut off by a reset
  task automatic send_record_part(int stream, int beats);
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      chan_out_valid = 1'b1;
      chan_out_beat = '{
          stream: STREAM_W'(stream),
          epoch: sched_all_epoch[stream],
          kind: (b == 0) ? REC_SYMBOL : REC_DATA,
          last: 1'b0,
          data: {$urandom, $urandom, $urandom, $urandom}
      };
    end
  endtask

  // Reset in mid-traffic. Whatever was buffered is gone, and the next
  // header may arrive in the first cycle after the reset.
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n          = 1'b0;
    chan_out_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (m_axis_tvalid || out_regs_busy) fail("active in reset");
    foreach (frames[i]) begin
      if (!frames[i].seen) frames[i].lost = 1'b1;
    end
    foreach (records[i]) begin
      if (!records[i].taken) records[i].lost = 1'b1;
    end
    foreach (found_frames[s]) begin
      found_frames[s] = 0;
      shown_frame[s]  = NO_FRAME;
    end
    expected.delete();
    unexpected    = 1'b0;
    data_beat     = -1;
    beat_new      = 1'b1;
    release_reset = 1'b1;
  endtask

  // Stall the sink behind a FRAME of another stream, so that no head can be
  // loaded until the sink is released
  task automatic block_output(int stream);
    ready_mode = READY_LOW;
    post_header(stream, 4, 1'b0, 1'b1, 1'b0);
    repeat (8) @(negedge clk);
  endtask

  // Order of accepted FRAMEs since the mark, as indices into frames
  task automatic check_order(int first, int order[$], string what);
    int got[$];
    got = accept_order[first:$];
    check(got.size() == order.size(), $sformatf(
          "%s: %0d FRAMEs accepted, %0d expected", what, got.size(), order.size()));
    for (int i = 0; i < order.size() && i < got.size(); i++) begin
      check(got[i] == order[i], $sformatf(
            "%s: FRAME %0d accepted was stream %0d, expected stream %0d",
            what,
            i,
            frames[got[i]].stream,
            frames[order[i]].stream
            ));
    end
  endtask

  task automatic wait_idle();
    do @(negedge clk); while (out_regs_busy || chan_out_valid);
    repeat (4) @(negedge clk);
  endtask

  // Monitor: records in order, headers once and on time
  always @(posedge clk) begin
    if (rst_n) begin
      beat_new <= !(m_axis_tvalid && !m_axis_tready);
      if (m_axis_tvalid && m_axis_tuser == REC_FRAME && beat_new) begin
        note_frame_shown();
      end
      foreach (records[i]) begin
        if (records[i].sent && !records[i].resolved && !records[i].lost && cycle_offset(
                sched_all_cycle, records[i].arrival
            ) >= 1) begin
          resolve_record(i);
        end
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tuser == REC_FRAME) begin
          note_frame_accepted();
        end else begin
          note_data_beat();
        end
      end
      check(
          out_win_header_sent.valid == (m_axis_tvalid && m_axis_tready
                                          && m_axis_tuser == REC_FRAME),
          "header sent event");
      if (out_regs_count[CNT_DROPPED].valid) begin
        dropped_counted++;
        dropped_events.push_back('{cycle: cycle, stream: int'(out_regs_count[CNT_DROPPED].stream)
                                 });
      end
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (out_regs_count[c].valid) begin
          count_log.push_back('{cycle: cycle, counter: counter_e'(c),
                              stream: int'(out_regs_count[c].stream)});
        end
      end
      if (out_regs_count[CNT_STALE].valid) stale_counted++;
      if (out_regs_count[CNT_STALLED].valid) stalled_counted++;
      if (out_regs_count[CNT_FRAMES].valid) frames_counted++;
      if (out_regs_count[CNT_SYMBOLS].valid) symbols_counted++;
    end
  end

  // A record header that reached the buffer in cycle t is settled in cycle
  // t + 1, once every FRAME first shown by then is known
  task automatic resolve_record(int index);
    record_t record;
    record = records[index];
    records[index].resolved = 1'b1;
    if (record.fate == FATE_STALE) begin
      stale_expected++;
    end else if (shown_frame[record.stream] > record.frame) begin
      records[index].replaced = 1'b1;
      replaced_records++;
    end else if (record.fate == FATE_NO_ROOM) begin
      dropped_expected++;
    end else begin
      expected.push_back(index);
    end
  endtask

  // Kept records of the stream that reached the buffer two or more cycles
  // before the FRAME is shown must have left two cycles before it
  task automatic check_records_ahead(int stream);
    foreach (records[i]) begin
      if (records[i].stream == stream && records[i].resolved && !records[i].lost
          && !records[i].replaced && records[i].fate == FATE_KEEP
          && cycle_offset(
              sched_all_cycle, records[i].arrival
          ) >= 2) begin
        check(records[i].taken && cycle_offset(sched_all_cycle, records[i].finished) >= 2,
              $sformatf("stream %0d FRAME shown ahead of its earlier record", stream));
      end
    end
  endtask

  task automatic note_frame_shown();
    for (int i = 0; i < frames.size(); i++) begin
      if (!frames[i].seen && !frames[i].lost && frames[i].stream == int'(m_axis_tid)
          && !frames[i].expect_drop && !frames[i].overflowed) begin
        frames[i].shown = sched_all_cycle;
        check_records_ahead(frames[i].stream);
        if (frames[i].number > shown_frame[frames[i].stream]) begin
          shown_frame[frames[i].stream] = frames[i].number;
        end
        check(cycle_offset(sched_all_cycle, frames[i].release_cycle) >= 0, $sformatf(
              "stream %0d header %0d cycles before its release",
              frames[i].stream,
              cycle_offset(
                  frames[i].release_cycle, sched_all_cycle
              )
              ));
        if (frames[i].check_shown) begin
          check(sched_all_cycle == frames[i].expected_shown, $sformatf(
                "stream %0d header shown %0d cycles after its expected cycle",
                frames[i].stream,
                cycle_offset(
                    sched_all_cycle, frames[i].expected_shown
                )
                ));
        end
        return;
      end
    end
    check(0, $sformatf("FRAME beat of stream %0d nobody posted", m_axis_tid));
  endtask

  task automatic note_frame_accepted();
    for (int i = 0; i < frames.size(); i++) begin
      if (!frames[i].seen && !frames[i].lost && frames[i].stream == int'(m_axis_tid)
          && !frames[i].expect_drop && !frames[i].overflowed) begin
        frames[i].seen = 1'b1;
        frames[i].accepted = sched_all_cycle;
        frames_seen++;
        accept_order.push_back(i);
        check(m_axis_tdata == frames[i].header, "FRAME header contents");
        check(m_axis_tlast, "tlast on a FRAME beat");
        check(
            out_win_header_sent.stream == m_axis_tid
              && out_win_header_sent.epoch == EPOCH_W'(frames[i].epoch)
              && out_win_header_sent.frame == frames[i].header.frame_count,
            "header sent fields");
        if (!frames[i].late && sched_all_cycle != frames[i].release_cycle) stalled_expected++;
        if (data_beat >= 0) begin
          check(records[current].stream != int'(m_axis_tid), "FRAME inside own record");
        end
        if (order_check && last_frame_stream >= 0) begin
          check(cycle_offset(frames[i].release_cycle, last_frame_release
                ) > 0 || (frames[i].release_cycle == last_frame_release &&
                          frames[i].stream > last_frame_stream),
                "header order");
        end
        last_frame_release = frames[i].release_cycle;
        last_frame_stream  = frames[i].stream;
        return;
      end
    end
    check(0, "accepted FRAME beat nobody posted");
  endtask

  task automatic note_data_beat();
    if (unexpected) begin
      unexpected = !m_axis_tlast;
      return;
    end
    if (data_beat < 0) begin
      if (expected.size() == 0) begin
        check(0, $sformatf(
              "record of stream %0d frame %0d nobody expected",
              m_axis_tid,
              m_axis_tdata[FRAME_COUNT_W-1:0]
              ));
        unexpected = !m_axis_tlast;
        return;
      end
      current   = expected.pop_front();
      data_beat = 0;
      check(records[current].frame >= shown_frame[records[current].stream], $sformatf(
            "stream %0d record of frame %0d after the FRAME of frame %0d",
            records[current].stream,
            records[current].frame,
            shown_frame[records[current].stream]
            ));
    end
    check(
        m_axis_tdata == records[current].beats[data_beat].data
          && m_axis_tid == STREAM_W'(records[current].stream)
          && m_axis_tuser == records[current].beats[data_beat].kind
          && m_axis_tlast == records[current].beats[data_beat].last,
        $sformatf("record of stream %0d beat %0d", records[current].stream, data_beat));
    data_beat++;
    if (data_beat == RECORD_BEATS) begin
      records[current].taken = 1'b1;
      records[current].finished = sched_all_cycle;
      data_beat = -1;
      records_seen++;
    end
  endtask

  // Events of one counter for a stream since a cycle mark
  function automatic int record_events(int stream, longint mark, counter_e counter);
    int events = 0;
    foreach (count_log[i]) begin
      if (count_log[i].cycle >= mark && count_log[i].stream == stream
          && count_log[i].counter == counter)
        events++;
    end
    return events;
  endfunction

  // SYMBOLS, DROPPED and STALE events for a stream since a cycle mark
  function automatic int any_record_events(int stream, longint mark);
    return record_events(stream, mark, CNT_SYMBOLS) + record_events(stream, mark, CNT_DROPPED) +
        record_events(stream, mark, CNT_STALE);
  endfunction

  initial begin
    rst_n               = 1'b0;
    ft_out_header_valid = 1'b0;
    ft_out_header       = '0;
    chan_out_valid      = 1'b0;
    chan_out_beat       = '0;
    m_axis_tready       = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) sched_all_epoch[s] = EPOCH_W'(s % 16);
    foreach (found_frames[s]) begin
      found_frames[s] = 0;
      shown_frame[s]  = NO_FRAME;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (m_axis_tvalid || out_regs_busy) fail("active after reset");

    // Exact release with tready high, during another stream's record and
    // with two headers due in consecutive cycles
    ready_mode = READY_HIGH;
    fork
      send_record(20, 1'b1);
      begin
        post_header(0, 40, 1'b0, 1'b1, 1'b0);
        post_header(1, 60, 1'b0, 1'b1, 1'b0);
        post_header(2, 60, 1'b0, 1'b1, 1'b0);
        post_header(3, 90, 1'b0, 1'b1, 1'b0);
        post_header(4, 12, 1'b0, 1'b1, 1'b0);
      end
    join
    wait_idle();

    // A header due while its own stream's record is stalled must wait
    ready_mode = READY_LOW;
    send_record(5, 1'b0);
    post_header(5, 10, 1'b0, 1'b0, 1'b0);
    repeat (40) @(negedge clk);
    check(frames[$].seen == 1'b0, "header passed its own stalled record");
    ready_mode = READY_HIGH;
    wait_idle();
    check(frames[$].seen, "header after its own record");

    // Random tready, headers due in consecutive cycles among records
    ready_mode = READY_RANDOM;
    order_check = 1'b1;
    last_frame_stream = -1;
    fork
      begin
        send_record(7, 1'b0);
        send_record(8, 1'b1);
        send_record(7, 1'b0);
      end
      begin
        repeat (30) @(negedge clk);
        for (int s = 10; s < 16; s++) begin
          post_header(s, 80 - (s - 10), 1'b0, 1'b0, 1'b0);
        end
        post_header(16, 74, 1'b0, 1'b0, 1'b0);
      end
    join
    wait_idle();
    order_check = 1'b0;

    // A full buffer drops the whole record, later records still fit
    ready_mode  = READY_LOW;
    for (int r = 0; r < 5; r++) send_record(21 + r, 1'b0);
    send_record(26, 1'b0, FATE_NO_ROOM);
    repeat (10) @(negedge clk);
    ready_mode = READY_HIGH;
    repeat (120) @(negedge clk);
    send_record(27, 1'b0);
    wait_idle();

    // Stale records and headers are dropped and counted
    send_record(3, 1'b0, FATE_STALE, int'(sched_all_epoch[3]) + 1);
    post_header(6, 30, 1'b0, 1'b0, 1'b1, int'(sched_all_epoch[6]) + 1);
    post_header(9, 400, 1'b0, 1'b0, 1'b1);
    repeat (10) @(negedge clk);
    sched_all_epoch[9] = sched_all_epoch[9] + 1'b1;
    repeat (100) @(negedge clk);

    // A late header goes out at once and is not counted as stalled
    post_header(12, -20, 1'b1, 1'b0, 1'b0);
    wait_idle();
    ready_mode = READY_RANDOM;
    for (int r = 0; r < 6; r++) begin
      fork
        send_record(r, r[0]);
        post_header(28 + (r % 4), 50 + 10 * r, 1'b0, 1'b0, 1'b0);
      join
      wait_idle();
    end
    ready_mode = READY_HIGH;
    wait_idle();

    // Two and then three FRAMEs of one stream waiting together, with another
    // stream's FRAME between them. Each is shown exactly at its release cycle.
    ready_mode = READY_HIGH;
    post_header(3, 40, 1'b0, 1'b1, 1'b0);
    post_header(3, 40, 1'b0, 1'b1, 1'b0);
    wait_idle();
    post_header(4, 50, 1'b0, 1'b1, 1'b0);
    post_header(4, 50, 1'b0, 1'b1, 1'b0);
    post_header(4, 50, 1'b0, 1'b1, 1'b0);
    post_header(6, 47, 1'b0, 1'b1, 1'b0);
    wait_idle();

    // Releases one cycle apart: the second becomes due two cycles after the
    // first is shown, so one cycle after its own release
    post_header(7, 40, 1'b0, 1'b1, 1'b0);
    post_header(7, 39, 1'b0, 1'b0, 1'b0);
    frames[$].check_shown = 1'b1;
    frames[$].expected_shown = frames[$-1].release_cycle + CYCLE_W'(2);
    wait_idle();

    // A late FRAME is not shown before its release cycle, and one whose
    // release has passed is shown two cycles after it arrived
    post_header(13, 5, 1'b1, 1'b1, 1'b0);
    wait_idle();
    post_header(13, 2, 1'b1, 1'b1, 1'b0);
    wait_idle();
    post_header(13, -3, 1'b1, 1'b0, 1'b0);
    frames[$].check_shown = 1'b1;
    frames[$].expected_shown = frames[$].release_cycle + CYCLE_W'(5);
    wait_idle();

    // Stalled sink: the heads leave in the order they became due, then by
    // stream. The second FRAME of stream 9 reaches its slot only when the
    // first leaves, long after its release, so it goes behind every FRAME
    // already due.
    begin
      int mark;
      int order[$];
      mark = accept_order.size();
      block_output(0);
      order.push_back(frames.size() - 1);
      post_header(9, 30, 1'b0, 1'b0, 1'b0);
      order.push_back(frames.size() - 1);
      post_header(9, 30, 1'b0, 1'b0, 1'b0);
      post_header(11, 28, 1'b0, 1'b0, 1'b0);
      post_header(2, 26, 1'b0, 1'b0, 1'b0);
      post_header(1, 30, 1'b0, 1'b0, 1'b0);
      order.push_back(frames.size() - 2);
      order.push_back(frames.size() - 3);
      order.push_back(frames.size() - 1);
      order.push_back(frames.size() - 4);
      repeat (60) @(negedge clk);
      check(accept_order.size() == mark, "FRAME accepted with the sink stalled");
      ready_mode = READY_HIGH;
      wait_idle();
      check_order(mark, order, "stalled sink");
    end

    // A fifth FRAME of a stream while four wait: the fourth is lost and
    // counted in DROPPED
    begin
      int mark;
      int order [$];
      int drops;
      mark  = accept_order.size();
      drops = dropped_events.size();
      block_output(22);
      order.push_back(frames.size() - 1);
      for (int k = 0; k < 5; k++) begin
        post_header(14, 20, 1'b0, 1'b0, 1'b0);
        if (k != 3) order.push_back(frames.size() - 1);
      end
      frames[$-1].overflowed = 1'b1;
      dropped_expected++;
      repeat (10) @(negedge clk);
      check(dropped_events.size() == drops + 1 && dropped_events[$].stream == 14,
            "lost FRAME not counted in DROPPED");
      ready_mode = READY_HIGH;
      wait_idle();
      check_order(mark, order, "fifth FRAME");
    end

    // The same with a record dropped at its header in the arrival cycle of
    // the fifth FRAME. The FRAME's DROPPED event follows one cycle later.
    begin
      int mark;
      int order [$];
      int drops;
      mark  = accept_order.size();
      drops = dropped_events.size();
      block_output(23);
      order.push_back(frames.size() - 1);
      for (int r = 0; r < 5; r++) send_record(24 + r % 4, 1'b0);
      for (int k = 0; k < 4; k++) begin
        post_header(15, 20, 1'b0, 1'b0, 1'b0);
        if (k != 3) order.push_back(frames.size() - 1);
      end
      fork
        send_record(29, 1'b0, FATE_NO_ROOM);
        post_header(15, 20, 1'b0, 1'b0, 1'b0);
      join
      order.push_back(frames.size() - 1);
      frames[$-1].overflowed = 1'b1;
      dropped_expected++;
      repeat (10) @(negedge clk);
      check(dropped_events.size() == drops + 2, "DROPPED events of a record and a FRAME");
      if (dropped_events.size() == drops + 2) begin
        check(
            dropped_events[drops].stream == 29 && dropped_events[drops+1].stream == 15 &&
                  dropped_events[drops+1].cycle == dropped_events[drops].cycle + 1,
            "FRAME's DROPPED event not one cycle after the record's");
      end
      ready_mode = READY_HIGH;
      wait_idle();
      check_order(mark, order, "fifth FRAME with a record drop");
    end

    // A restart with FRAMEs queued: each is discarded and counted as stale,
    // and the next FRAME of the new epoch leaves on time
    post_header(17, 300, 1'b0, 1'b0, 1'b1);
    post_header(17, 300, 1'b0, 1'b0, 1'b1);
    post_header(17, 300, 1'b0, 1'b0, 1'b1);
    repeat (10) @(negedge clk);
    sched_all_epoch[17] = sched_all_epoch[17] + 1'b1;
    repeat (200) @(negedge clk);
    check(!out_regs_busy, "stale FRAMEs still held after the restart");
    post_header(17, 30, 1'b0, 1'b1, 1'b0);
    wait_idle();

    // Records of a replaced frame, each case on its own stream after one
    // FRAME has left
    ready_mode = READY_HIGH;
    begin
      int     stream;
      int     previous;
      int     record;
      int     frame;
      longint mark;

      // Previous frame after the new FRAME has left, then the new frame's own
      stream = 8;
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      send_record(stream, 1'b0);
      previous = shown_frame[stream];
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      mark = cycle;
      send_record(stream, 1'b1, FATE_KEEP, -1, previous);
      wait_idle();
      check(any_record_events(stream, mark) == 0, "count event for a record of a replaced frame");
      mark = cycle;
      send_record(stream, 1'b0);
      wait_idle();
      check(record_events(stream, mark, CNT_SYMBOLS) == 1, "new frame's own record not counted");

      // Header in the cycle the new FRAME is loaded, one before its release
      stream = 9;
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      send_record(stream, 1'b0);
      wait_idle();
      previous = shown_frame[stream];
      post_header(stream, 30, 1'b0, 1'b1, 1'b0);
      mark   = cycle;
      record = make_record(stream, FATE_KEEP, -1, previous);
      drive_record_at(record, frames[$].release_cycle - 1'b1);
      wait_idle();
      check(any_record_events(stream, mark) == 0,
            "count event for a record met by its new FRAME's load");
      send_record(stream, 1'b1);
      wait_idle();

      // One cycle earlier the record is kept, and the FRAME waits behind it
      stream = 10;
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      previous = shown_frame[stream];
      post_header(stream, 30, 1'b0, 1'b0, 1'b0);
      frame  = frames.size() - 1;
      record = make_record(stream, FATE_KEEP, -1, previous);
      drive_record_at(record, frames[frame].release_cycle - CYCLE_W'(2));
      wait_idle();
      check(
          records[record].taken && frames[frame].seen
              && frames[frame].shown == records[record].finished + CYCLE_W'(2),
          $sformatf(
          "FRAME behind a record shown %0d cycles after its last beat",
          cycle_offset(
              frames[frame].shown, records[record].finished
          )
          ));

      // New FRAME shown and held by a stalled sink
      stream = 11;
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      previous   = shown_frame[stream];
      ready_mode = READY_LOW;
      post_header(stream, 12, 1'b0, 1'b1, 1'b0);
      frame = frames.size() - 1;
      repeat (20) @(negedge clk);
      mark = cycle;
      send_record(stream, 1'b0, FATE_KEEP, -1, previous);
      repeat (10) @(negedge clk);
      check(
          !frames[frame].seen && m_axis_tvalid && m_axis_tid == STREAM_W'(stream)
              && m_axis_tuser == REC_FRAME,
          "new FRAME not held on the bus");
      ready_mode = READY_HIGH;
      wait_idle();
      check(any_record_events(stream, mark) == 0,
            "count event for a record behind a stalled FRAME");

      // Stale as well as replaced: counted in STALE
      stream = 12;
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      previous = shown_frame[stream];
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      mark = cycle;
      send_record(stream, 1'b0, FATE_STALE, int'(sched_all_epoch[stream]) + 1, previous);
      wait_idle();
      check(record_events(stream, mark, CNT_STALE) == 1 && any_record_events(stream, mark) == 1,
            "stale record of a replaced frame not counted in STALE");

      // Replaced and without room: not counted in DROPPED, while a record
      // of another stream behind it still is
      stream = 13;
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      previous = shown_frame[stream];
      post_header(stream, 20, 1'b0, 1'b1, 1'b0);
      wait_idle();
      ready_mode = READY_LOW;
      for (int r = 0; r < 5; r++) send_record(21 + r, 1'b0);
      mark = cycle;
      send_record(stream, 1'b0, FATE_NO_ROOM, -1, previous);
      send_record(26, 1'b0, FATE_NO_ROOM);
      repeat (10) @(negedge clk);
      check(record_events(stream, mark, CNT_DROPPED) == 0,
            "record of a replaced frame counted in DROPPED");
      check(record_events(26, mark, CNT_DROPPED) == 1, "record without room not dropped");
      ready_mode = READY_HIGH;
      wait_idle();
      send_record(stream, 1'b0);
      wait_idle();
    end

    // Random records of the previous frame around a new FRAME, with a
    // record of the new frame after it and random backpressure
    ready_mode = READY_RANDOM;
    for (int k = 0; k < 40; k++) begin
      int stream;
      int previous;
      int lead;
      stream = int'($urandom_range(0, NUM_STREAMS - 1));
      if (found_frames[stream] != shown_frame[stream] + 1) begin
        post_header(stream, 20, 1'b0, 1'b0, 1'b0);
        wait_idle();
      end
      previous = shown_frame[stream];
      lead = int'($urandom_range(12, 60));
      fork
        post_header(stream, lead, 1'b0, 1'b0, 1'b0);
        begin
          repeat ($urandom_range(0, lead + 10)) @(negedge clk);
          send_record(stream, $urandom_range(0, 1), FATE_KEEP, -1, previous);
          if ($urandom_range(0, 1)) begin
            repeat ($urandom_range(0, 8)) @(negedge clk);
            send_record(stream, $urandom_range(0, 1), FATE_KEEP, -1, previous);
          end
        end
      join
      wait_idle();
      if ($urandom_range(0, 1)) send_record(stream, 1'b0);
    end
    ready_mode = READY_HIGH;
    wait_idle();

    // Reset during a record and with a header pending
    ready_mode = READY_LOW;
    fork
      send_record(18, 1'b0);
      post_header(19, 200, 1'b0, 1'b0, 1'b0);
    join
    send_record_part(4, 40);
    reset_in_traffic();
    ready_mode = READY_HIGH;
    fork
      post_header(2, 30, 1'b0, 1'b1, 1'b0);
      begin
        @(negedge clk);
        send_record(6, 1'b1);
      end
    join
    wait_idle();

    foreach (frames[i]) begin
      if (!frames[i].expect_drop && !frames[i].lost)
        check(frames[i].seen, $sformatf("header of stream %0d lost", frames[i].stream));
    end
    check(expected.size() == 0 && data_beat == -1, "records missing at the end");
    check(dropped_counted == dropped_expected, $sformatf(
          "CNT_DROPPED %0d against %0d", dropped_counted, dropped_expected));
    check(stale_counted == stale_expected, $sformatf(
          "CNT_STALE %0d against %0d", stale_counted, stale_expected));
    check(stalled_counted == stalled_expected, $sformatf(
          "CNT_STALLED %0d against %0d", stalled_counted, stalled_expected));
    check(stalled_expected > 0, "no stalled header exercised");
    check(frames_counted == frames_seen, $sformatf(
          "CNT_FRAMES %0d against %0d FRAMEs sent", frames_counted, frames_seen));
    check(symbols_counted == records_seen, $sformatf(
          "CNT_SYMBOLS %0d against %0d SYMBOL records sent", symbols_counted, records_seen));
    check(replaced_records > 0, "no record of a replaced frame exercised");
    $display("records %0d, headers %0d, stalled %0d, dropped %0d, stale %0d, replaced %0d",
             records_seen, frames_seen, stalled_counted, dropped_counted, stale_counted,
             replaced_records);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    $display("PASS: %s", TEST_NAME);
    $finish;
  end

endmodule
