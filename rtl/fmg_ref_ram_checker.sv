// Assertions for fmg_ref_ram
module fmg_ref_ram_checker (
    input logic clk,
    input logic rst_n,
    input logic regs_ref_write,
    input logic win_ref_read,
    input logic chan_ref_read
);

  // The build reads only while every stream is idle
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(win_ref_read && chan_ref_read));

  // The table never changes under a build or an estimate
  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ref_write
      |-> !win_ref_read && !chan_ref_read);

endmodule

bind fmg_ref_ram fmg_ref_ram_checker u_fmg_ref_ram_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_ref_write(regs_ref_write),
    .win_ref_read  (win_ref_read),
    .chan_ref_read (chan_ref_read)
);
