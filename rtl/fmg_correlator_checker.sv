// Assertions for fmg_correlator
module fmg_correlator_checker
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sched_corr_valid,
    input logic      [STREAM_W-1:0] sched_corr_stream,
    input logic                     corr_sched_valid,
    input corr_out_t                corr_sched_out
);

  localparam int unsigned AGE_W = $clog2(NUM_SLOTS) + 1;

  logic [AGE_W-1:0] age_q[NUM_SLOTS];
  logic [CORR_LATENCY:1] flight_valid_q;
  logic [CORR_LATENCY:1][STREAM_W-1:0] flight_stream_q;
  logic in_flight;

  // Cycles since each stream's last input, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) age_q[s] <= AGE_W'(NUM_SLOTS);
      flight_valid_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (sched_corr_valid && sched_corr_stream == STREAM_W'(s)) begin
          age_q[s] <= AGE_W'(1);
        end else if (age_q[s] != AGE_W'(NUM_SLOTS)) begin
          age_q[s] <= age_q[s] + 1'b1;
        end
      end
      flight_valid_q <= {flight_valid_q[CORR_LATENCY-1:1], sched_corr_valid};
    end
  end

  always_ff @(posedge clk) begin
    flight_stream_q <= {flight_stream_q[CORR_LATENCY-1:1], sched_corr_stream};
  end

  // The state store is read and written back without forwarding, so no
  // sample of the same stream may still be in the pipeline
  always_comb begin
    in_flight = 1'b0;
    for (int k = 1; k <= CORR_LATENCY; k++) begin
      if (flight_valid_q[k] && flight_stream_q[k] == sched_corr_stream) in_flight = 1'b1;
    end
  end

  property p_stream_spacing;
    @(posedge clk) disable iff (!rst_n)
    sched_corr_valid |-> age_q[sched_corr_stream] == AGE_W'(NUM_SLOTS);
  endproperty

  property p_no_forwarding;
    @(posedge clk) disable iff (!rst_n) sched_corr_valid |-> !in_flight;
  endproperty

  property p_stream_range;
    @(posedge clk) disable iff (!rst_n) sched_corr_valid |-> 32'(sched_corr_stream) < NUM_STREAMS;
  endproperty

  property p_latency_forward;
    @(posedge clk) disable iff (!rst_n) sched_corr_valid |-> ##CORR_LATENCY corr_sched_valid;
  endproperty

  property p_latency_backward;
    @(posedge clk) disable iff (!rst_n) corr_sched_valid |-> flight_valid_q[CORR_LATENCY];
  endproperty

  property p_stream_kept;
    @(posedge clk) disable iff (!rst_n)
    corr_sched_valid |-> corr_sched_out.stream == flight_stream_q[CORR_LATENCY];
  endproperty

  property p_valid_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        corr_sched_valid
    );
  endproperty

  property p_output_known;
    @(posedge clk) disable iff (!rst_n) corr_sched_valid |-> !$isunknown(
        corr_sched_out
    );
  endproperty

  a_stream_spacing :
  assert property (p_stream_spacing)
  else $error("correlator: stream %0d input within %0d cycles", sched_corr_stream, NUM_SLOTS);

  a_no_forwarding :
  assert property (p_no_forwarding)
  else $error("correlator: stream %0d still in the pipeline", sched_corr_stream);

  a_stream_range :
  assert property (p_stream_range)
  else $error("correlator: stream %0d out of range", sched_corr_stream);

  a_latency_forward :
  assert property (p_latency_forward)
  else $error("correlator: input without output");

  a_latency_backward :
  assert property (p_latency_backward)
  else $error("correlator: output without input");

  a_stream_kept :
  assert property (p_stream_kept)
  else $error("correlator: output stream differs from input");

  a_valid_known :
  assert property (p_valid_known)
  else $error("correlator: unknown output valid");

  a_output_known :
  assert property (p_output_known)
  else $error("correlator: unknown output");

endmodule

bind fmg_correlator fmg_correlator_checker #(
    .NUM_STREAMS(NUM_STREAMS)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .sched_corr_valid (sched_corr_valid),
    .sched_corr_stream(sched_corr_in.stream),
    .corr_sched_valid (corr_sched_valid),
    .corr_sched_out   (corr_sched_out)
);
