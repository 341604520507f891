// Assertions for fmg_fft_reorder
module fmg_fft_reorder_checker
  import fmg_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             in_first,
    input logic             write_active_q,
    input logic [      1:0] bank_write,
    input logic             read_active_q,
    input logic             read_bank_q,
    input logic             write_done,
    input logic [BIN_W-1:0] read_position_q
);

  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(FFT_N - 1);

  // Bank ownership
  for (genvar k = 0; k < 2; k++) begin : g_bank
    a_no_write_while_read :
    assert property (@(posedge clk) disable iff (!rst_n) read_active_q && read_bank_q == k[0] |-> !bank_write[k])
    else $error("fft reorder: bank written while being read");
  end

  a_one_bank_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[0] && bank_write[1]))
  else $error("fft reorder: both banks written");

  // Windows enter whole and are read once
  a_write_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> !write_active_q)
  else $error("fft reorder: window restarted while writing");

  a_read_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> !read_active_q || read_position_q == LAST_BIN)
  else $error("fft reorder: read restarted mid-window");

endmodule

bind fmg_fft_reorder fmg_fft_reorder_checker u_fmg_fft_reorder_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_first       (in_first),
    .write_active_q (write_active_q),
    .bank_write     (bank_write),
    .read_active_q  (read_active_q),
    .read_bank_q    (read_bank_q),
    .write_done     (write_done),
    .read_position_q(read_position_q)
);
