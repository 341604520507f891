// Formal harness for the busy flag of fmg_chan_pilot
//
// The flag ORs strip_valid_q and phase_ready_q with the other pipeline
// flags. We check that it is unchanged when those two terms are ANDed
// instead, from free starts, clears, pilots and inverses, so the tracker
// pipeline covers both terms in every reachable state.
module fmg_pilot_busy_formal
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 2,
    localparam int unsigned PILOT_ADDRESS_W = $clog2(NUM_STREAMS * NUM_PILOTS),
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input logic clk,

    input logic                          clear,
    input logic     [STREAM_INDEX_W-1:0] clear_stream,
    input logic                          start,
    input logic     [STREAM_INDEX_W-1:0] start_stream,
    input cplx18_t  [    NUM_PILOTS-1:0] start_pilots_packed,
    input inverse_t                      pilot_data
);

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under test
  cplx18_t                           start_pilots  [NUM_PILOTS];
  logic                              pilot_read;
  logic        [PILOT_ADDRESS_W-1:0] pilot_address;
  logic                              done;
  logic signed [         TURN_W-1:0] done_phase;
  logic signed [                7:0] done_frac;
  logic signed [         TURN_W-1:0] done_step;
  logic                              done_slip;
  logic                              done_later;
  logic                              busy;

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      start_pilots[p] = start_pilots_packed[p];
    end
  end

  fmg_chan_pilot #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .clear_stream (clear_stream),
      .start        (start),
      .start_stream (start_stream),
      .start_pilots (start_pilots),
      .pilot_read   (pilot_read),
      .pilot_address(pilot_address),
      .pilot_data   (pilot_data),
      .done         (done),
      .done_phase   (done_phase),
      .done_frac    (done_frac),
      .done_step    (done_step),
      .done_slip    (done_slip),
      .done_later   (done_later),
      .busy         (busy)
  );

  // Busy with the two terms ANDed
  logic busy_anded;

  assign busy_anded = u_dut.reading_q || u_dut.read_valid_q || u_dut.apply_valid
      || u_dut.vector_in_valid || u_dut.vector_out_valid
      || u_dut.strip_valid_q && u_dut.phase_ready_q || u_dut.pair_valid_q1
      || u_dut.pair_valid_q2 || u_dut.slope_ready_q || u_dut.phase_known_q
      || u_dut.finish_q1 || u_dut.done || u_dut.vector_count_q != '0;

  a_busy_same :
  assert property (@(posedge clk) !rst_n || busy_anded == busy);

  // Each term alone, so the check is not vacuous
  c_strip_alone :
  cover property (@(posedge clk) rst_n && u_dut.strip_valid_q && !u_dut.phase_ready_q);

  c_phase_alone :
  cover property (@(posedge clk) rst_n && u_dut.phase_ready_q && !u_dut.strip_valid_q);

  c_done :
  cover property (@(posedge clk) rst_n && done);

endmodule
