// Formal harness for fmg_regs_counters
//
// Every counter is compared with our own model of it. The model counts
// every event reported for it, and a read or clear is served by the first
// drain of its stream after the request, in the cycle where our own round
// names the stream. A read returns every event up to and including that
// cycle, and a clear discards exactly those. The invariants at the end tie
// the model to the RAM word, the pending count and the drain in flight, so
// that induction closes.
module fmg_regs_counters_formal
  import fmg_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS     = 2,
    parameter  int unsigned ROUND_LENGTH    = 4,
    localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS)
) (
    input logic clk,
    input logic reset_request,

    input count_bus_t count_bus[NUM_COUNT_SOURCES],

    input logic                       access_valid,
    input logic [       STREAM_W-1:0] access_stream,
    input logic [COUNTER_INDEX_W-1:0] access_counter,
    input logic                       access_clear
);

  localparam int unsigned ROUND_W = $clog2(ROUND_LENGTH);
  localparam int unsigned EVENTS_W = $clog2(NUM_COUNT_SOURCES + 1);

  typedef logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] word_t;

  // Reset in the first cycle, and again whenever reset_request asks
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // Only the sources of a counter report it
  logic [NUM_COUNTERS-1:0] unreported_event;

  always_comb begin
    unreported_event = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      for (int b = 0; b < NUM_COUNT_SOURCES; b++) begin
        if (!COUNTER_SOURCES[c][b] && count_bus[b][c].valid) begin
          unreported_event[c] = 1'b1;
        end
      end
    end
  end

  m_events_from_sources :
  assume property (@(posedge clk) unreported_event == '0);

  // Design under test
  logic                    access_done;
  logic [   COUNTER_W-1:0] access_value;
  logic [NUM_COUNTERS-1:0] counter_event_q1;

  fmg_regs_counters #(
      .NUM_STREAMS (NUM_STREAMS),
      .ROUND_LENGTH(ROUND_LENGTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .count_bus       (count_bus),
      .access_valid    (access_valid),
      .access_stream   (access_stream),
      .access_counter  (access_counter),
      .access_clear    (access_clear),
      .access_done     (access_done),
      .access_value    (access_value),
      .counter_event_q1(counter_event_q1)
  );

  // Requests as the APB side makes them: an existing counter, none in reset,
  // held unchanged until done and dropped for at least the cycle after it
  logic                       waiting_q;
  logic                       done_q;
  logic [       STREAM_W-1:0] access_stream_q;
  logic [COUNTER_INDEX_W-1:0] access_counter_q;
  logic                       access_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      waiting_q <= access_valid && !access_done;
      done_q    <= access_done;
    end
  end

  always_ff @(posedge clk) begin
    access_stream_q  <= access_stream;
    access_counter_q <= access_counter;
    access_clear_q   <= access_clear;
  end

  m_access_exists :
  assume property (@(posedge clk) !access_valid ||
      (32'(access_stream) < NUM_STREAMS && 32'(access_counter) < NUM_COUNTERS));

  m_access_out_of_reset :
  assume property (@(posedge clk) rst_n || !access_valid);

  m_access_held :
  assume property (@(posedge clk) !rst_n || !waiting_q || (access_valid &&
      access_stream == access_stream_q && access_counter == access_counter_q &&
      access_clear == access_clear_q));

  m_access_dropped :
  assume property (@(posedge clk) !done_q || !access_valid);

  // Our own round
  logic [ROUND_W-1:0] round_q;
  logic [ROUND_W-1:0] previous_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= '0;
    end else begin
      round_q <= ROUND_W'((32'(round_q) + 1) % ROUND_LENGTH);
    end
  end

  assign previous_round = ROUND_W'((32'(round_q) + ROUND_LENGTH - 1) % ROUND_LENGTH);

  // Any event per counter a cycle late
  logic [NUM_COUNTERS-1:0] any_event;
  logic [NUM_COUNTERS-1:0] any_event_q;

  always_comb begin
    any_event = '0;
    for (int b = 0; b < NUM_COUNT_SOURCES; b++) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        any_event[c] = any_event[c] | count_bus[b][c].valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_event_q <= '0;
    end else begin
      any_event_q <= any_event;
    end
  end

  // Serving drain. A request is served in the first cycle, while it waits,
  // in which our round names its stream.
  logic                       drain_hit;
  logic                       hit_q;
  logic                       hit_clear_q;
  logic [COUNTER_INDEX_W-1:0] hit_counter_q;
  logic [      COUNTER_W-1:0] expected_q;
  logic [      COUNTER_W-1:0] counted            [NUM_STREAMS][NUM_COUNTERS];
  logic [      COUNTER_W-1:0] model_q            [NUM_STREAMS][NUM_COUNTERS];
  logic [    NUM_STREAMS-1:0] clear_meets_events;

  assign drain_hit = access_valid && 32'(access_stream) == 32'(round_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q         <= 1'b0;
      hit_clear_q   <= 1'b0;
      hit_counter_q <= '0;
      expected_q    <= '0;
    end else begin
      hit_q         <= drain_hit;
      hit_clear_q   <= access_clear;
      hit_counter_q <= access_counter;
      expected_q    <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          if (32'(access_stream) == s && 32'(access_counter) == c) begin
            expected_q <= counted[s][c];
          end
        end
      end
    end
  end

  // Counter model
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_model_stream
    logic [NUM_COUNTERS-1:0] meets;

    for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_model_counter
      logic [EVENTS_W-1:0] events;
      logic                cleared;

      always_comb begin
        events = '0;
        for (int b = 0; b < NUM_COUNT_SOURCES; b++) begin
          if (count_bus[b][c].valid && count_bus[b][c].stream == STREAM_W'(s)) begin
            events = events + 1'b1;
          end
        end
      end

      assign counted[s][c] = model_q[s][c] + COUNTER_W'(events);
      assign cleared = drain_hit && access_clear && 32'(access_stream) == s &&
          32'(access_counter) == c;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          model_q[s][c] <= '0;
        end else begin
          model_q[s][c] <= cleared ? '0 : counted[s][c];
        end
      end

      assign meets[c] = cleared && events != '0 && model_q[s][c] != '0;
    end

    assign clear_meets_events[s] = |meets;
  end

  // What the ports show
  a_done_after_drain :
  assert property (@(posedge clk) !rst_n || access_done == hit_q);

  a_read_value :
  assert property (@(posedge clk) !rst_n || !hit_q || hit_clear_q || access_value == expected_q);

  a_event_flags :
  assert property (@(posedge clk) !rst_n || counter_event_q1 == any_event_q);

  // Invariants on the state inside, for the induction. Yosys cannot read
  // the RAM array from here, so we keep a copy of every word from the RAM's
  // write port and check each read against it once the word was written.
  word_t                   in_flight_word;
  word_t                   shadow_q       [NUM_STREAMS];
  logic  [NUM_STREAMS-1:0] written_q = '0;

  word_t                   shadow_read;

  assign in_flight_word = u_dut.write_word;

  always_comb begin
    shadow_read = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (32'(u_dut.drain_address_q1) == s) begin
        shadow_read = shadow_q[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.drain_valid_q1) begin
      shadow_q[u_dut.drain_address_q1]  <= u_dut.write_word;
      written_q[u_dut.drain_address_q1] <= 1'b1;
    end
  end

  a_round :
  assert property (@(posedge clk) !rst_n || u_dut.round_q == round_q);

  a_in_flight_slot :
  assert property (@(posedge clk) !rst_n || !u_dut.drain_valid_q1 ||
      32'(u_dut.drain_address_q1) == 32'(previous_round));

  a_in_flight_read :
  assert property (@(posedge clk) !rst_n || !u_dut.drain_valid_q1 ||
      (u_dut.drain_cleared_q1 == u_dut.cleared_q[u_dut.drain_address_q1] &&
      (u_dut.drain_cleared_q1 || u_dut.read_word == shadow_read)));

  a_in_flight_access :
  assert property (@(posedge clk) !rst_n || (u_dut.drain_access_q1.hit == hit_q &&
      (!hit_q || (u_dut.drain_access_q1.clear == hit_clear_q &&
      u_dut.drain_access_q1.counter == hit_counter_q))));

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_invariant_stream
    localparam int unsigned S = s;

    logic in_flight;
    word_t stored_word;
    logic [ROUND_W-1:0] since_drain;

    assign in_flight   = u_dut.drain_valid_q1 && 32'(u_dut.drain_address_q1) == S;
    assign stored_word = u_dut.cleared_q[s] ? '0 : shadow_q[s];
    assign since_drain = ROUND_W'((32'(round_q) + 2 * ROUND_LENGTH - S - 1) % ROUND_LENGTH);

    a_cleared_until_written :
    assert property (@(posedge clk) !rst_n || u_dut.cleared_q[s] || written_q[s]);

    for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_invariant_counter
      localparam int unsigned SOURCES = $countones(COUNTER_SOURCES[c]);

      logic [COUNTER_W-1:0] held;
      logic [COUNTER_W-1:0] pending;

      assign pending = COUNTER_W'(u_dut.g_counter[c].pending_q[s]);
      assign held = in_flight ? in_flight_word[c] : stored_word[c];

      a_total :
      assert property (@(posedge clk) !rst_n || model_q[s][c] == held + pending);

      a_pending_bound :
      assert property (@(posedge clk) !rst_n || pending <= COUNTER_W'(SOURCES * since_drain));
    end
  end

  // Reachable cases
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (started_q && reset_request) begin
      reset_seen_q <= 1'b1;
    end
  end

  c_clear_with_events :
  cover property (@(posedge clk) rst_n && clear_meets_events != '0);

  c_read_after_reset :
  cover property (@(posedge clk) rst_n && hit_q && !hit_clear_q && expected_q > COUNTER_W'(4) &&
      reset_seen_q);

  c_read_many :
  cover property (@(posedge clk) rst_n && hit_q && !hit_clear_q &&
      expected_q >= COUNTER_W'(ROUND_LENGTH * 4));

endmodule
