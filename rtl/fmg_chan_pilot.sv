// Pilot tracking of common phase and timing drift for one symbol window
//
// The eight pilots are equalized, and the angle of each is compared with the
// previous symbol's common phase to strip its BPSK sign. The common phase is
// the angle of the sum of the pilots, and the timing drift comes from the
// angle of the products of mirrored pilot pairs. Both angles come from one
// vectoring CORDIC, which also served the eight pilot angles. The pilot
// products, the pair products and the drift scaling follow each other in
// time, so they share one set of four multipliers.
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

  // Pilots (at most 2^17 - 1 a component, times 32), the phase sum (eight
  // of them, times 4) and the slope sum (four pairs of two products of
  // 2^34 over 2^8, then over 2^7) all stay below 2^22
  localparam int unsigned VECTOR_W = 23;
  // The CORDIC holds at most one vector a stage, 18 in all
  localparam int unsigned VECTOR_COUNT_W = 5;
  localparam int unsigned SUM_PHASE_W = EQ_W + 4;
  localparam int unsigned PRODUCT_W = 2 * EQ_W;
  localparam int unsigned PAIR_TERM_W = PRODUCT_W - 8;
  localparam int unsigned PAIR_SUM_W = PAIR_TERM_W + 3;
  localparam logic signed [TURN_W-1:0] QUARTER_TURN = TURN_W'(1 << (TURN_W - 2));
  localparam int unsigned APPLY_PAIR_W = PRODUCT_W + 1;
  localparam int unsigned APPLY_SCALED_W = APPLY_PAIR_W + 3;
  localparam logic signed [EQ_W-1:0] STEP_FACTOR = EQ_W'(41528);
  // Saturation is symmetric because the sign strip below negates these
  // values, and the most negative code would come back unchanged.
  localparam logic signed [APPLY_SCALED_W-1:0] EQ_MAX = APPLY_SCALED_W'((1 <<< (EQ_W - 1)) - 1);
  localparam logic signed [APPLY_SCALED_W-1:0] EQ_MIN = -EQ_MAX;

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

  logic [NUM_STREAMS-1:0] phase_cleared_q;
  logic signed [TURN_W-1:0] previous_phase;
  logic reference_cleared_q;
  logic signed [TURN_W-1:0] reference;
  logic [STREAM_INDEX_W-1:0] stream_q;
  logic reading_q;
  logic [PILOT_W-1:0] slot_q;
  logic read_valid_q;
  logic [PILOT_W-1:0] read_slot_q;
  cplx18_t read_value_q;

  logic step_claim;
  logic product_claim;
  cplx_eq_t product_a;
  cplx_eq_t product_b;
  logic signed [PRODUCT_W-1:0] product_rr_q1;
  logic signed [PRODUCT_W-1:0] product_ii_q1;
  logic signed [PRODUCT_W-1:0] product_ri_q1;
  logic signed [PRODUCT_W-1:0] product_ir_q1;

  logic [3:0] apply_valid_q;
  logic [SHIFT_W-1:0] apply_shift_q1;
  logic [PILOT_W-1:0] apply_slot_q1;
  logic signed [APPLY_PAIR_W-1:0] apply_re_q2;
  logic signed [APPLY_PAIR_W-1:0] apply_im_q2;
  logic [SHIFT_W-1:0] apply_shift_q2;
  logic [PILOT_W-1:0] apply_slot_q2;
  logic signed [APPLY_SCALED_W-1:0] apply_re_q3;
  logic signed [APPLY_SCALED_W-1:0] apply_im_q3;
  logic [PILOT_W-1:0] apply_slot_q3;
  logic signed [APPLY_SCALED_W-1:0] apply_re_rounded;
  logic signed [APPLY_SCALED_W-1:0] apply_im_rounded;
  logic apply_valid;
  cplx_eq_t apply_value;
  logic [PILOT_W-1:0] apply_slot;

  logic vector_in_valid;
  logic signed [VECTOR_W-1:0] vector_in_re;
  logic signed [VECTOR_W-1:0] vector_in_im;
  vector_side_t vector_in_side;
  logic vector_out_valid;
  logic [VECTOR_COUNT_W-1:0] vector_count_q;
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
  logic signed [TURN_W-1:0] step_rounded;
  logic signed [PRODUCT_W-1:0] frac_rounded;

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
      stream_q            <= start_stream;
      reference_cleared_q <= phase_cleared_q[start_stream];
    end
    if (reading_q) begin
      read_slot_q  <= slot_q;
      read_value_q <= start_pilots[slot_q];
    end
  end

  assign pilot_read    = reading_q;
  assign pilot_address = PILOT_ADDRESS_W'({stream_q, slot_q});

  // Shared multipliers. A window's pilot reads, its pair products and its
  // drift scaling are tens of cycles apart, and windows are 256 cycles apart.
  assign step_claim    = vector_out_valid && (vector_out_side.kind == VECTOR_SLOPE);
  assign product_claim = read_valid_q || strip_valid_q || step_claim;

  always_comb begin
    product_a = read_value_q;
    product_b = pilot_data.mantissa;
    if (strip_valid_q) begin
      product_a = pair_positive;
      product_b = pair_negative;
    end else if (step_claim) begin
      product_a = '{re: slope_angle, im: '0};
      product_b = '{re: STEP_FACTOR, im: '0};
    end
  end

  always_ff @(posedge clk) begin
    if (product_claim) begin
      product_rr_q1 <= product_a.re * product_b.re;
      product_ii_q1 <= product_a.im * product_b.im;
      product_ri_q1 <= product_a.re * product_b.im;
      product_ir_q1 <= product_a.im * product_b.re;
    end
  end

  // Equalize the pilots, Y times the stored inverse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid_q <= '0;
    end else begin
      apply_valid_q <= {apply_valid_q[2:0], read_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      apply_shift_q1 <= pilot_data.shift;
      apply_slot_q1  <= read_slot_q;
    end
    if (apply_valid_q[0]) begin
      apply_re_q2    <= APPLY_PAIR_W'(product_rr_q1) - APPLY_PAIR_W'(product_ii_q1);
      apply_im_q2    <= APPLY_PAIR_W'(product_ri_q1) + APPLY_PAIR_W'(product_ir_q1);
      apply_shift_q2 <= apply_shift_q1;
      apply_slot_q2  <= apply_slot_q1;
    end
    if (apply_valid_q[1]) begin
      apply_re_q3   <= (APPLY_SCALED_W'(apply_re_q2) <<< 3) >>> apply_shift_q2;
      apply_im_q3   <= (APPLY_SCALED_W'(apply_im_q2) <<< 3) >>> apply_shift_q2;
      apply_slot_q3 <= apply_slot_q2;
    end
  end

  assign apply_re_rounded = (apply_re_q3 + APPLY_SCALED_W'(1)) >>> 1;
  assign apply_im_rounded = (apply_im_q3 + APPLY_SCALED_W'(1)) >>> 1;

  always_ff @(posedge clk) begin
    if (apply_valid_q[2]) begin
      apply_value.re <= saturate_eq(apply_re_rounded);
      apply_value.im <= saturate_eq(apply_im_rounded);
      apply_slot     <= apply_slot_q3;
    end
  end

  assign apply_valid = apply_valid_q[3];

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

  // Vectors inside the CORDIC, so that busy covers its whole latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_count_q <= '0;
    end else if (vector_in_valid != vector_out_valid) begin
      vector_count_q <= vector_in_valid ? vector_count_q + 1'b1 : vector_count_q - 1'b1;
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
  assign offset = vector_out_angle - reference;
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

  // With a = Z(p) and b = Z(-p) the products are ac, bd, ad and bc
  always_ff @(posedge clk) begin
    if (pair_valid_q1) begin
      pair_re_q2 <= (PAIR_TERM_W + 1)'(product_rr_q1 >>> 8)
          + (PAIR_TERM_W + 1)'(product_ii_q1 >>> 8);
      pair_im_q2 <= (PAIR_TERM_W + 1)'(product_ir_q1 >>> 8)
          - (PAIR_TERM_W + 1)'(product_ri_q1 >>> 8);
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
    if (step_claim) begin
      slope_q1 <= slope_angle;
    end
  end

  // step = slope / 101 in units of 2^-24 of a turn, frac = slope / 808. The
  // frac factor 20764 is half the step factor, so frac takes the same product.
  assign step_rounded = TURN_W'((product_rr_q1 + PRODUCT_W'(1 << 15)) >>> 16);
  assign frac_rounded = (product_rr_q1 + PRODUCT_W'(1 << 24)) >>> 25;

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

  // Previous common phase per stream. A preamble clears it to zero through
  // a flag, so that the RAM has one writer. The read at the start is held
  // in the RAM's output until the sign decisions.
  fmg_ram_1r1w #(
      .WIDTH(TURN_W),
      .DEPTH(NUM_STREAMS)
  ) u_phase_ram (
      .clk          (clk),
      .read_enable  (start),
      .read_address (start_stream),
      .read_data    (previous_phase),
      .write_enable (finish_q1),
      .write_address(stream_q),
      .write_data   (phase_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_cleared_q <= '1;
    end else begin
      if (finish_q1) begin
        phase_cleared_q[stream_q] <= 1'b0;
      end
      if (clear) begin
        phase_cleared_q[clear_stream] <= 1'b1;
      end
    end
  end

  assign reference = reference_cleared_q ? '0 : previous_phase;

  assign busy = reading_q || read_valid_q || apply_valid || vector_in_valid || vector_out_valid
      || strip_valid_q || phase_ready_q || pair_valid_q1 || pair_valid_q2 || slope_ready_q
      || phase_known_q || finish_q1 || done || vector_count_q != '0;

  function automatic logic signed [EQ_W-1:0] saturate_eq(logic signed [APPLY_SCALED_W-1:0] value);
    if (value > EQ_MAX) begin
      return EQ_MAX[EQ_W-1:0];
    end else if (value < EQ_MIN) begin
      return EQ_MIN[EQ_W-1:0];
    end
    return EQ_W'(value);
  endfunction

endmodule
