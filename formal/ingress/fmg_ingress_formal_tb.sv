// Random-stimulus run of the ingress harness in Verilator
module fmg_ingress_formal_tb;
  import fmg_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned NUM_STREAMS = 2;

  logic                 clk = 1'b0;
  logic                 s_axis_tvalid;
  logic [         31:0] s_axis_tdata;
  logic [ STREAM_W-1:0] s_axis_tid;
  logic [   TIME_W-1:0] s_axis_tuser;
  logic [  CYCLE_W-1:0] sched_all_cycle;
  logic [NUM_SLOTS-1:0] regs_all_enable;
  logic                 sched_ingress_pop;
  logic [ STREAM_W-1:0] sched_ingress_stream;
  logic                 pick_first_beat;
  logic                 pick_second_beat;

  fmg_ingress_formal #(
      .NUM_STREAMS(NUM_STREAMS),
      .SLOTS      (1'b1)
  ) u_harness (
      .clk                 (clk),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tid          (s_axis_tid),
      .s_axis_tuser        (s_axis_tuser),
      .sched_all_cycle     (sched_all_cycle),
      .regs_all_enable     (regs_all_enable),
      .sched_ingress_pop   (sched_ingress_pop),
      .sched_ingress_stream(sched_ingress_stream),
      .pick_first_beat     (pick_first_beat),
      .pick_second_beat    (pick_second_beat),
      .tracked_stream      ('0),
      .first_value         ('0),
      .second_value        ('0)
  );

  always #1 clk = !clk;

  // Watchdog
  initial begin
    #(4 * CYCLES);
    $fatal(1, "FAIL: formal_ingress_sim watchdog");
  end

  // New inputs just after each rising edge
  initial begin
    void'($urandom(32'd1));
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      s_axis_tvalid = ($urandom % 4) != 0;
      s_axis_tdata = $urandom;
      s_axis_tid = ($urandom % 8 == 0) ? STREAM_W'($urandom) : STREAM_W'($urandom % NUM_STREAMS);
      s_axis_tuser = {$urandom, $urandom};
      sched_all_cycle = CYCLE_W'(cycle);
      regs_all_enable = ($urandom % 16 == 0) ? '0 : '1;
      sched_ingress_pop = ($urandom % 3) != 0;
      sched_ingress_stream = STREAM_W'($urandom % (NUM_STREAMS + 1));
      pick_first_beat = ($urandom % 20) == 0;
      pick_second_beat = ($urandom % 3) == 0;
      @(posedge clk);
      #0.5;
    end
    $display("PASS: formal_ingress_sim");
    $finish;
  end

endmodule
