// NCO lane against exact rotation
module tb_fmg_nco_lane;
  import fmg_pkg::*;

  localparam int unsigned NUM_SAMPLES = 400000;
  localparam int unsigned SWEEP_W = 16;
  localparam int unsigned WATCHDOG = 2000000;
  localparam real PI = 3.14159265358979323846;
  localparam int MAX_ERROR = 1;

  logic                      clk;
  logic                      rst_n;
  logic                      in_valid;
  cplx16_t                   in_sample;
  logic signed [PHASE_W-1:0] in_increment;
  logic        [       15:0] in_offset;
  logic                      out_valid;
  cplx16_t                   out_sample;
  logic signed [       15:0] out_re;
  logic signed [       15:0] out_im;

  typedef struct {
    int re;
    int im;
    real exact_re;
    real exact_im;
    int unsigned due;
  } expect_t;

  expect_t     pending     [$];
  int unsigned cycle;
  int unsigned checked;
  int unsigned errors;
  int          worst;
  real         worst_exact;
  string       failure;

  fmg_nco_lane dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_sample   (in_sample),
      .in_increment(in_increment),
      .in_offset   (in_offset),
      .out_valid   (out_valid),
      .out_sample  (out_sample)
  );

  assign out_re = out_sample.re;
  assign out_im = out_sample.im;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic int saturate_round(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) return 32767;
    if (rounded < -32768.0) return -32768;
    return int'(rounded);
  endfunction

  function automatic real saturate(real value);
    if (value > 32767.0) return 32767.0;
    if (value < -32768.0) return -32768.0;
    return value;
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Exact model
  task automatic push_expected(cplx16_t sample, logic signed [PHASE_W-1:0] increment,
                               logic [15:0] offset);
    longint product;
    longint phase;
    real    angle;
    expect_t item;
    product = longint'(increment) * longint'(offset);
    phase = product & ((64'd1 << PHASE_W) - 1);
    angle = 2.0 * PI * real'(phase) / real'(64'd1 << PHASE_W);
    item.exact_re = real'(sample.re) * $cos(angle) + real'(sample.im) * $sin(angle);
    item.exact_im = real'(sample.im) * $cos(angle) - real'(sample.re) * $sin(angle);
    item.re = saturate_round(item.exact_re);
    item.im = saturate_round(item.exact_im);
    item.due = cycle + NCO_LATENCY + 1;
    pending.push_back(item);
  endtask

  task automatic drive(cplx16_t sample, logic signed [PHASE_W-1:0] increment, logic [15:0] offset);
    in_valid     <= 1'b1;
    in_sample    <= sample;
    in_increment <= increment;
    in_offset    <= offset;
    push_expected(sample, increment, offset);
    @(posedge clk);
  endtask

  task automatic idle();
    in_valid <= 1'b0;
    @(posedge clk);
  endtask

  function automatic cplx16_t random_sample(int unsigned kind);
    cplx16_t sample;
    unique case (kind)
      0: begin
        sample.re = 16'($urandom);
        sample.im = 16'($urandom);
      end
      1: begin
        sample.re = 16'sh7fff;
        sample.im = 16'sh8000;
      end
      default: begin
        sample.re = 16'($signed(12'($urandom)));
        sample.im = 16'($signed(12'($urandom)));
      end
    endcase
    return sample;
  endfunction

  function automatic cplx16_t corner_sample(int unsigned i);
    cplx16_t sample;
    if (i % 5 == 4) return random_sample(0);
    sample.re = i[0] ? 16'sh8000 : 16'sh7fff;
    sample.im = i[1] ? 16'sh8000 : 16'sh7fff;
    return sample;
  endfunction

  // Output check
  task automatic check_output();
    expect_t item;
    int error_re;
    int error_im;
    if (pending.size() == 0) begin
      failure = "output without input";
      errors++;
      return;
    end
    item = pending.pop_front();
    error_re = abs_int(int'(out_re) - item.re);
    error_im = abs_int(int'(out_im) - item.im);
    if (item.due != cycle) begin
      failure = $sformatf("latency %0d", cycle + NCO_LATENCY + 1 - item.due);
      errors++;
    end
    if (error_re > worst) worst = error_re;
    if (error_im > worst) worst = error_im;
    if (abs_real(real'(out_re) - saturate(item.exact_re)) > worst_exact)
      worst_exact = abs_real(real'(out_re) - saturate(item.exact_re));
    if (abs_real(real'(out_im) - saturate(item.exact_im)) > worst_exact)
      worst_exact = abs_real(real'(out_im) - saturate(item.exact_im));
    if (error_re > MAX_ERROR || error_im > MAX_ERROR) begin
      failure =
          $sformatf("got %0d,%0d expected %0d,%0d", int'(out_re), int'(out_im), item.re, item.im);
      if (errors < 4) $display("cycle %0d: %s", cycle, failure);
      errors++;
    end
    checked++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && out_valid) check_output();
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL: fmg_nco_lane watchdog");
      $fatal(1);
    end
  end

  initial begin
    cycle        = 0;
    checked      = 0;
    errors       = 0;
    worst        = 0;
    worst_exact  = 0.0;
    rst_n        = 1'b0;
    in_valid     = 1'b0;
    in_sample    = '0;
    in_increment = '0;
    in_offset    = '0;
    void'($urandom(32'd20261220));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Phase corners
    drive(random_sample(1), 24'sd0, 16'd0);
    drive(random_sample(1), 24'sd1 <<< 22, 16'd1);
    drive(random_sample(1), 24'sd1 <<< 21, 16'd3);
    drive(random_sample(1), -24'sd1, 16'd65535);
    drive(random_sample(0), 24'sh7fffff, 16'd65535);
    drive(random_sample(0), 24'sh800000, 16'd65535);

    // Random phases, back to back and spaced
    for (int unsigned i = 0; i < NUM_SAMPLES; i++) begin
      cplx16_t sample;
      logic signed [PHASE_W-1:0] increment;
      sample = random_sample(i % 3);
      if (i % 2 == 0) increment = PHASE_W'($signed(CFO_W'($urandom)) <<< 3);
      else increment = PHASE_W'($urandom);
      drive(sample, increment, 16'($urandom));
      if ($urandom_range(3) == 0) idle();

      // Reset with samples in flight, then a sample on the first cycle after
      if (i == NUM_SAMPLES / 2) begin
        rst_n    <= 1'b0;
        in_valid <= 1'b0;
        @(posedge clk);
        pending.delete();
        @(posedge clk);
        if (out_valid) begin
          failure = "output during reset";
          errors++;
        end
        rst_n <= 1'b1;
      end
    end

    // Every phase step of 2^-16 turn, mostly on full-scale corners
    for (int unsigned i = 0; i < (1 << SWEEP_W); i++) begin
      logic [PHASE_W-1:0] phase;
      phase = {SWEEP_W'(i), (PHASE_W - SWEEP_W)'($urandom)};
      drive(corner_sample(i), phase, 16'd1);
    end

    repeat (NCO_LATENCY + 4) idle();
    if (pending.size() != 0) begin
      failure = $sformatf("%0d outputs missing", pending.size());
      errors++;
    end
    $display(
        "nco lane: %0d samples, worst error %0d LSB against the rounded rotation, %.3f LSB against the exact one",
        checked, worst, worst_exact);
    if (checked == 0) begin
      failure = "no output checked";
      errors++;
    end
    if (errors != 0) begin
      $display("FAIL: fmg_nco_lane %s", failure);
      $fatal(1);
    end
    $display("PASS: fmg_nco_lane");
    $finish;
  end

endmodule
