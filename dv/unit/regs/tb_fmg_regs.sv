// Directed APB tests of the register file and the preamble table
module tb_fmg_regs
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8
);

  localparam int unsigned NUM_SOURCES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ROUND = 32;

  // Expected layout, typed in from the register map
  localparam logic [31:0] ID_VALUE = 32'h464D_4701;
  localparam logic [31:0] CONFIG_RESET = 32'h2020_2114;
  localparam logic [31:0] CONFIG_MASK = 32'h7F3F_7F37;
  localparam logic [31:0] THRESHOLD_RESET = 32'h4000_6000;
  localparam logic [31:0] PLACEMENT_RESET = 32'hE004_0402;
  localparam logic [31:0] PLACEMENT_MASK = 32'hFFFF_3F07;

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_PARAMS = 16'h0004;
  localparam logic [15:0] ADDR_CONTROL = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] ADDR_BAD_TID = 16'h0018;
  localparam logic [15:0] ADDR_ENABLE = 16'h001C;
  localparam logic [15:0] ADDR_RESTART = 16'h0020;
  localparam logic [15:0] ADDR_TABLE = 16'h4000;

  localparam logic [15:0] OFFSET_CONFIG = 16'h00;
  localparam logic [15:0] OFFSET_THRESHOLD = 16'h04;
  localparam logic [15:0] OFFSET_PLACEMENT = 16'h08;
  localparam logic [15:0] OFFSET_STATE = 16'h0C;
  localparam logic [15:0] OFFSET_COUNTER = 16'h40;

  localparam int unsigned STATUS_IDLE = 0;
  localparam int unsigned STATUS_BUILD_PENDING = 1;
  localparam int unsigned STATUS_REF_READY = 2;

  string test_name;
  int unsigned checks;
  int unsigned cycle;

  // Clock and reset
  logic clk;
  logic rst_n;

  // Reset is asserted before the first edge so that it acts asynchronously
  initial begin
    clk = 1'b0;
    #5;
    forever #1 clk = ~clk;
  end

  // APB
  logic          [         15:0]              paddr;
  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic          [         31:0]              pwdata;
  logic          [          3:0]              pstrb;
  logic          [          2:0]              pprot;
  logic          [         31:0]              prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic                                       irq;

  // Unit side
  stream_cfg_t                                regs_all_cfg         [  NUM_SLOTS];
  logic          [NUM_SLOTS-1:0]              regs_all_enable;
  logic          [NUM_SLOTS-1:0]              regs_sched_restart;
  logic                                       regs_win_build;
  logic                                       regs_ref_write;
  logic          [    BIN_W-1:0]              regs_ref_address;
  cplx16_t                                    regs_ref_data;
  cplx16_t                                    ref_all_data;
  stream_state_e                              sched_regs_state     [  NUM_SLOTS];
  logic          [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch;
  logic          [NUM_SLOTS-1:0]              ingress_regs_empty;
  logic                                       ingress_regs_bad_tid;
  count_bus_t                                 count_bus            [NUM_SOURCES];
  logic                                       sched_regs_busy;
  logic                                       ft_regs_busy;
  logic                                       win_regs_busy;
  logic                                       chan_regs_busy;
  logic                                       out_regs_busy;
  logic                                       ft_regs_ref_ready;
  logic                                       win_ref_read;
  logic          [    BIN_W-1:0]              win_ref_address;
  logic                                       chan_ref_read;
  logic          [    BIN_W-1:0]              chan_ref_address;

  fmg_regs #(
      .NUM_STREAMS(NUM_STREAMS),
      .SAMPLE_W   (12),
      .APB_ADDR_W (16)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .regs_all_cfg        (regs_all_cfg),
      .regs_all_enable     (regs_all_enable),
      .regs_sched_restart  (regs_sched_restart),
      .regs_win_build      (regs_win_build),
      .regs_ref_write      (regs_ref_write),
      .regs_ref_address    (regs_ref_address),
      .regs_ref_data       (regs_ref_data),
      .ref_regs_data       (ref_all_data),
      .sched_regs_state    (sched_regs_state),
      .sched_all_epoch     (sched_all_epoch),
      .ingress_regs_empty  (ingress_regs_empty),
      .ingress_regs_bad_tid(ingress_regs_bad_tid),
      .ingress_regs_count  (count_bus[0]),
      .sched_regs_count    (count_bus[1]),
      .ft_regs_count       (count_bus[2]),
      .win_regs_count      (count_bus[3]),
      .chan_regs_count     (count_bus[4]),
      .out_regs_count      (count_bus[5]),
      .sched_regs_busy     (sched_regs_busy),
      .ft_regs_busy        (ft_regs_busy),
      .win_regs_busy       (win_regs_busy),
      .chan_regs_busy      (chan_regs_busy),
      .out_regs_busy       (out_regs_busy),
      .ft_regs_ref_ready   (ft_regs_ref_ready)
  );

  fmg_ref_ram u_ref_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_ref_write  (regs_ref_write),
      .regs_ref_address(regs_ref_address),
      .regs_ref_data   (regs_ref_data),
      .win_ref_read    (win_ref_read),
      .win_ref_address (win_ref_address),
      .chan_ref_read   (chan_ref_read),
      .chan_ref_address(chan_ref_address),
      .ref_all_data    (ref_all_data)
  );

  // Reference model
  logic        [            31:0] table_model            [      FFT_N];
  logic        [            31:0] config_model           [NUM_STREAMS];
  logic        [            31:0] threshold_model        [NUM_STREAMS];
  logic        [            31:0] placement_model        [NUM_STREAMS];
  logic        [            31:0] counter_model          [NUM_STREAMS] [NUM_COUNTERS];
  logic        [            31:0] bad_tid_model;
  logic        [             9:0] irq_model;
  logic        [             9:0] irq_enable_model;
  logic        [            31:0] enable_model;

  // Counter accesses wait for the drain of their stream, which stream s
  // gets in the cycles where the round (cycles since reset) is s modulo 32.
  // The drain returns or clears every event up to and including its cycle.
  int unsigned                    round_model;
  logic                           access_waiting;
  logic                           access_drained;
  int unsigned                    access_drain_cycle;
  int unsigned                    access_stream;
  int unsigned                    access_counter;
  logic                           access_clear;
  logic        [            31:0] access_expected;
  int unsigned                    last_waits;

  // Events seen on the buses, for IRQ_STATUS one cycle later
  logic        [NUM_COUNTERS-1:0] event_landing;
  logic                           bad_tid_landing;
  logic                           ready_landing;
  logic                           pending_model;
  logic                           taken_model;

  // Set by the APB task for the edge that ends an access phase
  logic                           clear_bad_tid_now;
  logic        [             9:0] irq_clear_now;
  logic                           irq_enable_write_now;
  logic        [             9:0] irq_enable_write_value;

  function automatic void fail(string reason);
    $display("FAIL: %s %s", test_name, reason);
    $fatal(1);
  endfunction

  function automatic void check(logic ok, string what);
    checks++;
    if (ok !== 1'b1) begin
      fail(what);
    end
  endfunction

  function automatic logic [31:0] lanes(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [15:0] stream_addr(int unsigned s, logic [15:0] offset);
    return 16'h1000 + 16'(s * 128) + offset;
  endfunction

  function automatic logic [15:0] counter_addr(int unsigned s, int unsigned c);
    return stream_addr(s, OFFSET_COUNTER + 16'(4 * c));
  endfunction

  // Count buses reporting each counter: 0 ingress, 1 scheduler, 2 fine
  // timing, 3 window reader, 4 channel estimator, 5 output buffer
  function automatic logic [NUM_SOURCES-1:0] sources_of(int unsigned c);
    unique case (c)
      CNT_ACCEPTED, CNT_OVERFLOW, CNT_DISABLED: return 6'b000001;
      CNT_FALSE: return 6'b000110;
      CNT_LATE: return 6'b000100;
      CNT_EVICTED, CNT_SLIPS: return 6'b001000;
      CNT_STALE: return 6'b111110;
      CNT_FLUSHED: return 6'b000010;
      default: return 6'b100000;
    endcase
  endfunction

  function automatic int unsigned source_count(int unsigned c);
    return $countones(sources_of(c));
  endfunction

  // Stream and counter of a counter address that exists, or 0
  function automatic logic counter_target(logic [15:0] addr, output int unsigned s,
                                          output int unsigned c);
    int unsigned offset;
    s = (32'(addr) - 32'h1000) >> 7;
    offset = 32'(addr) & 32'h7F;
    c = (offset - 32'(OFFSET_COUNTER)) >> 2;
    return addr >= 16'h1000 && addr < 16'h2000 && s < NUM_STREAMS && addr[1:0] == 2'd0
        && offset >= 32'(OFFSET_COUNTER) && c < NUM_COUNTERS;
  endfunction

  // Interrupt bit of each counter, -1 for none
  function automatic int irq_bit_of(int unsigned c);
    unique case (c)
      CNT_OVERFLOW: return 0;
      CNT_DROPPED:  return 2;
      CNT_EVICTED:  return 3;
      CNT_LATE:     return 4;
      CNT_FALSE:    return 5;
      CNT_FRAMES:   return 6;
      CNT_STALE:    return 8;
      CNT_STALLED:  return 9;
      default:      return -1;
    endcase
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
    end
  end

  // Model of counters, bad TID count and interrupt status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          counter_model[s][c] = '0;
        end
      end
      bad_tid_model = '0;
      event_landing = '0;
      bad_tid_landing = 1'b0;
      irq_model = '0;
      irq_enable_model = '0;
      ready_landing = 1'b0;
      pending_model = 1'b0;
      taken_model = 1'b0;
    end else begin
      logic [9:0] irq_set;
      irq_set = '0;

      // This cycle's events, then the drain that a waiting access sees
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          for (int b = 0; b < NUM_SOURCES; b++) begin
            if (count_bus[b][c].valid && count_bus[b][c].stream == STREAM_W'(s)) begin
              counter_model[s][c] = counter_model[s][c] + 1;
            end
          end
        end
      end
      if (access_waiting && !access_drained && cycle == access_drain_cycle) begin
        access_expected = counter_model[access_stream][access_counter];
        if (access_clear) begin
          counter_model[access_stream][access_counter] = '0;
        end
        access_drained = 1'b1;
      end

      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (event_landing[c] && irq_bit_of(c) >= 0) begin
          irq_set[irq_bit_of(c)] = 1'b1;
        end
      end

      if (clear_bad_tid_now) begin
        bad_tid_model = 32'(bad_tid_landing);
      end else begin
        bad_tid_model = bad_tid_model + 32'(bad_tid_landing);
      end
      irq_set[1] = irq_set[1] | bad_tid_landing;
      // A build is done once the window reader has taken it, gone idle
      // again, and the reference is ready
      irq_set[7] = taken_model && !win_regs_busy && ready_landing;
      if (regs_win_build) begin
        pending_model = 1'b1;
        taken_model   = 1'b0;
      end else if (irq_set[7]) begin
        pending_model = 1'b0;
        taken_model   = 1'b0;
      end else if (pending_model && win_regs_busy) begin
        taken_model = 1'b1;
      end
      irq_model = (irq_model & ~irq_clear_now) | irq_set;
      if (irq_enable_write_now) begin
        irq_enable_model = irq_enable_write_value;
      end

      // Sample this cycle's events
      event_landing = '0;
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        for (int b = 0; b < NUM_SOURCES; b++) begin
          event_landing[c] = event_landing[c] | count_bus[b][c].valid;
        end
      end
      bad_tid_landing = ingress_regs_bad_tid;
      ready_landing = ft_regs_ref_ready;

      clear_bad_tid_now = 1'b0;
      irq_clear_now = '0;
      irq_enable_write_now = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_model <= 0;
    end else begin
      round_model <= (round_model + 1) % ROUND;
    end
  end

  // Interrupt output follows status and enable, and pready is high outside
  // reset unless an access waits
  int unsigned reset_age;

  always @(posedge clk) begin
    reset_age <= rst_n ? reset_age + 1 : 0;
  end

  always @(negedge clk) begin
    if (rst_n && cycle > 4) begin
      check(irq == |(irq_model & irq_enable_model), "irq level");
    end
    if (!rst_n) begin
      check(!irq, "irq in reset");
    end
    if (rst_n && reset_age >= 1 && !psel) begin
      check(pready, "pready outside a transfer");
    end
  end

  // Stimulus is driven with blocking assignments at the falling edge. Two
  // nonblocking writes to one variable in one time step from a task that
  // waits are committed out of order by the simulator, so we avoid them.
  // Every task is called right after a rising edge and returns right after
  // one.
  int unsigned bus_generation;
  int unsigned event_generation;
  int unsigned bad_tid_generation;

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int unsigned waited;
    int unsigned expected_waits;
    int unsigned generation;
    int unsigned s;
    int unsigned c;
    logic is_counter;
    bus_generation++;
    generation = bus_generation;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'hDEAD_BEEF;
    pstrb = write ? strb : 4'h0;

    // A counter access is served by the first drain of its stream after
    // the setup cycle, and pready rises two cycles after that drain.
    expected_waits = 0;
    is_counter = counter_target(addr, s, c);
    if (is_counter) begin
      int unsigned delta;
      delta = ((s + 2 * ROUND - round_model - 1) % ROUND) + 1;
      expected_waits = delta + 1;
      access_stream = s;
      access_counter = c;
      access_clear = write && strb != 4'h0;
      access_drain_cycle = cycle + delta;
      access_drained = 1'b0;
      access_waiting = 1'b1;
    end

    @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    while (!pready) begin
      waited++;
      if (waited > ROUND + 8) begin
        fail($sformatf("access to 0x%04h still waits", addr));
      end
      @(negedge clk);
    end
    check(waited == expected_waits, $sformatf(
          "access to 0x%04h took %0d wait states, expected %0d", addr, waited, expected_waits));
    last_waits = waited;
    rdata = prdata;
    err = pslverr;
    if (is_counter) begin
      check(access_drained && !err, $sformatf("counter access 0x%04h drained", addr));
      access_waiting = 1'b0;
    end
    note_access(write, addr, data, strb, err);
    @(posedge clk);
    fork
      begin
        @(negedge clk);
        if (bus_generation == generation) begin
          psel = 1'b0;
          penable = 1'b0;
        end
      end
    join_none
  endtask

  // Side effects of a completed access on the model
  function automatic void note_access(logic write, logic [15:0] addr, logic [31:0] data,
                                      logic [3:0] strb, logic err);
    int unsigned s;
    int unsigned offset;
    if (!write || err) begin
      return;
    end
    if (addr == ADDR_IRQ_STATUS) begin
      irq_clear_now = 10'(data & lanes(strb));
    end else if (addr == ADDR_IRQ_ENABLE) begin
      irq_enable_write_now   = 1'b1;
      irq_enable_write_value = 10'((32'(irq_enable_model) & ~lanes(strb)) | (data & lanes(strb)));
    end else if (addr == ADDR_BAD_TID) begin
      clear_bad_tid_now = strb != 4'h0;
    end else if (addr == ADDR_ENABLE) begin
      enable_model = ((enable_model & ~lanes(strb)) | (data & lanes(strb))) &
          32'((64'd1 << NUM_STREAMS) - 1);
    end else if (addr >= ADDR_TABLE && addr < ADDR_TABLE + 16'h400) begin
      table_model[(addr-ADDR_TABLE)>>2] = data;
    end else if (addr >= 16'h1000 && addr < 16'h2000) begin
      s = (addr - 16'h1000) >> 7;
      offset = 32'(addr) & 32'h7F;
      if (offset == OFFSET_CONFIG) begin
        config_model[s] = ((config_model[s] & ~lanes(strb)) | (data & lanes(strb))) & CONFIG_MASK;
      end else if (offset == OFFSET_THRESHOLD) begin
        threshold_model[s] = (threshold_model[s] & ~lanes(strb)) | (data & lanes(strb));
      end else if (offset == OFFSET_PLACEMENT) begin
        placement_model[s] = ((placement_model[s] & ~lanes(strb)) | (data & lanes(strb))) &
            PLACEMENT_MASK;
      end
    end
  endfunction

  task automatic write_ok(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    check(!err, $sformatf("write 0x%04h answered pslverr", addr));
  endtask

  task automatic write_err(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    check(err, $sformatf("write 0x%04h strobe %h should answer pslverr", addr, strb));
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err);
    check(!err, $sformatf("read 0x%04h answered pslverr", addr));
    check(rdata == expected, $sformatf("read 0x%04h gave %08h, expected %08h", addr, rdata, expected
          ));
  endtask

  // A counter read returns what the model saw at the drain. The value is
  // handed back for checks of our own.
  task automatic read_counter(int unsigned s, int unsigned c, output logic [31:0] value);
    logic err;
    apb(1'b0, counter_addr(s, c), '0, '0, value, err);
    check(value == access_expected, $sformatf(
          "counter %0d of stream %0d read %08h, expected %08h", c, s, value, access_expected));
  endtask

  task automatic read_counter_expect(int unsigned s, int unsigned c, logic [31:0] expected);
    logic [31:0] value;
    read_counter(s, c, value);
    check(value == expected, $sformatf(
          "counter %0d of stream %0d read %08h, expected %08h by the test", c, s, value, expected));
  endtask

  task automatic clear_counter(int unsigned s, int unsigned c);
    write_ok(counter_addr(s, c), $urandom, 4'($urandom_range(15, 1)));
  endtask

  task automatic read_err(logic [15:0] addr);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err);
    check(err, $sformatf("read 0x%04h should answer pslverr", addr));
    check(rdata == '0, $sformatf("read 0x%04h with pslverr gave data", addr));
  endtask

  task automatic idle_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Unit stand-ins
  task automatic quiet_units();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      sched_regs_state[s] <= ST_IDLE;
    end
    ingress_regs_empty <= '1;
    sched_regs_busy <= 1'b0;
    ft_regs_busy <= 1'b0;
    win_regs_busy <= 1'b0;
    out_regs_busy <= 1'b0;
  endtask

  // Channel estimator stand-in: reads random bins while enabled and checks
  // them. Its busy flag rises one cycle after its first read.
  logic chan_active;
  logic chan_check_q;
  logic [BIN_W-1:0] chan_address_q;

  always @(posedge clk) begin
    if (chan_check_q) begin
      check(ref_all_data == table_model[chan_address_q], "channel estimator read data");
    end
    chan_check_q   <= chan_ref_read;
    chan_address_q <= chan_ref_address;
    if (chan_active) begin
      chan_ref_read <= 1'b1;
      chan_ref_address <= BIN_W'($urandom);
      chan_regs_busy <= chan_ref_read;
    end else begin
      chan_ref_read  <= 1'b0;
      chan_regs_busy <= 1'b0;
    end
  end

  // Window reader stand-in: on a build it reads the whole table in column
  // order and checks every word.
  task automatic window_reader_build();
    logic [BIN_W-1:0] address;
    @(posedge clk);
    win_regs_busy <= 1'b1;
    for (int i = 0; i < FFT_N + 1; i++) begin
      if (i < FFT_N) begin
        address = BIN_W'((i % 4) * 64 + i / 4);
        win_ref_read <= 1'b1;
        win_ref_address <= address;
      end else begin
        win_ref_read <= 1'b0;
      end
      @(posedge clk);
      if (i > 0) begin
        check(ref_all_data == table_model[BIN_W'(((i-1)%4)*64+(i-1)/4)],
              "window reader build data");
      end
    end
    win_regs_busy <= 1'b0;
  endtask

  logic build_seen;
  int unsigned build_pulses;

  always @(posedge clk) begin
    if (rst_n && regs_win_build) begin
      build_pulses++;
      build_seen <= 1'b1;
    end
  end

  // Global reset, with the bus idle
  task automatic global_reset();
    rst_n <= 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    ft_regs_ref_ready <= 1'b0;
    idle_cycles(3);
    enable_model = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      config_model[s] = CONFIG_RESET;
      threshold_model[s] = THRESHOLD_RESET;
      placement_model[s] = PLACEMENT_RESET;
    end
    rst_n <= 1'b1;
  endtask

  // Tests
  task automatic test_reset_values();
    read_expect(ADDR_ID, ID_VALUE);
    read_expect(ADDR_PARAMS, {16'(DECISION_LATENCY / 16), 3'd0, 5'd12, 2'd0, 6'(NUM_STREAMS)});
    read_expect(ADDR_CONTROL, '0);
    read_expect(ADDR_STATUS, 32'(1 << STATUS_IDLE));
    read_expect(ADDR_IRQ_STATUS, '0);
    read_expect(ADDR_IRQ_ENABLE, '0);
    read_expect(ADDR_BAD_TID, '0);
    read_expect(ADDR_ENABLE, '0);
    read_expect(ADDR_RESTART, '0);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      read_expect(stream_addr(s, OFFSET_CONFIG), CONFIG_RESET);
      read_expect(stream_addr(s, OFFSET_THRESHOLD), THRESHOLD_RESET);
      read_expect(stream_addr(s, OFFSET_PLACEMENT), PLACEMENT_RESET);
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        read_counter_expect(s, c, '0);
      end
    end
    check(regs_all_enable == '0 && regs_sched_restart == '0 && !regs_win_build,
          "command outputs after reset");
    for (int s = 0; s < NUM_SLOTS; s++) begin
      check(
          regs_all_cfg[s].cp_sel == CP_QUARTER && regs_all_cfg[s].pseudo_enable
            && regs_all_cfg[s].alpha_shift == 2'd1 && regs_all_cfg[s].lambda == 7'd33
            && regs_all_cfg[s].search_half == 6'd32 && regs_all_cfg[s].xcorr_early == 7'd32
            && regs_all_cfg[s].thr64 == 16'h6000 && regs_all_cfg[s].thr128 == 16'h4000
            && regs_all_cfg[s].arrival_shift == 3'd2 && regs_all_cfg[s].backoff == 6'd4
            && regs_all_cfg[s].symbols == 8'd4 && regs_all_cfg[s].far_reach == 8'd224,
          $sformatf("reset configuration of stream %0d", s));
    end
  endtask

  function automatic void check_cfg_outputs();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic [31:0] cfg_word;
      logic [31:0] place_word;
      cfg_word   = config_model[s];
      place_word = placement_model[s];
      check(
          regs_all_cfg[s].cp_sel == cp_sel_e'(cfg_word[1:0])
            && regs_all_cfg[s].pseudo_enable == cfg_word[2]
            && regs_all_cfg[s].alpha_shift == cfg_word[5:4]
            && regs_all_cfg[s].lambda == cfg_word[14:8]
            && regs_all_cfg[s].search_half == (cfg_word[21:16] > 32 ? 6'd32 : cfg_word[21:16])
            && regs_all_cfg[s].xcorr_early == (cfg_word[30:24] > 48 ? 7'd48 : cfg_word[30:24])
            && regs_all_cfg[s].thr64 == threshold_model[s][15:0]
            && regs_all_cfg[s].thr128 == threshold_model[s][31:16]
            && regs_all_cfg[s].arrival_shift == place_word[2:0]
            && regs_all_cfg[s].backoff == place_word[13:8]
            && regs_all_cfg[s].symbols == (place_word[23:16] > 200 ? 8'd200 : place_word[23:16])
            && regs_all_cfg[s].far_reach == (place_word[31:24] > 224 ? 8'd224 : place_word[31:24]),
          $sformatf("configuration outputs of stream %0d", s));
    end
  endfunction

  task automatic test_read_write();
    // Full words, including values past the clamps
    for (int s = 0; s < NUM_STREAMS; s++) begin
      write_ok(stream_addr(s, OFFSET_CONFIG), $urandom);
      write_ok(stream_addr(s, OFFSET_THRESHOLD), $urandom);
      write_ok(stream_addr(s, OFFSET_PLACEMENT), $urandom);
    end
    write_ok(stream_addr(0, OFFSET_CONFIG), 32'h7F3F_0000);
    write_ok(stream_addr(NUM_STREAMS - 1, OFFSET_CONFIG), 32'h3020_0000);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      read_expect(stream_addr(s, OFFSET_CONFIG), config_model[s]);
      read_expect(stream_addr(s, OFFSET_THRESHOLD), threshold_model[s]);
      read_expect(stream_addr(s, OFFSET_PLACEMENT), placement_model[s]);
    end
    check_cfg_outputs();
    check(regs_all_cfg[0].search_half == 6'd32 && regs_all_cfg[0].xcorr_early == 7'd48,
          "clamped fields");
    write_ok(stream_addr(0, OFFSET_PLACEMENT), 32'h00C9_0000);
    idle_cycles(1);
    check(regs_all_cfg[0].symbols == 8'd200, "SYMBOLS 201 acts as 200");
    write_ok(stream_addr(0, OFFSET_PLACEMENT), 32'h00C8_0000);
    idle_cycles(1);
    check(regs_all_cfg[0].symbols == 8'd200, "SYMBOLS 200");
    write_ok(stream_addr(0, OFFSET_PLACEMENT), 32'h00C7_0000);
    idle_cycles(1);
    check(regs_all_cfg[0].symbols == 8'd199, "SYMBOLS 199");
    read_expect(stream_addr(0, OFFSET_PLACEMENT), 32'h00C7_0000);
    write_ok(stream_addr(0, OFFSET_PLACEMENT), 32'hE100_0000);
    idle_cycles(1);
    check(regs_all_cfg[0].far_reach == 8'd224, "FAR_REACH 225 acts as 224");
    write_ok(stream_addr(0, OFFSET_PLACEMENT), 32'hE000_0000);
    idle_cycles(1);
    check(regs_all_cfg[0].far_reach == 8'd224, "FAR_REACH 224");
    write_ok(stream_addr(0, OFFSET_PLACEMENT), 32'hDF00_0000);
    idle_cycles(1);
    check(regs_all_cfg[0].far_reach == 8'd223, "FAR_REACH 223");
    read_expect(stream_addr(0, OFFSET_PLACEMENT), 32'hDF00_0000);

    write_ok(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF);
    read_expect(ADDR_IRQ_ENABLE, 32'h3FF);
    write_ok(ADDR_IRQ_ENABLE, 32'h0);
    read_expect(ADDR_IRQ_ENABLE, 32'h0);
    write_ok(ADDR_ENABLE, 32'hFFFF_FFFF);
    read_expect(ADDR_ENABLE, enable_model);
    check(regs_all_enable == NUM_SLOTS'(enable_model), "enable outputs");
    write_ok(ADDR_ENABLE, 32'h0);
    read_expect(ADDR_ENABLE, '0);
  endtask

  task automatic test_byte_strobes();
    for (int i = 0; i < 40; i++) begin
      int unsigned s;
      logic [3:0] strb;
      s = $urandom_range(NUM_STREAMS - 1);
      strb = 4'($urandom);
      write_ok(stream_addr(s, OFFSET_CONFIG), $urandom, strb);
      write_ok(stream_addr(s, OFFSET_THRESHOLD), $urandom, 4'($urandom));
      write_ok(stream_addr(s, OFFSET_PLACEMENT), $urandom, 4'($urandom));
      read_expect(stream_addr(s, OFFSET_CONFIG), config_model[s]);
      read_expect(stream_addr(s, OFFSET_THRESHOLD), threshold_model[s]);
      read_expect(stream_addr(s, OFFSET_PLACEMENT), placement_model[s]);
    end
    check_cfg_outputs();

    write_ok(ADDR_IRQ_ENABLE, 32'h0000_02FF, 4'b0010);
    read_expect(ADDR_IRQ_ENABLE, 32'h200);
    write_ok(ADDR_IRQ_ENABLE, 32'h0, 4'b0011);
    write_ok(ADDR_ENABLE, 32'hFFFF_FFFF, 4'b0001);
    read_expect(ADDR_ENABLE, enable_model);
    write_ok(ADDR_ENABLE, 32'h0, 4'hF);

    // A write with no lane enabled changes nothing and clears nothing
    pulse_bad_tid();
    idle_cycles(2);
    write_ok(ADDR_BAD_TID, 32'h0, 4'h0);
    read_expect(ADDR_BAD_TID, 32'd1);
    write_ok(ADDR_BAD_TID, 32'h0, 4'b0100);
    read_expect(ADDR_BAD_TID, 32'd0);

    // BUILD bit sits in lane 0
    build_pulses = 0;
    write_ok(ADDR_CONTROL, 32'h1, 4'b1110);
    idle_cycles(2);
    check(build_pulses == 0, "BUILD without lane 0");

    // RESTART per lane
    if (NUM_STREAMS > 8) begin
      fork
        write_ok(ADDR_RESTART, 32'hFFFF_FFFF, 4'b0010);
        begin
          @(posedge regs_sched_restart[8]);
          check(regs_sched_restart == NUM_SLOTS'(32'h0000_FF00 & 32'((64'd1 << NUM_STREAMS) - 1)),
                "restart lanes");
        end
      join
    end
  endtask

  task automatic test_pslverr();
    logic [31:0] saved;
    saved = config_model[0];

    // Unmapped and misaligned
    read_err(16'h0024);
    read_err(16'h0FFC);
    read_err(16'h0002);
    read_err(stream_addr(0, 16'h01));
    write_err(16'h0024, 32'h1);
    write_err(stream_addr(0, 16'h10), 32'h1);
    read_err(stream_addr(0, 16'h3C));
    read_err(stream_addr(0, OFFSET_COUNTER + 16'(4 * NUM_COUNTERS)));
    read_err(stream_addr(0, 16'h7C));
    read_err(16'h2000);
    read_err(16'h3000);
    read_err(16'h4400);
    read_err(16'h8000);
    read_err(16'hF000);
    write_err(stream_addr(0, 16'h02), 32'hFFFF_FFFF);

    // Read-only registers
    write_err(ADDR_ID, 32'h0);
    write_err(ADDR_PARAMS, 32'h0);
    write_err(ADDR_STATUS, 32'hFFFF_FFFF);
    write_err(stream_addr(0, OFFSET_STATE), 32'h0);
    read_expect(ADDR_ID, ID_VALUE);

    // Streams past NUM_STREAMS
    if (NUM_STREAMS < NUM_SLOTS) begin
      read_err(stream_addr(NUM_STREAMS, OFFSET_CONFIG));
      write_err(stream_addr(NUM_STREAMS, OFFSET_CONFIG), 32'h0);
      read_err(stream_addr(NUM_SLOTS - 1, OFFSET_STATE));
      read_err(counter_addr(NUM_STREAMS, 0));
      check(last_waits == 0, "counter of a missing stream answered at once");
      write_err(counter_addr(NUM_SLOTS - 1, 0), 32'h0);
      check(last_waits == 0, "counter clear of a missing stream answered at once");
    end

    // Table write with a partial strobe
    write_ok(ADDR_TABLE + 16'h10, 32'h1234_5678);
    write_err(ADDR_TABLE + 16'h10, 32'hFFFF_FFFF, 4'h7);
    write_err(ADDR_TABLE + 16'h10, 32'hFFFF_FFFF, 4'h0);
    read_expect(ADDR_TABLE + 16'h10, 32'h1234_5678);

    // Protection bits do not matter
    pprot = 3'b111;
    write_ok(stream_addr(0, OFFSET_CONFIG), saved);
    read_expect(stream_addr(0, OFFSET_CONFIG), saved);
    pprot = 3'b000;
  endtask

  // Events around the drain that serves an access. Events up to and
  // including the drain cycle are read (or discarded by a clear), and events
  // of the next cycle are left for the next drain.
  task automatic test_counter_drain_edges();
    for (int i = 0; i < 3 * NUM_COUNTERS; i++) begin
      int unsigned s;
      int unsigned c;
      int unsigned delta;
      int unsigned kind;
      int unsigned n_before;
      int unsigned n_drain;
      int unsigned n_next;
      logic [31:0] base;
      logic [31:0] value;
      s = $urandom_range(NUM_STREAMS - 1);
      c = i % NUM_COUNTERS;
      kind = i / NUM_COUNTERS;
      delta = $urandom_range(ROUND, 3);
      n_before = (kind == 2) ? $urandom_range(source_count(c), 1) : 0;
      n_drain = $urandom_range(source_count(c), 1);
      n_next = $urandom_range(source_count(c), 1);

      read_counter(s, c, base);
      setup_at_round((s + 2 * ROUND - delta) % ROUND);
      fork
        if (kind == 0) begin
          read_counter(s, c, value);
        end else begin
          clear_counter(s, c);
        end
        begin
          @(negedge clk);
          events_around(s, c, cycle + delta, n_before, n_drain, n_next);
        end
      join
      check(last_waits == delta + 1, "wait states from the round position");
      if (kind == 0) begin
        check(value == base + 32'(n_drain), "a read sees the events of its drain cycle");
      end
      read_counter(s, c, value);
      check(value == (kind == 0 ? base + 32'(n_drain + n_next) : 32'(n_next)),
            "events after the drain are kept, earlier ones cleared");
    end

    // The bad TID count keeps the old rule
    fork
      write_ok(ADDR_BAD_TID, 32'h0, 4'b0001);
      begin
        pulse_bad_tid();
      end
    join
    idle_cycles(2);
    read_expect(ADDR_BAD_TID, 32'd1);
    write_ok(ADDR_BAD_TID, 32'h0);
    read_expect(ADDR_BAD_TID, 32'd0);
  endtask

  // Called at a falling edge. Drives the counter's events in the cycles
  // before, at and after the given drain cycle.
  task automatic events_around(int unsigned s, int unsigned c, int unsigned drain_cycle,
                               int unsigned n_before, int unsigned n_drain, int unsigned n_next);
    event_generation++;
    while (cycle != drain_cycle - 1) begin
      @(negedge clk);
    end
    drive_event(s, c, n_before);
    @(negedge clk);
    drive_event(s, c, n_drain);
    @(negedge clk);
    drive_event(s, c, n_next);
    @(negedge clk);
    drive_event(s, c, 0);
    @(posedge clk);
  endtask

  // Two reads of one stream back to back, and of two streams
  task automatic test_counter_back_to_back();
    for (int i = 0; i < 8; i++) begin
      int unsigned s;
      int unsigned other;
      int unsigned c;
      logic [31:0] value;
      s = $urandom_range(NUM_STREAMS - 1);
      other = (s + $urandom_range(NUM_STREAMS - 1)) % NUM_STREAMS;
      c = $urandom_range(NUM_COUNTERS - 1);
      read_counter(s, c, value);
      read_counter(s, (c + 1) % NUM_COUNTERS, value);
      check(last_waits == ROUND - 2, "second read of one stream");
      read_counter(other, c, value);
      check(last_waits == ((other + 2 * ROUND - s - 4) % ROUND) + 2, "read of another stream");
    end
  endtask

  // Every source of every counter reports one stream in every cycle for
  // three rounds, so each pending count reaches its largest value
  task automatic test_counter_full_rate();
    int unsigned s;
    logic [31:0] base[NUM_COUNTERS];
    s = $urandom_range(NUM_STREAMS - 1);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      read_counter(s, c, base[c]);
    end
    event_generation++;
    @(negedge clk);
    for (int i = 0; i < 3 * ROUND; i++) begin
      for (int b = 0; b < NUM_SOURCES; b++) begin
        count_bus[b] = '0;
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          logic [NUM_SOURCES-1:0] sources;
          sources = sources_of(c);
          count_bus[b][c].valid = sources[b];
          count_bus[b][c].stream = STREAM_W'(s);
        end
      end
      @(negedge clk);
    end
    for (int b = 0; b < NUM_SOURCES; b++) begin
      count_bus[b] = '0;
    end
    @(posedge clk);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      read_counter_expect(s, c, base[c] + 32'(3 * ROUND * source_count(c)));
    end

    // Five STALE events of one stream in one cycle
    pulse_event(s, CNT_STALE, 5);
    read_counter_expect(s, CNT_STALE, base[CNT_STALE] + 32'(3 * ROUND * 5 + 5));
    write_ok(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // Reads and clears set up at every position of the round relative to
  // their stream's drain, in the middle of bursts on every source
  task automatic test_counter_round_positions();
    for (int kind = 0; kind < 2; kind++) begin
      burst_stop = 1'b0;
      fork
        burst();
        begin
          for (int delta = 1; delta <= ROUND; delta++) begin
            int unsigned s;
            int unsigned c;
            logic [31:0] value;
            s = $urandom_range(NUM_STREAMS - 1);
            c = $urandom_range(NUM_COUNTERS - 1);
            setup_at_round((s + 2 * ROUND - delta) % ROUND);
            if (kind == 0) begin
              read_counter(s, c, value);
            end else begin
              clear_counter(s, c);
            end
            check(last_waits == delta + 1, "wait states from the round position");
          end
          burst_stop = 1'b1;
        end
      join
    end
    check_all_counters();
    write_ok(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // Events on every source until burst_stop. In some cycles every source
  // reports one stream, in others any slot number, including missing streams.
  logic burst_stop;

  task automatic burst();
    event_generation++;
    while (!burst_stop) begin
      int unsigned mode;
      int unsigned focus;
      @(negedge clk);
      mode  = $urandom_range(3);
      focus = $urandom_range(NUM_STREAMS - 1);
      for (int b = 0; b < NUM_SOURCES; b++) begin
        count_bus[b] = '0;
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          logic [NUM_SOURCES-1:0] sources;
          sources = sources_of(c);
          if (sources[b]) begin
            unique case (mode)
              0: begin
                count_bus[b][c].valid  = 1'b1;
                count_bus[b][c].stream = STREAM_W'(focus);
              end
              1: begin
                count_bus[b][c].valid  = 1'b1;
                count_bus[b][c].stream = STREAM_W'($urandom_range(NUM_SLOTS - 1));
              end
              default: begin
                count_bus[b][c].valid  = 1'($urandom_range(1));
                count_bus[b][c].stream = STREAM_W'($urandom_range(NUM_STREAMS - 1));
              end
            endcase
          end
        end
      end
    end
    @(negedge clk);
    for (int b = 0; b < NUM_SOURCES; b++) begin
      count_bus[b] = '0;
    end
    @(posedge clk);
  endtask

  task automatic check_all_counters();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        logic [31:0] value;
        read_counter(s, c, value);
      end
    end
  endtask

  // Returns right after the rising edge that starts a cycle at round
  // position p, so that an access started now has its setup phase there
  task automatic setup_at_round(int unsigned p);
    @(negedge clk);
    while (round_model != (p + ROUND - 1) % ROUND) begin
      @(negedge clk);
    end
    @(posedge clk);
  endtask

  // Sets, at a falling edge, one event for each of the first n sources of
  // counter c and nothing else
  function automatic void drive_event(int unsigned s, int unsigned c, int unsigned n);
    logic [NUM_SOURCES-1:0] sources;
    int unsigned taken;
    sources = sources_of(c);
    taken   = 0;
    for (int b = 0; b < NUM_SOURCES; b++) begin
      count_bus[b] = '0;
      if (sources[b] && taken < n) begin
        count_bus[b][c].valid  = 1'b1;
        count_bus[b][c].stream = STREAM_W'(s);
        taken++;
      end
    end
  endfunction

  // One cycle of events from the first units that report the counter. Call
  // right after a rising edge; returns right after the next one.
  task automatic pulse_event(int unsigned s, int unsigned c, int unsigned sources);
    int unsigned generation;
    event_generation++;
    generation = event_generation;
    @(negedge clk);
    drive_event(s, c, sources);
    @(posedge clk);
    fork
      begin
        @(negedge clk);
        if (event_generation == generation) begin
          for (int b = 0; b < NUM_SOURCES; b++) begin
            count_bus[b] = '0;
          end
        end
      end
    join_none
  endtask

  task automatic pulse_bad_tid();
    int unsigned generation;
    bad_tid_generation++;
    generation = bad_tid_generation;
    @(negedge clk);
    ingress_regs_bad_tid = 1'b1;
    @(posedge clk);
    fork
      begin
        @(negedge clk);
        if (bad_tid_generation == generation) begin
          ingress_regs_bad_tid = 1'b0;
        end
      end
    join_none
  endtask

  task automatic test_counters_random();
    event_generation++;
    for (int i = 0; i < 300; i++) begin
      @(negedge clk);
      for (int b = 0; b < NUM_SOURCES; b++) begin
        count_bus[b] = '0;
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          logic [NUM_SOURCES-1:0] sources;
          sources = sources_of(c);
          count_bus[b][c].valid = sources[b] && ($urandom_range(3) == 0);
          count_bus[b][c].stream = STREAM_W'($urandom_range(NUM_SLOTS - 1));
        end
      end
      @(posedge clk);
    end
    @(negedge clk);
    for (int b = 0; b < NUM_SOURCES; b++) begin
      count_bus[b] = '0;
    end
    @(posedge clk);
    check_all_counters();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        write_ok(counter_addr(s, c), 32'h0);
      end
    end
    read_counter_expect(0, 0, 32'd0);
    write_ok(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    read_expect(ADDR_IRQ_STATUS, 32'd0);
  endtask

  // Counters wrap at 32 bits. The count is preset through the hierarchy,
  // in the middle of the round and after a quiet round, when the RAM word
  // holds every event of the stream.
  task automatic test_counter_wrap();
    int unsigned s;
    s = NUM_STREAMS - 1;
    idle_cycles(ROUND + 2);
    setup_at_round((s + ROUND / 2) % ROUND);
    @(negedge clk);
    u_regs.u_counters.u_ram.g_model.memory[s][CNT_STALE*COUNTER_W+:COUNTER_W] = 32'hFFFF_FFFE;
    counter_model[s][CNT_STALE] = 32'hFFFF_FFFE;
    @(posedge clk);
    read_counter_expect(s, CNT_STALE, 32'hFFFF_FFFE);
    pulse_event(s, CNT_STALE, 3);
    read_counter_expect(s, CNT_STALE, 32'd1);
    clear_counter(s, CNT_STALE);
    read_counter_expect(s, CNT_STALE, 32'd0);
    write_ok(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // A global reset at several positions of the round, in the middle of a
  // burst, and a counter access in the first cycle after it
  task automatic test_counter_reset_mid_round();
    for (int i = 0; i < 6; i++) begin
      int unsigned s;
      int unsigned c;
      logic [31:0] value;
      s = (i % 2 == 0) ? 0 : $urandom_range(NUM_STREAMS - 1);
      c = $urandom_range(NUM_COUNTERS - 1);
      burst_stop = 1'b0;
      fork
        burst();
        begin
          setup_at_round($urandom_range(ROUND - 1));
          global_reset();
          read_counter(s, c, value);
          check(last_waits == (s == 0 ? ROUND + 1 : s + 1), "first access after reset");
          read_counter(s, (c + 1) % NUM_COUNTERS, value);
          burst_stop = 1'b1;
        end
      join
    end

    // Quiet after reset, every counter reads zero
    global_reset();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      read_counter_expect(s, $urandom_range(NUM_COUNTERS - 1), 32'd0);
    end
    check_all_counters();
    write_ok(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_irq();
    // Every source sets its own bit
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      pulse_event(0, c, 1);
      idle_cycles(2);
      if (irq_bit_of(c) >= 0) begin
        read_expect(ADDR_IRQ_STATUS, 32'(1 << irq_bit_of(c)));
        write_ok(ADDR_IRQ_STATUS, 32'(1 << irq_bit_of(c)));
      end
      read_expect(ADDR_IRQ_STATUS, 32'd0);
    end
    pulse_bad_tid();
    idle_cycles(2);
    read_expect(ADDR_IRQ_STATUS, 32'h2);

    // Sticky, level and W1C per lane
    pulse_event(0, CNT_STALLED, 2);
    idle_cycles(2);
    read_expect(ADDR_IRQ_STATUS, 32'h202);
    check(!irq, "irq with nothing enabled");
    write_ok(ADDR_IRQ_ENABLE, 32'h200);
    idle_cycles(1);
    check(irq, "irq with the stalled bit enabled");
    write_ok(ADDR_IRQ_STATUS, 32'h202, 4'b0001);
    read_expect(ADDR_IRQ_STATUS, 32'h200);
    check(irq, "irq after clearing another bit");
    write_ok(ADDR_IRQ_STATUS, 32'h200, 4'b0010);
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    check(!irq, "irq after clearing its bit");

    // An event in the clear cycle wins
    fork
      write_ok(ADDR_IRQ_STATUS, 32'h3FF);
      pulse_event(1 % NUM_STREAMS, CNT_LATE, 1);
    join
    idle_cycles(2);
    read_expect(ADDR_IRQ_STATUS, 32'h10);
    write_ok(ADDR_IRQ_ENABLE, 32'h10);
    idle_cycles(1);
    check(irq, "irq from the late bit");
    write_ok(ADDR_IRQ_ENABLE, 32'h0);
    idle_cycles(1);
    check(!irq, "irq masked");
    write_ok(ADDR_IRQ_STATUS, 32'h3FF);
    write_ok(counter_addr(0, CNT_STALLED), 32'h0);
    write_ok(counter_addr(1 % NUM_STREAMS, CNT_LATE), 32'h0);
    write_ok(ADDR_BAD_TID, 32'h0);
  endtask

  task automatic test_table_and_build();
    logic [31:0] rdata;
    logic err;

    // Fill while idle, then read back; back-to-back read after write too
    for (int b = 0; b < FFT_N; b++) begin
      write_ok(ADDR_TABLE + 16'(4 * b), $urandom);
    end
    write_ok(ADDR_TABLE + 16'h3FC, 32'hCAFE_0001);
    read_expect(ADDR_TABLE + 16'h3FC, 32'hCAFE_0001);
    for (int i = 0; i < 64; i++) begin
      int unsigned b;
      b = $urandom_range(FFT_N - 1);
      read_expect(ADDR_TABLE + 16'(4 * b), table_model[b]);
    end

    // BUILD pulses once, reads the table, and reports when the reference is ready
    build_pulses = 0;
    build_seen   = 1'b0;
    fork
      write_ok(ADDR_CONTROL, 32'h1);
      begin
        wait (build_seen);
        window_reader_build();
      end
      begin
        // Table reads during the build
        idle_cycles(4);
        for (int i = 0; i < 40; i++) begin
          read_expect(ADDR_TABLE + 16'(4 * i), table_model[i]);
        end
      end
    join
    check(build_pulses == 1, "one build pulse");
    read_expect(ADDR_CONTROL, 32'h0);
    read_expect(ADDR_STATUS, 32'((1 << STATUS_IDLE) | (1 << STATUS_BUILD_PENDING)));
    ft_regs_ref_ready <= 1'b1;
    idle_cycles(3);
    read_expect(ADDR_STATUS, 32'((1 << STATUS_IDLE) | (1 << STATUS_REF_READY)));
    read_expect(ADDR_IRQ_STATUS, 32'h80);
    write_ok(ADDR_IRQ_STATUS, 32'h80);

    // A rebuild while the reference is already ready; BUILD during it is refused
    build_seen = 1'b0;
    fork
      write_ok(ADDR_CONTROL, 32'h1);
      begin
        wait (build_seen);
        window_reader_build();
      end
      begin
        idle_cycles(8);
        read_expect(ADDR_STATUS, 32'((1 << STATUS_BUILD_PENDING) | (1 << STATUS_REF_READY)));
        write_err(ADDR_CONTROL, 32'h1);
      end
    join
    idle_cycles(3);
    check(build_pulses == 2, "one pulse for the rebuild");
    read_expect(ADDR_STATUS, 32'((1 << STATUS_IDLE) | (1 << STATUS_REF_READY)));
    read_expect(ADDR_IRQ_STATUS, 32'h80);
    write_ok(ADDR_IRQ_STATUS, 32'h80);

    // Refused while any unit is busy or a stream runs
    for (int cause = 0; cause < 9; cause++) begin
      logic [31:0] saved_entry;
      unique case (cause)
        0: sched_regs_busy <= 1'b1;
        1: ft_regs_busy <= 1'b1;
        2: win_regs_busy <= 1'b1;
        3: chan_active <= 1'b1;
        4: out_regs_busy <= 1'b1;
        5: ingress_regs_empty[0] <= 1'b0;
        6: sched_regs_state[NUM_STREAMS-1] <= ST_SEARCH;
        7: write_ok(ADDR_ENABLE, 32'h1);
        default: ;
      endcase
      idle_cycles(3);
      if (cause == 8) begin
        // Nothing busy: build allowed again
        read_expect(ADDR_STATUS, 32'((1 << STATUS_IDLE) | (1 << STATUS_REF_READY)));
        continue;
      end
      read_expect(ADDR_STATUS, 32'(1 << STATUS_REF_READY));
      saved_entry = table_model[5];
      write_err(ADDR_TABLE + 16'h14, ~saved_entry);
      build_pulses = 0;
      write_err(ADDR_CONTROL, 32'h1);
      write_ok(ADDR_CONTROL, 32'h0);
      quiet_units();
      chan_active <= 1'b0;
      if (cause == 7) begin
        write_ok(ADDR_ENABLE, 32'h0);
      end
      idle_cycles(3);
      read_expect(ADDR_TABLE + 16'h14, saved_entry);
      check(build_pulses == 0, "build while busy");
    end

    // Table reads never wait, whatever the estimator does on the shared port
    for (int i = 0; i < 9; i++) begin
      fork
        begin
          idle_cycles(i % 3);
          read_expect(ADDR_TABLE + 16'(4 * i), table_model[i]);
          read_expect(ADDR_TABLE + 16'(4 * (255 - i)), table_model[255-i]);
        end
        begin
          chan_active <= 1'b1;
          idle_cycles(6);
          chan_active <= 1'b0;
        end
      join
      idle_cycles(3);
    end
  endtask

  task automatic test_restart_enable_state();
    logic [NUM_SLOTS-1:0] seen;
    seen = '0;
    fork
      write_ok(ADDR_RESTART, 32'hA5A5_A5A5);
      begin
        repeat (2) @(posedge clk);
        @(negedge clk);
        seen = regs_sched_restart;
        @(negedge clk);
        check(regs_sched_restart == '0, "restart lasts one cycle");
      end
    join
    check(seen == NUM_SLOTS'(32'hA5A5_A5A5 & 32'((64'd1 << NUM_STREAMS) - 1)), "restart bits");
    read_expect(ADDR_RESTART, 32'h0);

    for (int s = 0; s < NUM_SLOTS; s++) begin
      sched_all_epoch[s]  <= EPOCH_W'($urandom);
      sched_regs_state[s] <= stream_state_e'($urandom_range(5));
    end
    @(posedge clk);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      read_expect(stream_addr(s, OFFSET_STATE), {
                  20'd0, sched_all_epoch[s], 5'd0, sched_regs_state[s]});
    end
    quiet_units();
    @(posedge clk);
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it ends
  task automatic test_reset_and_first_access();
    logic [31:0] rdata;
    logic err;
    logic [31:0] entry;
    entry = table_model[77];
    write_ok(stream_addr(0, OFFSET_THRESHOLD), 32'h1111_2222);
    write_ok(ADDR_ENABLE, 32'h1);
    write_ok(ADDR_IRQ_ENABLE, 32'h3FF);
    pulse_event(0, CNT_FRAMES, 3);

    // An access started in reset is not accepted until reset ends
    rst_n <= 1'b0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = stream_addr(0, OFFSET_THRESHOLD);
    pstrb = 4'h0;
    @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      check(!pready, "pready in reset");
    end
    enable_model = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      config_model[s] = CONFIG_RESET;
      threshold_model[s] = THRESHOLD_RESET;
      placement_model[s] = PLACEMENT_RESET;
    end
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    while (!pready) begin
      @(negedge clk);
    end
    check(!pslverr && prdata == THRESHOLD_RESET, "access held over reset");
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(posedge clk);

    // Setup phase in the first cycle after reset ends
    global_reset();
    apb(1'b0, stream_addr(0, OFFSET_THRESHOLD), '0, '0, rdata, err);
    check(!err && rdata == THRESHOLD_RESET, "read in the first cycle after reset");

    global_reset();
    apb(1'b1, stream_addr(0, OFFSET_CONFIG), 32'h0000_0003, 4'hF, rdata, err);
    check(!err, "write in the first cycle after reset");
    read_expect(stream_addr(0, OFFSET_CONFIG), config_model[0]);
    check(regs_all_cfg[0].cp_sel == CP_THIRTYSECOND, "configuration written after reset");

    // Everything but the table is back at reset values
    read_expect(ADDR_ENABLE, 32'h0);
    read_expect(ADDR_IRQ_ENABLE, 32'h0);
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    read_counter_expect(0, CNT_FRAMES, 32'h0);
    read_expect(ADDR_STATUS, 32'(1 << STATUS_IDLE));
    read_expect(ADDR_TABLE + 16'(4 * 77), entry);
  endtask

  initial begin
    test_name = $sformatf("regs_unit_s%0d", NUM_STREAMS);
    checks = 0;
    cycle = 0;
    access_waiting = 1'b0;
    access_drained = 1'b0;
    access_expected = '0;
    last_waits = 0;
    burst_stop = 1'b1;
    clear_bad_tid_now = 1'b0;
    irq_clear_now = '0;
    irq_enable_write_now = 1'b0;
    irq_enable_write_value = '0;
    chan_active = 1'b0;
    chan_ref_read = 1'b0;
    chan_ref_address = '0;
    chan_check_q = 1'b0;
    win_ref_read = 1'b0;
    win_ref_address = '0;
    build_seen = 1'b0;
    build_pulses = 0;
    ft_regs_ref_ready = 1'b0;
    sched_all_epoch = '0;
    bus_generation = 0;
    event_generation = 0;
    bad_tid_generation = 0;
    ingress_regs_bad_tid = 1'b0;
    for (int b = 0; b < NUM_SOURCES; b++) begin
      count_bus[b] = '0;
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    for (int b = 0; b < FFT_N; b++) begin
      table_model[b] = 'x;
    end
    quiet_units();
    @(posedge clk);
    global_reset();
    idle_cycles(2);

    $display("reset_values at cycle %0d", cycle);
    test_reset_values();
    $display("read_write at cycle %0d", cycle);
    test_read_write();
    $display("byte_strobes at cycle %0d", cycle);
    test_byte_strobes();
    $display("pslverr at cycle %0d", cycle);
    test_pslverr();
    $display("counter_drain_edges at cycle %0d", cycle);
    test_counter_drain_edges();
    $display("counter_back_to_back at cycle %0d", cycle);
    test_counter_back_to_back();
    $display("counter_full_rate at cycle %0d", cycle);
    test_counter_full_rate();
    $display("counter_round_positions at cycle %0d", cycle);
    test_counter_round_positions();
    $display("counters_random at cycle %0d", cycle);
    test_counters_random();
    $display("counter_wrap at cycle %0d", cycle);
    test_counter_wrap();
    $display("irq at cycle %0d", cycle);
    test_irq();
    $display("table_and_build at cycle %0d", cycle);
    test_table_and_build();
    $display("restart_enable_state at cycle %0d", cycle);
    test_restart_enable_state();
    $display("counter_reset_mid_round at cycle %0d", cycle);
    test_counter_reset_mid_round();
    $display("reset_and_first_access at cycle %0d", cycle);
    test_reset_and_first_access();

    idle_cycles(4);
    $display("%0d checks in %0d cycles", checks, cycle);
    $display("PASS: %s", test_name);
    $finish;
  end

endmodule
