// Per-stream event counters of the register file
//
// Every unit reports events on its own count bus, at most one event per
// counter a cycle. The buses are registered once and each counter then adds
// the number of its events of that cycle, so up to six a cycle. A clear from
// APB in the same cycle replaces the old value and keeps that cycle's events.
module fmg_regs_counters
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned NUM_SOURCES = 6,
    localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS),
    localparam int unsigned INCREMENT_W = $clog2(NUM_SOURCES + 1)
) (
    input logic clk,
    input logic rst_n,

    input count_bus_t count_bus[NUM_SOURCES],

    input logic                       clear_valid,
    input logic [       STREAM_W-1:0] clear_stream,
    input logic [COUNTER_INDEX_W-1:0] clear_counter,

    input  logic [       STREAM_W-1:0] read_stream,
    input  logic [COUNTER_INDEX_W-1:0] read_counter,
    output logic [      COUNTER_W-1:0] read_value,

    output logic [NUM_COUNTERS-1:0] counter_event_q1
);

  count_bus_t                 count_bus_q1[NUM_SOURCES];
  logic       [COUNTER_W-1:0] counter_q   [NUM_STREAMS] [NUM_COUNTERS];

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_SOURCES; b++) begin
        count_bus_q1[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NUM_SOURCES; b++) begin
        count_bus_q1[b] <= count_bus[b];
      end
    end
  end

  // Any event per counter, for the interrupt sources
  always_comb begin
    counter_event_q1 = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      for (int b = 0; b < NUM_SOURCES; b++) begin
        counter_event_q1[c] = counter_event_q1[c] | count_bus_q1[b][c].valid;
      end
    end
  end

  // Counter bank
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
      logic [INCREMENT_W-1:0] increment;
      logic                   clear;

      always_comb begin
        increment = '0;
        for (int b = 0; b < NUM_SOURCES; b++) begin
          if (count_bus_q1[b][c].valid && count_bus_q1[b][c].stream == STREAM_W'(s)) begin
            increment = increment + 1'b1;
          end
        end
      end

      assign clear = clear_valid && clear_stream == STREAM_W'(s)
          && clear_counter == COUNTER_INDEX_W'(c);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter_q[s][c] <= '0;
        end else if (clear || increment != '0) begin
          counter_q[s][c] <= (clear ? '0 : counter_q[s][c]) + COUNTER_W'(increment);
        end
      end
    end
  end

  // Read port
  always_comb begin
    read_value = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (read_stream == STREAM_W'(s) && read_counter == COUNTER_INDEX_W'(c)) begin
          read_value = counter_q[s][c];
        end
      end
    end
  end

endmodule
