// Assertions for fmg_out_buf
module fmg_out_buf_checker
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS     = 32,
    parameter int unsigned FIFO_DEPTH      = 512,
    parameter int unsigned FIFO_COUNT_W    = 10,
    parameter int unsigned RECORDS_W       = 3,
    parameter int unsigned SCAN_W          = 5,
    parameter int unsigned QUEUE_W         = 2,
    parameter int unsigned QUEUE_LIMIT     = 3,
    parameter int unsigned QUEUE_ADDRESS_W = 7
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic          [        CYCLE_W-1:0] sched_all_cycle,
    input logic                                ft_out_header_valid,
    input header_entry_t                       ft_out_header,
    input logic                                chan_out_valid,
    input record_beat_t                        chan_out_beat,
    input logic                                m_axis_tvalid,
    input logic                                m_axis_tready,
    input logic          [     OUT_DATA_W-1:0] m_axis_tdata,
    input logic          [       STREAM_W-1:0] m_axis_tid,
    input record_e                             m_axis_tuser,
    input logic                                m_axis_tlast,
    input logic                                record_stale,
    input logic                                fifo_write,
    input logic                                fifo_ram_write,
    input logic                                fifo_read,
    input logic          [   FIFO_COUNT_W-1:0] fifo_count_q,
    input logic          [                1:0] prefetch_count_q,
    input logic          [    NUM_STREAMS-1:0] winner,
    input logic          [    NUM_STREAMS-1:0] record_added,
    input logic          [      RECORDS_W-1:0] records_q          [NUM_STREAMS],
    input header_entry_t                       header_q           [NUM_STREAMS],
    input header_entry_t                       winner_header,
    input logic                                header_load,
    input logic                                scan_drop,
    input logic          [         SCAN_W-1:0] scan_q,
    input logic                                leave_refill,
    input logic          [         SCAN_W-1:0] leave_stream,
    input logic          [        QUEUE_W-1:0] queue_count_q      [NUM_STREAMS],
    input logic                                arrival_queued,
    input logic                                arrival_overflow,
    input logic          [QUEUE_ADDRESS_W-1:0] queue_read_address,
    input logic          [QUEUE_ADDRESS_W-1:0] queue_write_address,
    input logic                                record_drop,
    input logic                                dropped_held_q,
    input logic          [        CYCLE_W-1:0] out_release_q,
    input count_bus_t                          out_regs_count
);

  // FRAMEs of a stream that wait at once, the head and the queue
  localparam int unsigned WAITING = QUEUE_LIMIT + 1;
  localparam int unsigned WAITING_W = $clog2(WAITING + 1);

  logic                in_record_q;
  logic [STREAM_W-1:0] record_tid_q;
  logic                accepted;

  assign accepted = m_axis_tvalid && m_axis_tready;

  // Record on the bus, from its SYMBOL beat to its last data beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_record_q  <= 1'b0;
      record_tid_q <= '0;
    end else if (accepted && m_axis_tuser == REC_SYMBOL) begin
      in_record_q  <= 1'b1;
      record_tid_q <= m_axis_tid;
    end else if (accepted && m_axis_tuser == REC_DATA && m_axis_tlast) begin
      in_record_q <= 1'b0;
    end
  end

  // AXI4-Stream master
  a_hold_until_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tid
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ))
  else $error("out_buf: beat changed before it was accepted");

  a_frame_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser == REC_FRAME |-> m_axis_tlast)
  else $error("out_buf: FRAME beat without tlast");

  a_symbol_not_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser == REC_SYMBOL |-> !m_axis_tlast)
  else $error("out_buf: SYMBOL header with tlast");

  // Records stay whole, and only other streams' FRAME beats come between
  a_symbol_outside_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && m_axis_tuser == REC_SYMBOL |-> !in_record_q)
  else $error("out_buf: record started inside another record");

  a_data_inside_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && m_axis_tuser == REC_DATA |-> in_record_q && m_axis_tid == record_tid_q)
  else $error("out_buf: data beat outside its record");

  a_frame_other_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && m_axis_tuser == REC_FRAME |-> !in_record_q || m_axis_tid != record_tid_q)
  else $error("out_buf: FRAME beat inside a record of its own stream");

  // FIFO and prefetch
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_write |-> fifo_count_q < FIFO_COUNT_W'(FIFO_DEPTH) || fifo_read)
  else $error("out_buf: record FIFO overflow");

  a_fifo_ram_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_ram_write && !fifo_write |-> fifo_count_q < FIFO_COUNT_W'(FIFO_DEPTH))
  else $error("out_buf: dropped header written over a queued beat");

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_read |-> fifo_count_q != '0)
  else $error("out_buf: record FIFO underflow");

  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_count_q <= 2'd2)
  else $error("out_buf: prefetch buffer overflow");

  // FRAME queues
  a_header_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ft_out_header_valid |=> !ft_out_header_valid)
  else $error("out_buf: FRAME headers in consecutive cycles");

  a_one_queue_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_load && scan_drop))
  else $error("out_buf: two heads left in one cycle, so two queue reads");

  a_queue_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_queued && leave_refill |-> queue_read_address != queue_write_address)
  else $error("out_buf: queue RAM read and write of one word in one cycle");

  a_dropped_held_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      dropped_held_q |-> !record_drop && !arrival_overflow)
  else $error("out_buf: held DROPPED event met another");

  // A FRAME is never shown ahead of its release cycle
  logic               shown_held_q;
  logic [CYCLE_W-1:0] release_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_held_q <= 1'b0;
    end else begin
      shown_held_q <= m_axis_tvalid && !m_axis_tready;
    end
  end

  assign release_ahead = out_release_q - sched_all_cycle;

  a_frame_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !shown_held_q && m_axis_tuser == REC_FRAME |->
      release_ahead == '0 || release_ahead > CYCLE_W'(DECISION_LATENCY))
  else $error("out_buf: FRAME shown before its release cycle");

  a_header_stream_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      ft_out_header_valid |-> int'(ft_out_header.stream) < NUM_STREAMS)
  else $error("out_buf: header for a stream beyond NUM_STREAMS");

  // The per-stream record counts never wrap
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_records
    a_records_bound :
    assert property (@(posedge clk) disable iff (!rst_n) record_added[s] |-> records_q[s] != '1)
    else $error("out_buf: record count of stream %0d would wrap", s);
  end

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(winner))
  else $error("out_buf: two headers won the same beat");

  // Per stream, a model of the FRAMEs that wait, in arrival order. A head
  // that leaves must be the oldest, a FRAME lost to a full queue the newest,
  // and no SYMBOL record leaves while its frame's FRAME still waits.
  symbol_header_t symbol_header;
  logic           symbol_accepted;

  assign symbol_header   = m_axis_tdata;
  assign symbol_accepted = m_axis_tvalid && m_axis_tready && m_axis_tuser == REC_SYMBOL;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    frame_header_t                 waiting_q       [WAITING];
    logic          [WAITING_W-1:0] waiting_count_q;
    logic                          arrive;
    logic                          depart;
    logic                          lost;
    frame_header_t                 depart_header;
    logic          [WAITING_W-1:0] kept_count;
    logic                          symbol_early;
    logic                          queue_write;
    logic                          queue_read;

    assign arrive = ft_out_header_valid && ft_out_header.stream == STREAM_W'(s);
    assign depart = (header_load && winner[s]) || (scan_drop && scan_q == SCAN_W'(s));
    assign depart_header = header_load && winner[s] ? winner_header.header : header_q[s].header;
    assign lost = arrive && !depart && waiting_count_q == WAITING_W'(WAITING);
    assign kept_count = waiting_count_q - WAITING_W'(depart);

    always_comb begin
      symbol_early = 1'b0;
      for (int i = 0; i < WAITING; i++) begin
        if (WAITING_W'(i) < waiting_count_q &&
            waiting_q[i].frame_count == symbol_header.frame_count) begin
          symbol_early = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_count_q <= '0;
      end else if (arrive || depart) begin
        waiting_count_q <= lost ? waiting_count_q : kept_count + WAITING_W'(arrive);
      end
    end

    always_ff @(posedge clk) begin
      if (depart) begin
        for (int i = 0; i < WAITING - 1; i++) begin
          waiting_q[i] <= waiting_q[i+1];
        end
      end
      if (lost) begin
        waiting_q[WAITING-1] <= ft_out_header.header;
      end else if (arrive) begin
        waiting_q[kept_count[WAITING_W-2:0]] <= ft_out_header.header;
      end
    end

    a_frames_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        depart |-> waiting_count_q != '0 && waiting_q[0] == depart_header)
    else $error("out_buf: FRAME of stream %0d left out of arrival order", s);

    a_newest_lost :
    assert property (@(posedge clk) disable iff (!rst_n) arrive |-> arrival_overflow == lost)
    else $error("out_buf: stream %0d FRAME lost with fewer than four waiting", s);

    a_symbol_after_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        symbol_accepted && m_axis_tid == STREAM_W'(s) |-> !symbol_early)
    else $error("out_buf: SYMBOL record of stream %0d ahead of its FRAME", s);

    // The queue count stays within three and never wraps
    assign queue_write = arrival_queued && !arrival_overflow && arrive;
    assign queue_read  = leave_refill && leave_stream == SCAN_W'(s);

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_write && !queue_read |-> queue_count_q[s] < QUEUE_W'(QUEUE_LIMIT))
    else $error("out_buf: FRAME queue of stream %0d over three", s);

    a_queue_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) queue_read |-> queue_count_q[s] != '0)
    else $error("out_buf: FRAME queue of stream %0d read while empty", s);
  end

  // Latest FRAME shown per stream. A record header that arrives in cycle t is
  // judged in t + 1, because a FRAME first shown then also drops it.
  localparam int unsigned RECORD_BEATS = NUM_USED / 2 + 1;

  frame_header_t                    shown_frame_header;
  symbol_header_t                   arriving_header;
  logic                             arriving;
  logic                             arriving_room;
  logic                             arriving_counted;
  logic                             arrival_q;
  logic           [     SCAN_W-1:0] arriving_stream;
  logic           [     SCAN_W-1:0] arrival_stream_q;
  logic                             arrival_seen_q;
  logic                             arrival_differs_q;
  logic                             arrival_room_q;
  logic                             arrival_written_q;
  logic                             arrival_counted_q;
  logic           [NUM_STREAMS-1:0] frame_first_shown;
  logic           [NUM_STREAMS-1:0] frame_seen_q;
  frame_tag_t                       frame_tag_q        [NUM_STREAMS];
  frame_tag_t                       current_tag        [NUM_STREAMS];
  logic                             arrival_behind;
  logic                             discarding_q;

  assign shown_frame_header = m_axis_tdata;
  assign arriving_header = chan_out_beat.data;
  assign arriving_stream = SCAN_W'(chan_out_beat.stream);
  assign arriving = chan_out_valid && chan_out_beat.kind == REC_SYMBOL && !record_stale;
  assign arriving_room = fifo_count_q <= FIFO_COUNT_W'(FIFO_DEPTH - RECORD_BEATS);

  // Events on the count bus that no FRAME head accounts for
  assign arriving_counted = record_drop
      || (out_regs_count[CNT_DROPPED].valid && !arrival_overflow && !dropped_held_q)
      || (out_regs_count[CNT_STALE].valid && !scan_drop);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_tag
    logic frame_shown;

    assign frame_shown = m_axis_tvalid && m_axis_tuser == REC_FRAME && m_axis_tid == STREAM_W'(s);
    assign frame_first_shown[s] = frame_shown && !shown_held_q;
    assign current_tag[s] = frame_shown ? shown_frame_header.frame_count[FRAME_TAG_W-1:0]
                                        : frame_tag_q[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_seen_q[s] <= 1'b0;
        frame_tag_q[s]  <= '0;
      end else if (frame_shown) begin
        frame_seen_q[s] <= 1'b1;
        frame_tag_q[s]  <= current_tag[s];
      end
    end

    a_symbol_frame_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && m_axis_tuser == REC_SYMBOL && m_axis_tid == STREAM_W'(s)
        && frame_seen_q[s] |-> symbol_header.frame_count[FRAME_TAG_W-1:0] == frame_tag_q[s])
    else $error("out_buf: SYMBOL record of stream %0d not of its latest FRAME's frame", s);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q <= 1'b0;
    end else begin
      arrival_q <= arriving;
    end
  end

  always_ff @(posedge clk) begin
    if (arriving) begin
      arrival_stream_q <= arriving_stream;
      arrival_seen_q <= frame_seen_q[arriving_stream] || frame_first_shown[arriving_stream];
      arrival_differs_q <= arriving_header.frame_count[FRAME_TAG_W-1:0]
          != current_tag[arriving_stream];
      arrival_room_q <= arriving_room;
      arrival_written_q <= fifo_write;
      arrival_counted_q <= arriving_counted;
    end
  end

  assign arrival_behind = arrival_q && arrival_seen_q
      && (arrival_differs_q || frame_first_shown[arrival_stream_q]);

  a_behind_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_behind |-> !arrival_written_q)
  else $error("out_buf: record of stream %0d kept behind a later FRAME", arrival_stream_q);

  a_behind_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_behind |-> !arrival_counted_q)
  else $error("out_buf: record of stream %0d dropped behind a FRAME was counted", arrival_stream_q);

  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_q && arrival_seen_q && !arrival_behind && arrival_room_q |-> arrival_written_q)
  else
    $error("out_buf: record of stream %0d dropped with room and no later FRAME", arrival_stream_q);

  // Data beats of a record dropped behind a FRAME stay out of the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarding_q <= 1'b0;
    end else if (arrival_behind) begin
      discarding_q <= !(chan_out_valid && chan_out_beat.last);
    end else if (chan_out_valid && chan_out_beat.last) begin
      discarding_q <= 1'b0;
    end
  end

  a_behind_data_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arrival_behind || discarding_q) && chan_out_valid && chan_out_beat.kind == REC_DATA
      |-> !fifo_write)
  else $error("out_buf: data beat of a record dropped behind a FRAME was written");

endmodule

bind fmg_out_buf fmg_out_buf_checker #(
    .NUM_STREAMS    (NUM_STREAMS),
    .FIFO_DEPTH     (FIFO_DEPTH),
    .FIFO_COUNT_W   (FIFO_COUNT_W),
    .RECORDS_W      (RECORDS_W),
    .SCAN_W         (SCAN_W),
    .QUEUE_W        (QUEUE_W),
    .QUEUE_LIMIT    (QUEUE_LIMIT),
    .QUEUE_ADDRESS_W(QUEUE_ADDRESS_W)
) u_fmg_out_buf_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_all_cycle    (sched_all_cycle),
    .ft_out_header_valid(ft_out_header_valid),
    .ft_out_header      (ft_out_header),
    .chan_out_valid     (chan_out_valid),
    .chan_out_beat      (chan_out_beat),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tid         (m_axis_tid),
    .m_axis_tuser       (m_axis_tuser),
    .m_axis_tlast       (m_axis_tlast),
    .record_stale       (record_stale),
    .fifo_write         (fifo_write),
    .fifo_ram_write     (fifo_ram_write),
    .fifo_read          (fifo_read),
    .fifo_count_q       (fifo_count_q),
    .prefetch_count_q   (prefetch_count_q),
    .winner             (winner),
    .record_added       (record_added),
    .records_q          (records_q),
    .header_q           (header_q),
    .winner_header      (winner_header),
    .header_load        (header_load),
    .scan_drop          (scan_drop),
    .scan_q             (scan_q),
    .leave_refill       (leave_refill),
    .leave_stream       (leave_stream),
    .queue_count_q      (queue_count_q),
    .arrival_queued     (arrival_queued),
    .arrival_overflow   (arrival_overflow),
    .queue_read_address (queue_read_address),
    .queue_write_address(queue_write_address),
    .record_drop        (record_drop),
    .dropped_held_q     (dropped_held_q),
    .out_release_q      (out_release_q),
    .out_regs_count     (out_regs_count)
);
