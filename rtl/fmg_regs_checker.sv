// Assertions for fmg_regs
module fmg_regs_checker
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned APB_ADDR_W  = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  irq,
    input logic [ NUM_SLOTS-1:0] regs_all_enable,
    input logic [ NUM_SLOTS-1:0] regs_sched_restart,
    input logic                  regs_win_build,
    input logic                  regs_ref_write,
    input logic                  captured_q,
    input logic                  idle_q,
    input logic [           9:0] irq_status_q,
    input logic [           9:0] irq_enable_q
);

  localparam logic [NUM_SLOTS-1:0] STREAM_MASK = NUM_SLOTS'((64'd1 << NUM_STREAMS) - 1);

  // APB master rules
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && captured_q |-> $past(
      psel
  ));

  a_wait_holds_request :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready
      |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // No transfer is accepted in reset. A simulation that starts in reset
  // applies it only on the first edge, so the check starts on the second.
  logic in_reset_q = 1'b0;

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
  end

  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !pready);

  a_done_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> captured_q);

  // Commands
  a_build_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_win_build |=> !regs_win_build);

  a_build_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_win_build |-> $past(idle_q));

  a_restart_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sched_restart != '0
      |=> regs_sched_restart == '0);

  a_restart_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_sched_restart & ~STREAM_MASK) == '0);

  a_enable_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_all_enable & ~STREAM_MASK) == '0);

  // Table writes
  a_table_write_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ref_write |-> idle_q && pstrb == 4'hF);

  // Interrupt level
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

endmodule

bind fmg_regs fmg_regs_checker #(
    .NUM_STREAMS(NUM_STREAMS),
    .APB_ADDR_W (APB_ADDR_W)
) u_fmg_regs_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .irq               (irq),
    .regs_all_enable   (regs_all_enable),
    .regs_sched_restart(regs_sched_restart),
    .regs_win_build    (regs_win_build),
    .regs_ref_write    (regs_ref_write),
    .captured_q        (captured_q),
    .idle_q            (idle_q),
    .irq_status_q      (irq_status_q),
    .irq_enable_q      (irq_enable_q)
);
