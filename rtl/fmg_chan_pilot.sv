// Pilot tracking of common phase and timing drift for one symbol window
//
// The eight pilots are equalized, and the angle of each is compared with the
// previous symbol's common phase to strip its BPSK sign. The common phase is
// the angle of the sum of the pilots, and the timing drift comes from the
// angle of the products of mirrored pilot pairs. Both angles come from one
// vectoring CORDIC, which also served the eight pilot angles.
module fmg_chan_pilot
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    localparam int unsigned PILOT_ADDRESS_W = $clog2(NUM_STREAMS * NUM_PILOTS),
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                      clear,
    input logic [STREAM_INDEX_W-1:0] clear_stream,

    input logic                         start,
    input logic    [STREAM_INDEX_W-1:0] start_stream,
    input cplx18_t                      start_pilots[NUM_PILOTS],

    output logic                           pilot_read,
    output logic     [PILOT_ADDRESS_W-1:0] pilot_address,
    input  inverse_t                       pilot_data,

    output logic                     done,
    output logic signed [TURN_W-1:0] done_phase,
    output logic signed [       7:0] done_frac,
    output logic signed [TURN_W-1:0] done_step,
    output logic                     done_slip,
    output logic                     done_later,
    output logic                     busy
);

  localparam int unsigned VECTOR_W = 24;
  localparam int unsigned SUM_PHASE_W = EQ_W + 4;
  localparam int unsigned PAIR_PRODUCT_W = 2 * EQ_W;
  localparam int unsigned PAIR_TERM_W = PAIR_PRODUCT_W - 8;
  localparam int unsigned PAIR_SUM_W = PAIR_TERM_W + 3;
  localparam logic signed [TURN_W-1:0] QUARTER_TURN = TURN_W'(1 << (TURN_W - 2));
  localparam logic signed [16:0] STEP_FACTOR = 17'sd41528;
  localparam logic signed [15:0] FRAC_FACTOR = 16'sd20764;

  typedef enum logic [1:0] {
    VECTOR_PILOT = 2'd0,
    VECTOR_PHASE = 2'd1,
    VECTOR_SLOPE = 2'd2
  } vector_kind_e;

  typedef struct packed {
    vector_kind_e       kind;
    logic [PILOT_W-1:0] slot;
    cplx_eq_t           value;
  } vector_side_t;

  logic signed [TURN_W-1:0] phase_prev_q[NUM_STREAMS];
  logic [STREAM_INDEX_W-1:0] stream_q;
  logic signed [TURN_W-1:0] reference_q;
  logic reading_q;
  logic [PILOT_W-1:0] slot_q;
  logic read_valid_q;
  logic [PILOT_W-1:0] read_slot_q;
  cplx18_t read_value_q;

  logic apply_valid;
  cplx_eq_t apply_value;
  logic [PILOT_W-1:0] apply_slot;

  logic vector_in_valid;
  logic signed [VECTOR_W-1:0] vector_in_re;
  logic signed [VECTOR_W-1:0] vector_in_im;
  vector_side_t vector_in_side;
  logic vector_out_valid;
  logic signed [TURN_W-1:0] vector_out_angle;
  vector_side_t vector_out_side;

  logic signed [TURN_W-1:0] offset;
  logic keep_sign;
  cplx_eq_t stripped;
  cplx_eq_t stripped_q[NUM_PILOTS];
  logic strip_valid_q;
  logic [PILOT_W-1:0] strip_slot_q;
  logic signed [SUM_PHASE_W-1:0] phase_sum_re_q;
  logic signed [SUM_PHASE_W-1:0] phase_sum_im_q;
  logic phase_ready_q;

  logic pair_valid_q1;
  logic pair_first_q1;
  logic pair_last_q1;
  logic signed [PAIR_PRODUCT_W-1:0] pair_ac_q1;
  logic signed [PAIR_PRODUCT_W-1:0] pair_bd_q1;
  logic signed [PAIR_PRODUCT_W-1:0] pair_bc_q1;
  logic signed [PAIR_PRODUCT_W-1:0] pair_ad_q1;
  logic pair_valid_q2;
  logic pair_first_q2;
  logic pair_last_q2;
  logic signed [PAIR_TERM_W:0] pair_re_q2;
  logic signed [PAIR_TERM_W:0] pair_im_q2;
  logic signed [PAIR_SUM_W-1:0] slope_sum_re_q;
  logic signed [PAIR_SUM_W-1:0] slope_sum_im_q;
  logic slope_ready_q;
  logic phase_zero_q;
  logic slope_zero_q;
  logic signed [TURN_W-1:0] slope_angle;
  cplx_eq_t pair_positive;
  cplx_eq_t pair_negative;

  logic phase_known_q;
  logic signed [TURN_W-1:0] phase_q;
  logic finish_q1;
  logic signed [TURN_W-1:0] slope_q1;
  logic signed [TURN_W+17:0] step_product_q1;
  logic signed [TURN_W+16:0] frac_product_q1;
  logic signed [TURN_W-1:0] step_rounded;
  logic signed [TURN_W+16:0] frac_rounded;

  // Pilot reads, one a cycle after the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q    <= 1'b0;
      slot_q       <= '0;
      read_valid_q <= 1'b0;
    end else begin
      if (start) begin
        reading_q <= 1'b1;
        slot_q    <= '0;
      end else if (reading_q) begin
        slot_q <= slot_q + 1'b1;
        if (slot_q == PILOT_W'(NUM_PILOTS - 1)) begin
          reading_q <= 1'b0;
        end
      end
      read_valid_q <= reading_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      stream_q    <= start_stream;
      reference_q <= phase_prev_q[start_stream];
    end
    if (reading_q) begin
      read_slot_q  <= slot_q;
      read_value_q <= start_pilots[slot_q];
    end
  end

  assign pilot_read    = reading_q;
  assign pilot_address = PILOT_ADDRESS_W'({stream_q, slot_q});

  // Equalize the pilots
  fmg_chan_apply #(
      .side_t(logic [PILOT_W-1:0])
  ) u_apply (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (read_valid_q),
      .in_value  (read_value_q),
      .in_inverse(pilot_data),
      .in_side   (read_slot_q),
      .out_valid (apply_valid),
      .out_value (apply_value),
      .out_side  (apply_slot)
  );

  // Shared CORDIC: pilot angles, then the phase sum, then the slope sum
  always_comb begin
    vector_in_valid = 1'b0;
    vector_in_re    = '0;
    vector_in_im    = '0;
    vector_in_side  = '{kind: VECTOR_PILOT, slot: apply_slot, value: apply_value};
    if (apply_valid) begin
      vector_in_valid = 1'b1;
      vector_in_re    = VECTOR_W'(apply_value.re) <<< 5;
      vector_in_im    = VECTOR_W'(apply_value.im) <<< 5;
    end else if (phase_ready_q) begin
      vector_in_valid     = 1'b1;
      vector_in_re        = VECTOR_W'(phase_sum_re_q) <<< 2;
      vector_in_im        = VECTOR_W'(phase_sum_im_q) <<< 2;
      vector_in_side.kind = VECTOR_PHASE;
    end else if (slope_ready_q) begin
      vector_in_valid     = 1'b1;
      vector_in_re        = VECTOR_W'(slope_sum_re_q >>> 7);
      vector_in_im        = VECTOR_W'(slope_sum_im_q >>> 7);
      vector_in_side.kind = VECTOR_SLOPE;
    end
  end

  fmg_chan_vector #(
      .IN_W  (VECTOR_W),
      .side_t(vector_side_t)
  ) u_vector (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_in_valid),
      .in_re    (vector_in_re),
      .in_im    (vector_in_im),
      .in_side  (vector_in_side),
      .out_valid(vector_out_valid),
      .out_angle(vector_out_angle),
      .out_side (vector_out_side)
  );

  // Sign decision against the previous common phase. Re(Z exp(-j phi)) >= 0
  // holds when the angle offset is within a quarter turn, and a zero pilot
  // counts as positive.
  assign offset = vector_out_angle - reference_q;
  assign keep_sign = ((offset <= QUARTER_TURN) && (offset >= -QUARTER_TURN))
      || (vector_out_side.value == '0);
  assign stripped.re = keep_sign ? vector_out_side.value.re : -vector_out_side.value.re;
  assign stripped.im = keep_sign ? vector_out_side.value.im : -vector_out_side.value.im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strip_valid_q <= 1'b0;
      phase_ready_q <= 1'b0;
    end else begin
      strip_valid_q <= vector_out_valid && (vector_out_side.kind == VECTOR_PILOT);
      phase_ready_q <= strip_valid_q && (strip_slot_q == PILOT_W'(NUM_PILOTS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (vector_out_valid && (vector_out_side.kind == VECTOR_PILOT)) begin
      stripped_q[vector_out_side.slot] <= stripped;
      strip_slot_q <= vector_out_side.slot;
    end
  end

  // Sum of the stripped pilots
  always_ff @(posedge clk) begin
    if (strip_valid_q) begin
      if (strip_slot_q == '0) begin
        phase_sum_re_q <= SUM_PHASE_W'(stripped_q[0].re);
        phase_sum_im_q <= SUM_PHASE_W'(stripped_q[0].im);
      end else begin
        phase_sum_re_q <= phase_sum_re_q + SUM_PHASE_W'(stripped_q[strip_slot_q].re);
        phase_sum_im_q <= phase_sum_im_q + SUM_PHASE_W'(stripped_q[strip_slot_q].im);
      end
    end
  end

  // Mirrored pairs, Z(p) conj(Z(-p)), as the negative pilot arrives. Slot s
  // of 4..7 mirrors slot 7 - s.
  assign pair_positive = stripped_q[PILOT_W'(NUM_PILOTS-1)-strip_slot_q];
  assign pair_negative = stripped_q[strip_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q1 <= 1'b0;
      pair_first_q1 <= 1'b0;
      pair_last_q1  <= 1'b0;
      pair_valid_q2 <= 1'b0;
      pair_first_q2 <= 1'b0;
      pair_last_q2  <= 1'b0;
      slope_ready_q <= 1'b0;
    end else begin
      pair_valid_q1 <= strip_valid_q && strip_slot_q[PILOT_W-1];
      pair_first_q1 <= strip_valid_q && (strip_slot_q == PILOT_W'(NUM_PILOTS / 2));
      pair_last_q1  <= strip_valid_q && (strip_slot_q == PILOT_W'(NUM_PILOTS - 1));
      pair_valid_q2 <= pair_valid_q1;
      pair_first_q2 <= pair_first_q1;
      pair_last_q2  <= pair_last_q1;
      slope_ready_q <= pair_last_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (strip_valid_q) begin
      pair_ac_q1 <= pair_positive.re * pair_negative.re;
      pair_bd_q1 <= pair_positive.im * pair_negative.im;
      pair_bc_q1 <= pair_positive.im * pair_negative.re;
      pair_ad_q1 <= pair_positive.re * pair_negative.im;
    end
    if (pair_valid_q1) begin
      pair_re_q2 <= (PAIR_TERM_W + 1)'(pair_ac_q1 >>> 8) + (PAIR_TERM_W + 1)'(pair_bd_q1 >>> 8);
      pair_im_q2 <= (PAIR_TERM_W + 1)'(pair_bc_q1 >>> 8) - (PAIR_TERM_W + 1)'(pair_ad_q1 >>> 8);
    end
    if (pair_valid_q2) begin
      if (pair_first_q2) begin
        slope_sum_re_q <= PAIR_SUM_W'(pair_re_q2);
        slope_sum_im_q <= PAIR_SUM_W'(pair_im_q2);
      end else begin
        slope_sum_re_q <= slope_sum_re_q + PAIR_SUM_W'(pair_re_q2);
        slope_sum_im_q <= slope_sum_im_q + PAIR_SUM_W'(pair_im_q2);
      end
    end
  end

  // Common phase, slope and what follows from the slope
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_known_q <= 1'b0;
      finish_q1     <= 1'b0;
      done          <= 1'b0;
    end else begin
      if (vector_out_valid && (vector_out_side.kind == VECTOR_PHASE)) begin
        phase_known_q <= 1'b1;
      end else if (finish_q1) begin
        phase_known_q <= 1'b0;
      end
      finish_q1 <= vector_out_valid && (vector_out_side.kind == VECTOR_SLOPE);
      done      <= finish_q1;
    end
  end

  // A sum of exactly zero has no angle, and the CORDIC would still return
  // one. We take it as zero, so that a window of zeros keeps the previous
  // phase reference at zero and calls no slip.
  always_ff @(posedge clk) begin
    if (phase_ready_q) begin
      phase_zero_q <= (phase_sum_re_q == '0) && (phase_sum_im_q == '0);
    end
    if (slope_ready_q) begin
      slope_zero_q <= (slope_sum_re_q == '0) && (slope_sum_im_q == '0);
    end
  end

  assign slope_angle = slope_zero_q ? '0 : vector_out_angle;

  always_ff @(posedge clk) begin
    if (vector_out_valid && (vector_out_side.kind == VECTOR_PHASE)) begin
      phase_q <= phase_zero_q ? '0 : vector_out_angle;
    end
    if (vector_out_valid && (vector_out_side.kind == VECTOR_SLOPE)) begin
      slope_q1        <= slope_angle;
      step_product_q1 <= slope_angle * STEP_FACTOR;
      frac_product_q1 <= slope_angle * FRAC_FACTOR;
    end
  end

  // step = slope / 101 in units of 2^-24 of a turn, frac = slope / 808
  assign step_rounded = TURN_W'((step_product_q1 + (TURN_W + 18)'(1 << 15)) >>> 16);
  assign frac_rounded = (frac_product_q1 + (TURN_W + 17)'(1 << 23)) >>> 24;

  always_ff @(posedge clk) begin
    if (finish_q1) begin
      done_phase <= phase_q;
      done_step  <= step_rounded;
      if (frac_rounded > 127) begin
        done_frac <= 8'sd127;
      end else if (frac_rounded < -128) begin
        done_frac <= 8'sh80;
      end else begin
        done_frac <= 8'(frac_rounded);
      end
      done_slip  <= (slope_q1 > TURN_W'(SLIP_THRESHOLD)) || (slope_q1 < -TURN_W'(SLIP_THRESHOLD));
      done_later <= slope_q1 < 0;
    end
  end

  // Previous common phase per stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        phase_prev_q[s] <= '0;
      end
    end else begin
      if (finish_q1) begin
        phase_prev_q[stream_q] <= phase_q;
      end
      if (clear) begin
        phase_prev_q[clear_stream] <= '0;
      end
    end
  end

  assign busy = reading_q || read_valid_q || apply_valid || vector_in_valid || vector_out_valid
      || strip_valid_q || phase_ready_q || pair_valid_q1 || pair_valid_q2 || slope_ready_q
      || phase_known_q || finish_q1 || done;

endmodule
