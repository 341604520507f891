// APB4 register file
//
// Every access is decoded and its read data captured in the setup phase, so
// the access phase completes without wait states and a write takes effect at
// its end. Counter accesses are the exception: they hold pready low until
// fmg_regs_counters drains their stream, which gives the read value or acts
// on the clear. Table writes go to the shared reference RAM and to a copy of
// our own, which serves table reads.
module fmg_regs
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned SAMPLE_W = 16,
    parameter int unsigned APB_ADDR_W = 16
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    // The protection bits are ignored, every access is treated alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // Configuration and commands
    output stream_cfg_t                 regs_all_cfg      [NUM_SLOTS],
    output logic        [NUM_SLOTS-1:0] regs_all_enable,
    output logic        [NUM_SLOTS-1:0] regs_sched_restart,
    output logic                        regs_win_build,

    // Preamble table
    output logic                regs_ref_write,
    output logic    [BIN_W-1:0] regs_ref_address,
    output cplx16_t             regs_ref_data,
    // Table reads come from our own copy, so the shared port never makes an
    // APB read wait behind the window reader or the channel estimator.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cplx16_t             ref_regs_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Status from the units
    input stream_state_e                              sched_regs_state    [NUM_SLOTS],
    input logic          [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,
    input logic          [NUM_SLOTS-1:0]              ingress_regs_empty,
    input logic                                       ingress_regs_bad_tid,
    input count_bus_t                                 ingress_regs_count,
    input count_bus_t                                 sched_regs_count,
    input count_bus_t                                 ft_regs_count,
    input count_bus_t                                 win_regs_count,
    input count_bus_t                                 chan_regs_count,
    input count_bus_t                                 out_regs_count,
    input logic                                       sched_regs_busy,
    input logic                                       ft_regs_busy,
    input logic                                       win_regs_busy,
    input logic                                       chan_regs_busy,
    input logic                                       out_regs_busy,
    input logic                                       ft_regs_ref_ready
);

  // Address map
  localparam int unsigned WORD_W = 10;
  localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned NUM_IRQ = 10;

  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_STREAM = 4'h1;
  localparam logic [3:0] REGION_TABLE = 4'h4;

  typedef enum logic [WORD_W-1:0] {
    GLOBAL_ID         = 10'd0,
    GLOBAL_PARAMS     = 10'd1,
    GLOBAL_CONTROL    = 10'd2,
    GLOBAL_STATUS     = 10'd3,
    GLOBAL_IRQ_STATUS = 10'd4,
    GLOBAL_IRQ_ENABLE = 10'd5,
    GLOBAL_BAD_TID    = 10'd6,
    GLOBAL_ENABLE     = 10'd7,
    GLOBAL_RESTART    = 10'd8
  } global_word_e;

  // Word offsets inside a stream's 0x80 block
  localparam logic [4:0] STREAM_CONFIG = 5'd0;
  localparam logic [4:0] STREAM_THRESHOLD = 5'd1;
  localparam logic [4:0] STREAM_PLACEMENT = 5'd2;
  localparam logic [4:0] STREAM_STATE = 5'd3;
  localparam logic [4:0] STREAM_COUNTER = 5'd16;

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_GLOBAL,
    TARGET_CONFIG,
    TARGET_THRESHOLD,
    TARGET_PLACEMENT,
    TARGET_STATE,
    TARGET_COUNTER,
    TARGET_TABLE
  } target_e;

  // Register layouts
  typedef struct packed {
    logic                     reserved_31;
    logic [XWIN_W-1:0]        xcorr_early;
    logic [1:0]               reserved_22;
    logic [SEARCH_HALF_W-1:0] search_half;
    logic                     reserved_15;
    logic [LAMBDA_W-1:0]      lambda;
    logic [1:0]               reserved_6;
    logic [ALPHA_SHIFT_W-1:0] alpha_shift;
    logic                     reserved_3;
    logic                     pseudo_enable;
    cp_sel_e                  cp_sel;
  } config_reg_t;

  typedef struct packed {
    logic [THR_W-1:0] thr128;
    logic [THR_W-1:0] thr64;
  } threshold_reg_t;

  typedef struct packed {
    logic [FAR_REACH_W-1:0]  far_reach;
    logic [SYMBOLS_W-1:0]    symbols;
    logic [1:0]              reserved_14;
    logic [BACKOFF_W-1:0]    backoff;
    logic [4:0]              reserved_3;
    logic [FRAC_SHIFT_W-1:0] arrival_shift;
  } placement_reg_t;

  typedef struct packed {
    logic ref_ready;
    logic build_pending;
    logic idle;
  } status_reg_t;

  localparam config_reg_t CONFIG_RESET = '{
      xcorr_early: XWIN_W'(32),
      search_half: SEARCH_HALF_W'(32),
      lambda: LAMBDA_W'(33),
      alpha_shift: ALPHA_SHIFT_W'(1),
      pseudo_enable: 1'b1,
      cp_sel: CP_QUARTER,
      default: '0
  };
  localparam config_reg_t CONFIG_WRITABLE = '{
      xcorr_early: '1,
      search_half: '1,
      lambda: '1,
      alpha_shift: '1,
      pseudo_enable: 1'b1,
      cp_sel: cp_sel_e'('1),
      default: '0
  };
  localparam threshold_reg_t THRESHOLD_RESET = '{thr128: 16'h4000, thr64: 16'h6000};
  localparam placement_reg_t PLACEMENT_RESET = '{
      far_reach: FAR_REACH_W'(224),
      symbols: SYMBOLS_W'(4),
      backoff: BACKOFF_W'(4),
      arrival_shift: FRAC_SHIFT_W'(2),
      default: '0
  };
  localparam placement_reg_t PLACEMENT_WRITABLE = '{
      far_reach: '1,
      symbols: '1,
      backoff: '1,
      arrival_shift: '1,
      default: '0
  };

  localparam logic [SEARCH_HALF_W-1:0] SEARCH_HALF_MAX = SEARCH_HALF_W'(32);
  localparam logic [XWIN_W-1:0] XCORR_EARLY_MAX = XWIN_W'(48);
  localparam logic [SYMBOLS_W-1:0] SYMBOLS_MAX = SYMBOLS_W'(200);
  localparam logic [FAR_REACH_W-1:0] FAR_REACH_MAX = FAR_REACH_W'(224);

  localparam logic [31:0] ID_VALUE = 32'h464D_4701;
  localparam logic [31:0] PARAMS_VALUE = {
    16'(DECISION_LATENCY >> 4), 3'd0, 5'(SAMPLE_W), 2'd0, 6'(NUM_STREAMS)
  };
  localparam logic [NUM_SLOTS-1:0] STREAM_MASK = NUM_SLOTS'((64'd1 << NUM_STREAMS) - 1);

  // Interrupt bits
  localparam int unsigned IRQ_OVERFLOW = 0;
  localparam int unsigned IRQ_BAD_TID = 1;
  localparam int unsigned IRQ_DROPPED = 2;
  localparam int unsigned IRQ_EVICTED = 3;
  localparam int unsigned IRQ_LATE = 4;
  localparam int unsigned IRQ_FALSE = 5;
  localparam int unsigned IRQ_FRAME = 6;
  localparam int unsigned IRQ_BUILD_DONE = 7;
  localparam int unsigned IRQ_STALE = 8;
  localparam int unsigned IRQ_STALLED = 9;

  typedef struct packed {
    target_e                    target;
    logic [WORD_W-1:0]          word;
    logic [STREAM_W-1:0]        stream;
    logic [COUNTER_INDEX_W-1:0] counter;
    logic                       write;
    logic                       error;
    logic                       needs_idle;
  } access_t;

  if (APB_ADDR_W < 16) begin : g_addr_check
    $error("fmg_regs needs APB_ADDR_W of at least 16");
  end

  if ($bits(config_reg_t) != 32 || $bits(placement_reg_t) != 32) begin : g_layout_check
    $error("fmg_regs register layout is not 32 bits wide");
  end

  // APB state
  logic                              ready_q;
  logic                              captured_q;
  logic                              counter_access;
  logic                              counter_waiting;
  logic                              counter_done_q;
  access_t                           access;
  access_t                           access_q;
  logic           [            31:0] read_value;
  logic           [            31:0] read_data_q;
  logic                              table_read;
  logic                              table_read_issue;
  logic           [            31:0] table_read_data;
  logic                              transfer_done;
  logic                              write_go;
  logic           [            31:0] lane_mask;
  logic                              any_lane;

  // Global registers
  logic           [     NUM_IRQ-1:0] irq_status_q;
  logic           [     NUM_IRQ-1:0] irq_status_d;
  logic           [     NUM_IRQ-1:0] irq_enable_q;
  logic           [     NUM_IRQ-1:0] irq_enable_d;
  logic           [     NUM_IRQ-1:0] irq_source;
  logic           [     NUM_IRQ-1:0] irq_clear;
  logic                              irq_enable_write;
  logic                              irq_update;
  logic           [   COUNTER_W-1:0] bad_tid_q;
  logic                              bad_tid_q1;
  logic           [   NUM_SLOTS-1:0] enable_q;
  logic           [   NUM_SLOTS-1:0] restart_q;
  logic                              build_q;
  logic                              build_pending_q;
  logic                              ref_ready_q1;
  logic                              build_taken_q;
  logic                              build_done;
  logic                              idle_q;
  logic                              idle_d;
  logic                              irq_q;
  status_reg_t                       status;

  // Per-stream registers
  config_reg_t                       config_q         [      NUM_STREAMS];
  threshold_reg_t                    threshold_q      [      NUM_STREAMS];
  placement_reg_t                    placement_q      [      NUM_STREAMS];

  // Counter bank
  count_bus_t                        count_bus        [NUM_COUNT_SOURCES];
  logic                              counter_clear;
  logic                              counter_done;
  logic           [   COUNTER_W-1:0] counter_value;
  // Only the counters that raise an interrupt are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [NUM_COUNTERS-1:0] counter_event_q1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Address decode
  always_comb begin
    logic [3:0] region;
    logic [4:0] offset;

    region = paddr[15:12];
    offset = paddr[6:2];

    access = '0;
    access.write = pwrite;
    access.word = paddr[WORD_W+1:2];
    access.stream = paddr[11:7];
    access.counter = COUNTER_INDEX_W'(offset - STREAM_COUNTER);

    unique case (region)
      REGION_GLOBAL: begin
        access.target = TARGET_GLOBAL;
        unique case (access.word)
          GLOBAL_ID, GLOBAL_PARAMS, GLOBAL_STATUS: access.error = pwrite;
          GLOBAL_CONTROL: access.needs_idle = pwrite && pstrb[0] && pwdata[0];
          GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ENABLE, GLOBAL_BAD_TID, GLOBAL_ENABLE, GLOBAL_RESTART: ;
          default: access.error = 1'b1;
        endcase
      end

      REGION_STREAM: begin
        if (offset == STREAM_CONFIG) begin
          access.target = TARGET_CONFIG;
        end else if (offset == STREAM_THRESHOLD) begin
          access.target = TARGET_THRESHOLD;
        end else if (offset == STREAM_PLACEMENT) begin
          access.target = TARGET_PLACEMENT;
        end else if (offset == STREAM_STATE) begin
          access.target = TARGET_STATE;
          access.error  = pwrite;
        end else if (offset >= STREAM_COUNTER && offset < STREAM_COUNTER + 5'(NUM_COUNTERS)) begin
          access.target = TARGET_COUNTER;
        end else begin
          access.error = 1'b1;
        end
        if (32'(access.stream) >= NUM_STREAMS) begin
          access.error = 1'b1;
        end
      end

      REGION_TABLE: begin
        access.target = TARGET_TABLE;
        access.needs_idle = pwrite;
        if (paddr[11:10] != 2'd0 || (pwrite && pstrb != 4'hF)) begin
          access.error = 1'b1;
        end
      end

      default: access.error = 1'b1;
    endcase

    if (paddr[1:0] != 2'd0) begin
      access.error = 1'b1;
    end
    if (APB_ADDR_W > 16) begin
      if (paddr >> 16 != '0) begin
        access.error = 1'b1;
      end
    end
    if (access.error) begin
      access.target = TARGET_NONE;
      access.needs_idle = 1'b0;
    end
  end

  // Read multiplexer
  always_comb begin
    read_value = '0;
    unique case (access.target)
      TARGET_GLOBAL: begin
        unique case (access.word)
          GLOBAL_ID:         read_value = ID_VALUE;
          GLOBAL_PARAMS:     read_value = PARAMS_VALUE;
          GLOBAL_STATUS:     read_value = 32'(status);
          GLOBAL_IRQ_STATUS: read_value = 32'(irq_status_q);
          GLOBAL_IRQ_ENABLE: read_value = 32'(irq_enable_q);
          GLOBAL_BAD_TID:    read_value = bad_tid_q;
          GLOBAL_ENABLE:     read_value = 32'(enable_q);
          default:           read_value = '0;
        endcase
      end

      TARGET_CONFIG, TARGET_THRESHOLD, TARGET_PLACEMENT: begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (access.stream == STREAM_W'(s)) begin
            unique case (access.target)
              TARGET_CONFIG:    read_value = config_q[s];
              TARGET_THRESHOLD: read_value = threshold_q[s];
              default:          read_value = placement_q[s];
            endcase
          end
        end
      end

      TARGET_STATE: begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (access.stream == STREAM_W'(s)) begin
            read_value = {20'd0, sched_all_epoch[s], 5'd0, sched_regs_state[s]};
          end
        end
      end

      default: read_value = '0;
    endcase
  end

  // Out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Setup phase capture, or the counter value from its drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q     <= 1'b0;
      counter_done_q <= 1'b0;
      access_q       <= '0;
      read_data_q    <= '0;
    end else if (psel && !captured_q) begin
      captured_q     <= 1'b1;
      counter_done_q <= 1'b0;
      access_q       <= access;
      read_data_q    <= read_value;
    end else if (transfer_done) begin
      captured_q     <= 1'b0;
      counter_done_q <= 1'b0;
    end else if (counter_done) begin
      counter_done_q <= 1'b1;
      read_data_q    <= counter_value;
    end
  end

  // Access phase. An access held over a reset is captured on the same edge
  // that sets ready_q, so it completes normally.
  assign table_read = access_q.target == TARGET_TABLE && !access_q.write;
  assign counter_access = captured_q && access_q.target == TARGET_COUNTER;
  assign counter_waiting = counter_access && !counter_done_q;
  assign pready = ready_q && !counter_waiting;
  assign pslverr = captured_q && (access_q.error || (access_q.needs_idle && !idle_q));
  assign prdata = table_read ? table_read_data : read_data_q;
  assign transfer_done = psel && penable && pready;
  assign write_go = transfer_done && access_q.write && !pslverr;

  assign lane_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign any_lane = pstrb != 4'd0;

  // Table write port and read copy
  assign regs_ref_write = write_go && access_q.target == TARGET_TABLE;
  assign regs_ref_address = paddr[BIN_W+1:2];
  assign regs_ref_data = pwdata;
  assign table_read_issue = psel && !captured_q && access.target == TARGET_TABLE && !pwrite;

  fmg_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(FFT_N)
  ) u_table_copy (
      .clk          (clk),
      .read_enable  (table_read_issue),
      .read_address (paddr[BIN_W+1:2]),
      .read_data    (table_read_data),
      .write_enable (regs_ref_write),
      .write_address(paddr[BIN_W+1:2]),
      .write_data   (pwdata)
  );

  // Interrupt sources
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_tid_q1   <= 1'b0;
      ref_ready_q1 <= 1'b0;
    end else begin
      bad_tid_q1   <= ingress_regs_bad_tid;
      ref_ready_q1 <= ft_regs_ref_ready;
    end
  end

  always_comb begin
    irq_source                 = '0;
    irq_source[IRQ_OVERFLOW]   = counter_event_q1[CNT_OVERFLOW];
    irq_source[IRQ_BAD_TID]    = bad_tid_q1;
    irq_source[IRQ_DROPPED]    = counter_event_q1[CNT_DROPPED];
    irq_source[IRQ_EVICTED]    = counter_event_q1[CNT_EVICTED];
    irq_source[IRQ_LATE]       = counter_event_q1[CNT_LATE];
    irq_source[IRQ_FALSE]      = counter_event_q1[CNT_FALSE];
    irq_source[IRQ_FRAME]      = counter_event_q1[CNT_FRAMES];
    irq_source[IRQ_BUILD_DONE] = build_done;
    irq_source[IRQ_STALE]      = counter_event_q1[CNT_STALE];
    irq_source[IRQ_STALLED]    = counter_event_q1[CNT_STALLED];
  end

  // A new event wins over a clear of the same bit, so nothing is lost.
  assign irq_clear = (write_go && access_q.target == TARGET_GLOBAL
      && access_q.word == GLOBAL_IRQ_STATUS) ? NUM_IRQ'(pwdata & lane_mask) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_source;

  assign irq_enable_write = write_go && access_q.target == TARGET_GLOBAL
      && access_q.word == GLOBAL_IRQ_ENABLE;
  assign irq_enable_d = irq_enable_write ?
      NUM_IRQ'((32'(irq_enable_q) & ~lane_mask) | (pwdata & lane_mask)) : irq_enable_q;
  assign irq_update = irq_source != '0 || irq_clear != '0 || irq_enable_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else if (irq_update) begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // Bad TID count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_tid_q <= '0;
    end else if (write_go && access_q.target == TARGET_GLOBAL && access_q.word == GLOBAL_BAD_TID
                 && any_lane) begin
      bad_tid_q <= COUNTER_W'(bad_tid_q1);
    end else if (bad_tid_q1) begin
      bad_tid_q <= bad_tid_q + 1'b1;
    end
  end

  // Stream enables and commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q  <= '0;
      restart_q <= '0;
      build_q   <= 1'b0;
    end else begin
      if (write_go && access_q.target == TARGET_GLOBAL && access_q.word == GLOBAL_ENABLE) begin
        enable_q <= ((enable_q & ~lane_mask) | (pwdata & lane_mask)) & STREAM_MASK;
      end
      restart_q <= '0;
      if (write_go && access_q.target == TARGET_GLOBAL && access_q.word == GLOBAL_RESTART) begin
        restart_q <= pwdata & lane_mask & STREAM_MASK;
      end
      build_q <= write_go && access_q.needs_idle && access_q.target == TARGET_GLOBAL;
    end
  end

  assign regs_all_enable = enable_q;
  assign regs_sched_restart = restart_q;
  assign regs_win_build = build_q;

  // The reference-ready flag stays high from the first build on, so a rebuild
  // is seen as done when the window reader has taken it and gone idle again,
  // which is after the build window has left the FFT.
  assign build_done = build_taken_q && !win_regs_busy && ref_ready_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_pending_q <= 1'b0;
      build_taken_q   <= 1'b0;
    end else if (build_q) begin
      build_pending_q <= 1'b1;
      build_taken_q   <= 1'b0;
    end else if (build_done) begin
      build_pending_q <= 1'b0;
      build_taken_q   <= 1'b0;
    end else if (build_pending_q && win_regs_busy) begin
      build_taken_q <= 1'b1;
    end
  end

  // Idle status
  always_comb begin
    idle_d = enable_q == '0 && ingress_regs_empty == '1 && !build_q;
    idle_d = idle_d && !sched_regs_busy && !ft_regs_busy && !win_regs_busy;
    idle_d = idle_d && !chan_regs_busy && !out_regs_busy;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (s < NUM_STREAMS && sched_regs_state[s] != ST_IDLE) begin
        idle_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
    end
  end

  assign status = '{build_pending: build_pending_q, ref_ready: ref_ready_q1, idle: idle_q};

  // Per-stream registers
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_stream
    if (s < NUM_STREAMS) begin : g_used
      logic write_stream;
      stream_cfg_t cfg;

      assign write_stream = write_go && access_q.stream == STREAM_W'(s);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          config_q[s]    <= CONFIG_RESET;
          threshold_q[s] <= THRESHOLD_RESET;
          placement_q[s] <= PLACEMENT_RESET;
        end else if (write_stream) begin
          if (access_q.target == TARGET_CONFIG) begin
            config_q[s] <= ((config_q[s] & ~lane_mask) | (pwdata & lane_mask)) & CONFIG_WRITABLE;
          end
          if (access_q.target == TARGET_THRESHOLD) begin
            threshold_q[s] <= (threshold_q[s] & ~lane_mask) | (pwdata & lane_mask);
          end
          if (access_q.target == TARGET_PLACEMENT) begin
            placement_q[s] <= ((placement_q[s] & ~lane_mask) | (pwdata & lane_mask))
                & PLACEMENT_WRITABLE;
          end
        end
      end

      always_comb begin
        cfg.cp_sel = config_q[s].cp_sel;
        cfg.thr64 = threshold_q[s].thr64;
        cfg.thr128 = threshold_q[s].thr128;
        cfg.alpha_shift = config_q[s].alpha_shift;
        cfg.pseudo_enable = config_q[s].pseudo_enable;
        cfg.lambda = config_q[s].lambda;
        cfg.search_half = config_q[s].search_half > SEARCH_HALF_MAX ?
            SEARCH_HALF_MAX : config_q[s].search_half;
        cfg.xcorr_early = config_q[s].xcorr_early > XCORR_EARLY_MAX ?
            XCORR_EARLY_MAX : config_q[s].xcorr_early;
        cfg.arrival_shift = placement_q[s].arrival_shift;
        cfg.backoff = placement_q[s].backoff;
        cfg.symbols = placement_q[s].symbols > SYMBOLS_MAX ? SYMBOLS_MAX : placement_q[s].symbols;
        cfg.far_reach = placement_q[s].far_reach > FAR_REACH_MAX ?
            FAR_REACH_MAX : placement_q[s].far_reach;
      end

      assign regs_all_cfg[s] = cfg;
    end else begin : g_unused
      assign regs_all_cfg[s] = '{
              cp_sel: CONFIG_RESET.cp_sel,
              thr64: THRESHOLD_RESET.thr64,
              thr128: THRESHOLD_RESET.thr128,
              alpha_shift: CONFIG_RESET.alpha_shift,
              pseudo_enable: CONFIG_RESET.pseudo_enable,
              lambda: CONFIG_RESET.lambda,
              search_half: CONFIG_RESET.search_half,
              xcorr_early: CONFIG_RESET.xcorr_early,
              arrival_shift: PLACEMENT_RESET.arrival_shift,
              backoff: PLACEMENT_RESET.backoff,
              symbols: PLACEMENT_RESET.symbols,
              far_reach: PLACEMENT_RESET.far_reach
          };
    end
  end

  // Counters
  assign count_bus[SOURCE_INGRESS] = ingress_regs_count;
  assign count_bus[SOURCE_SCHED]   = sched_regs_count;
  assign count_bus[SOURCE_FT]      = ft_regs_count;
  assign count_bus[SOURCE_WIN]     = win_regs_count;
  assign count_bus[SOURCE_CHAN]    = chan_regs_count;
  assign count_bus[SOURCE_OUT]     = out_regs_count;

  // A write with no lane enabled waits for the drain like any counter
  // access, but clears nothing.
  assign counter_clear             = access_q.write && any_lane;

  fmg_regs_counters #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .count_bus       (count_bus),
      .access_valid    (counter_waiting),
      .access_stream   (access_q.stream),
      .access_counter  (access_q.counter),
      .access_clear    (counter_clear),
      .access_done     (counter_done),
      .access_value    (counter_value),
      .counter_event_q1(counter_event_q1)
  );

endmodule
