// Pipelined rotation CORDIC giving the cosine and sine of an angle
//
// The start vector is pre-scaled by the inverse CORDIC gain, so the outputs
// need no correction multiply. Angles beyond a quarter turn start from the
// opposite vector. Side data travels with each angle.
module fmg_chan_rotate #(
    parameter type side_t = logic,
    localparam int unsigned ANGLE_W = 20,
    localparam int unsigned TRIG_W = 18
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic        [ANGLE_W-1:0] in_angle,
    input  side_t                     in_side,
    output logic                      out_valid,
    output logic signed [ TRIG_W-1:0] out_cos,
    output logic signed [ TRIG_W-1:0] out_sin,
    output side_t                     out_side
);

  localparam int unsigned ITERATIONS = 18;
  localparam int unsigned GUARD_W = 3;
  // The vector grows to just under 2^19 and each truncated shift adds less
  // than an LSB, so both parts stay far inside 21 bits
  localparam int unsigned XY_W = TRIG_W + GUARD_W;
  localparam int unsigned STAGES = ITERATIONS + 2;

  // 2^19 / 1.6467602581, the inverse gain of 18 micro-rotations
  localparam logic signed [XY_W-1:0] START_X = XY_W'(318375);
  localparam logic signed [ANGLE_W-1:0] QUARTER_TURN = ANGLE_W'(1 << (ANGLE_W - 2));
  localparam logic signed [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1 << (ANGLE_W - 1));
  localparam logic signed [TRIG_W-1:0] TRIG_MAX = TRIG_W'((1 << (TRIG_W - 1)) - 1);

  // atan(2^-i) in units of 2^-20 of a turn
  localparam logic [ITERATIONS-1:0][ANGLE_W-1:0] ATAN_TABLE = {
    20'd1,
    20'd3,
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

  // Width of z before micro-rotation i. The folded angle is within a
  // quarter turn, and a step from a bound B leaves at most max(a, B - a)
  // for the table angle a, so the bits above that width are sign copies.
  function automatic int unsigned z_width(int unsigned stage);
    longint bound = longint'(QUARTER_TURN);
    for (int unsigned i = 0; i < stage; i++) begin
      longint step = longint'(ATAN_TABLE[i]);
      bound = (bound - step > step) ? bound - step : step;
    end
    return $clog2(bound + 1) + 1;
  endfunction

  logic        [ STAGES-1:0] valid_q;
  logic signed [   XY_W-1:0] x_q         [ITERATIONS+1];
  logic signed [   XY_W-1:0] y_q         [ITERATIONS+1];
  logic signed [ANGLE_W-1:0] z_q         [  ITERATIONS];
  side_t                     side_q      [ITERATIONS+1];

  logic signed [ANGLE_W-1:0] angle;
  logic signed [   XY_W-1:0] cos_rounded;
  logic signed [   XY_W-1:0] sin_rounded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // Fold into the right half plane
  assign angle = $signed(in_angle);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      y_q[0] <= '0;
      if (angle > QUARTER_TURN) begin
        x_q[0] <= -START_X;
        z_q[0] <= angle - HALF_TURN;
      end else if (angle < -QUARTER_TURN) begin
        x_q[0] <= -START_X;
        z_q[0] <= angle + HALF_TURN;
      end else begin
        x_q[0] <= START_X;
        z_q[0] <= angle;
      end
      side_q[0] <= in_side;
    end
  end

  // Micro-rotations
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        if (z_q[i] >= 0) begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        end else begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        end
        side_q[i+1] <= side_q[i];
      end
    end

    if (i < ITERATIONS - 1) begin : g_angle
      localparam int unsigned NEXT_W = z_width(i + 1);

      always_ff @(posedge clk) begin
        if (valid_q[i]) begin
          z_q[i+1] <= ANGLE_W'($signed(NEXT_W'((z_q[i] >= 0) ? z_q[i] - ANGLE_W'(ATAN_TABLE[i])
                                                            : z_q[i] + ANGLE_W'(ATAN_TABLE[i]))));
        end
      end
    end
  end

  // Round off the guard bits
  assign cos_rounded = (x_q[ITERATIONS] + XY_W'(1 << (GUARD_W - 1))) >>> GUARD_W;
  assign sin_rounded = (y_q[ITERATIONS] + XY_W'(1 << (GUARD_W - 1))) >>> GUARD_W;

  always_ff @(posedge clk) begin
    if (valid_q[ITERATIONS]) begin
      out_cos  <= saturate(cos_rounded);
      out_sin  <= saturate(sin_rounded);
      out_side <= side_q[ITERATIONS];
    end
  end

  assign out_valid = valid_q[STAGES-1];

  function automatic logic signed [TRIG_W-1:0] saturate(logic signed [XY_W-1:0] value);
    if (value > XY_W'(TRIG_MAX)) begin
      return TRIG_MAX;
    end else if (value < -XY_W'(TRIG_MAX)) begin
      return -TRIG_MAX;
    end
    return TRIG_W'(value);
  endfunction

endmodule
