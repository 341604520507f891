// Output buffer and AXI4-Stream master
//
// SYMBOL records from the equalizer are kept whole in a RAM FIFO, or dropped
// whole at their header when they are stale, belong to an older frame than
// the last FRAME of their stream put on the bus, or would not fit. FRAME
// headers wait in a head slot per stream, with up to three more of the stream
// queued behind it in a RAM, and the head takes the next beat boundary once
// it is due, even inside a record of another stream. An age matrix over the
// head slots orders them by the cycle in which they fell due, then by stream.
module fmg_out_buf
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32
) (
    input logic clk,
    input logic rst_n,

    input logic [  CYCLE_W-1:0]              sched_all_cycle,
    input logic [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,

    input logic          ft_out_header_valid,
    input header_entry_t ft_out_header,

    input logic         chan_out_valid,
    input record_beat_t chan_out_beat,

    output frame_sent_t out_win_header_sent,

    output logic                     m_axis_tvalid,
    input  logic                     m_axis_tready,
    output logic    [OUT_DATA_W-1:0] m_axis_tdata,
    output logic    [  STREAM_W-1:0] m_axis_tid,
    output record_e                  m_axis_tuser,
    output logic                     m_axis_tlast,

    output logic       out_regs_busy,
    output count_bus_t out_regs_count
);

  localparam int unsigned FIFO_DEPTH = 512;
  localparam int unsigned FIFO_ADDRESS_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = FIFO_ADDRESS_W + 1;
  localparam int unsigned RECORD_BEATS = NUM_USED / 2 + 1;
  // A record is taken only with at most 411 beats queued and at most three
  // beats sit outside the FIFO, so a stream never has more than six records
  // in the buffer or on the bus
  localparam int unsigned RECORDS_W = 3;
  localparam int unsigned SCAN_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  // FRAME queue behind each head slot, three words used of four
  localparam int unsigned QUEUE_WORDS = 4;
  localparam int unsigned QUEUE_LIMIT = 3;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned QUEUE_ADDRESS_W = $clog2(NUM_STREAMS * QUEUE_WORDS);
  localparam int unsigned HEADER_W = $bits(header_entry_t);

  // The due flag is set two cycles ahead of the beat, one cycle for the flag
  // and one for the output register. No release cycle lies further ahead
  // than the decision latency.
  localparam logic [CYCLE_W-1:0] DUE_LEAD = CYCLE_W'(2);
  localparam logic [CYCLE_W-1:0] DUE_WINDOW = CYCLE_W'(DECISION_LATENCY);

  // Record FIFO
  logic [FIFO_ADDRESS_W-1:0] write_pointer_q;
  logic [FIFO_ADDRESS_W-1:0] read_pointer_q;
  logic [FIFO_COUNT_W-1:0] fifo_count_q;
  logic accepting_q;
  logic record_header;
  logic record_stale;
  logic record_full;
  // Only the frame count is taken from a SYMBOL header
  /* verilator lint_off UNUSEDSIGNAL */
  symbol_header_t record_symbol_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_STREAMS-1:0] record_stream;
  logic record_tag_differs;
  logic record_frame_loading;
  logic record_behind;
  logic record_room;
  logic record_keep;
  logic fifo_write;
  logic fifo_ram_write;
  logic fifo_read;
  record_beat_t fifo_read_data;
  logic fifo_read_pending_q;

  // Prefetch buffer between the RAM and the output register
  record_beat_t prefetch_q[2];
  logic [1:0] prefetch_count_q;
  logic prefetch_head_q;
  logic prefetch_tail_q;
  logic prefetch_pop;
  record_beat_t prefetch_head;

  // Records per stream still in the buffer or on the bus
  logic [RECORDS_W-1:0] records_q[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] record_added;
  logic [NUM_STREAMS-1:0] record_removed;

  // Tag of the latest FRAME loaded per stream
  frame_tag_t frame_tag_q[NUM_STREAMS];

  // Head slots, one per stream
  logic [NUM_STREAMS-1:0] pending_q;
  header_entry_t header_q[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] due_q;
  logic [NUM_STREAMS-1:0] older_q[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] entering;
  logic [NUM_STREAMS-1:0] due_next;
  logic [NUM_STREAMS-1:0] falling;
  logic [NUM_STREAMS-1:0] staying;
  logic [NUM_STREAMS-1:0] eligible;
  logic [NUM_STREAMS-1:0] winner;
  logic header_win;
  logic header_load;
  // The stream field repeats the slot index
  /* verilator lint_off UNUSEDSIGNAL */
  header_entry_t winner_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STREAM_W-1:0] winner_stream;
  logic [SCAN_W-1:0] scan_q;
  logic scan_stale;
  logic scan_drop;

  // Head leaving, one a cycle
  logic leave_valid;
  logic [SCAN_W-1:0] leave_stream;
  logic leave_refill;

  // Queued headers behind the heads
  logic [QUEUE_W-1:0] queue_count_q[NUM_STREAMS];
  logic [QUEUE_W-1:0] queue_read_q[NUM_STREAMS];
  logic [QUEUE_ADDRESS_W-1:0] queue_read_address;
  logic [QUEUE_ADDRESS_W-1:0] queue_write_address;
  header_entry_t queue_read_data;
  logic refill_q;
  logic [SCAN_W-1:0] refill_stream_q;
  logic refill_due;

  // Arriving header
  logic [SCAN_W-1:0] arrival_stream;
  logic arrival_leaving;
  logic arrival_in_flight;
  logic arrival_direct;
  logic arrival_queued;
  logic arrival_overflow;
  logic arrival_due;
  logic [CYCLE_W-1:0] due_cycle;
  logic [QUEUE_W-1:0] arrival_offset;

  // DROPPED events
  logic record_drop;
  logic dropped_held_q;
  logic [STREAM_W-1:0] dropped_stream_q;

  // Output register
  logic load;
  logic out_frame_late_q;
  logic [CYCLE_W-1:0] out_release_q;
  logic [EPOCH_W-1:0] out_epoch_q;
  logic frame_accepted;
  // Only the frame count is taken from the beat on the bus
  /* verilator lint_off UNUSEDSIGNAL */
  frame_header_t out_frame_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_last_accepted;

  // A header is due unless its release cycle lies 1 to DUE_WINDOW cycles
  // after the due cycle, two ahead of the counter, modulo the stamp width
  function automatic logic header_due(logic [CYCLE_W-1:0] release_cycle,
                                      logic [CYCLE_W-1:0] reference);
    logic [CYCLE_W-1:0] ahead;
    ahead = release_cycle - reference;
    return (ahead == '0) || (ahead > DUE_WINDOW);
  endfunction

  // Accept or drop a record at its header beat
  assign record_header = chan_out_valid && (chan_out_beat.kind == REC_SYMBOL);
  assign record_stale = chan_out_beat.epoch != sched_all_epoch[chan_out_beat.stream];
  assign record_full = fifo_count_q > FIFO_COUNT_W'(FIFO_DEPTH - RECORD_BEATS);
  assign record_symbol_header = chan_out_beat.data;
  assign record_tag_differs = record_symbol_header.frame_count[FRAME_TAG_W-1:0]
      != frame_tag_q[SCAN_W'(chan_out_beat.stream)];

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_record_stream
    assign record_stream[s] = chan_out_beat.stream == STREAM_W'(s);
  end

  // The FRAME loaded in this cycle is known late, so its term is taken from
  // the one-hot winner and applied last
  assign record_frame_loading = load && ((winner & record_stream) != '0);
  assign record_behind = record_tag_differs || record_frame_loading;
  assign record_room = !record_stale && !record_tag_differs && !record_full;
  assign record_keep = record_room && !record_frame_loading;
  assign fifo_write = chan_out_valid && (record_header ? record_keep : accepting_q);

  // The RAM also takes a header dropped as stale or behind a FRAME, into the
  // free word at the write pointer. That keeps the late FRAME term off the
  // RAM enable.
  assign fifo_ram_write = chan_out_valid && (record_header ? !record_full : accepting_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepting_q <= 1'b0;
    end else if (chan_out_valid) begin
      if (record_header) begin
        accepting_q <= record_keep;
      end else if (chan_out_beat.last) begin
        accepting_q <= 1'b0;
      end
    end
  end

  fmg_ram_1r1w #(
      .WIDTH($bits(record_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo_ram (
      .clk          (clk),
      .read_enable  (fifo_read),
      .read_address (read_pointer_q),
      .read_data    (fifo_read_data),
      .write_enable (fifo_ram_write),
      .write_address(write_pointer_q),
      .write_data   (chan_out_beat)
  );

  // Read ahead so that the prefetch buffer never runs dry at one beat a cycle
  assign fifo_read = (fifo_count_q != '0)
      && ((2'(prefetch_count_q) + 2'(fifo_read_pending_q) - 2'(prefetch_pop)) < 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q     <= '0;
      read_pointer_q      <= '0;
      fifo_count_q        <= '0;
      fifo_read_pending_q <= 1'b0;
    end else begin
      if (fifo_write) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (fifo_read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      fifo_count_q        <= fifo_count_q + FIFO_COUNT_W'(fifo_write) - FIFO_COUNT_W'(fifo_read);
      fifo_read_pending_q <= fifo_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count_q <= '0;
      prefetch_head_q  <= 1'b0;
      prefetch_tail_q  <= 1'b0;
    end else begin
      if (fifo_read_pending_q) begin
        prefetch_tail_q <= !prefetch_tail_q;
      end
      if (prefetch_pop) begin
        prefetch_head_q <= !prefetch_head_q;
      end
      prefetch_count_q <= prefetch_count_q + 2'(fifo_read_pending_q) - 2'(prefetch_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_read_pending_q) begin
      prefetch_q[prefetch_tail_q] <= fifo_read_data;
    end
  end

  assign prefetch_head = prefetch_q[prefetch_head_q];

  // Head leaving and the refill of its slot. A scan drop waits in a cycle
  // in which a head is loaded, so the queue RAM sees one read a cycle.
  assign header_load = load && header_win;
  assign leave_valid = header_load || scan_drop;
  assign leave_stream = header_load ? SCAN_W'(winner_stream) : scan_q;
  assign leave_refill = leave_valid && (queue_count_q[leave_stream] != '0);
  assign queue_read_address = QUEUE_ADDRESS_W'({leave_stream, queue_read_q[leave_stream]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_q <= 1'b0;
    end else begin
      refill_q <= leave_refill;
    end
  end

  always_ff @(posedge clk) begin
    if (leave_refill) begin
      refill_stream_q <= leave_stream;
    end
  end

  // Arriving header. It goes straight into its slot only when nothing of its
  // stream is queued or being refilled, and otherwise behind the queue. With
  // four of the stream waiting it overwrites the newest queued word.
  assign arrival_stream = SCAN_W'(ft_out_header.stream);
  assign arrival_leaving = leave_valid && (leave_stream == arrival_stream);
  assign arrival_in_flight = refill_q && (refill_stream_q == arrival_stream);
  assign arrival_direct = (!pending_q[arrival_stream] || arrival_leaving)
      && (queue_count_q[arrival_stream] == '0) && !arrival_in_flight;
  assign arrival_queued = ft_out_header_valid && !arrival_direct;
  assign arrival_overflow = arrival_queued
      && (queue_count_q[arrival_stream] == QUEUE_W'(QUEUE_LIMIT))
      && !(leave_refill && arrival_leaving);
  assign arrival_offset = arrival_overflow ? QUEUE_W'(QUEUE_LIMIT - 1)
                                           : queue_count_q[arrival_stream];
  assign queue_write_address = QUEUE_ADDRESS_W'({
    arrival_stream, queue_read_q[arrival_stream] + arrival_offset
  });

  // The write goes to the tail and the read to the head of a queue, which
  // are never the same word in one cycle
  fmg_ram_1r1w #(
      .WIDTH(HEADER_W),
      .DEPTH(NUM_STREAMS * QUEUE_WORDS)
  ) u_queue_ram (
      .clk          (clk),
      .read_enable  (leave_refill),
      .read_address (queue_read_address),
      .read_data    (queue_read_data),
      .write_enable (arrival_queued),
      .write_address(queue_write_address),
      .write_data   (ft_out_header)
  );

  assign due_cycle   = sched_all_cycle + DUE_LEAD;
  assign arrival_due = header_due(ft_out_header.release_cycle, due_cycle);
  assign refill_due  = header_due(queue_read_data.release_cycle, due_cycle);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_slot
    logic arrival;
    logic refill;
    logic leaving;
    logic queue_read;
    logic queue_write;

    assign arrival = ft_out_header_valid && arrival_direct && (arrival_stream == SCAN_W'(s));
    assign refill = refill_q && (refill_stream_q == SCAN_W'(s));
    assign leaving = leave_valid && (leave_stream == SCAN_W'(s));
    assign entering[s] = arrival || refill;

    // The due flag of a head that stays is sticky. A head that entered
    // before it was due counts down through the window a cycle at a time,
    // so it falls due exactly when its release cycle meets the due cycle.
    always_comb begin
      if (arrival) begin
        due_next[s] = arrival_due;
      end else if (refill) begin
        due_next[s] = refill_due;
      end else begin
        due_next[s] = pending_q[s] && !leaving &&
            (due_q[s] || header_q[s].release_cycle == due_cycle);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[s] <= 1'b0;
        due_q[s]     <= 1'b0;
      end else begin
        if (entering[s]) begin
          pending_q[s] <= 1'b1;
        end else if (leaving) begin
          pending_q[s] <= 1'b0;
        end
        due_q[s] <= due_next[s];
      end
    end

    always_ff @(posedge clk) begin
      if (arrival) begin
        header_q[s] <= ft_out_header;
      end else if (refill) begin
        header_q[s] <= queue_read_data;
      end
    end

    // Queue count and read pointer
    assign queue_read  = leave_refill && leaving;
    assign queue_write = arrival_queued && !arrival_overflow && (arrival_stream == SCAN_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_count_q[s] <= '0;
        queue_read_q[s]  <= '0;
      end else begin
        if (queue_read != queue_write) begin
          queue_count_q[s] <= queue_write ? queue_count_q[s] + 1'b1 : queue_count_q[s] - 1'b1;
        end
        if (queue_read) begin
          queue_read_q[s] <= queue_read_q[s] + 1'b1;
        end
      end
    end
  end

  // Age matrix in the order the heads fell due. A slot that falls due goes
  // behind every slot that stays due, and slots falling due together go in
  // stream order. Bits towards slots that are not due are refreshed when
  // those fall due.
  assign falling = due_next & (entering | ~due_q);
  assign staying = due_next & ~falling;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_age
    logic [NUM_STREAMS-1:0] higher;

    always_comb begin
      for (int t = 0; t < NUM_STREAMS; t++) begin
        higher[t] = t > s;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[s] <= '0;
      end else if (falling != '0) begin
        if (falling[s]) begin
          older_q[s] <= ~staying & (~falling | higher);
        end else begin
          older_q[s] <= (older_q[s] & ~falling) | (falling & {NUM_STREAMS{staying[s]}});
        end
      end
    end

    assign eligible[s] = pending_q[s] && due_q[s] && (records_q[s] == '0)
        && (header_q[s].header.epoch == sched_all_epoch[s]);
    assign winner[s] = eligible[s] && ((eligible & ~older_q[s] & ~(NUM_STREAMS'(1) << s)) == '0);
  end

  // The winner is one-hot, so its stream is the OR of the masked indices
  always_comb begin
    winner_stream = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (winner[s]) begin
        winner_stream = winner_stream | STREAM_W'(s);
      end
    end
  end

  assign winner_header = header_q[SCAN_W'(winner_stream)];

  assign header_win = eligible != '0;

  // Stale heads are found by a scan of one slot a cycle. A record dropped
  // as stale in the same cycle owns the counter, so the scan waits a round.
  assign scan_stale = pending_q[scan_q]
      && (header_q[scan_q].header.epoch != sched_all_epoch[STREAM_W'(scan_q)]);
  assign scan_drop = scan_stale && !(record_header && record_stale) && !header_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else if (scan_q == SCAN_W'(NUM_STREAMS - 1)) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
    end
  end

  // Output register
  assign load         = !m_axis_tvalid || m_axis_tready;
  assign prefetch_pop = load && !header_win && (prefetch_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid    <= 1'b0;
      m_axis_tdata     <= '0;
      m_axis_tid       <= '0;
      m_axis_tuser     <= REC_FRAME;
      m_axis_tlast     <= 1'b0;
      out_frame_late_q <= 1'b0;
      out_release_q    <= '0;
      out_epoch_q      <= '0;
    end else if (load) begin
      if (header_win) begin
        m_axis_tvalid    <= 1'b1;
        m_axis_tdata     <= winner_header.header;
        m_axis_tid       <= winner_stream;
        m_axis_tuser     <= REC_FRAME;
        m_axis_tlast     <= 1'b1;
        out_frame_late_q <= winner_header.late;
        out_release_q    <= winner_header.release_cycle;
        out_epoch_q      <= winner_header.header.epoch;
      end else if (prefetch_count_q != '0) begin
        m_axis_tvalid <= 1'b1;
        m_axis_tdata  <= prefetch_head.data;
        m_axis_tid    <= prefetch_head.stream;
        m_axis_tuser  <= prefetch_head.kind;
        m_axis_tlast  <= prefetch_head.last;
        out_epoch_q   <= prefetch_head.epoch;
      end else begin
        m_axis_tvalid <= 1'b0;
      end
    end
  end

  assign frame_accepted = m_axis_tvalid && m_axis_tready && (m_axis_tuser == REC_FRAME);
  assign data_last_accepted = m_axis_tvalid && m_axis_tready && (m_axis_tuser != REC_FRAME)
      && m_axis_tlast;

  assign out_frame_header = m_axis_tdata;
  assign out_win_header_sent = '{
          valid: frame_accepted,
          stream: m_axis_tid,
          epoch: out_epoch_q,
          frame: out_frame_header.frame_count
      };

  // Record counts and frame tags per stream. A stream takes its own winner
  // bit for the loaded FRAME, which is shorter than the shared term.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_records
    assign record_added[s] = record_header && record_stream[s] && record_room
        && !(load && winner[s]);
    assign record_removed[s] = data_last_accepted && (m_axis_tid == STREAM_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        records_q[s] <= '0;
      end else if (record_added[s] != record_removed[s]) begin
        records_q[s] <= record_added[s] ? records_q[s] + 1'b1 : records_q[s] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_tag_q[s] <= '0;
      end else if (load && winner[s]) begin
        frame_tag_q[s] <= header_q[s].header.frame_count[FRAME_TAG_W-1:0];
      end
    end
  end

  // A FRAME lost to a full queue waits a cycle when a record drop takes the
  // DROPPED entry. Record headers are 101 beats apart and FRAME headers two
  // cycles, so the held event never meets another.
  assign record_drop = record_header && !record_stale && !record_behind && record_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_held_q <= 1'b0;
    end else begin
      dropped_held_q <= arrival_overflow && record_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (arrival_overflow) begin
      dropped_stream_q <= ft_out_header.stream;
    end
  end

  // Counters
  always_comb begin
    out_regs_count = '0;
    if (record_header && record_stale) begin
      out_regs_count[CNT_STALE] = '{valid: 1'b1, stream: chan_out_beat.stream};
    end else if (scan_drop) begin
      out_regs_count[CNT_STALE] = '{valid: 1'b1, stream: STREAM_W'(scan_q)};
    end
    if (record_drop) begin
      out_regs_count[CNT_DROPPED] = '{valid: 1'b1, stream: chan_out_beat.stream};
    end else if (dropped_held_q) begin
      out_regs_count[CNT_DROPPED] = '{valid: 1'b1, stream: dropped_stream_q};
    end else if (arrival_overflow) begin
      out_regs_count[CNT_DROPPED] = '{valid: 1'b1, stream: ft_out_header.stream};
    end
    out_regs_count[CNT_FRAMES] = '{valid: frame_accepted, stream: m_axis_tid};
    out_regs_count[CNT_SYMBOLS] = '{valid: data_last_accepted, stream: m_axis_tid};
    out_regs_count[CNT_STALLED] = '{
        valid: frame_accepted && !out_frame_late_q && (sched_all_cycle != out_release_q),
        stream: m_axis_tid
    };
  end

  // Busy while a record, a head, a queued header, a refill or a held event
  // is left
  always_comb begin
    out_regs_busy = accepting_q || (fifo_count_q != '0) || fifo_read_pending_q
        || (prefetch_count_q != '0) || m_axis_tvalid || (pending_q != '0) || refill_q
        || dropped_held_q;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      out_regs_busy = out_regs_busy || (queue_count_q[s] != '0);
    end
  end

endmodule
