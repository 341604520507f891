// Output buffer and AXI4-Stream master
//
// SYMBOL records from the equalizer are kept whole in a RAM FIFO, or dropped
// whole at their header when they are stale or would not fit. FRAME headers
// wait in one slot per stream until their release cycle, and take the next
// beat boundary, even inside a record of another stream. An age matrix orders
// headers that are due together by release cycle, then by stream.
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

    output stream_event_t out_win_header_sent,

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

  // Record FIFO
  logic [FIFO_ADDRESS_W-1:0] write_pointer_q;
  logic [FIFO_ADDRESS_W-1:0] read_pointer_q;
  logic [FIFO_COUNT_W-1:0] fifo_count_q;
  logic accepting_q;
  logic record_header;
  logic record_stale;
  logic record_full;
  logic fifo_write;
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

  // Pending FRAME headers, one per stream
  logic [NUM_STREAMS-1:0] pending_q;
  header_entry_t header_q[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] due_q;
  logic [NUM_STREAMS-1:0] older_q[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] eligible;
  logic [NUM_STREAMS-1:0] winner;
  logic header_win;
  header_entry_t winner_header;
  logic [STREAM_W-1:0] winner_stream;
  logic [STREAM_W-1:0] arrival_stream;
  logic [NUM_STREAMS-1:0] arrival_before;
  logic [SCAN_W-1:0] scan_q;
  logic scan_drop;

  // Output register
  logic load;
  logic out_frame_late_q;
  logic [CYCLE_W-1:0] out_release_q;
  logic [EPOCH_W-1:0] out_epoch_q;
  logic frame_accepted;
  logic data_last_accepted;

  // Modular order of two cycle stamps
  function automatic logic cycle_before(logic [CYCLE_W-1:0] first, logic [CYCLE_W-1:0] second);
    logic [CYCLE_W-1:0] difference;
    difference = first - second;
    return difference[CYCLE_W-1];
  endfunction

  // Accept or drop a record at its header beat
  assign record_header = chan_out_valid && (chan_out_beat.kind == REC_SYMBOL);
  assign record_stale = chan_out_beat.epoch != sched_all_epoch[chan_out_beat.stream];
  assign record_full = fifo_count_q > FIFO_COUNT_W'(FIFO_DEPTH - RECORD_BEATS);
  assign fifo_write    = chan_out_valid && (record_header ? (!record_stale && !record_full)
                                                          : accepting_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepting_q <= 1'b0;
    end else if (chan_out_valid) begin
      if (record_header) begin
        accepting_q <= !record_stale && !record_full;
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
      .write_enable (fifo_write),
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

  assign prefetch_head  = prefetch_q[prefetch_head_q];

  // Header slots. A header is due one cycle before its release cycle so
  // that the output register shows it exactly in the release cycle. The
  // flag is sticky, because the cycle stamp wraps.
  assign arrival_stream = ft_out_header.stream;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_slot
    logic [CYCLE_W-1:0] lead_cycle;
    logic arrival;
    logic leaving;

    assign lead_cycle = sched_all_cycle + CYCLE_W'(2);
    assign arrival = ft_out_header_valid && (arrival_stream == STREAM_W'(s));
    assign leaving = (load && winner[s]) || (scan_drop && (scan_q == SCAN_W'(s)));
    assign arrival_before[s] = cycle_before(
        ft_out_header.release_cycle, header_q[s].release_cycle
    ) || ((ft_out_header.release_cycle == header_q[s].release_cycle) && (int'(arrival_stream) < s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[s] <= 1'b0;
        due_q[s]     <= 1'b0;
      end else begin
        if (arrival) begin
          pending_q[s] <= 1'b1;
          due_q[s] <= ft_out_header.late || !cycle_before(lead_cycle, ft_out_header.release_cycle);
        end else begin
          if (leaving) begin
            pending_q[s] <= 1'b0;
          end
          due_q[s] <= pending_q[s] && !leaving && (due_q[s] || !cycle_before(
              lead_cycle, header_q[s].release_cycle
          ));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (arrival) begin
        header_q[s] <= ft_out_header;
      end
    end

    // Age matrix row and column of the arriving header
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[s] <= '0;
      end else if (ft_out_header_valid) begin
        if (arrival) begin
          older_q[s] <= arrival_before;
        end else begin
          older_q[s][SCAN_W'(arrival_stream)] <= !arrival_before[s];
        end
      end
    end

    assign eligible[s] = pending_q[s] && due_q[s] && (records_q[s] == '0)
        && (header_q[s].header.epoch == sched_all_epoch[s]);
    assign winner[s] = eligible[s] && ((eligible & ~older_q[s] & ~(NUM_STREAMS'(1) << s)) == '0);
  end

  // The winner is one-hot, so its fields are the OR of the masked slots
  always_comb begin
    winner_header = '0;
    winner_stream = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (winner[s]) begin
        winner_header = winner_header | header_q[s];
        winner_stream = winner_stream | STREAM_W'(s);
      end
    end
  end

  assign header_win = eligible != '0;

  // Stale headers are found by a scan of one slot a cycle. A record dropped
  // as stale in the same cycle owns the counter, so the scan waits a round.
  assign scan_drop = pending_q[scan_q]
      && (header_q[scan_q].header.epoch != sched_all_epoch[STREAM_W'(scan_q)])
      && !(record_header && record_stale);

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

  assign out_win_header_sent = '{valid: frame_accepted, stream: m_axis_tid, epoch: out_epoch_q};

  // Record counts per stream
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_records
    assign record_added[s] = fifo_write && record_header && (chan_out_beat.stream == STREAM_W'(s));
    assign record_removed[s] = data_last_accepted && (m_axis_tid == STREAM_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        records_q[s] <= '0;
      end else if (record_added[s] != record_removed[s]) begin
        records_q[s] <= record_added[s] ? records_q[s] + 1'b1 : records_q[s] - 1'b1;
      end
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
    out_regs_count[CNT_DROPPED] = '{
        valid: record_header && !record_stale && record_full,
        stream: chan_out_beat.stream
    };
    out_regs_count[CNT_FRAMES] = '{valid: frame_accepted, stream: m_axis_tid};
    out_regs_count[CNT_SYMBOLS] = '{valid: data_last_accepted, stream: m_axis_tid};
    out_regs_count[CNT_STALLED] = '{
        valid: frame_accepted && !out_frame_late_q && (sched_all_cycle != out_release_q),
        stream: m_axis_tid
    };
  end

  assign out_regs_busy = accepting_q || (fifo_count_q != '0) || fifo_read_pending_q
      || (prefetch_count_q != '0) || m_axis_tvalid || (pending_q != '0);

endmodule
