// Unit testbench of fmg_history
`timescale 1ns / 1ps

module tb_fmg_history
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned SAMPLE_W = 12,
    parameter int unsigned SEED = 1
);

  import "DPI-C" function void exit(input int status);

  string test_name = $sformatf("history_n%0d_w%0d", NUM_STREAMS, SAMPLE_W);

  localparam int unsigned RUN_CYCLES = 100000;
  localparam int unsigned WATCHDOG_CYCLES = 120000;
  localparam int unsigned WRITE_DELAY = 4;
  localparam int unsigned RING = 8;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  hist_addr_t                sched_hist_read_a;
  hist_addr_t                sched_hist_read_b;
  hist_addr_t                sched_hist_write;
  hist_column_t              sched_hist_write_column;
  logic         [TIME_W-1:0] sched_hist_write_time;
  hist_column_t              hist_sched_column_a;
  hist_column_t              hist_sched_column_b;
  hist_req_t                 win_hist_req;
  logic                      hist_win_grant;
  logic                      hist_win_valid;
  hist_rsp_t                 hist_win_rsp;
  hist_req_t                 ft_hist_req;
  logic                      hist_ft_grant;
  logic                      hist_ft_valid;
  hist_rsp_t                 hist_ft_rsp;

  fmg_history #(
      .NUM_STREAMS(NUM_STREAMS),
      .SAMPLE_W   (SAMPLE_W)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_hist_read_a      (sched_hist_read_a),
      .sched_hist_read_b      (sched_hist_read_b),
      .sched_hist_write       (sched_hist_write),
      .sched_hist_write_column(sched_hist_write_column),
      .sched_hist_write_time  (sched_hist_write_time),
      .hist_sched_column_a    (hist_sched_column_a),
      .hist_sched_column_b    (hist_sched_column_b),
      .win_hist_req           (win_hist_req),
      .hist_win_grant         (hist_win_grant),
      .hist_win_valid         (hist_win_valid),
      .hist_win_rsp           (hist_win_rsp),
      .ft_hist_req            (ft_hist_req),
      .hist_ft_grant          (hist_ft_grant),
      .hist_ft_valid          (hist_ft_valid),
      .hist_ft_rsp            (hist_ft_rsp)
  );

  always #5 clk = !clk;

  // One slot's accesses: read A at its cycle, read B one later, write four later
  typedef struct {
    logic        kept;
    int unsigned stream;
    longint      index;
    int unsigned cp;
  } slot_t;

  // An expected column: the sample index held by each entry, or -1 if unknown
  typedef struct {
    logic        valid;
    int unsigned stream;
    longint      index[HIST_DEPTH];
    longint      written;
  } expect_t;

  slot_t       slot_ring            [     RING];
  expect_t     expect_a             [     RING];
  expect_t     expect_b             [     RING];
  expect_t     expect_win           [     RING];
  expect_t     expect_ft            [     RING];
  longint      written_model        [NUM_SLOTS];
  int unsigned cycle;
  int unsigned checks;
  logic        prefer_ft;
  int unsigned win_grants;
  int unsigned ft_grants;
  int unsigned both_granted;
  int unsigned collisions;
  int unsigned refused;
  int unsigned read_between;
  hist_req_t   win_next;
  hist_req_t   ft_next;
  int unsigned era;
  int unsigned reset_left;
  int unsigned resets;
  longint      written_before_reset;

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

  // Sample r(i) of a stream and its input time
  function automatic logic [31:0] mix(int unsigned stream, longint index, int unsigned salt);
    logic [63:0] x;
    x = 64'(index) * 64'h9e37_79b9_7f4a_7c15 + 64'(stream) * 64'hc2b2_ae3d_27d4_eb4f + 64'(salt);
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    return x[63:32] ^ x[31:0];
  endfunction

  function automatic logic [TIME_W-1:0] time_of(int unsigned stream, longint index);
    return 64'hffff_ffff_fff0_0000 + 64'(stream) * 64'h1_0000 + 64'(index) * 64'd7;
  endfunction

  function automatic hist_entry_t entry_of(int unsigned stream, longint index);
    hist_entry_t entry;
    logic [31:0] raw;
    raw = mix(stream, index, 1 + 16 * era);
    entry.sample.re = raw[15:0];
    entry.sample.im = raw[31:16];
    entry.time_lo = time_of(stream, index) >> 0;
    entry.arrival = mix(stream, index, 2 + 16 * era);
    return entry;
  endfunction

  // What the history keeps: SAMPLE_W bits of each component
  function automatic hist_entry_t stored(hist_entry_t entry);
    logic [15:0] mask;
    mask = 16'hffff << (16 - SAMPLE_W);
    entry.sample.re = entry.sample.re & mask;
    entry.sample.im = entry.sample.im & mask;
    return entry;
  endfunction

  function automatic expect_t column_expect(int unsigned stream, int unsigned column,
                                            longint written);
    expect_t result;
    longint  last;
    result.valid = 1'b1;
    result.stream = stream;
    result.written = written;
    last = written - 1 - (((written - 1 - column) % 64 + 64) % 64);
    for (int j = 0; j < HIST_DEPTH; j++) begin
      result.index[j] = last - 64 * j;
    end
    return result;
  endfunction

  function automatic void compare_column(hist_column_t column, expect_t want, string what);
    for (int j = 0; j < HIST_DEPTH; j++) begin
      if (want.index[j] >= 0) begin
        check(column[j] == stored(entry_of(want.stream, want.index[j])), $sformatf(
              "%s entry %0d of stream %0d is %h, expected r(%0d) = %h",
              what,
              j,
              want.stream,
              column[j],
              want.index[j],
              stored(
                  entry_of(want.stream, want.index[j])
              )
              ));
      end
    end
  endfunction

  function automatic void compare_response(hist_rsp_t rsp, expect_t want, string what);
    compare_column(rsp.column, want, what);
    check(rsp.written == INDEX_W'(want.written), $sformatf(
          "%s written %0d, expected %0d", what, rsp.written, want.written));
    if (want.written > 0) begin
      check(rsp.latest_time == time_of(want.stream, want.written - 1), $sformatf(
            "%s latest time", what));
    end else begin
      check(rsp.latest_time == '0, $sformatf("%s latest time before any write", what));
    end
  endfunction

  function automatic hist_req_t new_request();
    hist_req_t req;
    req.valid  = $urandom_range(0, 99) < 70;
    req.stream = STREAM_W'($urandom_range(0, NUM_STREAMS - 1));
    req.column = HIST_COL_W'($urandom_range(0, HIST_COLS - 1));
    return req;
  endfunction

  task automatic run_cycle();
    slot_t              now;
    slot_t              read_b_slot;
    slot_t              write_slot;
    int unsigned        slot;
    logic         [7:0] busy;
    logic               win_ok;
    logic               ft_ok;
    logic               expect_win_grant;
    logic               expect_ft_grant;
    hist_column_t       column;

    @(negedge clk);
    cycle++;

    // Responses to accesses two cycles back
    if (expect_a[cycle%RING].valid) begin
      compare_column(hist_sched_column_a, expect_a[cycle%RING], "column A");
    end
    if (expect_b[cycle%RING].valid) begin
      compare_column(hist_sched_column_b, expect_b[cycle%RING], "column B");
    end
    check(hist_win_valid == expect_win[cycle%RING].valid, "window reader response valid");
    check(hist_ft_valid == expect_ft[cycle%RING].valid, "fine timing response valid");
    if (hist_win_valid) begin
      compare_response(hist_win_rsp, expect_win[cycle%RING], "window reader");
    end
    if (hist_ft_valid) begin
      compare_response(hist_ft_rsp, expect_ft[cycle%RING], "fine timing");
    end
    expect_a[cycle%RING].valid   = 1'b0;
    expect_b[cycle%RING].valid   = 1'b0;
    expect_win[cycle%RING].valid = 1'b0;
    expect_ft[cycle%RING].valid  = 1'b0;

    // Reset in mid-traffic: nothing is driven while it lasts, and the cycle
    // after it carries accesses again
    if (reset_left > 0) begin
      reset_left--;
      if (rst_n) begin
        rst_n = 1'b0;
        resets++;
        era++;
        prefer_ft = 1'b0;
        for (int i = 0; i < RING; i++) begin
          slot_ring[i].kept   = 1'b0;
          expect_a[i].valid   = 1'b0;
          expect_b[i].valid   = 1'b0;
          expect_win[i].valid = 1'b0;
          expect_ft[i].valid  = 1'b0;
        end
        written_before_reset = written_model[0];
        for (int s = 0; s < NUM_SLOTS; s++) begin
          written_model[s] = 0;
        end
      end
      sched_hist_read_a = '0;
      sched_hist_read_b = '0;
      sched_hist_write  = '0;
      win_hist_req      = '0;
      ft_hist_req       = '0;
      win_next          = '0;
      ft_next           = '0;
      return;
    end
    rst_n                    = 1'b1;

    // Slot accesses of this cycle
    slot                     = cycle % NUM_SLOTS;
    now.kept                 = (slot < NUM_STREAMS) && ($urandom_range(0, 99) < 90);
    now.stream               = slot;
    now.index                = now.kept ? written_model[slot] : 0;
    now.cp                   = 8 << $urandom_range(0, 3);
    slot_ring[cycle%RING]    = now;
    read_b_slot              = slot_ring[(cycle-1)%RING];
    write_slot               = slot_ring[(cycle-WRITE_DELAY)%RING];

    sched_hist_read_a.valid  = now.kept;
    sched_hist_read_a.stream = STREAM_W'(now.stream);
    sched_hist_read_a.column = HIST_COL_W'(now.index);
    sched_hist_read_b.valid  = read_b_slot.kept;
    sched_hist_read_b.stream = STREAM_W'(read_b_slot.stream);
    sched_hist_read_b.column = HIST_COL_W'(read_b_slot.index - read_b_slot.cp);
    sched_hist_write.valid   = write_slot.kept;
    sched_hist_write.stream  = STREAM_W'(write_slot.stream);
    sched_hist_write.column  = HIST_COL_W'(write_slot.index);
    for (int j = 0; j < HIST_DEPTH; j++) begin
      column[j] = (write_slot.index - 64 * j >= 0) ?
          entry_of(write_slot.stream, write_slot.index - 64 * j) : '0;
    end
    sched_hist_write_column = column;
    sched_hist_write_time   = time_of(write_slot.stream, write_slot.index);

    if (now.kept) begin
      expect_a[(cycle+HIST_READ_LATENCY)%RING] =
          column_expect(now.stream, now.index % 64, now.index);
      for (int j = 0; j < HIST_DEPTH; j++) begin
        expect_a[(cycle+HIST_READ_LATENCY)%RING].index[j] = now.index - 64 * (j + 1);
      end
    end
    if (read_b_slot.kept) begin
      expect_b[(cycle+HIST_READ_LATENCY)%RING].valid  = 1'b1;
      expect_b[(cycle+HIST_READ_LATENCY)%RING].stream = read_b_slot.stream;
      for (int j = 0; j < HIST_DEPTH; j++) begin
        expect_b[(cycle+HIST_READ_LATENCY)%RING].index[j] =
            read_b_slot.index - read_b_slot.cp - 64 * j;
      end
    end

    // Readers, held until granted
    win_hist_req = win_next;
    ft_hist_req  = ft_next;
    #1;

    busy = '0;
    if (now.kept) busy[now.stream%8] = 1'b1;
    if (read_b_slot.kept) busy[read_b_slot.stream%8] = 1'b1;
    if (write_slot.kept) busy[write_slot.stream%8] = 1'b1;
    win_ok = win_hist_req.valid && !busy[win_hist_req.stream%8];
    ft_ok = ft_hist_req.valid && !busy[ft_hist_req.stream%8];
    expect_win_grant = win_ok;
    expect_ft_grant = ft_ok;
    if (win_ok && ft_ok && (win_hist_req.stream % 8 == ft_hist_req.stream % 8)) begin
      collisions++;
      expect_win_grant = !prefer_ft;
      expect_ft_grant  = prefer_ft;
      prefer_ft        = !prefer_ft;
    end
    if ((win_hist_req.valid && !win_ok) || (ft_hist_req.valid && !ft_ok)) begin
      refused++;
    end
    check(hist_win_grant == expect_win_grant, "window reader grant");
    check(hist_ft_grant == expect_ft_grant, "fine timing grant");

    if (hist_win_grant) begin
      win_grants++;
      expect_win[(cycle+HIST_READ_LATENCY)%RING] = column_expect(
          win_hist_req.stream, win_hist_req.column, written_model[win_hist_req.stream]);
      for (int k = 1; k < WRITE_DELAY; k++) begin
        if (slot_ring[(cycle-k)%RING].kept &&
            slot_ring[(cycle-k)%RING].stream == win_hist_req.stream &&
            slot_ring[(cycle-k)%RING].index % 64 == win_hist_req.column) begin
          read_between++;
        end
      end
      win_next = new_request();
    end
    if (hist_ft_grant) begin
      ft_grants++;
      expect_ft[(cycle+HIST_READ_LATENCY)%RING] =
          column_expect(ft_hist_req.stream, ft_hist_req.column, written_model[ft_hist_req.stream]);
      ft_next = new_request();
    end
    if (hist_win_grant && hist_ft_grant) begin
      both_granted++;
    end
    if (!win_next.valid) win_next = new_request();
    if (!ft_next.valid) ft_next = new_request();

    if (write_slot.kept) begin
      written_model[write_slot.stream]++;
    end
  endtask

  initial begin
    void'($urandom(SEED));
    cycle        = 0;
    checks       = 0;
    prefer_ft    = 1'b0;
    win_grants   = 0;
    ft_grants    = 0;
    both_granted = 0;
    collisions   = 0;
    refused      = 0;
    read_between = 0;
    era          = 0;
    reset_left   = 0;
    resets       = 0;
    for (int i = 0; i < RING; i++) begin
      slot_ring[i]        = '{kept: 1'b0, stream: 0, index: 0, cp: 8};
      expect_a[i].valid   = 1'b0;
      expect_b[i].valid   = 1'b0;
      expect_win[i].valid = 1'b0;
      expect_ft[i].valid  = 1'b0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      written_model[s] = 0;
    end
    sched_hist_read_a       = '0;
    sched_hist_read_b       = '0;
    sched_hist_write        = '0;
    sched_hist_write_column = '0;
    sched_hist_write_time   = '0;
    win_hist_req            = '0;
    ft_hist_req             = '0;
    win_next                = '0;
    ft_next                 = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < RUN_CYCLES; i++) begin
      if (i == RUN_CYCLES / 2) begin
        reset_left = 3;
      end
      run_cycle();
    end

    check(win_grants > 1000 && ft_grants > 1000, "readers rarely granted");
    check(NUM_STREAMS == 1 || both_granted > 100, "readers never granted together");
    check(collisions > 100, "readers never met on one bank");
    check(refused > 100, "no request met a busy bank");
    check(read_between > 0, "no read between a read A and its write-back");
    check(written_before_reset > HIST_SPAN && written_model[0] > HIST_SPAN,
          "history never wrapped");
    check(resets == 1, "reset in traffic not reached");
    $display("grants %0d + %0d, together %0d, collisions %0d, refused %0d, %0d checks", win_grants,
             ft_grants, both_granted, collisions, refused, checks);
    $display("PASS: %s", test_name);
    exit(0);
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog");
  end

endmodule
