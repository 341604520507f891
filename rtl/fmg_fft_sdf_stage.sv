// Radix-2 single-path delay-feedback butterfly of the FFT
//
// The first DELAY samples of every 2*DELAY go into the feedback delay while
// the delay's older contents leave, and the next DELAY samples meet their
// partners from the delay: the sum leaves at once and the difference goes
// back into the delay to leave during the following half period. With
// MINUS_J set, the partner arriving in the last quarter of every 4*DELAY is
// turned by -j first, which makes this the second half of a radix-2^2 pair.
module fmg_fft_sdf_stage #(
    parameter int unsigned DELAY = 4,
    parameter int unsigned IN_W = 16,
    parameter bit MINUS_J = 1'b0,
    localparam int unsigned OUT_W = IN_W + 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_first,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    output logic                    out_first,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  import fmg_pkg::BIN_W;

  localparam int unsigned LOG_DELAY = $clog2(DELAY);

  logic        [BIN_W-1:0] position;
  logic        [BIN_W-1:0] position_q;
  logic                    armed_q;
  logic                    combine;
  logic                    turn;

  logic signed [OUT_W-1:0] held_re;
  logic signed [OUT_W-1:0] held_im;
  logic signed [ IN_W-1:0] operand_re;
  logic signed [ IN_W-1:0] operand_im;
  logic signed [OUT_W-1:0] sum_re;
  logic signed [OUT_W-1:0] sum_im;
  logic signed [OUT_W-1:0] difference_re;
  logic signed [OUT_W-1:0] difference_im;
  logic signed [OUT_W-1:0] feed_re;
  logic signed [OUT_W-1:0] feed_im;

  // Window position
  assign position = in_first ? '0 : position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else begin
      position_q <= position + 1'b1;
    end
  end

  assign combine = position[LOG_DELAY];

  if (MINUS_J) begin : g_turn
    assign turn = position[LOG_DELAY] && position[LOG_DELAY+1];
  end else begin : g_straight
    assign turn = 1'b0;
  end

  // Butterfly
  assign operand_re = turn ? in_im : in_re;
  assign operand_im = turn ? in_re : in_im;

  assign sum_re = held_re + operand_re;
  assign difference_re = held_re - operand_re;
  assign sum_im = turn ? held_im - operand_im : held_im + operand_im;
  assign difference_im = turn ? held_im + operand_im : held_im - operand_im;

  assign feed_re = combine ? difference_re : OUT_W'(in_re);
  assign feed_im = combine ? difference_im : OUT_W'(in_im);

  fmg_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH(2 * OUT_W)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({feed_im, feed_re}),
      .out_data({held_im, held_re})
  );

  always_ff @(posedge clk) begin
    out_re <= combine ? sum_re : held_re;
    out_im <= combine ? sum_im : held_im;
  end

  // First output is the sum of the first pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q   <= 1'b0;
      out_first <= 1'b0;
    end else begin
      if (in_first || position == BIN_W'(DELAY)) begin
        armed_q <= in_first;
      end
      out_first <= armed_q && position == BIN_W'(DELAY);
    end
  end

endmodule
