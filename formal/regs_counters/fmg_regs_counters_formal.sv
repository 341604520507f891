// Formal harness for fmg_regs_counters
//
// One arbitrary counter is compared with our own model of it. The model
// adds the events that every source reported for it one cycle earlier, and a
// clear in a cycle makes the counter the increments of that cycle. Events of
// other streams and counters must not reach it.
module fmg_regs_counters_formal
  import fmg_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS     = 2,
    parameter  int unsigned NUM_SOURCES     = 6,
    localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS)
) (
    input logic clk,

    input count_bus_t count_bus[NUM_SOURCES],

    input logic                       clear_valid,
    input logic [       STREAM_W-1:0] clear_stream,
    input logic [COUNTER_INDEX_W-1:0] clear_counter,

    input logic [       STREAM_W-1:0] tracked_stream,
    input logic [COUNTER_INDEX_W-1:0] tracked_counter
);

  localparam int unsigned INCREMENT_W = $clog2(NUM_SOURCES + 1);

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Tracked counter, held after the first cycle
  logic [       STREAM_W-1:0] tracked_stream_q;
  logic [COUNTER_INDEX_W-1:0] tracked_counter_q;

  always_ff @(posedge clk) begin
    tracked_stream_q  <= tracked_stream;
    tracked_counter_q <= tracked_counter;
  end

  m_tracked_constant :
  assume property (@(posedge clk) !started_q ||
      (tracked_stream == tracked_stream_q && tracked_counter == tracked_counter_q));

  m_tracked_exists :
  assume property (@(posedge clk) 32'(tracked_stream) < NUM_STREAMS &&
      32'(tracked_counter) < NUM_COUNTERS);

  // Design under test, read port on the tracked counter
  logic [   COUNTER_W-1:0] read_value;
  logic [NUM_COUNTERS-1:0] counter_event_q1;

  fmg_regs_counters #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_SOURCES(NUM_SOURCES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .count_bus       (count_bus),
      .clear_valid     (clear_valid),
      .clear_stream    (clear_stream),
      .clear_counter   (clear_counter),
      .read_stream     (tracked_stream),
      .read_counter    (tracked_counter),
      .read_value      (read_value),
      .counter_event_q1(counter_event_q1)
  );

  // Events for the tracked counter, and any event per counter, a cycle late
  logic [ INCREMENT_W-1:0] events;
  logic [ INCREMENT_W-1:0] events_q;
  logic [NUM_COUNTERS-1:0] any_event;
  logic [NUM_COUNTERS-1:0] any_event_q;

  always_comb begin
    events    = '0;
    any_event = '0;
    for (int b = 0; b < NUM_SOURCES; b++) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        any_event[c] = any_event[c] | count_bus[b][c].valid;
      end
      if (count_bus[b][tracked_counter].valid && count_bus[b][tracked_counter].stream == tracked_stream) begin
        events = events + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q    <= '0;
      any_event_q <= '0;
    end else begin
      events_q    <= events;
      any_event_q <= any_event;
    end
  end

  // Counter model
  logic                 tracked_clear;
  logic [COUNTER_W-1:0] model_q;

  assign tracked_clear = clear_valid && clear_stream == tracked_stream &&
      clear_counter == tracked_counter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= '0;
    end else begin
      model_q <= (tracked_clear ? '0 : model_q) + COUNTER_W'(events_q);
    end
  end

  a_value :
  assert property (@(posedge clk) !rst_n || read_value == model_q);

  a_event_flags :
  assert property (@(posedge clk) !rst_n || counter_event_q1 == any_event_q);

  c_clear_with_events :
  cover property (@(posedge clk) rst_n && tracked_clear && events_q == INCREMENT_W'(3) &&
      model_q != '0);

endmodule
