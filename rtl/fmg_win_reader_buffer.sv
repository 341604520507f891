// Window buffer of the window reader
//
// A launched window is read into one of two banks, a history column per
// access for a stream window or a table bin per cycle for a build, and is
// stored in the FFT's column order. A full bank is then streamed to the FFT
// through the window gain and the NCO lane, 256 samples back to back, while
// the other bank fills. A window that lost a sample to the history's
// write-back while it was read, or whose stream has moved to a new epoch,
// never reaches the FFT.
module fmg_win_reader_buffer
  import fmg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,

    // Launch from the scheduler half
    input  logic                         launch_valid,
    input  fft_tag_t                     launch_tag,
    input  logic     [             15:0] launch_start,
    input  logic     [             15:0] launch_offset,
    input  logic     [WINDOW_GAIN_W-1:0] launch_gain,
    input  logic                         launch_last,
    output logic                         launch_ready,

    // Fill result and stale discards
    output logic                      fill_done,
    output logic                      fill_evicted,
    output logic                      fill_last,
    output logic       [STREAM_W-1:0] fill_stream,
    output logic       [ EPOCH_W-1:0] fill_epoch,
    output frame_tag_t                fill_frame,
    output logic                      discard_valid,
    output logic       [STREAM_W-1:0] discard_stream,
    input  logic                      discard_ready,

    // History and table reads
    output hist_req_t             win_hist_req,
    input  logic                  hist_win_grant,
    input  logic                  hist_win_valid,
    // Only the fine-timing snapshot uses the filled bit
    /* verilator lint_off UNUSEDSIGNAL */
    input  hist_rsp_t             hist_win_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  win_ref_read,
    output logic      [BIN_W-1:0] win_ref_address,
    input  cplx16_t               ref_win_data,

    // FFT input
    output logic     win_fft_valid,
    output logic     win_fft_first,
    output logic     win_fft_inverse,
    output fft_tag_t win_fft_tag,
    output cplx16_t  win_fft_sample,

    output logic busy
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned WORDS = FFT_N / 4;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned COUNT_W = WORD_ADDR_W + 1;
  localparam int unsigned SPAN_W = 16;
  localparam logic [BIN_W-1:0] LAST_POSITION = BIN_W'(FFT_N - 1);
  // The reader clamps the window gain to 10, so a shift by more never comes
  localparam int unsigned GAIN_MAX = 10;
  localparam int unsigned SCALED_W = SAMPLE_W_MAX + GAIN_MAX;
  localparam logic signed [SAMPLE_W_MAX-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W_MAX - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W_MAX-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W_MAX - 1) {1'b0}}};

  typedef enum logic [1:0] {
    BANK_EMPTY   = 2'd0,
    BANK_FILLING = 2'd1,
    BANK_FULL    = 2'd2,
    BANK_FEEDING = 2'd3
  } bank_state_e;

  typedef enum logic [1:0] {
    FILL_IDLE    = 2'd0,
    FILL_HISTORY = 2'd1,
    FILL_TABLE   = 2'd2,
    FILL_FINISH  = 2'd3
  } fill_state_e;

  typedef struct packed {
    fft_tag_t                 tag;
    logic [SPAN_W-1:0]        offset;
    logic [WINDOW_GAIN_W-1:0] gain;
    logic                     last;
    logic                     evicted;
  } bank_info_t;

  typedef cplx16_t [3:0] word_t;

  bank_state_e                     bank_state_q       [NUM_BANKS];
  bank_info_t                      bank_info_q        [NUM_BANKS];
  logic                            fill_bank_q;
  logic                            feed_bank_q;

  fill_state_e                     fill_state_q;
  logic        [      COUNT_W-1:0] request_count_q;
  logic        [      COUNT_W-1:0] response_count_q;
  logic        [   HIST_COL_W-1:0] request_column_q;
  logic        [       SPAN_W-1:0] response_target_q;
  logic        [        BIN_W-1:0] table_position_q;
  logic                            table_valid_q1;
  logic        [        BIN_W-1:0] table_position_q1;
  cplx16_t                         table_word_q       [        3];

  logic        [       SPAN_W-1:0] distance;
  logic        [ HIST_DEPTH_W-1:0] newest_entry;
  logic                            response_evicted;
  word_t                           response_word;
  logic                            word_write_q1;
  logic        [  WORD_ADDR_W-1:0] word_address_q1;
  word_t                           word_data_q1;
  logic                            first_response_q1;
  logic        [    TIME_LO_W-1:0] first_time_lo_q1;
  logic        [       TIME_W-1:0] latest_time_q1;
  logic                            time_step_q2;
  logic        [    TIME_LO_W-1:0] time_back_q2;
  logic        [       TIME_W-1:0] latest_time_q2;
  logic                            time_step_q3;
  logic        [             32:0] time_low_q3;
  logic        [             31:0] latest_high_q3;
  logic                            table_write;
  logic        [  WORD_ADDR_W-1:0] table_word_address;
  word_t                           table_word;

  logic                            feed_active_q;
  logic        [        BIN_W-1:0] feed_position_q;
  logic                            feed_start;
  logic                            feed_discard;
  logic                            feed_stale;
  fft_tag_t                        feed_tag;
  logic        [      PHASE_W-1:0] feed_increment_q;
  logic        [       SPAN_W-1:0] feed_offset_q;
  logic        [WINDOW_GAIN_W-1:0] feed_gain_q;
  logic                            feed_valid_q1;
  logic                            feed_first_q1;
  logic        [        BIN_W-1:0] feed_position_q1;
  logic                            feed_bank_q1;
  cplx16_t                         feed_sample;
  logic                            lane_valid_q2;
  logic                            lane_first_q2;
  cplx16_t                         lane_sample_q2;
  logic        [       SPAN_W-1:0] lane_offset_q2;
  logic        [      PHASE_W-1:0] lane_increment_q2;
  logic        [WINDOW_GAIN_W-1:0] lane_gain_q2;
  logic                            lane_valid_q3;
  logic                            lane_first_q3;
  cplx16_t                         lane_sample_q3;
  logic        [       SPAN_W-1:0] lane_offset_q3;
  logic        [      PHASE_W-1:0] lane_increment_q3;
  logic        [  NCO_LATENCY-1:0] lane_first_q;
  logic        [  NCO_LATENCY-1:0] lane_busy_q;
  logic                            lane_valid;

  word_t                           bank_read_data     [NUM_BANKS];
  logic        [    NUM_BANKS-1:0] bank_enable;
  logic        [    NUM_BANKS-1:0] bank_write;
  logic        [  WORD_ADDR_W-1:0] bank_address       [NUM_BANKS];
  word_t                           bank_write_data;
  logic        [  WORD_ADDR_W-1:0] bank_write_address;
  logic                            any_write;

  function automatic logic signed [SAMPLE_W_MAX-1:0] scaled(logic signed [SAMPLE_W_MAX-1:0] value,
                                                            logic [WINDOW_GAIN_W-1:0] gain);
    logic signed [SCALED_W-1:0] wide;
    wide = SCALED_W'(value) <<< gain;
    if (wide > SCALED_W'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (wide < SCALED_W'(SAMPLE_MIN)) return SAMPLE_MIN;
    return wide[SAMPLE_W_MAX-1:0];
  endfunction

  // Launch
  assign launch_ready        = fill_state_q == FILL_IDLE && bank_state_q[fill_bank_q] == BANK_EMPTY;

  // History requests, one column per grant, in column order from the window's first sample
  assign win_hist_req.valid  = fill_state_q == FILL_HISTORY && request_count_q < COUNT_W'(WORDS);
  assign win_hist_req.stream = bank_info_q[fill_bank_q].tag.stream;
  assign win_hist_req.column = request_column_q;

  // Entry k of a column holds the sample written 64 k samples before the
  // column's newest one, so the first sample of access i sits at entry
  // (written - 1 - (start + i)) / 64 and the other three just above it.
  assign distance            = hist_win_rsp.written[SPAN_W-1:0] - response_target_q;
  assign newest_entry        = distance[HIST_COL_W+:HIST_DEPTH_W];
  assign response_evicted    = distance >= SPAN_W'(HIST_SPAN);

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      response_word[q] = hist_win_rsp.column[newest_entry-HIST_DEPTH_W'(q)].sample;
    end
  end

  // Table reads for a build, bin i + 64 q at position 4 i + q
  assign win_ref_read       = fill_state_q == FILL_TABLE;
  assign win_ref_address    = {table_position_q[1:0], table_position_q[BIN_W-1:2]};
  assign table_write        = table_valid_q1 && table_position_q1[1:0] == 2'd3;
  assign table_word_address = table_position_q1[BIN_W-1:2];
  assign table_word         = {ref_win_data, table_word_q[2], table_word_q[1], table_word_q[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state_q      <= FILL_IDLE;
      fill_bank_q       <= 1'b0;
      request_count_q   <= '0;
      response_count_q  <= '0;
      request_column_q  <= '0;
      response_target_q <= '0;
      table_position_q  <= '0;
      table_valid_q1    <= 1'b0;
      table_position_q1 <= '0;
      word_write_q1     <= 1'b0;
      word_address_q1   <= '0;
      first_response_q1 <= 1'b0;
      time_step_q2      <= 1'b0;
      time_step_q3      <= 1'b0;
      fill_done         <= 1'b0;
      fill_evicted      <= 1'b0;
      fill_last         <= 1'b0;
      fill_stream       <= '0;
      fill_epoch        <= '0;
      fill_frame        <= '0;
    end else begin
      fill_done <= 1'b0;
      unique case (fill_state_q)
        FILL_IDLE: begin
          if (launch_valid && launch_ready) begin
            fill_state_q      <= launch_tag.kind == WIN_BUILD ? FILL_TABLE : FILL_HISTORY;
            request_count_q   <= '0;
            response_count_q  <= '0;
            request_column_q  <= launch_start[HIST_COL_W-1:0];
            response_target_q <= launch_start + 1'b1;
            table_position_q  <= '0;
          end
        end
        FILL_HISTORY: begin
          if (hist_win_grant && win_hist_req.valid) begin
            request_count_q  <= request_count_q + 1'b1;
            request_column_q <= request_column_q + 1'b1;
          end
          if (hist_win_valid) begin
            response_count_q  <= response_count_q + 1'b1;
            response_target_q <= response_target_q + 1'b1;
          end
          if (word_write_q1 && word_address_q1 == WORD_ADDR_W'(WORDS - 1)) begin
            fill_state_q <= FILL_FINISH;
          end
        end
        FILL_TABLE: begin
          table_position_q <= table_position_q + 1'b1;
          if (table_position_q == LAST_POSITION) begin
            fill_state_q <= FILL_FINISH;
          end
        end
        FILL_FINISH: begin
          // Waits for the last table word and the start time
          if (!table_valid_q1 && !time_step_q2 && !time_step_q3) begin
            // An evicted window leaves its bank empty, and the next fill reuses
            // it so that the feed keeps taking banks in fill order.
            fill_state_q <= FILL_IDLE;
            fill_bank_q  <= fill_bank_q ^ !bank_info_q[fill_bank_q].evicted;
            fill_done    <= 1'b1;
            fill_evicted <= bank_info_q[fill_bank_q].evicted;
            fill_last    <= bank_info_q[fill_bank_q].last;
            fill_stream  <= bank_info_q[fill_bank_q].tag.stream;
            fill_epoch   <= bank_info_q[fill_bank_q].tag.epoch;
            fill_frame   <= bank_info_q[fill_bank_q].tag.frame_count[FRAME_TAG_W-1:0];
          end
        end
      endcase

      table_valid_q1    <= fill_state_q == FILL_TABLE;
      table_position_q1 <= table_position_q;
      word_write_q1     <= hist_win_valid && fill_state_q == FILL_HISTORY;
      if (hist_win_valid) begin
        word_address_q1 <= response_count_q[WORD_ADDR_W-1:0];
      end
      first_response_q1 <= hist_win_valid && response_count_q == '0;
      time_step_q2      <= first_response_q1;
      time_step_q3      <= time_step_q2;
    end
  end

  // Response data, table words and the start time
  always_ff @(posedge clk) begin
    if (hist_win_valid) begin
      word_data_q1     <= response_word;
      first_time_lo_q1 <= hist_win_rsp.column[newest_entry].time_lo;
      latest_time_q1   <= hist_win_rsp.latest_time;
    end
    if (table_valid_q1 && table_position_q1[1:0] != 2'd3) begin
      table_word_q[table_position_q1[1:0]] <= ref_win_data;
    end
    if (first_response_q1) begin
      time_back_q2   <= latest_time_q1[TIME_LO_W-1:0] - first_time_lo_q1;
      latest_time_q2 <= latest_time_q1;
    end
    if (time_step_q2) begin
      time_low_q3    <= {1'b0, latest_time_q2[31:0]} - 33'(time_back_q2);
      latest_high_q3 <= latest_time_q2[TIME_W-1:32];
    end
  end

  // Bank bookkeeping
  assign feed_tag = bank_info_q[feed_bank_q].tag;
  assign feed_stale   = feed_tag.kind != WIN_BUILD && feed_tag.epoch != sched_all_epoch[feed_tag.stream];
  assign feed_start = !feed_active_q && bank_state_q[feed_bank_q] == BANK_FULL && !feed_stale;
  assign feed_discard = !feed_active_q && bank_state_q[feed_bank_q] == BANK_FULL && feed_stale &&
      discard_ready;

  assign discard_valid = !feed_active_q && bank_state_q[feed_bank_q] == BANK_FULL && feed_stale;
  assign discard_stream = feed_tag.stream;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_state
    logic fill_here;
    logic feed_here;

    assign fill_here = fill_bank_q == b[0];
    assign feed_here = feed_bank_q == b[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_state_q[b] <= BANK_EMPTY;
      end else begin
        if (fill_here && fill_state_q == FILL_IDLE && launch_valid && launch_ready) begin
          bank_state_q[b] <= BANK_FILLING;
        end else if (fill_here && fill_state_q == FILL_FINISH && !table_valid_q1 && !time_step_q2 &&
                     !time_step_q3) begin
          bank_state_q[b] <= bank_info_q[b].evicted ? BANK_EMPTY : BANK_FULL;
        end else if (feed_here && feed_start) begin
          bank_state_q[b] <= BANK_FEEDING;
        end else if (feed_here && (feed_discard ||
                                   (feed_active_q && feed_position_q == LAST_POSITION))) begin
          bank_state_q[b] <= BANK_EMPTY;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_info_q[b] <= '0;
      end else begin
        if (fill_here && fill_state_q == FILL_IDLE && launch_valid && launch_ready) begin
          bank_info_q[b].tag     <= launch_tag;
          bank_info_q[b].offset  <= launch_offset;
          bank_info_q[b].gain    <= launch_gain;
          bank_info_q[b].last    <= launch_last;
          bank_info_q[b].evicted <= 1'b0;
        end
        if (fill_here && hist_win_valid && response_evicted) begin
          bank_info_q[b].evicted <= 1'b1;
        end
        if (fill_here && time_step_q3) begin
          bank_info_q[b].tag.start_time <= {
            latest_high_q3 - 32'(time_low_q3[32]), time_low_q3[31:0]
          };
        end
      end
    end
  end

  // Feed, one word every four cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active_q    <= 1'b0;
      feed_position_q  <= '0;
      feed_bank_q      <= 1'b0;
      feed_valid_q1    <= 1'b0;
      feed_first_q1    <= 1'b0;
      feed_position_q1 <= '0;
      feed_bank_q1     <= 1'b0;
      lane_valid_q2    <= 1'b0;
      lane_first_q2    <= 1'b0;
      lane_first_q     <= '0;
      lane_busy_q      <= '0;
      feed_increment_q <= '0;
      feed_offset_q    <= '0;
      feed_gain_q      <= '0;
      lane_valid_q3    <= 1'b0;
      lane_first_q3    <= 1'b0;
      win_fft_inverse  <= 1'b0;
    end else begin
      if (feed_start) begin
        feed_active_q    <= 1'b1;
        feed_position_q  <= '0;
        feed_increment_q <= feed_tag.kind == WIN_BUILD ? '0 : PHASE_W'(feed_tag.cfo) <<< 3;
        feed_offset_q    <= bank_info_q[feed_bank_q].offset;
        feed_gain_q      <= bank_info_q[feed_bank_q].gain;
        win_fft_inverse  <= feed_tag.kind == WIN_BUILD;
      end else if (feed_active_q) begin
        feed_position_q <= feed_position_q + 1'b1;
        if (feed_position_q == LAST_POSITION) begin
          feed_active_q <= 1'b0;
          feed_bank_q   <= !feed_bank_q;
        end
      end else if (feed_discard) begin
        feed_bank_q <= !feed_bank_q;
      end
      feed_valid_q1    <= feed_active_q;
      feed_first_q1    <= feed_active_q && feed_position_q == '0;
      feed_position_q1 <= feed_position_q;
      feed_bank_q1     <= feed_bank_q;
      lane_valid_q2    <= feed_valid_q1;
      lane_first_q2    <= feed_first_q1;
      lane_valid_q3    <= lane_valid_q2;
      lane_first_q3    <= lane_first_q2;
      lane_first_q     <= {lane_first_q[NCO_LATENCY-2:0], lane_first_q3};
      lane_busy_q      <= {lane_busy_q[NCO_LATENCY-2:0], lane_valid_q3};
    end
  end

  always_ff @(posedge clk) begin
    if (feed_start) begin
      win_fft_tag <= feed_tag;
    end
  end

  // Sample i + 64 q of the window sits at position 4 i + q
  assign feed_sample = bank_read_data[feed_bank_q1][feed_position_q1[1:0]];

  always_ff @(posedge clk) begin
    if (feed_valid_q1) begin
      lane_sample_q2 <= feed_sample;
      lane_offset_q2 <= feed_offset_q + SPAN_W'({feed_position_q1[1:0], feed_position_q1[BIN_W-1:2]});
      lane_increment_q2 <= feed_increment_q;
      lane_gain_q2 <= feed_gain_q;
    end
  end

  // Window gain
  always_ff @(posedge clk) begin
    if (lane_valid_q2) begin
      lane_sample_q3.re <= scaled(lane_sample_q2.re, lane_gain_q2);
      lane_sample_q3.im <= scaled(lane_sample_q2.im, lane_gain_q2);
      lane_offset_q3    <= lane_offset_q2;
      lane_increment_q3 <= lane_increment_q2;
    end
  end

  fmg_nco_lane u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (lane_valid_q3),
      .in_sample   (lane_sample_q3),
      .in_increment(lane_increment_q3),
      .in_offset   (lane_offset_q3),
      .out_valid   (lane_valid),
      .out_sample  (win_fft_sample)
  );

  assign win_fft_valid      = lane_valid;
  assign win_fft_first      = lane_first_q[NCO_LATENCY-1];

  // Banks
  assign bank_write_data    = table_write ? table_word : word_data_q1;
  assign bank_write_address = table_write ? table_word_address : word_address_q1;
  assign any_write          = table_write || word_write_q1;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic read_here;

    assign read_here       = feed_active_q && feed_bank_q == b[0] && feed_position_q[1:0] == 2'd0;
    assign bank_write[b]   = any_write && fill_bank_q == b[0];
    assign bank_enable[b]  = bank_write[b] || read_here;
    assign bank_address[b] = bank_write[b] ? bank_write_address : feed_position_q[BIN_W-1:2];

    fmg_ram_sp #(
        .WIDTH($bits(word_t)),
        .DEPTH(WORDS)
    ) u_bank (
        .clk       (clk),
        .enable    (bank_enable[b]),
        .write     (bank_write[b]),
        .address   (bank_address[b]),
        .write_data(bank_write_data),
        .read_data (bank_read_data[b])
    );
  end

  assign busy = fill_state_q != FILL_IDLE || bank_state_q[0] != BANK_EMPTY ||
      bank_state_q[1] != BANK_EMPTY || feed_valid_q1 || lane_valid_q2 || lane_valid_q3 ||
      lane_busy_q != '0 ||
      fill_done;

endmodule
