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
  localparam int unsigned NUM_LAGS = EARLY_MAX + LATE_LAGS + 4;
  localparam int unsigned LAG_W = 7;
  localparam int unsigned TAPS = 128;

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
    logic [POS_W-1:0]   first_pos;
    logic [POS_W-1:0]   slide_pos;
    logic [POS_W-1:0]   last_pos;
    logic               ref_used;
    logic [TIME_W-1:0]  latest_time;
  } ft_ctx_t;

endpackage
