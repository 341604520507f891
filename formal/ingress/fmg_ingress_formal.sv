// Formal harness for fmg_ingress
//
// We keep our own occupancy model of every FIFO from the count events and
// the pop responses alone, and state the outcome of every beat and pop from
// it. With SLOTS set, picked beats are followed through their RAM slot to
// show order and that nothing is lost or read twice. With VALUES set, two
// sample values of one stream, each sent once, are checked end to end with
// their sideband.
module fmg_ingress_formal
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 2,
    parameter bit SLOTS = 1'b0,
    parameter bit VALUES = 1'b0,
    parameter int unsigned TRACK_W = 2
) (
    input logic clk,

    input logic                s_axis_tvalid,
    input logic [        31:0] s_axis_tdata,
    input logic [STREAM_W-1:0] s_axis_tid,
    input logic [  TIME_W-1:0] s_axis_tuser,

    input logic [  CYCLE_W-1:0] sched_all_cycle,
    input logic [NUM_SLOTS-1:0] regs_all_enable,

    input logic                sched_ingress_pop,
    input logic [STREAM_W-1:0] sched_ingress_stream,

    input logic pick_first_beat,
    input logic pick_second_beat,

    input logic [STREAM_W-1:0] tracked_stream,
    input logic [ TRACK_W-1:0] first_value,
    input logic [ TRACK_W-1:0] second_value
);

  localparam int unsigned LEVEL_W = $clog2(INPUT_FIFO_DEPTH) + 1;
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(INPUT_FIFO_DEPTH);

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under test
  logic                       ingress_sched_valid;
  in_sample_t                 ingress_sched_sample;
  logic       [NUM_SLOTS-1:0] ingress_regs_empty;
  logic                       ingress_regs_bad_tid;
  count_bus_t                 ingress_regs_count;

  fmg_ingress #(
      .NUM_STREAMS(NUM_STREAMS),
      .SAMPLE_W   (SAMPLE_W_MAX)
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

  // Beats and pops delayed to their outcome
  logic                tvalid_d1;
  logic                tvalid_d2;
  logic [STREAM_W-1:0] tid_d1;
  logic [STREAM_W-1:0] tid_d2;
  logic                enabled_d1;
  logic                enabled_d2;
  logic                pop_d1;
  logic [STREAM_W-1:0] pop_stream_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_d1 <= 1'b0;
      tvalid_d2 <= 1'b0;
      pop_d1    <= 1'b0;
    end else begin
      tvalid_d1 <= s_axis_tvalid;
      tvalid_d2 <= tvalid_d1;
      pop_d1    <= sched_ingress_pop;
    end
  end

  always_ff @(posedge clk) begin
    tid_d1        <= s_axis_tid;
    tid_d2        <= tid_d1;
    enabled_d1    <= regs_all_enable[s_axis_tid];
    enabled_d2    <= enabled_d1;
    pop_stream_d1 <= sched_ingress_stream;
  end

  // Occupancy model, one cycle behind the FIFO levels
  logic               accept_event;
  logic               overflow_event;
  logic               disabled_event;
  logic               tid_live_d2;
  logic               pop_live_d1;
  logic [LEVEL_W-1:0] model_level_q  [NUM_STREAMS];
  logic [LEVEL_W-1:0] beat_level;
  logic [LEVEL_W-1:0] pop_level;

  assign accept_event   = ingress_regs_count[CNT_ACCEPTED].valid;
  assign overflow_event = ingress_regs_count[CNT_OVERFLOW].valid;
  assign disabled_event = ingress_regs_count[CNT_DISABLED].valid;
  assign tid_live_d2    = 32'(tid_d2) < NUM_STREAMS;
  assign pop_live_d1    = pop_d1 && (32'(pop_stream_d1) < NUM_STREAMS);
  assign beat_level     = tid_live_d2 ? model_level_q[tid_d2] : '0;
  assign pop_level      = pop_live_d1 ? model_level_q[pop_stream_d1] : '0;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_model
    logic added;
    logic removed;

    assign added   = accept_event && (ingress_regs_count[CNT_ACCEPTED].stream == STREAM_W'(s));
    assign removed = ingress_sched_valid && (pop_stream_d1 == STREAM_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_level_q[s] <= '0;
      end else begin
        model_level_q[s] <= model_level_q[s] + LEVEL_W'(added) - LEVEL_W'(removed);
      end
    end

    a_level_bound :
    assert property (@(posedge clk) !rst_n || model_level_q[s] <= LEVEL_FULL);
  end

  // Exactly one outcome per beat, two cycles after it
  logic [3:0] outcome;
  logic       outcome_onehot;

  assign outcome = {ingress_regs_bad_tid, disabled_event, overflow_event, accept_event};
  assign outcome_onehot = (outcome != '0) && ((outcome & (outcome - 1'b1)) == '0);

  a_one_outcome :
  assert property (@(posedge clk) !rst_n || (tvalid_d2 ? outcome_onehot : (outcome == '0)));

  a_bad_tid :
  assert property (@(posedge clk) !rst_n || ingress_regs_bad_tid == (tvalid_d2 && !tid_live_d2));

  a_disabled :
  assert property (@(posedge clk) !rst_n ||
      disabled_event == (tvalid_d2 && tid_live_d2 && !enabled_d2));

  a_overflow :
  assert property (@(posedge clk) !rst_n ||
      overflow_event == (tvalid_d2 && tid_live_d2 && enabled_d2 && beat_level == LEVEL_FULL));

  a_accept :
  assert property (@(posedge clk) !rst_n ||
      accept_event == (tvalid_d2 && tid_live_d2 && enabled_d2 && beat_level != LEVEL_FULL));

  a_event_streams :
  assert property (@(posedge clk) !rst_n || !(overflow_event || disabled_event || accept_event) ||
      (ingress_regs_count[CNT_ACCEPTED].stream == tid_d2 &&
       ingress_regs_count[CNT_OVERFLOW].stream == tid_d2 &&
       ingress_regs_count[CNT_DISABLED].stream == tid_d2));

  // A pop answers exactly when its FIFO holds a sample
  a_pop_response :
  assert property (@(posedge clk) !rst_n || ingress_sched_valid == (pop_live_d1 && pop_level != '0));

  // Tracked beats, followed through their FIFO slot
  if (SLOTS) begin : g_slots
    localparam int unsigned PTR_W = $clog2(INPUT_FIFO_DEPTH);
    localparam int unsigned SLOT_W = $clog2(NUM_STREAMS * INPUT_FIFO_DEPTH);

    logic                pick_first;
    logic                pick_second;
    logic                first_d1;
    logic                second_d1;
    logic                first_busy_q;
    logic                second_busy_q;
    logic                first_held_q;
    logic                second_held_q;
    logic                first_gone_q;
    logic                first_ahead_q;
    logic [  SLOT_W-1:0] first_slot_q;
    logic [  SLOT_W-1:0] second_slot_q;
    logic [STREAM_W-1:0] first_stream_q;
    logic [ LEVEL_W-1:0] ahead_of_first_q;
    logic                write_slot;
    logic                read_slot;
    logic                first_write;
    logic                second_write;
    logic                first_read;
    logic                second_read;
    logic                first_stream_pop;

    // Any beat, then optionally a later one while the first is tracked. A new
    // pair can be picked once both have left or been dropped.
    assign pick_first  = s_axis_tvalid && pick_first_beat && !first_busy_q && !second_busy_q;
    assign pick_second = s_axis_tvalid && pick_second_beat && first_busy_q && !second_busy_q;

    assign write_slot   = u_dut.u_fifo_ram.write_enable;
    assign read_slot    = u_dut.u_fifo_ram.read_enable;
    assign first_write  = first_d1 && write_slot;
    assign second_write = second_d1 && write_slot;
    assign first_read   = read_slot && u_dut.u_fifo_ram.read_address == first_slot_q;
    assign second_read  = read_slot && u_dut.u_fifo_ram.read_address == second_slot_q;
    assign first_stream_pop = read_slot && sched_ingress_stream == first_stream_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_d1         <= 1'b0;
        second_d1        <= 1'b0;
        first_busy_q     <= 1'b0;
        second_busy_q    <= 1'b0;
        first_held_q     <= 1'b0;
        second_held_q    <= 1'b0;
        first_gone_q     <= 1'b0;
        first_ahead_q    <= 1'b0;
        ahead_of_first_q <= '0;
      end else begin
        first_d1  <= pick_first;
        second_d1 <= pick_second;
        if (pick_first) begin
          first_busy_q <= 1'b1;
        end else if ((first_d1 && !write_slot) || (first_held_q && first_read)) begin
          first_busy_q <= 1'b0;
        end
        if (pick_second) begin
          second_busy_q <= 1'b1;
        end else if ((second_d1 && !write_slot) || (second_held_q && second_read)) begin
          second_busy_q <= 1'b0;
        end

        if (first_write) begin
          first_held_q <= 1'b1;
          ahead_of_first_q <= u_dut.beat_level -
              LEVEL_W'(read_slot && sched_ingress_stream == tid_d1);
        end else if (first_held_q && first_read) begin
          first_held_q <= 1'b0;
          first_gone_q <= 1'b1;
        end else if (first_held_q && first_stream_pop) begin
          ahead_of_first_q <= ahead_of_first_q - 1'b1;
        end
        if (pick_first || (write_slot && u_dut.u_fifo_ram.write_address == first_slot_q)) begin
          first_gone_q <= 1'b0;
        end

        if (second_write) begin
          second_held_q <= 1'b1;
          first_ahead_q <= first_held_q && first_stream_q == tid_d1;
        end else if (second_held_q && second_read) begin
          second_held_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (first_write) begin
        first_slot_q   <= u_dut.u_fifo_ram.write_address;
        first_stream_q <= tid_d1;
      end
      if (second_write) begin
        second_slot_q <= u_dut.u_fifo_ram.write_address;
      end
    end

    // A beat lands in its own stream's part of the RAM
    a_own_region :
    assert property (@(posedge clk) !rst_n || !write_slot ||
        32'(u_dut.u_fifo_ram.write_address >> PTR_W) == 32'(tid_d1));

    a_pop_own_region :
    assert property (@(posedge clk) !rst_n || !read_slot ||
        32'(u_dut.u_fifo_ram.read_address >> PTR_W) == 32'(sched_ingress_stream));

    // The RAM is read for every answered pop
    logic read_slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_slot_q <= 1'b0;
      end else begin
        read_slot_q <= read_slot;
      end
    end

    a_read_answered :
    assert property (@(posedge clk) !rst_n || read_slot_q == ingress_sched_valid);

    // Not overwritten while it waits
    a_first_kept :
    assert property (@(posedge clk) !rst_n || !first_held_q || !write_slot ||
        u_dut.u_fifo_ram.write_address != first_slot_q);

    // Read once, and only after it was written
    a_first_read_once :
    assert property (@(posedge clk) !rst_n || !first_gone_q || !first_read);

    // First in, first out
    a_order :
    assert property (@(posedge clk) !rst_n || !second_held_q || !second_read || !first_held_q ||
        !first_ahead_q);

    // Nothing lost: the beats ahead of it leave first, then it does
    a_first_next :
    assert property (@(posedge clk) !rst_n || !first_held_q || !first_stream_pop ||
        first_read == (ahead_of_first_q == '0));

    c_order :
    cover property (@(posedge clk) rst_n && second_held_q && second_read && first_ahead_q);

    c_first_behind_three :
    cover property (@(posedge clk) rst_n && first_held_q && ahead_of_first_q == LEVEL_W'(3));
  end

  // Tracked values, end to end
  if (VALUES) begin : g_values
    // Free inputs held constant after the first cycle stand for anyconst
    logic [STREAM_W-1:0] tracked_stream_q;
    logic [ TRACK_W-1:0] first_value_q;
    logic [ TRACK_W-1:0] second_value_q;

    always_ff @(posedge clk) begin
      tracked_stream_q <= tracked_stream;
      first_value_q    <= first_value;
      second_value_q   <= second_value;
    end

    always_comb begin
      if (started_q) begin
        assume (tracked_stream == tracked_stream_q);
        assume (first_value == first_value_q);
        assume (second_value == second_value_q);
      end
    end

    logic is_first;
    logic is_second;
    logic first_sent_q;
    logic second_sent_q;

    assign is_first  = s_axis_tvalid && s_axis_tid == tracked_stream && s_axis_tdata[TRACK_W-1:0] == first_value;
    assign is_second = s_axis_tvalid && s_axis_tid == tracked_stream && s_axis_tdata[TRACK_W-1:0] == second_value;

    always_comb begin
      assume (32'(tracked_stream) < NUM_STREAMS);
      assume (first_value != second_value);
      assume (!(first_sent_q && is_first));
      assume (!(second_sent_q && is_second));
    end

    // Sideband of each tracked beat
    logic [TRACK_W-1:0] first_time_q;
    logic [TRACK_W-1:0] first_arrival_q;
    logic [TRACK_W-1:0] second_time_q;
    logic [TRACK_W-1:0] second_arrival_q;

    always_ff @(posedge clk) begin
      if (is_first) begin
        first_time_q    <= s_axis_tuser[TRACK_W-1:0];
        first_arrival_q <= sched_all_cycle[TRACK_W-1:0];
      end
      if (is_second) begin
        second_time_q    <= s_axis_tuser[TRACK_W-1:0];
        second_arrival_q <= sched_all_cycle[TRACK_W-1:0];
      end
    end

    // Life of each tracked beat: sent, accepted, popped
    logic first_d1;
    logic first_d2;
    logic second_d1;
    logic second_d2;
    logic first_held_q;
    logic first_popped_q;
    logic second_held_q;
    logic second_popped_q;
    logic first_ahead_q;
    logic [2:0] ahead_of_first_q;
    logic tracked_response;
    logic first_out;
    logic second_out;

    assign tracked_response = ingress_sched_valid && pop_stream_d1 == tracked_stream;
    assign first_out  = tracked_response && ingress_sched_sample.sample.re[TRACK_W-1:0] == first_value;
    assign second_out = tracked_response && ingress_sched_sample.sample.re[TRACK_W-1:0] == second_value;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_sent_q     <= 1'b0;
        second_sent_q    <= 1'b0;
        first_d1         <= 1'b0;
        first_d2         <= 1'b0;
        second_d1        <= 1'b0;
        second_d2        <= 1'b0;
        first_held_q     <= 1'b0;
        first_popped_q   <= 1'b0;
        second_held_q    <= 1'b0;
        second_popped_q  <= 1'b0;
        first_ahead_q    <= 1'b0;
        ahead_of_first_q <= '0;
      end else begin
        first_sent_q  <= first_sent_q || is_first;
        second_sent_q <= second_sent_q || is_second;
        first_d1      <= is_first;
        first_d2      <= first_d1;
        second_d1     <= is_second;
        second_d2     <= second_d1;
        if (first_d2 && accept_event) begin
          first_held_q     <= 1'b1;
          ahead_of_first_q <= 3'(model_level_q[tracked_stream]) - 3'(tracked_response);
        end else if (first_held_q && tracked_response) begin
          ahead_of_first_q <= ahead_of_first_q - 1'b1;
        end
        if (first_out) begin
          first_held_q   <= 1'b0;
          first_popped_q <= 1'b1;
        end
        if (second_d2 && accept_event) begin
          second_held_q <= 1'b1;
          first_ahead_q <= first_held_q;
        end
        if (second_out) begin
          second_held_q   <= 1'b0;
          second_popped_q <= 1'b1;
        end
      end
    end

    // Popped once, only after it was accepted, with its own sideband
    a_first_accepted :
    assert property (@(posedge clk) !rst_n || !first_out || first_held_q);

    a_second_accepted :
    assert property (@(posedge clk) !rst_n || !second_out || second_held_q);

    a_first_sideband :
    assert property (@(posedge clk) !rst_n || !first_out ||
        (ingress_sched_sample.time_stamp[TRACK_W-1:0] == first_time_q &&
         ingress_sched_sample.arrival[TRACK_W-1:0] == first_arrival_q));

    a_second_sideband :
    assert property (@(posedge clk) !rst_n || !second_out ||
        (ingress_sched_sample.time_stamp[TRACK_W-1:0] == second_time_q &&
         ingress_sched_sample.arrival[TRACK_W-1:0] == second_arrival_q));

    // First in, first out
    a_order :
    assert property (@(posedge clk) !rst_n || !second_out || !first_ahead_q || first_popped_q);

    // Reachability of the tracked cases
    c_first_out :
    cover property (@(posedge clk) rst_n && first_out);

    c_order :
    cover property (@(posedge clk) rst_n && second_out && first_ahead_q);

    c_first_behind_full :
    cover property (@(posedge clk) rst_n && first_held_q && ahead_of_first_q == 3'd3);

    // Nothing lost: the samples ahead of an accepted one leave first
    a_first_not_lost :
    assert property (@(posedge clk) !rst_n || !first_held_q || !tracked_response ||
        first_out == (ahead_of_first_q == '0));
  end

endmodule
