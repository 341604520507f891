// Feedback delay line of one FFT butterfly stage
module fmg_fft_delay #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned RAM_MIN_DEPTH = 64
) (
    input  logic             clk,
    // Only the RAM variant has a pointer to reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (DEPTH >= RAM_MIN_DEPTH) begin : g_ram
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic [ADDR_W-1:0] write_pointer_q;
    logic [ADDR_W-1:0] read_pointer;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
      end else begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
    end

    // We read the entry that the next cycle overwrites, so the word comes
    // out exactly DEPTH cycles after it went in.
    assign read_pointer = write_pointer_q + 1'b1;

    fmg_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk          (clk),
        .read_enable  (1'b1),
        .read_address (read_pointer),
        .read_data    (out_data),
        .write_enable (1'b1),
        .write_address(write_pointer_q),
        .write_data   (in_data)
    );
  end else begin : g_shift
    logic [WIDTH-1:0] taps_q[DEPTH];

    always_ff @(posedge clk) begin
      taps_q[0] <= in_data;
      for (int k = 1; k < DEPTH; k++) begin
        taps_q[k] <= taps_q[k-1];
      end
    end

    assign out_data = taps_q[DEPTH-1];
  end

endmodule
