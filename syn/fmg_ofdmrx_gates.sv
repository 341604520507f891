// The synthesized netlist behind the RTL's own module name and parameters
module fmg_ofdmrx
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned SAMPLE_W = 16,
    parameter int unsigned APB_ADDR_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                s_axis_tvalid,
    input logic [        31:0] s_axis_tdata,
    input logic [STREAM_W-1:0] s_axis_tid,
    input logic [  TIME_W-1:0] s_axis_tuser,

    output logic                     m_axis_tvalid,
    input  logic                     m_axis_tready,
    output logic    [OUT_DATA_W-1:0] m_axis_tdata,
    output logic    [  STREAM_W-1:0] m_axis_tid,
    output record_e                  m_axis_tuser,
    output logic                     m_axis_tlast,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  logic [1:0] netlist_tuser;

  // The netlist was synthesized for one build only
  initial begin
    if (NUM_STREAMS != `FMG_GATES_NUM_STREAMS || SAMPLE_W != `FMG_GATES_SAMPLE_W) begin
      $fatal(1,
             "testbench build NUM_STREAMS=%0d SAMPLE_W=%0d, netlist NUM_STREAMS=%0d SAMPLE_W=%0d",
             NUM_STREAMS, SAMPLE_W, `FMG_GATES_NUM_STREAMS, `FMG_GATES_SAMPLE_W);
    end
  end

  fmg_ofdmrx_netlist u_netlist (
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
      .m_axis_tuser(netlist_tuser),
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

  assign m_axis_tuser = record_e'(netlist_tuser);

endmodule
