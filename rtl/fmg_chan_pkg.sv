// Channel estimator formats shared by its sub-modules
package fmg_chan_pkg;
  import fmg_pkg::*;

  // Channel estimate. The 27 fraction bits keep deep fades of weak streams
  // as precise as the received carriers they came from.
  localparam int unsigned H_W = 32;
  localparam int unsigned H_FRAC_W = 27;

  // Inverse mantissa, and the equalized value with 14 fraction bits before
  // the phase correction
  localparam int unsigned INV_W = 18;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned EQ_W = 18;

  // Angles in units of a turn
  localparam int unsigned TURN_W = 18;
  localparam int unsigned FINE_TURN_W = 24;
  localparam int unsigned ROTATE_W = 20;

  // Noise reciprocal and the 1600 of 16 / (sum / 100)
  localparam int unsigned NOISE_W = 44;
  localparam int unsigned NOISE_LEAD_W = 6;
  localparam int unsigned NOISE_SCALE_W = 17;

  localparam int unsigned USED_INDEX_W = 8;
  localparam int unsigned PILOT_W = 3;
  localparam int unsigned BANK_ADDRESS_W = BIN_W + 1;

  // Slip threshold, half a sample of timing offset as a pilot phase slope
  localparam int signed SLIP_THRESHOLD = 51712;

  typedef struct packed {
    logic signed [H_W-1:0] im;
    logic signed [H_W-1:0] re;
  } cplx_h_t;

  typedef struct packed {
    logic signed [INV_W-1:0] im;
    logic signed [INV_W-1:0] re;
  } cplx_mant_t;

  typedef struct packed {
    logic signed [EQ_W-1:0] im;
    logic signed [EQ_W-1:0] re;
  } cplx_eq_t;

  // The inverse of the estimate is mantissa * 2^(1 - shift)
  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    cplx_mant_t         mantissa;
  } inverse_t;

  typedef struct packed {
    logic [REL_W-1:0] reliability;
    inverse_t         inverse;
  } carrier_entry_t;

  // Operands the inverse pass lends to the equalizer's multipliers, which
  // are idle while it runs: Hn squared, Hn times the reciprocal mantissa,
  // the top of |Hn|^2 times the noise scale, and the reciprocal's Newton
  // product
  typedef struct packed {
    logic                    square;
    cplx_mant_t              square_value;
    logic                    scale;
    cplx_mant_t              scale_value;
    logic signed [INV_W-1:0] scale_factor;
    logic                    weight;
    logic signed [INV_W-1:0] weight_value;
    logic signed [INV_W-1:0] weight_factor;
    logic                    step;
    logic signed [INV_W-1:0] step_seed;
    logic signed [INV_W-1:0] step_delta;
  } lend_t;

  typedef struct packed {
    logic signed [2*INV_W-1:0] square_re;
    logic signed [2*INV_W-1:0] square_im;
    logic signed [2*INV_W-1:0] scale_re;
    logic signed [2*INV_W-1:0] scale_im;
    logic signed [2*INV_W-1:0] weight;
    logic signed [2*INV_W-1:0] step;
  } lent_products_t;

  // Tag fields a SYMBOL record carries
  typedef struct packed {
    logic [STREAM_W-1:0]       stream;
    logic [EPOCH_W-1:0]        epoch;
    logic [SYMBOL_INDEX_W-1:0] symbol;
    logic [TIME_W-1:0]         start_time;
    logic signed [CFO_W-1:0]   cfo;
    logic [FRAME_COUNT_W-1:0]  frame_count;
  } symbol_tag_t;

  // One window handed from the LS pass to the per-window pass
  typedef struct packed {
    fft_tag_t                 tag;
    logic                     bank;
    logic                     noise_zero;
    logic [NOISE_SCALE_W-1:0] noise_scale;
    logic [NOISE_LEAD_W-1:0]  noise_lead;
  } window_info_t;

  // Carrier of a used index, -100..-1 then 1..100
  function automatic logic signed [8:0] used_carrier(logic [USED_INDEX_W-1:0] index);
    if (index < USED_INDEX_W'(NUM_USED / 2)) begin
      return 9'(index) - 9'sd100;
    end
    return 9'(index) - 9'sd99;
  endfunction

  function automatic logic [BIN_W-1:0] used_bin(logic [USED_INDEX_W-1:0] index);
    return BIN_W'(used_carrier(index));
  endfunction

  // Pilot slot in bin order: 13, 38, 63, 88, -88, -63, -38, -13
  function automatic logic pilot_bin(logic [BIN_W-1:0] bin);
    unique case (bin)
      8'd13, 8'd38, 8'd63, 8'd88, 8'd168, 8'd193, 8'd218, 8'd243: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [PILOT_W-1:0] pilot_slot(logic [BIN_W-1:0] bin);
    unique case (bin)
      8'd13:   return 3'd0;
      8'd38:   return 3'd1;
      8'd63:   return 3'd2;
      8'd88:   return 3'd3;
      8'd168:  return 3'd4;
      8'd193:  return 3'd5;
      8'd218:  return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

endpackage
