// Formal harness for fmg_out_buf
//
// The equalizer side sends well-formed records (a SYMBOL header, then
// RECORD_DATA data beats of the same stream and epoch, the last with its
// flag) at any rate, and the sink stalls at random. FRAME headers come at
// most every other cycle for any stream, with the stream's current epoch,
// the engine's frame count and any release cycle, so several of one stream
// can wait together. We keep a small model of the FRAMEs waiting per stream
// and check every FRAME beat, departure event and FRAME count event against
// it, and rebuild the records on the bus to check the framing.
module fmg_out_buf_formal
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 2,
    parameter bit RECORDS = 1'b1,
    parameter bit FRAMES = 1'b1,
    parameter int unsigned RECORD_DATA = NUM_USED / 2
) (
    input logic clk,

    input logic          [  CYCLE_W-1:0]              start_cycle,
    input logic          [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,
    input logic                                       ft_out_header_valid,
    input header_entry_t                              ft_out_header,
    input logic                                       chan_out_valid,
    input record_beat_t                               chan_out_beat,
    input logic                                       m_axis_tready,
    input logic                                       pick_header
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
  end

  if (FRAMES) begin : g_frames
    // Beats seen for the first time, and what the count bus reports
    frame_header_t                                       shown_header;
    logic                                                frame_shown;
    logic                                                record_stale;
    logic                                                record_taken;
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

    // Records of each stream taken in and sent
    logic          [RECORD_SEQ_W-1:0]                    records_in_q     [NUM_STREAMS];
    logic          [RECORD_SEQ_W-1:0]                    records_out_q    [NUM_STREAMS];

    // One header picked at random, checked field by field when it is shown
    logic                                                tracked_q;
    header_entry_t                                       tracked_header_q;
    logic                                                tracked_shown;
    logic          [     CYCLE_W-1:0]                    tracked_ahead;

    assign shown_header = frame_header_t'(m_axis_tdata);
    assign frame_shown = rst_n && m_axis_tvalid && !hold_q && (m_axis_tuser == REC_FRAME);
    assign record_stale = chan_out_valid && !in_record_q
        && (chan_out_beat.epoch != sched_all_epoch[chan_out_beat.stream]);
    assign record_taken = chan_out_valid && !in_record_q && !record_stale;
    assign stale_event = out_regs_count[CNT_STALE];
    assign dropped_event = out_regs_count[CNT_DROPPED];

    // Arrivals, discards and DROPPED counts a cycle late. A FRAME stops
    // waiting in the cycle before it is first shown, so we learn in cycle t
    // whether it still waited in cycle t - 1, and judge the arrival of that
    // cycle then.
    header_entry_t                    arrival_header_q;
    logic          [ NUM_STREAMS-1:0] arrival_q;
    logic          [ NUM_STREAMS-1:0] discarded_q;
    logic          [ NUM_STREAMS-1:0] dropped_q;
    logic          [RECORD_SEQ_W-1:0] arrival_records_q[NUM_STREAMS];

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
      arrival_header_q  <= ft_out_header;
      arrival_records_q <= records_in_q;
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
          records_next[waiting_next-1] = arrival_records_q[s];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waiting_q[s]      <= '0;
          dropped_owed_q[s] <= 1'b0;
          records_in_q[s]   <= '0;
          records_out_q[s]  <= '0;
        end else begin
          waiting_q[s]      <= waiting_next;
          dropped_owed_q[s] <= overflow[s] && !dropped_q[s];
          if (record_taken && chan_out_beat.stream == STREAM_W'(s)) begin
            records_in_q[s] <= records_in_q[s] + 1'b1;
          end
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
