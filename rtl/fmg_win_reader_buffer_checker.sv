// Assertions for fmg_win_reader_buffer
module fmg_win_reader_buffer_checker
  import fmg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] bank_state_0,
    input logic [1:0] bank_state_1,
    input logic [1:0] bank_enable,
    input logic [1:0] bank_write,
    input logic [1:0] fill_state_q,
    input logic [6:0] request_count_q,
    input logic [6:0] response_count_q,
    input logic       hist_win_valid,
    input logic       win_ref_read,
    input logic       launch_take,
    input logic [3:0] launch_gain
);

  // Encodings of the buffer's state enums
  localparam logic [1:0] BANK_FILLING = 2'd1;
  localparam logic [1:0] BANK_FEEDING = 2'd3;
  localparam logic [1:0] FILL_HISTORY = 2'd1;
  localparam logic [1:0] FILL_TABLE = 2'd2;
  localparam logic [1:0] FILL_FINISH = 2'd3;
  localparam logic [6:0] WORDS = 7'd64;

  logic [1:0] bank_state[2];

  assign bank_state[0] = bank_state_0;
  assign bank_state[1] = bank_state_1;

  // Bank ownership
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_write_while_filling :
    assert property (@(posedge clk) disable iff (!rst_n) bank_write[b] |-> bank_state[b] == BANK_FILLING)
    else $error("win buffer: bank written outside its fill");

    a_read_while_feeding :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_enable[b] && !bank_write[b] |-> bank_state[b] == BANK_FEEDING)
    else $error("win buffer: bank read outside its feed");
  end

  a_one_bank_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_state[0] == BANK_FILLING && bank_state[1] == BANK_FILLING))
  else $error("win buffer: both banks filling");

  a_one_bank_feeding :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_state[0] == BANK_FEEDING && bank_state[1] == BANK_FEEDING))
  else $error("win buffer: both banks feeding");

  // History responses match requests
  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_win_valid |-> fill_state_q == FILL_HISTORY && response_count_q < request_count_q)
  else $error("win buffer: history response without a request");

  a_requests_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) request_count_q <= WORDS)
  else $error("win buffer: more than 64 column reads");

  a_finish_after_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_state_q == FILL_FINISH && !win_ref_read |-> response_count_q == WORDS || response_count_q == '0)
  else $error("win buffer: fill finished early");

  // The gain shifter is only as wide as the largest gain
  a_gain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) launch_take |-> launch_gain <= 4'd10)
  else $error("win buffer: window gain above 10");

  a_table_alone :
  assert property (@(posedge clk) disable iff (!rst_n) win_ref_read |-> fill_state_q == FILL_TABLE)
  else $error("win buffer: table read outside a build");

endmodule

bind fmg_win_reader_buffer fmg_win_reader_buffer_checker u_fmg_win_reader_buffer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .bank_state_0    (bank_state_q[0]),
    .bank_state_1    (bank_state_q[1]),
    .bank_enable     (bank_enable),
    .bank_write      (bank_write),
    .fill_state_q    (fill_state_q),
    .request_count_q (request_count_q),
    .response_count_q(response_count_q),
    .hist_win_valid  (hist_win_valid),
    .win_ref_read    (win_ref_read),
    .launch_take     (launch_valid && launch_ready),
    .launch_gain     (launch_gain)
);
