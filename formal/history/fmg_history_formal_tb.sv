// Random-stimulus run of the history harness in Verilator
module fmg_history_formal_tb;
  import fmg_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic                       clk = 1'b0;
  logic                       slot_live;
  logic      [HIST_COL_W-1:0] slot_column_a;
  logic      [HIST_COL_W-1:0] slot_column_b;
  hist_req_t                  win_hist_req;
  hist_req_t                  ft_hist_req;
  logic                       win_waiting;
  logic                       ft_waiting;

  fmg_history_formal u_harness (
      .clk          (clk),
      .start_slot   (STREAM_W'(5)),
      .slot_live    (slot_live),
      .slot_column_a(slot_column_a),
      .slot_column_b(slot_column_b),
      .win_hist_req (win_hist_req),
      .ft_hist_req  (ft_hist_req)
  );

  always #1 clk = !clk;

  // Watchdog
  initial begin
    #(4 * CYCLES);
    $fatal(1, "FAIL: formal_history_sim watchdog");
  end

  // A request not granted is held into the next cycle
  initial begin
    void'($urandom(32'd4));
    win_waiting = 1'b0;
    ft_waiting  = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      slot_live     = ($urandom % 8) != 0;
      slot_column_a = HIST_COL_W'($urandom);
      slot_column_b = HIST_COL_W'($urandom);
      if (!win_waiting) begin
        win_hist_req = '{
            valid: ($urandom % 4) != 0,
            stream: STREAM_W'($urandom),
            column: HIST_COL_W'($urandom)
        };
      end
      if (!ft_waiting) begin
        ft_hist_req = '{
            valid: ($urandom % 4) != 0,
            stream: STREAM_W'($urandom),
            column: HIST_COL_W'($urandom)
        };
      end
      #0.4;
      win_waiting = win_hist_req.valid && !u_harness.win_grant;
      ft_waiting  = ft_hist_req.valid && !u_harness.ft_grant;
      @(posedge clk);
      #0.5;
    end
    $display("PASS: formal_history_sim");
    $finish;
  end

endmodule
