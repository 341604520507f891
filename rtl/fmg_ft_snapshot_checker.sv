// Assertions for fmg_ft_snapshot
// The reset is only sampled by disable iff here, so the mixed use is intended
/* verilator lint_off SYNCASYNCNET */
module fmg_ft_snapshot_checker
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
#(
    parameter int unsigned COUNT_W = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic                              busy,
    input logic [BUF_LANES-1:0]              response_lane,
    input logic [BUF_LANES-1:0][COUNT_W-1:0] lane_count,
    input logic [BUF_LANES-1:0]              write_valid,
    input logic [BUF_LANES-1:0][ WORD_W-1:0] write_word
);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("ft snapshot: start while busy");

  for (genvar lane = 0; lane < BUF_LANES; lane++) begin : g_lane
    // A column lands only once the lane has finished the one before
    a_column_not_overwritten :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_lane[lane] |-> lane_count[lane] <= COUNT_W'(1))
    else $error("ft snapshot: lane %0d column overwritten", lane);

    a_write_in_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[lane] |-> write_word[lane] < WORD_W'(BUF_WORDS))
    else $error("ft snapshot: lane %0d write beyond the buffer", lane);
  end

endmodule

bind fmg_ft_snapshot fmg_ft_snapshot_checker #(
    .COUNT_W(COUNT_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .busy         (busy),
    .response_lane(response_lane),
    .lane_count   (lane_count_q),
    .write_valid  (write_valid),
    .write_word   (write_word)
);
