// Pilot tracker unit testbench: busy and done around each symbol

module tb_fmg_chan_pilot
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
;

  localparam string TEST_NAME = "chan_pilot_unit";
  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned NUM_WINDOWS = 40;
  localparam int unsigned DONE_LIMIT = 200;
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

  initial begin
    int unsigned windows_started;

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
