// Formal harness for fmg_history
//
// The slot pipeline is modelled by its schedule alone: slot s of the round
// reads stream s, reads its second column one cycle later and writes back
// four cycles after the first read, each slot live or idle at random. The
// two readers hold a request until it is granted. We check that every bank
// RAM sees at most one access a cycle, that the slot pipeline always gets its
// bank, that every response takes its word in the cycle after its bank's
// read, and that a held reader request is granted within GRANT_BOUND cycles.
module fmg_history_formal
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned GRANT_BOUND = 4
) (
    input logic clk,

    input logic [  STREAM_W-1:0] start_slot,
    input logic                  slot_live,
    input logic [HIST_COL_W-1:0] slot_column_a,
    input logic [HIST_COL_W-1:0] slot_column_b,

    input hist_req_t win_hist_req,
    input hist_req_t ft_hist_req
);

  localparam int unsigned WRITE_DELAY = 4;
  localparam int unsigned WAIT_W = 4;

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Slot schedule from an arbitrary phase of the round
  logic [STREAM_W-1:0] slot_q;
  logic [STREAM_W-1:0] slot;

  always_ff @(posedge clk) begin
    slot_q <= slot + 1'b1;
  end

  assign slot = started_q ? slot_q : start_slot;

  hist_addr_t read_a;
  hist_addr_t read_b;
  hist_addr_t write;
  hist_addr_t read_a_q[WRITE_DELAY];

  assign read_a.valid  = slot_live && (32'(slot) < NUM_STREAMS);
  assign read_a.stream = STREAM_W'(slot);
  assign read_a.column = slot_column_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < WRITE_DELAY; k++) begin
        read_a_q[k] <= '0;
      end
    end else begin
      read_a_q[0] <= read_a;
      for (int k = 1; k < WRITE_DELAY; k++) begin
        read_a_q[k] <= read_a_q[k-1];
      end
    end
  end

  assign read_b.valid  = read_a_q[0].valid;
  assign read_b.stream = read_a_q[0].stream;
  assign read_b.column = slot_column_b;
  assign write         = read_a_q[WRITE_DELAY-1];

  // Readers ask for live streams and hold a request until it is granted
  logic      win_grant;
  logic      ft_grant;
  logic      win_waiting_q;
  logic      ft_waiting_q;
  hist_req_t win_req_q;
  hist_req_t ft_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_waiting_q <= 1'b0;
      ft_waiting_q  <= 1'b0;
    end else begin
      win_waiting_q <= win_hist_req.valid && !win_grant;
      ft_waiting_q  <= ft_hist_req.valid && !ft_grant;
    end
  end

  always_ff @(posedge clk) begin
    win_req_q <= win_hist_req;
    ft_req_q  <= ft_hist_req;
  end

  m_live_streams :
  assume property (@(posedge clk) !rst_n || ((!win_hist_req.valid ||
      32'(win_hist_req.stream) < NUM_STREAMS) && (!ft_hist_req.valid ||
      32'(ft_hist_req.stream) < NUM_STREAMS)));

  m_requests_held :
  assume property (@(posedge clk) !rst_n || ((!win_waiting_q || win_hist_req == win_req_q) &&
      (!ft_waiting_q || ft_hist_req == ft_req_q)));

  // Design under test
  hist_column_t hist_sched_column_a;
  hist_column_t hist_sched_column_b;
  logic         hist_win_valid;
  hist_rsp_t    hist_win_rsp;
  logic         hist_ft_valid;
  hist_rsp_t    hist_ft_rsp;

  fmg_history #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_hist_read_a      (read_a),
      .sched_hist_read_b      (read_b),
      .sched_hist_write       (write),
      .sched_hist_write_column('0),
      .sched_hist_write_time  ('0),
      .hist_sched_column_a    (hist_sched_column_a),
      .hist_sched_column_b    (hist_sched_column_b),
      .win_hist_req           (win_hist_req),
      .hist_win_grant         (win_grant),
      .hist_win_valid         (hist_win_valid),
      .hist_win_rsp           (hist_win_rsp),
      .ft_hist_req            (ft_hist_req),
      .hist_ft_grant          (ft_grant),
      .hist_ft_valid          (hist_ft_valid),
      .hist_ft_rsp            (hist_ft_rsp)
  );

  // Bank users this cycle
  logic [HIST_BANKS-1:0] read_a_bank;
  logic [HIST_BANKS-1:0] read_b_bank;
  logic [HIST_BANKS-1:0] write_bank;
  logic [HIST_BANKS-1:0] win_bank;
  logic [HIST_BANKS-1:0] ft_bank;

  always_comb begin
    read_a_bank                                    = '0;
    read_b_bank                                    = '0;
    write_bank                                     = '0;
    win_bank                                       = '0;
    ft_bank                                        = '0;
    read_a_bank[read_a.stream[HIST_BANK_W-1:0]]    = read_a.valid;
    read_b_bank[read_b.stream[HIST_BANK_W-1:0]]    = read_b.valid;
    write_bank[write.stream[HIST_BANK_W-1:0]]      = write.valid;
    win_bank[win_hist_req.stream[HIST_BANK_W-1:0]] = win_grant;
    ft_bank[ft_hist_req.stream[HIST_BANK_W-1:0]]   = ft_grant;
  end

  // Word address of a column in its bank
  function automatic logic [8:0] word_address(logic [STREAM_W-1:0] stream,
                                              logic [HIST_COL_W-1:0] column);
    return {stream[STREAM_W-1:HIST_BANK_W], column};
  endfunction

  logic [HIST_BANKS-1:0] bank_read;
  logic [HIST_BANKS-1:0] bank_read_q;

  for (genvar b = 0; b < HIST_BANKS; b++) begin : g_bank
    logic [4:0] users;
    logic       ram_enable;
    logic       ram_write;
    logic [8:0] ram_address;

    assign users = {read_a_bank[b], read_b_bank[b], write_bank[b], win_bank[b], ft_bank[b]};
    assign ram_enable = u_dut.g_bank[b].u_bank_ram.enable;
    assign ram_write = u_dut.g_bank[b].u_bank_ram.write;
    assign ram_address = 9'(u_dut.g_bank[b].u_bank_ram.address);
    assign bank_read[b] = ram_enable && !ram_write;

    // Exclusive ownership of the bank port
    a_one_access :
    assert property (@(posedge clk) !rst_n || (users & (users - 1'b1)) == '0);

    a_port_busy :
    assert property (@(posedge clk) !rst_n || ram_enable == (users != '0));

    // The slot pipeline always gets its bank
    a_slot_write :
    assert property (@(posedge clk) !rst_n || !write_bank[b] ||
        (ram_write && ram_address == word_address(
        write.stream, write.column
    )));

    a_slot_read_a :
    assert property (@(posedge clk) !rst_n || !read_a_bank[b] ||
        (!ram_write && ram_address == word_address(
        read_a.stream, read_a.column
    )));

    a_slot_read_b :
    assert property (@(posedge clk) !rst_n || !read_b_bank[b] ||
        (!ram_write && ram_address == word_address(
        read_b.stream, read_b.column
    )));

    a_reader_port :
    assert property (@(posedge clk) !rst_n || !(win_bank[b] || ft_bank[b]) || (!ram_write &&
        ram_address == (win_bank[b] ? word_address(
        win_hist_req.stream, win_hist_req.column
    ) : word_address(
        ft_hist_req.stream, ft_hist_req.column
    ))));
  end

  // Fresh read data
  // The banks do not hold read data, so each response register must load in
  // the cycle right after a read of the bank it selects.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read_q <= '0;
    end else begin
      bank_read_q <= bank_read;
    end
  end

  a_fresh_read :
  assert property (@(posedge clk) !rst_n ||
      ((!u_dut.read_a_valid_q1 || bank_read_q[u_dut.read_a_bank_q1]) &&
      (!u_dut.read_b_valid_q1 || bank_read_q[u_dut.read_b_bank_q1]) &&
      (!u_dut.win_valid_q1 || bank_read_q[u_dut.win_bank_q1]) &&
      (!u_dut.ft_valid_q1 || bank_read_q[u_dut.ft_bank_q1])));

  // Grants only for requests, answered two cycles later
  logic [HIST_READ_LATENCY-1:0] win_grant_q;
  logic [HIST_READ_LATENCY-1:0] ft_grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_grant_q <= '0;
      ft_grant_q  <= '0;
    end else begin
      win_grant_q <= {win_grant_q[HIST_READ_LATENCY-2:0], win_grant};
      ft_grant_q  <= {ft_grant_q[HIST_READ_LATENCY-2:0], ft_grant};
    end
  end

  a_grant_requested :
  assert property (@(posedge clk) !rst_n || ((!win_grant || win_hist_req.valid) &&
      (!ft_grant || ft_hist_req.valid)));

  a_response :
  assert property (@(posedge clk) !rst_n || (hist_win_valid == win_grant_q[HIST_READ_LATENCY-1] &&
      hist_ft_valid == ft_grant_q[HIST_READ_LATENCY-1]));

  // Progress: a held request waits fewer than GRANT_BOUND cycles
  logic [WAIT_W-1:0] win_wait_q;
  logic [WAIT_W-1:0] ft_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wait_q <= '0;
      ft_wait_q  <= '0;
    end else begin
      win_wait_q <= (win_hist_req.valid && !win_grant) ? win_wait_q + 1'b1 : '0;
      ft_wait_q  <= (ft_hist_req.valid && !ft_grant) ? ft_wait_q + 1'b1 : '0;
    end
  end

  a_win_progress :
  assert property (@(posedge clk) !rst_n || win_wait_q < WAIT_W'(GRANT_BOUND));

  a_ft_progress :
  assert property (@(posedge clk) !rst_n || ft_wait_q < WAIT_W'(GRANT_BOUND));

endmodule
