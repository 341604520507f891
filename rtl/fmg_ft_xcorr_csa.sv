// Carry-save reduction of unsigned rows to a sum and a carry row
//
// Each level takes the rows three at a time through full adders written as
// plain logic, and an instance of the next level takes what is left until
// two rows remain (ROWS must be at least two). Carries out of the top bit are
// dropped, so the rows add up to the input total modulo 2^WIDTH. When the
// rows are unsigned and their total fits in WIDTH bits, each output row does
// too and may be zero-extended.
module fmg_ft_xcorr_csa #(
    parameter int unsigned ROWS  = 16,
    parameter int unsigned WIDTH = 21
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows,
    output logic [WIDTH-1:0]            sum,
    output logic [WIDTH-1:0]            carry
);

  localparam int unsigned ADDERS = ROWS / 3;
  localparam int unsigned LEFT = ROWS % 3;
  localparam int unsigned NEXT = 2 * ADDERS + LEFT;

  if (ROWS == 2) begin : g_two
    assign sum   = rows[0];
    assign carry = rows[1];
  end else begin : g_level
    logic [NEXT-1:0][WIDTH-1:0] next_rows;

    for (genvar adder = 0; adder < ADDERS; adder++) begin : g_adder
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;
      logic [WIDTH-1:0] half_sum;
      logic [WIDTH-2:0] majority;
      assign a = rows[3*adder];
      assign b = rows[3*adder+1];
      assign c = rows[3*adder+2];
      assign half_sum = a ^ b;
      // The carry selects on a ^ b, which the sum needs anyway
      always_comb begin
        for (int column = 0; column < WIDTH - 1; column++) begin
          majority[column] = half_sum[column] ? c[column] : a[column];
        end
      end
      assign next_rows[2*adder]   = half_sum ^ c;
      assign next_rows[2*adder+1] = {majority, 1'b0};
    end

    for (genvar rest = 0; rest < LEFT; rest++) begin : g_rest
      assign next_rows[2*ADDERS+rest] = rows[3*ADDERS+rest];
    end

    fmg_ft_xcorr_csa #(
        .ROWS (NEXT),
        .WIDTH(WIDTH)
    ) u_next (
        .rows (next_rows),
        .sum  (sum),
        .carry(carry)
    );
  end

endmodule
