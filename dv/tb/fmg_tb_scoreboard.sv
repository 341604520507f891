// Record scoreboard against the model's expected records
module fmg_tb_scoreboard
  import fmg_pkg::*;
  import fmg_tb_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32
) ();

  localparam real PEAK_MARGIN_MIN = 1.0 / 1024.0;
  localparam real ARRIVAL_MARGIN_MIN = 1.0 / 256.0;
  localparam longint unsigned EXTRA_FRAME_REACH = 150_000;
  // FRAMEs of one stream that can wait at once
  localparam int unsigned FRAME_QUEUE_DEPTH = 4;

  typedef struct {
    int unsigned     frame;
    logic [63:0]     start_time;
    longint unsigned start_index;
    int              frac;
    int              cfo;
    logic [7:0]      quality;
    longint unsigned release_cycle;
    real             peak_margin;
    real             arrival_margin;
    bit              settled;
    bit              low_ambiguous;
    bit              lost;
    int unsigned     first_symbol;
    int unsigned     num_symbols;
    int unsigned     cp;
  } exp_frame_t;

  typedef struct {
    int unsigned symbol;
    logic [63:0] start_time;
    int          frac;
    real         delta;
    int          cfo;
    int          phase;
    bit [1:0]    ambiguous;
    logic [63:0] alternate_time;
    int unsigned first_carrier;
    int unsigned num_carriers;
  } exp_symbol_t;

  typedef struct {
    int  k;
    int  re;
    int  im;
    real rel;
    real power;
  } exp_carrier_t;

  // Cycles in which a stream may lose a frame (reset, restart)
  typedef struct {
    longint unsigned from;
    longint unsigned to;
  } disturbance_t;

  exp_frame_t      exp_frames                  [NUM_SLOTS] [$];
  exp_symbol_t     exp_symbols                 [NUM_SLOTS] [$];
  exp_carrier_t    exp_carriers                [NUM_SLOTS] [$];
  int unsigned     truth_cp                    [NUM_SLOTS] [int unsigned];
  disturbance_t    disturbances                [NUM_SLOTS] [$];

  // Case cycle zero in testbench cycles
  longint unsigned case_base = 0;

  // End of the frame an extra FRAME occupies the stream with, in sample positions
  longint          busy_until                  [NUM_SLOTS];

  // Off for a stream that lost samples, whose log positions are then not its indices
  bit              check_own_latency           [NUM_SLOTS];

  // Every decision of the case is due before it is ready
  bit              late_expected = 1'b0;

  // The frame after a restart inside a burst must be found
  bit              strict_after_restart = 1'b0;

  // Every window of a frame found at the model's start must be the model's window
  bit              exact_windows = 1'b0;

  // Restarts that can discard a found frame's pending FRAME header, so the frame
  // count may run ahead of the FRAME records by one for each
  longint unsigned header_drops                [NUM_SLOTS] [$];

  // Release cycle of every FRAME record whose latency was checked, by record
  longint unsigned frame_due                   [NUM_SLOTS] [int unsigned];

  // Results
  int unsigned     frames_matched = 0;
  int unsigned     frames_optional_missed = 0;
  int unsigned     frames_extra = 0;
  int unsigned     frames_cut = 0;
  int unsigned     starts_unbounded = 0;
  int unsigned     symbols_compared = 0;
  int unsigned     symbols_other_window = 0;
  int unsigned     symbols_alternate = 0;
  int unsigned     symbols_ambiguous = 0;
  int unsigned     lows_ambiguous = 0;
  int unsigned     symbols_missing             [NUM_SLOTS];
  int unsigned     frames_replaced             [NUM_SLOTS];
  int unsigned     frames_held_over = 0;
  int unsigned     order_pairs_checked = 0;
  int unsigned     latency_checked = 0;
  int unsigned     start_error_max = 0;
  int unsigned     cfo_error_max = 0;
  real             carrier_rms_max = 0.0;
  real             carrier_rms_stream          [NUM_SLOTS];
  real             carrier_peak_stream         [NUM_SLOTS];

  initial begin
    late_expected = $test$plusargs("late_expected");
    exact_windows = $test$plusargs("exact_windows");
    foreach (carrier_rms_stream[s]) carrier_rms_stream[s] = 0.0;
    foreach (carrier_peak_stream[s]) carrier_peak_stream[s] = 0.0;
    foreach (symbols_missing[s]) symbols_missing[s] = 0;
    foreach (frames_replaced[s]) frames_replaced[s] = 0;
    foreach (check_own_latency[s]) check_own_latency[s] = 1'b1;
    foreach (busy_until[s]) busy_until[s] = -1;
  end

  // Loading

  function automatic int load_truth(string path);
    int fd;
    int code;
    int unsigned tid;
    int unsigned frame;
    longint unsigned start_index;
    logic [63:0] start_time;
    int unsigned cp;
    int unsigned spread;
    string cfo;
    string snr;
    int lines = 0;

    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    forever begin
      code = $fscanf(fd, "%d %d %d %h %d %d %s %s\n", tid, frame, start_index, start_time, cp,
                     spread, cfo, snr);
      if (code != 8) break;
      if (tid < NUM_SLOTS) truth_cp[tid][frame] = cp;
      lines++;
    end
    $fclose(fd);
    return lines;
  endfunction

  function automatic int load_expected(string path);
    int fd;
    int code;
    string line;
    string kind;
    int unsigned tid;
    int unsigned number;
    int unsigned frame;
    logic [63:0] stamp;
    longint unsigned index;
    real frac;
    real delta;
    real cfo;
    real phase;
    int unsigned quality;
    longint unsigned release_cycle;
    real peak_margin;
    real arrival_margin;
    int unsigned settled;
    int unsigned ambiguous;
    int unsigned lost;
    logic [63:0] alternate;
    int k;
    real re;
    real im;
    real rel;
    real power;
    int lines = 0;

    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    forever begin
      if ($fgets(line, fd) == 0) break;
      code = $sscanf(line, "%s", kind);
      if (code != 1) continue;
      lines++;
      if (kind == "FRAME") begin
        automatic exp_frame_t f;
        code = $sscanf(
            line,
            "FRAME %d %d %h %d %e %e %d %d %e %e %d %d %d",
            tid,
            number,
            stamp,
            index,
            frac,
            cfo,
            quality,
            release_cycle,
            peak_margin,
            arrival_margin,
            settled,
            ambiguous,
            lost
        );
        if (code != 13 || tid >= NUM_SLOTS) begin
          error($sformatf("bad FRAME line in %s: %s", path, line));
          continue;
        end
        f.frame = number;
        f.start_time = stamp;
        f.start_index = index;
        f.frac = real_to_lsb(frac, 128.0);
        f.cfo = real_to_lsb(cfo, 8192.0);
        f.quality = 8'(quality);
        f.release_cycle = release_cycle;
        f.peak_margin = peak_margin;
        f.arrival_margin = arrival_margin;
        f.settled = settled != 0;
        f.low_ambiguous = ambiguous != 0;
        f.lost = lost != 0;
        f.first_symbol = exp_symbols[tid].size();
        f.num_symbols = 0;
        f.cp = truth_cp[tid].exists(number) ? truth_cp[tid][number] : 0;
        exp_frames[tid].push_back(f);
      end else if (kind == "SYMBOL") begin
        automatic exp_symbol_t y;
        code = $sscanf(
            line,
            "SYMBOL %d %d %h %d %e %e %e %d %d %h",
            tid,
            number,
            stamp,
            index,
            frac,
            cfo,
            phase,
            frame,
            ambiguous,
            alternate
        );
        // Older case files have no alternate window time and no unrounded delta.
        // The delta is read apart, because Verilator's $sscanf gives -1 for the
        // whole line when the input ends before the last conversion.
        if (code == 9) alternate = stamp;
        delta = frac;
        if (code == 10)
          void'($sscanf(line, "SYMBOL %*d %*d %*h %*d %*e %*e %*e %*d %*d %*h %e", delta));
        if (code < 9 || tid >= NUM_SLOTS || exp_frames[tid].size() == 0 ||
            exp_frames[tid][$].frame != frame) begin
          error($sformatf("bad SYMBOL line in %s: %s", path, line));
          continue;
        end
        y.symbol = number;
        y.start_time = stamp;
        y.frac = real_to_lsb(frac, 128.0);
        y.delta = delta;
        y.cfo = real_to_lsb(cfo, 8192.0);
        y.phase = real_to_lsb(phase, 32768.0 / PI);
        y.ambiguous = 2'(ambiguous);
        y.alternate_time = alternate;
        y.first_carrier = exp_carriers[tid].size();
        y.num_carriers = 0;
        exp_symbols[tid].push_back(y);
        exp_frames[tid][$].num_symbols++;
      end else if (kind == "SC") begin
        automatic exp_carrier_t c;
        code = $sscanf(line, "SC %d %d %d %e %e %e", tid, number, k, re, im, rel);
        // A six-field line scanned for seven fields gives -1 here, not 6
        if ($sscanf(line, "SC %d %d %d %e %e %e %e", tid, number, k, re, im, rel, power) != 7)
          power = 1.0;
        if (code != 6 || tid >= NUM_SLOTS || exp_symbols[tid].size() == 0) begin
          error($sformatf("bad SC line in %s: %s", path, line));
          continue;
        end
        c.k = k;
        c.re = real_to_lsb(re, 8192.0);
        c.im = real_to_lsb(im, 8192.0);
        c.rel = rel * 16.0;
        c.power = power;
        exp_carriers[tid].push_back(c);
        exp_symbols[tid][$].num_carriers++;
      end else begin
        error($sformatf("unknown line in %s: %s", path, line));
      end
    end
    $fclose(fd);
    return lines;
  endfunction

  function automatic void add_disturbance(int unsigned stream, longint unsigned from,
                                          longint unsigned to);
    disturbance_t d;
    d.from = from;
    d.to   = to;
    disturbances[stream].push_back(d);
  endfunction

  function automatic void add_header_drop(int unsigned stream, longint unsigned from);
    header_drops[stream].push_back(from);
  endfunction

  function automatic int unsigned header_drops_before(int unsigned stream, longint unsigned limit);
    int unsigned count = 0;
    foreach (header_drops[stream][i]) if (header_drops[stream][i] < limit) count++;
    return count;
  endfunction

  function automatic int unsigned expected_frames(int unsigned stream);
    return exp_frames[stream].size();
  endfunction

  // Helpers

  function automatic longint unsigned abs_diff(longint a, longint b);
    return a > b ? a - b : b - a;
  endfunction

  // A frame is optional when a disturbance falls between its first sample and its last record
  function automatic bit frame_optional(int unsigned stream, exp_frame_t f, int unsigned symbols,
                                        longint unsigned drain);
    longint position = position_of_time(stream, f.start_time);
    longint last;
    longint unsigned first_cycle;
    longint unsigned last_cycle;

    if (!f.settled || position < 0) return 1'b1;
    if (disturbances[stream].size() == 0) return 1'b0;
    last = position + longint'((symbols + 2) * (SYMBOL_LENGTH + f.cp) + f.cp);
    first_cycle = sent_cycle[stream][position];
    if (last >= longint'(sent_cycle[stream].size())) last_cycle = sent_cycle[stream][$] + drain;
    else last_cycle = sent_cycle[stream][last] + drain;
    foreach (disturbances[stream][i])
    if (disturbances[stream][i].from <= last_cycle && disturbances[stream][i].to >= first_cycle)
      return 1'b1;
    return 1'b0;
  endfunction

  // A restart or reset after a frame's first sample and before its decision
  // changes what the block measures, so such a frame is not held to the model
  function automatic bit frame_cut(int unsigned stream, exp_frame_t f);
    longint position = position_of_time(stream, f.start_time);
    longint decided = position + 2 * longint'(SYMBOL_LENGTH + f.cp) + 64;
    longint unsigned first_cycle;
    longint unsigned decided_cycle;

    if (position < 0 || f.cp == 0) return 1'b0;
    first_cycle = sent_cycle[stream][position];
    if (decided >= longint'(sent_cycle[stream].size())) decided_cycle = sent_cycle[stream][$];
    else decided_cycle = sent_cycle[stream][decided];
    foreach (disturbances[stream][i])
    if (disturbances[stream][i].from > first_cycle && disturbances[stream][i].from <= decided_cycle)
      return 1'b1;
    return 1'b0;
  endfunction

  // A frame the model does not know may be found on what follows a disturbance,
  // such as the symbols of a frame whose preamble went by during a reset
  function automatic bit after_disturbance(int unsigned stream, longint position);
    if (position < 0 || position >= longint'(sent_cycle[stream].size())) return 1'b0;
    foreach (disturbances[stream][i])
    if (sent_cycle[stream][position] + EXTRA_FRAME_REACH >= disturbances[stream][i].from &&
          sent_cycle[stream][position] <= disturbances[stream][i].to + EXTRA_FRAME_REACH)
      return 1'b1;
    return 1'b0;
  endfunction

  // Skips a FRAME the model does not know, with its SYMBOL records
  function automatic int unsigned skip_unexpected(int unsigned stream, int unsigned got,
                                                  int unsigned symbols);
    longint position = position_of_time(stream, frame_of(out_records[stream][got]).start_time);
    if (after_disturbance(stream, position)) begin
      frames_extra++;
      busy_until[stream] = position + (symbols + 3) * (SYMBOL_LENGTH + CP_MAX);

      // The stream searches again inside whatever follows, so the reach extends
      if (!strict_after_restart && busy_until[stream] < longint'(sent_cycle[stream].size()))
        add_disturbance(stream, sent_cycle[stream][position],
                        sent_cycle[stream][busy_until[stream]]);
      $display("INFO: stream %0d FRAME at sample %0d follows a reset or restart", stream, position);
    end else begin
      error($sformatf("stream %0d: FRAME at sample %0d not expected", stream, position));
    end
    got++;
    while (got < out_records[stream].size() && out_records[stream][got].kind != REC_FRAME) got++;
    return got;
  endfunction

  // FRAME records of a stream since the last global reset before a record
  function automatic int unsigned frames_before(int unsigned stream, int unsigned record);
    int unsigned from = 0;
    int unsigned count = 0;
    foreach (reset_marks[stream][i])
    if (reset_marks[stream][i] <= record) from = reset_marks[stream][i];
    for (int unsigned i = from; i < record; i++) begin
      if (out_records[stream][i].kind == REC_FRAME) count++;
    end
    return count;
  endfunction

  function automatic frame_header_t frame_of(out_record_t record);
    return frame_header_t'(record.header);
  endfunction

  function automatic symbol_header_t symbol_of(out_record_t record);
    return symbol_header_t'(record.header);
  endfunction

  // Data beats of one SYMBOL record against the model
  function automatic void check_carriers(int unsigned stream, int unsigned record, exp_symbol_t y,
                                         real phase_turn, real delta_turn, string tag);
    int unsigned base = out_records[stream][record].data_base;
    real sum_squares = 0.0;
    real peak = 0.0;
    real rms;
    int unsigned rel_failures = 0;
    int unsigned counted = 0;
    int worst = 0;
    real worst_error = -1.0;

    if (y.num_carriers != NUM_USED) begin
      error($sformatf("%s: model gives %0d subcarriers", tag, y.num_carriers));
      return;
    end
    for (int unsigned n = 0; n < NUM_USED; n++) begin
      automatic data_beat_t beat = data_beat_t'(out_data[stream][base+n/2]);
      automatic carrier_out_t c = (n % 2 == 0) ? beat.lower : beat.upper;
      automatic exp_carrier_t e = exp_carriers[stream][y.first_carrier+n];
      automatic int expected_k = n < NUM_USED / 2 ? int'(n) - 100 : int'(n) - 99;
      automatic real turn = phase_turn + 2.0 * PI * real'(e.k) * delta_turn / 256.0;
      automatic real model_re = real'(e.re) * $cos(turn) + real'(e.im) * $sin(turn);
      automatic real model_im = real'(e.im) * $cos(turn) - real'(e.re) * $sin(turn);
      automatic real error_re = real'(c.value.re) - model_re;
      automatic real error_im = real'(c.value.im) - model_im;
      automatic real rel_expected = e.rel > 65535.0 ? 65535.0 : e.rel;
      automatic real rel_allowed = rel_expected * REL_RATIO_BOUND;

      if (int'(c.carrier) != expected_k || e.k != expected_k)
        error($sformatf(
              "%s: entry %0d carries subcarrier %0d (model %0d), expected %0d",
              tag,
              n,
              int'(c.carrier),
              e.k,
              expected_k
              ));
      if (c.reserved != '0)
        error($sformatf("%s: subcarrier %0d reserved bits %h", tag, expected_k, int'(c.reserved)));
      // Values are bounded only where the channel is above the noise and the power floor
      if (e.rel >= RELIABILITY_VALUE_MIN && e.power >= POWER_VALUE_MIN) begin
        counted++;
        sum_squares += error_re * error_re + error_im * error_im;
        if (error_re * error_re + error_im * error_im > worst_error) begin
          worst_error = error_re * error_re + error_im * error_im;
          worst = n;
        end
        if (abs_real(error_re) > peak) peak = abs_real(error_re);
        if (abs_real(error_im) > peak) peak = abs_real(error_im);
      end
      if (rel_allowed < REL_LSB_BOUND) rel_allowed = REL_LSB_BOUND;
      if (abs_real(real'(c.reliability) - rel_expected) > rel_allowed) begin
        if (rel_failures == 0)
          error($sformatf(
                "%s: subcarrier %0d reliability %0d, model %0.1f",
                tag,
                expected_k,
                int'(c.reliability),
                rel_expected
                ));
        rel_failures++;
      end
    end
    rms = counted == 0 ? 0.0 : $sqrt(sum_squares / real'(2 * counted));
    if (rms > carrier_rms_max) carrier_rms_max = rms;
    if (rms > carrier_rms_stream[stream]) carrier_rms_stream[stream] = rms;
    if (peak > carrier_peak_stream[stream]) carrier_peak_stream[stream] = peak;
    if ((rms > CARRIER_RMS_BOUND || peak > CARRIER_PEAK_BOUND) && $test$plusargs("dump_carriers"))
      for (int unsigned n = 0; n < NUM_USED; n++) begin
        automatic data_beat_t   beat = data_beat_t'(out_data[stream][base+n/2]);
        automatic carrier_out_t c = (n % 2 == 0) ? beat.lower : beat.upper;
        automatic exp_carrier_t e = exp_carriers[stream][y.first_carrier+n];
        $display("CARRIER %s k %0d got %0d %0d rel %0d model %0d %0d rel %0.1f power %0.4f", tag,
                 e.k, int'(c.value.re), int'(c.value.im), int'(c.reliability), e.re, e.im, e.rel,
                 e.power);
      end
    if (rms > CARRIER_RMS_BOUND || peak > CARRIER_PEAK_BOUND) begin
      automatic data_beat_t beat = data_beat_t'(out_data[stream][base+worst/2]);
      automatic carrier_out_t c = (worst % 2 == 0) ? beat.lower : beat.upper;
      automatic exp_carrier_t e = exp_carriers[stream][y.first_carrier+worst];
      automatic real turn = phase_turn + 2.0 * PI * real'(e.k) * delta_turn / 256.0;
      automatic real model_re = real'(e.re) * $cos(turn) + real'(e.im) * $sin(turn);
      automatic real model_im = real'(e.im) * $cos(turn) - real'(e.re) * $sin(turn);
      error($sformatf(
            {
              "%s: subcarrier error %0.1f LSB RMS, %0.1f LSB peak ",
              "(k %0d: %0d, %0d, model %0d, %0d, turned %0.0f, %0.0f)"
            },
            tag,
            rms,
            peak,
            e.k,
            int'(c.value.re),
            int'(c.value.im),
            e.re,
            e.im,
            model_re,
            model_im
            ));
    end
  endfunction

  // FRAME header against the model, and its latency
  function automatic void check_frame_header(int unsigned stream, int unsigned got, exp_frame_t f,
                                             bit optional, int unsigned count_lead,
                                             int unsigned count_slack, string tag);
    out_record_t record = out_records[stream][got];
    frame_header_t header = frame_of(record);
    longint position = position_of_time(stream, header.start_time);
    longint model_position = position_of_time(stream, f.start_time);
    longint unsigned cfo_error = abs_diff(header.cfo, f.cfo);
    quality_t model_quality = quality_t'(f.quality);
    longint unsigned release_cycle = 0;
    int unsigned count_low;
    int unsigned count_high;

    frames_matched++;
    if (frame_cut(stream, f)) begin
      frames_cut++;
      return;
    end
    if (abs_diff(position, model_position) > start_error_max)
      start_error_max = abs_diff(position, model_position);
    if (f.peak_margin <= PEAK_MARGIN_MIN || f.arrival_margin <= ARRIVAL_MARGIN_MIN)
      starts_unbounded++;
    else if (abs_diff(position, model_position) > START_BOUND)
      error($sformatf("%s: start at sample %0d, model %0d", tag, position, model_position));

    if (cfo_error > cfo_error_max) cfo_error_max = cfo_error;
    if (cfo_error > CFO_BOUND)
      error($sformatf("%s: cfo %0d, model %0d", tag, int'(header.cfo), f.cfo));
    if (position == model_position && abs_diff(header.frac, f.frac) > FRAC_BOUND)
      error($sformatf("%s: frac %0d, model %0d", tag, int'(header.frac), f.frac));

    if (header.quality.far_path && !model_quality.far_path)
      error($sformatf("%s: far set, the model has it clear", tag));
    if (position == model_position && !header.quality.far_path && model_quality.far_path)
      error($sformatf("%s: far clear, the model sets it", tag));
    if (header.quality.late && !late_expected) error($sformatf("%s: late set", tag));
    // A far start that has left the history also sets lost, which the model does not follow
    if (f.lost && !header.far_lost) error($sformatf("%s: lost clear, the model sets it", tag));
    if (header.far_lost && !f.lost && !header.quality.far_path)
      error($sformatf("%s: lost set without far, the model has it clear", tag));
    // The model flags a metric too close to 2 THR128 for the low bit to be defined
    if (position == model_position && f.low_ambiguous) lows_ambiguous++;
    else if (position == model_position && header.quality.low_metric != model_quality.low_metric)
      error($sformatf(
            "%s: low %0d, model %0d", tag, int'(header.quality.low_metric), model_quality.low_metric
            ));
    if (position == model_position && abs_diff(header.quality.metric, model_quality.metric) > 1)
      error($sformatf(
            "%s: metric %0d, model %0d", tag, int'(header.quality.metric), model_quality.metric));
    // Replaced frames still count, so the count runs ahead of the FRAME records
    count_low  = frames_before(stream, got) + count_lead;
    count_high = count_low + count_slack + header_drops_before(stream, record.first_valid);
    if (header.frame_count < FRAME_COUNT_W'(count_low) ||
        header.frame_count > FRAME_COUNT_W'(count_high))
      error($sformatf(
            "%s: frame count %0d, expected %0d to %0d",
            tag,
            int'(header.frame_count),
            count_low,
            count_high
            ));
    if (header.reserved != '0) error($sformatf("%s: reserved bits %h", tag, int'(header.reserved)));

    // Release cycle from the model, or from the decided last section-B sample
    if (position == model_position) begin
      release_cycle = case_base + f.release_cycle;
    end
    // A start before sample 0 carries the time of sample 0, so its position does not give F
    if (position >= 0 && f.cp != 0 && !(header.far_lost && position == 0)) begin
      automatic longint last_b = position + 511 + 2 * longint'(f.cp);
      if (last_b < longint'(sent_cycle[stream].size())) begin
        if (!optional && header.epoch != epoch_at(stream, sent_cycle[stream][last_b]))
          error($sformatf(
                "%s: epoch %0d, expected %0d",
                tag,
                int'(header.epoch),
                epoch_at(
                    stream, sent_cycle[stream][last_b]
                )
                ));
        if (check_own_latency[stream]) begin
          automatic longint unsigned own = sent_cycle[stream][last_b] + DECISION_LATENCY;
          if (release_cycle != 0 && own != release_cycle)
            error($sformatf(
                  "%s: last section-B sample arrived in cycle %0d, model release %0d",
                  tag,
                  sent_cycle[stream][last_b],
                  release_cycle
                  ));
          release_cycle = own;
        end
      end
    end
    if (release_cycle != 0) frame_due[stream][got] = release_cycle;
    if (release_cycle != 0 && late_expected) begin
      // A late decision leaves as soon as it is ready, after its release cycle
      if (!header.quality.late || record.first_valid <= release_cycle)
        error($sformatf(
              "%s: FRAME valid in cycle %0d, late %0d, due in %0d",
              tag,
              record.first_valid,
              header.quality.late,
              release_cycle
              ));
    end else if (release_cycle != 0) begin
      if (record.first_valid < release_cycle)
        error($sformatf(
              "%s: FRAME valid in cycle %0d, %0d cycles before its release",
              tag,
              record.first_valid,
              release_cycle - record.first_valid
              ));
      else if (record.last_ready_low < longint'(release_cycle) - longint'(HEADER_DRAIN)) begin
        latency_checked++;
        if (record.first_valid != release_cycle)
          error($sformatf(
                "%s: FRAME valid in cycle %0d, due in %0d", tag, record.first_valid, release_cycle
                ));
      end
    end
  endfunction

  // Start of the frame's section-B window, from the model's FCH window, or -1
  function automatic longint section_b_window(int unsigned stream, exp_frame_t f);
    for (int unsigned j = 0; j < f.num_symbols; j++) begin
      automatic exp_symbol_t y = exp_symbols[stream][f.first_symbol+j];
      if (y.symbol == 0 && f.cp != 0) begin
        automatic longint fch = position_of_time(stream, y.start_time);
        return fch < 0 ? -1 : fch - longint'(SYMBOL_LENGTH + f.cp);
      end
    end
    return -1;
  endfunction

  // SYMBOL records between a FRAME and the next one
  function automatic void check_symbols(int unsigned stream, int unsigned got, exp_frame_t f,
                                        bit optional, string tag);
    frame_header_t header = frame_of(out_records[stream][got]);
    longint start_shift = position_of_time(
        stream, header.start_time
    ) - position_of_time(
        stream, f.start_time
    );
    longint window_b = section_b_window(stream, f);
    int cfo_difference = f.cfo - int'(header.cfo);
    int unsigned last_symbol = 0;
    bit first = 1'b1;

    for (int unsigned i = got + 1; i < out_records[stream].size(); i++) begin
      automatic out_record_t record = out_records[stream][i];
      automatic symbol_header_t symbol;
      automatic string symbol_tag;
      automatic int found = -1;
      automatic exp_symbol_t y;
      automatic longint window;
      automatic longint model_window;
      automatic longint alternate_window;
      automatic int phase_turn;
      automatic logic signed [15:0] phase_expected;
      automatic logic signed [15:0] phase_error;
      automatic real frac_turn;

      if (record.kind == REC_FRAME) break;
      symbol = symbol_of(record);
      symbol_tag = $sformatf("%s symbol %0d", tag, int'(symbol.symbol));
      if (symbol.frame_count != header.frame_count)
        error($sformatf(
              "%s: frame count %0d, FRAME has %0d",
              symbol_tag,
              int'(symbol.frame_count),
              int'(header.frame_count)
              ));
      if (symbol.cfo != header.cfo)
        error($sformatf("%s: cfo %0d, FRAME has %0d", symbol_tag, int'(symbol.cfo), int'(header.cfo)
              ));
      if (!first && symbol.symbol <= last_symbol)
        error($sformatf("%s: after symbol %0d", symbol_tag, last_symbol));
      first = 1'b0;
      last_symbol = symbol.symbol;

      if (data_count(stream, i) != DATA_BEATS) begin
        if (!optional) error($sformatf("%s: %0d data beats", symbol_tag, data_count(stream, i)));
        continue;
      end
      if (frame_cut(stream, f)) continue;
      for (int unsigned j = 0; j < f.num_symbols; j++) begin
        if (exp_symbols[stream][f.first_symbol+j].symbol == symbol.symbol) found = j;
      end
      if (found < 0) begin
        error($sformatf("%s: not expected by the model", symbol_tag));
        continue;
      end

      y = exp_symbols[stream][f.first_symbol+found];
      window = position_of_time(stream, symbol.start_time);
      model_window = position_of_time(stream, y.start_time);
      alternate_window = position_of_time(stream, y.alternate_time);
      if (window < 0) begin
        error($sformatf("%s: window time %h was never sent", symbol_tag, symbol.start_time));
      end else if (window == model_window && y.ambiguous != 0) begin
        // The model's pilot signs or common phase are not defined closely enough to
        // compare, or the window belongs to a replaced frame and may use the new estimate
        symbols_ambiguous++;
      end else if (window == model_window && window_b < 0) begin
        error($sformatf(
              "%s: section-B window unknown, phase and subcarriers not compared", symbol_tag));
      end else if (window == model_window) begin
        symbols_compared++;
        if (abs_diff(symbol.frac, y.frac) > FRAC_BOUND)
          error($sformatf("%s: frac %0d, model %0d", symbol_tag, int'(symbol.frac), y.frac));

        // The two CFO estimates turn the window against the section-B window differently
        phase_turn = int'(real'(cfo_difference) * real'(window - window_b) / 32.0);
        phase_expected = 16'(y.phase + phase_turn);
        phase_error = symbol.common_phase - phase_expected;
        if (angle_distance(symbol.common_phase, phase_expected) > PHASE_BOUND)
          error($sformatf(
                "%s: phase %0d, model %0d turned to %0d by the CFO difference",
                symbol_tag,
                int'(symbol.common_phase),
                y.phase,
                int'(phase_expected)
                ));

        // Turn by the frac difference beyond the field's rounding only, because the block's
        // unrounded delta can lie half an LSB from its frac
        frac_turn = real'(int'(symbol.frac)) - 128.0 * y.delta;
        if (abs_real(frac_turn) <= 0.5) frac_turn = 0.0;
        else frac_turn -= frac_turn > 0.0 ? 0.5 : -0.5;
        check_carriers(stream, i, y, real'(int'(phase_error)) * PI / 32768.0, frac_turn / 128.0,
                       symbol_tag);
      end else if (window == alternate_window && alternate_window != model_window) begin
        // The model cannot order this window's read against a slip's posting, so the
        // window may or may not carry that slip
        symbols_alternate++;
      end else if (exact_windows && start_shift == 0 && !optional && y.ambiguous != 2) begin
        error($sformatf("%s: window at sample %0d, model %0d", symbol_tag, window, model_window));
      end else if (abs_diff(window, model_window) <= 1 + abs_diff(start_shift, 0)) begin
        symbols_other_window++;
      end else if (y.ambiguous == 3) begin
        // An earlier slip of the frame was called on an ambiguous delta, so any window may follow
        symbols_other_window++;
      end else begin
        error($sformatf("%s: window at sample %0d, model %0d", symbol_tag, window, model_window));
      end
    end
  endfunction

  // Arrival cycle of a model frame's last section-B sample, or 0 when it is not known
  function automatic longint unsigned section_b_end_cycle(int unsigned stream, exp_frame_t f);
    longint position = position_of_time(stream, f.start_time);
    longint last_b = position + 511 + 2 * longint'(f.cp);
    if (position < 0 || f.cp == 0 || last_b >= longint'(sent_cycle[stream].size())) return 0;
    return sent_cycle[stream][last_b];
  endfunction

  // A frame decided while four FRAMEs of its stream wait replaces the newest of them,
  // and a FRAME waits until it is first shown. So frame n is lost when the third
  // newest FRAME kept before it has not been shown by the decision of frame n + 1,
  // which comes after that frame's last section-B sample and is ready by its release.
  // Returns 0 when kept, 1 when replaced and 2 when either.
  function automatic int unsigned replaced_by_next(int unsigned stream, int unsigned n,
                                                   int unsigned kept[$], int unsigned symbols,
                                                   longint unsigned drain);
    exp_frame_t next;
    longint unsigned decided;
    longint unsigned oldest;

    if (late_expected || kept.size() < FRAME_QUEUE_DEPTH - 1 || n + 1 >= exp_frames[stream].size())
      return 0;
    next = exp_frames[stream][n+1];
    decided = section_b_end_cycle(stream, next);
    oldest = out_records[stream][kept[kept.size()-(FRAME_QUEUE_DEPTH-1)]].first_valid;
    if (decided != 0 && oldest < decided) return 0;
    if (decided == 0 || frame_optional(stream, next, symbols, drain)) return 2;
    return oldest >= decided + DECISION_LATENCY ? 1 : 2;
  endfunction

  // Windows wait for their own FRAME, and a newer decision drops those not started.
  // Returns 1 when the FRAME left after the next frame began, so that any of its
  // SYMBOL records may be missing, and 2 when it was first shown after the next
  // decision was ready, so that the frame can send none.
  function automatic int unsigned held_past_next(int unsigned stream, int unsigned n,
                                                 int unsigned got, int unsigned symbols,
                                                 longint unsigned drain);
    exp_frame_t next;
    longint position;
    longint unsigned decided;

    if (n + 1 >= exp_frames[stream].size()) return 0;
    next = exp_frames[stream][n+1];
    position = position_of_time(stream, next.start_time);
    if (position < 0 || out_records[stream][got].accepted < sent_cycle[stream][position]) return 0;
    decided = section_b_end_cycle(stream, next);
    if (late_expected || decided == 0 || frame_optional(stream, next, symbols, drain)) return 1;
    return out_records[stream][got].first_valid >= decided + DECISION_LATENCY ? 2 : 1;
  endfunction

  // Every record of a stream against the model, in order
  function automatic void check_stream(int unsigned stream, int unsigned symbols,
                                       longint unsigned drain);
    int unsigned got = 0;
    int unsigned kept[$];
    int unsigned count_lead = 0;
    int unsigned count_slack = 0;

    foreach (exp_frames[stream][n]) begin
      automatic exp_frame_t f = exp_frames[stream][n];
      automatic bit optional;
      automatic longint model_position = position_of_time(stream, f.start_time);
      automatic string tag = $sformatf("stream %0d frame %0d", stream, f.frame);
      automatic bit matched = 1'b0;
      automatic int unsigned replaced = replaced_by_next(stream, n, kept, symbols, drain);
      automatic int unsigned held;

      // Records that belong to no expected frame come first
      while (got < out_records[stream].size() && !matched) begin
        automatic out_record_t record = out_records[stream][got];
        automatic longint position;
        if (record.kind != REC_FRAME) begin
          error($sformatf("stream %0d: SYMBOL record %0d follows no expected FRAME", stream, got));
          got++;
          continue;
        end
        position = position_of_time(stream, frame_of(record).start_time);
        if (position < 0) begin
          error(
              $sformatf(
              "stream %0d: FRAME start time %h was never sent", stream, frame_of(record).start_time
              ));
          got++;
        end else if (abs_diff(position, model_position) <= SYMBOL_LENGTH / 2) begin
          matched = 1'b1;
        end else if (position < model_position) begin
          got = skip_unexpected(stream, got, symbols);
        end else begin
          break;
        end
      end

      // A frame the stream was too busy to see after an extra one is optional
      optional = frame_optional(stream, f, symbols, drain) ||
          (!strict_after_restart && model_position < busy_until[stream]);

      if (replaced == 1) begin
        frames_replaced[stream]++;
        count_lead++;
        if (matched)
          error($sformatf(
                "%s: FRAME sent, but frame %0d was decided while %0d FRAMEs of the stream waited",
                tag,
                f.frame + 1,
                FRAME_QUEUE_DEPTH
                ));
        else $display("INFO: %s replaced in the FRAME queue by frame %0d", tag, f.frame + 1);
      end
      if (matched) begin
        held = held_past_next(stream, n, got, symbols, drain);
        if (held != 0) frames_held_over++;
        check_frame_header(stream, got, f, optional, count_lead, count_slack, tag);
        check_symbols(stream, got, f, optional || held != 0, tag);
        for (int unsigned j = 0; j < f.num_symbols; j++) begin
          automatic bit seen = 1'b0;
          for (int unsigned i = got + 1; i < out_records[stream].size(); i++) begin
            if (out_records[stream][i].kind == REC_FRAME) break;
            seen |= symbol_of(
                out_records[stream][i]
            ).symbol == exp_symbols[stream][f.first_symbol+j].symbol;
          end
          // A replaced frame may send any number of its windows that had not started
          if (!seen && !optional && held == 0 && exp_symbols[stream][f.first_symbol+j].ambiguous != 2)
            symbols_missing[stream]++;
        end
        kept.push_back(got);
        got++;
        if (held == 2 && got < out_records[stream].size() &&
            out_records[stream][got].kind == REC_SYMBOL)
          error($sformatf(
                "%s: SYMBOL record sent, but its FRAME was first shown after frame %0d was decided",
                tag,
                f.frame + 1
                ));
        while (got < out_records[stream].size() && out_records[stream][got].kind != REC_FRAME) begin
          got++;
        end
      end else if (replaced == 2 || (optional && replaced == 0)) begin
        frames_optional_missed++;
        if (replaced == 2) count_slack++;
      end else if (replaced == 0) begin
        error($sformatf("%s at sample %0d missing", tag, model_position));
      end
    end

    while (got < out_records[stream].size()) begin
      if (out_records[stream][got].kind == REC_FRAME) begin
        got = skip_unexpected(stream, got, symbols);
      end else begin
        error($sformatf("stream %0d: SYMBOL record %0d follows no expected FRAME", stream, got));
        got++;
      end
    end
  endfunction

  // Bounds on the cycle in which a FRAME became due: its release cycle, or two cycles
  // after the FRAME of its stream ahead of it was first shown, when that was after the
  // release cycle (due_low) or in it (due_high). The specification gives the later of
  // the two, so due_low is up to two cycles early and due_high up to one.
  function automatic longint unsigned due_low(int unsigned stream, int unsigned record);
    longint unsigned shown = previous_frame_shown(stream, record);
    return shown != 0 && shown > frame_due[stream][record] ? shown + 2 : frame_due[stream][record];
  endfunction

  function automatic longint unsigned due_high(int unsigned stream, int unsigned record);
    longint unsigned shown = previous_frame_shown(stream, record);
    return shown != 0 && shown >= frame_due[stream][record] ? shown + 2 : frame_due[stream][record];
  endfunction

  // First cycle the stream's previous FRAME was shown, or 0 when there is none
  function automatic longint unsigned previous_frame_shown(int unsigned stream,
                                                           int unsigned record);
    for (int i = int'(record) - 1; i >= 0; i--)
    if (out_records[stream][i].kind == REC_FRAME) return out_records[stream][i].first_valid;
    return 0;
  endfunction

  function automatic bit undisturbed(int unsigned stream);
    return disturbances[stream].size() == 0 && header_drops[stream].size() == 0;
  endfunction

  // No FRAME is shown before it is due, and among the due FRAMEs the one that became
  // due first is shown first. A FRAME is passed over while an earlier record of its
  // stream has not left, so a FRAME shown ahead of one that became due earlier is an
  // error only when that one could go. We allow two cycles for the choice. Late
  // FRAMEs and streams that were restarted or reset are left out.
  function automatic void check_frame_order();
    for (int unsigned p = 0; p < NUM_SLOTS; p++) begin
      if (!undisturbed(p)) continue;
      foreach (frame_due[p][i]) begin
        automatic longint unsigned shown = out_records[p][i].first_valid;
        automatic longint unsigned due = due_high(p, i);
        automatic longint unsigned free_from = i > 0 ? out_records[p][i-1].ended + 1 : 0;
        if (frame_of(out_records[p][i]).quality.late) continue;
        if (shown < due_low(p, i))
          error(
              $sformatf(
              "stream %0d FRAME shown in cycle %0d, due no sooner than %0d", p, shown, due_low(p, i)
              ));
        if (free_from < due) free_from = due;
        for (int unsigned q = 0; q < NUM_SLOTS; q++) begin
          if (q == p || !undisturbed(q)) continue;
          foreach (frame_due[q][j]) begin
            automatic longint unsigned other = out_records[q][j].first_valid;
            if (frame_of(out_records[q][j]).quality.late || other >= shown) continue;
            order_pairs_checked++;
            if (due + 2 < due_low(q, j) && free_from + 2 < other)
              error($sformatf(
                    "stream %0d FRAME due in cycle %0d shown in %0d, after a FRAME of stream %0d due in %0d shown in %0d",
                    p,
                    due,
                    shown,
                    q,
                    due_low(
                        q, j
                    ),
                    other
                    ));
          end
        end
      end
    end
  endfunction

  // FRAME records of a stream that left after their release cycle, or -1 when a FRAME
  // record has no known release
  function automatic int stalled_frames(int unsigned stream);
    int count = 0;
    foreach (out_records[stream][i]) begin
      if (out_records[stream][i].kind != REC_FRAME) continue;
      if (!frame_due[stream].exists(i)) return -1;
      if (!frame_of(
              out_records[stream][i]
          ).quality.late && out_records[stream][i].accepted > frame_due[stream][i])
        count++;
    end
    return count;
  endfunction

endmodule
