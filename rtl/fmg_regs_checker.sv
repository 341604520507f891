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
    input logic [           9:0] irq_enable_q,

    // Counters
    input count_bus_t                count_bus        [NUM_COUNT_SOURCES],
    input logic                      counter_access,
    input logic                      counter_done_q,
    input logic                      counter_done,
    input logic       [STREAM_W-1:0] counter_stream,
    input logic                      pending_overflow,
    input logic                      ram_read,
    input logic       [STREAM_W-1:0] ram_read_address,
    input logic                      ram_write,
    input logic       [STREAM_W-1:0] ram_write_address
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

  // Wait states. Only a counter access waits, and never past the drain of
  // its stream a full round after its setup.
  localparam int unsigned MAX_WAIT_STATES = NUM_SLOTS + 1;

  int unsigned wait_states_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_states_q <= 0;
    end else if (psel && penable && !pready) begin
      wait_states_q <= wait_states_q + 1;
    end else begin
      wait_states_q <= 0;
    end
  end

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_states_q <= MAX_WAIT_STATES);

  a_wait_only_counters :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && captured_q && !pready
      |-> counter_access);

  a_counter_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) counter_access
      |-> 32'(counter_stream) < NUM_STREAMS);

  a_one_drain_per_access :
  assert property (@(posedge clk) disable iff (!rst_n) counter_done |-> counter_access
      && !counter_done_q);

  a_ready_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) counter_done |=> pready);

  // Pending counts and the counter RAM
  a_pending_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_overflow);

  a_drain_reads_unwritten_word :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read && ram_write
      |-> ram_read_address != ram_write_address);

  logic [NUM_COUNTERS-1:0] unreported_event;

  always_comb begin
    unreported_event = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      for (int b = 0; b < NUM_COUNT_SOURCES; b++) begin
        if (!COUNTER_SOURCES[c][b] && count_bus[b][c].valid) begin
          unreported_event[c] = 1'b1;
        end
      end
    end
  end

  a_events_from_sources :
  assert property (@(posedge clk) disable iff (!rst_n) unreported_event == '0);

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
    .irq_enable_q      (irq_enable_q),
    .count_bus         (count_bus),
    .counter_access    (counter_access),
    .counter_done_q    (counter_done_q),
    .counter_done      (counter_done),
    .counter_stream    (access_q.stream),
    .pending_overflow  (u_counters.pending_overflow),
    .ram_read          (u_counters.drain_slot),
    .ram_read_address  (STREAM_W'(u_counters.drain_address)),
    .ram_write         (u_counters.drain_valid_q1),
    .ram_write_address (STREAM_W'(u_counters.drain_address_q1))
);
