// Unit testbench of fmg_ingress
`timescale 1ns / 1ps

module tb_fmg_ingress
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned SAMPLE_W = 12,
    parameter int unsigned SEED = 1
);

  import "DPI-C" function void exit(input int status);

  string test_name = $sformatf("ingress_n%0d_w%0d", NUM_STREAMS, SAMPLE_W);

  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       s_axis_tvalid;
  logic       [         31:0] s_axis_tdata;
  logic       [ STREAM_W-1:0] s_axis_tid;
  logic       [   TIME_W-1:0] s_axis_tuser;
  logic       [  CYCLE_W-1:0] sched_all_cycle;
  logic       [NUM_SLOTS-1:0] regs_all_enable;
  logic                       sched_ingress_pop;
  logic       [ STREAM_W-1:0] sched_ingress_stream;
  logic                       ingress_sched_valid;
  in_sample_t                 ingress_sched_sample;
  logic       [NUM_SLOTS-1:0] ingress_regs_empty;
  logic                       ingress_regs_bad_tid;
  count_bus_t                 ingress_regs_count;

  fmg_ingress #(
      .NUM_STREAMS(NUM_STREAMS),
      .SAMPLE_W   (SAMPLE_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tid          (s_axis_tid),
      .s_axis_tuser        (s_axis_tuser),
      .sched_all_cycle     (sched_all_cycle),
      .regs_all_enable     (regs_all_enable),
      .sched_ingress_pop   (sched_ingress_pop),
      .sched_ingress_stream(sched_ingress_stream),
      .ingress_sched_valid (ingress_sched_valid),
      .ingress_sched_sample(ingress_sched_sample),
      .ingress_regs_empty  (ingress_regs_empty),
      .ingress_regs_bad_tid(ingress_regs_bad_tid),
      .ingress_regs_count  (ingress_regs_count)
  );

  always #5 clk = !clk;

  typedef struct {
    logic        valid;
    int unsigned stream;
    logic [31:0] data;
    logic [63:0] time_stamp;
    logic [19:0] arrival;
    logic        enabled;
    logic        in_reset;
  } beat_t;

  typedef enum int {
    OUT_NONE,
    OUT_ACCEPTED,
    OUT_OVERFLOW,
    OUT_DISABLED,
    OUT_BAD_TID
  } outcome_e;

  // Model state
  in_sample_t         fifo_model               [           NUM_SLOTS] [$];
  beat_t              beat_prev;
  logic               expect_valid;
  in_sample_t         expect_sample;
  outcome_e           expect_outcome;
  int unsigned        expect_stream;
  int unsigned        cycle;
  int unsigned        checks;
  longint             beats_sent;
  longint             model_count              [OUT_NONE:OUT_BAD_TID];
  longint             dut_count                [OUT_NONE:OUT_BAD_TID];
  longint             popped;
  logic        [63:0] time_now;
  logic               saw_write_and_pop;
  logic               saw_empty_pop;
  int                 toggle_stream = -1;
  logic               assert_reset_now = 1'b0;
  logic               release_reset_now = 1'b0;
  longint             beats_lost;
  longint             samples_lost;
  int unsigned        resets;

  function automatic void fail(string reason);
    $display("FAIL: %s %s", test_name, reason);
    exit(1);
  endfunction

  function automatic void check(logic ok, string what);
    checks++;
    if (ok !== 1'b1) begin
      fail($sformatf("cycle %0d: %s", cycle, what));
    end
  endfunction

  // Round half up to SAMPLE_W bits, saturate, and left-align again
  function automatic logic [15:0] round_model(logic [15:0] raw);
    int drop;
    int value;
    int kept;
    int top;
    drop  = 16 - SAMPLE_W;
    value = $signed(raw);
    if (drop == 0) begin
      return raw;
    end
    kept = (value + (1 << (drop - 1))) >>> drop;
    top  = (1 << (SAMPLE_W - 1)) - 1;
    if (kept > top) begin
      kept = top;
    end
    return 16'(kept * (1 << drop));
  endfunction

  function automatic in_sample_t sample_of(beat_t beat);
    in_sample_t sample;
    sample.sample.re  = round_model(beat.data[15:0]);
    sample.sample.im  = round_model(beat.data[31:16]);
    sample.time_stamp = beat.time_stamp;
    sample.arrival    = beat.arrival;
    return sample;
  endfunction

  // One cycle: check what the last edge produced, step the model, drive the next edge
  task automatic step(input beat_t beat, input logic pop, input int unsigned pop_stream);
    outcome_e outcome;
    logic     pop_hits;

    @(negedge clk);
    cycle++;

    check(ingress_sched_valid == expect_valid, "pop valid");
    if (expect_valid) begin
      popped++;
      check(ingress_sched_sample == expect_sample, $sformatf(
            "pop data %h, expected %h", ingress_sched_sample, expect_sample));
    end
    check(ingress_regs_count[CNT_ACCEPTED].valid == (expect_outcome == OUT_ACCEPTED),
          "accepted event");
    check(ingress_regs_count[CNT_OVERFLOW].valid == (expect_outcome == OUT_OVERFLOW),
          "overflow event");
    check(ingress_regs_count[CNT_DISABLED].valid == (expect_outcome == OUT_DISABLED),
          "disabled event");
    check(ingress_regs_bad_tid == (expect_outcome == OUT_BAD_TID), "bad TID flag");
    if (expect_outcome inside {OUT_ACCEPTED, OUT_OVERFLOW, OUT_DISABLED}) begin
      check(ingress_regs_count[expect_outcome-OUT_ACCEPTED].stream == STREAM_W'(expect_stream),
            "event stream");
    end
    for (int e = 0; e < NUM_COUNTERS; e++) begin
      if (!(e inside {CNT_ACCEPTED, CNT_OVERFLOW, CNT_DISABLED})) begin
        check(ingress_regs_count[e] == '0, "unused counter entry");
      end
    end
    if (ingress_regs_count[CNT_ACCEPTED].valid) dut_count[OUT_ACCEPTED]++;
    if (ingress_regs_count[CNT_OVERFLOW].valid) dut_count[OUT_OVERFLOW]++;
    if (ingress_regs_count[CNT_DISABLED].valid) dut_count[OUT_DISABLED]++;
    if (ingress_regs_bad_tid) dut_count[OUT_BAD_TID]++;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      check(ingress_regs_empty[s] == (s >= NUM_STREAMS || fifo_model[s].size() == 0), $sformatf(
            "empty flag of stream %0d", s));
    end

    // The beat registered at the last edge meets the levels as they stand now
    outcome = OUT_NONE;
    if (beat_prev.valid && !beat_prev.in_reset) begin
      if (beat_prev.stream >= NUM_STREAMS) begin
        outcome = OUT_BAD_TID;
      end else if (!beat_prev.enabled) begin
        outcome = OUT_DISABLED;
      end else if (fifo_model[beat_prev.stream].size() == INPUT_FIFO_DEPTH) begin
        outcome = OUT_OVERFLOW;
      end else begin
        outcome = OUT_ACCEPTED;
      end
      model_count[outcome]++;
    end
    expect_outcome = outcome;
    expect_stream = beat_prev.stream;

    pop_hits = pop && pop_stream < NUM_STREAMS && fifo_model[pop_stream].size() > 0;
    expect_valid = pop_hits;
    if (pop && pop_stream < NUM_STREAMS && fifo_model[pop_stream].size() == 0) begin
      saw_empty_pop = 1'b1;
    end
    if (pop_hits) begin
      expect_sample = fifo_model[pop_stream].pop_front();
    end
    if (outcome == OUT_ACCEPTED) begin
      if (pop_hits && pop_stream == beat_prev.stream) begin
        saw_write_and_pop = 1'b1;
      end
      fifo_model[beat_prev.stream].push_back(sample_of(beat_prev));
    end

    // A reset asserted here loses the beat being written and the pop in flight
    if (assert_reset_now) begin
      assert_reset_now = 1'b0;
      rst_n = 1'b0;
      resets++;
      if (outcome != OUT_NONE) begin
        model_count[outcome]--;
        beats_lost++;
      end
      if (pop_hits) begin
        samples_lost++;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        samples_lost += fifo_model[s].size();
        fifo_model[s].delete();
      end
      if (outcome == OUT_ACCEPTED) begin
        samples_lost--;
      end
      expect_valid   = 1'b0;
      expect_outcome = OUT_NONE;
    end
    if (release_reset_now) begin
      release_reset_now = 1'b0;
      rst_n = 1'b1;
    end

    sched_ingress_pop    = pop;
    sched_ingress_stream = STREAM_W'(pop_stream);
    s_axis_tvalid        = beat.valid;
    s_axis_tid           = STREAM_W'(beat.stream);
    s_axis_tdata         = beat.data;
    s_axis_tuser         = beat.time_stamp;
    sched_all_cycle      = beat.arrival;
    if (toggle_stream >= 0) begin
      regs_all_enable[toggle_stream] = !regs_all_enable[toggle_stream];
      toggle_stream = -1;
    end
    beat.enabled  = regs_all_enable[beat.stream];
    beat.in_reset = !rst_n;
    if (beat.valid && rst_n) begin
      beats_sent++;
    end
    beat_prev = beat;
  endtask

  function automatic beat_t make_beat(logic valid, int unsigned stream, logic [31:0] data);
    beat_t beat;
    time_now += 64'd1 + 64'($urandom_range(0, 3));
    beat.valid      = valid;
    beat.stream     = stream;
    beat.data       = data;
    beat.time_stamp = time_now;
    beat.arrival    = 20'(cycle + 1);
    beat.enabled    = 1'b0;
    beat.in_reset   = 1'b0;
    return beat;
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) step(make_beat(1'b0, 0, '0), 1'b0, 0);
  endtask

  // Directed cases
  task automatic run_directed();
    logic [15:0] corners[6];
    corners = '{16'h7fff, 16'h8000, 16'h0000, 16'hffff, 16'h7ff7, 16'h0008};

    regs_all_enable = '1;
    regs_all_enable[1] = 1'b0;
    idle(2);

    // Six beats into stream 0 without pops: two overflow
    for (int i = 0; i < 6; i++) begin
      step(make_beat(1'b1, 0, {corners[i], corners[5-i]}), 1'b0, 0);
    end
    idle(2);

    // Disabled stream and a TID past the last stream
    step(make_beat(1'b1, 1, 32'h1234_5678), 1'b0, 0);
    if (NUM_STREAMS < NUM_SLOTS) begin
      step(make_beat(1'b1, NUM_STREAMS, 32'h1111_2222), 1'b0, 0);
      step(make_beat(1'b1, NUM_SLOTS - 1, 32'h3333_4444), 1'b0, 0);
    end
    idle(2);

    // Pops while writing the same FIFO, then pops of an empty FIFO
    for (int i = 0; i < 8; i++) begin
      step(make_beat(1'b1, 0, $urandom()), 1'b1, 0);
    end
    for (int i = 0; i < 6; i++) begin
      step(make_beat(1'b0, 0, '0), 1'b1, 0);
    end

    // A write into an empty FIFO in the cycle it is popped
    step(make_beat(1'b1, NUM_STREAMS - 1, 32'hcafe_f00d), 1'b0, 0);
    step(make_beat(1'b0, 0, '0), 1'b1, NUM_STREAMS - 1);
    step(make_beat(1'b0, 0, '0), 1'b1, NUM_STREAMS - 1);
    idle(2);
  endtask

  // Random traffic with pops slower than beats on some streams
  task automatic run_random();
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      beat_t beat;
      int unsigned pop_stream;
      logic pop;
      if ($urandom_range(0, 499) == 0) begin
        toggle_stream = $urandom_range(0, NUM_SLOTS - 1);
      end
      beat = make_beat(
          $urandom_range(
              0, 99
          ) < 85,
          $urandom_range(
              0, 99
          ) < 5 ? $urandom_range(
              0, NUM_SLOTS - 1
          ) : $urandom_range(
              0, NUM_STREAMS - 1
          ),
          $urandom()
      );
      pop = $urandom_range(0, 99) < 80;
      pop_stream = $urandom_range(0, 99) < 5 ? $urandom_range(0, NUM_SLOTS - 1) :
          $urandom_range(0, NUM_STREAMS - 1);
      step(beat, pop, pop_stream);
    end
  endtask

  // Reset in mid-traffic, with beats and pops during it and a beat in the
  // first cycle after it
  task automatic reset_in_traffic();
    assert_reset_now = 1'b1;
    for (int i = 0; i < 4; i++) begin
      step(make_beat(1'b1, $urandom_range(0, NUM_STREAMS - 1), $urandom()), 1'b1, $urandom_range(
           0, NUM_STREAMS - 1));
    end
    release_reset_now = 1'b1;
    step(make_beat(1'b1, 0, 32'h0123_4567), 1'b0, 0);
    step(make_beat(1'b0, 0, '0), 1'b1, 0);
    step(make_beat(1'b0, 0, '0), 1'b0, 0);
  endtask

  task automatic drain();
    idle(2);
    for (int round = 0; round < INPUT_FIFO_DEPTH + 1; round++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        step(make_beat(1'b0, 0, '0), 1'b1, s);
      end
    end
    idle(2);
  endtask

  initial begin
    void'($urandom(SEED));
    cycle             = 0;
    beats_lost        = 0;
    samples_lost      = 0;
    resets            = 0;
    checks            = 0;
    beats_sent        = 0;
    popped            = 0;
    time_now          = 64'hffff_ffff_ffff_ff00;
    expect_valid      = 1'b0;
    expect_outcome    = OUT_NONE;
    expect_stream     = 0;
    saw_write_and_pop = 1'b0;
    saw_empty_pop     = 1'b0;
    beat_prev         = make_beat(1'b0, 0, '0);
    for (int o = OUT_NONE; o <= OUT_BAD_TID; o++) begin
      model_count[o] = 0;
      dut_count[o]   = 0;
    end
    s_axis_tvalid        = 1'b0;
    s_axis_tdata         = '0;
    s_axis_tid           = '0;
    s_axis_tuser         = '0;
    sched_all_cycle      = '0;
    regs_all_enable      = '0;
    sched_ingress_pop    = 1'b0;
    sched_ingress_stream = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_directed();
    run_random();
    reset_in_traffic();
    run_random();
    drain();

    for (int s = 0; s < NUM_STREAMS; s++) begin
      check(fifo_model[s].size() == 0, $sformatf("stream %0d not drained", s));
    end
    for (int o = OUT_ACCEPTED; o <= OUT_BAD_TID; o++) begin
      check(dut_count[o] == model_count[o], $sformatf(
            "outcome %0d counted %0d, expected %0d", o, dut_count[o], model_count[o]));
    end
    check(
        beats_sent == dut_count[OUT_ACCEPTED] + dut_count[OUT_OVERFLOW] +
          dut_count[OUT_DISABLED] + dut_count[OUT_BAD_TID] + beats_lost,
        "beats not all accounted for");
    check(popped + samples_lost == dut_count[OUT_ACCEPTED], "accepted samples not all popped once");
    check(resets == 1 && samples_lost > 0, "reset in traffic not reached");
    check(dut_count[OUT_OVERFLOW] > 0 && dut_count[OUT_DISABLED] > 0, "drop cases not reached");
    check(NUM_STREAMS == NUM_SLOTS || dut_count[OUT_BAD_TID] > 0, "bad TID not reached");
    check(saw_write_and_pop && saw_empty_pop, "pop corner cases not reached");

    $display("beats %0d accepted %0d overflow %0d disabled %0d bad TID %0d, %0d checks",
             beats_sent, dut_count[OUT_ACCEPTED], dut_count[OUT_OVERFLOW], dut_count[OUT_DISABLED],
             dut_count[OUT_BAD_TID], checks);
    $display("PASS: %s", test_name);
    exit(0);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog");
  end

endmodule
