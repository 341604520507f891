// Formal harness for fmg_out_buf
//
// The equalizer side sends well-formed records (a SYMBOL header, then
// RECORD_DATA data beats of the same stream and epoch, the last with its flag)
// at any rate, FRAME headers arrive for free slots, and the sink stalls at
// random. The buffer ends a record on its last flag and never counts beats,
// so the bounded run uses short records to get many of them into its depth. On the AXI4-Stream side we rebuild the records and check the
// handshake, the framing and the interleaving of FRAME beats.
module fmg_out_buf_formal
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 2,
    parameter bit RECORDS = 1'b1,
    parameter int unsigned RECORD_DATA = NUM_USED / 2
) (
    input logic clk,

    input logic          [  CYCLE_W-1:0]              start_cycle,
    input logic          [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,
    input logic                                       ft_out_header_valid,
    input header_entry_t                              ft_out_header,
    input logic                                       chan_out_valid,
    input record_beat_t                               chan_out_beat,
    input logic                                       m_axis_tready
);

  localparam int unsigned BEAT_W = $clog2(RECORD_DATA + 1);
  localparam int unsigned FIFO_DEPTH = 512;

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
  stream_event_t                  out_win_header_sent;
  logic                           m_axis_tvalid;
  logic          [OUT_DATA_W-1:0] m_axis_tdata;
  logic          [  STREAM_W-1:0] m_axis_tid;
  record_e                        m_axis_tuser;
  logic                           m_axis_tlast;
  logic                           out_regs_busy;
  count_bus_t                     out_regs_count;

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

  always_comb begin
    if (rst_n && chan_out_valid) begin
      if (in_record_q) begin
        assume (chan_out_beat.kind == REC_DATA);
        assume (chan_out_beat.stream == in_stream_q && chan_out_beat.epoch == in_epoch_q);
        assume (chan_out_beat.last == (in_beats_q == BEAT_W'(RECORD_DATA - 1)));
      end else begin
        assume (chan_out_beat.kind == REC_SYMBOL && !chan_out_beat.last);
        assume (32'(chan_out_beat.stream) < NUM_STREAMS);
      end
    end
  end

  // FRAME headers for live streams, into a free or stale slot
  always_comb begin
    if (rst_n && ft_out_header_valid) begin
      assume (32'(ft_out_header.stream) < NUM_STREAMS);
      assume (ft_out_header.header.epoch == sched_all_epoch[ft_out_header.stream]);
      assume (!u_dut.pending_q[ft_out_header.stream] ||
          u_dut.header_q[ft_out_header.stream].header.epoch != sched_all_epoch[ft_out_header.stream]);
    end
  end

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

endmodule
