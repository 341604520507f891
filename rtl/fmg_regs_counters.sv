// Per-stream event counters of the register file
//
// Events add into small pending counts in flops, and a round of 32 cycles
// drains one stream a cycle into its RAM word of 13 counters. The word is read
// in the stream's slot and written back in the next cycle with the pending
// counts added. A counter read or clear from APB waits for the drain of its
// stream, which hands it the drained value or writes zero in its place.
module fmg_regs_counters
  import fmg_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS     = 32,
    // The formal harness runs a shorter round, everything else uses NUM_SLOTS
    parameter  int unsigned ROUND_LENGTH    = NUM_SLOTS,
    localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS)
) (
    input logic clk,
    input logic rst_n,

    // Entries that COUNTER_SOURCES leaves out are never reported
    /* verilator lint_off UNUSEDSIGNAL */
    input count_bus_t count_bus[NUM_COUNT_SOURCES],
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                       access_valid,
    input  logic [       STREAM_W-1:0] access_stream,
    input  logic [COUNTER_INDEX_W-1:0] access_counter,
    input  logic                       access_clear,
    output logic                       access_done,
    output logic [      COUNTER_W-1:0] access_value,

    output logic [NUM_COUNTERS-1:0] counter_event_q1
);

  localparam int unsigned ROUND_W = $clog2(ROUND_LENGTH);
  localparam int unsigned ADDRESS_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned INCREMENT_W = $clog2(NUM_COUNT_SOURCES + 1);

  // A pending count takes at most one round of events from all its sources
  function automatic int unsigned pending_width(int unsigned counter);
    int unsigned sources = 0;
    for (int unsigned b = 0; b < NUM_COUNT_SOURCES; b++) begin
      sources += 32'(COUNTER_SOURCES[counter][b]);
    end
    return $clog2(ROUND_LENGTH * sources + 1);
  endfunction

  function automatic int unsigned widest_pending();
    int unsigned widest = 1;
    for (int unsigned c = 0; c < NUM_COUNTERS; c++) begin
      if (pending_width(c) > widest) begin
        widest = pending_width(c);
      end
    end
    return widest;
  endfunction

  localparam int unsigned PENDING_W = widest_pending();

  typedef logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] word_t;
  typedef logic [NUM_COUNTERS-1:0][PENDING_W-1:0] pending_t;

  typedef struct packed {
    logic                       hit;
    logic                       clear;
    logic [COUNTER_INDEX_W-1:0] counter;
  } drain_access_t;

  if (ROUND_LENGTH < 2 || ROUND_LENGTH < NUM_STREAMS || ROUND_LENGTH > NUM_SLOTS)
  begin : g_round_check
    $error("fmg_regs_counters needs a round of 2 to NUM_SLOTS cycles, at least NUM_STREAMS");
  end

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_source_check
    if (COUNTER_SOURCES[c] == '0) begin : g_no_source
      $error("fmg_regs_counters: a counter has no source");
    end
  end

  // Drain round
  logic [  ROUND_W-1:0] round_q;
  logic                 drain_slot;
  logic [ADDRESS_W-1:0] drain_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= '0;
    end else if (round_q == ROUND_W'(ROUND_LENGTH - 1)) begin
      round_q <= '0;
    end else begin
      round_q <= round_q + 1'b1;
    end
  end

  assign drain_slot = 32'(round_q) < NUM_STREAMS;
  assign drain_address = ADDRESS_W'(round_q);

  // Interrupt flags
  logic [NUM_COUNTERS-1:0] counter_event;

  always_comb begin
    counter_event = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      for (int b = 0; b < NUM_COUNT_SOURCES; b++) begin
        if (COUNTER_SOURCES[c][b] && count_bus[b][c].valid) begin
          counter_event[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_event_q1 <= '0;
    end else begin
      counter_event_q1 <= counter_event;
    end
  end

  // Pending counts
  pending_t                    drain_pending;
  logic     [NUM_COUNTERS-1:0] pending_carry;

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    localparam int unsigned WIDTH = pending_width(c);

    logic [      WIDTH-1:0] pending_q[NUM_STREAMS];
    logic [      WIDTH-1:0] pending_d[NUM_STREAMS];
    logic [NUM_STREAMS-1:0] carry;

    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
      logic [INCREMENT_W-1:0] increment;
      logic                   drained;

      always_comb begin
        increment = '0;
        for (int b = 0; b < NUM_COUNT_SOURCES; b++) begin
          if (COUNTER_SOURCES[c][b] && count_bus[b][c].valid
              && count_bus[b][c].stream == STREAM_W'(s)) begin
            increment = increment + 1'b1;
          end
        end
      end

      assign {carry[s], pending_d[s]} = (WIDTH + 1)'(pending_q[s]) + (WIDTH + 1)'(increment);

      // The drain takes this cycle's count, so the next one starts from zero
      assign drained = round_q == ROUND_W'(s);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q[s] <= '0;
        end else if (drained || increment != '0) begin
          pending_q[s] <= drained ? '0 : pending_d[s];
        end
      end
    end

    always_comb begin
      drain_pending[c] = '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (drain_address == ADDRESS_W'(s)) begin
          drain_pending[c] = PENDING_W'(pending_d[s]);
        end
      end
    end

    assign pending_carry[c] = |carry;
  end

  // Watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic pending_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pending_overflow = |pending_carry;

  // Drain stage
  logic                            drain_valid_q1;
  logic          [  ADDRESS_W-1:0] drain_address_q1;
  logic                            drain_cleared_q1;
  pending_t                        drain_pending_q1;
  drain_access_t                   drain_access;
  drain_access_t                   drain_access_q1;
  logic          [NUM_STREAMS-1:0] cleared_q;

  assign drain_access = '{
          hit: access_valid && drain_slot && 32'(access_stream) == 32'(round_q),
          clear: access_clear,
          counter: access_counter
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_q1  <= 1'b0;
      drain_access_q1 <= '0;
    end else begin
      drain_valid_q1  <= drain_slot;
      drain_access_q1 <= drain_access;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_slot) begin
      drain_address_q1 <= drain_address;
      drain_cleared_q1 <= cleared_q[drain_address];
      drain_pending_q1 <= drain_pending;
    end
  end

  // RAM contents survive a reset, so every word reads as zero until it is
  // written again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= '1;
    end else if (drain_valid_q1) begin
      cleared_q[drain_address_q1] <= 1'b0;
    end
  end

  // Counter RAM
  word_t read_word;
  word_t drained_word;
  word_t write_word;

  fmg_ram_1r1w #(
      .WIDTH($bits(word_t)),
      .DEPTH(NUM_STREAMS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (drain_slot),
      .read_address (drain_address),
      .read_data    (read_word),
      .write_enable (drain_valid_q1),
      .write_address(drain_address_q1),
      .write_data   (write_word)
  );

  // Add and write back
  always_comb begin
    access_value = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      drained_word[c] = (drain_cleared_q1 ? '0 : read_word[c]) + COUNTER_W'(drain_pending_q1[c]);
      write_word[c]   = drained_word[c];
      if (drain_access_q1.counter == COUNTER_INDEX_W'(c)) begin
        access_value = drained_word[c];
        if (drain_access_q1.hit && drain_access_q1.clear) begin
          write_word[c] = '0;
        end
      end
    end
  end

  assign access_done = drain_access_q1.hit;

endmodule
