// Equalizer and record assembly for one symbol window
//
// Each used carrier is multiplied by its stored channel inverse and turned
// back by the common phase plus the timing slope, exp(-j (phi + k step)).
// The angle path runs ahead of the carrier reads so that the cosine and sine
// meet the equalized value in the same cycle. Carriers leave in pairs as data
// beats behind one SYMBOL header beat.
module fmg_equalizer
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    localparam int unsigned STORE_ADDRESS_W = $clog2(NUM_STREAMS * NUM_USED)
) (
    input logic clk,
    input logic rst_n,

    input logic                     start,
    input symbol_tag_t              start_tag,
    input logic                     start_bank,
    input logic signed [TURN_W-1:0] start_phase,
    input logic signed [TURN_W-1:0] start_step,
    input logic signed [       7:0] start_frac,

    output logic                         eq_bank_read,
    output logic    [BANK_ADDRESS_W-1:0] eq_bank_address,
    input  cplx_h_t                      bank_eq_data,

    output logic                                 eq_store_read,
    output logic           [STORE_ADDRESS_W-1:0] eq_store_address,
    input  carrier_entry_t                       store_eq_data,

    output logic         chan_out_valid,
    output record_beat_t chan_out_beat,

    input  lend_t          inv_eq_lend,
    output lent_products_t eq_inv_products,

    output logic eq_done,
    output logic eq_busy
);

  // The angle path takes 2 + 20 cycles and the read path 1 + 4
  localparam int unsigned ANGLE_LATENCY = 22;
  localparam int unsigned READ_LATENCY = 5;
  localparam int unsigned READ_OFFSET = ANGLE_LATENCY - READ_LATENCY;
  localparam logic signed [8:0] FIRST_CARRIER = -9'sd100;
  localparam int unsigned ROTATE_PRODUCT_W = EQ_W + 18;
  localparam int unsigned ROTATE_SUM_W = ROTATE_PRODUCT_W + 1;
  localparam logic signed [ROTATE_SUM_W-1:0] OUT_MAX = ROTATE_SUM_W'((1 <<< 15) - 1);
  localparam logic signed [ROTATE_SUM_W-1:0] OUT_MIN = -ROTATE_SUM_W'(1 <<< 15);

  // The carrier index rides with the angle, the reliability with the value
  typedef struct packed {logic [REL_W-1:0] reliability;} carrier_side_t;

  typedef struct packed {
    logic [USED_INDEX_W-1:0] index;
    logic [REL_W-1:0]        reliability;
  } rotate_side_t;

  // Window registers
  symbol_tag_t tag_q;
  logic bank_q;
  logic [STORE_ADDRESS_W-1:0] base_q;
  logic signed [TURN_W-1:0] phase_q;
  logic signed [7:0] frac_q;
  logic signed [TURN_W-1:0] step_q;
  logic [FINE_TURN_W-1:0] angle_base_q;

  // Angle path
  logic angle_active_q;
  logic [USED_INDEX_W-1:0] angle_index_q;
  logic angle_valid_q1;
  logic [FINE_TURN_W-1:0] angle_offset_q1;
  logic [FINE_TURN_W-1:0] angle_increment;
  logic [USED_INDEX_W-1:0] angle_index_q1;
  logic [USED_INDEX_W-1:0] angle_index_q2;
  logic angle_valid_q2;
  logic [ROTATE_W-1:0] angle_q2;
  logic [FINE_TURN_W-1:0] angle_sum;
  logic trig_valid;
  logic signed [17:0] trig_cos;
  logic signed [17:0] trig_sin;
  logic [USED_INDEX_W-1:0] trig_index;

  // Read path
  logic [READ_OFFSET-1:0] read_delay_q;
  logic read_active_q;
  logic [USED_INDEX_W-1:0] read_index_q;
  logic read_valid_q1;
  cplx18_t read_value;
  carrier_side_t read_side;
  logic apply_valid;
  cplx_eq_t apply_value;
  carrier_side_t apply_side;

  // Phase correction
  logic signed [2*INV_W-1:0] lent_square_re;
  logic signed [2*INV_W-1:0] lent_square_im;
  logic signed [2*INV_W-1:0] lent_scale_re;
  logic signed [2*INV_W-1:0] lent_scale_im;
  logic signed [EQ_W-1:0] rc_a;
  logic signed [17:0] rc_b;
  logic signed [EQ_W-1:0] is_a;
  logic signed [17:0] is_b;
  logic rotate_valid_q1;
  logic signed [ROTATE_PRODUCT_W-1:0] rc_q1;
  logic signed [ROTATE_PRODUCT_W-1:0] is_q1;
  logic signed [ROTATE_PRODUCT_W-1:0] ic_q1;
  logic signed [ROTATE_PRODUCT_W-1:0] rs_q1;
  rotate_side_t side_q1;
  logic rotate_valid_q2;
  logic signed [ROTATE_SUM_W-1:0] re_q2;
  logic signed [ROTATE_SUM_W-1:0] im_q2;
  rotate_side_t side_q2;
  logic signed [ROTATE_SUM_W-1:0] re_rounded;
  logic signed [ROTATE_SUM_W-1:0] im_rounded;
  logic carrier_valid_q3;
  carrier_out_t carrier_q3;
  logic [USED_INDEX_W-1:0] carrier_index_q3;

  // Record assembly
  carrier_out_t lower_q;
  logic [STREAM_W-1:0] record_stream_q;
  logic [EPOCH_W-1:0] record_epoch_q;
  symbol_header_t header;
  data_beat_t data_beat;

  always_ff @(posedge clk) begin
    if (start) begin
      tag_q        <= start_tag;
      bank_q       <= start_bank;
      base_q       <= STORE_ADDRESS_W'(start_tag.stream) * STORE_ADDRESS_W'(NUM_USED);
      phase_q      <= start_phase;
      frac_q       <= start_frac;
      step_q       <= start_step;
      angle_base_q <= FINE_TURN_W'({start_phase, 6'b000000}) + FINE_TURN_W'(8);
    end
  end

  // Angle of carrier k, phi + k step in units of 2^-24 of a turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_active_q <= 1'b0;
      angle_index_q  <= '0;
      angle_valid_q1 <= 1'b0;
      angle_valid_q2 <= 1'b0;
    end else begin
      if (start) begin
        angle_active_q <= 1'b1;
        angle_index_q  <= '0;
      end else if (angle_active_q) begin
        angle_index_q <= angle_index_q + 1'b1;
        if (angle_index_q == USED_INDEX_W'(NUM_USED - 1)) begin
          angle_active_q <= 1'b0;
        end
      end
      angle_valid_q1 <= angle_active_q;
      angle_valid_q2 <= angle_valid_q1;
    end
  end

  assign angle_sum = angle_base_q + angle_offset_q1;

  // k step is counted up from -100 step, and k goes from -1 to 1 across DC
  assign angle_increment = (angle_index_q == USED_INDEX_W'(NUM_USED / 2))
      ? FINE_TURN_W'(step_q) <<< 1 : FINE_TURN_W'(step_q);

  always_ff @(posedge clk) begin
    if (angle_active_q) begin
      if (angle_index_q == '0) begin
        angle_offset_q1 <= FINE_TURN_W'(FIRST_CARRIER * step_q);
      end else begin
        angle_offset_q1 <= angle_offset_q1 + angle_increment;
      end
      angle_index_q1 <= angle_index_q;
    end
    if (angle_valid_q1) begin
      angle_q2       <= ROTATE_W'(angle_sum >> (FINE_TURN_W - ROTATE_W));
      angle_index_q2 <= angle_index_q1;
    end
  end

  // The CORDIC gives exp(+j psi), used as its conjugate below
  fmg_chan_rotate #(
      .side_t(logic [USED_INDEX_W-1:0])
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (angle_valid_q2),
      .in_angle (angle_q2),
      .in_side  (angle_index_q2),
      .out_valid(trig_valid),
      .out_cos  (trig_cos),
      .out_sin  (trig_sin),
      .out_side (trig_index)
  );

  // Carrier reads start READ_OFFSET cycles after the angles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_delay_q  <= '0;
      read_active_q <= 1'b0;
      read_index_q  <= '0;
      read_valid_q1 <= 1'b0;
    end else begin
      read_delay_q <= {read_delay_q[READ_OFFSET-2:0], start};
      if (read_delay_q[READ_OFFSET-1]) begin
        read_active_q <= 1'b1;
        read_index_q  <= '0;
      end else if (read_active_q) begin
        read_index_q <= read_index_q + 1'b1;
        if (read_index_q == USED_INDEX_W'(NUM_USED - 1)) begin
          read_active_q <= 1'b0;
        end
      end
      read_valid_q1 <= read_active_q;
    end
  end

  assign eq_bank_read     = read_active_q;
  assign eq_bank_address  = {bank_q, used_bin(read_index_q)};
  assign eq_store_read    = read_active_q;
  assign eq_store_address = base_q + STORE_ADDRESS_W'(read_index_q);
  assign eq_done          = read_active_q && (read_index_q == USED_INDEX_W'(NUM_USED - 1));

  // Y(k) Hinv(k)
  assign read_value.re    = FFT_OUT_W'(bank_eq_data.re);
  assign read_value.im    = FFT_OUT_W'(bank_eq_data.im);
  assign read_side        = '{reliability: store_eq_data.reliability};

  fmg_chan_apply #(
      .side_t(carrier_side_t)
  ) u_apply (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (read_valid_q1),
      .in_value      (read_value),
      .in_inverse    (store_eq_data.inverse),
      .in_side       (read_side),
      .out_valid     (apply_valid),
      .out_value     (apply_value),
      .out_side      (apply_side),
      .lend          (inv_eq_lend),
      .lent_square_re(lent_square_re),
      .lent_square_im(lent_square_im),
      .lent_scale_re (lent_scale_re),
      .lent_scale_im (lent_scale_im)
  );

  // Turn back by psi, out = W (cos - j sin)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_valid_q1  <= 1'b0;
      rotate_valid_q2  <= 1'b0;
      carrier_valid_q3 <= 1'b0;
    end else begin
      rotate_valid_q1  <= apply_valid;
      rotate_valid_q2  <= rotate_valid_q1;
      carrier_valid_q3 <= rotate_valid_q2;
    end
  end

  // The inverse pass lends its reliability product to the first multiplier
  // and its reciprocal's Newton product to the second
  assign rc_a = inv_eq_lend.weight ? inv_eq_lend.weight_value : apply_value.re;
  assign rc_b = inv_eq_lend.weight ? inv_eq_lend.weight_factor : trig_cos;
  assign is_a = inv_eq_lend.step ? inv_eq_lend.step_seed : apply_value.im;
  assign is_b = inv_eq_lend.step ? inv_eq_lend.step_delta : trig_sin;

  always_ff @(posedge clk) begin
    if (apply_valid || inv_eq_lend.weight) begin
      rc_q1 <= rc_a * rc_b;
    end
    if (apply_valid || inv_eq_lend.step) begin
      is_q1 <= is_a * is_b;
    end
    if (apply_valid) begin
      ic_q1   <= apply_value.im * trig_cos;
      rs_q1   <= apply_value.re * trig_sin;
      side_q1 <= '{index: trig_index, reliability: apply_side.reliability};
    end
    if (rotate_valid_q1) begin
      re_q2   <= ROTATE_SUM_W'(rc_q1) + ROTATE_SUM_W'(is_q1);
      im_q2   <= ROTATE_SUM_W'(ic_q1) - ROTATE_SUM_W'(rs_q1);
      side_q2 <= side_q1;
    end
  end

  // Round from 30 to 13 fraction bits
  assign re_rounded = (re_q2 + ROTATE_SUM_W'(1 <<< 16)) >>> 17;
  assign im_rounded = (im_q2 + ROTATE_SUM_W'(1 <<< 16)) >>> 17;

  always_ff @(posedge clk) begin
    if (rotate_valid_q2) begin
      carrier_q3.carrier     <= used_carrier(side_q2.index);
      carrier_q3.reserved    <= '0;
      carrier_q3.reliability <= side_q2.reliability;
      carrier_q3.value.re    <= saturate(re_rounded);
      carrier_q3.value.im    <= saturate(im_rounded);
      carrier_index_q3       <= side_q2.index;
    end
  end

  // Header beat with the first carrier, then one data beat per pair
  assign header = '{
          start_time: tag_q.start_time,
          cfo: tag_q.cfo,
          frac: frac_q,
          common_phase: ANGLE_W'((phase_q + TURN_W'(2)) >>> 2),
          symbol: tag_q.symbol,
          frame_count: tag_q.frame_count
      };
  assign data_beat = '{upper: carrier_q3, lower: lower_q};

  assign eq_inv_products = '{
          square_re: lent_square_re,
          square_im: lent_square_im,
          scale_re: lent_scale_re,
          scale_im: lent_scale_im,
          weight: rc_q1,
          step: is_q1
      };

  always_ff @(posedge clk) begin
    if (carrier_valid_q3 && !carrier_index_q3[0]) begin
      lower_q <= carrier_q3;
    end
    if (carrier_valid_q3 && (carrier_index_q3 == '0)) begin
      record_stream_q <= tag_q.stream;
      record_epoch_q  <= tag_q.epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_out_valid <= 1'b0;
      chan_out_beat  <= '0;
    end else begin
      chan_out_valid <= carrier_valid_q3 && ((carrier_index_q3 == '0) || carrier_index_q3[0]);
      if (carrier_valid_q3 && (carrier_index_q3 == '0)) begin
        chan_out_beat <= '{
            stream: tag_q.stream,
            epoch: tag_q.epoch,
            kind: REC_SYMBOL,
            last: 1'b0,
            data: header
        };
      end else if (carrier_valid_q3 && carrier_index_q3[0]) begin
        chan_out_beat <= '{
            stream: record_stream_q,
            epoch: record_epoch_q,
            kind: REC_DATA,
            last: carrier_index_q3 == USED_INDEX_W'(NUM_USED - 1),
            data: data_beat
        };
      end
    end
  end

  assign eq_busy = angle_active_q || angle_valid_q1 || angle_valid_q2 || trig_valid
      || (read_delay_q != '0) || read_active_q || read_valid_q1 || apply_valid
      || rotate_valid_q1 || rotate_valid_q2 || carrier_valid_q3 || chan_out_valid;

  function automatic logic signed [15:0] saturate(logic signed [ROTATE_SUM_W-1:0] value);
    if (value > OUT_MAX) begin
      return OUT_MAX[15:0];
    end else if (value < OUT_MIN) begin
      return OUT_MIN[15:0];
    end
    return 16'(value);
  endfunction

endmodule
