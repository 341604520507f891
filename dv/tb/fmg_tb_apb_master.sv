// APB4 master
module fmg_tb_apb_master #(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned READY_TIMEOUT = 64
) (
    input  logic              clk,
    output logic [ADDR_W-1:0] paddr,
    output logic              psel,
    output logic              penable,
    output logic              pwrite,
    output logic [      31:0] pwdata,
    output logic [       3:0] pstrb,
    output logic [       2:0] pprot,
    input  logic [      31:0] prdata,
    input  logic              pready,
    input  logic              pslverr
);

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  realtime idle_since = -1;

  // Signals change 1 ps after a clock edge and are sampled at the falling edge.
  // We avoid nonblocking writes here because two of one signal at one time, from
  // a task called in a loop, can be committed out of order in Verilator 5.052.
  task automatic transfer(input logic [ADDR_W-1:0] addr, input logic write,
                          input logic [31:0] wdata, input logic [3:0] strobe,
                          output logic [31:0] rdata, output logic slverr);
    int unsigned waits = 0;

    // Setup phase in the next cycle, or right away after a previous transfer
    if ($realtime != idle_since) begin
      @(posedge clk);
      #1;
    end
    paddr = addr;
    pwrite = write;
    pwdata = write ? wdata : 32'hDEAD_BEEF;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'b000;
    psel = 1'b1;
    penable = 1'b0;

    @(posedge clk);
    #1;
    penable = 1'b1;

    @(negedge clk);
    while (pready !== 1'b1) begin
      waits++;
      if (waits == READY_TIMEOUT) begin
        fmg_tb_pkg::error($sformatf("apb: no pready within %0d cycles at %h", READY_TIMEOUT, addr));
        break;
      end
      @(negedge clk);
    end
    rdata  = prdata;
    slverr = pslverr;
    if ($isunknown(pslverr) || (!write && $isunknown(prdata)))
      fmg_tb_pkg::error($sformatf("apb: unknown prdata or pslverr at %h", addr));

    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    idle_since = $realtime;
  endtask

  task automatic apb_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    logic slverr;
    transfer(addr, 1'b1, data, strobe, unused, slverr);
    if (slverr) fmg_tb_pkg::error($sformatf("write %h to %h answered pslverr", data, addr));
  endtask

  task automatic apb_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    transfer(addr, 1'b0, '0, 4'h0, data, slverr);
    if (slverr) fmg_tb_pkg::error($sformatf("read of %h answered pslverr", addr));
  endtask

  task automatic apb_expect(input logic [ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fmg_tb_pkg::error($sformatf(
                        "read %h from %h, expected %h (mask %h)", data, addr, expected, mask));
  endtask

  task automatic apb_expect_error(input logic [ADDR_W-1:0] addr, input logic write,
                                  input logic [31:0] data = '0);
    logic [31:0] unused;
    logic slverr;
    transfer(addr, write, data, 4'hF, unused, slverr);
    if (!slverr)
      fmg_tb_pkg::error($sformatf(
                        "%s of %h not answered with pslverr", write ? "write" : "read", addr));
  endtask

endmodule
