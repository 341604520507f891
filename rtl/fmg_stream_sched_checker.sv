// Assertions for fmg_stream_sched
module fmg_stream_sched_checker
  import fmg_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sched_ingress_pop,
    input logic         [ STREAM_W-1:0] sched_ingress_stream,
    input hist_addr_t                   sched_hist_read_a,
    input logic                         sched_read_b_valid,
    input logic         [ STREAM_W-1:0] sched_read_b_stream,
    input hist_addr_t                   sched_hist_write,
    input logic                         sched_corr_valid,
    input logic         [ STREAM_W-1:0] sched_corr_stream,
    input logic                         corr_sched_valid,
    input logic         [ STREAM_W-1:0] corr_sched_stream,
    input logic                         context_write_enable,
    input logic         [ STREAM_W-1:0] context_write_stream,
    input logic                         sched_cfo_valid,
    input logic         [ STREAM_W-1:0] sched_cfo_stream,
    input logic                         ft_sched_decision_valid,
    input logic         [ STREAM_W-1:0] ft_sched_decision_stream,
    input logic         [NUM_SLOTS-1:0] decision_pending_q,
    input window_done_t                 win_sched_done,
    input logic         [  INDEX_W-1:0] done_stream_index
);

  // Stage of each access, counted from the pop
  localparam int unsigned READ_A_STAGE = 2;
  localparam int unsigned READ_B_STAGE = READ_A_STAGE + 1;
  localparam int unsigned WRITE_STAGE = READ_A_STAGE + 4;
  localparam int unsigned CORR_STAGE = READ_B_STAGE + HIST_READ_LATENCY + 1;
  localparam int unsigned UPDATE_STAGE = CORR_STAGE + CORR_LATENCY + 1;

  // Popped stream of each past cycle
  typedef struct packed {
    logic                pop;
    logic [STREAM_W-1:0] stream;
  } slot_t;

  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
  } corr_t;

  slot_t slot_history[UPDATE_STAGE+2];
  corr_t corr_history[CORR_LATENCY+1];
  logic [HIST_COL_W-1:0] read_a_column_history[WRITE_STAGE-READ_A_STAGE+1];

  assign slot_history[0]          = '{pop: sched_ingress_pop, stream: sched_ingress_stream};
  assign corr_history[0]          = '{valid: sched_corr_valid, stream: sched_corr_stream};
  assign read_a_column_history[0] = sched_hist_read_a.column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= UPDATE_STAGE + 1; k++) begin
        slot_history[k] <= '0;
      end
      for (int k = 1; k <= CORR_LATENCY; k++) begin
        corr_history[k] <= '0;
      end
    end else begin
      for (int k = 1; k <= UPDATE_STAGE + 1; k++) begin
        slot_history[k] <= slot_history[k-1];
      end
      for (int k = 1; k <= CORR_LATENCY; k++) begin
        corr_history[k] <= corr_history[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 1; k <= WRITE_STAGE - READ_A_STAGE; k++) begin
      read_a_column_history[k] <= read_a_column_history[k-1];
    end
  end

  // The last window is read only once its last sample is in, so its search
  // sample is at most SEARCH_GUARD plus the largest prefix ahead
  localparam int DONE_AHEAD_MAX = SEARCH_GUARD + 64;

  logic signed [SEARCH_FROM_W-1:0] done_ahead;

  assign done_ahead = win_sched_done.search_from - done_stream_index[SEARCH_FROM_W-1:0];

  function automatic logic in_slot(slot_t slot, logic [STREAM_W-1:0] stream);
    return slot.pop && (slot.stream == stream);
  endfunction

  // Every access belongs to the stream popped in its slot
  property p_read_a_slot;
    @(posedge clk) disable iff (!rst_n) sched_hist_read_a.valid |-> in_slot(
        slot_history[READ_A_STAGE], sched_hist_read_a.stream
    );
  endproperty

  property p_read_b_slot;
    @(posedge clk) disable iff (!rst_n) sched_read_b_valid |-> in_slot(
        slot_history[READ_B_STAGE], sched_read_b_stream
    );
  endproperty

  property p_write_slot;
    @(posedge clk) disable iff (!rst_n) sched_hist_write.valid |-> in_slot(
        slot_history[WRITE_STAGE], sched_hist_write.stream
    ) && (sched_hist_write.column == read_a_column_history[WRITE_STAGE-READ_A_STAGE]);
  endproperty

  property p_corr_slot;
    @(posedge clk) disable iff (!rst_n) sched_corr_valid |-> in_slot(
        slot_history[CORR_STAGE], sched_corr_stream
    );
  endproperty

  property p_context_slot;
    @(posedge clk) disable iff (!rst_n) context_write_enable |-> in_slot(
        slot_history[UPDATE_STAGE], context_write_stream
    );
  endproperty

  property p_job_slot;
    @(posedge clk) disable iff (!rst_n) sched_cfo_valid |-> in_slot(
        slot_history[UPDATE_STAGE+1], sched_cfo_stream
    );
  endproperty

  // The correlator answers every sample once, for the same stream
  property p_corr_latency;
    @(posedge clk) disable iff (!rst_n) corr_sched_valid == corr_history[CORR_LATENCY].valid;
  endproperty

  property p_corr_stream;
    @(posedge clk) disable iff (!rst_n) corr_sched_valid |->
        (corr_sched_stream == corr_history[CORR_LATENCY].stream);
  endproperty

  // One decision per stream waits at a time
  property p_one_decision;
    @(posedge clk) disable iff (!rst_n) ft_sched_decision_valid |->
        !decision_pending_q[ft_sched_decision_stream];
  endproperty

  property p_done_near;
    @(posedge clk) disable iff (!rst_n) win_sched_done.valid |-> done_ahead <= DONE_AHEAD_MAX;
  endproperty

  a_read_a_slot :
  assert property (p_read_a_slot)
  else $error("stream sched: read A outside its stream's slot");

  a_read_b_slot :
  assert property (p_read_b_slot)
  else $error("stream sched: read B outside its stream's slot");

  a_write_slot :
  assert property (p_write_slot)
  else $error("stream sched: history write outside its stream's slot");

  a_corr_slot :
  assert property (p_corr_slot)
  else $error("stream sched: correlator input outside its stream's slot");

  a_context_slot :
  assert property (p_context_slot)
  else $error("stream sched: context write-back outside its stream's slot");

  a_job_slot :
  assert property (p_job_slot)
  else $error("stream sched: job posted outside its stream's slot");

  a_corr_latency :
  assert property (p_corr_latency)
  else $error("stream sched: correlator result count differs from inputs");

  a_corr_stream :
  assert property (p_corr_stream)
  else $error("stream sched: correlator result for another stream");

  a_one_decision :
  assert property (p_one_decision)
  else $error("stream sched: decision arrived while another one waits");

  a_done_near :
  assert property (p_done_near)
  else $error("stream sched: window-done event too far ahead of its stream");

endmodule

bind fmg_stream_sched fmg_stream_sched_checker u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_ingress_pop       (sched_ingress_pop),
    .sched_ingress_stream    (sched_ingress_stream),
    .sched_hist_read_a       (sched_hist_read_a),
    .sched_read_b_valid      (sched_hist_read_b.valid),
    .sched_read_b_stream     (sched_hist_read_b.stream),
    .sched_hist_write        (sched_hist_write),
    .sched_corr_valid        (sched_corr_valid),
    .sched_corr_stream       (sched_corr_in.stream),
    .corr_sched_valid        (corr_sched_valid),
    .corr_sched_stream       (corr_sched_out.stream),
    .context_write_enable    (context_write_enable),
    .context_write_stream    (token_s[STAGE_UPDATE].stream),
    .sched_cfo_valid         (sched_cfo_valid),
    .sched_cfo_stream        (sched_cfo_request.job.stream),
    .ft_sched_decision_valid (ft_sched_decision_valid),
    .ft_sched_decision_stream(ft_sched_decision.stream),
    .decision_pending_q      (decision_pending_q),
    .win_sched_done          (win_sched_done),
    .done_stream_index       (index_q[win_sched_done.stream])
);
