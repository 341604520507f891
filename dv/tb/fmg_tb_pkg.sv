// Top-level testbench constants, shared logs and conversions
package fmg_tb_pkg;
  import fmg_pkg::*;

  // Global registers
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_PARAMS = 16'h0004;
  localparam logic [15:0] REG_CONTROL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_BAD_TID = 16'h0018;
  localparam logic [15:0] REG_ENABLE = 16'h001C;
  localparam logic [15:0] REG_RESTART = 16'h0020;
  localparam logic [15:0] REG_TABLE = 16'h4000;

  localparam logic [31:0] ID_VALUE = 32'h464D_4701;
  localparam int unsigned PARAMS_LATENCY = DECISION_LATENCY / 16;

  localparam int unsigned IRQ_BIT_BAD_TID = 1;
  localparam int unsigned IRQ_BIT_FRAME = 6;
  localparam logic [31:0] IRQ_FRAME_FOUND = 32'(1) << IRQ_BIT_FRAME;

  localparam int unsigned STATUS_IDLE = 0;
  localparam int unsigned STATUS_BUILD_PENDING = 1;
  localparam int unsigned STATUS_REF_READY = 2;

  // Per-stream registers
  localparam logic [15:0] STREAM_BASE = 16'h1000;
  localparam logic [15:0] STREAM_STRIDE = 16'h0080;
  localparam logic [15:0] STREAM_CONFIG = 16'h0000;
  localparam logic [15:0] STREAM_THRESHOLD = 16'h0004;
  localparam logic [15:0] STREAM_PLACEMENT = 16'h0008;
  localparam logic [15:0] STREAM_STATE = 16'h000C;
  localparam logic [15:0] STREAM_COUNTER = 16'h0040;

  // STATE field values
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_SEARCH = 3'd1;
  localparam logic [2:0] STATE_PLATEAU = 3'd2;
  localparam logic [2:0] STATE_WAIT_B = 3'd3;
  localparam logic [2:0] STATE_JOB = 3'd4;
  localparam logic [2:0] STATE_TRACK = 3'd5;

  localparam logic [31:0] CONFIG_RESET = 32'h2020_2114;
  localparam logic [31:0] THRESHOLD_RESET = 32'h4000_6000;
  localparam logic [31:0] PLACEMENT_RESET = 32'hE004_0402;

  // Input beats are ignored for this many cycles after rst_n rises
  localparam int unsigned RESET_RELEASE_CYCLES = 2;

  // Records
  localparam int unsigned DATA_BEATS = NUM_USED / 2;
  localparam int unsigned SYMBOL_LENGTH = FFT_N;

  // Bounds against the model, in LSB of the output fields
  localparam int unsigned START_BOUND = 1;
  localparam int unsigned CFO_BOUND = 16;
  localparam int unsigned FRAC_BOUND = 4;
  localparam int unsigned PHASE_BOUND = 64;
  localparam real CARRIER_RMS_BOUND = 64.0;
  localparam real CARRIER_PEAK_BOUND = 256.0;
  localparam real REL_RATIO_BOUND = 0.125;
  localparam real REL_LSB_BOUND = 2.0;
  // Carriers whose model reliability is below 1.0 (16 in Q12.4) are not bounded in value
  localparam real RELIABILITY_VALUE_MIN = 16.0;
  // Nor are those whose |H|^2 is under 1/128 of the frame's mean over the used carriers
  localparam real POWER_VALUE_MIN = 1.0 / 128.0;

  // A header leaves on its release cycle when tready was high this long before it
  localparam int unsigned HEADER_DRAIN = NUM_SLOTS + 1;

  localparam real PI = 3.14159265358979323846;

  // Error log shared by every testbench module
  int unsigned error_count = 0;
  string first_error = "";

  function automatic void error(string message);
    $display("ERROR: %0t %s", $realtime, message);
    if (error_count == 0) first_error = message;
    error_count++;
  endfunction

  // Input log, per stream in the order driven
  longint unsigned sent_cycle[NUM_SLOTS][$];
  logic [TIME_W-1:0] sent_time[NUM_SLOTS][$];
  int unsigned sent_position[logic [STREAM_W+TIME_W-1:0]];
  longint unsigned bad_tid_cycle[$];

  // Output log, per stream in the order accepted
  typedef struct packed {
    record_e               kind;
    logic [OUT_DATA_W-1:0] header;
    longint unsigned       first_valid;
    longint unsigned       accepted;
    longint unsigned       ended;
    longint                last_ready_low;
    int unsigned           data_base;
  } out_record_t;

  out_record_t out_records[NUM_SLOTS][$];
  logic [OUT_DATA_W-1:0] out_data[NUM_SLOTS][$];

  // Record count of every stream when a global reset was asserted
  int unsigned reset_marks[NUM_SLOTS][$];

  // Epoch of every stream from a cycle on, as the testbench expects it
  typedef struct packed {
    longint unsigned cycle;
    logic [EPOCH_W-1:0] epoch;
  } epoch_change_t;

  epoch_change_t epoch_log[NUM_SLOTS][$];

  function automatic void log_epoch(int unsigned stream, longint unsigned cycle,
                                    logic [EPOCH_W-1:0] epoch);
    epoch_change_t change;
    change.cycle = cycle;
    change.epoch = epoch;
    epoch_log[stream].push_back(change);
  endfunction

  function automatic logic [EPOCH_W-1:0] epoch_at(int unsigned stream, longint unsigned cycle);
    logic [EPOCH_W-1:0] epoch = '0;
    foreach (epoch_log[stream][i])
    if (epoch_log[stream][i].cycle <= cycle) epoch = epoch_log[stream][i].epoch;
    return epoch;
  endfunction

  function automatic void log_sent(int unsigned stream, logic [TIME_W-1:0] stamp,
                                   longint unsigned cycle);
    sent_position[{STREAM_W'(stream), stamp}] = sent_time[stream].size();
    sent_cycle[stream].push_back(cycle);
    sent_time[stream].push_back(stamp);
  endfunction

  // Position of a stream's sample in the input log, -1 when never sent
  function automatic longint position_of_time(int unsigned stream, logic [TIME_W-1:0] stamp);
    logic [STREAM_W+TIME_W-1:0] key = {STREAM_W'(stream), stamp};
    if (!sent_position.exists(key)) return -1;
    return longint'(sent_position[key]);
  endfunction

  // Beats of a stream driven in or after a cycle
  function automatic longint unsigned beats_since(int unsigned stream, longint unsigned from);
    longint unsigned count = 0;
    foreach (sent_cycle[stream][i]) if (sent_cycle[stream][i] >= from) count++;
    return count;
  endfunction

  function automatic longint unsigned bad_tid_since(longint unsigned from);
    longint unsigned count = 0;
    foreach (bad_tid_cycle[i]) if (bad_tid_cycle[i] >= from) count++;
    return count;
  endfunction

  // Data beats that follow a record in its stream
  function automatic int unsigned data_count(int unsigned stream, int unsigned record);
    for (int unsigned i = record + 1; i < out_records[stream].size(); i++) begin
      if (out_records[stream][i].kind == REC_SYMBOL)
        return out_records[stream][i].data_base - out_records[stream][record].data_base;
    end
    return out_data[stream].size() - out_records[stream][record].data_base;
  endfunction

  function automatic logic [15:0] stream_addr(int unsigned stream, logic [15:0] offset);
    return STREAM_BASE + STREAM_STRIDE * 16'(stream) + offset;
  endfunction

  function automatic logic [15:0] counter_addr(int unsigned stream, counter_e counter);
    return stream_addr(stream, STREAM_COUNTER + 16'(4 * int'(counter)));
  endfunction

  function automatic logic [1:0] cp_select(int unsigned cp);
    unique case (cp)
      64: return 2'd0;
      32: return 2'd1;
      16: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Distance between two 16-bit angles with pi = 2^15
  function automatic int unsigned angle_distance(logic signed [15:0] a, logic signed [15:0] b);
    logic signed [15:0] d = a - b;
    return d < 0 ? -int'(d) : int'(d);
  endfunction

  // Casting a real to int rounds to nearest
  function automatic int signed real_to_lsb(real value, real scale);
    return int'(value * scale);
  endfunction

endpackage
