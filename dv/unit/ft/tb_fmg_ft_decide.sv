// Decision assembly testbench: fraction, metric level, times and the late flag
module tb_fmg_ft_decide;
  import fmg_pkg::*;
  import fmg_ft_pkg::*;

  localparam int unsigned VECTORS = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SEED = 42;

  string test_name = "ft_decide";

  logic clk;
  logic rst_n;
  logic [31:0] cycle_q;

  logic [NUM_SLOTS-1:0][EPOCH_W-1:0] epoch;
  logic start;
  ft_ctx_t ctx;
  logic found;
  logic low_metric;
  logic [MANT_W-1:0] numerator;
  logic [MANT_W-1:0] denominator;
  logic signed [POS_W:0] body_pos;
  logic signed [POS_W:0] window_pos;
  logic far_path;
  logic far_lost;
  logic at_edge;
  logic [FAR_MAG_W-1:0] mag_before;
  logic [FAR_MAG_W-1:0] mag_at;
  logic [FAR_MAG_W-1:0] mag_after;
  side_t side_start;
  side_t side_end;

  logic decision_valid;
  decision_t decision;
  logic header_valid;
  header_entry_t header;
  logic busy;
  logic count_frame;
  logic count_false;
  logic count_late;
  logic count_stale;
  logic [STREAM_W-1:0] count_stream;

  fmg_ft_decide u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_all_cycle      (cycle_q[CYCLE_W-1:0]),
      .sched_all_epoch      (epoch),
      .start                (start),
      .ctx                  (ctx),
      .found                (found),
      .low_metric           (low_metric),
      .peak_numerator       (numerator),
      .peak_denominator     (denominator),
      .body_pos             (body_pos),
      .window_pos           (window_pos),
      .far_path             (far_path),
      .far_lost             (far_lost),
      .at_edge              (at_edge),
      .mag_before           (mag_before),
      .mag_at               (mag_at),
      .mag_after            (mag_after),
      .side_start           (side_start),
      .side_end             (side_end),
      .ft_all_decision_valid(decision_valid),
      .ft_all_decision      (decision),
      .ft_out_header_valid  (header_valid),
      .ft_out_header        (header),
      .busy                 (busy),
      .count_frame          (count_frame),
      .count_false          (count_false),
      .count_late           (count_late),
      .count_stale          (count_stale),
      .count_stream         (count_stream)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 32'd1_040_000;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  int errors = 0;

  task automatic fail(string reason);
    $display("FAIL: %s %s", test_name, reason);
    $fatal(1);
  endtask

  task automatic check(bit condition, string reason);
    if (!condition) begin
      errors++;
      $display("ERROR: %s", reason);
      if (errors > 10) fail(reason);
    end
  endtask

  // Expected values, written from the rules of the specification
  function automatic int expected_frac(logic ref_used, logic edge_lag, longint minus,
                                       longint center, longint plus);
    longint curvature;
    longint difference;
    longint magnitude;
    if (!ref_used || edge_lag) return 0;
    curvature = minus - 2 * center + plus;
    if (curvature >= 0) return 0;
    difference = minus - plus;
    magnitude  = (difference < 0) ? -difference : difference;
    // |delta| = magnitude / (2 |curvature|), rounded half up on 128 |delta|
    if (magnitude >= -curvature) begin
      magnitude = 64;
    end else begin
      magnitude = (128 * magnitude - curvature) / (-2 * curvature);
    end
    if (difference > 0) return (magnitude > 64) ? -64 : -int'(magnitude);
    return (magnitude > 63) ? 63 : int'(magnitude);
  endfunction

  function automatic int expected_metric(int a, int b);
    if (a >= b) return 31;
    return (32 * a) / b;
  endfunction

  // Stimulus and checks
  int latency;
  int frame_count[NUM_SLOTS];
  int late_seen;
  int not_late_seen;
  int clamp_seen;
  int stale_seen;

  task automatic run_vector(int number, int target_gap);
    int stream;
    int cp;
    int start_cycle;
    bit stale;
    logic [INDEX_W-1:0] body;
    logic [TIME_W-1:0] start_time;
    logic [CYCLE_W-1:0] release_cycle;
    logic [CYCLE_W-1:0] gap;
    bit late;
    int frac;
    int waited;
    cp_sel_e cp_sel;

    stream = $urandom % NUM_SLOTS;
    cp_sel = cp_sel_e'($urandom % 4);
    cp = int'(cp_length(cp_sel));
    stale = ($urandom % 16) == 0;
    ctx = '0;
    ctx.job.stream = STREAM_W'(stream);
    ctx.job.epoch = stale ? epoch[stream] + 1'b1 : epoch[stream];
    ctx.job.cfo = CFO_W'($urandom);
    ctx.job.cfg.cp_sel = cp_sel;
    ctx.job.cfg.backoff = BACKOFF_W'($urandom);
    ctx.job.cfg.symbols = SYMBOLS_W'($urandom);
    ctx.cp = 7'(cp);
    ctx.base = $urandom;
    ctx.ref_used = ($urandom % 8) != 0;
    ctx.latest_time = {$urandom, $urandom};
    if (number % 5 == 0) ctx.latest_time[31:0] = $urandom % 4096;
    found = ($urandom % 10) != 0;
    low_metric = $urandom % 2;
    denominator = MANT_W'($urandom % ((1 << MANT_W) - 1) + 1);
    numerator = (number % 3 == 0) ? MANT_W'($urandom) : MANT_W'($urandom % denominator);
    body_pos = (POS_W + 1)'(300 + $urandom % 400);
    far_path = ($urandom % 3) == 0;
    far_lost = far_path && ($urandom % 2) == 0;
    window_pos = (far_path && !far_lost) ? body_pos + (POS_W + 1)'(33 + $urandom % 192) : body_pos;
    at_edge = ($urandom % 6) == 0;
    // Far magnitudes are up to 36 bits, near ones 31
    mag_at = (number % 3 == 0) ? FAR_MAG_W'({$urandom, $urandom}) : FAR_MAG_W'($urandom % (1 << MAG_W));
    mag_before = FAR_MAG_W'(longint'({$urandom, $urandom}) %
                            (number % 4 == 0 ? (longint'(1) << FAR_MAG_W) - 1 : longint'(mag_at) + 1));
    mag_after = FAR_MAG_W'(longint'({$urandom, $urandom}) %
                           (number % 4 == 1 ? (longint'(1) << FAR_MAG_W) - 1 : longint'(mag_at) + 1));
    side_start.time_lo = TIME_LO_W'($urandom);
    side_start.arrival = CYCLE_W'($urandom);
    side_end.time_lo = TIME_LO_W'($urandom);
    side_end.arrival = CYCLE_W'($urandom);
    if (target_gap >= 0) begin
      side_end.arrival = cycle_q[CYCLE_W-1:0] + CYCLE_W'(latency + target_gap) -
          CYCLE_W'(DECISION_LATENCY);
    end

    start = 1'b1;
    start_cycle = int'(cycle_q);
    @(posedge clk);
    start  = 1'b0;
    waited = 0;
    while (!decision_valid && !count_stale) begin
      @(posedge clk);
      if (++waited > 100) fail("no decision");
    end
    if (latency < 0) latency = int'(cycle_q) - start_cycle;
    check(int'(cycle_q) - start_cycle == latency, $sformatf(
          "vector %0d latency %0d, earlier %0d", number, int'(cycle_q) - start_cycle, latency));

    if (stale) begin
      stale_seen++;
      check(!decision_valid && !header_valid && count_stale && count_stream == STREAM_W'(stream),
            $sformatf("vector %0d stale job not dropped", number));
    end else begin
      body = ctx.base + INDEX_W'(body_pos);
      start_time = ctx.latest_time -
          TIME_W'(TIME_LO_W'(ctx.latest_time[TIME_LO_W-1:0] - side_start.time_lo));
      release_cycle = side_end.arrival + CYCLE_W'(DECISION_LATENCY);
      gap = release_cycle - cycle_q[CYCLE_W-1:0];
      late = gap[CYCLE_W-1] || gap < CYCLE_W'(8);
      frac = expected_frac(ctx.ref_used, at_edge, longint'(mag_before), longint'(mag_at),
                           longint'(mag_after));
      if (frac == 63 || frac == -64) clamp_seen++;
      check(decision_valid && !count_stale, $sformatf("vector %0d no decision", number));
      check(
          decision.stream == STREAM_W'(stream) && decision.epoch == ctx.job.epoch &&
            decision.found == found && decision.cfo == ctx.job.cfo &&
            decision.cp_sel == cp_sel && decision.symbols == ctx.job.cfg.symbols &&
            decision.frame_count == FRAME_COUNT_W'(frame_count[stream]),
          $sformatf("vector %0d decision header fields", number));
      check(count_frame == found && count_false == !found && count_late == (found && late),
            $sformatf("vector %0d counters", number));
      if (found) begin
        if (late) late_seen++;
        else not_late_seen++;
        check(decision.start_index == body - INDEX_W'(256 + 2 * cp), $sformatf(
              "vector %0d start_index", number));
        check(
            decision.window_index == ctx.base + INDEX_W'(window_pos) -
                  INDEX_W'(ctx.job.cfg.backoff),
            $sformatf("vector %0d window_index", number));
        check(decision.start_time == start_time, $sformatf(
              "vector %0d start_time %h expected %h", number, decision.start_time, start_time));
        check(int'($signed(decision.frac)) == frac, $sformatf(
              "vector %0d frac %0d expected %0d (%0d %0d %0d)",
              number,
              int'($signed(
                  decision.frac
              )),
              frac,
              mag_before,
              mag_at,
              mag_after
              ));
        check(int'(decision.quality.metric) == expected_metric(int'(numerator), int'(denominator)),
              $sformatf(
              "vector %0d metric %0d for %0d / %0d",
              number,
              decision.quality.metric,
              numerator,
              denominator
              ));
        check(
            decision.quality.low_metric == low_metric && decision.quality.late == late &&
              decision.quality.far_path == far_path,
            $sformatf("vector %0d quality bits", number));
        check(
            header_valid && header.stream == decision.stream &&
              header.release_cycle == release_cycle && header.late == late,
            $sformatf("vector %0d header entry", number));
        check(
            header.header.start_time == decision.start_time &&
              header.header.frac == decision.frac && header.header.cfo == decision.cfo &&
              header.header.quality == decision.quality &&
              header.header.frame_count == decision.frame_count &&
              header.header.epoch == decision.epoch && header.header.reserved == '0 &&
              header.header.far_lost == far_lost,
            $sformatf("vector %0d header fields", number));
        frame_count[stream]++;
      end else begin
        check(!header_valid, $sformatf("vector %0d header for a false detection", number));
      end
    end
    @(posedge clk);
    if (busy) fail("busy after the decision");
  endtask

  initial begin
    void'($urandom(SEED));
    latency = -1;
    late_seen = 0;
    not_late_seen = 0;
    clamp_seen = 0;
    stale_seen = 0;
    for (int stream = 0; stream < NUM_SLOTS; stream++) begin
      epoch[stream] = EPOCH_W'($urandom);
      frame_count[stream] = 0;
    end
    start = 1'b0;
    ctx = '0;
    found = 1'b0;
    low_metric = 1'b0;
    numerator = '0;
    denominator = '0;
    body_pos = '0;
    window_pos = '0;
    far_path = 1'b0;
    far_lost = 1'b0;
    at_edge = 1'b0;
    mag_before = '0;
    mag_at = '0;
    mag_after = '0;
    side_start = '0;
    side_end = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Random vectors, then release cycles placed around the late boundary
    for (int number = 0; number < VECTORS; number++) begin
      run_vector(number, -1);
      if (int'(cycle_q) > 1_040_000 + int'(WATCHDOG_CYCLES)) fail("watchdog");
    end
    for (int number = 0; number < 200; number++) begin
      run_vector(VECTORS + number, 5 + number % 6);
    end

    $display("latency %0d cycles, late %0d, in time %0d, clamped %0d, stale %0d", latency,
             late_seen, not_late_seen, clamp_seen, stale_seen);
    check(late_seen > 50 && not_late_seen > 50 && clamp_seen > 20 && stale_seen > 20,
          "corner cases not reached");
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("PASS: %s", test_name);
    $finish;
  end

endmodule
