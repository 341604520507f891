// Random-stimulus run of the reorder harness in Verilator
module fmg_fft_reorder_formal_tb;
  import fmg_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic    clk = 1'b0;
  logic    in_first;
  cplx18_t in_value;

  fmg_fft_reorder_formal u_harness (
      .clk     (clk),
      .in_first(in_first),
      .in_value(in_value)
  );

  always #1 clk = !clk;

  // Watchdog
  initial begin
    #(4 * CYCLES);
    $fatal(1, "FAIL: formal_fft_reorder_sim watchdog");
  end

  // Mostly back-to-back windows, sometimes a gap
  initial begin
    void'($urandom(32'd3));
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      in_first = !u_harness.in_active_q && (($urandom % 4) != 0);
      in_value = cplx18_t'({$urandom, $urandom});
      @(posedge clk);
      #0.5;
    end
    $display("PASS: formal_fft_reorder_sim");
    $finish;
  end

endmodule
