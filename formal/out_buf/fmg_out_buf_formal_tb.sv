// Random-stimulus run of the output buffer harness in Verilator
module fmg_out_buf_formal_tb;
  import fmg_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned RECORD_DATA = NUM_USED / 2;
  // Beats of taken records not yet accepted. Well below the 411 at which a
  // record is dropped for room, so every DROPPED count is a FRAME's.
  localparam int unsigned OUTSTANDING_MAX = 300;

  logic                                       clk = 1'b0;
  logic          [  CYCLE_W-1:0]              start_cycle;
  logic          [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch;
  logic                                       ft_out_header_valid;
  header_entry_t                              ft_out_header;
  logic                                       chan_out_valid;
  record_beat_t                               chan_out_beat;
  logic                                       m_axis_tready;
  logic                                       pick_header;
  logic                                       pick_record;

  fmg_out_buf_formal #(
      .NUM_STREAMS(NUM_STREAMS),
      .RECORD_DATA(RECORD_DATA)
  ) u_harness (
      .clk                (clk),
      .start_cycle        (start_cycle),
      .sched_all_epoch    (sched_all_epoch),
      .ft_out_header_valid(ft_out_header_valid),
      .ft_out_header      (ft_out_header),
      .chan_out_valid     (chan_out_valid),
      .chan_out_beat      (chan_out_beat),
      .m_axis_tready      (m_axis_tready),
      .pick_header        (pick_header),
      .pick_record        (pick_record)
  );

  always #1 clk = !clk;

  // Watchdog
  initial begin
    #(4 * CYCLES);
    $fatal(1, "FAIL: formal_out_buf_sim watchdog");
  end

  // Phases: free flow, long stalls with bursts of FRAMEs for one stream, and
  // FRAMEs released far ahead so that they queue up
  int                  phase;
  int                  beats_taken;
  int                  beats_accepted;
  int                  record_beat;
  logic [STREAM_W-1:0] record_stream;
  logic [ EPOCH_W-1:0] record_epoch;
  logic                record_taken;
  logic [STREAM_W-1:0] burst_stream;
  logic [ CYCLE_W-1:0] ahead;
  int                  frames_shown;
  int                  frames_dropped;
  int                  frames_stale;
  int                  records_discarded;
  int                  records_same_cycle;
  int                  records_tracked;

  always @(posedge clk) begin
    if (u_harness.accepted && u_harness.m_axis_tuser != REC_FRAME) beats_accepted++;
    if (u_harness.record_discarded) begin
      beats_accepted += RECORD_DATA + 1;
      records_discarded++;
      if (u_harness.pending_tag_q == u_harness.pending_latest_q) records_same_cycle++;
    end
    if (u_harness.g_records.track_shown && u_harness.accepted) records_tracked++;
    if (u_harness.frame_shown) frames_shown++;
    if (u_harness.rst_n && u_harness.out_regs_count[CNT_DROPPED].valid) frames_dropped++;
    if (u_harness.rst_n && u_harness.out_regs_count[CNT_STALE].valid) frames_stale++;
  end

  initial begin
    void'($urandom(32'd5));
    start_cycle         = CYCLE_W'($urandom);
    sched_all_epoch     = '0;
    ft_out_header_valid = 1'b0;
    ft_out_header       = '0;
    chan_out_valid      = 1'b0;
    chan_out_beat       = '0;
    m_axis_tready       = 1'b0;
    pick_header         = 1'b0;
    pick_record         = 1'b0;
    beats_taken         = 0;
    beats_accepted      = 0;
    record_beat         = -1;
    record_stream       = '0;
    record_epoch        = '0;
    record_taken        = 1'b0;
    burst_stream        = '0;
    frames_shown        = 0;
    frames_dropped      = 0;
    frames_stale        = 0;
    records_discarded   = 0;
    records_same_cycle    = 0;
    records_tracked     = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      phase = (cycle / 701) % 4;
      if (cycle % 701 == 0) begin
        burst_stream = STREAM_W'($urandom % NUM_STREAMS);
      end

      // Epoch steps, rare
      if (($urandom % 1500) == 0) begin
        int stream;
        stream = $urandom % NUM_STREAMS;
        sched_all_epoch[stream] = sched_all_epoch[stream] + 1'b1;
      end

      // Sink
      case (phase)
        0: m_axis_tready = ($urandom % 8) != 0;
        1: m_axis_tready = ((cycle % 701) > 400) && (($urandom % 4) != 0);
        2: m_axis_tready = ($urandom % 3) == 0;
        default: m_axis_tready = 1'b1;
      endcase

      // FRAME headers, never in two cycles running
      ft_out_header_valid = !ft_out_header_valid && (($urandom % ((phase == 1) ? 10 : 60)) == 0);
      ft_out_header = header_entry_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      ft_out_header.stream = (phase == 1 && ($urandom % 4) != 0) ? burst_stream
          : STREAM_W'($urandom % NUM_STREAMS);
      ft_out_header.header.epoch = sched_all_epoch[ft_out_header.stream];
      ft_out_header.header.frame_count = u_harness.next_frame_q[ft_out_header.stream];
      case ($urandom % 16)
        0:
        ahead = ($urandom % 50 == 0) ? CYCLE_W'(DECISION_LATENCY - ($urandom % 4))
                                         : CYCLE_W'(2000 + $urandom % 2000);
        1, 2: ahead = -CYCLE_W'($urandom % 3000);
        3: ahead = CYCLE_W'(0);
        4, 5, 6: ahead = CYCLE_W'(100 + $urandom % 400);
        default: ahead = CYCLE_W'($urandom % 64);
      endcase
      ft_out_header.release_cycle = u_harness.sched_all_cycle + ahead;
      pick_header = ($urandom % 3) == 0;
      pick_record = ($urandom % 2) == 0;

      // Records, some of them stale, with room kept below the drop limit
      chan_out_valid = 1'b0;
      if (record_beat >= 0) begin
        chan_out_valid = ($urandom % 4) != 0;
      end else if (u_harness.rst_n && ($urandom % 3) == 0
          && beats_taken - beats_accepted + RECORD_DATA + 1 < OUTSTANDING_MAX) begin
        chan_out_valid = 1'b1;
      end
      chan_out_beat = record_beat_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      if (chan_out_valid) begin
        if (record_beat < 0) begin
          record_stream = STREAM_W'($urandom % NUM_STREAMS);
          record_epoch = sched_all_epoch[record_stream] - EPOCH_W'(($urandom % 10) == 0);
          record_taken = record_epoch == sched_all_epoch[record_stream];
          chan_out_beat.kind = REC_SYMBOL;
          chan_out_beat.last = 1'b0;
          // Mostly the tag of the latest FRAME of the stream, otherwise any
          if (($urandom % 6) != 0) begin
            chan_out_beat.data[FRAME_TAG_W-1:0] = u_harness.frame_tag_now[record_stream];
          end
        end else begin
          chan_out_beat.kind = REC_DATA;
          chan_out_beat.last = record_beat == RECORD_DATA - 1;
        end
        chan_out_beat.stream = record_stream;
        chan_out_beat.epoch  = record_epoch;
        if (record_taken) begin
          beats_taken++;
        end
        record_beat = chan_out_beat.last ? -1 : record_beat + 1;
      end

      @(posedge clk);
      #0.5;
    end
    $display("formal_out_buf_sim: %0d FRAMEs shown, %0d DROPPED, %0d STALE", frames_shown,
             frames_dropped, frames_stale);
    $display("formal_out_buf_sim: %0d records discarded (%0d with a FRAME loaded), %0d tracked",
             records_discarded, records_same_cycle, records_tracked);
    if (frames_shown == 0 || frames_dropped == 0 || frames_stale == 0 || records_discarded == 0
        || records_same_cycle == 0 || records_tracked == 0) begin
      $fatal(1, "FAIL: formal_out_buf_sim left a case out");
    end
    $display("PASS: formal_out_buf_sim");
    $finish;
  end

endmodule
