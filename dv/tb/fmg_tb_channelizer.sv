// Channelizer model driving the sample input from a case file
module fmg_tb_channelizer
  import fmg_pkg::*;
  import fmg_tb_pkg::*;
(
    input  logic                           clk,
    input  longint unsigned                cycle,
    output logic                           s_axis_tvalid,
    output logic            [        31:0] s_axis_tdata,
    output logic            [STREAM_W-1:0] s_axis_tid,
    output logic            [  TIME_W-1:0] s_axis_tuser
);

  // Beats of the case
  longint unsigned              beat_cycle    [$];
  int unsigned                  beat_tid      [$];
  logic            [      31:0] beat_data     [$];
  logic            [TIME_W-1:0] beat_time     [$];

  longint unsigned              base_cycle;
  int unsigned                  bad_tid_limit;
  int unsigned                  next_beat;
  bit                           running;

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tid = '0;
    s_axis_tuser = '0;
    base_cycle = 0;
    bad_tid_limit = NUM_SLOTS;
    next_beat = 0;
    running = 1'b0;
  end

  // Returns the number of beats read, or -1 when the file is missing
  function automatic int load(string path);
    int fd;
    int code;
    longint unsigned c;
    int unsigned t;
    logic [31:0] d;
    logic [63:0] u;

    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    forever begin
      code = $fscanf(fd, "%d %d %h %h\n", c, t, d, u);
      if (code != 4) break;
      beat_cycle.push_back(c);
      beat_tid.push_back(t);
      beat_data.push_back(d);
      beat_time.push_back(u);
    end
    $fclose(fd);
    return beat_cycle.size();
  endfunction

  // Case cycle zero becomes the given testbench cycle
  function automatic void start(longint unsigned base, int unsigned num_streams);
    base_cycle = base;
    bad_tid_limit = num_streams;
    next_beat = 0;
    running = 1'b1;
  endfunction

  function automatic bit done();
    return next_beat >= beat_cycle.size();
  endfunction

  function automatic longint unsigned last_cycle();
    return beat_cycle.size() == 0 ? base_cycle : base_cycle + beat_cycle[$];
  endfunction

  // The beat of cycle + 1 is set up on this edge
  always @(posedge clk) begin
    automatic logic valid = 1'b0;
    if (running && next_beat < beat_cycle.size()) begin
      if (base_cycle + beat_cycle[next_beat] <= cycle)
        error($sformatf(
              "channelizer beat %0d due in cycle %0d was late",
              next_beat,
              base_cycle + beat_cycle[next_beat]
              ));
      if (base_cycle + beat_cycle[next_beat] <= cycle + 1) begin
        valid = 1'b1;
        s_axis_tdata <= beat_data[next_beat];
        s_axis_tid   <= STREAM_W'(beat_tid[next_beat]);
        s_axis_tuser <= beat_time[next_beat];
        if (beat_tid[next_beat] >= bad_tid_limit) bad_tid_cycle.push_back(cycle + 1);
        else log_sent(beat_tid[next_beat], beat_time[next_beat], cycle + 1);
        next_beat++;
      end
    end
    s_axis_tvalid <= valid;
  end

endmodule
