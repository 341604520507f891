// Fine-timing engine widths and job context
package fmg_ft_pkg;
  import fmg_pkg::*;

  // Job buffer geometry, four samples a word
  localparam int unsigned BUF_LANES = 4;
  localparam int unsigned BUF_WORDS = 192;
  localparam int unsigned WORD_W = 8;
  localparam int unsigned POS_W = 10;
  localparam int unsigned ENTRIES_USED = 12;

  // Storage starts one word ahead of the first span index
  localparam int unsigned SPAN_PAD = 4;

  // Limits on the search and the early reach
  localparam int unsigned SEARCH_MAX = 32;
  localparam int unsigned EARLY_MAX = 48;
  localparam int unsigned LATE_LAGS = 16;
  localparam int unsigned NUM_LAGS = EARLY_MAX + LATE_LAGS;
  localparam int unsigned LAG_W = 7;
  localparam int unsigned TAPS = 128;
  localparam int unsigned XSHIFT_W = 5;

  // Far lags, each with two 64-tap halves
  localparam int unsigned FAR_MAX = 224;
  localparam int unsigned FAR_HALF = 64;
  localparam int unsigned FAR_LAG_W = 9;
  localparam int unsigned FAR_MAG_W = 37;

  // Lag-serial cross-correlation: a 33-word window and two lags a cycle
  localparam int unsigned XWINDOW = 132;
  localparam int unsigned XHALF_W = 24;
  localparam int unsigned XLOAD_WORDS = 17;
  localparam int unsigned XCYCLES_MAX = 175;

  // Metric sums and mantissas
  localparam int unsigned PSEUDO_W = 18;
  localparam int unsigned ACC_W = 44;
  localparam int unsigned ACC_LO_W = 22;
  localparam int unsigned DELTA_W = 40;
  localparam int unsigned XACC_W = 25;
  localparam int unsigned MAG_W = 31;

  // Header release margin of the output buffer
  localparam int unsigned RELEASE_MARGIN = 8;

  typedef struct packed {
    logic signed [PSEUDO_W-1:0] im;
    logic signed [PSEUDO_W-1:0] re;
  } cplx_pseudo_t;

  // Sum and difference of a sample's components, so a sign tap is a selection
  typedef struct packed {
    logic signed [SAMPLE_W_MAX:0] sum;
    logic signed [SAMPLE_W_MAX:0] diff;
  } half_t;

  function automatic half_t split(cplx16_t sample);
    half_t value;
    value.sum  = (SAMPLE_W_MAX + 1)'(sample.re) + (SAMPLE_W_MAX + 1)'(sample.im);
    value.diff = (SAMPLE_W_MAX + 1)'(sample.re) - (SAMPLE_W_MAX + 1)'(sample.im);
    return value;
  endfunction

  // Exact sums of one lag, whole and by 64-tap half
  typedef struct packed {
    logic signed [XACC_W-1:0] im;
    logic signed [XACC_W-1:0] re;
  } xsum_t;

  typedef struct packed {
    logic signed [XHALF_W-1:0] im;
    logic signed [XHALF_W-1:0] re;
  } xhalf_t;

  // A lag pair in the trees: lag is the later slot, lag - 1 the other
  typedef struct packed {
    logic                        far_pair;
    logic                        last;
    logic signed [FAR_LAG_W-1:0] lag;
  } xtag_t;

  typedef struct packed {
    logic [TIME_LO_W-1:0] time_lo;
    logic [CYCLE_W-1:0]   arrival;
  } side_t;

  // Everything later stages need about a job, fixed at snapshot start
  typedef struct packed {
    ft_job_t            job;
    logic [INDEX_W-1:0] base;
    logic [6:0]         cp;
    logic [5:0]         early;
    logic [7:0]         reach;
    logic [POS_W-1:0]   first_pos;
    logic [POS_W-1:0]   slide_pos;
    logic [POS_W-1:0]   last_pos;
    logic               ref_used;
    logic [TIME_W-1:0]  latest_time;
    logic               filled;
  } ft_ctx_t;

endpackage
