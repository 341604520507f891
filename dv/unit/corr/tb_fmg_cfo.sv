// CFO unit against a floating-point estimate
module tb_fmg_cfo;
  import fmg_pkg::*;

  // Core latency plus two cycles through the request queue
  localparam int unsigned CFO_LATENCY = 30 + 2;
  localparam int unsigned NUM_RANDOM = 400;
  localparam int unsigned WATCHDOG = 100000;
  localparam real PI = 3.14159265358979323846;
  localparam int MAX_ERROR = 1;

  logic         clk;
  logic         rst_n;
  logic         sched_cfo_valid;
  cfo_request_t sched_cfo_request;
  logic         cfo_ft_valid;
  ft_job_t      cfo_ft_job;

  typedef struct {
    ft_job_t     job;
    real         carriers;
    int unsigned due;
  } expect_t;

  expect_t     pending  [$];
  int unsigned cycle;
  int unsigned last_due;
  bit          burst;
  int unsigned checked;
  int unsigned errors;
  int          worst;
  string       failure;

  fmg_cfo dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_cfo_valid  (sched_cfo_valid),
      .sched_cfo_request(sched_cfo_request),
      .cfo_ft_valid     (cfo_ft_valid),
      .cfo_ft_job       (cfo_ft_job)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic report(string message);
    if (errors < 8) $display("cycle %0d: %s", cycle, message);
    if (errors == 0) failure = message;
    errors++;
  endtask

  function automatic real wrap_angle(real angle);
    while (angle > PI) angle -= 2.0 * PI;
    while (angle <= -PI) angle += 2.0 * PI;
    return angle;
  endfunction

  function automatic longint round_real(real value);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic csum_t polar(real magnitude, real angle);
    csum_t value;
    value.re = SUM_W'(round_real(magnitude * $cos(angle)));
    value.im = SUM_W'(round_real(magnitude * $sin(angle)));
    return value;
  endfunction

  function automatic real sum_re(csum_t value);
    return real'(longint'(value.re));
  endfunction

  function automatic real sum_im(csum_t value);
    return real'(longint'(value.im));
  endfunction

  // Float estimate from the integer sums, ties of the lag choice to k = 0,
  // then the lag-64 estimate weighted in by 1/8
  function automatic int float_cfo(cfo_request_t request);
    real e64;
    real e128;
    real estimate;
    real best;
    longint rounded;
    e64 = 2.0 * $atan2(sum_im(request.p64_a), sum_re(request.p64_a)) / PI;
    e128 = $atan2(
        sum_im(
            request.p128_a
        ) + sum_im(
            request.p128_b
        ),
        sum_re(
            request.p128_a
        ) + sum_re(
            request.p128_b
        )
    ) / PI;
    estimate = e128;
    best = (e128 - e64 < 0) ? e64 - e128 : e128 - e64;
    for (int k = -1; k <= 1; k += 2) begin
      real candidate;
      real distance;
      candidate = e128 + 2.0 * k;
      distance  = (candidate - e64 < 0) ? e64 - candidate : candidate - e64;
      if (distance < best) begin
        best = distance;
        estimate = candidate;
      end
    end
    estimate = estimate + (e64 - estimate) / 8.0;
    rounded  = round_real(estimate * 8192.0);
    if (rounded > 32767) rounded = 32767;
    if (rounded < -32768) rounded = -32768;
    return int'(rounded);
  endfunction

  // One request for an offset of carriers subcarriers, with the lag-64
  // angle disturbed by spread64 subcarriers and the two lag-128 parts by
  // spread128 radians each
  task automatic request(real carriers, real magnitude64, real magnitude128, real spread64,
                         real spread128);
    cfo_request_t item;
    expect_t      expected;
    real          angle64;
    real          angle128;
    real          split;
    item.job = $bits(ft_job_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    angle64 = wrap_angle(PI * (carriers + spread64) / 2.0);
    angle128 = wrap_angle(PI * carriers);
    split = 0.2 + 0.6 * real'($urandom_range(1000)) / 1000.0;
    item.p64_a = polar(magnitude64, angle64);
    item.p128_a = polar(magnitude128 * split, angle128 + spread128);
    item.p128_b = polar(magnitude128 * (1.0 - split), angle128 - spread128);
    expected.job = item.job;
    expected.job.cfo = CFO_W'(float_cfo(item));
    expected.carriers = carriers;
    // Launches are a round apart, so a burst drains one request a round
    expected.due = cycle + CFO_LATENCY + 1;
    if (last_due != 0 && expected.due < last_due + NUM_SLOTS) expected.due = last_due + NUM_SLOTS;
    last_due = expected.due;
    pending.push_back(expected);
    sched_cfo_valid   <= 1'b1;
    sched_cfo_request <= item;
    @(posedge clk);
    if (!burst) begin
      sched_cfo_valid <= 1'b0;
      repeat (NUM_SLOTS - 1 + $urandom_range(8)) @(posedge clk);
    end
  endtask

  function automatic real random_magnitude();
    return 2.0 ** (12.0 + 26.0 * real'($urandom_range(10000)) / 10000.0);
  endfunction

  task automatic check_output();
    expect_t item;
    int      error;
    if (pending.size() == 0) begin
      report("estimate without request");
      return;
    end
    item = pending.pop_front();
    if (item.due != cycle) report($sformatf("latency %0d", cycle + CFO_LATENCY + 1 - item.due));
    error = int'(cfo_ft_job.cfo) - int'(item.job.cfo);
    if (error < 0) error = -error;
    if (error > worst) worst = error;
    if (error > MAX_ERROR) begin
      report($sformatf(
             "%f subcarriers: cfo %0d, float %0d",
             item.carriers,
             int'(cfo_ft_job.cfo),
             int'(item.job.cfo)
             ));
    end
    item.job.cfo = cfo_ft_job.cfo;
    if (cfo_ft_job !== item.job) report("job fields changed");
    checked++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cfo_ft_valid) check_output();
    if (cycle > WATCHDOG) begin
      $display("FAIL: fmg_cfo watchdog");
      $fatal(1);
    end
  end

  initial begin
    real directed[$];
    cycle             = 0;
    last_due          = 0;
    burst             = 1'b0;
    checked           = 0;
    errors            = 0;
    worst             = 0;
    rst_n             = 1'b0;
    sched_cfo_valid   = 1'b0;
    sched_cfo_request = '0;
    void'($urandom(32'd4242));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed offsets, around the lag-128 wrap at +/-1 and near +/-2
    directed = '{
        0.0,
        0.001,
        -0.001,
        0.25,
        -0.25,
        0.5,
        -0.5,
        0.9,
        -0.9,
        0.999,
        -0.999,
        1.0,
        -1.0,
        1.001,
        -1.001,
        1.01,
        -1.01,
        1.1,
        -1.1,
        1.5,
        -1.5,
        1.9,
        -1.9,
        1.95,
        -1.95,
        1.99,
        -1.99
    };
    foreach (directed[i]) begin
      request(directed[i], 3.0e9, 5.0e9, 0.0, 0.0);
      request(directed[i], random_magnitude(), random_magnitude(), 0.005, 0.01);
    end

    // Lags disagreeing by close to one subcarrier, either side of the choice
    foreach (directed[i]) begin
      if (directed[i] > -0.9 && directed[i] < 0.9) begin
        request(directed[i], 3.0e9, 5.0e9, 1.001, 0.0);
        request(directed[i], 3.0e9, 5.0e9, 0.999, 0.0);
        request(directed[i], 3.0e9, 5.0e9, -1.001, 0.0);
        request(directed[i], 3.0e9, 5.0e9, -0.999, 0.0);
      end
    end

    // Full-scale and tiny sums
    request(0.7, 5.0e11, 5.0e11, 0.0, 0.0);
    request(-1.3, 5.0e11, 2.5e11, 0.0, 0.0);
    request(1.2, 3000.0, 5000.0, 0.0, 0.0);

    // Random offsets, lag-64 angle off by up to 0.3 subcarriers
    for (int unsigned i = 0; i < NUM_RANDOM; i++) begin
      real carriers;
      real spread;
      carriers = -1.99 + 3.98 * real'($urandom_range(100000)) / 100000.0;
      spread   = -0.3 + 0.6 * real'($urandom_range(1000)) / 1000.0;
      if (carriers + spread > 1.98 || carriers + spread < -1.98) spread = -spread;
      request(carriers, random_magnitude(), random_magnitude(), spread, 0.02);
    end

    // Requests in adjacent cycles, as streams in adjacent slots post them
    burst = 1'b1;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      request(-1.9 + 0.12 * real'(i), random_magnitude(), random_magnitude(), 0.0, 0.0);
    end
    burst = 1'b0;
    sched_cfo_valid <= 1'b0;

    repeat (NUM_SLOTS * NUM_SLOTS + CFO_LATENCY + 4) @(posedge clk);
    if (pending.size() != 0) report($sformatf("%0d estimates missing", pending.size()));
    if (checked == 0) report("no estimate checked");
    $display("cfo: %0d estimates, worst error %0d LSB of 2^-13 subcarrier", checked, worst);
    if (errors != 0) begin
      $display("FAIL: fmg_cfo %s", failure);
      $fatal(1);
    end
    $display("PASS: fmg_cfo");
    $finish;
  end

endmodule
