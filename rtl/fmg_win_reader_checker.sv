// Assertions for fmg_win_reader
module fmg_win_reader_checker
  import fmg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input frame_sent_t out_win_header_sent,
    input fft_tag_t    buffer_launch_tag,
    input hist_req_t   win_hist_req,
    input logic        hist_win_grant,
    input logic        win_fft_valid,
    input logic        win_fft_first,
    input logic        buffer_launch_valid,
    input logic        buffer_launch_ready,
    input logic        launch_take,
    input logic        launch_evict,
    input logic        fill_done
);

  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(FFT_N - 1);

  logic             window_open_q;
  logic [BIN_W-1:0] window_position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q     <= 1'b0;
      window_position_q <= '0;
    end else if (win_fft_valid) begin
      window_open_q     <= win_fft_first || window_position_q != LAST_BIN;
      window_position_q <= win_fft_first ? BIN_W'(1) : window_position_q + 1'b1;
    end
  end

  // FFT windows are whole
  a_first_has_valid :
  assert property (@(posedge clk) disable iff (!rst_n) win_fft_first |-> win_fft_valid)
  else $error("win reader: first without valid");

  a_window_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) window_open_q |-> win_fft_valid && !win_fft_first)
  else $error("win reader: FFT window broken or restarted");

  a_valid_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) win_fft_valid && !win_fft_first |-> window_open_q)
  else $error("win reader: FFT input outside a window");

  // History request held until granted
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) win_hist_req.valid && !hist_win_grant |=>
      win_hist_req.valid && $stable(
      win_hist_req
  ))
  else $error("win reader: history request dropped or changed before its grant");

  // Launches
  a_launch_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_launch_valid |-> buffer_launch_ready)
  else $error("win reader: launch while the buffer is busy");

  a_launch_apart_from_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> !launch_take)
  else $error("win reader: launch in a fill-done cycle");

  // A symbol window is read only after its own frame's FRAME has left, and
  // a stream's FRAMEs leave in order, so the stream's latest departure is
  // that frame's
  logic [NUM_SLOTS-1:0]                    sent_q;
  logic [NUM_SLOTS-1:0][      EPOCH_W-1:0] sent_epoch_q;
  logic [NUM_SLOTS-1:0][FRAME_COUNT_W-1:0] sent_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q       <= '0;
      sent_epoch_q <= '0;
      sent_frame_q <= '0;
    end else if (out_win_header_sent.valid) begin
      sent_q[out_win_header_sent.stream]       <= 1'b1;
      sent_epoch_q[out_win_header_sent.stream] <= out_win_header_sent.epoch;
      sent_frame_q[out_win_header_sent.stream] <= out_win_header_sent.frame;
    end
  end

  a_symbol_after_own_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_launch_valid && buffer_launch_tag.kind == WIN_SYMBOL |->
      sent_q[buffer_launch_tag.stream] &&
      sent_epoch_q[buffer_launch_tag.stream] == buffer_launch_tag.epoch &&
      sent_frame_q[buffer_launch_tag.stream] == buffer_launch_tag.frame_count)
  else $error("win reader: symbol window read before its own FRAME left");

  a_drop_not_launched :
  assert property (@(posedge clk) disable iff (!rst_n) launch_take && launch_evict |-> !buffer_launch_valid)
  else $error("win reader: evicted window launched");

endmodule

bind fmg_win_reader fmg_win_reader_checker u_fmg_win_reader_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .out_win_header_sent(out_win_header_sent),
    .buffer_launch_tag  (buffer_launch_tag),
    .win_hist_req       (win_hist_req),
    .hist_win_grant     (hist_win_grant),
    .win_fft_valid      (win_fft_valid),
    .win_fft_first      (win_fft_first),
    .buffer_launch_valid(buffer_launch_valid),
    .buffer_launch_ready(buffer_launch_ready),
    .launch_take        (launch_take),
    .launch_evict       (launch_evict),
    .fill_done          (fill_done)
);
