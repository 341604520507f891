// Random-stimulus run of the job queue harness in Verilator
module fmg_ft_queue_formal_tb;
  import fmg_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic    clk = 1'b0;
  logic    push_valid;
  ft_job_t push_job;
  logic    pop;
  logic    pick_first_push;
  logic    pick_second_push;
  int      phase;

  fmg_ft_queue_formal u_harness (
      .clk             (clk),
      .push_valid      (push_valid),
      .push_job        (push_job),
      .pop             (pop),
      .pick_first_push (pick_first_push),
      .pick_second_push(pick_second_push)
  );

  always #1 clk = !clk;

  // Watchdog
  initial begin
    #(4 * CYCLES);
    $fatal(1, "FAIL: formal_ft_queue_sim watchdog");
  end

  // Bursts of pushes and of pops so that the queue fills and drains
  initial begin
    void'($urandom(32'd2));
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      phase            = (cycle / 97) % 3;
      push_valid       = !u_harness.full && (($urandom % 4) < ((phase == 0) ? 3 : 1));
      push_job         = ft_job_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      pop              = ($urandom % 4) < ((phase == 1) ? 3 : 1);
      pick_first_push  = ($urandom % 40) == 0;
      pick_second_push = ($urandom % 8) == 0;
      @(posedge clk);
      #0.5;
    end
    $display("PASS: formal_ft_queue_sim");
    $finish;
  end

endmodule
