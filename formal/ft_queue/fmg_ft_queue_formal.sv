// Formal harness for fmg_ft_queue
//
// The queue is checked against our own count of pushes and pops. Two
// arbitrary pushes are followed through their RAM slots, which shows first in,
// first out and nothing lost or read twice.
module fmg_ft_queue_formal
  import fmg_pkg::*;
(
    input logic    clk,
    input logic    push_valid,
    input ft_job_t push_job,
    input logic    pop,
    input logic    pick_first_push,
    input logic    pick_second_push
);

  localparam int unsigned DEPTH = NUM_SLOTS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under test
  logic    pop_valid;
  ft_job_t pop_job;
  logic    empty;
  logic    full;

  fmg_ft_queue u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_job  (push_job),
      .pop       (pop),
      .pop_valid (pop_valid),
      .pop_job   (pop_job),
      .empty     (empty),
      .full      (full)
  );

  // The fine-timing engine posts at most one job per stream
  m_no_push_when_full :
  assume property (@(posedge clk) !rst_n || !(push_valid && full));

  // Count model
  logic               popped;
  logic               popped_q;
  logic [COUNT_W-1:0] model_count_q;

  assign popped = pop && (model_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
      popped_q      <= 1'b0;
    end else begin
      model_count_q <= model_count_q + COUNT_W'(push_valid) - COUNT_W'(popped);
      popped_q      <= popped;
    end
  end

  a_empty :
  assert property (@(posedge clk) !rst_n || empty == (model_count_q == '0));

  a_full :
  assert property (@(posedge clk) !rst_n || full == (model_count_q == COUNT_W'(DEPTH)));

  a_pop_valid :
  assert property (@(posedge clk) !rst_n || pop_valid == popped_q);

  // Every push writes the RAM and every pop of a filled queue reads it
  a_ram_ports :
  assert property (@(posedge clk) !rst_n || (u_dut.u_ram.write_enable == push_valid &&
      u_dut.u_ram.read_enable == popped));

  // Tracked pushes
  logic               pick_first;
  logic               pick_second;
  logic               first_picked_q;
  logic               second_picked_q;
  logic               first_held_q;
  logic               second_held_q;
  logic               first_gone_q;
  logic               first_ahead_q;
  logic [  PTR_W-1:0] first_slot_q;
  logic [  PTR_W-1:0] second_slot_q;
  logic [COUNT_W-1:0] ahead_of_first_q;
  logic               write;
  logic               read;
  logic               first_read;
  logic               second_read;

  assign pick_first  = push_valid && pick_first_push && !first_picked_q;
  assign pick_second = push_valid && pick_second_push && first_picked_q && !second_picked_q;
  assign write       = u_dut.u_ram.write_enable;
  assign read        = u_dut.u_ram.read_enable;
  assign first_read  = read && u_dut.u_ram.read_address == first_slot_q;
  assign second_read = read && u_dut.u_ram.read_address == second_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_picked_q   <= 1'b0;
      second_picked_q  <= 1'b0;
      first_held_q     <= 1'b0;
      second_held_q    <= 1'b0;
      first_gone_q     <= 1'b0;
      first_ahead_q    <= 1'b0;
      ahead_of_first_q <= '0;
    end else begin
      first_picked_q  <= first_picked_q || pick_first;
      second_picked_q <= second_picked_q || pick_second;

      if (pick_first) begin
        first_held_q     <= 1'b1;
        ahead_of_first_q <= model_count_q - COUNT_W'(popped);
      end else if (first_held_q && first_read) begin
        first_held_q <= 1'b0;
        first_gone_q <= 1'b1;
      end else if (first_held_q && read) begin
        ahead_of_first_q <= ahead_of_first_q - 1'b1;
      end
      if (first_gone_q && write && u_dut.u_ram.write_address == first_slot_q) begin
        first_gone_q <= 1'b0;
      end

      if (pick_second) begin
        second_held_q <= 1'b1;
        first_ahead_q <= first_held_q;
      end else if (second_held_q && second_read) begin
        second_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_first) begin
      first_slot_q <= u_dut.u_ram.write_address;
    end
    if (pick_second) begin
      second_slot_q <= u_dut.u_ram.write_address;
    end
  end

  // Not overwritten while it waits
  a_first_kept :
  assert property (@(posedge clk) !rst_n || !first_held_q || !write ||
      u_dut.u_ram.write_address != first_slot_q);

  // Read once
  a_first_read_once :
  assert property (@(posedge clk) !rst_n || !first_gone_q || !first_read);

  // First in, first out
  a_order :
  assert property (@(posedge clk) !rst_n || !second_held_q || !second_read || !first_held_q ||
      !first_ahead_q);

  // Nothing lost: the jobs ahead of it leave first, then it does
  a_first_next :
  assert property (@(posedge clk) !rst_n || !first_held_q || !read ||
      first_read == (ahead_of_first_q == '0));

  // Pointer invariants, which let induction close
  logic [PTR_W-1:0] first_offset;
  logic [PTR_W-1:0] second_offset;

  assign first_offset  = first_slot_q - u_dut.u_ram.read_address;
  assign second_offset = second_slot_q - u_dut.u_ram.read_address;

  a_count :
  assert property (@(posedge clk) !rst_n || u_dut.count_q == model_count_q);

  a_count_bound :
  assert property (@(posedge clk) !rst_n || model_count_q <= COUNT_W'(DEPTH));

  a_pointers :
  assert property (@(posedge clk) !rst_n ||
      u_dut.u_ram.write_address == u_dut.u_ram.read_address + PTR_W'(model_count_q));

  a_tracking :
  assert property (@(posedge clk) !rst_n ||
      ((!first_held_q || first_picked_q) && (!first_gone_q || (first_picked_q && !first_held_q)) &&
       (!second_held_q || second_picked_q) && (!second_picked_q || first_picked_q)));

  a_first_live :
  assert property (@(posedge clk) !rst_n || !first_held_q ||
      (COUNT_W'(first_offset) == ahead_of_first_q && ahead_of_first_q < model_count_q));

  a_first_dead :
  assert property (@(posedge clk) !rst_n || !first_gone_q || COUNT_W'(first_offset) >= model_count_q);

  a_second_live :
  assert property (@(posedge clk) !rst_n || !second_held_q || COUNT_W'(second_offset) < model_count_q);

  a_second_behind :
  assert property (@(posedge clk) !rst_n || !second_held_q || !first_held_q || !first_ahead_q ||
      first_offset < second_offset);

  c_full :
  cover property (@(posedge clk) rst_n && full);

  c_order :
  cover property (@(posedge clk) rst_n && second_held_q && second_read && first_ahead_q);

  c_first_last :
  cover property (@(posedge clk) rst_n && first_held_q && ahead_of_first_q == COUNT_W'(DEPTH - 1));

endmodule
