// Simulation model of the ASAP7 fakeram7_64x25 single-port macro
module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  logic [24:0] memory[64];

  // A write also reads the old word, and the output is undefined after a
  // cycle without an access, so callers must hold read data themselves.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
