// Pilot tracker unit testbench: busy and done around each symbol, and the drift step

module tb_fmg_chan_pilot
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
;

  localparam string TEST_NAME = "chan_pilot_unit";
  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned NUM_WINDOWS = 40;
  localparam int unsigned DONE_LIMIT = 200;
  localparam int unsigned DRIFT_WINDOWS = 400;
  localparam int unsigned DRIFT_STREAM = 2;
  localparam real PILOT_AMPLITUDE = 100000.0;
  localparam real PI = 3.14159265358979;
  localparam int PILOT_BIN[NUM_PILOTS] = '{13, 38, 63, 88, -88, -63, -38, -13};
  // The pilot CORDIC's angle is within 4 LSB of 2^-18 turn, which is 2.5 LSB
  // of the step, and the step's own rounding adds half an LSB. The angle sits
  // about 0.2 LSB above the exact one on average (0.13 LSB of step), because
  // its shifts truncate. Rounded to nearest, the step adds no bias of its
  // own, and truncation would add -0.5 LSB, so the mean is held to a quarter.
  localparam real STEP_ERROR_LIMIT = 3.0;
  localparam real STEP_BIAS_LIMIT = 0.25;
  localparam real FRAC_ERROR_LIMIT = 1.0;
  localparam int unsigned PILOT_ADDRESS_W = $clog2(NUM_STREAMS * NUM_PILOTS);
  localparam int unsigned STREAM_INDEX_W = $clog2(NUM_STREAMS);

  logic                              clk;
  logic                              rst_n;
  logic                              clear;
  logic        [ STREAM_INDEX_W-1:0] clear_stream;
  logic                              start;
  logic        [ STREAM_INDEX_W-1:0] start_stream;
  cplx18_t                           start_pilots   [              NUM_PILOTS];
  logic                              pilot_read;
  logic        [PILOT_ADDRESS_W-1:0] pilot_address;
  inverse_t                          pilot_data;
  logic                              done;
  logic signed [         TURN_W-1:0] done_phase;
  logic signed [                7:0] done_frac;
  logic signed [         TURN_W-1:0] done_step;
  logic                              done_slip;
  logic                              done_later;
  logic                              busy;

  inverse_t                          inverse_table  [NUM_STREAMS * NUM_PILOTS];
  logic                              in_flight;
  int unsigned                       flight_cycles;
  int unsigned                       windows_done;
  int unsigned                       busy_checks;
  int unsigned                       latency_max;
  int unsigned                       busy_low;
  int unsigned                       busy_low_first;

  fmg_chan_pilot #(
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .clear_stream (clear_stream),
      .start        (start),
      .start_stream (start_stream),
      .start_pilots (start_pilots),
      .pilot_read   (pilot_read),
      .pilot_address(pilot_address),
      .pilot_data   (pilot_data),
      .done         (done),
      .done_phase   (done_phase),
      .done_frac    (done_frac),
      .done_step    (done_step),
      .done_slip    (done_slip),
      .done_later   (done_later),
      .busy         (busy)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  task automatic fail(string reason);
    $display("FAIL: %s %s", TEST_NAME, reason);
    $fatal(1);
  endtask

  // Inverse store with the read latency of the RAM wrapper
  always @(posedge clk) begin
    if (pilot_read) pilot_data <= inverse_table[pilot_address];
  end

  // Busy must be set in every cycle from the one after a start up to and
  // including done, because it is a term of the estimator's busy, and clear
  // when nothing is in flight. Starts are sampled on the clock edge, so the
  // check does not race the driver.
  logic started_q;

  always @(posedge clk) begin
    started_q <= rst_n && start;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (started_q) begin
        in_flight     = 1'b1;
        flight_cycles = 0;
      end
      if (in_flight) begin
        busy_checks++;
        flight_cycles++;
        if (!busy) begin
          if (busy_low == 0) busy_low_first = flight_cycles;
          busy_low++;
        end
        if (flight_cycles > DONE_LIMIT) fail("no done after a start");
      end else if (busy) begin
        fail("busy with no symbol in flight");
      end
      if (done && !in_flight) fail("done with no symbol in flight");
      if (done) begin
        in_flight = 1'b0;
        windows_done++;
        if (flight_cycles > latency_max) latency_max = flight_cycles;
      end
    end
  end

  task automatic run_window(input int unsigned stream, input bit zero);
    start_stream = STREAM_INDEX_W'(stream);
    for (int p = 0; p < NUM_PILOTS; p++) begin
      start_pilots[p].re = zero ? '0 : FFT_OUT_W'($urandom);
      start_pilots[p].im = zero ? '0 : FFT_OUT_W'($urandom);
    end
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!done) begin
      if ($urandom_range(0, 9) == 0) begin
        clear        = 1'b1;
        clear_stream = STREAM_INDEX_W'($urandom_range(0, NUM_STREAMS - 1));
      end else begin
        clear = 1'b0;
      end
      @(negedge clk);
    end
    clear = 1'b0;
  endtask

  // A window of pilots on a line of phase against the stream's zero
  // reference. The inverses of the drift stream are exactly 1, so the
  // equalized pilots are the inputs. Returns the step and frac errors
  // against the exact angle of the pair sum.
  task automatic run_drift_window(input real phase, input real drift, output real step_error,
                                  output real frac_error);
    real pilot_re[NUM_PILOTS];
    real pilot_im[NUM_PILOTS];
    real sum_re;
    real sum_im;
    real slope_turns;
    real angle;

    clear        = 1'b1;
    clear_stream = STREAM_INDEX_W'(DRIFT_STREAM);
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);

    for (int p = 0; p < NUM_PILOTS; p++) begin
      angle = phase + 2.0 * PI * real'(PILOT_BIN[p]) * drift / 256.0;
      start_pilots[p].re = FFT_OUT_W'(int'($floor(PILOT_AMPLITUDE * $cos(angle) + 0.5)));
      start_pilots[p].im = FFT_OUT_W'(int'($floor(PILOT_AMPLITUDE * $sin(angle) + 0.5)));
      pilot_re[p] = real'(start_pilots[p].re);
      pilot_im[p] = real'(start_pilots[p].im);
    end

    // Sum of Z(p) conj(Z(-p)) over the four mirrored pairs
    sum_re = 0.0;
    sum_im = 0.0;
    for (int p = 0; p < NUM_PILOTS / 2; p++) begin
      sum_re += pilot_re[p] * pilot_re[NUM_PILOTS-1-p] + pilot_im[p] * pilot_im[NUM_PILOTS-1-p];
      sum_im += pilot_im[p] * pilot_re[NUM_PILOTS-1-p] - pilot_re[p] * pilot_im[NUM_PILOTS-1-p];
    end
    slope_turns = $atan2(sum_im, sum_re) / (2.0 * PI);

    start_stream = STREAM_INDEX_W'(DRIFT_STREAM);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!done) @(negedge clk);

    // Step in 2^-24 turn a subcarrier, frac in 2^-7 sample
    step_error = real'(done_step) - slope_turns * 16777216.0 / 101.0;
    frac_error = real'(done_frac) - slope_turns * 256.0 * 128.0 / 101.0;
  endtask

  initial begin
    int unsigned windows_started;
    real step_error;
    real frac_error;
    real step_error_sum;
    real step_error_peak;
    real drift_phase;
    real drift;

    rst_n         = 1'b0;
    clear         = 1'b0;
    clear_stream  = '0;
    start         = 1'b0;
    start_stream  = '0;
    in_flight     = 1'b0;
    flight_cycles = 0;
    windows_done  = 0;
    busy_checks   = 0;
    latency_max   = 0;
    busy_low      = 0;
    for (int p = 0; p < NUM_PILOTS; p++) start_pilots[p] = '0;
    for (int i = 0; i < NUM_STREAMS * NUM_PILOTS; i++) begin
      inverse_table[i].shift    = SHIFT_W'($urandom_range(1, 4));
      inverse_table[i].mantissa = $bits(inverse_table[i].mantissa)'({$urandom, $urandom});
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    // A window of zeros keeps the phase at zero and calls no slip
    run_window(1, 1'b1);
    if (done_phase != 0 || done_step != 0 || done_slip) begin
      fail($sformatf(
           "zero window gave phase %0d step %0d slip %0d", done_phase, done_step, done_slip));
    end

    // Random windows, the next one started 1 to 30 cycles after done
    windows_started = 1;
    repeat (NUM_WINDOWS) begin
      repeat ($urandom_range(1, 30)) @(negedge clk);
      run_window($urandom_range(0, NUM_STREAMS - 1), 1'b0);
      windows_started++;
    end
    repeat (20) @(negedge clk);

    // Drift step and frac against the exact pair angle
    for (int p = 0; p < NUM_PILOTS; p++) begin
      inverse_table[DRIFT_STREAM*NUM_PILOTS+p].shift = SHIFT_W'(2);
      inverse_table[DRIFT_STREAM*NUM_PILOTS+p].mantissa = '{re: 1, im: 0};
    end
    step_error_sum  = 0.0;
    step_error_peak = 0.0;
    // Each window is followed by its mirror image, so that errors odd in the
    // drift, such as the step factor's own error, cancel in the mean
    for (int w = 0; w < DRIFT_WINDOWS; w++) begin
      if (w % 2 == 0) begin
        drift_phase = real'($urandom_range(0, 1000)) / 1000.0 - 0.5;
        drift = (real'($urandom_range(0, 1000)) / 1000.0 - 0.5) * 0.6;
      end else begin
        drift_phase = -drift_phase;
        drift = -drift;
      end
      run_drift_window(drift_phase, drift, step_error, frac_error);
      windows_started++;
      step_error_sum += step_error;
      if (step_error > STEP_ERROR_LIMIT || step_error < -STEP_ERROR_LIMIT) begin
        fail($sformatf("step %0d is %.2f LSB off", done_step, step_error));
      end
      if (frac_error > FRAC_ERROR_LIMIT || frac_error < -FRAC_ERROR_LIMIT) begin
        fail($sformatf("frac %0d is %.2f LSB off", done_frac, frac_error));
      end
      if (step_error > step_error_peak) step_error_peak = step_error;
      if (-step_error > step_error_peak) step_error_peak = -step_error;
      repeat ($urandom_range(1, 10)) @(negedge clk);
    end
    $display("%0d drift windows, step error mean %.3f LSB, peak %.3f LSB", DRIFT_WINDOWS,
             step_error_sum / real'(DRIFT_WINDOWS), step_error_peak);
    if (step_error_sum / real'(DRIFT_WINDOWS) > STEP_BIAS_LIMIT
        || step_error_sum / real'(DRIFT_WINDOWS) < -STEP_BIAS_LIMIT) begin
      fail($sformatf("step error mean %.3f LSB", step_error_sum / real'(DRIFT_WINDOWS)));
    end
    repeat (20) @(negedge clk);

    if (windows_done != windows_started) begin
      fail($sformatf("%0d done for %0d windows", windows_done, windows_started));
    end
    $display("%0d windows, busy checked in %0d cycles, done at most %0d cycles after a start",
             windows_done, busy_checks, latency_max);
    if (busy_low != 0) begin
      fail($sformatf(
           "busy low in %0d of %0d cycles in flight, first %0d cycles after a start",
           busy_low,
           busy_checks,
           busy_low_first
           ));
    end
    $display("PASS: %s", TEST_NAME);
    $finish;
  end

endmodule
