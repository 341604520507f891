// Shared widths, types and record formats
package fmg_pkg;

  // Round and streams
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned STREAM_W = 5;
  localparam int unsigned EPOCH_W = 4;

  // Samples
  localparam int unsigned SAMPLE_W_MAX = 16;
  localparam int unsigned SAMPLE_FRAC_W = 13;
  localparam int unsigned INDEX_W = 32;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned TIME_LO_W = 20;
  localparam int unsigned CYCLE_W = 20;
  localparam int unsigned INPUT_FIFO_DEPTH = 4;

  // Symbol geometry
  localparam int unsigned FFT_N = 256;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned NUM_USED = 200;
  localparam int unsigned NUM_PILOTS = 8;
  localparam int unsigned CP_MAX = 64;
  localparam int unsigned CP_SEL_W = 2;

  // History
  localparam int unsigned HIST_COLS = 64;
  localparam int unsigned HIST_COL_W = 6;
  localparam int unsigned HIST_DEPTH = 16;
  localparam int unsigned HIST_DEPTH_W = 4;
  localparam int unsigned HIST_SPAN = HIST_COLS * HIST_DEPTH;
  localparam int unsigned HIST_BANKS = 8;
  localparam int unsigned HIST_BANK_W = 3;

  // Plateau ends after this many samples in a row below THR64
  localparam int unsigned PLATEAU_HOLD = 16;

  // Search resumes this far past the start of the window that would follow
  // a frame's last one. It covers BACKOFF (at most 63) and a delay spread up
  // to the prefix, so no sample of the burst enters the cleared sums.
  localparam int unsigned SEARCH_GUARD = 64;
  localparam int unsigned SEARCH_FROM_W = 16;

  // Correlator sums and metric mantissas
  localparam int unsigned SUM_W = 40;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned THR_W = 16;

  // Phase, CFO and FFT data
  localparam int unsigned PHASE_W = 24;
  localparam int unsigned CFO_W = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned FFT_IN_W = 16;
  localparam int unsigned FFT_OUT_W = 18;
  localparam int unsigned FFT_OUT_FRAC_W = 13;
  localparam int unsigned REL_W = 16;
  localparam int unsigned WINDOW_GAIN_W = 4;

  // Output stream
  localparam int unsigned OUT_DATA_W = 128;
  localparam int unsigned FRAME_COUNT_W = 16;

  // Frame tag on slips and window ends, the low bits of the frame count. Two
  // found frames of a stream are at least a plateau and a job apart (about
  // 9,000 cycles), and a window's slip or end leaves within about 3,000
  // cycles of its launch, so two bits never alias.
  localparam int unsigned FRAME_TAG_W = 2;

  typedef logic [FRAME_TAG_W-1:0] frame_tag_t;
  localparam int unsigned SYMBOL_INDEX_W = 8;

  // Per-stream configuration fields
  localparam int unsigned SEARCH_HALF_W = 6;
  localparam int unsigned LAMBDA_W = 7;
  localparam int unsigned XWIN_W = 7;
  localparam int unsigned BACKOFF_W = 6;
  localparam int unsigned FRAC_SHIFT_W = 3;
  localparam int unsigned ALPHA_SHIFT_W = 2;
  localparam int unsigned SYMBOLS_W = 8;
  localparam int unsigned FAR_REACH_W = 8;

  // Prefix 1/4, 1/8, 1/16, 1/32
  typedef enum logic [CP_SEL_W-1:0] {
    CP_QUARTER   = 2'd0,
    CP_EIGHTH    = 2'd1,
    CP_SIXTEENTH = 2'd2,
    CP_THIRTYSECOND = 2'd3
  } cp_sel_e;

  function automatic logic [6:0] cp_length(cp_sel_e sel);
    unique case (sel)
      CP_QUARTER:   return 7'd64;
      CP_EIGHTH:    return 7'd32;
      CP_SIXTEENTH: return 7'd16;
      default:      return 7'd8;
    endcase
  endfunction

  // Complex values
  typedef struct packed {
    logic signed [SAMPLE_W_MAX-1:0] im;
    logic signed [SAMPLE_W_MAX-1:0] re;
  } cplx16_t;

  typedef struct packed {
    logic signed [FFT_OUT_W-1:0] im;
    logic signed [FFT_OUT_W-1:0] re;
  } cplx18_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } csum_t;

  // Input beat after the ingress
  typedef struct packed {
    cplx16_t               sample;
    logic [TIME_W-1:0]     time_stamp;
    logic [CYCLE_W-1:0]    arrival;
  } in_sample_t;

  // One history entry and one column word
  typedef struct packed {
    cplx16_t               sample;
    logic [TIME_LO_W-1:0]  time_lo;
    logic [CYCLE_W-1:0]    arrival;
  } hist_entry_t;

  localparam int unsigned HIST_ENTRY_W = $bits(hist_entry_t);

  typedef hist_entry_t [HIST_DEPTH-1:0] hist_column_t;

  // Per-stream state machine
  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_SEARCH  = 3'd1,
    ST_PLATEAU = 3'd2,
    ST_WAIT_B  = 3'd3,
    ST_JOB     = 3'd4,
    ST_TRACK   = 3'd5
  } stream_state_e;

  // Per-stream configuration, shadowed on entering search
  typedef struct packed {
    cp_sel_e                  cp_sel;
    logic [THR_W-1:0]         thr64;
    logic [THR_W-1:0]         thr128;
    logic [ALPHA_SHIFT_W-1:0] alpha_shift;
    logic                     pseudo_enable;
    logic [LAMBDA_W-1:0]      lambda;
    logic [SEARCH_HALF_W-1:0] search_half;
    logic [XWIN_W-1:0]        xcorr_early;
    logic [FRAC_SHIFT_W-1:0]  arrival_shift;
    logic [BACKOFF_W-1:0]     backoff;
    logic [SYMBOLS_W-1:0]     symbols;
    logic [FAR_REACH_W-1:0]   far_reach;
  } stream_cfg_t;

  // Slot pipeline to correlator
  typedef struct packed {
    logic [STREAM_W-1:0]   stream;
    logic [INDEX_W-1:0]    index;
    stream_state_e         state;
    logic                  clear;
    logic                  gate;
    logic [THR_W-1:0]      thr64;
    cplx16_t               tap_now;
    cplx16_t               tap_lag64;
    cplx16_t               tap_lag128;
    cplx16_t               tap_leave128;
    cplx16_t               tap_leave192;
    cplx16_t               tap_leave256;
  } corr_in_t;

  // Correlator to slot pipeline, CORR_LATENCY cycles after corr_in_t
  typedef struct packed {
    logic [STREAM_W-1:0]   stream;
    logic                  above64;
    logic [INDEX_W-1:0]    best_index;
    csum_t                 best_p64;
    csum_t                 best_p128;
    logic [SUM_W-1:0]      best_r128;
    csum_t                 p128;
    logic [SUM_W-1:0]      r128;
  } corr_out_t;

  localparam int unsigned CORR_LATENCY = 16;

  // Fine-timing job
  typedef struct packed {
    logic [STREAM_W-1:0]      stream;
    logic [EPOCH_W-1:0]       epoch;
    logic [INDEX_W-1:0]       predicted_end;
    logic [INDEX_W-1:0]       valid_from;
    logic signed [CFO_W-1:0]  cfo;
    logic signed [5:0]        rms_exponent;
    stream_cfg_t              cfg;
  } ft_job_t;

  // Job with the sums the CFO unit turns into an estimate
  typedef struct packed {
    ft_job_t               job;
    csum_t                 p64_a;
    csum_t                 p128_a;
    csum_t                 p128_b;
  } cfo_request_t;

  // Quality bits of a decision
  typedef struct packed {
    logic       far_path;
    logic       late;
    logic       low_metric;
    logic [4:0] metric;
  } quality_t;

  // Frame decision, posted back to the stream
  typedef struct packed {
    logic [STREAM_W-1:0]      stream;
    logic [EPOCH_W-1:0]       epoch;
    logic                     found;
    logic [INDEX_W-1:0]       start_index;
    logic [INDEX_W-1:0]       window_index;
    logic [TIME_W-1:0]        start_time;
    logic signed [7:0]        frac;
    logic signed [CFO_W-1:0]  cfo;
    quality_t                 quality;
    cp_sel_e                  cp_sel;
    logic [SYMBOLS_W-1:0]     symbols;
    logic [FRAME_COUNT_W-1:0] frame_count;
    logic signed [5:0]        rms_exponent;
  } decision_t;

  // Window kinds through the FFT
  typedef enum logic [1:0] {
    WIN_PREAMBLE = 2'd0,
    WIN_SYMBOL   = 2'd1,
    WIN_BUILD    = 2'd2
  } window_kind_e;

  typedef struct packed {
    logic [STREAM_W-1:0]       stream;
    logic [EPOCH_W-1:0]        epoch;
    window_kind_e              kind;
    logic [SYMBOL_INDEX_W-1:0] symbol;
    logic [TIME_W-1:0]         start_time;
    logic signed [CFO_W-1:0]   cfo;
    logic [FRAME_COUNT_W-1:0]  frame_count;
  } fft_tag_t;

  // Symbol slip posted by the channel estimator
  typedef struct packed {
    logic [STREAM_W-1:0]       stream;
    logic [EPOCH_W-1:0]        epoch;
    frame_tag_t                frame;
    logic [SYMBOL_INDEX_W-1:0] symbol;
    logic                      later;
  } slip_t;

  // Output record types on m_axis_tuser
  typedef enum logic [1:0] {
    REC_FRAME  = 2'd0,
    REC_SYMBOL = 2'd1,
    REC_DATA   = 2'd2
  } record_e;

  // FRAME header beat
  typedef struct packed {
    logic [TIME_W-1:0]        start_time;
    logic signed [CFO_W-1:0]  cfo;
    logic signed [7:0]        frac;
    quality_t                 quality;
    logic [FRAME_COUNT_W-1:0] frame_count;
    logic [EPOCH_W-1:0]       epoch;
    logic                     far_lost;
    logic [10:0]              reserved;
  } frame_header_t;

  // SYMBOL header beat
  typedef struct packed {
    logic [TIME_W-1:0]         start_time;
    logic signed [CFO_W-1:0]   cfo;
    logic signed [7:0]         frac;
    logic signed [ANGLE_W-1:0] common_phase;
    logic [SYMBOL_INDEX_W-1:0] symbol;
    logic [FRAME_COUNT_W-1:0]  frame_count;
  } symbol_header_t;

  // One equalized subcarrier, two a data beat
  typedef struct packed {
    logic signed [8:0]         carrier;
    logic [6:0]                reserved;
    logic [REL_W-1:0]          reliability;
    cplx16_t                   value;
  } carrier_out_t;

  typedef struct packed {
    carrier_out_t upper;
    carrier_out_t lower;
  } data_beat_t;

  // Counters
  typedef enum logic [3:0] {
    CNT_ACCEPTED   = 4'd0,
    CNT_OVERFLOW   = 4'd1,
    CNT_DISABLED   = 4'd2,
    CNT_FRAMES     = 4'd3,
    CNT_FALSE      = 4'd4,
    CNT_SYMBOLS    = 4'd5,
    CNT_DROPPED    = 4'd6,
    CNT_EVICTED    = 4'd7,
    CNT_LATE       = 4'd8,
    CNT_STALLED    = 4'd9,
    CNT_STALE      = 4'd10,
    CNT_SLIPS      = 4'd11,
    CNT_FLUSHED    = 4'd12
  } counter_e;

  localparam int unsigned NUM_COUNTERS = 13;
  localparam int unsigned COUNTER_W = 32;

  // Counter increment event, one per source per cycle
  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
  } count_event_t;

  typedef count_event_t [NUM_COUNTERS-1:0] count_bus_t;

  // Count buses in the register file's order
  localparam int unsigned NUM_COUNT_SOURCES = 6;
  localparam int unsigned SOURCE_INGRESS = 0;
  localparam int unsigned SOURCE_SCHED = 1;
  localparam int unsigned SOURCE_FT = 2;
  localparam int unsigned SOURCE_WIN = 3;
  localparam int unsigned SOURCE_CHAN = 4;
  localparam int unsigned SOURCE_OUT = 5;

  // Buses that report each counter, bit b for source b. Every other entry
  // of a bus is held at zero by its unit.
  localparam logic [NUM_COUNTERS-1:0][NUM_COUNT_SOURCES-1:0] COUNTER_SOURCES = {
    6'b000010,  // FLUSHED
    6'b001000,  // SLIPS
    6'b111110,  // STALE
    6'b100000,  // STALLED
    6'b000100,  // LATE
    6'b001000,  // EVICTED
    6'b100000,  // DROPPED
    6'b100000,  // SYMBOLS
    6'b000110,  // FALSE
    6'b100000,  // FRAMES
    6'b000001,  // DISABLED
    6'b000001,  // OVERFLOW
    6'b000001  // ACCEPTED
  };

  // History access by the slot pipeline
  typedef struct packed {
    logic                  valid;
    logic [STREAM_W-1:0]   stream;
    logic [HIST_COL_W-1:0] column;
  } hist_addr_t;

  // History reader request and response
  typedef struct packed {
    logic                  valid;
    logic [STREAM_W-1:0]   stream;
    logic [HIST_COL_W-1:0] column;
  } hist_req_t;

  // filled: the stream has written a whole history span since reset
  typedef struct packed {
    hist_column_t          column;
    logic [INDEX_W-1:0]    written;
    logic                  filled;
    logic [TIME_W-1:0]     latest_time;
  } hist_rsp_t;

  localparam int unsigned HIST_READ_LATENCY = 2;

  // Sample written, for readers that track fill levels
  typedef struct packed {
    logic                  valid;
    logic [STREAM_W-1:0]   stream;
    logic [INDEX_W-1:0]    index;
  } write_event_t;

  // Frame header handed to the output buffer
  typedef struct packed {
    logic [STREAM_W-1:0]   stream;
    logic [CYCLE_W-1:0]    release_cycle;
    logic                  late;
    frame_header_t         header;
  } header_entry_t;

  // Epoch-tagged stream event
  typedef struct packed {
    logic                  valid;
    logic [STREAM_W-1:0]   stream;
    logic [EPOCH_W-1:0]    epoch;
  } stream_event_t;

  // FRAME header accepted by the sink, with its frame count so that the
  // window reader releases only that frame's symbol windows
  typedef struct packed {
    logic                     valid;
    logic [STREAM_W-1:0]      stream;
    logic [EPOCH_W-1:0]       epoch;
    logic [FRAME_COUNT_W-1:0] frame;
  } frame_sent_t;

  // Last window of a frame read, with its frame tag and the low bits of the
  // sample index from which the stream searches again
  typedef struct packed {
    logic                     valid;
    logic [STREAM_W-1:0]      stream;
    logic [EPOCH_W-1:0]       epoch;
    frame_tag_t               frame;
    logic [SEARCH_FROM_W-1:0] search_from;
  } window_done_t;

  // Output record beat from the equalizer
  typedef struct packed {
    logic [STREAM_W-1:0]   stream;
    logic [EPOCH_W-1:0]    epoch;
    record_e               kind;
    logic                  last;
    logic [OUT_DATA_W-1:0] data;
  } record_beat_t;

  // Fixed decision latency in cycles
  localparam int unsigned DECISION_LATENCY = 26400;
  localparam int unsigned NCO_LATENCY = 6;

endpackage
