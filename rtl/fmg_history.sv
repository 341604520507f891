// Per-stream sample history in eight single-port banks
//
// Each stream keeps its last 1,024 samples as 64 columns of 16 entries, and
// bank (stream mod 8) holds the columns of every eighth stream. The slot
// pipeline owns a bank in the cycles it reads or writes it, and the window
// reader and the fine-timing engine are granted the remaining cycles, with
// priority alternating when both want one bank. Every read answers two cycles
// after its access together with the stream's write count and latest time.
module fmg_history
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned SAMPLE_W = 16
) (
    input logic clk,
    input logic rst_n,

    input  hist_addr_t                sched_hist_read_a,
    input  hist_addr_t                sched_hist_read_b,
    input  hist_addr_t                sched_hist_write,
    input  hist_column_t              sched_hist_write_column,
    input  logic         [TIME_W-1:0] sched_hist_write_time,
    output hist_column_t              hist_sched_column_a,
    output hist_column_t              hist_sched_column_b,

    input  hist_req_t win_hist_req,
    output logic      hist_win_grant,
    output logic      hist_win_valid,
    output hist_rsp_t hist_win_rsp,

    input  hist_req_t ft_hist_req,
    output logic      hist_ft_grant,
    output logic      hist_ft_valid,
    output hist_rsp_t hist_ft_rsp
);

  localparam int unsigned NUM_BANKS = (NUM_STREAMS < HIST_BANKS) ? NUM_STREAMS : HIST_BANKS;
  localparam int unsigned STREAMS_PER_BANK = (NUM_STREAMS + HIST_BANKS - 1) / HIST_BANKS;
  localparam int unsigned BANK_WORDS = HIST_COLS * STREAMS_PER_BANK;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned DROP_W = SAMPLE_W_MAX - SAMPLE_W;

  typedef struct packed {
    logic [SAMPLE_W-1:0]  im;
    logic [SAMPLE_W-1:0]  re;
    logic [TIME_LO_W-1:0] time_lo;
    logic [CYCLE_W-1:0]   arrival;
  } stored_entry_t;

  typedef stored_entry_t [HIST_DEPTH-1:0] stored_column_t;

  localparam int unsigned WORD_W = $bits(stored_column_t);

  function automatic stored_column_t pack_column(hist_column_t column);
    stored_column_t word;
    for (int j = 0; j < HIST_DEPTH; j++) begin
      word[j].im      = column[j].sample.im[SAMPLE_W_MAX-1-:SAMPLE_W];
      word[j].re      = column[j].sample.re[SAMPLE_W_MAX-1-:SAMPLE_W];
      word[j].time_lo = column[j].time_lo;
      word[j].arrival = column[j].arrival;
    end
    return word;
  endfunction

  function automatic hist_column_t unpack_column(stored_column_t word);
    hist_column_t column;
    for (int j = 0; j < HIST_DEPTH; j++) begin
      column[j].sample.im = $signed(SAMPLE_W_MAX'(word[j].im) << DROP_W);
      column[j].sample.re = $signed(SAMPLE_W_MAX'(word[j].re) << DROP_W);
      column[j].time_lo   = word[j].time_lo;
      column[j].arrival   = word[j].arrival;
    end
    return column;
  endfunction

  // Bank occupancy by the slot pipeline
  //
  // In one cycle the slot pipeline reads A for stream s, B for stream s - 1
  // and writes for stream s - 4, which always fall in three different banks.
  logic [HIST_BANKS-1:0] slot_read_a_bank;
  logic [HIST_BANKS-1:0] slot_read_b_bank;
  logic [HIST_BANKS-1:0] slot_write_bank;
  logic [HIST_BANKS-1:0] slot_busy_bank;

  always_comb begin
    slot_read_a_bank = '0;
    slot_read_b_bank = '0;
    slot_write_bank = '0;
    slot_read_a_bank[sched_hist_read_a.stream[HIST_BANK_W-1:0]] = sched_hist_read_a.valid;
    slot_read_b_bank[sched_hist_read_b.stream[HIST_BANK_W-1:0]] = sched_hist_read_b.valid;
    slot_write_bank[sched_hist_write.stream[HIST_BANK_W-1:0]] = sched_hist_write.valid;
  end

  assign slot_busy_bank = slot_read_a_bank | slot_read_b_bank | slot_write_bank;

  // Reader grants
  logic [HIST_BANK_W-1:0] win_bank;
  logic [HIST_BANK_W-1:0] ft_bank;
  logic                   win_bank_free;
  logic                   ft_bank_free;
  logic                   readers_collide;
  logic                   prefer_ft_q;

  assign win_bank        = win_hist_req.stream[HIST_BANK_W-1:0];
  assign ft_bank         = ft_hist_req.stream[HIST_BANK_W-1:0];
  assign win_bank_free   = win_hist_req.valid && !slot_busy_bank[win_bank];
  assign ft_bank_free    = ft_hist_req.valid && !slot_busy_bank[ft_bank];
  assign readers_collide = win_bank_free && ft_bank_free && (win_bank == ft_bank);
  assign hist_win_grant  = win_bank_free && !(readers_collide && prefer_ft_q);
  assign hist_ft_grant   = ft_bank_free && !(readers_collide && !prefer_ft_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_ft_q <= 1'b0;
    end else if (readers_collide) begin
      prefer_ft_q <= !prefer_ft_q;
    end
  end

  // Banks
  stored_column_t                   slot_write_word;
  stored_column_t                   bank_read_word  [NUM_BANKS];
  logic           [BANK_ADDR_W-1:0] read_a_address;
  logic           [BANK_ADDR_W-1:0] read_b_address;
  logic           [BANK_ADDR_W-1:0] write_address;
  logic           [BANK_ADDR_W-1:0] win_address;
  logic           [BANK_ADDR_W-1:0] ft_address;

  assign slot_write_word = pack_column(sched_hist_write_column);
  assign read_a_address = BANK_ADDR_W'({
    sched_hist_read_a.stream[STREAM_W-1:HIST_BANK_W], sched_hist_read_a.column
  });
  assign read_b_address = BANK_ADDR_W'({
    sched_hist_read_b.stream[STREAM_W-1:HIST_BANK_W], sched_hist_read_b.column
  });
  assign write_address = BANK_ADDR_W'({
    sched_hist_write.stream[STREAM_W-1:HIST_BANK_W], sched_hist_write.column
  });
  assign win_address = BANK_ADDR_W'({
    win_hist_req.stream[STREAM_W-1:HIST_BANK_W], win_hist_req.column
  });
  assign ft_address = BANK_ADDR_W'({
    ft_hist_req.stream[STREAM_W-1:HIST_BANK_W], ft_hist_req.column
  });

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic                   win_here;
    logic                   ft_here;
    logic                   bank_enable;
    logic [BANK_ADDR_W-1:0] bank_address;

    assign win_here = hist_win_grant && (win_bank == HIST_BANK_W'(b));
    assign ft_here = hist_ft_grant && (ft_bank == HIST_BANK_W'(b));
    assign bank_enable = slot_busy_bank[b] || win_here || ft_here;

    always_comb begin
      if (slot_write_bank[b]) begin
        bank_address = write_address;
      end else if (slot_read_a_bank[b]) begin
        bank_address = read_a_address;
      end else if (slot_read_b_bank[b]) begin
        bank_address = read_b_address;
      end else if (win_here) begin
        bank_address = win_address;
      end else begin
        bank_address = ft_address;
      end
    end

    fmg_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_bank_ram (
        .clk       (clk),
        .enable    (bank_enable),
        .write     (slot_write_bank[b]),
        .address   (bank_address),
        .write_data(slot_write_word),
        .read_data (bank_read_word[b])
    );
  end

  // Write count and latest time per stream
  //
  // Both step with the write-back, so a reader that gets column A between the
  // slot's read and its write-back sees the old word with the matching count.
  //
  // A stream is filled once it has written HIST_SPAN samples since reset.
  // Until then an index with its top bit set precedes the stream's first
  // sample, and its entry still holds whatever the RAM held before.
  logic [INDEX_W-1:0] written_q    [NUM_SLOTS];
  logic               filled_q     [NUM_SLOTS];
  logic [ TIME_W-1:0] latest_time_q[NUM_SLOTS];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_stream
    if (s < NUM_STREAMS) begin : g_live
      logic write_here;

      assign write_here = sched_hist_write.valid && (sched_hist_write.stream == STREAM_W'(s));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q[s]     <= '0;
          filled_q[s]      <= 1'b0;
          latest_time_q[s] <= '0;
        end else if (write_here) begin
          written_q[s]     <= written_q[s] + 1'b1;
          latest_time_q[s] <= sched_hist_write_time;
          if (&written_q[s][HIST_COL_W+HIST_DEPTH_W-1:0]) begin
            filled_q[s] <= 1'b1;
          end
        end
      end
    end else begin : g_absent
      assign written_q[s]     = '0;
      assign filled_q[s]      = 1'b0;
      assign latest_time_q[s] = '0;
    end
  end

  // Read response pipeline
  logic                   read_a_valid_q1;
  logic                   read_b_valid_q1;
  logic                   win_valid_q1;
  logic                   ft_valid_q1;
  logic [HIST_BANK_W-1:0] read_a_bank_q1;
  logic [HIST_BANK_W-1:0] read_b_bank_q1;
  logic [HIST_BANK_W-1:0] win_bank_q1;
  logic [HIST_BANK_W-1:0] ft_bank_q1;
  logic [    INDEX_W-1:0] win_written_q1;
  logic                   win_filled_q1;
  logic [     TIME_W-1:0] win_latest_q1;
  logic [    INDEX_W-1:0] ft_written_q1;
  logic                   ft_filled_q1;
  logic [     TIME_W-1:0] ft_latest_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_a_valid_q1 <= 1'b0;
      read_b_valid_q1 <= 1'b0;
      win_valid_q1    <= 1'b0;
      ft_valid_q1     <= 1'b0;
      hist_win_valid  <= 1'b0;
      hist_ft_valid   <= 1'b0;
    end else begin
      read_a_valid_q1 <= sched_hist_read_a.valid;
      read_b_valid_q1 <= sched_hist_read_b.valid;
      win_valid_q1    <= hist_win_grant;
      ft_valid_q1     <= hist_ft_grant;
      hist_win_valid  <= win_valid_q1;
      hist_ft_valid   <= ft_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_hist_read_a.valid) begin
      read_a_bank_q1 <= sched_hist_read_a.stream[HIST_BANK_W-1:0];
    end
    if (sched_hist_read_b.valid) begin
      read_b_bank_q1 <= sched_hist_read_b.stream[HIST_BANK_W-1:0];
    end
    if (hist_win_grant) begin
      win_bank_q1    <= win_bank;
      win_written_q1 <= written_q[win_hist_req.stream];
      win_filled_q1  <= filled_q[win_hist_req.stream];
      win_latest_q1  <= latest_time_q[win_hist_req.stream];
    end
    if (hist_ft_grant) begin
      ft_bank_q1    <= ft_bank;
      ft_written_q1 <= written_q[ft_hist_req.stream];
      ft_filled_q1  <= filled_q[ft_hist_req.stream];
      ft_latest_q1  <= latest_time_q[ft_hist_req.stream];
    end
  end

  function automatic stored_column_t select_bank(stored_column_t words[NUM_BANKS],
                                                 logic [HIST_BANK_W-1:0] bank);
    stored_column_t word;
    word = words[0];
    for (int b = 1; b < NUM_BANKS; b++) begin
      if (bank == HIST_BANK_W'(b)) begin
        word = words[b];
      end
    end
    return word;
  endfunction

  always_ff @(posedge clk) begin
    if (read_a_valid_q1) begin
      hist_sched_column_a <= unpack_column(select_bank(bank_read_word, read_a_bank_q1));
    end
    if (read_b_valid_q1) begin
      hist_sched_column_b <= unpack_column(select_bank(bank_read_word, read_b_bank_q1));
    end
    if (win_valid_q1) begin
      hist_win_rsp.column      <= unpack_column(select_bank(bank_read_word, win_bank_q1));
      hist_win_rsp.written     <= win_written_q1;
      hist_win_rsp.filled      <= win_filled_q1;
      hist_win_rsp.latest_time <= win_latest_q1;
    end
    if (ft_valid_q1) begin
      hist_ft_rsp.column      <= unpack_column(select_bank(bank_read_word, ft_bank_q1));
      hist_ft_rsp.written     <= ft_written_q1;
      hist_ft_rsp.filled      <= ft_filled_q1;
      hist_ft_rsp.latest_time <= ft_latest_q1;
    end
  end

endmodule
