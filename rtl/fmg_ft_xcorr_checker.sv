// Assertions for fmg_ft_xcorr
// The reset is only sampled by disable iff here, so the mixed use is intended
/* verilator lint_off SYNCASYNCNET */
module fmg_ft_xcorr_checker
  import fmg_pkg::*;
  import fmg_ft_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic                        busy,
    input logic                        done,
    input logic        [          5:0] early,
    input logic        [          7:0] reach,
    input logic        [          1:0] clean_read,
    input logic                        c_ready,
    input logic        [    MAG_W-1:0] c_max,
    input logic                        far_hit,
    input logic                        far_judged,
    input logic        [ NUM_LAGS-1:0] near_mask,
    input logic signed [    LAG_W-1:0] arrival_lag,
    input logic signed [    LAG_W-1:0] peak_lag,
    input logic                        far_found,
    input logic signed [FAR_LAG_W-1:0] far_lag
);

  localparam int unsigned COUNT_W = 10;

  localparam logic signed [LAG_W-1:0] NEAR_TOP = LAG_W'(LATE_LAGS - 1);

  logic        [  COUNT_W-1:0] cycles_q;
  logic        [ NUM_LAGS-1:0] mask;
  logic signed [    LAG_W-1:0] near_low;
  logic signed [FAR_LAG_W-1:0] far_low;
  logic signed [FAR_LAG_W-1:0] far_high;

  assign near_low = -$signed({1'b0, early});
  assign far_low  = -$signed({1'b0, reach});
  assign far_high = -$signed(FAR_LAG_W'(early));

  // Cycles since the job's start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (start && !busy) begin
      cycles_q <= COUNT_W'(1);
    end else if (busy && cycles_q != '1) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  always_comb begin
    for (int entry = 0; entry < NUM_LAGS; entry++) begin
      mask[entry] = entry >= int'(EARLY_MAX) - int'(early);
    end
  end

  // Job sequence and budget
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("ft xcorr: start while busy");

  a_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy)
  else $error("ft xcorr: done while idle");

  a_reads_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) clean_read != '0 |-> busy || start)
  else $error("ft xcorr: buffer read while idle");

  a_cycles_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> cycles_q <= COUNT_W'(XCYCLES_MAX))
  else $error("ft xcorr: job longer than %0d cycles", XCYCLES_MAX);

  // Near lags inside -E to 15 only
  a_near_mask_from_early :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !start |-> near_mask == mask)
  else $error("ft xcorr: near valid mask %h for E = %0d", near_mask, early);

  a_near_lags_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> arrival_lag >= near_low && peak_lag >= near_low &&
      arrival_lag <= NEAR_TOP && peak_lag <= NEAR_TOP)
  else $error("ft xcorr: near lag %0d or peak %0d outside -E to 15", arrival_lag, peak_lag);

  // Far lags are judged against a known C, never hit at C = 0, and land in -R to -E - 1
  a_far_after_c :
  assert property (@(posedge clk) disable iff (!rst_n) far_judged |-> c_ready)
  else $error("ft xcorr: far lag judged before C");

  a_no_far_hit_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) far_hit |-> c_max != '0)
  else $error("ft xcorr: far hit with C = 0");

  a_far_lag_in_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && far_found |-> reach > 8'(early) && far_lag >= far_low && far_lag < far_high)
  else $error("ft xcorr: far lag %0d outside -R to -E - 1", far_lag);

endmodule

bind fmg_ft_xcorr fmg_ft_xcorr_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .busy       (busy),
    .done       (done),
    .early      (early),
    .reach      (reach),
    .clean_read (clean_read),
    .c_ready    (c_ready),
    .c_max      (c_max),
    .far_hit    (far_hit),
    .far_judged (far_judged),
    .near_mask  (near_mask),
    .arrival_lag(arrival_lag),
    .peak_lag   (peak_lag),
    .far_found  (far_found),
    .far_lag    (far_lag)
);
