// FFT unit testbench

module tb_fmg_fft;
  import fmg_pkg::*;

  localparam string TEST_NAME = "fft_unit";
  localparam int unsigned N = FFT_N;
  localparam int unsigned MAX_WINDOWS = 64;
  localparam int unsigned LATENCY = 542;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam real RMS_LIMIT = 4.0;
  localparam real PEAK_LIMIT = 16.0;

  logic                 clk;
  logic                 rst_n;
  logic                 in_valid;
  logic                 in_first;
  logic                 in_inverse;
  fft_tag_t             in_tag;
  cplx16_t              in_sample;
  logic                 out_valid;
  logic                 out_first;
  logic                 out_last;
  logic     [BIN_W-1:0] out_bin;
  fft_tag_t             out_tag;
  cplx18_t              out_value;

  // Vectors from fft_vectors.py
  int                   num_windows;
  int                   window_gap    [MAX_WINDOWS];
  bit                   window_inverse[MAX_WINDOWS];
  bit                   window_reset  [MAX_WINDOWS];
  bit                   window_random [MAX_WINDOWS];
  int                   input_re      [MAX_WINDOWS] [N];
  int                   input_im      [MAX_WINDOWS] [N];
  real                  expected_re   [MAX_WINDOWS] [N];
  real                  expected_im   [MAX_WINDOWS] [N];

  typedef struct {
    int       window;
    fft_tag_t tag;
    longint   start;
  } pending_t;

  pending_t pending                 [$];
  int       driving_window;
  fft_tag_t driving_tag;
  longint   cycle = 0;
  int       windows_started = 0;
  int       windows_done = 0;
  int       windows_lost = 0;
  int       next_bin = 0;
  longint   bins_checked = 0;
  real      square_sum = 0.0;
  longint   random_bins = 0;
  real      random_square_sum = 0.0;
  real      peak_error = 0.0;
  bit       stimulus_done = 1'b0;

  fmg_fft u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_first  (in_first),
      .in_inverse(in_inverse),
      .in_tag    (in_tag),
      .in_sample (in_sample),
      .out_valid (out_valid),
      .out_first (out_first),
      .out_last  (out_last),
      .out_bin   (out_bin),
      .out_tag   (out_tag),
      .out_value (out_value)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  task automatic fail(input string reason);
    $display("FAIL: %s %s", TEST_NAME, reason);
    $fatal(1);
  endtask

  task automatic load_vectors(input string path);
    int fd;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
    end
    count = $fscanf(fd, "%d", num_windows);
    if (count != 1 || num_windows > MAX_WINDOWS) begin
      fail("bad vector header");
    end
    for (int w = 0; w < num_windows; w++) begin
      count = $fscanf(fd, "%d %d %d %d", window_gap[w], window_inverse[w], window_reset[w],
                      window_random[w]);
      for (int n = 0; n < N; n++) begin
        count += $fscanf(fd, "%d %d", input_re[w][n], input_im[w][n]);
      end
      for (int k = 0; k < N; k++) begin
        count += $fscanf(fd, "%f %f", expected_re[w][k], expected_im[w][k]);
      end
      if (count != 4 + 4 * N) begin
        fail($sformatf("short vector file at window %0d", w));
      end
    end
    $fclose(fd);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid  = 1'b0;
      in_first  = 1'b0;
      in_sample = 'x;
    end
  endtask

  // Column order x(i), x(i+64), x(i+128), x(i+192), cut after `length` samples
  task automatic drive_window(input int w, input int length, input bit at_once = 1'b0);
    driving_window = w;
    driving_tag = fft_tag_t'({$urandom, $urandom, $urandom, $urandom});
    for (int t = 0; t < length; t++) begin
      int n;
      n = (t >> 2) + 64 * (t & 3);
      if (t != 0 || !at_once) begin
        @(negedge clk);
      end
      in_valid     = 1'b1;
      in_first     = t == 0;
      in_inverse   = t == 0 ? window_inverse[w] : 1'bx;
      in_tag       = t == 0 ? driving_tag : 'x;
      in_sample.re = 16'(input_re[w][n]);
      in_sample.im = 16'(input_im[w][n]);
    end
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_first = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Stimulus
  initial begin
    string path;
    rst_n = 1'b1;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_inverse = 1'b0;
    in_tag = '0;
    in_sample = '0;
    driving_window = -1;
    if (!$value$plusargs("vectors=%s", path)) begin
      path = "build/fft/fft_vectors.txt";
    end
    load_vectors(path);
    void'($urandom(7));
    #0.5 rst_n = 1'b0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    for (int w = 0; w < num_windows; w++) begin
      bit cut;
      cut = w + 1 < num_windows && window_reset[w+1] && window_gap[w+1] < N;
      if (window_reset[w]) begin
        if (window_gap[w] > N) begin
          idle(window_gap[w] - N);
        end
        // The window starts in the first cycle after the reset ends
        pulse_reset();
        drive_window(w, N, 1'b1);
      end else begin
        idle(window_gap[w]);
        drive_window(w, cut ? window_gap[w+1] : N);
      end
    end
    idle(1);
    stimulus_done = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n && out_valid) begin
      fail("output during reset");
    end
  end

  // Output checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows_lost += pending.size();
      pending.delete();
      next_bin = 0;
    end else begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
      end
      if (in_valid && in_first) begin
        pending.push_back('{window: driving_window, tag: in_tag, start: cycle});
        windows_started++;
      end
      if (out_valid) begin
        pending_t head;
        real error_re;
        real error_im;
        if (pending.size() == 0) begin
          fail("output without a window");
        end
        head = pending[0];
        if (out_bin != BIN_W'(next_bin)) begin
          fail($sformatf("window %0d bin %0d out of sequence", head.window, out_bin));
        end
        if (out_first != (next_bin == 0) || out_last != (next_bin == N - 1)) begin
          fail($sformatf("window %0d bad first or last at bin %0d", head.window, out_bin));
        end
        if (out_tag != head.tag) begin
          fail($sformatf("window %0d tag mismatch", head.window));
        end
        if (out_first && cycle - head.start != longint'(LATENCY)) begin
          fail($sformatf("window %0d latency %0d", head.window, cycle - head.start));
        end
        error_re = real'(out_value.re) - expected_re[head.window][next_bin];
        error_im = real'(out_value.im) - expected_im[head.window][next_bin];
        square_sum += error_re * error_re + error_im * error_im;
        bins_checked++;
        if (window_random[head.window]) begin
          random_square_sum += error_re * error_re + error_im * error_im;
          random_bins++;
        end
        error_re = error_re < 0.0 ? -error_re : error_re;
        error_im = error_im < 0.0 ? -error_im : error_im;
        if (error_re > peak_error) begin
          peak_error = error_re;
        end
        if (error_im > peak_error) begin
          peak_error = error_im;
        end
        if (error_re > PEAK_LIMIT || error_im > PEAK_LIMIT) begin
          fail($sformatf(
               "window %0d bin %0d error %0.1f %0.1f", head.window, next_bin, error_re, error_im));
        end
        if (out_last) begin
          void'(pending.pop_front());
          windows_done++;
          next_bin = 0;
        end else begin
          next_bin++;
        end
      end else if (next_bin != 0) begin
        fail("gap inside an output window");
      end
    end
  end

  // End of test
  initial begin
    real rms;
    real random_rms;
    wait (stimulus_done);
    while (pending.size() != 0) begin
      @(posedge clk);
    end
    repeat (2 * LATENCY) @(posedge clk);
    rms = $sqrt(square_sum / (2.0 * real'(bins_checked)));
    random_rms = $sqrt(random_square_sum / (2.0 * real'(random_bins)));
    $display("fft error, all %0d bins: rms %0.3f LSB per component, peak %0.2f LSB", bins_checked,
             rms, peak_error);
    $display("fft error, %0d bins of OFDM-like windows: rms %0.3f LSB per component", random_bins,
             random_rms);
    if (windows_done + windows_lost != windows_started || windows_lost == 0) begin
      fail($sformatf(
           "%0d windows started, %0d out, %0d lost to resets",
           windows_started,
           windows_done,
           windows_lost
           ));
    end
    if (rms > RMS_LIMIT || random_rms > RMS_LIMIT) begin
      fail($sformatf("rms error %0.3f LSB, %0.3f LSB on OFDM-like windows", rms, random_rms));
    end
    $display("PASS: %s", TEST_NAME);
    $finish(0);
  end

endmodule
