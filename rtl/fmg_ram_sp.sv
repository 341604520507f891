// Single-port RAM wrapper, one access a cycle, no write mask
module fmg_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Behavioural model of the one-port macro: read data appears the cycle
  // after a read and holds until the next read, as the fakeram macros do.
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (enable && write) begin
      memory[address] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_data <= memory[address];
    end
  end

endmodule
