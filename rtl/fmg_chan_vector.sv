// Pipelined vectoring CORDIC, angle of a complex value
//
// A negative real part is first turned through pi, then sixteen micro-rotations
// drive the imaginary part to zero while the angle accumulates. The angle comes
// out in units of 2^-18 of a turn, and side data travels with each value.
module fmg_chan_vector #(
    parameter int unsigned IN_W = 24,
    parameter type side_t = logic,
    localparam int unsigned ANGLE_OUT_W = 18
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic signed [       IN_W-1:0] in_re,
    input  logic signed [       IN_W-1:0] in_im,
    input  side_t                         in_side,
    output logic                          out_valid,
    output logic signed [ANGLE_OUT_W-1:0] out_angle,
    output side_t                         out_side
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned GUARD_W = 2;
  localparam int unsigned XY_W = IN_W + 2 + GUARD_W;
  localparam int unsigned ANGLE_W = 20;
  localparam int unsigned STAGES = ITERATIONS + 2;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1 << (ANGLE_W - 1));

  // atan(2^-i) in units of 2^-20 of a turn
  localparam logic [ITERATIONS-1:0][ANGLE_W-1:0] ATAN_TABLE = {
    20'd5,
    20'd10,
    20'd20,
    20'd41,
    20'd81,
    20'd163,
    20'd326,
    20'd652,
    20'd1304,
    20'd2607,
    20'd5213,
    20'd10417,
    20'd20753,
    20'd40884,
    20'd77376,
    20'd131072
  };

  logic        [ STAGES-1:0] valid_q;
  logic signed [   XY_W-1:0] x_q        [  ITERATIONS];
  logic signed [   XY_W-1:0] y_q        [  ITERATIONS];
  logic        [ANGLE_W-1:0] z_q        [ITERATIONS+1];
  side_t                     side_q     [ITERATIONS+1];

  logic signed [   XY_W-1:0] in_re_wide;
  logic signed [   XY_W-1:0] in_im_wide;
  logic        [ANGLE_W-1:0] z_rounded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // Turn the left half plane through pi
  assign in_re_wide = XY_W'(in_re) <<< GUARD_W;
  assign in_im_wide = XY_W'(in_im) <<< GUARD_W;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (in_re < 0) begin
        x_q[0] <= -in_re_wide;
        y_q[0] <= -in_im_wide;
        z_q[0] <= HALF_TURN;
      end else begin
        x_q[0] <= in_re_wide;
        y_q[0] <= in_im_wide;
        z_q[0] <= '0;
      end
      side_q[0] <= in_side;
    end
  end

  // Micro-rotations
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        z_q[i+1] <= (y_q[i] >= 0) ? z_q[i] + ATAN_TABLE[i] : z_q[i] - ATAN_TABLE[i];
        side_q[i+1] <= side_q[i];
      end
    end

    // The last micro-rotation only settles the angle
    if (i < ITERATIONS - 1) begin : g_vector
      always_ff @(posedge clk) begin
        if (valid_q[i]) begin
          if (y_q[i] >= 0) begin
            x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
            y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          end else begin
            x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
            y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          end
        end
      end
    end
  end

  // Round to the output angle
  assign z_rounded = z_q[ITERATIONS] + ANGLE_W'(1 << (ANGLE_W - ANGLE_OUT_W - 1));

  always_ff @(posedge clk) begin
    if (valid_q[ITERATIONS]) begin
      out_angle <= ANGLE_OUT_W'(z_rounded >> (ANGLE_W - ANGLE_OUT_W));
      out_side  <= side_q[ITERATIONS];
    end
  end

  assign out_valid = valid_q[STAGES-1];

endmodule
