// Preamble reference table, 256 bins of s2.13 complex
module fmg_ref_ram
  import fmg_pkg::*;
(
    input logic clk,
    // Only the bound checker looks at the reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                regs_ref_write,
    input logic    [BIN_W-1:0] regs_ref_address,
    input cplx16_t             regs_ref_data,

    input logic             win_ref_read,
    input logic [BIN_W-1:0] win_ref_address,
    input logic             chan_ref_read,
    input logic [BIN_W-1:0] chan_ref_address,

    output cplx16_t ref_all_data
);

  logic             read_enable;
  logic [BIN_W-1:0] read_address;

  // The window reader reads only during a build, while every stream is idle,
  // so it never meets the channel estimator.
  assign read_enable  = win_ref_read || chan_ref_read;
  assign read_address = win_ref_read ? win_ref_address : chan_ref_address;

  fmg_ram_1r1w #(
      .WIDTH($bits(cplx16_t)),
      .DEPTH(FFT_N)
  ) u_table (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (ref_all_data),
      .write_enable (regs_ref_write),
      .write_address(regs_ref_address),
      .write_data   (regs_ref_data)
  );

endmodule
