// Assertions for fmg_ingress
module fmg_ingress_checker
  import fmg_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 32,
    localparam int unsigned LEVEL_W     = $clog2(INPUT_FIFO_DEPTH) + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     beat_fifo_valid_q1,
    input logic                     beat_bad_tid,
    input logic                     beat_disabled,
    input logic                     beat_overflow,
    input logic                     beat_accepted,
    input logic       [LEVEL_W-1:0] beat_level,
    input logic                     pop_hit,
    input logic       [LEVEL_W-1:0] pop_level,
    input logic       [LEVEL_W-1:0] level_q             [NUM_SLOTS],
    input logic                     ingress_sched_valid,
    // Only the three counters the ingress drives are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input count_bus_t               ingress_regs_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     ingress_regs_bad_tid
);

  // One outcome per beat
  property p_one_outcome;
    @(posedge clk) disable iff (!rst_n) beat_fifo_valid_q1 |-> $onehot(
        {beat_bad_tid, beat_disabled, beat_overflow, beat_accepted}
    );
  endproperty

  property p_no_outcome_without_beat;
    @(posedge clk) disable iff (!rst_n) !beat_fifo_valid_q1 |->
        !(beat_bad_tid || beat_disabled || beat_overflow || beat_accepted);
  endproperty

  // A full FIFO never takes a beat
  property p_accept_not_full;
    @(posedge clk) disable iff (!rst_n) beat_accepted |-> (beat_level < LEVEL_W'(INPUT_FIFO_DEPTH));
  endproperty

  // An empty FIFO never returns data
  property p_pop_not_empty;
    @(posedge clk) disable iff (!rst_n) pop_hit |-> (pop_level != '0);
  endproperty

  property p_valid_after_hit;
    @(posedge clk) disable iff (!rst_n) ingress_sched_valid == $past(
        pop_hit
    );
  endproperty

  // Events follow their beat by one cycle
  property p_accept_counted;
    @(posedge clk) disable iff (!rst_n) ingress_regs_count[CNT_ACCEPTED].valid == $past(
        beat_accepted
    );
  endproperty

  property p_overflow_counted;
    @(posedge clk) disable iff (!rst_n) ingress_regs_count[CNT_OVERFLOW].valid == $past(
        beat_overflow
    );
  endproperty

  property p_disabled_counted;
    @(posedge clk) disable iff (!rst_n) ingress_regs_count[CNT_DISABLED].valid == $past(
        beat_disabled
    );
  endproperty

  property p_bad_tid_flagged;
    @(posedge clk) disable iff (!rst_n) ingress_regs_bad_tid == $past(
        beat_bad_tid
    );
  endproperty

  a_one_outcome :
  assert property (p_one_outcome)
  else $error("ingress: beat without exactly one outcome");

  a_no_outcome_without_beat :
  assert property (p_no_outcome_without_beat)
  else $error("ingress: outcome without a beat");

  a_accept_not_full :
  assert property (p_accept_not_full)
  else $error("ingress: beat accepted into a full FIFO");

  a_pop_not_empty :
  assert property (p_pop_not_empty)
  else $error("ingress: pop data from an empty FIFO");

  a_valid_after_hit :
  assert property (p_valid_after_hit)
  else $error("ingress: pop response does not follow its pop");

  a_accept_counted :
  assert property (p_accept_counted)
  else $error("ingress: accepted beat not counted");

  a_overflow_counted :
  assert property (p_overflow_counted)
  else $error("ingress: overflow not counted");

  a_disabled_counted :
  assert property (p_disabled_counted)
  else $error("ingress: disabled drop not counted");

  a_bad_tid_flagged :
  assert property (p_bad_tid_flagged)
  else $error("ingress: bad TID not flagged");

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_level
    a_level_bound :
    assert property (@(posedge clk) disable iff (!rst_n) level_q[s] <= LEVEL_W'(INPUT_FIFO_DEPTH))
    else $error("ingress: FIFO %0d level above its depth", s);
  end

endmodule

bind fmg_ingress fmg_ingress_checker #(
    .NUM_STREAMS(NUM_STREAMS)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .beat_fifo_valid_q1  (beat_fifo_valid_q1),
    .beat_bad_tid        (beat_bad_tid),
    .beat_disabled       (beat_disabled),
    .beat_overflow       (beat_overflow),
    .beat_accepted       (beat_accepted),
    .beat_level          (beat_level),
    .pop_hit             (pop_hit),
    .pop_level           (pop_level),
    .level_q             (level_q),
    .ingress_sched_valid (ingress_sched_valid),
    .ingress_regs_count  (ingress_regs_count),
    .ingress_regs_bad_tid(ingress_regs_bad_tid)
);
