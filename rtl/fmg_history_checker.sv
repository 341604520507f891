// Assertions for fmg_history
module fmg_history_checker
  import fmg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input hist_addr_t sched_hist_read_a,
    input hist_addr_t sched_hist_read_b,
    input hist_addr_t sched_hist_write,
    input hist_req_t  win_hist_req,
    input logic       hist_win_grant,
    input logic       hist_win_valid,
    input hist_req_t  ft_hist_req,
    input logic       hist_ft_grant,
    input logic       hist_ft_valid
);

  localparam int unsigned WRITE_DELAY = 4;

  // Properties that look back across a reset wait until the history is refilled
  logic [2:0] since_reset;
  logic       settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (!settled) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign settled = (since_reset >= 3'(WRITE_DELAY));

  // Bank users this cycle
  logic [HIST_BANKS-1:0] read_a_bank;
  logic [HIST_BANKS-1:0] read_b_bank;
  logic [HIST_BANKS-1:0] write_bank;
  logic [HIST_BANKS-1:0] win_bank;
  logic [HIST_BANKS-1:0] ft_bank;

  always_comb begin
    read_a_bank                                            = '0;
    read_b_bank                                            = '0;
    write_bank                                             = '0;
    win_bank                                               = '0;
    ft_bank                                                = '0;
    read_a_bank[sched_hist_read_a.stream[HIST_BANK_W-1:0]] = sched_hist_read_a.valid;
    read_b_bank[sched_hist_read_b.stream[HIST_BANK_W-1:0]] = sched_hist_read_b.valid;
    write_bank[sched_hist_write.stream[HIST_BANK_W-1:0]]   = sched_hist_write.valid;
    win_bank[win_hist_req.stream[HIST_BANK_W-1:0]]         = hist_win_grant;
    ft_bank[ft_hist_req.stream[HIST_BANK_W-1:0]]           = hist_ft_grant;
  end

  for (genvar b = 0; b < HIST_BANKS; b++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) $onehot0(
        {read_a_bank[b], read_b_bank[b], write_bank[b], win_bank[b], ft_bank[b]}
    ))
    else $error("history: two accesses to bank %0d in one cycle", b);
  end

  // Slot pipeline order
  property p_write_after_read_a;
    @(posedge clk) disable iff (!rst_n || !settled) sched_hist_write.valid == $past(
        sched_hist_read_a.valid, WRITE_DELAY
    );
  endproperty

  property p_write_matches_read_a;
    @(posedge clk) disable iff (!rst_n || !settled) sched_hist_write.valid |->
        (sched_hist_write.stream == $past(
        sched_hist_read_a.stream, WRITE_DELAY
    )) && (sched_hist_write.column == $past(
        sched_hist_read_a.column, WRITE_DELAY
    ));
  endproperty

  property p_read_b_after_read_a;
    @(posedge clk) disable iff (!rst_n || !settled) sched_hist_read_b.valid |-> $past(
        sched_hist_read_a.valid
    ) && (sched_hist_read_b.stream == $past(
        sched_hist_read_a.stream
    ));
  endproperty

  property p_read_b_known;
    @(posedge clk) disable iff (!rst_n || !settled) sched_hist_read_b.valid |-> !$isunknown(
        sched_hist_read_b.column
    );
  endproperty

  // Readers
  property p_win_grant_requested;
    @(posedge clk) disable iff (!rst_n || !settled) hist_win_grant |-> win_hist_req.valid;
  endproperty

  property p_ft_grant_requested;
    @(posedge clk) disable iff (!rst_n || !settled) hist_ft_grant |-> ft_hist_req.valid;
  endproperty

  property p_win_request_held;
    @(posedge clk) disable iff (!rst_n || !settled) win_hist_req.valid && !hist_win_grant |=>
        win_hist_req.valid && $stable(
        win_hist_req
    );
  endproperty

  property p_ft_request_held;
    @(posedge clk) disable iff (!rst_n || !settled) ft_hist_req.valid && !hist_ft_grant |=>
        ft_hist_req.valid && $stable(
        ft_hist_req
    );
  endproperty

  property p_win_response;
    @(posedge clk) disable iff (!rst_n || !settled) hist_win_valid == $past(
        hist_win_grant, HIST_READ_LATENCY
    );
  endproperty

  property p_ft_response;
    @(posedge clk) disable iff (!rst_n || !settled) hist_ft_valid == $past(
        hist_ft_grant, HIST_READ_LATENCY
    );
  endproperty

  a_write_after_read_a :
  assert property (p_write_after_read_a)
  else $error("history: write-back not %0d cycles after its read", WRITE_DELAY);

  a_write_matches_read_a :
  assert property (p_write_matches_read_a)
  else $error("history: write-back address differs from its read");

  a_read_b_after_read_a :
  assert property (p_read_b_after_read_a)
  else $error("history: second read not one cycle after the first");

  a_read_b_known :
  assert property (p_read_b_known)
  else $error("history: unknown column on the second read");

  a_win_grant_requested :
  assert property (p_win_grant_requested)
  else $error("history: window reader granted without a request");

  a_ft_grant_requested :
  assert property (p_ft_grant_requested)
  else $error("history: fine timing granted without a request");

  a_win_request_held :
  assert property (p_win_request_held)
  else $error("history: window reader dropped or changed a waiting request");

  a_ft_request_held :
  assert property (p_ft_request_held)
  else $error("history: fine timing dropped or changed a waiting request");

  a_win_response :
  assert property (p_win_response)
  else $error("history: window reader responses differ from grants");

  a_ft_response :
  assert property (p_ft_response)
  else $error("history: fine timing responses differ from grants");

endmodule

bind fmg_history fmg_history_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .sched_hist_read_a(sched_hist_read_a),
    .sched_hist_read_b(sched_hist_read_b),
    .sched_hist_write (sched_hist_write),
    .win_hist_req     (win_hist_req),
    .hist_win_grant   (hist_win_grant),
    .hist_win_valid   (hist_win_valid),
    .ft_hist_req      (ft_hist_req),
    .hist_ft_grant    (hist_ft_grant),
    .hist_ft_valid    (hist_ft_valid)
);
