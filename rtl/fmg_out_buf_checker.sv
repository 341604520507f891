// Assertions for fmg_out_buf
module fmg_out_buf_checker
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS  = 32,
    parameter int unsigned FIFO_DEPTH   = 512,
    parameter int unsigned FIFO_COUNT_W = 10,
    parameter int unsigned RECORDS_W    = 3
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic          [   NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,
    input logic                                          ft_out_header_valid,
    input header_entry_t                                 ft_out_header,
    input logic                                          m_axis_tvalid,
    input logic                                          m_axis_tready,
    input logic          [  OUT_DATA_W-1:0]              m_axis_tdata,
    input logic          [    STREAM_W-1:0]              m_axis_tid,
    input record_e                                       m_axis_tuser,
    input logic                                          m_axis_tlast,
    input logic                                          fifo_write,
    input logic                                          fifo_read,
    input logic          [FIFO_COUNT_W-1:0]              fifo_count_q,
    input logic          [             1:0]              prefetch_count_q,
    input logic          [ NUM_STREAMS-1:0]              pending_q,
    input logic          [ NUM_STREAMS-1:0]              winner,
    input logic          [ NUM_STREAMS-1:0]              record_added,
    input logic          [   RECORDS_W-1:0]              records_q          [NUM_STREAMS]
);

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

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_read |-> fifo_count_q != '0)
  else $error("out_buf: record FIFO underflow");

  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_count_q <= 2'd2)
  else $error("out_buf: prefetch buffer overflow");

  // Header slots
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) ft_out_header_valid |->
      !pending_q[ft_out_header.stream]
      || sched_all_epoch[ft_out_header.stream] != ft_out_header.header.epoch)
  else $error("out_buf: header arrived over a live header of its stream");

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

endmodule

bind fmg_out_buf fmg_out_buf_checker #(
    .NUM_STREAMS (NUM_STREAMS),
    .FIFO_DEPTH  (FIFO_DEPTH),
    .FIFO_COUNT_W(FIFO_COUNT_W),
    .RECORDS_W   (RECORDS_W)
) u_fmg_out_buf_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_all_epoch    (sched_all_epoch),
    .ft_out_header_valid(ft_out_header_valid),
    .ft_out_header      (ft_out_header),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tid         (m_axis_tid),
    .m_axis_tuser       (m_axis_tuser),
    .m_axis_tlast       (m_axis_tlast),
    .fifo_write         (fifo_write),
    .fifo_read          (fifo_read),
    .fifo_count_q       (fifo_count_q),
    .prefetch_count_q   (prefetch_count_q),
    .pending_q          (pending_q),
    .winner             (winner),
    .record_added       (record_added),
    .records_q          (records_q)
);
