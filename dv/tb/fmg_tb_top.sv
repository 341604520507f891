// Top-level testbench of fmg_ofdmrx
`timescale 1ps / 1ps

module fmg_tb_top
  import fmg_pkg::*;
  import fmg_tb_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 1,
    parameter int unsigned SAMPLE_W = 16
);

  // A failing run leaves through libc to give the runner a non-zero status,
  // because $fatal would print lines of its own after the FAIL line.
  import "DPI-C" function void exit(input int status);

  localparam int unsigned APB_ADDR_W = 16;
  localparam longint unsigned CLK_HALF = 1176;
  localparam int unsigned RESET_CYCLES = 8;
  localparam longint unsigned DRAIN_CYCLES = 60000;
  localparam int unsigned BUILD_TIMEOUT = 20000;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b1;
  longint unsigned                  cycle = 0;

  logic                             s_axis_tvalid;
  logic            [          31:0] s_axis_tdata;
  logic            [  STREAM_W-1:0] s_axis_tid;
  logic            [    TIME_W-1:0] s_axis_tuser;
  logic                             m_axis_tvalid;
  logic                             m_axis_tready;
  logic            [OUT_DATA_W-1:0] m_axis_tdata;
  logic            [  STREAM_W-1:0] m_axis_tid;
  record_e                          m_axis_tuser;
  logic                             m_axis_tlast;
  logic            [APB_ADDR_W-1:0] paddr;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic            [          31:0] pwdata;
  logic            [           3:0] pstrb;
  logic            [           2:0] pprot;
  logic            [          31:0] prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;

  always #(CLK_HALF) clk = ~clk;

  // Power-up reset is a falling edge before the first clock edge, as the
  // asynchronous reset of every flop would act on the level in silicon
  initial #(CLK_HALF / 4) rst_n = 1'b0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Design and models

  fmg_ofdmrx #(
      .NUM_STREAMS(NUM_STREAMS),
      .SAMPLE_W(SAMPLE_W),
      .APB_ADDR_W(APB_ADDR_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tid(s_axis_tid),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tid(m_axis_tid),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  fmg_tb_channelizer u_channelizer (
      .clk(clk),
      .cycle(cycle),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tid(s_axis_tid),
      .s_axis_tuser(s_axis_tuser)
  );

  fmg_tb_apb_master #(
      .ADDR_W(APB_ADDR_W)
  ) u_apb (
      .clk(clk),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  fmg_tb_demapper #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_demapper (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tid(m_axis_tid),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast)
  );

  fmg_tb_scoreboard #(.NUM_STREAMS(NUM_STREAMS)) u_scoreboard ();

  // Test state

  string                         test_name = "fmg_tb_top";
  string                         case_path = "";
  longint unsigned               watchdog_limit = 4_000_000;
  longint unsigned               release_cycle = 0;
  longint unsigned               accept_from = 0;
  longint unsigned               traffic_base = 0;
  bit                            in_reset = 1'b1;
  bit                            ready_always = 1'b1;
  bit                            disturbed = 1'b0;
  longint unsigned               stall_from = 0;
  longint unsigned               stall_to = 0;

  // Case settings
  longint unsigned               cfg_value                  [string];
  logic            [       31:0] table_word                 [    FFT_N];
  bit                            stream_used                [NUM_SLOTS];
  logic            [EPOCH_W-1:0] epoch                      [NUM_SLOTS];
  logic            [       31:0] enable_mask = '0;
  logic            [       31:0] disable_mask = '0;

  // Ending

  // FRAME records for the target-run statistics
  function automatic void write_frame_log();
    string path;
    int    handle;
    if (!$value$plusargs("frame_log=%s", path)) return;
    handle = $fopen(path, "w");
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      foreach (out_records[s][i]) begin
        if (out_records[s][i].kind == REC_FRAME) begin
          automatic frame_header_t header = frame_header_t'(out_records[s][i].header);
          $fdisplay(handle, "%0d %016h %0d %0d", s, header.start_time, int'(header.cfo),
                    int'(header.frac));
        end
      end
    end
    $fclose(handle);
  endfunction

  // Window timing of every record, for slip-reach checks by hand
  function automatic void write_window_log();
    string path;
    int    handle;
    if (!$value$plusargs("window_log=%s", path)) return;
    handle = $fopen(path, "w");
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      foreach (out_records[s][i]) begin
        if (out_records[s][i].kind == REC_FRAME) begin
          $fdisplay(handle, "FRAME %0d %0d", s, out_records[s][i].first_valid);
        end else begin
          automatic symbol_header_t header = symbol_header_t'(out_records[s][i].header);
          $fdisplay(handle, "SYMBOL %0d %0d %016h %0d %0d %0d", s, int'(header.symbol),
                    header.start_time, window_end_cycle(s, header.start_time),
                    out_records[s][i].first_valid, int'(header.frac));
        end
      end
    end
    $fclose(handle);
  endfunction

  function automatic void finish_test();
    $display("INFO: %0d cycles simulated", cycle);
    write_frame_log();
    write_window_log();
    $finish;
  endfunction

  // The verdict is the last line, after the simulator's own $finish message
  final begin
    if (error_count == 0) begin
      $display("PASS: %s", test_name);
    end else begin
      if (error_count > 1)
        $display("FAIL: %s %s (and %0d more errors)", test_name, first_error, error_count - 1);
      else $display("FAIL: %s %s", test_name, first_error);
      $fflush();
      exit(1);
    end
  end

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      error($sformatf("watchdog expired in cycle %0d", cycle));
      finish_test();
    end
  end

  // Port behaviour in reset and for the release cycles
  always @(negedge clk) begin
    if (in_reset || cycle < accept_from) begin
      if (pready !== 1'b0) error("pready not low in reset");
      if (irq !== 1'b0) error("irq not low in reset");
      if (m_axis_tvalid !== 1'b0) error("m_axis_tvalid not low in reset");
    end else if ($isunknown({pready, irq, m_axis_tvalid})) begin
      error("pready, irq or m_axis_tvalid unknown");
    end
  end

  // Case files

  function automatic string cfg_key(string key, int tid);
    return $sformatf("%s/%0d", key, tid);
  endfunction

  function automatic longint unsigned setting(string key, int tid, longint unsigned fallback);
    string name = cfg_key(key, tid);
    return cfg_value.exists(name) ? cfg_value[name] : fallback;
  endfunction

  function automatic bit has_setting(string key, int tid);
    return cfg_value.exists(cfg_key(key, tid));
  endfunction

  function automatic bit load_cfg(string path);
    int fd;
    int code;
    string key;
    int tid;
    logic [63:0] value;

    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    forever begin
      code = $fscanf(fd, "%s %d %h\n", key, tid, value);
      if (code != 3) break;
      cfg_value[cfg_key(key, tid)] = value;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit load_table(string path);
    int fd;
    int code;
    logic [31:0] word;
    int unsigned count = 0;

    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while (count < FFT_N) begin
      code = $fscanf(fd, "%h\n", word);
      if (code != 1) break;
      table_word[count] = word;
      count++;
    end
    $fclose(fd);
    return count == FFT_N;
  endfunction

  function automatic void load_case();
    int count;

    if (!load_cfg({case_path, ".cfg"})) error($sformatf("cannot read %s.cfg", case_path));
    if (!load_table({case_path, ".table"})) error($sformatf("cannot read %s.table", case_path));
    if (u_scoreboard.load_truth({case_path, ".truth"}) < 0)
      error($sformatf("cannot read %s.truth", case_path));
    if (u_scoreboard.load_expected({case_path, ".exp"}) < 0)
      error($sformatf("cannot read %s.exp", case_path));
    count = u_channelizer.load({case_path, ".beats"});
    if (count <= 0) error($sformatf("cannot read %s.beats", case_path));
    else if (longint'(count) != longint'(setting("num_beats", -1, count)))
      error($sformatf(
            "%s.beats has %0d lines, cfg says %0d", case_path, count, setting("num_beats", -1, 0)));
    if (setting("sample_w", -1, SAMPLE_W) != SAMPLE_W)
      error($sformatf("case is for SAMPLE_W %0d", setting("sample_w", -1, 0)));

    if (!$value$plusargs("disable=%h", disable_mask)) disable_mask = '0;
    foreach (stream_used[s])
    stream_used[s] = s < NUM_STREAMS && setting("enable", s, 0) != 0 && !disable_mask[s];
  endfunction

  // Register access

  // Called on a clock edge, with low_cycles of at least one
  task automatic reset_block(input int unsigned low_cycles);
    // Assert in mid-cycle to exercise the asynchronous path
    #(CLK_HALF / 2);
    rst_n = 1'b0;
    in_reset = 1'b1;
    foreach (reset_marks[s]) reset_marks[s].push_back(out_records[s].size());
    foreach (epoch[s]) begin
      epoch[s] = '0;
      log_epoch(s, cycle, '0);
    end
    enable_mask = '0;
    repeat (low_cycles) @(posedge clk);

    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    accept_from = release_cycle + RESET_RELEASE_CYCLES;
    in_reset = 1'b0;

    // Setup phase in the first cycle the block takes accesses
    repeat (RESET_RELEASE_CYCLES - 1) @(posedge clk);
    u_apb.apb_expect(REG_ID, ID_VALUE);
  endtask

  task automatic write_enable(input logic [31:0] mask);
    u_apb.apb_write(REG_ENABLE, mask);
    foreach (epoch[s]) begin
      if (s < NUM_STREAMS && mask[s] != enable_mask[s]) begin
        epoch[s] = epoch[s] + 1'b1;
        log_epoch(s, cycle + NUM_SLOTS, epoch[s]);
      end
    end
    enable_mask = mask;
  endtask

  task automatic restart_stream(input int unsigned stream);
    u_apb.apb_write(REG_RESTART, 32'(1) << stream);
    epoch[stream] = epoch[stream] + 1'b1;
    log_epoch(stream, cycle + NUM_SLOTS, epoch[stream]);
  endtask

  task automatic check_identity();
    logic [31:0] expected = '0;
    expected[5:0]   = 6'(NUM_STREAMS);
    expected[12:8]  = 5'(SAMPLE_W);
    expected[31:16] = 16'(PARAMS_LATENCY);
    u_apb.apb_expect(REG_PARAMS, expected);
    u_apb.apb_expect(REG_STATUS, 32'h0, 32'h6);
    u_apb.apb_expect(REG_ENABLE, '0);
    u_apb.apb_expect(REG_IRQ_STATUS, '0);
    u_apb.apb_expect(stream_addr(0, STREAM_CONFIG), CONFIG_RESET);
    u_apb.apb_expect(stream_addr(0, STREAM_THRESHOLD), THRESHOLD_RESET);
    u_apb.apb_expect(stream_addr(0, STREAM_PLACEMENT), PLACEMENT_RESET);
    u_apb.apb_expect(counter_addr(0, CNT_ACCEPTED), '0);
  endtask

  task automatic build_reference();
    logic [31:0] status;
    int unsigned polls = 0;

    foreach (table_word[b]) u_apb.apb_write(REG_TABLE + 16'(4 * b), table_word[b]);
    u_apb.apb_write(REG_CONTROL, 32'h1);
    do begin
      u_apb.apb_read(REG_STATUS, status);
      polls++;
    end while ((!status[STATUS_REF_READY] || status[STATUS_BUILD_PENDING]) &&
               polls < BUILD_TIMEOUT / 3);
    if (!status[STATUS_REF_READY] || status[STATUS_BUILD_PENDING])
      error($sformatf("BUILD not done, STATUS %h", status));
  endtask

  task automatic configure_streams();
    logic [31:0] mask = '0;
    logic [31:0] placement;
    int unsigned far_reach;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (!stream_used[s]) continue;
      placement = 32'(setting("placement", s, PLACEMENT_RESET));
      if ($value$plusargs("far_reach=%d", far_reach)) placement[31:24] = 8'(far_reach);
      u_apb.apb_write(stream_addr(s, STREAM_CONFIG), 32'(setting("config", s, CONFIG_RESET)));
      u_apb.apb_write(stream_addr(s, STREAM_THRESHOLD), 32'(setting("threshold", s, THRESHOLD_RESET
                      )));
      u_apb.apb_write(stream_addr(s, STREAM_PLACEMENT), placement);
      mask[s] = 1'b1;
    end
    u_apb.apb_write(REG_IRQ_ENABLE, IRQ_FRAME_FOUND);
    write_enable(mask);
  endtask

  // Accesses the block must refuse with pslverr and no effect
  task automatic check_refusals();
    u_apb.apb_expect_error(REG_TABLE, 1'b1, ~table_word[0]);
    u_apb.apb_expect(REG_TABLE, table_word[0]);
    u_apb.apb_expect_error(REG_CONTROL, 1'b1, 32'h1);
    u_apb.apb_expect_error(REG_ID, 1'b1, 32'h0);
    u_apb.apb_expect_error(16'h0FFC, 1'b0);
    if (NUM_STREAMS < NUM_SLOTS)
      u_apb.apb_expect_error(stream_addr(NUM_STREAMS, STREAM_CONFIG), 1'b0);
    u_apb.apb_expect(REG_STATUS, 32'(1) << STATUS_REF_READY, 32'h7);
  endtask

  // Returns on the edge that starts the given cycle
  task automatic wait_cycle(input longint unsigned target);
    while (cycle + 1 < target) @(posedge clk);
  endtask

  // Mid-traffic reset

  task automatic reset_in_traffic();
    longint unsigned from = cycle;
    logic [31:0] word;

    reset_block(RESET_CYCLES);
    disturbed = 1'b1;

    // The table survives the reset
    for (int unsigned b = 0; b < FFT_N; b += 37) begin
      u_apb.apb_read(REG_TABLE + 16'(4 * b), word);
      if (word !== table_word[b])
        error($sformatf("TABLE[%0d] reads %h after reset, written %h", b, word, table_word[b]));
    end
    build_reference();
    configure_streams();
    for (int unsigned s = 0; s < NUM_STREAMS; s++)
      u_scoreboard.add_disturbance(s, from, cycle + NUM_SLOTS);
    $display("INFO: reset in cycle %0d, streams enabled again in cycle %0d", from, cycle);
  endtask

  // Case beat of a stream's sample by its input time, or -1
  function automatic longint beat_of_time(int unsigned stream, logic [TIME_W-1:0] stamp);
    foreach (u_channelizer.beat_tid[k])
    if (u_channelizer.beat_tid[k] == stream && u_channelizer.beat_time[k] == stamp)
      return longint'(k);
    return -1;
  endfunction

  function automatic longint previous_beat(int unsigned stream, longint beat);
    for (longint k = beat - 1; k >= 0; k--) if (u_channelizer.beat_tid[k] == stream) return k;
    return -1;
  endfunction

  // Ahead of the second frame of the first stream in use, else ahead of its first
  function automatic longint unsigned default_reset_cycle();
    int unsigned stream = 0;
    int unsigned frame;
    longint beat;
    longint unsigned start;
    while (stream < NUM_STREAMS - 1 && !stream_used[stream]) stream++;
    if (u_scoreboard.exp_frames[stream].size() == 0) return 20000;
    frame = u_scoreboard.exp_frames[stream].size() > 1 ? 1 : 0;
    beat  = beat_of_time(stream, u_scoreboard.exp_frames[stream][frame].start_time);
    if (beat < 0) return 20000;
    start = u_channelizer.beat_cycle[beat];
    return start > 30000 ? start - 15000 : start / 2;
  endfunction

  // Restart just ahead of a frame, so that its first sample is the first the stream
  // processes. Slots are counted from the first cycle after the release, where the
  // block's cycle counter is taken to be zero.

  function automatic longint unsigned next_slot(int unsigned stream, longint unsigned from);
    longint unsigned c = from;
    while ((c - accept_from) % NUM_SLOTS != stream) c++;
    return c;
  endfunction

  longint unsigned restart_slot = 0;
  int unsigned     restart_target = 0;
  int unsigned     restart_frame = 0;

  function automatic void plan_restart(int unsigned stream);
    longint beat;
    longint earlier;
    longint unsigned previous;
    longint unsigned arrival;

    restart_frame = u_scoreboard.exp_frames[stream].size() / 2;
    if (restart_frame == 0) begin
      error($sformatf("stream %0d has no frame to restart ahead of", stream));
      return;
    end
    beat = beat_of_time(stream, u_scoreboard.exp_frames[stream][restart_frame].start_time);
    earlier = previous_beat(stream, beat);
    if (earlier < 0) begin
      error($sformatf("stream %0d frame %0d has no sample before it", stream, restart_frame));
      return;
    end
    previous = traffic_base + u_channelizer.beat_cycle[earlier];
    arrival = traffic_base + u_channelizer.beat_cycle[beat];

    // The latest slot after the previous sample is popped and before the frame arrives
    restart_slot = next_slot(stream, previous + 1) + NUM_SLOTS;
    while (restart_slot + NUM_SLOTS < arrival) restart_slot += NUM_SLOTS;
    if (restart_slot >= arrival)
      $display("INFO: stream %0d restart shares a slot with the frame's first sample", stream);
    restart_target = stream;
    $display("INFO: stream %0d restart planned for slot %0d, frame %0d arrives in cycle %0d",
             stream, restart_slot, restart_frame, arrival);
  endfunction

  task automatic restart_ahead();
    longint unsigned from = cycle;
    restart_stream(restart_target);
    u_scoreboard.add_disturbance(restart_target, from, cycle + NUM_SLOTS);
    disturbed = 1'b1;
    $display("INFO: stream %0d RESTART written in cycle %0d", restart_target, cycle);
  endtask


  // Input FIFO fill by the ingress rules, used only to time a disable
  int unsigned fifo_fill          [NUM_SLOTS];
  bit          disabled_in_traffic[NUM_SLOTS];

  always @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      automatic int unsigned fill = fifo_fill[s];
      if (in_reset || cycle < accept_from) begin
        fill = 0;
      end else begin
        if ((cycle - accept_from) % NUM_SLOTS == s && fill != 0) fill--;
        if (s_axis_tvalid && s_axis_tid == STREAM_W'(s) && enable_mask[s] &&
            fifo_fill[s] < INPUT_FIFO_DEPTH)
          fill++;
      end
      fifo_fill[s] = fill;
    end
  end

  // Disable a stream for a while and enable it again, which restarts it
  task automatic disable_for(input int unsigned stream, input int unsigned hold);
    longint unsigned from = cycle;
    write_enable(enable_mask & ~(32'(1) << stream));
    disabled_in_traffic[stream] = 1'b1;
    repeat (hold) @(posedge clk);
    write_enable(enable_mask | (32'(1) << stream));
    u_scoreboard.add_disturbance(stream, from, cycle + NUM_SLOTS);
    disturbed = 1'b1;
    $display("INFO: stream %0d disabled in cycle %0d, enabled again in cycle %0d", stream, from,
             cycle);
  endtask

  // Restart in every state

  localparam int unsigned STATE_RESTARTS = 5;
  localparam logic [2:0] RESTART_ORDER[STATE_RESTARTS] = '{
      STATE_SEARCH,
      STATE_PLATEAU,
      STATE_WAIT_B,
      STATE_JOB,
      STATE_TRACK
  };
  localparam longint unsigned STATE_RESTART_SPACING = 20_000;

  int              state_stream = -1;
  int unsigned     state_step = 0;
  longint unsigned state_not_before = 0;

  task automatic restart_in_state();
    logic [31:0] value;
    longint unsigned from;

    u_apb.apb_read(stream_addr(state_stream, STREAM_STATE), value);
    if (value[2:0] != RESTART_ORDER[state_step]) return;

    // A decision reaches the stream only in its slot. We read STATE again late in
    // the round and restart before the next slot, so the restart meets the
    // decision in flight rather than a found frame.
    if (value[2:0] == STATE_JOB) begin
      while ((cycle + 1 - accept_from) % NUM_SLOTS != (state_stream + 24) % NUM_SLOTS)
      @(posedge clk);
      u_apb.apb_read(stream_addr(state_stream, STREAM_STATE), value);
      if (value[2:0] != STATE_JOB) return;
    end

    // Only a tracking stream can have a found frame whose FRAME header still waits
    if (value[2:0] == STATE_TRACK) u_scoreboard.add_header_drop(state_stream, cycle);
    from = cycle;
    restart_stream(state_stream);
    u_scoreboard.add_disturbance(state_stream, from, cycle + NUM_SLOTS);
    disturbed = 1'b1;
    $display("INFO: stream %0d in state %0d restarted in cycle %0d", state_stream, value[2:0],
             from);

    // Applied within a round, back in search with the next epoch
    repeat (2 * NUM_SLOTS) @(posedge clk);
    u_apb.apb_read(stream_addr(state_stream, STREAM_STATE), value);
    if (value[2:0] != STATE_SEARCH || value[11:8] != epoch[state_stream])
      error($sformatf(
            "stream %0d STATE %h two rounds after a restart, expected search in epoch %0d",
            state_stream,
            value,
            epoch[state_stream]
            ));
    state_step++;
    state_not_before = cycle + STATE_RESTART_SPACING;
  endtask

  // Restarts inside bursts, after the FRAME, on the header of symbol 1 and in
  // symbol 2, in the first, third and fifth burst of the stream

  localparam int unsigned BURST_RESTARTS = 3;
  localparam int unsigned BURST_DELAY[BURST_RESTARTS] = '{2, 1, 150};

  int              burst_stream = -1;
  int unsigned     burst_step = 0;
  int unsigned     burst_seen = 0;
  int unsigned     burst_frames = 0;
  longint unsigned burst_due = 0;

  function automatic void watch_burst();
    while (burst_due == 0 && burst_step < BURST_RESTARTS &&
           burst_seen < out_records[burst_stream].size()) begin
      automatic out_record_t record = out_records[burst_stream][burst_seen];
      automatic symbol_header_t header = symbol_header_t'(record.header);
      automatic bit trigger = 1'b0;
      burst_seen++;
      if (record.kind == REC_FRAME) burst_frames++;
      if (burst_frames != 2 * burst_step + 1) continue;
      if (burst_step == 0) trigger = record.kind == REC_FRAME;
      else trigger = record.kind == REC_SYMBOL && header.symbol == 8'(burst_step);
      if (trigger) burst_due = cycle + BURST_DELAY[burst_step];
    end
  endfunction

  task automatic restart_in_burst();
    longint unsigned from = cycle;
    restart_stream(burst_stream);
    u_scoreboard.add_disturbance(burst_stream, from, cycle + NUM_SLOTS);
    disturbed = 1'b1;
    $display("INFO: stream %0d restarted inside burst %0d in cycle %0d", burst_stream,
             burst_frames, from);
    burst_step++;
    burst_due = 0;
  endtask

  // Restart on a slip: right after the first SYMBOL header whose fraction
  // calls one, while the slip may still wait for its window
  int          slip_stream = -1;
  int unsigned slip_seen = 0;

  task automatic watch_slip();
    while (slip_seen < out_records[slip_stream].size()) begin
      automatic out_record_t record = out_records[slip_stream][slip_seen];
      automatic symbol_header_t header = symbol_header_t'(record.header);
      slip_seen++;
      if (record.kind == REC_SYMBOL && (int'(header.frac) > 64 || int'(header.frac) < -64)) begin
        automatic longint burst_end;
        automatic longint unsigned until_cycle = cycle + NUM_SLOTS;

        // The search restarts inside the burst, so a false FRAME may come at its end
        burst_end = beat_of_time(slip_stream, u_scoreboard.exp_symbols[slip_stream][$].start_time);
        if (burst_end >= 0) until_cycle = traffic_base + u_channelizer.beat_cycle[burst_end];
        restart_stream(slip_stream);
        u_scoreboard.add_disturbance(slip_stream, cycle, until_cycle);
        disturbed = 1'b1;
        $display("INFO: stream %0d restarted on the slip of symbol %0d in cycle %0d", slip_stream,
                 header.symbol, cycle);
        slip_stream = -1;
        break;
      end
    end
  endtask

  // Restart every stream in use, or those of a mask, at once while stream 0 waits
  // for its decision
  bit                     all_in_job = 1'b0;
  logic            [31:0] job_restart_mask = '1;
  longint unsigned        job_restart_delay = 0;
  bit                     job_restarted = 1'b0;

  task automatic restart_all_in_job();
    logic [31:0] value;
    logic [31:0] mask = '0;
    u_apb.apb_read(stream_addr(0, STREAM_STATE), value);
    if (value[2:0] != STATE_JOB) return;
    repeat (job_restart_delay) @(posedge clk);
    for (int unsigned s = 0; s < NUM_STREAMS; s++) mask[s] = stream_used[s] && job_restart_mask[s];
    u_apb.apb_write(REG_RESTART, mask);
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (!mask[s]) continue;
      epoch[s] = epoch[s] + 1'b1;
      log_epoch(s, cycle + NUM_SLOTS, epoch[s]);
      u_scoreboard.add_disturbance(s, cycle, cycle + NUM_SLOTS);
      u_scoreboard.add_header_drop(s, cycle);
    end
    disturbed     = 1'b1;
    all_in_job    = 1'b0;
    job_restarted = mask[0];
    $display("INFO: streams %h restarted in cycle %0d with stream 0 in JOB", mask, cycle);
  endtask

  // Restart a stream while the estimator works on the first window that calls a
  // slip. We time it from the previous window's header, because the slip itself
  // never shows at the ports before the window reader has taken it.
  int              early_slip_stream = -1;
  longint unsigned early_slip_lead = 0;
  int              early_slip_symbol = -1;
  longint unsigned early_slip_due = 0;
  int unsigned     early_slip_seen = 0;
  bit              early_slip_done = 1'b0;

  // Arrival cycle of a window's last sample, from the case beats
  function automatic longint window_end_cycle(int unsigned stream, logic [TIME_W-1:0] stamp);
    longint beat = beat_of_time(stream, stamp);
    int unsigned count = 0;
    if (beat < 0) return -1;
    for (longint k = beat; k < longint'(u_channelizer.beat_cycle.size()); k++) begin
      if (u_channelizer.beat_tid[k] != stream) continue;
      if (count == SYMBOL_LENGTH - 1) return longint'(traffic_base + u_channelizer.beat_cycle[k]);
      count++;
    end
    return -1;
  endfunction

  function automatic void plan_early_slip();
    int unsigned stream = early_slip_stream;
    foreach (u_scoreboard.exp_symbols[stream][j]) begin
      automatic int frac = u_scoreboard.exp_symbols[stream][j].frac;
      if (j >= 2 && (frac > 64 || frac < -64)) begin
        early_slip_symbol = j;
        break;
      end
    end
    if (early_slip_symbol < 0 ||
        early_slip_symbol >= int'(u_scoreboard.exp_frames[stream][0].num_symbols))
      error($sformatf("stream %0d: the model calls no slip in its first frame", stream));
    else $display("INFO: stream %0d: first slip called in symbol %0d", stream, early_slip_symbol);
  endfunction

  task automatic watch_early_slip();
    int unsigned stream = early_slip_stream;
    logic [TIME_W-1:0] calling_time = u_scoreboard.exp_symbols[stream][early_slip_symbol].start_time;
    int unsigned last_symbol = u_scoreboard.exp_frames[stream][0].num_symbols - 1;
    logic [TIME_W-1:0] last_time = u_scoreboard.exp_symbols[stream][last_symbol].start_time;
    longint previous_end;
    longint calling_end;
    longint burst_end;
    longint latency;

    while (early_slip_due == 0 && early_slip_seen < out_records[stream].size()) begin
      automatic out_record_t record = out_records[stream][early_slip_seen];
      automatic symbol_header_t header = symbol_header_t'(record.header);
      early_slip_seen++;
      if (record.kind != REC_SYMBOL || int'(header.symbol) != early_slip_symbol - 1) continue;
      previous_end = window_end_cycle(stream, header.start_time);
      calling_end  = window_end_cycle(stream, calling_time);
      if (previous_end < 0 || calling_end < 0) begin
        error($sformatf("stream %0d: no arrival cycle for the slip windows", stream));
        early_slip_done = 1'b1;
        return;
      end
      latency = longint'(record.first_valid) - previous_end;
      early_slip_due = calling_end + latency - longint'(early_slip_lead);
      $display("INFO: stream %0d: SYMBOL header %0d cycles after its window", stream, latency);
    end

    if (early_slip_due == 0 || cycle + 1 < early_slip_due) return;
    burst_end = window_end_cycle(stream, last_time);
    restart_stream(stream);
    u_scoreboard.add_disturbance(stream, cycle, burst_end < 0 ? cycle + NUM_SLOTS : burst_end);
    disturbed = 1'b1;
    early_slip_done = 1'b1;
    $display("INFO: stream %0d restarted in cycle %0d, %0d cycles ahead of the slip's header",
             stream, cycle, early_slip_lead);
  endtask

  // Reset with a beat of a stream in use in the first cycle that takes input,
  // preferably right behind a beat in the last ignored cycle
  function automatic longint unsigned edge_beat_cycle(longint unsigned after);
    longint first = -1;
    foreach (u_channelizer.beat_cycle[k]) begin
      automatic int unsigned tid = u_channelizer.beat_tid[k];
      if (u_channelizer.beat_cycle[k] < after || tid >= NUM_STREAMS || !stream_used[tid]) continue;
      if (first < 0) first = k;
      if (k > 0 && u_channelizer.beat_cycle[k-1] + 1 == u_channelizer.beat_cycle[k])
        return u_channelizer.beat_cycle[k];
      if (k > first + 2000) break;
    end
    return first < 0 ? after : u_channelizer.beat_cycle[first];
  endfunction

  function automatic int unsigned beats_in_cycle(longint unsigned at);
    int unsigned count = 0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++)
    foreach (sent_cycle[s][i]) if (sent_cycle[s][i] == at) count++;
    return count;
  endfunction

  // Register traffic at random

  localparam int unsigned RANDOM_GAP_MIN = 2_000;
  localparam int unsigned RANDOM_GAP_MAX = 12_000;

  bit                     random_traffic = 1'b0;
  int unsigned            random_disturb_limit = 0;
  int unsigned            random_disturbed = 0;
  bit                     random_touched           [NUM_SLOTS];
  longint unsigned        random_due = 0;
  logic            [31:0] counter_seen             [NUM_SLOTS] [NUM_COUNTERS];

  initial begin
    foreach (fifo_fill[s]) fifo_fill[s] = 0;
    foreach (disabled_in_traffic[s]) disabled_in_traffic[s] = 1'b0;
    foreach (counter_seen[s, c]) counter_seen[s][c] = '0;
    foreach (random_touched[s]) random_touched[s] = 1'b0;
  end

  task automatic random_action();
    int unsigned stream = $urandom_range(NUM_STREAMS - 1);
    int unsigned action = $urandom_range(99);
    logic [31:0] value;
    counter_e counter = counter_e'($urandom_range(NUM_COUNTERS - 1));

    random_due = cycle + $urandom_range(RANDOM_GAP_MAX, RANDOM_GAP_MIN);
    if (action < 50) begin
      // Counters only grow between writes
      u_apb.apb_read(counter_addr(stream, counter), value);
      if (value < counter_seen[stream][counter])
        error($sformatf(
              "stream %0d counter %0d went from %0d to %0d",
              stream,
              counter,
              counter_seen[stream][counter],
              value
              ));
      counter_seen[stream][counter] = value;
    end else if (action < 65) begin
      u_apb.apb_read(stream_addr(stream, STREAM_STATE), value);
      if (value[2:0] > STATE_TRACK || (!stream_used[stream] && value[2:0] != STATE_IDLE))
        error($sformatf("stream %0d STATE %h", stream, value));
    end else if (action < 75) begin
      u_apb.apb_read(REG_IRQ_STATUS, value);
      u_apb.apb_write(stream_addr(stream, STREAM_THRESHOLD), 32'(setting(
                      "threshold", stream, THRESHOLD_RESET)));
    end else if (stream_used[stream] && !has_setting(
            "config_next", stream
        ) && (random_touched[stream] || random_disturbed < random_disturb_limit)) begin
      // A prefix-change stream is left alone, because its CONFIG write waits for its first FRAME
      if (!random_touched[stream]) random_disturbed++;
      random_touched[stream] = 1'b1;
      u_scoreboard.add_header_drop(stream, cycle);
      if (action < 90) begin
        restart_stream(stream);
        u_scoreboard.add_disturbance(stream, cycle, cycle + NUM_SLOTS);
        disturbed = 1'b1;
        $display("INFO: stream %0d restarted at random in cycle %0d", stream, cycle);
      end else begin
        disable_for(stream, $urandom_range(2000, 100));
      end
    end
  endtask

  // Symbol slips between consecutive windows of a frame, from the model or the records
  function automatic int unsigned model_slips(int unsigned stream);
    int unsigned slips = 0;
    foreach (u_scoreboard.exp_frames[stream][n]) begin
      automatic int unsigned first = u_scoreboard.exp_frames[stream][n].first_symbol;
      automatic longint period = SYMBOL_LENGTH + longint'(u_scoreboard.exp_frames[stream][n].cp);
      for (int unsigned j = 1; j < u_scoreboard.exp_frames[stream][n].num_symbols; j++) begin
        automatic
        longint
        step = position_of_time(
            stream, u_scoreboard.exp_symbols[stream][first+j].start_time
        ) - position_of_time(
            stream, u_scoreboard.exp_symbols[stream][first+j-1].start_time
        );
        slips += int'(step > period ? step - period : period - step);
      end
    end
    return slips;
  endfunction

  function automatic int unsigned record_slips(int unsigned stream, int unsigned cp);
    int unsigned slips = 0;
    longint previous = -1;
    foreach (out_records[stream][i]) begin
      automatic symbol_header_t header = symbol_header_t'(out_records[stream][i].header);
      automatic longint window;
      if (out_records[stream][i].kind == REC_FRAME) begin
        previous = -1;
        continue;
      end
      window = position_of_time(stream, header.start_time);
      if (previous >= 0) begin
        automatic longint step = window - previous - longint'(SYMBOL_LENGTH + cp);
        slips += int'(step < 0 ? -step : step);
      end
      previous = window;
    end
    return slips;
  endfunction

  function automatic int unsigned late_frames(int unsigned stream);
    int unsigned count = 0;
    foreach (out_records[stream][i]) begin
      automatic frame_header_t header = frame_header_t'(out_records[stream][i].header);
      if (out_records[stream][i].kind == REC_FRAME && header.quality.late) count++;
    end
    return count;
  endfunction

  // End of traffic and final checks

  task automatic drain_and_check();
    logic [31:0] value;
    logic [31:0] counters[NUM_COUNTERS];
    int unsigned required_frames = 0;
    int unsigned replaced_frames = 0;
    int unsigned model_symbols = 0;
    int unsigned replaced_expected = 0;
    longint unsigned quiet_from = cycle;

    while (cycle < quiet_from + DRAIN_CYCLES) @(posedge clk);

    write_enable('0);
    repeat (2 * NUM_SLOTS) @(posedge clk);
    u_apb.apb_expect(REG_STATUS, 32'(1) << STATUS_IDLE, 32'(1) << STATUS_IDLE);

    // Sticky events and the interrupt level
    u_apb.apb_read(REG_IRQ_STATUS, value);
    if (value[IRQ_BIT_BAD_TID] != (bad_tid_since(accept_from) != 0))
      error($sformatf("IRQ_STATUS %h, bad TID beats %0d", value, bad_tid_since(accept_from)));
    if (value[IRQ_BIT_FRAME] != first_frame_seen_any())
      error($sformatf("IRQ_STATUS %h does not match the FRAME records", value));
    if (irq !== value[IRQ_BIT_FRAME])
      error($sformatf("irq %b with IRQ_STATUS %h and only frame found enabled", irq, value));
    u_apb.apb_write(REG_IRQ_STATUS, '1);
    u_apb.apb_expect(REG_IRQ_STATUS, '0);
    @(negedge clk);
    if (irq !== 1'b0) error("irq high after IRQ_STATUS was cleared");

    // Every beat accounted for exactly once
    u_apb.apb_read(REG_BAD_TID, value);
    if (value != 32'(bad_tid_since(accept_from)))
      error($sformatf("BAD_TID %0d, sent %0d", value, bad_tid_since(accept_from)));

    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      longint unsigned sent = beats_since(s, accept_from);
      int unsigned frames_seen = 0;
      int unsigned symbols_seen = 0;
      int unsigned mark = reset_marks[s].size() == 0 ? 0 : reset_marks[s][$];

      for (int c = 0; c < NUM_COUNTERS; c++) begin
        u_apb.apb_read(counter_addr(s, counter_e'(c)), counters[c]);
      end
      if (sent != longint'(counters[CNT_ACCEPTED]) + counters[CNT_OVERFLOW] +
                  counters[CNT_DISABLED])
        error($sformatf(
              "stream %0d: %0d beats sent, ACCEPTED %0d + OVERFLOW %0d + DISABLED %0d",
              s,
              sent,
              counters[CNT_ACCEPTED],
              counters[CNT_OVERFLOW],
              counters[CNT_DISABLED]
              ));
      if (!stream_used[s] && counters[CNT_DISABLED] != sent)
        error($sformatf(
              "stream %0d is disabled, DISABLED %0d of %0d beats", s, counters[CNT_DISABLED], sent
              ));

      for (int unsigned i = mark; i < out_records[s].size(); i++) begin
        if (out_records[s][i].kind == REC_FRAME) frames_seen++;
        else symbols_seen++;
      end
      // FRAMES and SYMBOLS count the records that left the block
      if (counters[CNT_FRAMES] != frames_seen)
        error($sformatf(
              "stream %0d: FRAMES %0d, FRAME records %0d", s, counters[CNT_FRAMES], frames_seen));
      if (counters[CNT_SYMBOLS] != symbols_seen)
        error($sformatf(
              "stream %0d: SYMBOLS %0d, SYMBOL records %0d", s, counters[CNT_SYMBOLS], symbols_seen
              ));
      if (ready_always && (counters[CNT_DROPPED] != 0 || counters[CNT_STALLED] != 0))
        error($sformatf(
              "stream %0d: DROPPED %0d, STALLED %0d with tready always high",
              s,
              counters[CNT_DROPPED],
              counters[CNT_STALLED]
              ));
      if (u_scoreboard.late_expected) begin
        if (counters[CNT_LATE] != late_frames(s) || late_frames(s) != frames_seen)
          error($sformatf(
                "stream %0d: LATE %0d, late FRAME records %0d of %0d",
                s,
                counters[CNT_LATE],
                late_frames(
                    s
                ),
                frames_seen
                ));
      end else if (counters[CNT_LATE] != 0) begin
        error($sformatf("stream %0d: LATE %0d", s, counters[CNT_LATE]));
      end
      if (counters[CNT_FLUSHED] != 0 && !disabled_in_traffic[s])
        error($sformatf(
              "stream %0d: FLUSHED %0d but never disabled in traffic", s, counters[CNT_FLUSHED]));
      if (s == flush_stream && counters[CNT_FLUSHED] == 0)
        error($sformatf("stream %0d: disabled with samples queued, FLUSHED 0", s));
      if (s == state_stream && counters[CNT_STALE] == 0)
        error($sformatf("stream %0d: restarted in JOB, STALE 0", s));
      if (s == 0 && job_restarted && counters[CNT_STALE] == 0)
        error("stream 0: restarted in JOB, STALE 0");
      if (s == early_slip_stream && counters[CNT_STALE] == 0)
        error($sformatf("stream %0d: restarted with a window in flight, STALE 0", s));
      if (check_slips && stream_used[s] && u_scoreboard.exp_frames[s].size() != 0) begin
        automatic int unsigned cp = u_scoreboard.exp_frames[s][0].cp;
        $display("INFO: stream %0d slips: SLIPS %0d, records %0d, model %0d", s,
                 counters[CNT_SLIPS], record_slips(s, cp), model_slips(s));
        if (counters[CNT_SLIPS] != record_slips(s, cp) || record_slips(s, cp) != model_slips(s))
          error($sformatf(
                "stream %0d: SLIPS %0d, slips in the records %0d, model %0d",
                s,
                counters[CNT_SLIPS],
                record_slips(
                    s, cp
                ),
                model_slips(
                    s
                )
                ));
      end
      if (stream_used[s] && !disturbed) begin
        automatic longint unsigned model_overflow = setting("overflow", s, 0);
        automatic longint unsigned model_false = setting("false", s, 0);
        if (counters[CNT_OVERFLOW] != model_overflow)
          error($sformatf(
                "stream %0d: OVERFLOW %0d, model %0d", s, counters[CNT_OVERFLOW], model_overflow));
        if (counters[CNT_FALSE] != model_false)
          error($sformatf("stream %0d: FALSE %0d, model %0d", s, counters[CNT_FALSE], model_false));
        if (counters[CNT_STALE] != 0)
          error($sformatf("stream %0d: STALE %0d without a restart", s, counters[CNT_STALE]));
      end
      if (counters[CNT_OVERFLOW] != 0) u_scoreboard.check_own_latency[s] = 1'b0;

      if (stream_used[s]) begin
        automatic
        int unsigned
        symbols = 32'(setting(
            "placement", s, PLACEMENT_RESET
        ) >> 16) & 8'hFF;
        u_scoreboard.check_stream(s, symbols, DRAIN_CYCLES);
        required_frames += u_scoreboard.expected_frames(s);
        replaced_frames += u_scoreboard.frames_replaced[s];
        model_symbols += u_scoreboard.exp_symbols[s].size();
        check_frame_counts(s, symbols, frames_seen, counters);
      end else if (out_records[s].size() != 0) begin
        error($sformatf("stream %0d is disabled and sent %0d records", s, out_records[s].size()));
      end
      if (u_scoreboard.symbols_missing[s] > counters[CNT_DROPPED] + counters[CNT_EVICTED])
        error($sformatf(
              "stream %0d: %0d SYMBOL records missing, DROPPED %0d EVICTED %0d",
              s,
              u_scoreboard.symbols_missing[s],
              counters[CNT_DROPPED],
              counters[CNT_EVICTED]
              ));
    end

    $display(
        "INFO: frames matched %0d of %0d (%0d optional missed, %0d extra, %0d without a start bound, %0d cut by a restart)",
        u_scoreboard.frames_matched, required_frames, u_scoreboard.frames_optional_missed,
        u_scoreboard.frames_extra, u_scoreboard.starts_unbounded, u_scoreboard.frames_cut);
    $display(
        "INFO: symbols compared %0d, in another window %0d, in the alternate window %0d, latency checked %0d",
        u_scoreboard.symbols_compared, u_scoreboard.symbols_other_window,
        u_scoreboard.symbols_alternate, u_scoreboard.latency_checked);
    $display("INFO: ambiguous in the model, not compared: %0d SYMBOL records, %0d low bits",
             u_scoreboard.symbols_ambiguous, u_scoreboard.lows_ambiguous);
    $display("INFO: start error max %0d, cfo error max %0d LSB, carrier error max %0.1f LSB RMS",
             u_scoreboard.start_error_max, u_scoreboard.cfo_error_max,
             u_scoreboard.carrier_rms_max);
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (stream_used[s])
        $display(
            "INFO: stream %0d carrier error max %0.1f LSB RMS, %0.1f LSB peak",
            s,
            u_scoreboard.carrier_rms_stream[s],
            u_scoreboard.carrier_peak_stream[s]
        );
    end
    if (state_stream >= 0 && state_step != STATE_RESTARTS)
      error($sformatf(
            "stream %0d never reached state %0d for its restart",
            state_stream,
            RESTART_ORDER[state_step]
            ));
    if (early_slip_stream >= 0 && !early_slip_done)
      error($sformatf("stream %0d was never restarted ahead of its slip", early_slip_stream));
    if (burst_stream >= 0 && burst_step != BURST_RESTARTS)
      error(
          $sformatf(
          "stream %0d: %0d of %0d restarts inside bursts", burst_stream, burst_step, BURST_RESTARTS
          ));
    if (flush_stream >= 0 && !disabled_in_traffic[flush_stream])
      error($sformatf("stream %0d never had samples queued to flush", flush_stream));
    if (required_frames == 0) begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        if (stream_used[s] && setting("frames", s, 1) != 0)
          error($sformatf("stream %0d: the model finds frames but the case lists none", s));
      end
    end else if (u_scoreboard.frames_matched == 0) error("no frame was found");
    else if (u_scoreboard.symbols_compared == 0 && model_symbols != 0)
      error("no SYMBOL record was compared");

    u_scoreboard.check_frame_order();
    $display(
        "INFO: FRAME order checked on %0d pairs, %0d FRAMEs held past the next frame, %0d replaced",
        u_scoreboard.order_pairs_checked, u_scoreboard.frames_held_over, replaced_frames);
    if ($value$plusargs("replaced=%d", replaced_expected) && replaced_frames != replaced_expected)
      error($sformatf(
            "%0d FRAMEs replaced in their queue, the test needs %0d",
            replaced_frames,
            replaced_expected
            ));
  endtask

  // FRAME drops and stalls against the FRAME records of a stream
  function automatic void check_frame_counts(int unsigned stream, int unsigned symbols,
                                             int unsigned frames_seen,
                                             logic [31:0] counters[NUM_COUNTERS]);
    int stalled;
    bit settled = 1'b1;

    if (counters[CNT_DROPPED] < u_scoreboard.frames_replaced[stream])
      error($sformatf(
            "stream %0d: DROPPED %0d, FRAMEs replaced %0d",
            stream,
            counters[CNT_DROPPED],
            u_scoreboard.frames_replaced[stream]
            ));

    // Without symbols the buffer can drop only a FRAME, so every frame found either
    // left or was dropped
    foreach (u_scoreboard.exp_frames[stream][n])
    settled &= u_scoreboard.exp_frames[stream][n].settled;
    if (symbols == 0 && settled && !disturbed &&
        frames_seen + counters[CNT_DROPPED] != u_scoreboard.expected_frames(
            stream
        ))
      error($sformatf(
            "stream %0d: FRAME records %0d and DROPPED %0d, the model finds %0d frames",
            stream,
            frames_seen,
            counters[CNT_DROPPED],
            u_scoreboard.expected_frames(
                stream
            )
            ));

    // A FRAME that is not late and leaves after its release cycle counts as stalled
    if (stall_to == 0) return;
    stalled = u_scoreboard.stalled_frames(stream);
    if (stalled < 0)
      error($sformatf("stream %0d: a FRAME record has no known release, STALLED not checked", stream
            ));
    else if (counters[CNT_STALLED] != stalled)
      error($sformatf(
            "stream %0d: STALLED %0d, FRAME records that left after their release %0d",
            stream,
            counters[CNT_STALLED],
            stalled
            ));
  endfunction

  // Sink stall over the release cycles of every FRAME of the case, from LEAD
  // cycles ahead of the first to AFTER cycles past the last
  function automatic void plan_frame_stall(string window);
    longint unsigned lead;
    longint unsigned after;
    longint unsigned first = '1;
    longint unsigned last = 0;
    if ($sscanf(window, "%d/%d", lead, after) != 2) begin
      error($sformatf("stall_frames=%s is not LEAD/AFTER", window));
      return;
    end
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (!stream_used[s]) continue;
      foreach (u_scoreboard.exp_frames[s][n]) begin
        automatic longint unsigned due = u_scoreboard.exp_frames[s][n].release_cycle;
        if (due < first) first = due;
        if (due > last) last = due;
      end
    end
    if (last == 0 || first < lead) begin
      error("no FRAME release to stall the sink over");
      return;
    end
    stall_from = traffic_base + first - lead;
    stall_to   = traffic_base + last + after;
    u_demapper.set_window(stall_from, stall_to);
    ready_always = 1'b0;
    $display("INFO: tready low from cycle %0d to %0d", stall_from, stall_to - 1);
  endfunction

  // Test sequence

  int flush_stream = -1;
  bit check_slips = 1'b0;

  task automatic configure_sink();
    string mode;
    int unsigned percent;
    int unsigned stall;
    int unsigned period;
    if (!$value$plusargs("ready=%s", mode)) mode = "always";
    if ($sscanf(mode, "random%d", percent) == 1) begin
      u_demapper.set_random(percent);
      ready_always = 1'b0;
    end else if ($sscanf(mode, "stalls%d/%d", stall, period) == 2) begin
      u_demapper.set_stalls(stall, period);
      ready_always = 1'b0;
    end else begin
      u_demapper.set_always();
    end
  endtask

  // Every frame of the case must be found, so none may be left open by the model
  function automatic void require_settled();
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (!stream_used[s]) continue;
      foreach (u_scoreboard.exp_frames[s][n])
      if (!u_scoreboard.exp_frames[s][n].settled)
        error($sformatf(
              "stream %0d frame %0d is not settled in the model, so it may be missed", s, n));
    end
  endfunction

  function automatic bit first_frame_seen_any();
    for (int unsigned s = 0; s < NUM_STREAMS; s++) if (first_frame_seen(s)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit first_frame_seen(int unsigned stream);
    int unsigned mark = reset_marks[stream].size() == 0 ? 0 : reset_marks[stream][$];
    for (int unsigned i = mark; i < out_records[stream].size(); i++) begin
      if (out_records[stream][i].kind == REC_FRAME) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    longint unsigned reset_at = 0;
    int unsigned seed;
    int unsigned restart_number;
    int unsigned errors_before;
    bit reset_pending;
    bit record_reset_pending;
    bit config_pending[NUM_SLOTS];
    bit reset_at_edge;
    string stall_window;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("case=%s", case_path));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    configure_sink();

    @(posedge clk);
    reset_block(RESET_CYCLES);
    check_identity();

    errors_before = error_count;
    load_case();
    if (error_count != errors_before) finish_test();
    watchdog_limit = cycle + u_channelizer.beat_cycle[$] + 4 * DRAIN_CYCLES + 400_000;

    build_reference();
    configure_streams();
    check_refusals();

    // Case cycle zero on the block cycle the case asks for
    traffic_base = cycle + 16;
    while ((traffic_base - accept_from) % NUM_SLOTS != setting("slot_phase", -1, 0)) traffic_base++;
    u_scoreboard.case_base = traffic_base;
    u_channelizer.start(traffic_base, NUM_STREAMS);
    $display("INFO: %s: %0d beats from cycle %0d", case_path, u_channelizer.beat_cycle.size(),
             traffic_base);
    if ($value$plusargs("stall_frames=%s", stall_window)) plan_frame_stall(stall_window);
    if ($test$plusargs("frames_required")) require_settled();

    // Events in traffic
    reset_pending = $test$plusargs("reset_mid");
    record_reset_pending = $test$plusargs("reset_in_record");
    if (reset_pending && !$value$plusargs("reset_at=%d", reset_at))
      reset_at = default_reset_cycle();
    reset_at_edge = $test$plusargs("reset_edge");
    if (reset_at_edge) begin
      // Reset starts so that the first cycle taking input holds a case beat
      reset_pending = 1'b1;
      reset_at = edge_beat_cycle(default_reset_cycle()) - RESET_CYCLES - RESET_RELEASE_CYCLES;
    end
    if (!$value$plusargs("flush=%d", flush_stream)) flush_stream = -1;
    if (!$value$plusargs("restart_states=%d", state_stream)) state_stream = -1;
    if (!$value$plusargs("restart_burst=%d", burst_stream)) burst_stream = -1;
    check_slips = $test$plusargs("check_slips");
    if (!$value$plusargs("restart_on_slip=%d", slip_stream)) slip_stream = -1;
    all_in_job = $test$plusargs("restart_all_in_job");
    if ($value$plusargs("restart_in_job=%h", job_restart_mask)) all_in_job = 1'b1;
    if (!$value$plusargs("job_restart_delay=%d", job_restart_delay)) job_restart_delay = 0;
    if (!$value$plusargs("restart_before_slip=%d", early_slip_stream)) early_slip_stream = -1;
    if (!$value$plusargs("slip_lead=%d", early_slip_lead)) early_slip_lead = 160;
    if (early_slip_stream >= 0) plan_early_slip();
    u_scoreboard.strict_after_restart = burst_stream >= 0;
    state_not_before = traffic_base + 5000;
    random_traffic = $value$plusargs("random_traffic=%d", random_disturb_limit);
    random_due = traffic_base + RANDOM_GAP_MIN;
    if ($value$plusargs("restart=%d", restart_number)) plan_restart(restart_number);
    foreach (config_pending[s]) config_pending[s] = stream_used[s] && has_setting("config_next", s);

    while (!u_channelizer.done()) begin
      @(posedge clk);
      if (record_reset_pending && u_demapper.open && u_demapper.open_beats >= DATA_BEATS / 4) begin
        record_reset_pending = 1'b0;
        reset_in_traffic();
      end
      if (reset_pending && cycle + 1 >= traffic_base + reset_at) begin
        reset_pending = 1'b0;
        reset_in_traffic();
        if (reset_at_edge) begin
          if (accept_from != traffic_base + reset_at + RESET_CYCLES + RESET_RELEASE_CYCLES)
            error($sformatf(
                  "reset took input from cycle %0d, planned %0d",
                  accept_from,
                  traffic_base + reset_at + RESET_CYCLES + RESET_RELEASE_CYCLES
                  ));
          $display("INFO: beats in the first cycle taking input %0d, in the cycle before %0d",
                   beats_in_cycle(accept_from), beats_in_cycle(accept_from - 1));
        end
      end
      if (flush_stream >= 0 && !disabled_in_traffic[flush_stream] &&
          cycle > traffic_base + 1000 && fifo_fill[flush_stream] >= 2)
        disable_for(flush_stream, 4 * NUM_SLOTS);
      if (state_stream >= 0 && state_step < STATE_RESTARTS && cycle >= state_not_before)
        restart_in_state();
      if (burst_stream >= 0) begin
        watch_burst();
        if (burst_due != 0 && cycle + 1 >= burst_due) restart_in_burst();
      end
      if (random_traffic && cycle >= random_due) random_action();
      if (slip_stream >= 0) watch_slip();
      if (all_in_job) restart_all_in_job();
      if (early_slip_stream >= 0 && early_slip_symbol >= 0 && !early_slip_done) watch_early_slip();
      if (restart_slot != 0 && cycle + 18 >= restart_slot) begin
        restart_slot = 0;
        restart_ahead();
      end
      foreach (config_pending[s]) begin
        if (config_pending[s] && first_frame_seen(s)) begin
          config_pending[s] = 1'b0;
          u_apb.apb_write(stream_addr(s, STREAM_CONFIG), 32'(setting("config_next", s, 0)));
          $display("INFO: stream %0d CONFIG %h in cycle %0d", s, setting("config_next", s, 0),
                   cycle);
        end
      end
    end

    drain_and_check();
    finish_test();
  end

endmodule
