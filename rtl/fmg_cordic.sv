// Pipelined vectoring CORDIC
//
// The angle of (in_x, in_y) is found by first folding the vector into the
// right half-plane and then rotating it towards the positive x axis by
// atan(2^-i) at iteration i, one iteration a stage. The rotations add up to
// the angle, with pi as 2^(ANGLE_W-1), so the result wraps like any two's
// complement phase.
module fmg_cordic #(
    parameter int unsigned IN_W = 18,
    parameter int unsigned ANGLE_W = 20,
    parameter int unsigned ITERATIONS = 18
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_x,
    input  logic signed [   IN_W-1:0] in_y,
    output logic                      out_valid,
    output logic signed [ANGLE_W-1:0] out_angle
);

  // Three guard bits below the input and two above it. The vector is at most
  // sqrt(2) 2^(IN_W-1) long and grows by the gain of 1.65, under 4 times.
  localparam int unsigned GUARD_W = 3;
  localparam int unsigned XY_W = IN_W + GUARD_W + 2;
  localparam int unsigned TABLE_ANGLE_W = 24;
  localparam int unsigned MAX_ITERATIONS = 22;

  // round(atan(2^-i) / pi * 2^23)
  localparam logic [TABLE_ANGLE_W-1:0] ATAN_TABLE[MAX_ITERATIONS] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5,
      24'd3,
      24'd1
  };

  function automatic logic signed [ANGLE_W-1:0] atan_step(logic [4:0] i);
    logic [TABLE_ANGLE_W-1:0] rounded;
    rounded   = ATAN_TABLE[i] + (TABLE_ANGLE_W'(1) << (TABLE_ANGLE_W - ANGLE_W - 1));
    atan_step = ANGLE_W'(rounded >> (TABLE_ANGLE_W - ANGLE_W));
  endfunction

  logic        [ITERATIONS:0] valid_q;
  // The x of the last stage is never read, only the sign of y
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [    XY_W-1:0] x_q     [  ITERATIONS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    XY_W-1:0] y_q     [  ITERATIONS];
  logic signed [ ANGLE_W-1:0] z_q     [ITERATIONS+1];
  logic signed [    XY_W-1:0] x_wide;
  logic signed [    XY_W-1:0] y_wide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ITERATIONS-1:0], in_valid};
    end
  end

  // Fold into the right half-plane
  assign x_wide = XY_W'(in_x) <<< GUARD_W;
  assign y_wide = XY_W'(in_y) <<< GUARD_W;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (in_x < 0) begin
        x_q[0] <= -x_wide;
        y_q[0] <= -y_wide;
        z_q[0] <= {1'b1, {(ANGLE_W - 1) {1'b0}}};
      end else begin
        x_q[0] <= x_wide;
        y_q[0] <= y_wide;
        z_q[0] <= '0;
      end
    end
  end

  // Micro-rotations, the last one on the angle alone
  for (genvar i = 0; i < ITERATIONS - 1; i++) begin : g_iteration
    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        if (y_q[i] >= 0) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] + atan_step(5'(i));
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] - atan_step(5'(i));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ITERATIONS-1]) begin
      if (y_q[ITERATIONS-1] >= 0) begin
        z_q[ITERATIONS] <= z_q[ITERATIONS-1] + atan_step(5'(ITERATIONS - 1));
      end else begin
        z_q[ITERATIONS] <= z_q[ITERATIONS-1] - atan_step(5'(ITERATIONS - 1));
      end
    end
  end

  assign out_valid = valid_q[ITERATIONS];
  assign out_angle = z_q[ITERATIONS];

endmodule
