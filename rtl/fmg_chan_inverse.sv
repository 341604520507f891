// Per-carrier inverse and reliability of a new channel estimate
//
// We read the 200 estimates of a preamble window back from its bank, one a
// cycle, and store conj(H) / |H|^2 as a normalized mantissa with a shift,
// together with the reliability 16 |H|^2 / sigma2. The pilot inverses also go
// to a small store of their own so that pilot tracking never waits for the
// carrier store. Its multiplies borrow the equalizer's multipliers.
module fmg_chan_inverse
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    localparam int unsigned STORE_ADDRESS_W = $clog2(NUM_STREAMS * NUM_USED),
    localparam int unsigned PILOT_ADDRESS_W = $clog2(NUM_STREAMS * NUM_PILOTS)
) (
    input logic clk,
    input logic rst_n,

    input logic         start,
    input window_info_t start_info,

    output logic                         inv_bank_read,
    output logic    [BANK_ADDRESS_W-1:0] inv_bank_address,
    input  cplx_h_t                      bank_inv_data,

    output logic                                 inv_store_write,
    output logic           [STORE_ADDRESS_W-1:0] inv_store_address,
    output carrier_entry_t                       inv_store_data,
    output logic                                 inv_pilot_write,
    output logic           [PILOT_ADDRESS_W-1:0] inv_pilot_address,
    output inverse_t                             inv_pilot_data,

    output lend_t          inv_eq_lend,
    input  lent_products_t eq_inv_products,

    output logic inv_done,
    output logic inv_busy
);

  localparam int unsigned H_SHIFT_W = 5;
  localparam int unsigned POWER_W = 2 * INV_W;
  localparam int unsigned POWER_TOP_W = 18;
  // A nonzero |Hn|^2 is at least 2^32 and the reciprocal only looks at the
  // 18 bits from its leading one down, so the 15 low bits never count
  localparam int unsigned POWER_DROP = 15;
  localparam int unsigned REL_PRODUCT_W = POWER_TOP_W + NOISE_SCALE_W;
  localparam int unsigned REL_SHIFT_W = 8;
  localparam logic [REL_W-1:0] REL_MAX = '1;

  typedef struct packed {
    logic [STORE_ADDRESS_W-1:0] address;
    logic                       pilot;
    logic [PILOT_ADDRESS_W-1:0] pilot_address;
    logic                       noise_zero;
    logic [NOISE_SCALE_W-1:0]   noise_scale;
    logic [NOISE_LEAD_W-1:0]    noise_lead;
  } carrier_side_t;

  typedef struct packed {
    logic [STORE_ADDRESS_W-1:0] address;
    logic                       pilot;
    logic [PILOT_ADDRESS_W-1:0] pilot_address;
    logic                       noise_zero;
  } write_side_t;

  typedef struct packed {
    carrier_side_t          carrier;
    cplx_mant_t             hn;
    logic [H_SHIFT_W-1:0]   shift;
    logic [POWER_TOP_W-1:0] power_top;
  } recip_side_t;

  // Redundant sign bits shared by both parts of an estimate
  function automatic logic [H_SHIFT_W-1:0] h_norm_shift(cplx_h_t value);
    logic [H_W-1:0] change;
    logic [H_SHIFT_W-1:0] shift = H_SHIFT_W'(H_W - 1);
    change = (value.re ^ (value.re <<< 1)) | (value.im ^ (value.im <<< 1));
    for (int i = 1; i < H_W; i++) begin
      if (change[i]) begin
        shift = H_SHIFT_W'(H_W - 1 - i);
      end
    end
    return shift;
  endfunction

  logic                                active_q;
  logic          [   USED_INDEX_W-1:0] index_q;
  logic          [STORE_ADDRESS_W-1:0] base_q;
  logic          [PILOT_ADDRESS_W-1:0] pilot_base_q;
  logic                                bank_q;
  logic                                noise_zero_q;
  logic          [  NOISE_SCALE_W-1:0] noise_scale_q;
  logic          [   NOISE_LEAD_W-1:0] noise_lead_q;
  logic          [          BIN_W-1:0] read_bin;

  logic          [                5:0] valid_q;
  carrier_side_t                       side_q1;
  carrier_side_t                       side_q2;
  carrier_side_t                       side_q3;
  carrier_side_t                       side_q4;
  carrier_side_t                       side_q5;
  cplx_h_t                             h_q2;
  logic          [      H_SHIFT_W-1:0] shift_q2;
  cplx_mant_t                          hn_q3;
  logic          [      H_SHIFT_W-1:0] shift_q3;
  cplx_mant_t                          hn_q4;
  logic          [      H_SHIFT_W-1:0] shift_q4;
  logic          [        POWER_W-1:0] square_re_q4;
  logic          [        POWER_W-1:0] square_im_q4;
  // The reciprocal reads |Hn|^2 from bit POWER_DROP up
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [        POWER_W-1:0] power_q5;
  /* verilator lint_on UNUSEDSIGNAL */
  cplx_mant_t                          hn_q5;
  logic          [      H_SHIFT_W-1:0] shift_q5;

  recip_side_t                         recip_in_side;
  recip_side_t                         recip_out_side;
  logic                                recip_out_valid;
  logic                                recip_out_zero;
  logic          [               16:0] recip_out_mantissa;
  logic          [                4:0] recip_out_lead;

  logic          [                1:0] tail_valid_q;
  logic                                rel_double_q14;
  logic          [  REL_PRODUCT_W-1:0] rel_product;
  logic signed   [    REL_SHIFT_W-1:0] rel_shift_q14;
  logic          [        SHIFT_W-1:0] inv_shift_q14;
  logic                                zero_q14;
  write_side_t                         side_q14;
  logic signed   [    REL_SHIFT_W-1:0] rel_shift;
  logic signed   [    REL_SHIFT_W-1:0] inv_shift;
  logic signed   [          INV_W-1:0] weight_value;
  logic                                recip_step_valid;
  logic signed   [          INV_W-1:0] recip_step_seed;
  logic signed   [          INV_W-1:0] recip_step_delta;

  logic          [  REL_PRODUCT_W-1:0] rel_half_q15;
  logic                                rel_saturate_q15;
  inverse_t                            inverse_q15;
  logic                                zero_q15;
  write_side_t                         side_q15;
  logic signed   [          INV_W-1:0] m_re_rounded;
  logic signed   [          INV_W-1:0] m_im_rounded;
  logic          [  REL_PRODUCT_W-1:0] rel_rounded;

  // Read sequence over the used carriers
  assign read_bin = used_bin(index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        index_q  <= '0;
      end else if (active_q) begin
        index_q <= index_q + 1'b1;
        if (index_q == USED_INDEX_W'(NUM_USED - 1)) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      bank_q        <= start_info.bank;
      noise_zero_q  <= start_info.noise_zero;
      noise_scale_q <= start_info.noise_scale;
      noise_lead_q  <= start_info.noise_lead;
      base_q        <= STORE_ADDRESS_W'(start_info.tag.stream) * STORE_ADDRESS_W'(NUM_USED);
      pilot_base_q  <= PILOT_ADDRESS_W'({start_info.tag.stream, 3'b000});
    end
  end

  assign inv_bank_read    = active_q;
  assign inv_bank_address = {bank_q, read_bin};
  assign inv_done         = active_q && (index_q == USED_INDEX_W'(NUM_USED - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:0], active_q};
    end
  end

  always_ff @(posedge clk) begin
    if (active_q) begin
      side_q1 <= '{
          address: base_q + STORE_ADDRESS_W'(index_q),
          pilot: pilot_bin(read_bin),
          pilot_address: pilot_base_q + PILOT_ADDRESS_W'(pilot_slot(read_bin)),
          noise_zero: noise_zero_q,
          noise_scale: noise_scale_q,
          noise_lead: noise_lead_q
      };
    end
  end

  // Normalize H to an 18-bit mantissa
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      h_q2     <= bank_inv_data;
      shift_q2 <= h_norm_shift(bank_inv_data);
      side_q2  <= side_q1;
    end
    if (valid_q[1]) begin
      hn_q3.re <= INV_W'((h_q2.re <<< shift_q2) >>> (H_W - INV_W));
      hn_q3.im <= INV_W'((h_q2.im <<< shift_q2) >>> (H_W - INV_W));
      shift_q3 <= shift_q2;
      side_q3  <= side_q2;
    end
    if (valid_q[2]) begin
      hn_q4    <= hn_q3;
      shift_q4 <= shift_q3;
      side_q4  <= side_q3;
    end
    if (valid_q[3]) begin
      power_q5 <= square_re_q4 + square_im_q4;
      hn_q5 <= hn_q4;
      shift_q5 <= shift_q4;
      side_q5 <= side_q4;
    end
  end

  // The squares and the products with the reciprocal run on the equalizer's
  // multipliers, which no equalizer pass needs while this one runs. Each
  // product is registered there and read here in the next cycle.
  assign inv_eq_lend = '{
          square: valid_q[2],
          square_value: hn_q3,
          scale: recip_out_valid,
          scale_value: recip_out_side.hn,
          scale_factor: $signed({1'b0, recip_out_mantissa}),
          weight: recip_out_valid,
          weight_value: weight_value,
          weight_factor: INV_W'(recip_out_side.carrier.noise_scale),
          step: recip_step_valid,
          step_seed: recip_step_seed,
          step_delta: recip_step_delta
      };

  // The top of |Hn|^2 reaches 2^17 only when both parts of Hn are -2^17,
  // and a signed multiplier input cannot hold that, so it is halved and the
  // product doubled
  assign weight_value = recip_out_side.power_top[POWER_TOP_W-1] ? INV_W'(1 << (POWER_TOP_W - 2))
      : INV_W'(recip_out_side.power_top[POWER_TOP_W-2:0]);
  assign rel_product = rel_double_q14 ? REL_PRODUCT_W'({eq_inv_products.weight, 1'b0})
      : REL_PRODUCT_W'(eq_inv_products.weight);

  assign square_re_q4 = POWER_W'(eq_inv_products.square_re);
  assign square_im_q4 = POWER_W'(eq_inv_products.square_im);

  // 1 / |Hn|^2, with |Hn|^2 in [2^32, 2^35]
  assign recip_in_side = '{
          carrier: side_q5,
          hn: hn_q5,
          shift: shift_q5,
          power_top: power_q5[POWER_W-1-:POWER_TOP_W]
      };

  fmg_recip #(
      .IN_W  (POWER_W - POWER_DROP),
      .side_t(recip_side_t)
  ) u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_q[4]),
      .in_value    (power_q5[POWER_W-1:POWER_DROP]),
      .in_side     (recip_in_side),
      .out_valid   (recip_out_valid),
      .out_zero    (recip_out_zero),
      .out_mantissa(recip_out_mantissa),
      .out_lead    (recip_out_lead),
      .out_side    (recip_out_side),
      .step_valid  (recip_step_valid),
      .step_seed   (recip_step_seed),
      .step_delta  (recip_step_delta),
      .step_product(eq_inv_products.step)
  );

  // The inverse is conj(Hn) * r * 2^(shift - lead - 4), so its mantissa is
  // the product over 2^18 and its shift lead - shift - 13, with the lead
  // counted from bit 0 of |Hn|^2. The reliability is
  // |Hn|^2 * noise scale * 2^(12 - 2 shift - noise lead).
  assign inv_shift = REL_SHIFT_W'(recip_out_lead) - REL_SHIFT_W'(recip_out_side.shift)
      + REL_SHIFT_W'(POWER_DROP - 13);
  assign rel_shift = REL_SHIFT_W'(recip_out_side.carrier.noise_lead)
      + REL_SHIFT_W'({recip_out_side.shift, 1'b0}) - REL_SHIFT_W'(12);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid_q <= '0;
    end else begin
      tail_valid_q <= {tail_valid_q[0], recip_out_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (recip_out_valid) begin
      rel_double_q14 <= recip_out_side.power_top[POWER_TOP_W-1];
      rel_shift_q14 <= rel_shift;
      inv_shift_q14 <= (inv_shift < 0) ? '0 : SHIFT_W'(inv_shift);
      zero_q14 <= recip_out_zero;
      side_q14 <= '{
          address: recip_out_side.carrier.address,
          pilot: recip_out_side.carrier.pilot,
          pilot_address: recip_out_side.carrier.pilot_address,
          noise_zero: recip_out_side.carrier.noise_zero
      };
    end
  end

  assign m_re_rounded = INV_W'((eq_inv_products.scale_re + POWER_W'(1 << 17)) >>> 18);
  assign m_im_rounded = INV_W'((POWER_W'(1 << 17) - eq_inv_products.scale_im) >>> 18);

  always_ff @(posedge clk) begin
    if (tail_valid_q[0]) begin
      inverse_q15.mantissa.re <= zero_q14 ? '0 : m_re_rounded;
      inverse_q15.mantissa.im <= zero_q14 ? '0 : m_im_rounded;
      inverse_q15.shift <= inv_shift_q14;
      rel_saturate_q15 <= (rel_shift_q14 <= 0);
      rel_half_q15 <= (rel_shift_q14 <= 0) ? '0 : rel_product >> (rel_shift_q14 - REL_SHIFT_W'(1));
      zero_q15 <= zero_q14;
      side_q15 <= side_q14;
    end
  end

  // Store writes
  assign rel_rounded = REL_PRODUCT_W'(((REL_PRODUCT_W + 1)'(rel_half_q15) + 1'b1) >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_store_write <= 1'b0;
      inv_pilot_write <= 1'b0;
    end else begin
      inv_store_write <= tail_valid_q[1];
      inv_pilot_write <= tail_valid_q[1] && side_q15.pilot;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_valid_q[1]) begin
      inv_store_address      <= side_q15.address;
      inv_pilot_address      <= side_q15.pilot_address;
      inv_store_data.inverse <= inverse_q15;
      inv_pilot_data         <= inverse_q15;
      if (side_q15.noise_zero || (!zero_q15 && rel_saturate_q15)) begin
        inv_store_data.reliability <= REL_MAX;
      end else if (zero_q15) begin
        inv_store_data.reliability <= '0;
      end else if (rel_rounded > REL_PRODUCT_W'(REL_MAX)) begin
        inv_store_data.reliability <= REL_MAX;
      end else begin
        inv_store_data.reliability <= REL_W'(rel_rounded);
      end
    end
  end

  assign inv_busy = active_q || (valid_q != '0) || recip_out_valid || (tail_valid_q != '0)
      || inv_store_write;

endmodule
