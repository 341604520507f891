// Time-domain section-B reference, captured from FFT build windows
module fmg_ft_ref
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 fft_ft_valid,
    input logic     [BIN_W-1:0] fft_ft_bin,
    // Only the window kind matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input fft_tag_t             fft_ft_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input cplx18_t              fft_ft_value,

    input  logic    [BUF_LANES-1:0]            lane_read,
    input  logic    [BUF_LANES-1:0][BIN_W-1:0] lane_address,
    output cplx16_t [BUF_LANES-1:0]            lane_data,

    output logic [TAPS-1:0] sign_re,
    output logic [TAPS-1:0] sign_im,
    output logic            ref_ready
);

  localparam logic signed [FFT_OUT_W-1:0] SAT_MAX = FFT_OUT_W'(32767);
  localparam logic signed [FFT_OUT_W-1:0] SAT_MIN = -FFT_OUT_W'(32768);

  logic    capture;
  cplx16_t value;

  // Same fraction bits on both sides, so only saturate
  function automatic logic signed [SAMPLE_W_MAX-1:0] saturate(logic signed [FFT_OUT_W-1:0] x);
    if (x > SAT_MAX) begin
      return SAMPLE_W_MAX'(SAT_MAX);
    end else if (x < SAT_MIN) begin
      return SAMPLE_W_MAX'(SAT_MIN);
    end else begin
      return SAMPLE_W_MAX'(x);
    end
  endfunction

  assign capture  = fft_ft_valid && fft_ft_tag.kind == WIN_BUILD;
  assign value.re = saturate(fft_ft_value.re);
  assign value.im = saturate(fft_ft_value.im);

  // Sign bits of the first half, for the cross-correlation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_re   <= '0;
      sign_im   <= '0;
      ref_ready <= 1'b0;
    end else if (capture) begin
      if (!fft_ft_bin[BIN_W-1]) begin
        sign_re[fft_ft_bin[BIN_W-2:0]] <= value.re < 0;
        sign_im[fft_ft_bin[BIN_W-2:0]] <= value.im < 0;
      end
      if (fft_ft_bin == BIN_W'(FFT_N - 1)) begin
        ref_ready <= 1'b1;
      end
    end
  end

  // One copy per buffer lane
  for (genvar lane = 0; lane < BUF_LANES; lane++) begin : g_lane
    fmg_ram_1r1w #(
        .WIDTH($bits(cplx16_t)),
        .DEPTH(FFT_N)
    ) u_ram (
        .clk          (clk),
        .read_enable  (lane_read[lane]),
        .read_address (lane_address[lane]),
        .read_data    (lane_data[lane]),
        .write_enable (capture),
        .write_address(fft_ft_bin),
        .write_data   (value)
    );
  end

endmodule
