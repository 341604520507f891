// Gate-level reset check of the synthesized fmg_ofdmrx, from X in Icarus
`timescale 1ps / 1ps

module fmg_gates_reset_tb;

  localparam int ClockHalf = 1176;
  localparam int ResetCycles = 16;
  localparam int RunCycles = 400;

  logic clk = 1'b0;
  logic rst_n;

  logic s_axis_tvalid = 1'b0;
  logic [31:0] s_axis_tdata = '0;
  logic [4:0] s_axis_tid = '0;
  logic [63:0] s_axis_tuser = '0;
  logic m_axis_tready = 1'b1;
  logic [15:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;

  wire m_axis_tvalid;
  wire [127:0] m_axis_tdata;
  wire [4:0] m_axis_tid;
  wire [1:0] m_axis_tuser;
  wire m_axis_tlast;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  fmg_ofdmrx u_dut (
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

  always #(ClockHalf) clk = ~clk;

  // Control outputs
  wire [6:0] control = {m_axis_tvalid, m_axis_tlast, m_axis_tuser, pready, pslverr, irq};

  int unsigned cycle = 0;
  int unsigned unknown_cycles = 0;

  // Every flop and RAM word starts at X. The reset falls before the first
  // clock edge and the control outputs are checked from the third edge in
  // reset to the end of the run, in the middle of every cycle.
  initial begin
    rst_n = 1'bx;
    #(ClockHalf / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    if (unknown_cycles == 0) begin
      $display("INFO: control outputs known in all %0d cycles checked", cycle - 2);
      $display("PASS: gates_reset");
    end else begin
      $display("FAIL: gates_reset control outputs unknown in %0d cycles", unknown_cycles);
    end
    $finish;
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2 && ^control === 1'bx) begin
      unknown_cycles <= unknown_cycles + 1;
      if (unknown_cycles < 10) begin
        $display(
            "ERROR: cycle %0d (reset %b): tvalid %b tlast %b tuser %b pready %b pslverr %b irq %b",
            cycle, rst_n, m_axis_tvalid, m_axis_tlast, m_axis_tuser, pready, pslverr, irq);
      end
    end
  end

endmodule
