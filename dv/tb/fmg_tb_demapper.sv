// Demapper model receiving output records
module fmg_tb_demapper
  import fmg_pkg::*;
  import fmg_tb_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  longint unsigned                  cycle,
    input  logic                             m_axis_tvalid,
    output logic                             m_axis_tready,
    input  logic            [OUT_DATA_W-1:0] m_axis_tdata,
    input  logic            [  STREAM_W-1:0] m_axis_tid,
    input  record_e                          m_axis_tuser,
    input  logic                             m_axis_tlast
);

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS,
    READY_WINDOW
  } ready_mode_e;

  ready_mode_e     mode = READY_ALWAYS;
  int unsigned     ready_percent = 100;
  int unsigned     stall_cycles = 0;
  int unsigned     stall_period = 1;
  longint unsigned stall_from = 0;
  longint unsigned stall_to = 0;

  // Record in progress
  bit              open = 1'b0;
  int unsigned     open_tid = 0;
  int unsigned     open_beats = 0;

  // Beat offer tracking
  bit              offered = 1'b0;
  longint unsigned offer_cycle = 0;
  longint          last_ready_low = -1;
  longint unsigned beats_accepted = 0;

  bit              trace = 1'b0;

  initial begin
    m_axis_tready = 1'b1;
    trace = $test$plusargs("trace_records");
  end

  function automatic void set_always();
    mode = READY_ALWAYS;
  endfunction

  function automatic void set_random(int unsigned percent);
    mode = READY_RANDOM;
    ready_percent = percent;
  endfunction

  // tready low for stall cycles out of every period
  function automatic void set_stalls(int unsigned stall, int unsigned period);
    mode = READY_STALLS;
    stall_cycles = stall;
    stall_period = period;
  endfunction

  // tready low in the cycles from one to the other, the second excluded
  function automatic void set_window(longint unsigned from, longint unsigned to);
    mode = READY_WINDOW;
    stall_from = from;
    stall_to = to;
  endfunction

  // tready pattern
  always @(posedge clk) begin
    unique case (mode)
      READY_ALWAYS: m_axis_tready <= 1'b1;
      READY_RANDOM: m_axis_tready <= ($urandom_range(99) < ready_percent);
      READY_WINDOW: m_axis_tready <= cycle + 1 < stall_from || cycle + 1 >= stall_to;
      default: m_axis_tready <= ((cycle + 1) % stall_period) >= stall_cycles;
    endcase
  end

  // Record framing
  always @(posedge clk) begin
    if (rst_n && !m_axis_tready) last_ready_low <= longint'(cycle);

    if (!rst_n) begin
      if (open)
        $display(
            "INFO: reset cut the SYMBOL record of stream %0d after %0d data beats",
            open_tid,
            open_beats
        );
      offered <= 1'b0;
      open <= 1'b0;
    end else if (m_axis_tvalid) begin
      automatic longint unsigned first_valid = offered ? offer_cycle : cycle;
      offered <= !m_axis_tready;
      offer_cycle <= first_valid;

      if (m_axis_tready) begin
        automatic int unsigned tid = m_axis_tid;
        automatic out_record_t record;
        beats_accepted <= beats_accepted + 1;
        record.kind = m_axis_tuser;
        record.header = m_axis_tdata;
        record.first_valid = first_valid;
        record.accepted = cycle;
        record.ended = cycle;
        record.last_ready_low = last_ready_low;
        record.data_base = out_data[tid%NUM_SLOTS].size();

        if (trace && m_axis_tuser != REC_DATA)
          $display(
              "RECORD %s stream %0d valid %0d accepted %0d %h",
              m_axis_tuser == REC_FRAME ? "FRAME" : "SYMBOL",
              tid,
              first_valid,
              cycle,
              m_axis_tdata
          );
        if (tid >= NUM_STREAMS) begin
          error($sformatf("output beat with tid %0d", tid));
        end else begin
          unique case (m_axis_tuser)
            REC_FRAME: begin
              if (!m_axis_tlast) error($sformatf("FRAME of stream %0d without tlast", tid));
              if (open && open_tid == tid)
                error($sformatf("FRAME of stream %0d inside its own SYMBOL record", tid));
              out_records[tid].push_back(record);
            end
            REC_SYMBOL: begin
              if (m_axis_tlast) error($sformatf("SYMBOL header of stream %0d with tlast", tid));
              if (open)
                error($sformatf("SYMBOL of stream %0d inside a record of stream %0d", tid, open_tid
                      ));
              out_records[tid].push_back(record);
              open <= 1'b1;
              open_tid <= tid;
              open_beats <= 0;
            end
            REC_DATA: begin
              if (!open || open_tid != tid) begin
                error($sformatf("data beat of stream %0d outside its record", tid));
              end else begin
                out_data[tid].push_back(m_axis_tdata);
                open_beats <= open_beats + 1;
                if (m_axis_tlast != (open_beats + 1 == DATA_BEATS))
                  error($sformatf(
                        "stream %0d tlast %0d on data beat %0d", tid, m_axis_tlast, open_beats + 1
                        ));
                if (m_axis_tlast) begin
                  open <= 1'b0;
                  out_records[tid][out_records[tid].size()-1].ended = cycle;
                end
              end
            end
            default: error($sformatf("unknown record type %0d", m_axis_tuser));
          endcase
        end
      end
    end else begin
      offered <= 1'b0;
    end
  end

  // AXI4-Stream rules
  always @(posedge clk) begin
    if (rst_n && $isunknown(m_axis_tvalid)) error("m_axis_tvalid unknown");
    if (rst_n && m_axis_tvalid && $isunknown(
            {m_axis_tdata, m_axis_tid, m_axis_tuser, m_axis_tlast}
        ))
      error("m_axis payload unknown while valid");
  end

  property stable_while_stalled;
    @(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tid
    ) && $stable(
        m_axis_tuser
    ) && $stable(
        m_axis_tlast
    );
  endproperty

  assert property (stable_while_stalled)
  else error("m_axis beat changed or withdrawn while stalled");

  // Nothing is offered while the block is in reset
  always @(negedge clk) begin
    if (!rst_n && m_axis_tvalid !== 1'b0) error("m_axis_tvalid not low in reset");
  end

endmodule
