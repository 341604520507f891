// Channel estimator and equalizer unit testbench

module tb_fmg_chan_est;
  import fmg_pkg::*;

  localparam string TEST_NAME = "chan_est_unit";
  localparam int unsigned NUM_STREAMS = 16;
  localparam int unsigned N = FFT_N;
  localparam int unsigned MAX_WINDOWS = 64;
  localparam int unsigned MAX_RECORDS = 64;
  localparam int unsigned WATCHDOG_CYCLES = 60_000;

  // Bounds against the floating-point model, in output LSBs
  localparam real VALUE_RMS_LIMIT = 1.0;
  localparam real VALUE_PEAK_LIMIT = 4.0;
  localparam int PHASE_LIMIT = 4;
  localparam int FRAC_LIMIT = 1;
  localparam real REL_RELATIVE_LIMIT = 0.002;

  logic                                      clk;
  logic                                      rst_n;
  logic         [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch;
  logic                                      fft_chan_valid;
  logic                                      fft_chan_first;
  logic                                      fft_chan_last;
  logic         [    BIN_W-1:0]              fft_chan_bin;
  fft_tag_t                                  fft_chan_tag;
  cplx18_t                                   fft_chan_value;
  logic                                      chan_ref_read;
  logic         [    BIN_W-1:0]              chan_ref_address;
  cplx16_t                                   ref_chan_data;
  logic                                      chan_win_slip_valid;
  slip_t                                     chan_win_slip;
  logic                                      chan_out_valid;
  record_beat_t                              chan_out_beat;
  logic                                      chan_regs_busy;
  count_bus_t                                chan_regs_count;

  // Vectors from chan_vectors.py
  int                                        table_re            [          N];
  int                                        table_im            [          N];
  int                                        num_windows;
  fft_tag_t                                  window_tag          [MAX_WINDOWS];
  int                                        window_re           [MAX_WINDOWS] [       N];
  int                                        window_im           [MAX_WINDOWS] [       N];
  int                                        num_records;
  int                                        num_slips;
  int                                        num_stale;
  int                                        expected_stream     [MAX_RECORDS];
  int                                        expected_epoch      [MAX_RECORDS];
  int                                        expected_symbol     [MAX_RECORDS];
  logic         [   TIME_W-1:0]              expected_time       [MAX_RECORDS];
  int                                        expected_cfo        [MAX_RECORDS];
  int                                        expected_frame      [MAX_RECORDS];
  int                                        expected_frac       [MAX_RECORDS];
  int                                        expected_phase      [MAX_RECORDS];
  int                                        expected_carrier    [MAX_RECORDS] [NUM_USED];
  int                                        expected_rel        [MAX_RECORDS] [NUM_USED];
  real                                       expected_re         [MAX_RECORDS] [NUM_USED];
  real                                       expected_im         [MAX_RECORDS] [NUM_USED];
  slip_t                                     expected_slip       [MAX_WINDOWS];

  // Observed
  int                                        records_seen = 0;
  int                                        beat_in_record = -1;
  int                                        slips_seen = 0;
  int                                        stale_counted = 0;
  int                                        errors = 0;
  longint                                    values_checked = 0;
  real                                       square_sum = 0.0;
  real                                       peak_error = 0.0;
  longint                                    cycle = 0;

  fmg_chan_est #(
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_all_epoch    (sched_all_epoch),
      .fft_chan_valid     (fft_chan_valid),
      .fft_chan_first     (fft_chan_first),
      .fft_chan_last      (fft_chan_last),
      .fft_chan_bin       (fft_chan_bin),
      .fft_chan_tag       (fft_chan_tag),
      .fft_chan_value     (fft_chan_value),
      .chan_ref_read      (chan_ref_read),
      .chan_ref_address   (chan_ref_address),
      .ref_chan_data      (ref_chan_data),
      .chan_win_slip_valid(chan_win_slip_valid),
      .chan_win_slip      (chan_win_slip),
      .chan_out_valid     (chan_out_valid),
      .chan_out_beat      (chan_out_beat),
      .chan_regs_busy     (chan_regs_busy),
      .chan_regs_count    (chan_regs_count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
    end
  end

  // Reference table, read data one cycle after the read
  always_ff @(posedge clk) begin
    if (chan_ref_read) begin
      ref_chan_data.re <= 16'(table_re[chan_ref_address]);
      ref_chan_data.im <= 16'(table_im[chan_ref_address]);
    end
  end

  task automatic fail(string reason);
    $display("FAIL: %s %s", TEST_NAME, reason);
    $fatal(1);
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 20) begin
        $display("mismatch: %s", what);
      end
    end
  endtask

  task automatic load_vectors(string directory);
    int handle;
    int count;
    int stream;
    int epoch;
    int kind;
    int symbol;
    logic [TIME_W-1:0] start_time;
    int cfo;
    int frame_count;
    int later;

    handle = $fopen({directory, "/chan_windows.txt"}, "r");
    if (handle == 0) fail("cannot open chan_windows.txt");
    void'($fscanf(handle, "%d", count));
    sched_all_epoch = '0;
    for (int i = 0; i < count; i++) begin
      void'($fscanf(handle, "%d %d", stream, epoch));
      sched_all_epoch[stream] = EPOCH_W'(epoch);
    end
    for (int b = 0; b < N; b++) begin
      void'($fscanf(handle, "%d %d", table_re[b], table_im[b]));
    end
    void'($fscanf(handle, "%d", num_windows));
    for (int w = 0; w < num_windows; w++) begin
      void'($fscanf(
          handle, "%d %d %d %d %h %d %d", kind, stream, epoch, symbol, start_time, cfo, frame_count
      ));
      window_tag[w] = '{
          stream: STREAM_W'(stream),
          epoch: EPOCH_W'(epoch),
          kind: window_kind_e'(kind),
          symbol: SYMBOL_INDEX_W'(symbol),
          start_time: start_time,
          cfo: CFO_W'(cfo),
          frame_count: FRAME_COUNT_W'(frame_count)
      };
      for (int b = 0; b < N; b++) begin
        void'($fscanf(handle, "%d %d", window_re[w][b], window_im[w][b]));
      end
    end
    $fclose(handle);

    handle = $fopen({directory, "/chan_expected.txt"}, "r");
    if (handle == 0) fail("cannot open chan_expected.txt");
    void'($fscanf(handle, "%d %d %d", num_records, num_slips, num_stale));
    for (int r = 0; r < num_records; r++) begin
      void'($fscanf(
          handle,
          "%d %d %d %h %d %d %d %d",
          expected_stream[r],
          expected_epoch[r],
          expected_symbol[r],
          expected_time[r],
          expected_cfo[r],
          expected_frame[r],
          expected_frac[r],
          expected_phase[r]
      ));
      for (int c = 0; c < NUM_USED; c++) begin
        int rounded_re;
        int rounded_im;
        void'($fscanf(
            handle,
            "%d %d %d %d %f %f",
            expected_carrier[r][c],
            expected_rel[r][c],
            rounded_re,
            rounded_im,
            expected_re[r][c],
            expected_im[r][c]
        ));
      end
    end
    for (int s = 0; s < num_slips; s++) begin
      void'($fscanf(handle, "%d %d %d %d %d", stream, epoch, frame_count, symbol, later));
      expected_slip[s] = '{
          stream: STREAM_W'(stream),
          epoch: EPOCH_W'(epoch),
          frame: FRAME_TAG_W'(frame_count),
          symbol: SYMBOL_INDEX_W'(symbol),
          later: later[0]
      };
    end
    $fclose(handle);
  endtask

  // FFT output, one bin a cycle. Windows mostly run back to back, with a
  // few idle cycles after every fifth one. A run can stop after a number of
  // bins, and can release the reset in the cycle of its first bin.
  task automatic drive_windows(int stop_after, bit release_reset);
    int driven = 0;
    for (int w = 0; w < num_windows; w++) begin
      for (int b = 0; b < N; b++) begin
        @(negedge clk);
        if (release_reset) rst_n = 1'b1;
        release_reset     = 1'b0;
        fft_chan_valid    = 1'b1;
        fft_chan_first    = (b == 0);
        fft_chan_last     = (b == N - 1);
        fft_chan_bin      = BIN_W'(b);
        fft_chan_tag      = window_tag[w];
        fft_chan_value.re = FFT_OUT_W'(window_re[w][b]);
        fft_chan_value.im = FFT_OUT_W'(window_im[w][b]);
        driven++;
        if (driven == stop_after) return;
      end
      if (w % 5 == 4) begin
        @(negedge clk);
        fft_chan_valid = 1'b0;
        repeat (3) @(negedge clk);
      end
    end
    @(negedge clk);
    fft_chan_valid = 1'b0;
    fft_chan_first = 1'b0;
    fft_chan_last  = 1'b0;
  endtask

  // Reset in mid-traffic, then forget what was seen before it
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n          = 1'b0;
    fft_chan_valid = 1'b0;
    fft_chan_first = 1'b0;
    fft_chan_last  = 1'b0;
    repeat (3) @(negedge clk);
    if (chan_out_valid || chan_win_slip_valid || chan_regs_busy) fail("active in reset");
    records_seen   = 0;
    beat_in_record = -1;
    slips_seen     = 0;
    stale_counted  = 0;
    values_checked = 0;
    square_sum     = 0.0;
    peak_error     = 0.0;
  endtask

  // Records
  function automatic int wrap16(int value);
    return ((value + 32768) % 65536 + 65536) % 65536 - 32768;
  endfunction

  always @(posedge clk) begin
    if (rst_n && chan_out_valid) begin
      if (chan_out_beat.kind == REC_SYMBOL) begin
        symbol_header_t header;
        int r;
        header = symbol_header_t'(chan_out_beat.data);
        r = records_seen;
        if (beat_in_record != -1) check(0, "header inside a record");
        if (r >= num_records) begin
          check(0, "more records than expected");
        end else begin
          check(chan_out_beat.stream == STREAM_W'(expected_stream[r]), "record stream");
          check(chan_out_beat.epoch == EPOCH_W'(expected_epoch[r]), "record epoch");
          check(!chan_out_beat.last, "last on a header");
          check(header.symbol == SYMBOL_INDEX_W'(expected_symbol[r]), "symbol index");
          check(header.start_time == expected_time[r], "start time");
          check(header.cfo == CFO_W'(expected_cfo[r]), "cfo");
          check(header.frame_count == FRAME_COUNT_W'(expected_frame[r]), "frame count");
          check(
              int'(header.frac) - expected_frac[r] <= FRAC_LIMIT
                && expected_frac[r] - int'(header.frac) <= FRAC_LIMIT,
              $sformatf("frac %0d against %0d", header.frac, expected_frac[r]));
          check(wrap16(int'(header.common_phase) - expected_phase[r]) <= PHASE_LIMIT && wrap16(
                expected_phase[r] - int'(header.common_phase)) <= PHASE_LIMIT, $sformatf(
                "common phase %0d against %0d", header.common_phase, expected_phase[r]));
        end
        beat_in_record = 0;
      end else if (chan_out_beat.kind == REC_DATA) begin
        data_beat_t beat;
        int r;
        beat = data_beat_t'(chan_out_beat.data);
        r = records_seen;
        if (beat_in_record < 0 || r >= num_records) begin
          check(0, "data beat outside a record");
        end else begin
          check(chan_out_beat.stream == STREAM_W'(expected_stream[r]), "data stream");
          check(chan_out_beat.last == (beat_in_record == NUM_USED / 2 - 1), "last flag");
          check_carrier(r, 2 * beat_in_record, beat.lower);
          check_carrier(r, 2 * beat_in_record + 1, beat.upper);
          beat_in_record++;
          if (chan_out_beat.last) begin
            records_seen++;
            beat_in_record = -1;
          end
        end
      end else begin
        check(0, "unexpected record kind");
      end
    end
  end

  task automatic check_carrier(int r, int c, carrier_out_t carrier);
    real error_re;
    real error_im;
    real rel_limit;
    check(int'(carrier.carrier) == expected_carrier[r][c], $sformatf(
          "carrier %0d against %0d", carrier.carrier, expected_carrier[r][c]));
    check(carrier.reserved == '0, "reserved bits");
    rel_limit = 1.0 + REL_RELATIVE_LIMIT * real'(expected_rel[r][c]);
    check(
        real'(int'(carrier.reliability) - expected_rel[r][c]) <= rel_limit
          && real'(expected_rel[r][c] - int'(carrier.reliability)) <= rel_limit,
        $sformatf(
        "record %0d carrier %0d reliability %0d against %0d",
        r,
        c,
        carrier.reliability,
        expected_rel[r][c]
        ));
    error_re = real'(carrier.value.re) - expected_re[r][c];
    error_im = real'(carrier.value.im) - expected_im[r][c];
    square_sum += error_re * error_re + error_im * error_im;
    values_checked += 2;
    if (error_re < 0) error_re = -error_re;
    if (error_im < 0) error_im = -error_im;
    if (error_re > peak_error) peak_error = error_re;
    if (error_im > peak_error) peak_error = error_im;
  endtask

  // Slips and counters
  always @(posedge clk) begin
    if (rst_n) begin
      if (chan_win_slip_valid) begin
        if (slips_seen >= num_slips) begin
          check(0, "unexpected slip");
        end else begin
          check(chan_win_slip == expected_slip[slips_seen], $sformatf(
                "slip %p against %p", chan_win_slip, expected_slip[slips_seen]));
        end
        slips_seen++;
      end
      if (chan_regs_count[CNT_STALE].valid) stale_counted++;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (i != int'(CNT_STALE)) begin
          check(!chan_regs_count[i].valid, "counter this unit does not own");
        end
      end
    end
  end

  initial begin
    string directory;
    real   rms;
    if (!$value$plusargs("vectors=%s", directory)) directory = "build/sym/chan";
    fft_chan_valid = 1'b0;
    fft_chan_first = 1'b0;
    fft_chan_last  = 1'b0;
    fft_chan_bin   = '0;
    fft_chan_tag   = '0;
    fft_chan_value = '0;
    rst_n          = 1'b0;
    load_vectors(directory);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (chan_regs_busy) fail("busy after reset");
    drive_windows(3 * N + 100, 1'b0);
    reset_in_traffic();
    drive_windows(-1, 1'b1);
    do @(negedge clk); while (chan_regs_busy);
    repeat (20) @(negedge clk);

    check(records_seen == num_records, $sformatf("%0d records of %0d", records_seen, num_records));
    check(slips_seen == num_slips, $sformatf("%0d slips of %0d", slips_seen, num_slips));
    check(stale_counted == num_stale, "CNT_STALE events");
    rms = (values_checked > 0) ? $sqrt(square_sum / real'(values_checked)) : 0.0;
    $display("values %0d, error rms %.3f LSB, peak %.3f LSB", values_checked, rms, peak_error);
    check(values_checked == 2 * NUM_USED * num_records, "values checked");
    check(rms <= VALUE_RMS_LIMIT, "value error rms");
    check(peak_error <= VALUE_PEAK_LIMIT, "value error peak");
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    $display("PASS: %s", TEST_NAME);
    $finish;
  end

endmodule
