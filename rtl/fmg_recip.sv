// Pipelined reciprocal of an unsigned integer
//
// The input is normalized to 1.17 by its leading one, a 256-entry table gives
// a seed good to about 9 bits, and one Newton step brings it to 17 bits. The
// result is 1/x = mantissa * 2^-(17 + lead) with the mantissa in
// [2^16, 2^17). Side data travels with each value so callers need no latency.
// The caller registers the Newton product, so that it can put it on a
// multiplier it shares.
module fmg_recip #(
    parameter int unsigned IN_W = 36,
    parameter type side_t = logic,
    localparam int unsigned LEAD_W = $clog2(IN_W),
    localparam int unsigned STEP_W = 18
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic  [  IN_W-1:0] in_value,
    input  side_t              in_side,
    output logic               out_valid,
    output logic               out_zero,
    output logic  [      16:0] out_mantissa,
    output logic  [LEAD_W-1:0] out_lead,
    output side_t              out_side,

    output logic                       step_valid,
    output logic signed [  STEP_W-1:0] step_seed,
    output logic signed [  STEP_W-1:0] step_delta,
    input  logic signed [2*STEP_W-1:0] step_product
);

  localparam int unsigned NORM_W = 18;
  localparam int unsigned SEED_INDEX_W = 8;
  localparam int unsigned SEED_ENTRIES = 1 << SEED_INDEX_W;
  localparam int unsigned PAD_W = (IN_W < NORM_W) ? NORM_W : IN_W;
  localparam int unsigned STAGES = 8;
  localparam int unsigned DELTA_W = 28;
  localparam int unsigned DELTA_SHIFT = 34 - (DELTA_W - NORM_W);
  localparam logic [NORM_W-1:0] MANT_MAX = NORM_W'((1 << 17) - 1);
  localparam logic [NORM_W-1:0] MANT_MIN = NORM_W'(1 << 16);

  typedef logic [SEED_ENTRIES-1:0][NORM_W-1:0] seed_table_t;

  // Seed is 2^17 over the middle of each table interval, rounded
  function automatic seed_table_t build_seed_table();
    seed_table_t table_value;
    for (int i = 0; i < SEED_ENTRIES; i++) begin
      longint numerator = longint'(1) << 26;
      longint denominator = longint'(SEED_ENTRIES * 2 + 1 + 2 * i);
      table_value[i] = NORM_W'((2 * numerator + denominator) / (2 * denominator));
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED_TABLE = build_seed_table();

  function automatic logic [LEAD_W-1:0] leading_one(logic [IN_W-1:0] value);
    logic [LEAD_W-1:0] position = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (value[i]) begin
        position = LEAD_W'(i);
      end
    end
    return position;
  endfunction

  logic [STAGES-1:0] valid_q;

  logic [IN_W-1:0] value_q1;
  side_t side_q1;

  logic [IN_W-1:0] value_q2;
  logic [LEAD_W-1:0] lead_q2;
  logic zero_q2;
  side_t side_q2;

  logic [NORM_W-1:0] norm_q3;
  logic [LEAD_W-1:0] lead_q3;
  logic zero_q3;
  side_t side_q3;

  logic [NORM_W-1:0] norm_q4;
  logic [NORM_W-1:0] seed_q4;
  logic [LEAD_W-1:0] lead_q4;
  logic zero_q4;
  side_t side_q4;

  logic [DELTA_W-1:0] error_q5;
  logic [NORM_W-1:0] seed_q5;
  logic [LEAD_W-1:0] lead_q5;
  logic zero_q5;
  side_t side_q5;

  logic signed [NORM_W-1:0] delta_q6;
  logic [NORM_W-1:0] seed_q6;
  logic [LEAD_W-1:0] lead_q6;
  logic zero_q6;
  side_t side_q6;

  logic signed [2*NORM_W:0] step_q7;
  logic [NORM_W-1:0] seed_q7;
  logic [LEAD_W-1:0] lead_q7;
  logic zero_q7;
  side_t side_q7;

  logic [PAD_W-1:0] shifted;
  logic [DELTA_W-1:0] delta_full;
  logic signed [NORM_W+1:0] refined;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // Leading one
  always_ff @(posedge clk) begin
    if (in_valid) begin
      value_q1 <= in_value;
      side_q1  <= in_side;
    end
    if (valid_q[0]) begin
      value_q2 <= value_q1;
      lead_q2  <= leading_one(value_q1);
      zero_q2  <= (value_q1 == '0);
      side_q2  <= side_q1;
    end
  end

  // Normalize to 1.17
  assign shifted = PAD_W'(value_q2) << (LEAD_W'(PAD_W - 1) - lead_q2);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      norm_q3 <= NORM_W'(shifted >> (PAD_W - NORM_W));
      lead_q3 <= lead_q2;
      zero_q3 <= zero_q2;
      side_q3 <= side_q2;
    end
  end

  // Seed lookup
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      norm_q4 <= norm_q3;
      seed_q4 <= SEED_TABLE[norm_q3[NORM_W-2-:SEED_INDEX_W]];
      lead_q4 <= lead_q3;
      zero_q4 <= zero_q3;
      side_q4 <= side_q3;
    end
  end

  // Newton step as y1 = y0 + y0 * (1 - x * y0). The product x * y0 is within
  // 2^-8 of one, so only its low DELTA_W bits are needed for the difference.
  assign delta_full = DELTA_W'(0) - error_q5;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      error_q5 <= DELTA_W'(norm_q4 * seed_q4);
      seed_q5  <= seed_q4;
      lead_q5  <= lead_q4;
      zero_q5  <= zero_q4;
      side_q5  <= side_q4;
    end
    if (valid_q[4]) begin
      delta_q6 <= NORM_W'(delta_full >> (DELTA_W - NORM_W));
      seed_q6  <= seed_q5;
      lead_q6  <= lead_q5;
      zero_q6  <= zero_q5;
      side_q6  <= side_q5;
    end
    if (valid_q[5]) begin
      seed_q7 <= seed_q6;
      lead_q7 <= lead_q6;
      zero_q7 <= zero_q6;
      side_q7 <= side_q6;
    end
  end

  // Newton product seed * delta, registered by the caller. Every seed is
  // below 2^17, so it is a positive 18-bit signed factor.
  assign step_valid = valid_q[5];
  assign step_seed = $signed(seed_q6);
  assign step_delta = delta_q6;
  assign step_q7 = (2 * NORM_W + 1)'(step_product);

  // Round and clamp to [2^16, 2^17)
  assign refined = $signed(
      {2'b00, seed_q7}
  ) + (NORM_W + 2)'(step_q7 >>> DELTA_SHIFT) + (NORM_W + 2)'(step_q7[DELTA_SHIFT-1]);

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      if (refined > $signed({2'b00, MANT_MAX})) begin
        out_mantissa <= MANT_MAX[16:0];
      end else if (refined < $signed({2'b00, MANT_MIN})) begin
        out_mantissa <= MANT_MIN[16:0];
      end else begin
        out_mantissa <= refined[16:0];
      end
      out_lead <= lead_q7;
      out_zero <= zero_q7;
      out_side <= side_q7;
    end
  end

  assign out_valid = valid_q[STAGES-1];

endmodule
