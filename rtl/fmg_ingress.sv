// Sample ingress and per-stream input FIFOs
//
// Each AXI4-Stream beat is rounded to SAMPLE_W bits, registered, and in the
// next cycle either written to its stream's FIFO or dropped and counted as a
// bad TID, a disabled stream or an overflow. The FIFOs share one RAM with
// NUM_STREAMS x INPUT_FIFO_DEPTH words. The slot scheduler pops one stream a
// cycle and gets the head sample, or valid low for an empty FIFO, a cycle later.
module fmg_ingress
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned SAMPLE_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                s_axis_tvalid,
    input logic [        31:0] s_axis_tdata,
    input logic [STREAM_W-1:0] s_axis_tid,
    input logic [  TIME_W-1:0] s_axis_tuser,

    input logic [  CYCLE_W-1:0] sched_all_cycle,
    input logic [NUM_SLOTS-1:0] regs_all_enable,

    input  logic                      sched_ingress_pop,
    input  logic       [STREAM_W-1:0] sched_ingress_stream,
    output logic                      ingress_sched_valid,
    output in_sample_t                ingress_sched_sample,

    output logic       [NUM_SLOTS-1:0] ingress_regs_empty,
    output logic                       ingress_regs_bad_tid,
    output count_bus_t                 ingress_regs_count
);

  localparam int unsigned DROP_W = SAMPLE_W_MAX - SAMPLE_W;
  localparam int unsigned PTR_W = $clog2(INPUT_FIFO_DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  localparam int unsigned FIFO_WORDS = NUM_STREAMS * INPUT_FIFO_DEPTH;
  localparam int unsigned FIFO_ADDR_W = $clog2(FIFO_WORDS);
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(INPUT_FIFO_DEPTH);
  localparam logic [SAMPLE_W_MAX-1:0] KEPT_MASK = ~SAMPLE_W_MAX'((1 << DROP_W) - 1);
  localparam logic [SAMPLE_W_MAX-1:0] KEPT_MAX = {1'b0, {(SAMPLE_W_MAX - 1) {1'b1}}} & KEPT_MASK;
  localparam logic [SAMPLE_W_MAX:0] ROUND_HALF = (DROP_W == 0) ? '0 : (SAMPLE_W_MAX + 1)'(1 << DROP_W) >> 1;

  // Round half up, saturating at the largest positive value
  function automatic logic [SAMPLE_W_MAX-1:0] round_component(logic [SAMPLE_W_MAX-1:0] value);
    logic [SAMPLE_W_MAX:0] sum;
    sum = {value[SAMPLE_W_MAX-1], value} + ROUND_HALF;
    if (!sum[SAMPLE_W_MAX] && sum[SAMPLE_W_MAX-1]) begin
      return KEPT_MAX;
    end
    return sum[SAMPLE_W_MAX-1:0] & KEPT_MASK;
  endfunction

  // Input register
  logic                      beat_fifo_valid_q1;
  logic       [STREAM_W-1:0] beat_fifo_stream_q1;
  logic                      beat_fifo_enabled_q1;
  in_sample_t                beat_fifo_sample_q1;
  cplx16_t                   beat_rounded;

  assign beat_rounded.re = round_component(s_axis_tdata[15:0]);
  assign beat_rounded.im = round_component(s_axis_tdata[31:16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_fifo_valid_q1 <= 1'b0;
    end else begin
      beat_fifo_valid_q1 <= s_axis_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_tvalid) begin
      beat_fifo_stream_q1            <= s_axis_tid;
      beat_fifo_enabled_q1           <= regs_all_enable[s_axis_tid];
      beat_fifo_sample_q1.sample     <= beat_rounded;
      beat_fifo_sample_q1.time_stamp <= s_axis_tuser;
      beat_fifo_sample_q1.arrival    <= sched_all_cycle;
    end
  end

  // Beat classification
  //
  // The full check uses the level before this cycle's pop, so a pop of the
  // same FIFO in this cycle does not make room for the beat.
  logic               beat_bad_tid;
  logic               beat_open;
  logic               beat_disabled;
  logic               beat_overflow;
  logic               beat_accepted;
  logic [LEVEL_W-1:0] beat_level;
  logic [  PTR_W-1:0] beat_write_ptr;
  logic               pop_live;
  logic               pop_hit;
  logic [LEVEL_W-1:0] pop_level;
  logic [  PTR_W-1:0] pop_read_ptr;

  logic [LEVEL_W-1:0] level_q        [NUM_SLOTS];
  logic [  PTR_W-1:0] write_ptr_q    [NUM_SLOTS];
  logic [  PTR_W-1:0] read_ptr_q     [NUM_SLOTS];

  assign beat_level     = level_q[beat_fifo_stream_q1];
  assign beat_write_ptr = write_ptr_q[beat_fifo_stream_q1];
  assign beat_bad_tid   = beat_fifo_valid_q1 && (32'(beat_fifo_stream_q1) >= NUM_STREAMS);
  assign beat_open      = beat_fifo_valid_q1 && !beat_bad_tid && beat_fifo_enabled_q1;
  assign beat_disabled  = beat_fifo_valid_q1 && !beat_bad_tid && !beat_fifo_enabled_q1;
  assign beat_overflow  = beat_open && (beat_level == LEVEL_FULL);
  assign beat_accepted  = beat_open && (beat_level != LEVEL_FULL);

  assign pop_live       = sched_ingress_pop && (32'(sched_ingress_stream) < NUM_STREAMS);
  assign pop_level      = level_q[sched_ingress_stream];
  assign pop_read_ptr   = read_ptr_q[sched_ingress_stream];
  assign pop_hit        = pop_live && (pop_level != '0);

  // FIFO pointers and levels
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_fifo
    if (s < NUM_STREAMS) begin : g_live
      logic write_here;
      logic pop_here;

      assign write_here = beat_accepted && (beat_fifo_stream_q1 == STREAM_W'(s));
      assign pop_here   = pop_hit && (sched_ingress_stream == STREAM_W'(s));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          level_q[s]     <= '0;
          write_ptr_q[s] <= '0;
          read_ptr_q[s]  <= '0;
        end else begin
          if (write_here != pop_here) begin
            level_q[s] <= write_here ? level_q[s] + 1'b1 : level_q[s] - 1'b1;
          end
          if (write_here) begin
            write_ptr_q[s] <= write_ptr_q[s] + 1'b1;
          end
          if (pop_here) begin
            read_ptr_q[s] <= read_ptr_q[s] + 1'b1;
          end
        end
      end

      assign ingress_regs_empty[s] = (level_q[s] == '0);
    end else begin : g_absent
      assign level_q[s]            = '0;
      assign write_ptr_q[s]        = '0;
      assign read_ptr_q[s]         = '0;
      assign ingress_regs_empty[s] = 1'b1;
    end
  end

  // Shared FIFO storage
  logic [FIFO_ADDR_W-1:0] fifo_write_address;
  logic [FIFO_ADDR_W-1:0] fifo_read_address;

  assign fifo_write_address = FIFO_ADDR_W'({beat_fifo_stream_q1, beat_write_ptr});
  assign fifo_read_address  = FIFO_ADDR_W'({sched_ingress_stream, pop_read_ptr});

  fmg_ram_1r1w #(
      .WIDTH($bits(in_sample_t)),
      .DEPTH(FIFO_WORDS)
  ) u_fifo_ram (
      .clk          (clk),
      .read_enable  (pop_hit),
      .read_address (fifo_read_address),
      .read_data    (ingress_sched_sample),
      .write_enable (beat_accepted),
      .write_address(fifo_write_address),
      .write_data   (beat_fifo_sample_q1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_sched_valid <= 1'b0;
    end else begin
      ingress_sched_valid <= pop_hit;
    end
  end

  // Drop and accept events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_regs_bad_tid <= 1'b0;
      ingress_regs_count   <= '0;
    end else begin
      ingress_regs_bad_tid                    <= beat_bad_tid;
      ingress_regs_count                      <= '0;
      ingress_regs_count[CNT_ACCEPTED].valid  <= beat_accepted;
      ingress_regs_count[CNT_ACCEPTED].stream <= beat_fifo_stream_q1;
      ingress_regs_count[CNT_OVERFLOW].valid  <= beat_overflow;
      ingress_regs_count[CNT_OVERFLOW].stream <= beat_fifo_stream_q1;
      ingress_regs_count[CNT_DISABLED].valid  <= beat_disabled;
      ingress_regs_count[CNT_DISABLED].stream <= beat_fifo_stream_q1;
    end
  end

endmodule
