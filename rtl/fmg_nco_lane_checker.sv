// Assertions for fmg_nco_lane
module fmg_nco_lane_checker
  import fmg_pkg::*;
#(
    parameter int unsigned COEFF_W = 18
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    coefficient_valid,
    input logic signed [COEFF_W:0] cosine_sum,
    input logic signed [COEFF_W:0] sine_sum,
    input logic                    out_valid,
    input cplx16_t                 out_sample
);

  // Fixed latency, both ways
  property p_latency_forward;
    @(posedge clk) disable iff (!rst_n) in_valid |-> ##NCO_LATENCY out_valid;
  endproperty

  property p_latency_backward;
    @(posedge clk) disable iff (!rst_n) out_valid |-> $past(
        in_valid, NCO_LATENCY
    );
  endproperty

  property p_output_known;
    @(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
        out_sample
    );
  endproperty

  // Corrected coefficients fit their unsigned registers
  property p_cosine_range;
    @(posedge clk) disable iff (!rst_n) coefficient_valid |-> !cosine_sum[COEFF_W];
  endproperty

  property p_sine_range;
    @(posedge clk) disable iff (!rst_n) coefficient_valid |-> !sine_sum[COEFF_W];
  endproperty

  a_latency_forward :
  assert property (p_latency_forward)
  else $error("nco lane: input without output %0d cycles later", NCO_LATENCY);

  a_latency_backward :
  assert property (p_latency_backward)
  else $error("nco lane: output without input %0d cycles earlier", NCO_LATENCY);

  a_output_known :
  assert property (p_output_known)
  else $error("nco lane: unknown output sample");

  a_cosine_range :
  assert property (p_cosine_range)
  else $error("nco lane: cosine coefficient %0d out of range", cosine_sum);

  a_sine_range :
  assert property (p_sine_range)
  else $error("nco lane: sine coefficient %0d out of range", sine_sum);

endmodule

bind fmg_nco_lane fmg_nco_lane_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .coefficient_valid(valid_q[3]),
    .cosine_sum       (cosine_sum),
    .sine_sum         (sine_sum),
    .out_valid        (out_valid),
    .out_sample       (out_sample)
);
