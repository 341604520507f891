// Formal harness for fmg_out_buf
//
// The equalizer side sends well-formed records (a SYMBOL header, then
// RECORD_DATA data beats of the same stream and epoch, the last with its
// flag) at any rate, and the sink stalls at random. FRAME headers come at
// most every other cycle for any stream, with the stream's current epoch,
// the engine's frame count and any release cycle, so several of one stream
// can wait together. We keep a small model of the FRAMEs waiting per stream
// and check every FRAME beat, departure event and FRAME count event against
// it. We rebuild the records on the bus to check their framing, and check
// each SYMBOL record shown against the records the buffer should have kept.
module fmg_out_buf_formal
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 2,
    parameter bit RECORDS = 1'b1,
    parameter bit FRAMES = 1'b1,
    parameter int unsigned RECORD_DATA = NUM_USED / 2,
    parameter int unsigned CHECKED_DATA_W = OUT_DATA_W
) (
    input logic clk,

    input logic          [  CYCLE_W-1:0]              start_cycle,
    input logic          [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,
    input logic                                       ft_out_header_valid,
    input header_entry_t                              ft_out_header,
    input logic                                       chan_out_valid,
    input record_beat_t                               chan_out_beat,
    input logic                                       m_axis_tready,
    input logic                                       pick_header,
    input logic                                       pick_record
);

  localparam int unsigned BEAT_W = $clog2(RECORD_DATA + 1);
  localparam int unsigned FIFO_DEPTH = 512;
  localparam int unsigned MAX_WAITING = 4;
  localparam int unsigned WAITING_W = 3;
  localparam int unsigned RECORD_SEQ_W = 5;
  localparam logic [CYCLE_W-1:0] DUE_WINDOW = CYCLE_W'(DECISION_LATENCY);

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Free-running cycle stamp from an arbitrary start
  logic [CYCLE_W-1:0] cycle_q;
  logic [CYCLE_W-1:0] sched_all_cycle;

  always_ff @(posedge clk) begin
    cycle_q <= sched_all_cycle + 1'b1;
  end

  assign sched_all_cycle = started_q ? cycle_q : start_cycle;

  // Design under test
  frame_sent_t                  out_win_header_sent;
  logic                         m_axis_tvalid;
  logic        [OUT_DATA_W-1:0] m_axis_tdata;
  logic        [  STREAM_W-1:0] m_axis_tid;
  record_e                      m_axis_tuser;
  logic                         m_axis_tlast;
  logic                         out_regs_busy;
  count_bus_t                   out_regs_count;

  fmg_out_buf #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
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

  // Records from the equalizer
  logic                in_record_q;
  logic [  BEAT_W-1:0] in_beats_q;
  logic [STREAM_W-1:0] in_stream_q;
  logic [ EPOCH_W-1:0] in_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_record_q <= 1'b0;
      in_beats_q  <= '0;
    end else if (chan_out_valid) begin
      in_record_q <= !in_record_q || !chan_out_beat.last;
      in_beats_q  <= in_record_q ? in_beats_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (chan_out_valid && !in_record_q) begin
      in_stream_q <= chan_out_beat.stream;
      in_epoch_q  <= chan_out_beat.epoch;
    end
  end

  m_data_beat :
  assume property (@(posedge clk) !rst_n || !chan_out_valid || !in_record_q ||
      (chan_out_beat.kind == REC_DATA && chan_out_beat.stream == in_stream_q &&
       chan_out_beat.epoch == in_epoch_q &&
       chan_out_beat.last == (in_beats_q == BEAT_W'(RECORD_DATA - 1))));

  m_symbol_beat :
  assume property (@(posedge clk) !rst_n || !chan_out_valid || in_record_q ||
      (chan_out_beat.kind == REC_SYMBOL && !chan_out_beat.last &&
       32'(chan_out_beat.stream) < NUM_STREAMS));

  // FRAME headers as the engine sends them: at most every other cycle, for a
  // live stream, in its current epoch, with the stream's next frame count
  // and a release cycle at most DECISION_LATENCY ahead or already passed
  logic                     header_valid_q;
  logic [FRAME_COUNT_W-1:0] next_frame_q   [NUM_STREAMS];
  logic [      CYCLE_W-1:0] release_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_q <= 1'b0;
    end else begin
      header_valid_q <= ft_out_header_valid;
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_frame_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_frame_q[s] <= '0;
      end else if (ft_out_header_valid && ft_out_header.stream == STREAM_W'(s)) begin
        next_frame_q[s] <= next_frame_q[s] + 1'b1;
      end
    end
  end

  assign release_ahead = ft_out_header.release_cycle - sched_all_cycle;

  m_header_spacing :
  assume property (@(posedge clk) !rst_n || !(ft_out_header_valid && header_valid_q));

  m_header_fields :
  assume property (@(posedge clk) !rst_n || !ft_out_header_valid ||
      (32'(ft_out_header.stream) < NUM_STREAMS &&
       ft_out_header.header.epoch == sched_all_epoch[ft_out_header.stream] &&
       ft_out_header.header.frame_count == next_frame_q[ft_out_header.stream] &&
       (release_ahead <= DUE_WINDOW || release_ahead[CYCLE_W-1])));

  // AXI4-Stream handshake
  logic                     hold_q;
  logic    [OUT_DATA_W-1:0] tdata_q;
  logic    [  STREAM_W-1:0] tid_q;
  record_e                  tuser_q;
  logic                     tlast_q;
  logic                     accepted;

  assign accepted = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= m_axis_tvalid && !m_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    tdata_q <= m_axis_tdata;
    tid_q   <= m_axis_tid;
    tuser_q <= m_axis_tuser;
    tlast_q <= m_axis_tlast;
  end

  a_hold :
  assert property (@(posedge clk) !rst_n || !hold_q || (m_axis_tvalid && m_axis_tdata == tdata_q &&
      m_axis_tid == tid_q && m_axis_tuser == tuser_q && m_axis_tlast == tlast_q));

  // Buffer bounds
  a_fifo_bound :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.fifo_count_q) <= FIFO_DEPTH);

  a_prefetch_bound :
  assert property (@(posedge clk) !rst_n ||
      32'(u_dut.prefetch_count_q) + 32'(u_dut.fifo_read_pending_q) <= 2);

  // A record taken in always has room for the rest of its beats
  a_input_count :
  assert property (@(posedge clk) !rst_n || !in_record_q || 32'(in_beats_q) < RECORD_DATA);

  a_room_for_record :
  assert property (@(posedge clk) !rst_n || !u_dut.accepting_q || (in_record_q &&
      32'(u_dut.fifo_count_q) + RECORD_DATA - 32'(in_beats_q) <= FIFO_DEPTH));

  // Frame tag of the latest FRAME first shown per stream, 0 from reset
  logic                       frame_shown;
  frame_header_t              shown_header;
  frame_tag_t                 frame_tag_q       [NUM_STREAMS];
  frame_tag_t                 frame_tag_now     [NUM_STREAMS];

  assign frame_shown = rst_n && m_axis_tvalid && !hold_q && (m_axis_tuser == REC_FRAME);
  assign shown_header = frame_header_t'(m_axis_tdata);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_frame_tag
    assign frame_tag_now[s] = (frame_shown && m_axis_tid == STREAM_W'(s))
        ? shown_header.frame_count[FRAME_TAG_W-1:0] : frame_tag_q[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_tag_q[s] <= '0;
      end else begin
        frame_tag_q[s] <= frame_tag_now[s];
      end
    end
  end

  // Record headers, judged a cycle late. A header that reaches the buffer in
  // cycle t is discarded if its frame tag is not the stream's tag in cycle t,
  // or if a FRAME of its stream is first shown in cycle t + 1.
  symbol_header_t             record_symbol;
  logic                       record_header;
  logic                       record_stale;
  logic                       record_current;
  logic                       pending_q;
  logic        [STREAM_W-1:0] pending_stream_q;
  frame_tag_t                 pending_tag_q;
  frame_tag_t                 pending_latest_q;
  logic                       record_discarded;
  logic                       record_kept;

  assign record_symbol = symbol_header_t'(chan_out_beat.data);
  assign record_header = rst_n && chan_out_valid && !in_record_q;
  assign record_stale = record_header
      && (chan_out_beat.epoch != sched_all_epoch[chan_out_beat.stream]);
  assign record_current = record_header && !record_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= record_current;
    end
  end

  always_ff @(posedge clk) begin
    pending_stream_q <= chan_out_beat.stream;
    pending_tag_q    <= record_symbol.frame_count[FRAME_TAG_W-1:0];
    pending_latest_q <= frame_tag_now[chan_out_beat.stream];
  end

  assign record_discarded = pending_q && ((pending_tag_q != pending_latest_q)
      || (frame_shown && m_axis_tid == pending_stream_q));
  assign record_kept = pending_q && !record_discarded;

  // Records of each stream kept, up to the header of cycle t - 1
  logic [RECORD_SEQ_W-1:0] records_in_q  [NUM_STREAMS];
  logic [RECORD_SEQ_W-1:0] records_kept  [NUM_STREAMS];

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_records_in
    assign records_kept[s] = records_in_q[s]
        + RECORD_SEQ_W'(record_kept && pending_stream_q == STREAM_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        records_in_q[s] <= '0;
      end else begin
        records_in_q[s] <= records_kept[s];
      end
    end
  end

  if (RECORDS) begin : g_records
    // Records rebuilt on the bus
    logic                out_record_q;
    logic [  BEAT_W-1:0] out_beats_q;
    logic [STREAM_W-1:0] out_stream_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_record_q <= 1'b0;
        out_beats_q  <= '0;
        out_stream_q <= '0;
      end else if (accepted) begin
        if (m_axis_tuser == REC_SYMBOL) begin
          out_record_q <= 1'b1;
          out_beats_q  <= '0;
          out_stream_q <= m_axis_tid;
        end else if (m_axis_tuser == REC_DATA) begin
          out_record_q <= !m_axis_tlast;
          out_beats_q  <= out_beats_q + 1'b1;
        end
      end
    end

    // Record framing
    a_known_type :
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != record_e'(2'd3));

    a_frame_last :
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != REC_FRAME ||
        m_axis_tlast);

    a_symbol_not_last :
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != REC_SYMBOL ||
        !m_axis_tlast);

    a_symbol_outside_record :
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != REC_SYMBOL ||
        !out_record_q);

    a_data_inside_record :
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != REC_DATA ||
        (out_record_q && m_axis_tid == out_stream_q));

    a_record_length :
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != REC_DATA ||
        m_axis_tlast == (out_beats_q == BEAT_W'(RECORD_DATA - 1)));

    a_frame_other_stream :
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != REC_FRAME ||
        !out_record_q || m_axis_tid != out_stream_q);

    c_frame_inside_record :
    cover property (@(posedge clk) rst_n && accepted && m_axis_tuser == REC_FRAME && out_record_q);

    c_stall_in_record :
    cover property (@(posedge clk) rst_n && hold_q && out_record_q && out_beats_q == BEAT_W'(1));

    // SYMBOL headers and counts per stream
    symbol_header_t                    shown_symbol;
    count_event_t                      symbols_event;
    logic           [NUM_STREAMS-1:0]  record_done;
    logic           [RECORD_SEQ_W-1:0] headers_out_q    [NUM_STREAMS];
    logic           [RECORD_SEQ_W-1:0] records_done_q   [NUM_STREAMS];
    logic           [RECORD_SEQ_W-1:0] symbols_counted_q[NUM_STREAMS];

    assign shown_symbol = symbol_header_t'(m_axis_tdata);
    assign symbols_event = out_regs_count[CNT_SYMBOLS];

    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
      logic [RECORD_SEQ_W-1:0] records_queued;
      logic [RECORD_SEQ_W-1:0] symbols_counted;
      logic [RECORD_SEQ_W-1:0] symbols_owed;

      assign record_done[s] = accepted && m_axis_tuser == REC_DATA && m_axis_tlast
          && m_axis_tid == STREAM_W'(s);
      assign records_queued = records_kept[s] - headers_out_q[s];
      assign symbols_counted = symbols_counted_q[s]
          + RECORD_SEQ_W'(symbols_event.valid && symbols_event.stream == STREAM_W'(s));
      assign symbols_owed = records_done_q[s] + RECORD_SEQ_W'(record_done[s]) - symbols_counted;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          headers_out_q[s]     <= '0;
          records_done_q[s]    <= '0;
          symbols_counted_q[s] <= '0;
        end else begin
          if (accepted && m_axis_tuser == REC_SYMBOL && m_axis_tid == STREAM_W'(s)) begin
            headers_out_q[s] <= headers_out_q[s] + 1'b1;
          end
          records_done_q[s]    <= records_done_q[s] + RECORD_SEQ_W'(record_done[s]);
          symbols_counted_q[s] <= symbols_counted;
        end
      end

      // Only kept records are shown, and none twice
      a_symbol_kept :
      assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != REC_SYMBOL ||
          m_axis_tid != STREAM_W'(s) || (records_queued != '0 && !records_queued[RECORD_SEQ_W-1]));

      // A kept record holds back every FRAME of its stream not shown in the
      // cycle after its header
      a_frame_behind_record :
      assert property (@(posedge clk) !frame_shown || m_axis_tid != STREAM_W'(s) ||
          records_in_q[s] == records_done_q[s]);

      // SYMBOLS counts a record when its last beat is taken, at most a cycle late
      a_symbols_counted :
      assert property (@(posedge clk) !rst_n || symbols_owed == '0 ||
          (symbols_owed == RECORD_SEQ_W'(1) && record_done[s]));
    end

    a_symbols_stream :
    assert property (@(posedge clk) !rst_n || !symbols_event.valid ||
        32'(symbols_event.stream) < NUM_STREAMS);

    // A SYMBOL header carries the tag of the latest FRAME of its stream shown
    // before it
    a_symbol_tag :
    assert property (@(posedge clk) !rst_n || !m_axis_tvalid || m_axis_tuser != REC_SYMBOL ||
        (32'(m_axis_tid) < NUM_STREAMS &&
         shown_symbol.frame_count[FRAME_TAG_W-1:0] == frame_tag_q[m_axis_tid]));

    // One record picked at random. If kept, it is the stream's next record on
    // the bus once the kept records ahead of it have left, with its own
    // header and data beats in order. The proofs compare only the low bits of
    // each beat, where a header keeps its frame count, because the full width
    // makes the record task about eight times slower.
    typedef enum logic [1:0] {
      TRACK_IDLE,
      TRACK_DECIDE,
      TRACK_QUEUED,
      TRACK_SENDING
    } track_e;

    track_e                          track_q;
    logic                            track_input_q;
    logic     [      STREAM_W-1:0]   track_stream_q;
    logic     [CHECKED_DATA_W-1:0]   track_header_q;
    logic     [  RECORD_SEQ_W-1:0]   track_position_q;
    logic     [CHECKED_DATA_W-1:0]   track_in_sum_q;
    logic     [CHECKED_DATA_W-1:0]   track_out_sum_q;
    logic     [CHECKED_DATA_W-1:0]   track_out_sum;
    logic                            track_due;
    logic                            track_shown;
    logic                            track_beat;

    assign track_due = (track_q == TRACK_QUEUED) || (track_q == TRACK_DECIDE && record_kept);
    assign track_shown = track_due && m_axis_tvalid && m_axis_tuser == REC_SYMBOL
        && m_axis_tid == track_stream_q && headers_out_q[track_stream_q] == track_position_q;
    assign track_beat = (track_q == TRACK_SENDING) && accepted && m_axis_tuser == REC_DATA
        && m_axis_tid == track_stream_q;
    assign track_out_sum = {track_out_sum_q[CHECKED_DATA_W-2:0],
        track_out_sum_q[CHECKED_DATA_W-1]} ^ m_axis_tdata[CHECKED_DATA_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        track_q       <= TRACK_IDLE;
        track_input_q <= 1'b0;
      end else begin
        case (track_q)
          TRACK_IDLE: begin
            if (record_current && pick_record) begin
              track_q <= TRACK_DECIDE;
            end
          end
          TRACK_DECIDE: begin
            if (record_discarded) begin
              track_q <= TRACK_IDLE;
            end else if (track_shown && accepted) begin
              track_q <= TRACK_SENDING;
            end else begin
              track_q <= TRACK_QUEUED;
            end
          end
          TRACK_QUEUED: begin
            if (track_shown && accepted) begin
              track_q <= TRACK_SENDING;
            end
          end
          default: begin
            if (track_beat && m_axis_tlast) begin
              track_q <= TRACK_IDLE;
            end
          end
        endcase
        if (track_q == TRACK_IDLE && record_current && pick_record) begin
          track_input_q <= 1'b1;
        end else if (chan_out_valid && in_record_q && chan_out_beat.last) begin
          track_input_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (track_q == TRACK_IDLE) begin
        track_stream_q   <= chan_out_beat.stream;
        track_header_q   <= chan_out_beat.data[CHECKED_DATA_W-1:0];
        track_position_q <= records_kept[chan_out_beat.stream];
        track_in_sum_q   <= '0;
      end else if (track_input_q && chan_out_valid && in_record_q) begin
        track_in_sum_q <= {track_in_sum_q[CHECKED_DATA_W-2:0],
            track_in_sum_q[CHECKED_DATA_W-1]} ^ chan_out_beat.data[CHECKED_DATA_W-1:0];
      end
      if (track_q != TRACK_SENDING) begin
        track_out_sum_q <= '0;
      end else if (track_beat) begin
        track_out_sum_q <= track_out_sum;
      end
    end

    a_track_header :
    assert property (@(posedge clk) !rst_n || !track_shown ||
        m_axis_tdata[CHECKED_DATA_W-1:0] == track_header_q);

    a_track_data :
    assert property (@(posedge clk) !rst_n || !track_beat || !m_axis_tlast ||
        track_out_sum == track_in_sum_q);

    // Discards of both kinds, and a kept record shown after a FRAME of its
    // stream with a nonzero tag
    c_discard_replaced :
    cover property (@(posedge clk) rst_n && record_discarded && pending_latest_q == 2'd1 &&
        pending_tag_q == 2'd0);

    c_discard_loaded :
    cover property (@(posedge clk) rst_n && record_discarded && pending_tag_q == pending_latest_q &&
        shown_header.frame_count[FRAME_TAG_W-1:0] != pending_tag_q);

    c_symbol_after_frame :
    cover property (@(posedge clk) rst_n && accepted && m_axis_tuser == REC_SYMBOL &&
        frame_tag_q[m_axis_tid] != '0);
  end

  if (FRAMES) begin : g_frames
    // What the count bus reports
    count_event_t                                        stale_event;
    count_event_t                                        dropped_event;
    logic          [     EPOCH_W-1:0]                    epoch_q          [NUM_STREAMS];

    // FRAMEs waiting per stream, oldest first, and what leaves this cycle
    logic          [   WAITING_W-1:0]                    waiting_q        [NUM_STREAMS];
    logic          [ MAX_WAITING-1:0][FRAME_COUNT_W-1:0] wait_frame_q     [NUM_STREAMS];
    logic          [ MAX_WAITING-1:0][      EPOCH_W-1:0] wait_epoch_q     [NUM_STREAMS];
    logic          [ MAX_WAITING-1:0][ RECORD_SEQ_W-1:0] wait_records_q   [NUM_STREAMS];
    logic          [ NUM_STREAMS-1:0]                    shown;
    logic          [ NUM_STREAMS-1:0]                    discarded;
    logic          [ NUM_STREAMS-1:0]                    overflow;
    logic          [ NUM_STREAMS-1:0]                    dropped;
    logic          [ NUM_STREAMS-1:0]                    dropped_owed_q;
    logic          [ NUM_STREAMS-1:0]                    tracked_lost;

    // Records of each stream sent
    logic          [RECORD_SEQ_W-1:0]                    records_out_q    [NUM_STREAMS];

    // One header picked at random, checked field by field when it is shown
    logic                                                tracked_q;
    header_entry_t                                       tracked_header_q;
    logic                                                tracked_shown;
    logic          [     CYCLE_W-1:0]                    tracked_ahead;

    assign stale_event = out_regs_count[CNT_STALE];
    assign dropped_event = out_regs_count[CNT_DROPPED];

    // Arrivals, discards and DROPPED counts a cycle late. A FRAME stops
    // waiting in the cycle before it is first shown, so we learn in cycle t
    // whether it still waited in cycle t - 1, and judge the arrival of that
    // cycle then. The records kept ahead of it are known by then as well.
    header_entry_t                   arrival_header_q;
    logic          [NUM_STREAMS-1:0] arrival_q;
    logic          [NUM_STREAMS-1:0] discarded_q;
    logic          [NUM_STREAMS-1:0] dropped_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arrival_q   <= '0;
        discarded_q <= '0;
        dropped_q   <= '0;
      end else begin
        for (int t = 0; t < NUM_STREAMS; t++) begin
          arrival_q[t] <= ft_out_header_valid && (ft_out_header.stream == STREAM_W'(t));
        end
        discarded_q <= discarded;
        dropped_q   <= dropped;
      end
    end

    always_ff @(posedge clk) begin
      arrival_header_q <= ft_out_header;
    end

    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
      logic [WAITING_W-1:0] count_shown;
      logic [WAITING_W-1:0] count_left;
      logic [MAX_WAITING-1:0][FRAME_COUNT_W-1:0] frames;
      logic [MAX_WAITING-1:0][EPOCH_W-1:0] epochs;
      logic [MAX_WAITING-1:0][RECORD_SEQ_W-1:0] records;
      logic [MAX_WAITING-1:0][FRAME_COUNT_W-1:0] frames_next;
      logic [MAX_WAITING-1:0][EPOCH_W-1:0] epochs_next;
      logic [MAX_WAITING-1:0][RECORD_SEQ_W-1:0] records_next;
      logic [WAITING_W-1:0] waiting_next;
      logic shown_ok;
      logic discard_ok;
      logic [RECORD_SEQ_W-1:0] records_ahead;

      assign shown[s] = frame_shown && (m_axis_tid == STREAM_W'(s));
      assign discarded[s] = stale_event.valid && !record_stale
          && (stale_event.stream == STREAM_W'(s));
      assign dropped[s] = dropped_event.valid && (dropped_event.stream == STREAM_W'(s));

      // Cycle t - 1: FRAMEs that stopped waiting in it, then its arrival
      always_comb begin
        frames = wait_frame_q[s];
        epochs = wait_epoch_q[s];
        records = wait_records_q[s];
        count_shown = waiting_q[s] - WAITING_W'(shown[s]);
        if (shown[s]) begin
          for (int i = 0; i < MAX_WAITING - 1; i++) begin
            frames[i]  = frames[i+1];
            epochs[i]  = epochs[i+1];
            records[i] = records[i+1];
          end
        end
        count_left   = count_shown - WAITING_W'(discarded_q[s]);
        frames_next  = frames;
        epochs_next  = epochs;
        records_next = records;
        if (discarded_q[s]) begin
          for (int i = 0; i < MAX_WAITING - 1; i++) begin
            frames_next[i]  = frames[i+1];
            epochs_next[i]  = epochs[i+1];
            records_next[i] = records[i+1];
          end
        end
        overflow[s]  = arrival_q[s] && (count_left == WAITING_W'(MAX_WAITING));
        waiting_next = count_left + WAITING_W'(arrival_q[s] && !overflow[s]);
        if (arrival_q[s]) begin
          frames_next[waiting_next-1]  = arrival_header_q.header.frame_count;
          epochs_next[waiting_next-1]  = arrival_header_q.header.epoch;
          records_next[waiting_next-1] = records_in_q[s];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waiting_q[s]      <= '0;
          dropped_owed_q[s] <= 1'b0;
          records_out_q[s]  <= '0;
        end else begin
          waiting_q[s]      <= waiting_next;
          dropped_owed_q[s] <= overflow[s] && !dropped_q[s];
          if (accepted && m_axis_tuser == REC_DATA && m_axis_tlast && m_axis_tid == STREAM_W'(s))
          begin
            records_out_q[s] <= records_out_q[s] + 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        wait_frame_q[s]   <= frames_next;
        wait_epoch_q[s]   <= epochs_next;
        wait_records_q[s] <= records_next;
        epoch_q[s]        <= sched_all_epoch[s];
      end

      // The oldest waiting FRAME of its stream, once, after the stream's
      // earlier records and in an epoch that was current when it was taken
      assign records_ahead = wait_records_q[s][0] - records_out_q[s];
      assign shown_ok = (waiting_q[s] != '0)
          && (shown_header.frame_count == wait_frame_q[s][0])
          && (shown_header.epoch == wait_epoch_q[s][0])
          && (shown_header.epoch == epoch_q[s])
          && (records_ahead == '0 || records_ahead[RECORD_SEQ_W-1]);

      a_frame_in_order :
      assert property (@(posedge clk) !shown[s] || shown_ok);

      // A STALE count that is not a record's discards the oldest waiting
      // FRAME, and only while its epoch is old
      assign discard_ok = (count_shown != '0) && (epochs[0] != epoch_q[s]);

      a_stale_discard :
      assert property (@(posedge clk) !rst_n || !discarded_q[s] || discard_ok);

      // A FRAME lost to a full stream counts in DROPPED in its arrival cycle
      // or the next, and no other DROPPED count comes
      a_dropped_expected :
      assert property (@(posedge clk) !rst_n || !dropped_q[s] || overflow[s] || dropped_owed_q[s]);

      a_dropped_counted :
      assert property (@(posedge clk) !rst_n || !dropped_owed_q[s] || dropped_q[s]);

      assign tracked_lost[s] = tracked_q && (tracked_header_q.stream == STREAM_W'(s)) && (
          (discarded_q[s] && frames[0] == tracked_header_q.header.frame_count) ||
          (overflow[s] && frames[MAX_WAITING-1] == tracked_header_q.header.frame_count));

      if (s == 0) begin : g_cover
        c_two_waiting :
        cover property (@(posedge clk) rst_n && waiting_q[s] == WAITING_W'(2));

        c_three_waiting :
        cover property (@(posedge clk) rst_n && waiting_q[s] == WAITING_W'(3));

        c_overflow :
        cover property (@(posedge clk) rst_n && overflow[s] && dropped_q[s]);
      end
    end

    // Count events name a live stream
    a_stale_stream :
    assert property (@(posedge clk) !rst_n || !stale_event.valid ||
        32'(stale_event.stream) < NUM_STREAMS);

    a_dropped_stream :
    assert property (@(posedge clk) !rst_n || !dropped_event.valid ||
        32'(dropped_event.stream) < NUM_STREAMS);

    // A SYMBOL record of an old epoch counts in STALE at its header
    a_record_stale :
    assert property (@(posedge clk) !rst_n || !record_stale ||
        (stale_event.valid && stale_event.stream == chan_out_beat.stream));

    // The departure event names the FRAME that the sink takes
    a_departure :
    assert property (@(posedge clk) !rst_n ||
        out_win_header_sent.valid == (accepted && m_axis_tuser == REC_FRAME));

    a_departure_fields :
    assert property (@(posedge clk) !rst_n || !out_win_header_sent.valid ||
        (out_win_header_sent.stream == m_axis_tid &&
         out_win_header_sent.epoch == shown_header.epoch &&
         out_win_header_sent.frame == shown_header.frame_count));

    // Tracked header
    assign tracked_shown = tracked_q && frame_shown && (m_axis_tid == tracked_header_q.stream)
        && (shown_header.frame_count == tracked_header_q.header.frame_count);
    assign tracked_ahead = tracked_header_q.release_cycle - sched_all_cycle;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracked_q <= 1'b0;
      end else if (tracked_q) begin
        tracked_q <= !tracked_shown && (tracked_lost == '0);
      end else begin
        tracked_q <= ft_out_header_valid && pick_header;
      end
    end

    always_ff @(posedge clk) begin
      if (!tracked_q) begin
        tracked_header_q <= ft_out_header;
      end
    end

    a_tracked_data :
    assert property (@(posedge clk) !tracked_shown || m_axis_tdata == tracked_header_q.header);

    // Never shown before its release cycle, late or not
    a_not_before_release :
    assert property (@(posedge clk) !tracked_shown || tracked_header_q.late ||
        tracked_ahead == '0 || tracked_ahead > DUE_WINDOW);

    a_late_not_before_release :
    assert property (@(posedge clk) !tracked_shown || !tracked_header_q.late ||
        tracked_ahead == '0 || tracked_ahead > DUE_WINDOW);

    // A queued FRAME moved up behind a FRAME of its stream that the sink
    // held for two cycles or more, and shown right after it. The one behind
    // must have arrived before the one ahead was loaded, so that it was in
    // the queue and not taken straight into the slot.
    logic                 promote_ready_q;
    logic                 behind_q;
    logic [ STREAM_W-1:0] behind_stream_q;
    logic [          1:0] held_q;
    logic [WAITING_W-1:0] waiting_last_q  [NUM_STREAMS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        behind_q        <= 1'b0;
        held_q          <= '0;
        promote_ready_q <= 1'b0;
      end else begin
        if (frame_shown) begin
          behind_q <= waiting_last_q[m_axis_tid] >= WAITING_W'(2);
          held_q   <= '0;
        end else if (hold_q && held_q != 2'd2) begin
          held_q <= held_q + 1'b1;
        end
        promote_ready_q <= accepted && m_axis_tuser == REC_FRAME && behind_q && held_q == 2'd2;
      end
    end

    always_ff @(posedge clk) begin
      behind_stream_q <= m_axis_tid;
      waiting_last_q  <= waiting_q;
    end

    c_promotion_in_stall :
    cover property (@(posedge clk) rst_n && promote_ready_q && frame_shown &&
        m_axis_tid == behind_stream_q);
  end

endmodule
