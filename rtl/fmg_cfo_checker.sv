// Assertions for fmg_cfo
module fmg_cfo_checker
  import fmg_pkg::*;
#(
    parameter int unsigned LATENCY = 30
) (
    input logic    clk,
    input logic    rst_n,
    input logic    sched_cfo_valid,
    input logic [STREAM_W-1:0] sched_cfo_stream,
    input logic [EPOCH_W-1:0] sched_cfo_epoch,
    input logic    cfo_ft_valid,
    input ft_job_t cfo_ft_job,
    input logic    queue_push,
    input logic [$clog2(NUM_SLOTS):0] queue_count
);

  localparam int unsigned AGE_W = $clog2(NUM_SLOTS) + 1;

  logic [AGE_W-1:0] age_q;
  logic [LATENCY:1] flight_q;
  logic [STREAM_W-1:0] stream_q;
  logic [EPOCH_W-1:0] epoch_q;

  // Cycles since the last request, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[LATENCY-1:1], sched_cfo_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (sched_cfo_valid) begin
      stream_q <= sched_cfo_stream;
      epoch_q  <= sched_cfo_epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= AGE_W'(NUM_SLOTS);
    end else if (sched_cfo_valid) begin
      age_q <= AGE_W'(1);
    end else if (age_q != AGE_W'(NUM_SLOTS)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // One launch a round
  property p_request_spacing;
    @(posedge clk) disable iff (!rst_n) sched_cfo_valid |-> age_q == AGE_W'(NUM_SLOTS);
  endproperty

  property p_latency_forward;
    @(posedge clk) disable iff (!rst_n) sched_cfo_valid |-> ##LATENCY cfo_ft_valid;
  endproperty

  property p_latency_backward;
    @(posedge clk) disable iff (!rst_n) cfo_ft_valid |-> flight_q[LATENCY];
  endproperty

  property p_job_kept;
    @(posedge clk) disable iff (!rst_n)
    cfo_ft_valid |-> cfo_ft_job.stream == stream_q && cfo_ft_job.epoch == epoch_q;
  endproperty

  property p_output_known;
    @(posedge clk) disable iff (!rst_n) cfo_ft_valid |-> !$isunknown(
        cfo_ft_job
    );
  endproperty

  // Every stream has at most one job posted, so the queue never overflows
  property p_queue_room;
    @(posedge clk) disable iff (!rst_n) queue_push |-> queue_count < ($clog2(
        NUM_SLOTS
    ) + 1)'(NUM_SLOTS);
  endproperty

  a_queue_room :
  assert property (p_queue_room)
  else $error("cfo: request queue overflow");

  a_request_spacing :
  assert property (p_request_spacing)
  else $error("cfo: request within %0d cycles of the previous one", NUM_SLOTS);

  a_latency_forward :
  assert property (p_latency_forward)
  else $error("cfo: request without estimate");

  a_latency_backward :
  assert property (p_latency_backward)
  else $error("cfo: estimate without request");

  a_job_kept :
  assert property (p_job_kept)
  else $error("cfo: job changed on the way");

  a_output_known :
  assert property (p_output_known)
  else $error("cfo: unknown job");

endmodule

bind fmg_cfo fmg_cfo_checker #(
    .LATENCY(LATENCY)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sched_cfo_valid (launch_valid),
    .sched_cfo_stream(launch_request.job.stream),
    .sched_cfo_epoch (launch_request.job.epoch),
    .queue_push      (sched_cfo_valid),
    .queue_count     (queue_count_q),
    .cfo_ft_valid    (cfo_ft_valid),
    .cfo_ft_job      (cfo_ft_job)
);
